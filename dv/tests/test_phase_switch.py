"""Phase switches while the next job's tables load, and table loads that meet profile loads."""

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import image


@cocotb.test()
async def switch_on_last_iteration(dut):
    env = await kltb.start(dut, "phase_switch", delays=0.15)

    async def body():
        ring = env.ring(0, size=16, cpl_size=16)
        await ring.program()
        base = kltb.fit_profile(kltb.default_profile(env.rng), env.lanes, env.edges)
        profiles = []
        for slot, starts in ((0, (1, 2, 3, 4)), (1, (1, 5, 9, 13)), (2, (1, 2, 2, 3))):
            profile = image.Profile(**{**base.__dict__, "phase_start": starts})
            _, _, _, data = kltb.image_for(env, profile=profile)
            await kltb.load_profile(env, ring, slot, data, label=f"load slot {slot}")
            profiles.append(profile)

        # clean codeword on bring-up tables: the stop comes in the first pass of phase 1
        hard = image.Profile(**{**base.__dict__, "phase_start": (1, 2, 5, 6)})
        await kltb.load_profile(env, ring, 3, kltb.hard_image(env, hard)[3], label="bring-up tables")

        plan = [(0, 4), (1, 2), (0, 3), (2, 3), (1, 5), (0, 2), (2, 2), (0, 4), (3, 2), (1, 1), (0, 4)]
        for slot, max_iter in plan:
            profile = hard if slot == 3 else profiles[slot]
            if slot == 3:
                samples = kltb.transmission_samples(env, profile, kltb.random_codeword(env, profile))
            else:
                samples = kltb.random_samples(env.rng, profile.n, profile.m)
            await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                   label=f"slot {slot} MAX_ITER {max_iter}")
        await env.finish()

    await env.run(body(), 400000)


class TableLoadLog:
    """TABLE_LOADS read every few cycles, as (cycle, value), until stopped."""

    def __init__(self, env, step=16):
        self.env = env
        self.step = step
        self.samples = []
        self.running = True
        self.task = cocotb.start_soon(self._poll())

    async def _poll(self):
        while self.running:
            value = await self.env.read(kltb.TABLE_LOADS)
            self.samples.append((self.env.cycle(), value))
            await self.env.cycles(self.step)

    async def stop(self):
        self.running = False
        await self.task

    def loads_between(self, first, last):
        """Table loads counted between two reads that both fall inside first..last."""
        inside = [value for cycle, value in self.samples if first <= cycle <= last]
        return inside[-1] - inside[0] if len(inside) > 1 else 0


def image_reads(env, load, since=0):
    """First and last cycle of the AR requests for a LOAD_PROFILE's image."""
    start = load.descriptor.src
    end = start + image.image_size(env.msg_w)
    cycles = [cycle for cycle, address, _, _ in env.reads_seen[since:] if start <= address < end]
    check(cycles, f"no image read seen for {load.label}")
    return cycles[0], cycles[-1]


