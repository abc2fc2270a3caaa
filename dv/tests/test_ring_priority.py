"""Rings whose records wait behind their own long decode, and other rings that pass them."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge, SimTimeoutError, gather, with_timeout

import kltb
import kltraffic
from kltb import check
from klmodel import formats
from klmodel.formats import Descriptor
from klmodel.job import Block, Memory
from kltraffic import record_address

PASSING_CYCLES = 30000

# cycles the block may take to fetch once the fetch rule holds at the port
FETCH_ALLOWANCE = 32


def high(signal):
    return str(signal.value) == "1"


class Port:
    """Read requests, read bursts outstanding and write responses at the memory port, by cycle.

    A write response is matched to its burst through the AW requests of its
    ID, which the block sees answered in order.
    """

    def __init__(self, env):
        self.env = env
        self.requests = {}  # id: deque of (address, beats)
        self.reads = []  # (cycle, address, id)
        self.responses = []  # (cycle, address, beats)
        self.outstanding = {}  # id: read bursts whose last beat has not been taken
        self.ar_waiting = False  # an AR request held by the memory at this edge
        self.listeners = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle()
            self.ar_waiting = high(dut.m_axi_arvalid) and not high(dut.m_axi_arready)
            if high(dut.m_axi_arvalid) and high(dut.m_axi_arready):
                identifier = int(dut.m_axi_arid.value)
                self.reads.append((cycle, int(dut.m_axi_araddr.value), identifier))
                self.outstanding[identifier] = self.outstanding.get(identifier, 0) + 1
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                identifier = int(dut.m_axi_rid.value)
                self.outstanding[identifier] = self.outstanding.get(identifier, 0) - 1
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                queue = self.requests.get(int(dut.m_axi_bid.value))
                if queue:
                    address, beats = queue.popleft()
                    self.responses.append((cycle, address, beats))
                    for listener in self.listeners:
                        listener(cycle, address, beats)
                else:
                    self.env.protocol_errors.append(f"write response without a request at {cycle}")
            if high(dut.m_axi_awvalid) and high(dut.m_axi_awready):
                self.requests.setdefault(int(dut.m_axi_awid.value), deque()).append(
                    (int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value) + 1))
            for listener in self.listeners:
                listener(cycle, None, 0)

    def fetches(self, ring, index=None, since=0):
        """Cycles of the descriptor fetches of a ring (of one index when given)."""
        out = []
        for cycle, address, _ in self.reads:
            offset = address - ring.desc_base
            if cycle >= since and 0 <= offset < 32 * ring.size and offset % 32 == 0:
                if index is None or offset // 32 == index % ring.size:
                    out.append(cycle)
        return out

    def records(self, ring):
        """(cycle, record slot) of each write response of the ring's completion records."""
        return [(cycle, (address - ring.cpl_base) // 16) for cycle, address, _ in self.responses
                if ring.cpl_base <= address < ring.cpl_base + 16 * ring.cpl_size]


def transmissions_written(env, jobs):
    """Every buffer of the jobs has been written to memory."""
    return all(any(address <= at < address + len(data) for _, at, _ in env.write_log)
               for job in jobs for address, data in job.expected.writes)


def check_once(env, ring):
    """Each record slot of the ring was written once per record taken from it."""
    writes = kltraffic.record_cycles(env, ring)
    count = sum(len(cycles) for cycles in writes.values())
    check(count == len(ring.done),
          f"ring {ring.number}: {count} record writes for {len(ring.done)} jobs")


def check_ring_order(env, ring, jobs):
    """The jobs' records reached memory in acceptance order."""
    writes = kltraffic.record_cycles(env, ring)
    arrivals = [writes[job.record_slot][-1] for job in jobs]
    check(arrivals == sorted(arrivals),
          f"ring {ring.number}: records of indices {[job.index for job in jobs]} written at "
          f"cycles {arrivals}, not in acceptance order")
    return arrivals


async def in_flight(env, ring):
    return (await env.read(ring.reg(kltb.RING_STATUS))) >> 16 & 0xFF


async def two_codes(env, ring, mb=8, z=128):
    """A long code on slot 0 for decodes and a short one on slot 1 for encodes."""
    long_code, _, _, data = kltraffic.small_profile(env, mb=mb, z=z)
    await kltb.load_profile(env, ring, 0, data, label="load of the long code")
    short_code, _, _, data = kltraffic.small_profile(env)
    await kltb.load_profile(env, ring, 1, data, label="load of the short code")
    await env.wait_all()
    return long_code, short_code


async def long_decode_and_encodes(env, ring, long_code, short_code, encodes=3, max_iter=20):
    """A DECODE that runs max_iter iterations and encodes behind it, not yet announced."""
    decode = await kltb.post_decode(env, ring, 0, long_code, kltraffic.samples(env, long_code),
                                    max_iter=max_iter, label="long decode", doorbell=False)
    record = decode.expected.record
    check(record.iterations == max_iter and record.status == formats.NOT_CONVERGED,
          f"model: the noise decode ran {record.iterations} iterations "
          f"({formats.STATUS_NAMES[record.status]}), expected {max_iter} without converging")
    behind = []
    for number in range(encodes):
        behind.append(await kltb.post_encode(env, ring, 1, short_code,
                                             kltraffic.information(env, short_code),
                                             label=f"encode {number} behind the decode",
                                             doorbell=False))
    return decode, behind


@cocotb.test()
async def records_wait_behind_long_decode(dut):
    """Ring 3 posts a 20-iteration DECODE and three ENCODEs, then ring 0 posts an ENCODE."""
    env = await kltb.start(dut, "ring_priority_example", delays=0.1)

    async def body():
        high_ring = env.ring(0, size=8, cpl_size=8)
        low_ring = env.ring(3, size=8, cpl_size=8)
        await high_ring.program()
        await low_ring.program()
        long_code, short_code = await two_codes(env, high_ring)
        port = Port(env)

        decode, behind = await long_decode_and_encodes(env, low_ring, long_code, short_code)
        await low_ring.doorbell()
        started = env.cycle()

        # the encodes finish first and their records wait for the decode
        await kltraffic.wait_consumed(env, low_ring, low_ring.prod)
        await kltraffic.wait_until(env, lambda: transmissions_written(env, behind),
                                   what="transmissions of the three encodes")
        await env.cycles(50)
        count = await in_flight(env, low_ring)
        check(count == 4, f"ring 3 has {count} jobs in flight with its encodes done, expected 4")
        produced = await env.read(low_ring.reg(kltb.CPL_PROD))
        check(produced == low_ring.cpl_cons,
              f"setup: ring 3 CPL_PROD {produced} before ring 0 posted, so the decode was too short")

        # ring 0 goes on: fetched, dispatched and completed while the decode runs
        posted = env.cycle()
        quick = await kltb.post_encode(env, high_ring, 1, short_code,
                                       kltraffic.information(env, short_code),
                                       label="ring 0 encode during the decode")
        await high_ring.collect(poll=16)
        produced = await env.read(low_ring.reg(kltb.CPL_PROD))
        check(produced == low_ring.cpl_cons,
              f"ring 3 CPL_PROD {produced} when ring 0's record was read, so the decode ended first")
        await low_ring.collect()

        arrivals = check_ring_order(env, low_ring, [decode] + behind)
        quick_done = kltraffic.record_cycles(env, high_ring)[quick.record_slot][-1]
        env.log.info("ring 3 posted at %d, ring 0 posted at %d, ring 0 record at %d, ring 3 records "
                     "at %s", started, posted, quick_done, arrivals)
        check(quick_done < arrivals[0],
              f"ring 0's record was written at cycle {quick_done}, after ring 3's decode record at "
              f"{arrivals[0]}")
        fetched = port.fetches(high_ring, quick.index, since=posted)
        check(fetched and fetched[0] < arrivals[0],
              f"ring 0's descriptor fetched at {fetched[:1]}, not before ring 3's decode record")
        for ring in (high_ring, low_ring):
            check_once(env, ring)
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def four_in_flight_other_rings_pass(dut):
    """Ring 3 fills its four in-flight places behind a held decode, rings 1 and 0 still complete.

    The memory holds the write response of the decode's result, so the decode
    stays active for as long as the test needs. A fifth descriptor of ring 3
    must wait until the decode's record is written.
    """
    env = await kltb.start(dut, "ring_priority_four", delays=0.1)

    async def body():
        ring0 = env.ring(0, size=8, cpl_size=8)
        ring1 = env.ring(1, size=8, cpl_size=8)
        ring3 = env.ring(3, size=8, cpl_size=8)
        for ring in (ring0, ring1, ring3):
            await ring.program()
        long_code, short_code = await two_codes(env, ring0)
        port = Port(env)

        decode, behind = await long_decode_and_encodes(env, ring3, long_code, short_code,
                                                       max_iter=4)
        fifth = await kltb.post_encode(env, ring3, 1, short_code,
                                       kltraffic.information(env, short_code),
                                       label="fifth job of ring 3", doorbell=False)
        gate = kltraffic.ResponseGate(env, decode.descriptor.dst, 16)
        await ring3.doorbell()

        # four in flight: DESC_CONS stops before the fifth descriptor
        await kltraffic.wait_consumed(env, ring3, fifth.index)
        await kltraffic.wait_until(env, lambda: transmissions_written(env, behind),
                                   what="transmissions of the three encodes")
        await gate.wait()
        await env.cycles(300)
        count = await in_flight(env, ring3)
        check(count == 4, f"ring 3 RING_STATUS jobs in flight {count}, expected 4")
        consumed = await env.read(ring3.reg(kltb.DESC_CONS))
        check(consumed == fifth.index,
              f"ring 3 DESC_CONS {consumed} with four jobs in flight, expected {fifth.index}")
        early = port.fetches(ring3, fifth.index)
        check(not early, f"ring 3 fetched its fifth descriptor at {early} with four in flight")

        # rings 1 and 0 get encodes and a profile load through
        posted = env.cycle()
        passing = []
        for number in range(2):
            passing.append(await kltb.post_encode(env, ring1, 1, short_code,
                                                  kltraffic.information(env, short_code),
                                                  label=f"ring 1 encode {number}", doorbell=False))
        passing.append(await kltb.post_encode(env, ring0, 1, short_code,
                                              kltraffic.information(env, short_code),
                                              label="ring 0 encode", doorbell=False))
        _, _, _, data = kltraffic.small_profile(env)
        passing.append(await kltb.load_profile(env, ring0, 2, data, label="ring 0 load of slot 2",
                                               doorbell=False))
        await ring1.doorbell()
        await ring0.doorbell()
        try:
            await with_timeout(gather(ring1.collect(poll=16), ring0.collect(poll=16)),
                               PASSING_CYCLES * kltb.PERIOD_PS, "ps")
        except SimTimeoutError:
            raise kltb.TestFailure(f"rings 0 and 1 did not complete within {PASSING_CYCLES} "
                                   "cycles while ring 3's decode was held") from None
        produced = await env.read(ring3.reg(kltb.CPL_PROD))
        check(produced == ring3.cpl_cons, f"ring 3 CPL_PROD {produced} while its decode was held")
        consumed = await env.read(ring3.reg(kltb.DESC_CONS))
        check(consumed == fifth.index, f"ring 3 DESC_CONS {consumed} while its decode was held")
        env.log.info("rings 0 and 1 posted at %d and done by %d with the decode held", posted,
                     env.cycle())

        # the decode ends, ring 3's records follow in order, then the fifth job
        gate.release()
        await env.wait_all()
        arrivals = check_ring_order(env, ring3, [decode] + behind + [fifth])
        first_record = [cycle for cycle, slot in port.records(ring3) if slot == decode.record_slot]
        fetched = port.fetches(ring3, fifth.index)
        check(fetched and first_record and fetched[0] > first_record[0],
              f"ring 3's fifth descriptor fetched at {fetched[:1]}, the decode's record response "
              f"at {first_record[:1]}")
        for job in passing:
            done = kltraffic.record_cycles(env, job.ring)[job.record_slot][-1]
            check(done < arrivals[0], f"{job.label}: record at cycle {done}, after ring 3's "
                                      f"decode record at {arrivals[0]}")
        for ring in (ring0, ring1, ring3):
            check_once(env, ring)
        await env.finish()

    await env.run(body(), 200000)


class FetchWatch:
    """Fails a run in which some ring could fetch for too long and nothing was fetched.

    We count a job as possibly active from the AR request of its descriptor
    until its record's write response, or until every buffer it writes has its
    write responses, so our count is never below the block's. A ring can fetch
    when it has posted work, fewer than four jobs in flight and room for one
    more record, with a record taken as written at its write response and as
    freed once our CPL_CONS write has completed. While some ring can fetch and
    fewer than four jobs are possibly active, a descriptor fetch must follow
    within patience cycles. Cycles in which the memory holds the block back
    are not counted: an AR request waiting for ARREADY, eight read bursts
    outstanding, or a descriptor read whose last beat has not arrived.
    """

    def __init__(self, env, port, rings, patience):
        self.env = env
        self.rings = rings
        self.patience = patience
        self.jobs = {ring.number: [] for ring in rings}  # in post order
        self.announced = {ring.number: 0 for ring in rings}
        self.freed_before = {ring.number: ring.records_freed for ring in rings}
        self.fetched = {ring.number: 0 for ring in rings}
        self.written = {ring.number: 0 for ring in rings}
        self.beats = {}  # job id: acknowledged beats of its buffers
        self.descriptor_ids = set()
        self.since = None
        self.waited = 0  # counted cycles since self.since
        self.longest = 0
        self.failure = None
        self.most_in_flight = 0
        self.cycles_over_four = 0
        self.reads_seen = 0
        self.port = port
        port.listeners.append(self._step)

    def post(self, job):
        self.jobs[job.ring.number].append(job)

    def _needed(self, job):
        if job.descriptor.opcode == formats.OP_LOAD_PROFILE or not job.expected.writes:
            return None
        return sum((len(data) + 15) // 16 for _, data in job.expected.writes)

    def _unit_done(self, job):
        needed = self._needed(job)
        return needed is not None and self.beats.get(id(job), 0) >= needed

    def _response(self, address, beats):
        for ring in self.rings:
            number = ring.number
            if ring.cpl_base <= address < ring.cpl_base + 16 * ring.cpl_size:
                self.written[number] += 1
                return
            for job in self.jobs[number][self.written[number]:self.fetched[number]]:
                for start, data in job.expected.writes:
                    if start <= address < start + len(data):
                        self.beats[id(job)] = self.beats.get(id(job), 0) + beats
                        return

    def _unfreed(self, ring):
        """Records of the ring written and not yet freed by software."""
        return self.written[ring.number] - (ring.records_freed - self.freed_before[ring.number])

    def _held_by_memory(self):
        outstanding = self.port.outstanding
        return (self.port.ar_waiting or sum(outstanding.values()) >= 8
                or any(outstanding.get(identifier, 0) for identifier in self.descriptor_ids))

    def _step(self, cycle, address, beats):
        if address is not None:
            self._response(address, beats)
            return
        fetched_now = False
        while self.reads_seen < len(self.port.reads):
            _, read, identifier = self.port.reads[self.reads_seen]
            self.reads_seen += 1
            for ring in self.rings:
                offset = read - ring.desc_base
                if 0 <= offset < 32 * ring.size and offset % 32 == 0:
                    self.fetched[ring.number] += 1
                    self.descriptor_ids.add(identifier)
                    fetched_now = True
        active = 0
        total = 0
        ready = []
        for ring in self.rings:
            number = ring.number
            flight = self.fetched[number] - self.written[number]
            total += flight
            active += sum(not self._unit_done(job)
                          for job in self.jobs[number][self.written[number]:self.fetched[number]])
            room = ring.cpl_size - 1 - self._unfreed(ring)
            if self.announced[number] > self.fetched[number] and flight < 4 and room >= flight + 1:
                ready.append(number)
        self.most_in_flight = max(self.most_in_flight, total)
        self.cycles_over_four += total > 4
        if fetched_now or not ready or active >= 4:
            self.since = None
            self.waited = 0
            return
        if self.since is None:
            self.since = cycle
        if not self._held_by_memory():
            self.waited += 1
        self.longest = max(self.longest, self.waited)
        if self.waited > self.patience and self.failure is None:
            waiting = [self.jobs[number][self.fetched[number]].label for number in ready]
            self.failure = (f"from cycle {self.since} to {cycle} rings {ready} could fetch with at "
                            f"most {active} jobs active and none was fetched ({self.waited} "
                            f"cycles not held by the memory); in flight by ring "
                            f"{[self.fetched[n] - self.written[n] for n in self.announced]}, "
                            f"records not freed by ring {[self._unfreed(r) for r in self.rings]}, "
                            f"next jobs {waiting}")


@cocotb.test()
async def random_four_rings(dut):
    """Four rings post decodes, encodes and loads at random times and free records at random."""
    env = await kltb.start(dut, "ring_priority_random", delays=0.15)

    async def body():
        rng = env.rng
        rings = [env.ring(number, size=16, cpl_size=int(rng.choice([2, 3, 5, 8])))
                 for number in range(4)]
        for ring in rings:
            await ring.program()
        long_code, short_code = await two_codes(env, rings[0], mb=4, z=64)
        images = [kltraffic.small_profile(env)[3] for _ in range(3)]
        env.log.info("completion ring sizes %s", [ring.cpl_size for ring in rings])
        port = Port(env)
        watch = FetchWatch(env, port, rings, patience=FETCH_ALLOWANCE)
        loads = {2: None, 3: None}
        posting = [True] * 4

        def decode_job(ring, label, long=None):
            code = long_code if (long if long is not None else rng.random() < 0.6) else short_code
            slot = 0 if code is long_code else 1
            if rng.random() < 0.25:
                codeword = kltb.random_codeword(env, code)
                samples = kltb.transmission_samples(env, code, codeword, ebn0=float(rng.uniform(1, 4)))
            else:
                samples = kltraffic.samples(env, code)
            return kltb.post_decode(env, ring, slot, code, samples,
                                    max_iter=int(rng.integers(1, 33)), label=label, doorbell=False)

        def encode_job(ring, label):
            code = short_code if rng.random() < 0.8 else long_code
            slot = 1 if code is short_code else 0
            e = int(rng.integers(code.n // 2, 2 * code.n))
            k0 = int(rng.integers(0, code.n // 2))
            return kltb.post_encode(env, ring, slot, code, kltraffic.information(env, code), e=e,
                                    k0=k0, label=label, doorbell=False)

        async def poster(ring, batches):
            number = 0
            for _ in range(batches):
                await env.cycles(int(rng.integers(0, 2500)))
                size = int(rng.integers(1, 5))
                while len(ring.pending) + size > ring.size - 2:
                    await env.cycles(64)
                pattern = rng.random()
                for place in range(size):
                    label = f"ring {ring.number} job {number}"
                    number += 1
                    free = [slot for slot, job in loads.items() if job is None or job.record]
                    if pattern < 0.4:
                        # a long decode with short jobs behind it
                        job = await (decode_job(ring, label, long=True) if place == 0
                                     else encode_job(ring, label))
                    elif rng.random() < 0.12 and free:
                        slot = int(rng.choice(free))
                        image = images[int(rng.integers(len(images)))]
                        job = await kltb.load_profile(env, ring, slot, image,
                                                      label=f"{label} load of slot {slot}",
                                                      doorbell=False)
                        loads[slot] = job
                    elif rng.random() < 0.05:
                        job = await ring.post(Descriptor(0x7F, cookie=int(rng.integers(1 << 32))),
                                              label=f"{label} invalid opcode", doorbell=False)
                    elif rng.random() < 0.5:
                        job = await decode_job(ring, label)
                    else:
                        job = await encode_job(ring, label)
                    watch.post(job)
                await ring.doorbell()
                watch.announced[ring.number] += size
            posting[ring.number] = False

        def pause():
            return int(rng.integers(20, 1200))

        async def collector(ring):
            while posting[ring.number] or ring.pending:
                await env.cycles(pause())
                await ring.collect(poll=pause)

        tasks = [cocotb.start_soon(poster(ring, 5)) for ring in rings]
        tasks += [cocotb.start_soon(collector(ring)) for ring in rings]
        for task in tasks:
            await task

        env.log.info("jobs per ring %s, most jobs in flight over all rings %d, cycles with more "
                     "than four %d, longest wait for a fetch %d cycles", [len(ring.done) for ring in rings],
                     watch.most_in_flight, watch.cycles_over_four, watch.longest)
        check(watch.failure is None, f"a ring starved: {watch.failure}")
        left = {identifier: count for identifier, count in port.outstanding.items() if count}
        check(not left, f"read bursts outstanding by ID at the end: {left}")
        for ring in rings:
            check_once(env, ring)
        await env.finish()

    await env.run(body(), 400000)


def encode_on_old_code(env, descriptor, index, slot, old_image):
    """The model's outcome of an encode run on the slot's earlier profile."""
    block = Block(env.lanes, env.edges, env.msg_w)
    memory = Memory()
    memory.write(descriptor.src & ~0xF, env.mirror.read(descriptor.src & ~0xF, 4096))
    memory.write(0, old_image)
    block.run(Descriptor(formats.OP_LOAD_PROFILE, slot=slot, src=0), memory.read)
    return block.run(descriptor, memory.read, index)


@cocotb.test()
async def load_behind_waiting_record(dut):
    """A load of slot 1 starts while a finished encode on slot 1 waits for ring order.

    Ring 3 posts a long DECODE on slot 0 and an ENCODE on slot 1. Ring 0 then
    loads another code into slot 1 and posts an ENCODE and a DECODE on it.
    The load and the encode must complete before ring 3's decode record. The
    decode on slot 1 waits for the decoder behind ring 3's decode, so only its
    outcome on the new code is checked.
    """
    env = await kltb.start(dut, "ring_priority_load", delays=0.1)

    async def body():
        high_ring = env.ring(0, size=8, cpl_size=8)
        low_ring = env.ring(3, size=8, cpl_size=8)
        await high_ring.program()
        await low_ring.program()
        long_code, _, _, data = kltraffic.small_profile(env, mb=8, z=128)
        await kltb.load_profile(env, high_ring, 0, data, label="load of the long code")
        old_code, _, _, old_image = kltraffic.small_profile(env)
        await kltb.load_profile(env, high_ring, 1, old_image, label="load of the old code")
        await env.wait_all()

        decode, behind = await long_decode_and_encodes(env, low_ring, long_code, old_code,
                                                       encodes=1)
        await low_ring.doorbell()
        await kltraffic.wait_consumed(env, low_ring, low_ring.prod)
        await kltraffic.wait_until(env, lambda: transmissions_written(env, behind),
                                   what="transmission of ring 3's encode")
        await env.cycles(50)
        produced = await env.read(low_ring.reg(kltb.CPL_PROD))
        check(produced == low_ring.cpl_cons,
              f"setup: ring 3 CPL_PROD {produced} before ring 0 posted, so the decode was too short")

        # a new code for slot 1, with an encode and a decode on it
        new_code, _, _, new_image = kltraffic.small_profile(env)
        load = await kltb.load_profile(env, high_ring, 1, new_image, label="load of the new code",
                                       doorbell=False)
        encode = await kltb.post_encode(env, high_ring, 1, new_code,
                                        kltraffic.information(env, new_code),
                                        label="encode on the new code", doorbell=False)
        stale = encode_on_old_code(env, encode.descriptor, encode.index, 1, old_image)
        check(stale.writes != encode.expected.writes,
              "the old and new codes give the same transmission, so the test cannot tell")
        await kltb.post_decode(env, high_ring, 1, new_code, kltraffic.samples(env, new_code),
                               max_iter=3, label="decode on the new code", doorbell=False)
        await high_ring.doorbell()
        await env.wait_all()

        arrivals = check_ring_order(env, low_ring, [decode] + behind)
        cycles = kltraffic.record_cycles(env, high_ring)
        done = {job.label: cycles[job.record_slot][-1] for job in (load, encode)}
        env.log.info("ring 3 records at %s, ring 0 load and encode records at %s", arrivals, done)
        late = [label for label, cycle in done.items() if cycle > arrivals[0]]
        check(not late, f"{', '.join(late)} completed after ring 3's decode record at cycle "
                        f"{arrivals[0]}: {done}")
        for ring in (high_ring, low_ring):
            check_once(env, ring)
        await env.finish()

    await env.run(body(), 200000)


PROTECTED = (kltb.DESC_BASE, kltb.DESC_SIZE, kltb.DESC_CONS, kltb.CPL_BASE, kltb.CPL_SIZE,
             kltb.CPL_PROD)


async def check_locked(env, ring, what):
    """Writes to every protected register of a disabled ring are ignored."""
    for offset in PROTECTED:
        before = await env.read(ring.reg(offset))
        changed = before ^ (0x1230 if offset in (kltb.DESC_BASE, kltb.CPL_BASE) else 0x3)
        await env.write(ring.reg(offset), changed)
        after = await env.read(ring.reg(offset))
        check(after == before, f"{what}: ring {ring.number} register 0x{offset:02x} changed from "
                               f"0x{before:x} to 0x{after:x} with records still to be written")


@cocotb.test()
async def busy_and_lock_with_waiting_records(dut):
    """BUSY, the in-flight count and the register lock hold until the last record is written.

    The memory holds the write response of ring 3's last record, so at that
    point every unit has finished and only the record remains in flight.
    """
    env = await kltb.start(dut, "ring_priority_lock", delays=0.1)

    async def body():
        high_ring = env.ring(0, size=8, cpl_size=8)
        low_ring = env.ring(3, size=8, cpl_size=8)
        await high_ring.program()
        await low_ring.program()
        long_code, short_code = await two_codes(env, high_ring)

        decode, behind = await long_decode_and_encodes(env, low_ring, long_code, short_code)
        last = kltraffic.ResponseGate(env, record_address(low_ring, low_ring.cpl_cons + 3), 16)
        await low_ring.doorbell()
        await kltraffic.wait_consumed(env, low_ring, low_ring.prod)
        await kltraffic.wait_until(env, lambda: transmissions_written(env, behind),
                                   what="transmissions of the three encodes")
        await env.cycles(50)

        # records waiting behind the decode
        produced = await env.read(low_ring.reg(kltb.CPL_PROD))
        check(produced == low_ring.cpl_cons,
              f"setup: ring 3 CPL_PROD {produced} with its encodes done, so the decode was too short")
        count = await in_flight(env, low_ring)
        check(count == 4, f"ring 3 RING_STATUS jobs in flight {count}, expected 4")
        status = await env.read(kltb.STATUS)
        check(status & kltb.STATUS_BUSY, f"STATUS 0x{status:x} with jobs in flight, expected BUSY")
        await env.write(low_ring.reg(kltb.RING_CTRL), 0)
        await check_locked(env, low_ring, "decode running")

        # only the last record left, its write response held
        await last.wait()
        await env.cycles(50)
        produced = await env.read(low_ring.reg(kltb.CPL_PROD))
        wanted = (low_ring.cpl_cons + 3) % low_ring.cpl_size
        check(produced == wanted, f"ring 3 CPL_PROD {produced} with the last record's response "
                                  f"held, expected {wanted}")
        count = await in_flight(env, low_ring)
        check(count == 1, f"ring 3 RING_STATUS jobs in flight {count} with only the last record "
                          "unwritten, expected 1")
        status = await env.read(kltb.STATUS)
        check(status & kltb.STATUS_BUSY, f"STATUS 0x{status:x} with one record unwritten, "
                                         "expected BUSY")
        await check_locked(env, low_ring, "last record unwritten")

        # written: BUSY clears and the registers take writes again
        last.release()
        await kltraffic.poll(env, low_ring.reg(kltb.CPL_PROD), 0xFFFF,
                             (low_ring.cpl_cons + 4) % low_ring.cpl_size)
        await kltraffic.poll(env, kltb.STATUS, kltb.STATUS_BUSY, 0, limit=200, step=2)
        count = await in_flight(env, low_ring)
        check(count == 0, f"ring 3 RING_STATUS jobs in flight {count} after the last record")
        moved = low_ring.cpl_base + 0x1230
        await env.write(low_ring.reg(kltb.CPL_BASE), moved)
        seen = await env.read(low_ring.reg(kltb.CPL_BASE))
        check(seen == moved, f"ring 3 CPL_BASE 0x{seen:x} after the last record, expected the "
                             f"written 0x{moved:x}")
        await env.write(low_ring.reg(kltb.CPL_BASE), low_ring.cpl_base)
        await low_ring.collect()
        check_ring_order(env, low_ring, [decode] + behind)

        # enabled again, the ring goes on
        await env.write(low_ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        await kltb.post_encode(env, low_ring, 1, short_code, kltraffic.information(env, short_code),
                               label="encode after the lock")
        for ring in (high_ring, low_ring):
            check_once(env, ring)
        await env.finish()

    await env.run(body(), 200000)
