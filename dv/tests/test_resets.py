"""Reset in the middle of traffic, each followed by an access in the first cycle and new jobs.

Without HALT the memory is reset together with the block, as the HALT and
reset section of the specification requires. After HALT has reached IDLE
the block is reset alone and the memory keeps running.
"""

import cocotb

import kltb
import kltraffic
from kltb import check
from kltraffic import descriptor_address

DELAYS = 0.2


async def setup(env, number, slot):
    ring = env.ring(number, size=8, cpl_size=8)
    await ring.program()
    profile, _, _, data = kltraffic.small_profile(env)
    await kltb.load_profile(env, ring, slot, data)
    await ring.collect()
    return ring, profile


async def after_reset(env, where, number, slot):
    """Reset values, then a load, a decode and an encode checked against the model."""
    status = await env.read(kltb.STATUS)
    check(status == kltb.STATUS_IDLE | kltb.STATUS_QUIET,
          f"{where}: STATUS 0x{status:x} after reset")
    state = await env.read(kltb.PROFILE_STATUS)
    check(state == 0, f"{where}: PROFILE_STATUS 0x{state:08x} after reset")
    for ring_number in range(4):
        control = await env.read(kltb.ring_register(ring_number, kltb.RING_CTRL))
        in_flight = await env.read(kltb.ring_register(ring_number, kltb.RING_STATUS))
        check(control == 0 and in_flight == 0,
              f"{where}: ring {ring_number} RING_CTRL 0x{control:x} RING_STATUS 0x{in_flight:x}")
    env.delays(DELAYS)
    ring, profile = await setup(env, number, slot)
    await kltb.post_decode(env, ring, slot, profile, kltraffic.samples(env, profile), max_iter=3,
                           harq_out=True, label=f"decode after reset {where}")
    await kltb.post_encode(env, ring, slot, profile, kltraffic.information(env, profile),
                           label=f"encode after reset {where}")
    await env.finish()


@cocotb.test()
async def during_descriptor_fetch(dut):
    env = await kltb.start(dut, "resets_fetch", delays=DELAYS, watch_resets=True)

    async def body():
        ring, profile = await setup(env, 1, 0)
        gate = kltraffic.hold_reads(env, descriptor_address(ring, ring.prod) + 16, 16)
        await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile), max_iter=3)
        await gate.wait()
        await env.cycles(int(env.rng.integers(0, 8)))
        await kltraffic.reset_and_access(env, memory_too=True)
        gate.release()
        await after_reset(env, "during a descriptor fetch", 1, 0)

    await env.run(body(), 150000)


@cocotb.test()
async def during_sample_read(dut):
    env = await kltb.start(dut, "resets_samples", delays=DELAYS, watch_resets=True)

    async def body():
        ring, profile = await setup(env, 2, 3)
        job = await kltb.post_decode(env, ring, 3, profile, kltraffic.samples(env, profile),
                                     max_iter=3, doorbell=False)
        beats = (profile.n * profile.m + 31) // 32
        gate = kltraffic.hold_reads(env, job.descriptor.src + 16 * (beats // 2), 16)
        await ring.doorbell()
        await gate.wait()
        await kltraffic.reset_and_access(env, memory_too=True, write=True)
        gate.release()
        await after_reset(env, "during the sample read", 2, 3)

    await env.run(body(), 150000)


@cocotb.test()
async def during_decode(dut):
    """Reset in the first iterations, where a phase switch every iteration keeps a bank loading."""
    env = await kltb.start(dut, "resets_decode", delays=DELAYS, watch_resets=True)

    async def body():
        ring = env.ring(0, size=8, cpl_size=8)
        await ring.program()
        profile, _, _, data = kltraffic.small_profile(env, phase_start=(1, 2, 3, 4))
        await kltb.load_profile(env, ring, 1, data)
        await ring.collect()
        job = await kltb.post_decode(env, ring, 1, profile, kltraffic.samples(env, profile),
                                     max_iter=32)
        end = job.descriptor.src + 16 * ((profile.n * profile.m + 31) // 32)
        await kltraffic.wait_until(
            env, lambda: any(address < end <= address + 16 * length
                             for _, address, length, _ in env.reads_seen),
            what="last sample burst")
        await env.cycles(int(env.rng.integers(100, 500)))
        loads = await env.read(kltb.TABLE_LOADS)
        env.log.info("reset with %d phase images loaded into the lanes", loads)
        result = job.descriptor.dst
        written = [address for _, address, _ in env.write_log if result <= address < result + 64]
        check(not written, "the decode had already written its result, so the reset did not hit it")
        await kltraffic.reset_and_access(env, memory_too=True)
        await after_reset(env, "during a decode", 0, 1)

    await env.run(body(), 150000)


@cocotb.test()
async def during_table_load(dut):
    env = await kltb.start(dut, "resets_table_load", delays=DELAYS, watch_resets=True)

    async def body():
        ring = env.ring(3, size=8, cpl_size=8)
        await ring.program()
        _, _, _, data = kltraffic.small_profile(env)
        load = await kltb.load_profile(env, ring, 2, data)
        middle = load.descriptor.src + len(data) // 2
        await kltraffic.wait_until(
            env, lambda: any(address >= middle for _, address, _, _ in env.reads_seen),
            what="image read past its middle")
        await env.cycles(int(env.rng.integers(0, 40)))
        await kltraffic.reset_and_access(env, memory_too=True, write=True)
        await after_reset(env, "during a table load", 3, 2)

    await env.run(body(), 150000)


@cocotb.test()
async def after_halt_in_result_write(dut):
    env = await kltb.start(dut, "resets_halt", delays=DELAYS, watch_resets=True)

    async def body():
        ring, profile = await setup(env, 1, 2)
        job = await kltb.post_decode(env, ring, 2, profile, kltraffic.samples(env, profile),
                                     max_iter=4, harq_out=True)
        result = job.descriptor.dst
        await kltraffic.wait_until(
            env,
            lambda: any(result <= address < result + 64 for _, address, _, _ in env.writes_seen),
            what="result write")
        await env.write(kltb.CTRL, 1)
        await kltraffic.poll(env, kltb.STATUS, kltb.STATUS_IDLE, kltb.STATUS_IDLE, step=4)
        writes = len(env.writes_seen)
        await env.cycles(100)
        check(len(env.writes_seen) == writes,
              "write burst issued while HALT was set and IDLE read 1")
        await kltraffic.reset_and_access(env, memory_too=False, write=True)
        check(await env.read(kltb.CTRL) == 0, "CTRL.HALT survived the reset")
        await after_reset(env, "after HALT reached IDLE", 1, 2)

    await env.run(body(), 150000)
