"""Layered review cases: decision ownership, shared starts, header versions, flooding stops."""

import dataclasses

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import decoder, formats, frontend, image

# A's result is 48 beats, far more than the output stage can hold, so it
# must still be reading decisions while its W beats are held
OWNER_BEATS = 48

# cycles given to the block to act on a change before we look at it
SETTLE = 300


def layered(profile, phase_start=None):
    changes = {"schedule": image.LAYERED}
    if phase_start is not None:
        changes["phase_start"] = tuple(phase_start)
    return dataclasses.replace(profile, **changes)


def model_decode(profile, phases, fe, samples, max_iter):
    """The model's decode of one full-length transmission, outside the block's slots."""
    x = frontend.channel_indices(samples.reshape(profile.n, profile.m), fe, profile.m)
    channel = frontend.combine(profile, fe, x[None, :], 0, 0, 0, None)
    return decoder.decode(profile, phases, channel, max_iter)


def schedules_differ(profile, phases, fe, samples, max_iter, where):
    """The flooding and layered decodes of the frame differ, so a record tells them apart."""
    flooding = model_decode(dataclasses.replace(profile, schedule=image.FLOODING), phases, fe,
                            samples, max_iter)
    layers = model_decode(layered(profile), phases, fe, samples, max_iter)
    same = ((flooding.decisions == layers.decisions).all()
            and flooding.iterations[0] == layers.iterations[0])
    check(not same, f"{where}: flooding and layered decodes of the frame agree, the case "
                    f"cannot tell the schedules apart")


def wide_code(env, phase_start=(1, 3, 6, 10)):
    """GF(16), Z = 128, 4 x 16 with degree-2 information columns: 1,536 symbols of result."""
    columns = [sorted([j % 4, (j + 1) % 4]) for j in range(12)]
    profile = kltb.make_profile(env.rng, m=4, z=128, mb=4, info_rows=columns,
                                phase_start=phase_start)
    check(profile.edges <= env.edges and profile.z % env.lanes == 0,
          f"a {profile.edges}-edge code with Z = {profile.z} does not fit this build")
    return profile


def short_code(env, phase_start=(1, 3, 6, 10)):
    """GF(4), Z = 16, 2 x 4: 64 symbols, every row of degree 4."""
    profile = kltb.make_profile(env.rng, m=2, z=16, mb=2, info_rows=[[0, 1], [0, 1]],
                                phase_start=phase_start)
    return kltb.fit_profile(profile, env.lanes, env.edges)


def first_sets_wait(waits, where):
    """The first decode of a slot waits for the sets of its first phase.

    A fill hands its half to the decoder only once it is complete, so no set
    of the job can load before it, and its first layer is held at least
    once for a set. We bound the count by 1 and no more, because cycles in
    which the layer also waits for something else (the decoder's copy of the
    lists, say) do not count.
    """
    check(waits >= 1, f"{where}: TABLE_WAIT {waits}, but the first layer of a slot's first "
                      f"decode must wait for its sets")


async def load(env, ring, slot, data, label, status=formats.OK):
    job = await kltb.load_profile(env, ring, slot, data, label=label)
    check(job.expected.record.status == status,
          f"model: {label} gives {job.expected.record.describe()}, the case needs status {status}")
    return job


def reads_of(env, start, length):
    return [cycle for cycle, address, beats, _ in env.reads_seen
            if address < start + length and start < address + 16 * beats]


def written(env, start, length):
    return any(start <= address < start + length for _, address, _, _ in env.writes_seen)


async def samples_requested(env, job, profile):
    """Wait until the AR of the job's last sample beat has been issued."""
    length = 16 * formats.sample_beats(job.descriptor.e, profile.m)
    last = job.descriptor.src + length - 16
    await kltraffic.wait_until(env, lambda: reads_of(env, last, 16), 40000,
                               f"sample read of {job.label}")


