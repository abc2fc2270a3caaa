"""Table set loads, waits and aborts of layered decodes."""

import os

import cocotb
import numpy as np

import kltb
import kltraffic
import klwide
from kltb import check
from klmodel import decoder, formats, frontend, image
from test_phase_switch import TableLoadLog
from test_wide_tables import load_ends

# A set load takes its word count plus six cycles from the accepted request
# to the valid tag, and one more from the decision (doc/architecture.rst).
SET_OVERHEAD = 7


def layered(profile, phase_start=None, schedule=None):
    """The profile with the layered schedule, or the schedule given, and new phase starts."""
    fields = {**profile.__dict__, "schedule": image.LAYERED if schedule is None else schedule}
    if phase_start is not None:
        fields["phase_start"] = tuple(phase_start)
    return image.Profile(**fields)


def small_layered(env, z=32, m=2, phase_start=(1, 2, 3, 4), schedule=None):
    """A 4 x 10 code in a shuffled layer order, with columns of degree 2 and 3."""
    rows = [int(row) for row in env.rng.permutation(4)]
    profile = klwide.make_code(env.rng, m, z, 4, [[0, 1, 2], [1, 2, 3], [2, 3, 0], [3, 0, 1], [0, 2],
                                                  [1, 3]],
                               row_order=rows, phase_start=phase_start)
    return layered(kltb.fit_profile(profile, env.lanes, env.edges), schedule=schedule)


def default_layered(env, phase_start):
    profile = kltb.fit_profile(kltb.default_profile(env.rng), env.lanes, env.edges)
    return layered(profile, phase_start)


def tables(env, profile, kind="random"):
    """(profile, phase tables, frontend tables, image) with random or bring-up tables."""
    if kind == "hard":
        return kltb.hard_image(env, profile)
    phases = [image.random_phase_tables(env.rng, env.msg_w, profile.m, env.gf_m_max)
              for _ in range(4)]
    fe = image.random_frontend_tables(env.rng, env.gf_m_max)
    return profile, phases, fe, image.write_profile_image(profile, phases, fe, env.msg_w,
                                                          env.gf_m_max)


def layer_steps(job):
    """The model's layer trace of a decode."""
    check(job.expected.layers is not None, f"{job.label}: the model ran no layered decode")
    return job.expected.layers


def sample_steps(env, slot, samples, max_iter):
    """The model's layer trace of a full-length transmission of samples on a slot."""
    state = env.block.slots[slot]
    profile = state.profile
    indices = frontend.channel_indices(np.asarray(samples).reshape(-1, profile.m), state.fe_tables,
                                       profile.m)
    channel = frontend.combine(profile, state.fe_tables, indices[None, :], 0, 0, 0)
    result = decoder.decode(profile, state.phase_tables, channel, max_iter, state.graph)
    return result.layers[0]


async def samples_read(env, job, profile):
    """Wait for the read burst that holds the end of a decode's samples."""
    end = job.descriptor.src + 16 * formats.sample_beats(job.descriptor.e, profile.m)
    await kltraffic.wait_until(
        env, lambda: any(address < end <= address + 16 * length
                         for _, address, length, _ in env.reads_seen[-64:]),
        what=f"last sample burst of {job.label}")


def set_words(env):
    return image.set_words(env.msg_w, env.gf_m_max)


def wait_bound(env, loads):
    """Most cycles that layers can wait while the given number of set loads run.

    A layer waits only for a set whose load has started or is queued, and one
    set loads at a time, so the wait cannot exceed the time of the loads.
    """
    return loads * (max(set_words(env)) + SET_OVERHEAD)


async def counters(env):
    return await env.read(kltb.TABLE_LOADS), await env.read(kltb.TABLE_WAIT)


async def counted(env, before, what):
    """TABLE_LOADS and TABLE_WAIT added since before, logged."""
    loads, wait = await counters(env)
    loads, wait = loads - before[0], wait - before[1]
    env.log.info("%s: %d set loads, TABLE_WAIT %d cycles", what, loads, wait)
    print(f"{what}: {loads} set loads, TABLE_WAIT {wait} cycles", flush=True)
    return loads, wait


