"""HARQ reads of later decodes against a HARQ write held by a profile load."""

import cocotb
from cocotb.triggers import ClockCycles

import kltb
import klmemory
import kltraffic
from kltb import check
from klmodel import formats, image, ratematch

# Every image burst of the reload waits this long before its first beat, so
# that the load stays pending while both later jobs are fetched. The memory
# serves one read burst at a time, so the other readers wait behind it too.
IMAGE_BURST_WAIT = 24

VALID, LOAD_PENDING, HELD_JOB = 1, 2, 4


class SlowImage:
    """Holds back the first beat of every read burst that starts inside a covered range."""

    def __init__(self, env, wait):
        self.env = env
        self.wait = wait
        self.ranges = []
        self.bursts = 0
        self.position = len(env.reads_seen)
        starts = set()
        reader = env.ram.read_if
        inner = reader._read

        async def read(address, length):
            while self.position < len(env.reads_seen):
                first = env.reads_seen[self.position][1]
                self.position += 1
                if any(start <= first < end for start, end in self.ranges):
                    starts.add(first)
            if address in starts:
                starts.discard(address)
                self.bursts += 1
                await ClockCycles(env.dut.clk, self.wait)
            return await inner(address, length)

        reader._read = read

    def cover(self, start, length):
        self.ranges.append((start, start + length))