async def decision_ownership(dut, name, error):
    """Decode A holds the decisions while its result write is held; B ends between A and C.

    Every W beat is held from before A is posted, so A's output stage stops
    while it still has most of its 48 result beats to read. Layered decode B
    of ring 1 is filled behind A and then waits for the decision release,
    and either ring 1 is aborted there or B fails its sample read. Layered
    decode C of ring 2 follows. While the beats are held no layer may run,
    and once they flow A's result must be the model's, B ends ABORTED or
    DMA_READ_ERR and C matches the model.
    """
    env = await kltb.start(dut, name)

    async def body():
        rings = [env.ring(number) for number in range(3)]
        for ring in rings:
            await ring.program()
        owner = layered(wide_code(env))
        owner, _, _, owner_data = kltb.hard_image(env, owner)
        check(formats.packed_length(owner.k, owner.m) == 16 * OWNER_BEATS,
              f"A's result is {formats.packed_length(owner.k, owner.m)} bytes")
        small = layered(kltraffic.small_code(env))
        small, _, _, small_data = kltb.image_for(env, profile=small, designed=False)
        await load(env, rings[0], 0, owner_data, "load A's layered GF(16) code")
        await load(env, rings[0], 1, small_data, "load the small layered code of B and C")
        await env.wait_all()

        writes = env.ram.write_if.w_channel
        writes.pause = True
        word = kltb.random_codeword(env, owner)
        first = await kltb.post_decode(env, rings[0], 0, owner,
                                       kltb.transmission_samples(env, owner, word), max_iter=8,
                                       label="A, ring 0")
        record = first.expected.record
        check(record.status == formats.OK and record.iterations < 8,
              f"model: A gives {record.describe()}, the case needs a converged decode")

        if error:
            second = await kltb.post_decode(env, rings[1], 1, small,
                                            kltraffic.samples(env, small), max_iter=4,
                                            label="B with a sample read error, ring 1",
                                            status=formats.DMA_READ_ERR, doorbell=False)
            bad = second.descriptor.src + 16 * (formats.sample_beats(second.descriptor.e,
                                                                    small.m) // 2)
            env.read_errors.append((bad, bad + 16))
        else:
            second = await kltb.post_decode(env, rings[1], 1, small,
                                            kltraffic.samples(env, small), max_iter=4,
                                            label="B aborted while it waits, ring 1",
                                            doorbell=False)
            kltraffic.expect_aborted(second)
        await rings[1].doorbell()

        result = first.descriptor.dst
        await kltraffic.wait_until(env, lambda: written(env, result, 16 * OWNER_BEATS), 40000,
                                   "AW of A's result")
        await samples_requested(env, second, small)
        await env.cycles(SETTLE)
        active = await env.read(kltb.CN_ACTIVE)

        control = rings[1].reg(kltb.RING_CTRL)
        if not error:
            await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
            await env.cycles(SETTLE)
        third = await kltb.post_decode(env, rings[2], 1, small, kltraffic.samples(env, small),
                                       max_iter=4, label="C, ring 2")
        await samples_requested(env, third, small)
        await env.cycles(SETTLE)
        held = await env.read(kltb.CN_ACTIVE)
        check(held == active,
              f"CN_ACTIVE moved from {active} to {held} while A's result was held, so a layer "
              f"of B or C ran before A's output had read its decisions")

        writes.pause = False
        if not error:
            await kltraffic.poll(env, control, 0x3, 0)
        await env.wait_all()
        if not error:
            await env.write(control, kltb.RING_ENABLE)
        env.log.info("A: %s, B: %s, C: %s", first.record.describe(), second.record.describe(),
                     third.record.describe())
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def ownership_with_abort(dut):
    """Ring 1 aborted while its layered decode waits for A's decisions."""
    await decision_ownership(dut, "layered_review_ownership_abort", error=False)


@cocotb.test()
async def ownership_with_read_error(dut):
    """A layered decode with a sample read error between A and C."""
    await decision_ownership(dut, "layered_review_ownership_error", error=True)


@cocotb.test()
async def shared_phase_starts(dut):
    """Phase starts 1, 3, 3, 4: a decode into iteration 4 or more loads six table sets.

    Iterations 1 and 2 run phase 0, iteration 3 phase 2 (phases 1 and 2 both
    start there, and the later one runs) and every later iteration phase 3.
    TABLE_LOADS counts a check-node and a variable-node set as one each. On a
    slot whose sets are in no bank the job loads both sets of phase 0 for
    its first layer. Each later phase is loaded once the job is sure to
    enter it, which a job that runs the phase's first iteration always is:
    it did not end in the iteration before, so that iteration had a layer
    that was not clean. Phase 1 is never loaded, so the count is 2 + 2 + 2 =
    6. The decode ends in phase 3 with no next phase to load.
    """
    env = await kltb.start(dut, "layered_review_shared_starts")

    async def body():
        ring = env.ring(0)
        await ring.program()
        data = kltb.designed_image("gf16", env.msg_w, env.gf_m_max)
        check(data is not None, f"no designed GF(16) case at MSG_W {env.msg_w}")
        designed, phases, fe = image.read_profile_image(data, env.msg_w, env.gf_m_max)
        profile = layered(designed, phase_start=(1, 3, 3, 4))
        data = image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)
        max_iter = 8

        # a frame that converges in iteration 4 or later, chosen by the model
        word = kltb.random_codeword(env, profile)
        for _ in range(64):
            samples = kltb.transmission_samples(env, profile, word, ebn0=6.0)
            found = model_decode(profile, phases, fe, samples, max_iter)
            if found.converged[0] and 4 <= found.iterations[0] < max_iter:
                break
        else:
            raise kltb.TestFailure("model: no frame in 64 converges in iterations 4 to 7")

        await load(env, ring, 0, data, "load GF(16) layered, starts 1, 3, 3, 4")
        await env.wait_all()
        await env.write(kltb.COUNTER_CLEAR, 1)
        job = await kltb.post_decode(env, ring, 0, profile, samples, max_iter=max_iter,
                                     label="decode into phase 3")
        record = job.expected.record
        iterations = record.iterations
        phases_run = sorted({profile.phase_of(k) for k in range(1, iterations + 1)})
        check(phases_run == [0, 2, 3], f"model: phases {phases_run} run in {iterations} iterations")
        unclean = {step.iteration for step in job.expected.layers if not step.clean}
        check({2, 3} <= unclean, f"model: iterations with a layer that is not clean {unclean}")
        await env.wait_all()
        loads = await env.read(kltb.TABLE_LOADS)
        waits = await env.read(kltb.TABLE_WAIT)
        env.log.info("%s: %d iterations, TABLE_LOADS %d, TABLE_WAIT %d", job.label, iterations,
                     loads, waits)
        first_sets_wait(waits, job.label)
        check(loads == 6, f"{job.label} ({record.describe()}): TABLE_LOADS {loads}, expected 6, "
                          f"both sets of phases 0, 2 and 3")
        await env.finish()

    await env.run(body(), 100000)