def all_but_last_layer(profile, codeword, value):
    """A word whose checks all sum to zero but one check of the last layer's row.

    The error sits on symbol offset zero of every parity column. Starting in
    the column whose upper circulant is that row, each next column cancels
    the row left over by the one before, around the staircase, so only the
    start row keeps a nonzero sum (the parity label ratio is never 1).
    """
    field = klwide.field(profile.m)
    label = {(row, column): h for row, column, _, h in profile.circulants}
    mb = profile.mb
    first = profile.nb - mb
    last_row = profile.circulants[-1][0]
    error = np.zeros(profile.n, dtype=np.int64)
    amount = field(value)
    j = last_row
    for _ in range(mb):
        error[(first + j) * profile.z] = int(amount)
        below = (j + 1) % mb
        # row below: l_j e_j + d_(j+1) e_(j+1) = 0
        amount = field(label[(below, first + j)]) * amount / field(label[(below, first + below)])
        j = below
    return np.asarray(codeword) ^ error, last_row


@cocotb.test()
async def zero_codeword_after_zero_decisions(dut):
    """All-zero codeword on a layered profile whose phase 2 starts at iteration 2.

    The job before it leaves zero decisions in the decision memory, so every
    layer of iteration 1 reads a clean codeword. The stop must still wait for
    iteration 2, whose phase loads from layer 0 of iteration 1, and end there.
    The previous job is first a layered job of the same slot and then, queued
    ahead of it, a flooding job of another slot.
    """
    env = await kltb.start(dut, "layered_zero_decisions", delays=0.1)

    async def body():
        ring = env.ring(0)
        await ring.program()
        zero_phase_two = (1, 2, 2, 3)
        small = small_layered(env, phase_start=zero_phase_two)
        small, _, _, data = tables(env, small, "hard")
        await klwide.load(env, ring, 0, data, label="load small layered")
        code = default_layered(env, zero_phase_two)
        flooding = layered(code, schedule=image.FLOODING)
        flooding, _, _, data = tables(env, flooding, "hard")
        await klwide.load(env, ring, 1, data, label="load default flooding")
        code, _, _, data = tables(env, code, "hard")
        await klwide.load(env, ring, 2, data, label="load default layered")
        await ring.collect()

        def zeros(profile):
            return kltb.transmission_samples(env, profile, np.zeros(profile.n, dtype=np.int64))

        # a layered job of the same slot leaves the zero decisions
        before = await counters(env)
        first = await kltb.post_decode(env, ring, 0, small, zeros(small), max_iter=1,
                                       label="zero decisions, MAX_ITER 1")
        check(first.expected.record.status == formats.OK, "model: zero codeword not decoded")
        await ring.collect()
        loads, _ = await counted(env, before, "layered job of one iteration")
        check(loads == 2, f"{loads} set loads for a first job of one iteration, expected 2 (phase 0)")

        before = await counters(env)
        job = await kltb.post_decode(env, ring, 0, small, zeros(small), max_iter=20,
                                     label="zero codeword on zero decisions")
        record = job.expected.record
        check(record.status == formats.OK and record.iterations == 2,
              f"model: zero codeword gives {record.describe()}, expected OK at iteration 2")
        steps = layer_steps(job)
        check(all(step.clean for step in steps if step.iteration == 2),
              "model: a layer of iteration 2 is not clean")
        await ring.collect()
        loads, wait = await counted(env, before, "zero codeword after zero decisions")
        # phase 0 is in a bank, phase 2 loads both sets, and iteration 2 is clean,
        # so phase 3 is never wanted
        check(loads == 2, f"{loads} set loads, expected 2 (both sets of phase 2)")
        check(wait <= wait_bound(env, loads), f"TABLE_WAIT {wait} above {wait_bound(env, loads)}")

        # a flooding job of another slot queued ahead of a fresh layered slot
        before = await counters(env)
        first = await kltb.post_decode(env, ring, 1, flooding, zeros(flooding), max_iter=1,
                                       label="flooding zero decisions", doorbell=False)
        job = await kltb.post_decode(env, ring, 2, code, zeros(code), max_iter=20,
                                     label="zero codeword behind flooding")
        check(first.expected.record.status == formats.OK, "model: flooding zero codeword failed")
        record = job.expected.record
        check(record.status == formats.OK and record.iterations == 2,
              f"model: zero codeword gives {record.describe()}, expected OK at iteration 2")
        await ring.collect()
        loads, wait = await counted(env, before, "flooding job and layered zero codeword")
        # phase 0 of slot 1, then phases 0 and 2 of slot 2
        check(loads == 6, f"{loads} set loads, expected 6")
        check(wait <= wait_bound(env, loads), f"TABLE_WAIT {wait} above {wait_bound(env, loads)}")
        await env.finish()

    await env.run(body(), 120000)