class Scene:
    """Two rings, slots 0 and 1 on one code, and a HARQ buffer X of a first transmission."""

    def __init__(self, env):
        self.env = env

    async def setup(self):
        env = self.env
        self.memory = klmemory.SlowMemory(env)
        self.memory.set(read_chance=0.1, read_wait=12, b_wait_low=1, b_wait=12)
        self.ports = klmemory.PortMonitor(env)
        self.slow = SlowImage(env, IMAGE_BURST_WAIT)
        self.first = env.ring(0)
        self.second = env.ring(1)
        await self.first.program()
        await self.second.program()

        profile, _, fe, data = kltb.image_for(env, designed=True)
        self.profile = profile
        for slot in (0, 1):
            load = await kltb.load_profile(env, self.first, slot, data,
                                           label=f"load of slot {slot}")
            check(load.expected.record.status == formats.OK,
                  f"model refused the image of slot {slot}")

        # the reload keeps the code and the frontend tables and changes the phase tables
        phases = [image.random_phase_tables(env.rng, env.msg_w, profile.m, env.gf_m_max)
                  for _ in range(4)]
        self.reload_image = image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)

        self.t = ratematch.circular_buffer(profile, 0, 0).size
        self.codeword = kltb.random_codeword(env, profile)
        self.harq = env.alloc(profile.n, "HARQ buffer X")
        await self.decode(self.second, 1, "transmission 1", 0, self.t // 2, harq_out=True)
        await env.wait_all()

    async def decode(self, ring, slot, label, k0, e, harq_in=False, harq_out=False, **options):
        env = self.env
        samples = kltb.transmission_samples(env, self.profile, self.codeword, 0, 0, k0, e, ebn0=0.5)
        harq = self.harq if harq_in or harq_out else None
        return await kltb.post_decode(env, ring, slot, self.profile, samples, max_iter=4, k0=k0,
                                      e=e, harq_in=harq_in, harq_out=harq_out, harq=harq,
                                      label=label, **options)

    async def slot_state(self, slot):
        return await kltb.profile_status(self.env, slot)

    async def reload_and_hold(self, load_status=None):
        """A slow reload of slot 0 and decode A with HARQ_OUT to X held behind it on ring 0."""
        env = self.env
        ring = self.first
        options = {} if load_status is None else {"status": load_status}
        self.load = await kltb.load_profile(env, ring, 0, self.reload_image,
                                            label="reload of slot 0", doorbell=False, **options)
        self.slow.cover(self.load.descriptor.src, len(self.reload_image))
        await ring.doorbell()
        await kltraffic.wait_consumed(env, ring, ring.prod)
        self.load_accepted = env.cycle()
        await env.cycles(20)

        self.held = await self.decode(ring, 0, "decode A", self.t // 3, self.t // 2, harq_out=True,
                                      status=formats.ABORTED if load_status else None)
        await kltraffic.wait_consumed(env, ring, ring.prod)
        state = await self.slot_state(0)
        check(state & (LOAD_PENDING | HELD_JOB) == LOAD_PENDING | HELD_JOB,
              f"slot 0 state 0x{state:02x} after decode A was accepted, expected a pending load "
              f"and a held job")
        await env.cycles(300)

    async def post_later(self, post):
        """Post a job of ring 1 through post() and wait until it is accepted with A still held."""
        env = self.env
        job = await post()
        await kltraffic.wait_consumed(env, self.second, self.second.prod)
        accepted = env.cycle()
        state = await self.slot_state(0)
        check(state & (LOAD_PENDING | HELD_JOB) == LOAD_PENDING | HELD_JOB,
              f"slot 0 state 0x{state:02x} when {job.label} was accepted, so decode A was no "
              f"longer held and the case was not reached")
        return job, accepted

    async def all_records(self):
        """Wait until every job has its record, before any record is checked."""
        env = self.env
        for ring in (self.first, self.second):
            await kltraffic.wait_produced(env, ring, len(ring.pending), limit=60000)

    def harq_reads(self, since):
        """Cycles at which the block raised ARVALID for a read inside X, from since."""
        end = self.harq + self.profile.n
        return [cycle for cycle, address in self.ports.ar_issues
                if cycle >= since and self.harq <= address < end]

    def harq_writes(self, since):
        """(AW cycle, B cycle, address, beats) of every write burst into X taken from since."""
        end = self.harq + self.profile.n
        writes = self.env.writes_seen
        responses = self.ports.response_cycles(writes)
        return [(cycle, response, address, beats)
                for (cycle, address, beats, _), response in zip(writes, responses)
                if cycle >= since and self.harq <= address < end]

    def unwritten(self, writes):
        """Beats of X that none of the write bursts covers."""
        lines = set(range(self.harq, self.harq + self.profile.n, 16))
        for _, _, address, beats in writes:
            lines -= set(range(address, address + 16 * beats, 16))
        return len(lines)

    def first_read(self, buffer_address, since):
        reads = [cycle for cycle, address in self.ports.ar_issues
                 if cycle >= since and address == buffer_address & ~0xF]
        return reads[0] if reads else None

    def record_write(self, job):
        """Cycle at which the memory took the record write of a job, or None."""
        ring = job.ring
        address = ring.cpl_base + 16 * (job.index % ring.cpl_size)
        cycles = [cycle for cycle, start, _ in self.env.write_log
                  if start == address and cycle >= job.cycle_posted]
        return cycles[0] if cycles else None


@cocotb.test()
async def harq_in_behind_held_harq_out(dut):
    """Decode B with HARQ_IN from X, posted while decode A with HARQ_OUT to X is held."""
    env = await kltb.start(dut, "harq_order_held", delays=0.1)
    scene = Scene(env)

    async def body():
        await scene.setup()
        await scene.reload_and_hold()
        held = scene.held
        later, accepted = await scene.post_later(
            lambda: scene.decode(scene.second, 1, "decode B", 2 * scene.t // 3, scene.t // 2 + 11,
                                 harq_in=True, harq_out=True))
        await scene.all_records()

        writes = scene.harq_writes(held.cycle_posted)
        reads = scene.harq_reads(held.cycle_posted)
        check(reads, "no HARQ read of decode B seen")
        check(writes, "no HARQ write into X seen after decode A was posted")
        read = reads[0]
        env.log.info("B accepted near cycle %d, HARQ read issued at %d, X written (AW, B) at %s, "
                     "load accepted at %d, image bursts held %d", accepted, read,
                     [write[:2] for write in writes], scene.load_accepted, scene.slow.bursts)
        ahead = [write for write in writes if write[0] < read]
        check(ahead, f"decode B issued its HARQ read of X at cycle {read}, before any write into X "
                     f"since decode A was posted, so before decode A's HARQ write (bursts into X, "
                     f"B's own included, AW and B cycles: {[write[:2] for write in writes]}; the "
                     f"load's record at cycle {scene.record_write(scene.load)}, B's at "
                     f"{scene.record_write(later)})")
        missing = scene.unwritten(ahead)
        check(not missing, f"decode B issued its HARQ read of X at cycle {read}, while {missing} "
                           f"beats of decode A's HARQ write were still to come")
        late = [write[:2] for write in ahead if write[1] is None or write[1] >= read]
        check(not late, f"decode B issued its HARQ read of X at cycle {read}, before the write "
                        f"responses of decode A's HARQ bursts (AW and B cycles: {late})")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def decode_without_harq_in_passes(dut):
    """A decode and an encode of ring 1 without HARQ input pass the held decode A."""
    env = await kltb.start(dut, "harq_order_passing", delays=0.1)
    scene = Scene(env)

    async def body():
        await scene.setup()
        profile = scene.profile
        other = env.alloc(profile.n, "HARQ buffer of decode B")
        await scene.reload_and_hold()
        held = scene.held

        async def post_decode():
            samples = kltb.transmission_samples(env, profile, scene.codeword, 0, 0, 0, scene.t,
                                                ebn0=1.0)
            return await kltb.post_decode(env, scene.second, 1, profile, samples, max_iter=4,
                                          harq_out=True, harq=other, label="decode B")

        async def post_encode():
            information = env.rng.integers(0, 1 << profile.m, size=profile.k)
            return await kltb.post_encode(env, scene.second, 1, profile, information,
                                          label="encode C")

        later, _ = await scene.post_later(post_decode)
        encode, _ = await scene.post_later(post_encode)
        await scene.all_records()

        dispatched = scene.first_read(held.descriptor.src, held.cycle_posted)
        check(dispatched is not None, "no sample read of decode A seen")
        for job, buffer in ((later, later.descriptor.src), (encode, encode.descriptor.src)):
            started = scene.first_read(buffer, job.cycle_posted)
            check(started is not None, f"no input read of {job.label} seen")
            check(started < dispatched,
                  f"{job.label} began its input read at cycle {started}, after decode A's sample "
                  f"read at {dispatched}, so it did not pass the held decode")
            env.log.info("%s read its input at cycle %d, decode A at %d", job.label, started,
                         dispatched)
        check(not scene.harq_reads(held.cycle_posted),
              "a read of X was issued, and no job reads it")
        writes = scene.harq_writes(held.cycle_posted)
        check(writes and not scene.unwritten(writes)
              and all(write[1] is not None for write in writes),
              f"decode A's HARQ write of X not seen whole with its responses: "
              f"{[write[:3] for write in writes]}")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def abort_of_held_harq_out(dut):
    """Ring 0 aborted while decode A is held, and decode B then combines X as it was."""
    env = await kltb.start(dut, "harq_order_abort", delays=0.1)
    scene = Scene(env)

    async def body():
        await scene.setup()
        await scene.reload_and_hold(load_status=formats.ABORTED)
        held = scene.held
        # A writes nothing, and its record is compared on status, cookie, opcode and index
        held.expected.writes = []
        held.check_writes = True
        later, _ = await scene.post_later(
            lambda: scene.decode(scene.second, 1, "decode B", 2 * scene.t // 3, scene.t // 2 + 11,
                                 harq_in=True, harq_out=True))

        # B must not read X while A is held
        await env.cycles(200)
        ring = scene.first
        control = ring.reg(kltb.RING_CTRL)
        taken = kltraffic.RegisterWrites(env)
        state = await scene.slot_state(0)
        check(state & (LOAD_PENDING | HELD_JOB) == LOAD_PENDING | HELD_JOB,
              f"slot 0 state 0x{state:02x} just before the abort, expected a pending load and a "
              f"held job")
        await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
        aborted = taken.taken(control)[-1][0]
        taken.stop()
        await kltraffic.poll(env, control, kltb.RING_ABORT, 0)
        env.block.slots[0].valid = False
        await scene.all_records()

        reads = scene.harq_reads(held.cycle_posted)
        check(reads, "no HARQ read of decode B seen")
        check(reads[0] > aborted, f"decode B issued its HARQ read of X at cycle {reads[0]}, while "
                                  f"decode A with HARQ_OUT to X was held (abort taken at "
                                  f"{aborted})")
        early = [write[:2] for write in scene.harq_writes(held.cycle_posted) if write[0] < reads[0]]
        check(not early, f"write bursts into X before decode B's HARQ read at cycle {reads[0]}, "
                         f"though decode A was aborted while held: {early}")
        env.log.info("abort written at cycle %d, B's HARQ read issued at %d, its record at %s",
                     aborted, reads[0], scene.record_write(later))
        await env.finish()
        check(scene.load.record.status == formats.ABORTED, "the reload was not aborted")
        check(held.record.status == formats.ABORTED, "decode A was not aborted")
        state = await scene.slot_state(0)
        check(state & (VALID | LOAD_PENDING | HELD_JOB) == 0,
              f"slot 0 state 0x{state:02x} after the abort of its started load, expected invalid")

    await env.run(body(), 300000)