@cocotb.test()
async def single_iteration_limit(dut):
    """MAX_ITER = 1 with phase 1 from iteration 2 loads no set of phase 1.

    The job runs iteration 1 and the final check, and iteration 2 is beyond
    its limit, so only the two sets of phase 0 are loaded. A decode with
    MAX_ITER = 2 afterwards finds phase 0 in the banks and loads both sets of
    phase 1, which shows that the counter sees such loads.
    """
    env = await kltb.start(dut, "layered_review_single_iteration")

    async def body():
        ring = env.ring(0)
        await ring.program()
        profile = layered(kltraffic.small_code(env), phase_start=(1, 2, 5, 9))
        profile, _, _, data = kltb.image_for(env, profile=profile, designed=False)
        await load(env, ring, 0, data, "load a small layered code, phase 1 from iteration 2")
        await env.wait_all()
        await env.write(kltb.COUNTER_CLEAR, 1)

        for max_iter, wanted in ((1, 2), (2, 4)):
            job = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                         max_iter=max_iter, label=f"decode, MAX_ITER = {max_iter}")
            check(job.expected.record.iterations == max_iter,
                  f"model: {job.expected.record.describe()}")
            await env.wait_all()
            loads = await env.read(kltb.TABLE_LOADS)
            waits = await env.read(kltb.TABLE_WAIT)
            env.log.info("%s: TABLE_LOADS %d, TABLE_WAIT %d", job.label, loads, waits)
            check(loads == wanted, f"{job.label} ({job.record.describe()}): TABLE_LOADS {loads} "
                                   f"since the load, expected {wanted}")
            if max_iter == 1:
                first_sets_wait(waits, job.label)
        await env.finish()

    await env.run(body(), 60000)


@cocotb.test()
async def header_versions(dut):
    """The schedule byte counts only in a version 3 image, and versions 1 and 4 are refused.

    Each accepted image is followed by a decode that is held behind its load
    and must match the model under the schedule the header gives. Each
    refused image leaves the slot invalid, so the decode held behind the load
    and a decode after it both end PROFILE_INVALID, and the slot is loaded
    again with a good image before the next case.
    """
    env = await kltb.start(dut, "layered_review_header_versions")

    async def body():
        ring = env.ring(0)
        await ring.program()
        slot = 2
        profile, phases, fe, flooding = kltb.image_for(env, profile=kltraffic.small_code(env),
                                                       designed=False)
        check(flooding[1] == image.VERSION_FLOODING, f"flooding image has version {flooding[1]}")
        max_iter = 6

        def variant(version, schedule):
            data = bytearray(flooding)
            data[1] = version
            data[image.SCHEDULE_BYTE] = schedule
            return bytes(data)

        good = variant(3, image.LAYERED)
        cases = (
            ("version 2, schedule byte 1", variant(2, 1), image.FLOODING),
            ("version 3, schedule byte 0", variant(3, 0), image.FLOODING),
            ("version 3, schedule byte 1", good, image.LAYERED),
            ("version 3, schedule byte 2", variant(3, 2), None),
            ("version 3, schedule byte 255", variant(3, 255), None),
            ("version 4, schedule byte 1", variant(4, 1), None),
            ("version 1, schedule byte 0", variant(1, 0), None),
        )
        for label, data, schedule in cases:
            samples = kltraffic.samples(env, profile)
            if schedule is None:
                await load(env, ring, slot, good, f"good image before {label}")
                refused = await load(env, ring, slot, data, label, status=formats.PROFILE_REFUSED)
                for when in ("held behind the load", "after the load"):
                    job = await kltb.post_decode(env, ring, slot, profile, samples,
                                                 max_iter=max_iter, label=f"decode {when}, {label}")
                    check(job.expected.record.status == formats.PROFILE_INVALID,
                          f"model: {job.label} gives {job.expected.record.describe()}")
                    await env.wait_all()
                # the version and schedule bytes are header rules
                kltb.check_refused_reads(env, refused)
            else:
                schedules_differ(profile, phases, fe, samples, max_iter, label)
                await load(env, ring, slot, data, label)
                check(env.block.slots[slot].profile.schedule == schedule,
                      f"model: {label} read as schedule {env.block.slots[slot].profile.schedule}")
                await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                       label=f"decode held behind {label}")
                await env.wait_all()
            state = await kltb.profile_status(env, slot)
            valid = schedule is not None
            check(state & 0x7 == int(valid),
                  f"{label}: slot {slot} state 0x{state:02x}, expected valid {int(valid)} with no "
                  f"load pending")
        await env.finish()

    await env.run(body(), 100000)