@cocotb.test()
async def reload_behind_layered_job(dut):
    """LOAD_PROFILE of a slot whose layered decode switches phase after the load is accepted.

    The decode must load its later phases from the old image, and the decode
    after the load must run on the new one. The decode runs at once in the
    first round and waits behind a long decode of another slot in the others.
    The last reload makes the slot a flooding one.
    """
    env = await kltb.start(dut, "layered_reload", delays=0.1)

    async def body():
        ring = env.ring(0)
        await ring.program()
        long_code, _, _, data = kltraffic.small_profile(env, z=64, phase_start=(1, 1, 1, 1))
        await klwide.load(env, ring, 0, data, label="load slot 0")
        code, _, _, old = tables(env, small_layered(env))
        _, _, _, new = tables(env, code)
        _, _, _, flooding = tables(env, layered(code, schedule=image.FLOODING))
        await klwide.load(env, ring, 1, old, label="load slot 1")
        await ring.collect()

        rounds = ((False, 0, new), (True, 0, old), (True, 300, new), (True, 0, flooding))
        for number, (behind, delay, data) in enumerate(rounds):
            if behind:
                await kltb.post_decode(env, ring, 0, long_code, kltraffic.samples(env, long_code),
                                       max_iter=6, label=f"round {number} long decode")
            running = await kltb.post_decode(env, ring, 1, code, kltraffic.samples(env, code),
                                             max_iter=6, label=f"round {number} layered decode")
            check(running.expected.record.iterations == 6, "model: random samples converged")
            await kltraffic.wait_consumed(env, ring, ring.prod)
            await env.cycles(delay)
            await klwide.load(env, ring, 1, data, label=f"round {number} reload")
            await kltraffic.wait_consumed(env, ring, ring.prod)
            accepted, _ = await counters(env)
            held = await kltb.post_decode(env, ring, 1, env.block.slots[1].profile,
                                          kltraffic.samples(env, code), max_iter=4,
                                          label=f"round {number} decode after the reload")

            # The held decode loads nothing before the profile load, which
            # waits for the layered decode, so these loads are the layered decode's.
            await ring.collect(count=2 if behind else 1)
            loads = await env.read(kltb.TABLE_LOADS) - accepted
            env.log.info("round %d: %d set loads after the reload was accepted", number, loads)
            check(loads > 0, f"round {number}: no set load after the reload was accepted")
            check(held.expected.record.status in (formats.OK, formats.NOT_CONVERGED),
                  f"model: round {number} held decode {held.expected.record.describe()}")
            await ring.collect()
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def wait_after_last_layer(dut):
    """Phase 2 starts at iteration 4 and only the last layer of iteration 3 is unclean.

    With bring-up tables the decisions are the received symbols, so a word
    whose only nonzero check is in the last layer's row leaves every other
    layer clean in every iteration. The load of phase 2 starts at the end of
    the last layer of iteration 3, and layer 0 of iteration 4 waits for both
    sets. The default code's architecture budget gives up to about 132 cycles
    of wait for this case, 42 + 7 and then 76 + 7 cycles with one set load at
    a time, and we allow 8 cycles more for the request and the tag edges that
    "about" leaves open, 140 cycles. Phase 1 loads from layer 0 of iteration 1
    and is hidden by the iteration's 480 cycles, and phase 0 was loaded by the
    job before, so all the wait is at iteration 4.
    """
    env = await kltb.start(dut, "layered_last_layer_wait")

    async def body():
        ring = env.ring(0)
        await ring.program()
        code = default_layered(env, (1, 2, 4, 8))
        code, _, _, data = tables(env, code, "hard")
        words = sum(set_words(env))
        bound = words + 2 * SET_OVERHEAD + 8
        check(words == 118 or env.msg_w != 5, f"phase image of {words} words at 5-bit messages")
        for number, max_iter in enumerate((5, 4)):
            # a fresh slot each round, whose phase 0 the first job loads
            slot = number
            await klwide.load(env, ring, slot, data, label=f"load slot {slot}")
            await ring.collect()
            zero = np.zeros(code.n, dtype=np.int64)
            await kltb.post_decode(env, ring, slot, code, kltb.transmission_samples(env, code, zero),
                                   max_iter=1, label=f"round {number} phase 0 load")
            await ring.collect()

            word = kltb.random_codeword(env, code)
            received, last_row = all_but_last_layer(code, word, int(env.rng.integers(1, 1 << code.m)))
            sums = env.block.slots[slot].graph.syndrome(received[None, :]).reshape(code.mb, code.z)
            check(np.count_nonzero(sums) == 1 and sums[last_row, 0] != 0,
                  f"model: the word has nonzero checks {np.argwhere(sums).tolist()}")
            before = await counters(env)
            job = await kltb.post_decode(env, ring, slot, code,
                                         kltb.transmission_samples(env, code, received),
                                         max_iter=max_iter, label=f"round {number} last layer unclean")
            steps = layer_steps(job)
            third = [step for step in steps if step.iteration == 3]
            check(len(third) == code.mb and all(step.clean for step in third[:-1])
                  and not third[-1].clean and any(step.iteration == 4 for step in steps),
                  f"model: iteration 3 layers {[(s.layer, s.clean) for s in third]}")
            await ring.collect()
            loads, wait = await counted(env, before, f"MAX_ITER {max_iter}, only the last layer "
                                                     f"of iteration 3 unclean")
            check(loads == 4, f"{loads} set loads, expected 4 (phases 1 and 2)")
            check(0 < wait <= bound, f"TABLE_WAIT {wait} cycles, expected 1 to {bound}")
        await env.finish()

    await env.run(body(), 100000)


