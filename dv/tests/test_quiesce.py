"""STATUS.QUIET and BUSY around the end of decodes, aborts, failed jobs and profile loads.

Each job is held in flight by keeping back the write response of its
completion record, so STATUS is read while the job certainly has not
completed. Once that response is taken, QUIET must read 1 from
QUIET_CYCLES cycles on. The bound checker checks the enables themselves
cycle by cycle.
"""

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import formats
from kltraffic import record_address

QUIET_CYCLES = 16


async def in_flight(env, ring, where):
    """STATUS shows BUSY and not QUIET while the ring has a job in flight."""
    status = await env.read(kltb.STATUS)
    jobs = (await env.read(ring.reg(kltb.RING_STATUS))) >> 16 & 0xFF
    check(jobs, f"{where}: the job completed before STATUS could be checked")
    check(status & (kltb.STATUS_BUSY | kltb.STATUS_QUIET) == kltb.STATUS_BUSY,
          f"{where}: STATUS 0x{status:x} with a job in flight, expected BUSY and not QUIET")


async def end_of_job(env, ring, job, where, responses, before=None):
    """Hold the job's record response, check STATUS, release it and time QUIET."""
    gate = kltraffic.ResponseGate(env, record_address(ring, ring.cpl_cons), 16)
    if before is not None:
        await before()
    await gate.wait()
    await env.cycles(int(env.rng.integers(20, 80)))
    await in_flight(env, ring, f"{where}, record response held")
    identifier = responses.record_id(ring)
    gate.release()
    await kltraffic.wait_until(env, lambda: (responses.last(identifier) or 0) > gate.cycle_reached,
                               what="record response")
    taken = responses.last(identifier)
    await env.cycles(max(0, taken + QUIET_CYCLES - env.cycle()))
    status = await env.read(kltb.STATUS)
    check(status & (kltb.STATUS_BUSY | kltb.STATUS_QUIET) == kltb.STATUS_QUIET,
          f"{where}: STATUS 0x{status:x} read from {QUIET_CYCLES} cycles after the last record "
          f"response (cycle {taken}), expected QUIET and not BUSY")
    await ring.collect()
    check(job.record is not None, f"{where}: no record")


@cocotb.test()
async def quiet_after_each_kind_of_job(dut):
    env = await kltb.start(dut, "quiesce", delays=0.2)

    async def body():
        responses = kltraffic.WriteResponses(env)
        status = await env.read(kltb.STATUS)
        check(status == kltb.STATUS_IDLE | kltb.STATUS_QUIET, f"STATUS 0x{status:x} after reset")
        ring = env.ring(1, size=8, cpl_size=8)
        await ring.program()

        # profile load
        profile, _, _, data = kltraffic.small_profile(env)
        job = await kltb.load_profile(env, ring, 0, data, doorbell=False)
        await end_of_job(env, ring, job, "profile load", responses, ring.doorbell)

        # ordinary decode, also checked in the middle of its iterations
        job = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                     max_iter=20, doorbell=False)

        async def decoding():
            await ring.doorbell()
            await kltraffic.wait_consumed(env, ring, ring.prod)
            await env.cycles(300)
            await in_flight(env, ring, "decode in its iterations")

        await end_of_job(env, ring, job, "decode", responses, decoding)

        # aborted decode
        job = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                     max_iter=32, doorbell=False)
        kltraffic.expect_aborted(job)

        async def abort():
            await ring.doorbell()
            await kltraffic.wait_consumed(env, ring, ring.prod)
            await env.cycles(int(env.rng.integers(100, 600)))
            await in_flight(env, ring, "decode before the abort")
            await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE | kltb.RING_ABORT)

        await end_of_job(env, ring, job, "aborted decode", responses, abort)
        await kltraffic.poll(env, ring.reg(kltb.RING_CTRL), 0x3, 0)
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)

        # sample read error
        job = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                     max_iter=5, status=formats.DMA_READ_ERR, doorbell=False)
        env.read_errors.append((job.descriptor.src + 16, job.descriptor.src + 32))
        await end_of_job(env, ring, job, "decode with a read error", responses, ring.doorbell)
        env.read_errors.clear()

        # bad descriptor fields
        job = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                     max_iter=33, doorbell=False)
        check(job.expected.record.status == formats.DESC_INVALID, "model status for MAX_ITER 33")
        await end_of_job(env, ring, job, "decode with MAX_ITER 33", responses, ring.doorbell)

        # encode
        job = await kltb.post_encode(env, ring, 0, profile, kltraffic.information(env, profile),
                                     doorbell=False)
        await end_of_job(env, ring, job, "encode", responses, ring.doorbell)
        await env.finish()

    await env.run(body(), 200000)