@cocotb.test()
async def layered_after_flooding_stop(dut):
    """A layered decode right behind a flooding decode that stops on a zero syndrome.

    The flooding decode F has tables that pass hard decisions, so a clean
    codeword of the 64-symbol code stops in the check-node pass of
    iteration 2 while that pass still writes its messages. Its result is a
    single beat, so its decisions are released at once. The layered decode L
    behind it, on another 64-symbol code with random tables, must then wait
    only for F's last write, and its record and result must match the model.

    A fill of L takes longer than all of F, so each round puts a decode P of
    the 48-beat GF(16) code in front of them and holds every W beat. F then
    waits at its first variable-node pass for P's decisions while L is
    filled, and when the beats flow F runs to its stop with L ready behind
    it. L runs on ring 0 or 1 with limits of 3 to 6.
    """
    env = await kltb.start(dut, "layered_review_after_flooding_stop")

    async def body():
        rings = [env.ring(0), env.ring(1)]
        for ring in rings:
            await ring.program()
        stopping, _, _, stopping_data = kltb.hard_image(env, short_code(env))
        check(stopping.n == 64, f"short code has {stopping.n} symbols")
        follower = layered(short_code(env))
        follower, _, _, follower_data = kltb.image_for(env, profile=follower, designed=False)
        holding, _, _, holding_data = kltb.hard_image(env, wide_code(env))
        await load(env, rings[0], 0, stopping_data, "load the short flooding code")
        await load(env, rings[0], 1, follower_data, "load the short layered code")
        await load(env, rings[0], 2, holding_data, "load the flooding GF(16) code")
        await env.wait_all()
        writes = env.ram.write_if.w_channel

        for number in range(4):
            writes.pause = True
            word = kltb.random_codeword(env, holding)
            held = await kltb.post_decode(env, rings[0], 2, holding,
                                          kltb.transmission_samples(env, holding, word),
                                          max_iter=8, doorbell=False,
                                          label=f"round {number}: P, result held")
            word = kltb.random_codeword(env, stopping)
            first = await kltb.post_decode(env, rings[0], 0, stopping,
                                           kltb.transmission_samples(env, stopping, word),
                                           max_iter=8, doorbell=False,
                                           label=f"round {number}: F, flooding")
            record = first.expected.record
            check(record.status == formats.OK and 2 <= record.iterations < 8,
                  f"model: {first.label} gives {record.describe()}, the case needs an early stop")
            ring = rings[number % 2]
            second = await kltb.post_decode(env, ring, 1, follower,
                                            kltraffic.samples(env, follower),
                                            max_iter=3 + number, doorbell=False,
                                            label=f"round {number}: L, layered on ring "
                                                  f"{ring.number}")
            await rings[0].doorbell()
            if ring is not rings[0]:
                await ring.doorbell()

            result = held.descriptor.dst
            await kltraffic.wait_until(env, lambda: written(env, result, 16), 40000,
                                       f"AW of {held.label}")
            await samples_requested(env, second, follower)
            await env.cycles(SETTLE)
            released = env.cycle()
            writes.pause = False
            await env.wait_all()
            stopped = [cycle for cycle, address, _, _ in env.writes_seen
                       if address == first.descriptor.dst]
            env.log.info("%s: result AW %s cycles after the release of W", first.label,
                         [cycle - released for cycle in stopped[:1]])
        await env.finish()

    await env.run(body(), 100000)