@cocotb.test()
async def table_loads_during_profile_load(dut):
    """Decodes switch phases every iteration while profile loads of other slots run."""
    env = await kltb.start(dut, "phase_switch_profile_load", delays=0.1)

    async def body():
        decodes = env.ring(0)
        loads = env.ring(1)
        await decodes.program()
        await loads.program()
        profile, _, _, data = kltraffic.small_profile(env, z=64, phase_start=(1, 2, 3, 4))
        await kltb.load_profile(env, decodes, 0, data, label="load slot 0")
        await env.wait_all()

        # three decodes that load a phase in each of their first iterations
        for number in range(3):
            await kltb.post_decode(env, decodes, 0, profile, kltraffic.samples(env, profile),
                                   max_iter=8, label=f"slot 0 decode {number}", doorbell=False)
        await decodes.doorbell()
        await kltraffic.wait_consumed(env, decodes, decodes.prod)
        log = TableLoadLog(env)
        since = len(env.reads_seen)

        # loads of two other slots, each followed by a decode held until it ends
        jobs = []
        for slot in (2, 3):
            other, _, _, data = kltraffic.small_profile(env, z=32, phase_start=(1, 2, 2, 3))
            load = await kltb.load_profile(env, loads, slot, data, label=f"load slot {slot}")
            await kltb.post_decode(env, loads, slot, other, kltraffic.samples(env, other),
                                   max_iter=3, label=f"slot {slot} decode")
            jobs.append(load)
        await env.wait_all()
        await log.stop()

        # the stimulus is only worth something if a table load ended inside an image read
        overlaps = []
        for load in jobs:
            first, last = image_reads(env, load, since)
            overlaps.append(log.loads_between(first, last))
            env.log.info("%s: image read from cycle %d to %d, %d table loads meanwhile",
                         load.label, first, last, overlaps[-1])
        check(any(overlaps), "no table load ended while a profile image was read")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def profile_load_behind_preloaded_job(dut):
    """LOAD_PROFILE of a slot whose queued decode has its first phase in the idle bank.

    A long decode of slot 0 runs, a decode of slot 1 waits behind it with its
    first phase loading or loaded, and a LOAD_PROFILE of slot 1 is accepted.
    The queued decode must still run on the tables it was accepted with, and
    the decode after the load on the new ones.
    """
    env = await kltb.start(dut, "phase_switch_preloaded", delays=0.1)

    async def body():
        ring = env.ring(0)
        await ring.program()
        long_code, _, _, data = kltraffic.small_profile(env, z=64, phase_start=(1, 1, 1, 1))
        await kltb.load_profile(env, ring, 0, data, label="load slot 0")
        # every decode of slot 1 ends in phase 3, so phase 0 is loaded again each round
        code, _, _, old = kltraffic.small_profile(env, z=32, phase_start=(1, 2, 3, 4))
        _, _, _, new = kltb.image_for(env, profile=code, designed=False)
        await kltb.load_profile(env, ring, 1, old, label="load slot 1")
        await env.wait_all()

        for round_number, delay in enumerate((0, 60, 300)):
            samples = kltraffic.samples(env, code)
            await kltb.post_decode(env, ring, 0, long_code, kltraffic.samples(env, long_code),
                                   max_iter=6, label=f"round {round_number} long decode")
            await kltb.post_decode(env, ring, 1, code, samples, max_iter=4,
                                   label=f"round {round_number} decode before the reload")
            await kltraffic.wait_consumed(env, ring, ring.prod)
            await env.cycles(delay)
            tables = new if round_number % 2 == 0 else old
            await kltb.load_profile(env, ring, 1, tables, label=f"round {round_number} reload")
            await kltb.post_decode(env, ring, 1, code, samples, max_iter=4,
                                   label=f"round {round_number} same samples after the reload")
            await env.wait_all()
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def abort_during_preload_of_reloaded_slot(dut):
    """ABORT of a ring whose queued decode of slot 1 has its first phase loading.

    The running decode of slot 0 has one phase, so the queued decode's first
    phase loads into the idle bank soon after the running one starts. A
    LOAD_PROFILE of slot 1 waits on another ring behind the queued decode. The
    aborted jobs complete soon after the ABORT, so the profile load may start
    while the lane tables still load from the slot it overwrites. A first round
    without an abort finds, from TABLE_LOADS, when that preload ends, and the
    ABORT is swept across the cycles before it. The memory has no random delays,
    so that the rounds repeat the timing of the first.
    """
    env = await kltb.start(dut, "phase_switch_abort_preload")

    async def body():
        decodes = env.ring(2)
        loads = env.ring(3)
        await decodes.program()
        await loads.program()
        long_code, _, _, data = kltraffic.small_profile(env, z=64, phase_start=(1, 1, 1, 1))
        await kltb.load_profile(env, decodes, 0, data, label="load slot 0")

        # the held decode ends in phase 2, so that no bank keeps phase 0 of slot 1
        code, _, _, old = kltraffic.small_profile(env, z=32, phase_start=(1, 2, 3, 4))
        _, _, _, new = kltb.image_for(env, profile=code, designed=False)
        await kltb.load_profile(env, loads, 1, old, label="load slot 1")
        await env.wait_all()

        writes = kltraffic.RegisterWrites(env)
        control = decodes.reg(kltb.RING_CTRL)
        preload_end = None
        for number, lead in enumerate([None] + list(range(140, 40, -15))):
            if lead is None:
                log = TableLoadLog(env, step=1)
                loaded = await env.read(kltb.TABLE_LOADS)
            running = await kltb.post_decode(env, decodes, 0, long_code,
                                             kltraffic.samples(env, long_code), max_iter=4,
                                             label=f"round {number} running", doorbell=False)
            queued = await kltb.post_decode(env, decodes, 1, code, kltraffic.samples(env, code),
                                            max_iter=3, label=f"round {number} queued")
            rung = writes.taken(decodes.reg(kltb.DESC_PROD))[-1][0]
            await kltraffic.wait_consumed(env, decodes, decodes.prod)
            tables = new if number % 2 == 0 else old
            await kltb.load_profile(env, loads, 1, tables, label=f"round {number} reload")
            await kltb.post_decode(env, loads, 1, code, kltraffic.samples(env, code), max_iter=3,
                                   label=f"round {number} held behind the reload")
            if lead is None:
                # The running decode loads its two table sets, and the queued
                # decode's first phase follows as the third and fourth set loads.
                await env.wait_all()
                await log.stop()
                ends = [cycle for cycle, value in log.samples if value >= loaded + 4]
                check(ends, "fewer than four table set loads in the first round")
                preload_end = ends[0] - rung
                env.log.info("fourth table set load of the round ended by %d cycles after the doorbell",
                             preload_end)
                continue

            kltraffic.expect_aborted(running)
            kltraffic.expect_aborted(queued)
            await kltraffic.at_cycle(env, rung + preload_end - lead)
            env.log.info("round %d: ABORT written %d cycles before the preload ends", number,
                         rung + preload_end - env.cycle())
            await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
            await kltraffic.poll(env, control, 0x3, 0)
            await env.wait_all()
            await env.write(control, kltb.RING_ENABLE)
        writes.stop()
        await env.finish()

    await env.run(body(), 400000)