@cocotb.test()
async def abort_mid_layer(dut):
    """ABORT of a ring whose layered decode is in the middle of its layers.

    A second job of the ring waits behind it, and a decode of another ring
    waits for the decoder. Both aborted jobs say ABORTED, the other ring's
    decode matches the model, and the next decodes of both rings do too.
    """
    env = await kltb.start(dut, "layered_abort_mid_layer", delays=0.1)

    async def body():
        decodes = env.ring(0)
        others = env.ring(1)
        await decodes.program()
        await others.program()
        code, _, _, data = tables(env, default_layered(env, (1, 3, 5, 7)))
        await klwide.load(env, decodes, 0, data, label="load default layered")
        other, _, _, data = tables(env, small_layered(env))
        await klwide.load(env, others, 1, data, label="load small layered")
        await env.wait_all()
        control = decodes.reg(kltb.RING_CTRL)

        for number in range(3):
            running = await kltb.post_decode(env, decodes, 0, code, kltraffic.samples(env, code),
                                             max_iter=8, label=f"round {number} aborted",
                                             doorbell=False)
            check(running.expected.record.iterations == 8, "model: random samples converged")
            queued = await kltb.post_decode(env, decodes, 0, code, kltraffic.samples(env, code),
                                            max_iter=2, label=f"round {number} queued")
            kltraffic.expect_aborted(running)
            kltraffic.expect_aborted(queued)
            await kltraffic.wait_consumed(env, decodes, decodes.prod)
            await kltb.post_decode(env, others, 1, other, kltraffic.samples(env, other),
                                   max_iter=5, label=f"round {number} other ring")
            await samples_read(env, running, code)

            # eight iterations take about 3,800 cycles, so the job still runs
            await env.cycles(int(env.rng.integers(100, 2000)))
            jobs = (await env.read(decodes.reg(kltb.RING_STATUS))) >> 16 & 0xFF
            check(jobs == 2, f"ring 0 has {jobs} jobs in flight before the abort")
            env.log.info("round %d: ABORT at cycle %d", number, env.cycle())
            await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
            await kltraffic.poll(env, control, 0x3, 0)
            await env.wait_all()

            await env.write(control, kltb.RING_ENABLE)
            await kltb.post_decode(env, decodes, 0, code, kltraffic.samples(env, code),
                                   max_iter=3, label=f"round {number} after the abort")
            await kltb.post_decode(env, others, 1, other, kltraffic.samples(env, other),
                                   max_iter=3, label=f"round {number} other ring after the abort")
            await env.wait_all()
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def abort_during_set_load(dut):
    """ABORT of a ring whose layered decode waits for a set of its next phase.

    A small code switches phase every iteration, so its layers wait for every
    phase's sets. A reference round without an abort gives the cycles at which
    the loads end, the memory has no random delays, and the same job before
    every round leaves the banks in the same state, so the rounds repeat its
    timing. The load under way serves no job once the aborted job has ended
    and is cancelled, so TABLE_LOADS counts the loads that ended before the
    job's end in the reference round, and the next decode must run on
    correct tables.
    """
    env = await kltb.start(dut, "layered_abort_set_load")

    async def body():
        ring = env.ring(0)
        await ring.program()
        code, _, _, data = tables(env, small_layered(env, phase_start=(1, 2, 3, 4)))
        await klwide.load(env, ring, 0, data, label="load small layered")
        await ring.collect()
        writes = kltraffic.RegisterWrites(env)
        control = ring.reg(kltb.RING_CTRL)

        async def settle():
            await kltb.post_decode(env, ring, 0, code, kltraffic.samples(env, code), max_iter=6,
                                   label="settling decode")
            await ring.collect()

        async def decode(label):
            # The phase loads of iterations 2 and up start after the first
            # unclean layer, so layer 0 must be unclean for the timing to repeat.
            for _ in range(20):
                samples = kltraffic.samples(env, code)
                steps = sample_steps(env, 0, samples, 6)
                if all(not step.clean for step in steps if step.layer == 0 and step.iteration > 1):
                    break
            else:
                raise kltb.TestFailure("no samples with layer 0 unclean in every iteration")
            job = await kltb.post_decode(env, ring, 0, code, samples, max_iter=6, label=label)
            check(job.expected.record.iterations == 6, "model: random samples converged")
            rung = writes.taken(ring.reg(kltb.DESC_PROD))[-1][0]
            return job, rung

        await settle()
        before = await counters(env)
        log = TableLoadLog(env, step=1)
        _, rung = await decode("reference")
        await ring.collect()
        await log.stop()
        total, wait = await counted(env, before, "reference layered decode over four phases")
        ends = load_ends(log, rung, before[0])
        env.log.info("reference set loads end %s cycles after the doorbell", ends)
        check(total == 8, f"{total} set loads in six iterations over four phases, expected 8")
        check(0 < wait <= wait_bound(env, total), f"TABLE_WAIT {wait}, expected 1 to "
                                                  f"{wait_bound(env, total)}")
        # The loads end in the order CN and VN of phases 0, 1, 2 and 3. The
        # first layer waits for phase 0, and the VN sets of phases 2 and 3,
        # requested once layer 0 of the iteration before has drained, end
        # after that iteration. An abort 20 cycles before those ends finds
        # the job waiting, so the job ends at once and the load is cancelled.
        # The VN set of phase 1 loads while the layers of iteration 1 run,
        # and the job then ends only after its issued steps drain, which may
        # come after the load ends, so there the load may count too.
        aims = [(ends[1], 0), (ends[3], 1), (ends[5], 0), (ends[7], 0)]
        check(all(later - earlier >= 40 for earlier, later in zip([0] + ends, ends)),
              f"set loads ending at {ends} cycles after the doorbell, closer than 40")

        for number, (end, late) in enumerate(aims):
            middle = end - 20
            await settle()
            before = await counters(env)
            job, rung = await decode(f"aborted {number}")
            kltraffic.expect_aborted(job)
            await kltraffic.at_cycle(env, rung + middle)
            env.log.info("ABORT written %d cycles after the doorbell", env.cycle() - rung)
            await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
            await kltraffic.poll(env, control, 0x3, 0)
            await ring.collect()
            loads, _ = await counted(env, before, f"aborted round {number}")
            finished = len([other for other in ends if other < middle])
            check(finished <= loads <= finished + late,
                  f"aborted round {number}: {loads} set loads counted, {finished} ended before "
                  f"the abort in the reference round" + (" and one may end in the drain" if late
                                                          else ""))
            await env.write(control, kltb.RING_ENABLE)
            await kltb.post_decode(env, ring, 0, code, kltraffic.samples(env, code), max_iter=6,
                                   label=f"decode after abort {number}")
            await ring.collect()
        writes.stop()
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def switch_on_last_iteration(dut):
    """Layered decodes whose last iteration starts a phase while the next job's tables load.

    Every job is queued behind the one before, so the next job's first phase
    loads while the current job switches phase in its last iteration. Slot 2
    is a flooding profile, so layered and flooding jobs alternate, and slot 3
    has bring-up tables, on which a clean codeword stops at iteration 2, the
    first of phase 1.
    """
    env = await kltb.start(dut, "layered_last_iteration", delays=0.15)

    async def body():
        ring = env.ring(0, size=16, cpl_size=16)
        await ring.program()
        profiles = {}
        for slot, starts, schedule in ((0, (1, 2, 3, 4), None), (1, (1, 3, 5, 7), None),
                                       (2, (1, 2, 2, 3), image.FLOODING)):
            profile, _, _, data = tables(env, small_layered(env, phase_start=starts,
                                                            schedule=schedule))
            await klwide.load(env, ring, slot, data, label=f"load slot {slot}")
            profiles[slot] = profile
        hard, _, _, data = tables(env, small_layered(env, z=16, phase_start=(1, 2, 5, 6)), "hard")
        await klwide.load(env, ring, 3, data, label="load slot 3, bring-up tables")
        profiles[3] = hard
        await ring.collect()

        plan = [(0, 4), (2, 3), (1, 3), (0, 2), (3, 2), (2, 2), (1, 5), (0, 4), (3, 2), (0, 1),
                (1, 3)]
        for slot, max_iter in plan:
            profile = profiles[slot]
            if slot == 3:
                samples = kltb.transmission_samples(env, profile, kltb.random_codeword(env, profile))
            else:
                samples = kltraffic.samples(env, profile)
            job = await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                         label=f"slot {slot} MAX_ITER {max_iter}", doorbell=False)
            if slot == 3:
                check(job.expected.record.iterations == 2, "model: clean codeword must stop at 2")
        await ring.doorbell()
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test(skip=int(os.environ.get("KL_GF_M_MAX", 4)) < 6)
async def gf64_phase_waits(dut):
    """GF(64) layered decodes, whose 576-word phase images make every phase switch wait.

    A flooding GF(16) decode of another slot runs between them, and a clean
    codeword on bring-up tables stops at iteration 2 while the sets of its
    second phase have loaded from layer 0 of iteration 1.
    """
    env = await kltb.start(dut, "layered_gf64", delays=0.1)

    async def body():
        ring = env.ring(0)
        await ring.program()
        code = layered(klwide.small_code(env.rng, 6, z=32, phase_start=(1, 2, 3, 4)))
        code, _, _, data = klwide.image_bytes(env, code)
        await klwide.load(env, ring, 0, data, label="load GF(64) layered")
        clean = layered(klwide.small_code(env.rng, 6, z=16, phase_start=(1, 2, 3, 4)))
        clean, _, _, data = klwide.image_bytes(env, clean, "hard")
        await klwide.load(env, ring, 1, data, label="load GF(64) layered, bring-up tables")
        flooding, _, _, data = klwide.image_bytes(env, klwide.small_code(env.rng, 4, z=32))
        await klwide.load(env, ring, 2, data, label="load GF(16) flooding")
        await ring.collect()

        for number in range(2):
            before = await counters(env)
            job = await kltb.post_decode(env, ring, 0, code, kltraffic.samples(env, code),
                                         max_iter=4, label=f"GF(64) layered {number}")
            check(job.expected.record.iterations == 4, "model: random samples converged")
            await ring.collect()
            loads, wait = await counted(env, before, f"GF(64) layered decode {number}, four phases")
            # every phase loads in the first round, and at least phases 1 to 3 in the second
            check(loads == 8 if number == 0 else loads >= 6,
                  f"{loads} set loads for a decode over four phases")
            check(0 < wait <= wait_bound(env, loads),
                  f"TABLE_WAIT {wait}, expected 1 to {wait_bound(env, loads)}")

            await kltb.post_decode(env, ring, 2, flooding, kltraffic.samples(env, flooding),
                                   max_iter=3, label=f"GF(16) flooding {number}")
            before = await counters(env)
            word = klwide.codeword(env, clean)
            job = await kltb.post_decode(env, ring, 1, clean,
                                         kltb.transmission_samples(env, clean, word), max_iter=8,
                                         label=f"GF(64) clean codeword {number}")
            check(job.expected.record.status == formats.OK and job.expected.record.iterations == 2,
                  "model: the clean codeword must stop at iteration 2")
            await ring.collect()
            loads, wait = await counted(env, before, f"GF(16) flooding and GF(64) clean {number}")
            check(wait <= wait_bound(env, loads), f"TABLE_WAIT {wait} above "
                                                  f"{wait_bound(env, loads)}")
        await env.finish()

    await env.run(body(), 300000)
