"""GF(64) table set loads that meet aborts and early stops on the wide-field build."""

import cocotb

import kltb
import klwide
import kltraffic
from kltb import check
from klmodel import formats, image
from test_phase_switch import TableLoadLog
from test_quiesce import quiet_after_record

SET_WORDS = 288


def load_ends(log, start, before):
    """Cycles after start at which TABLE_LOADS first read before + 1, before + 2 and so on."""
    ends = []
    for cycle, value in log.samples:
        while value > before + len(ends):
            ends.append(cycle - start)
    return ends


async def sample_reads_done(env, job, profile):
    end = job.descriptor.src + 16 * formats.sample_beats(job.descriptor.e, profile.m)
    await kltraffic.wait_until(
        env, lambda: any(address < end <= address + 16 * length
                         for _, address, length, _ in env.reads_seen[-16:]),
        what="last sample burst")


@cocotb.test()
async def abort_during_set_load(dut):
    """ABORT in the middle of a 288-word set of a 576-word GF(64) phase image.

    First the ring whose decode the load serves is aborted. The load under way
    is cancelled, so TABLE_LOADS counts only the loads that ended before the
    abort, and the decode after it on the same slot must run on correct
    tables. Then another ring, whose
    encode waits on a held read, is aborted while the decode of the first ring
    loads a set; that load must go on, so the decode matches the model and
    TABLE_LOADS ends where it did without the abort. A reference round without
    an abort gives the cycles at which the loads end, and the memory has no
    random delays, so that the rounds repeat its timing.
    """
    env = await kltb.start(dut, "wide_abort_set_load")

    async def body():
        decodes = env.ring(0)
        others = env.ring(1)
        await decodes.program()
        await others.program()
        profile = klwide.rate_two_thirds(env.rng, 6, z=32, phase_start=(1, 2, 3, 4))
        _, _, _, data = klwide.image_bytes(env, profile)
        await klwide.load(env, decodes, 0, data, label="load GF(64)")
        encoded = klwide.small_code(env.rng, 6, z=32)
        _, _, _, data = klwide.image_bytes(env, encoded)
        await klwide.load(env, others, 1, data, label="load GF(64) for encodes")
        await env.wait_all()
        writes = kltraffic.RegisterWrites(env)

        async def settle():
            # the same job before every round leaves the banks in the same state
            await kltb.post_decode(env, decodes, 0, profile, kltraffic.samples(env, profile),
                                   max_iter=6, label="settling decode")
            await env.wait_all()

        async def decode(label):
            job = await kltb.post_decode(env, decodes, 0, profile, kltraffic.samples(env, profile),
                                         max_iter=6, label=label)
            rung = writes.taken(decodes.reg(kltb.DESC_PROD))[-1][0]
            check(job.expected.record.iterations == 6, "model: random samples converged")
            return job, rung

        # reference round
        await settle()
        before = await env.read(kltb.TABLE_LOADS)
        log = TableLoadLog(env, step=1)
        _, rung = await decode("reference")
        await env.wait_all()
        await log.stop()
        total = await env.read(kltb.TABLE_LOADS) - before
        ends = load_ends(log, rung, before)
        env.log.info("reference decode: %d set loads, ending %s cycles after the doorbell", total, ends)
        check(total >= 6, f"only {total} table set loads in six iterations over four phases")
        # a set load broadcasts one word a cycle, so each load runs at this point
        check(image.set_words(env.msg_w, env.gf_m_max) == (SET_WORDS, SET_WORDS),
              f"sets of {image.set_words(env.msg_w, env.gf_m_max)} words on this build")
        gaps = [later - earlier for earlier, later in zip(ends, ends[1:])]
        check(all(gap >= SET_WORDS for gap in gaps),
              f"set loads ending at {ends} cycles after the doorbell, closer than {SET_WORDS}")
        middles = [end - SET_WORDS // 2 for end in ends if end > SET_WORDS]
        check(len(middles) >= 5, f"set loads ending at {ends} cycles after the doorbell")

        # abort of the ring whose decode the load serves
        control = decodes.reg(kltb.RING_CTRL)
        for number, middle in enumerate(middles[:3]):
            await settle()
            before = await env.read(kltb.TABLE_LOADS)
            job, rung = await decode(f"aborted {number}")
            kltraffic.expect_aborted(job)
            await kltraffic.at_cycle(env, rung + middle)
            env.log.info("ABORT of ring 0 written %d cycles after the doorbell", env.cycle() - rung)
            await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
            await kltraffic.poll(env, control, 0x3, 0)
            await env.wait_all()

            # the load under way serves no job after the abort, so it is cancelled and not counted
            counted = await env.read(kltb.TABLE_LOADS) - before
            finished = len([end for end in ends if end < middle])
            env.log.info("%d set loads counted in the aborted round, %d of the reference ended "
                         "before the abort", counted, finished)
            check(counted == finished,
                  f"aborted round {number}: {counted} set loads counted, {finished} ended before "
                  f"the abort in the reference round")
            await env.write(control, kltb.RING_ENABLE)
            await kltb.post_decode(env, decodes, 0, profile, kltraffic.samples(env, profile),
                                   max_iter=6, label=f"decode after abort {number}")
            await env.wait_all()

        # abort of another ring while the load runs on
        other_control = others.reg(kltb.RING_CTRL)
        for number, middle in enumerate(middles[-2:]):
            await settle()
            before = await env.read(kltb.TABLE_LOADS)
            job, rung = await decode(f"running beside abort {number}")
            await sample_reads_done(env, job, profile)
            information = env.rng.integers(0, 64, size=encoded.k)
            encode = await klwide.encode(env, others, 1, encoded, information, doorbell=False,
                                         label=f"held encode {number}")
            kltraffic.expect_aborted(encode)
            gate = kltraffic.hold_reads(env, encode.descriptor.src, 16)
            await others.doorbell()
            await gate.wait()
            check(env.cycle() < rung + middle,
                  f"the encode's read came {env.cycle() - rung} cycles after the doorbell, "
                  f"after the load chosen at {middle}")
            await kltraffic.at_cycle(env, rung + middle)
            jobs = (await env.read(others.reg(kltb.RING_STATUS))) >> 16 & 0xFF
            check(jobs == 1, f"ring 1 has {jobs} jobs in flight at the abort")
            env.log.info("ABORT of ring 1 written %d cycles after ring 0's doorbell",
                         env.cycle() - rung)
            await env.write(other_control, kltb.RING_ENABLE | kltb.RING_ABORT)
            await env.cycles(40)
            gate.release()
            await kltraffic.poll(env, other_control, 0x3, 0)
            await env.wait_all()
            await env.write(other_control, kltb.RING_ENABLE)
            loads = await env.read(kltb.TABLE_LOADS) - before
            check(loads == total, f"{loads} set loads in a round with ring 1 aborted, {total} without")
        writes.stop()
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def converge_while_vn_set_loads(dut):
    """A Z = 16 GF(64) decode stops in the first check-node pass of phase 1.

    Its variable-node set is loading then, so the load must stop, QUIET must
    read 1 from 16 cycles after the record's write response (the bound
    checkers check every enable), and the next job, on another profile, must
    decode correctly.
    """
    env = await kltb.start(dut, "wide_converge_in_load", delays=0.1)

    async def body():
        responses = kltraffic.WriteResponses(env)
        ring = env.ring(2, size=8, cpl_size=8)
        await ring.program()
        profile = klwide.small_code(env.rng, 6, z=16, phase_start=(1, 2, 3, 4))
        _, _, _, data = klwide.image_bytes(env, profile, "hard")
        await klwide.load(env, ring, 0, data, label="load GF(64) Z = 16, bring-up tables")
        other = klwide.rate_two_thirds(env.rng, 5, z=32, phase_start=(1, 2, 3, 4))
        _, _, _, data = klwide.image_bytes(env, other)
        await klwide.load(env, ring, 1, data, label="load GF(32)")
        await ring.collect()
        identifier = responses.record_id(ring)
        before = await env.read(kltb.TABLE_LOADS)

        def records():
            return len([1 for _, bid in responses.seen if bid == identifier])

        # alone, then with the next job posted behind it
        for round_number in range(3):
            word = klwide.codeword(env, profile)
            count = records()
            job = await kltb.post_decode(env, ring, 0, profile,
                                         kltb.transmission_samples(env, profile, word), max_iter=8,
                                         doorbell=round_number == 0,
                                         label=f"round {round_number} stop in phase 1")
            check(job.expected.record.status == formats.OK and job.expected.record.iterations == 2,
                  "model: the clean codeword must stop at iteration 2, the first of phase 1")
            if round_number == 0:
                await quiet_after_record(env, ring, responses, identifier, count,
                                         "decode stopping while its variable-node set loads")
                # both sets of phase 0 and the check-node set of phase 1 complete, and the
                # variable-node set of phase 1 stops unfinished, so it is not counted
                loads = await env.read(kltb.TABLE_LOADS) - before
                check(loads == 3, f"{loads} set loads counted for a first decode that stops in the "
                                  f"first check-node pass of phase 1, expected 3")
            next_slot = 1 if round_number < 2 else 0
            next_profile = other if next_slot == 1 else profile
            await kltb.post_decode(env, ring, next_slot, next_profile,
                                   kltraffic.samples(env, next_profile),
                                   max_iter=int(env.rng.integers(2, 6)),
                                   label=f"round {round_number} next job on slot {next_slot}")
            await quiet_after_record(env, ring, responses, identifier, count + 1, "the next job")
        await env.finish()

    await env.run(body(), 300000)
