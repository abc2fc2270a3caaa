"""Requests that meet on one ring: doorbells and aborts against fetches and records."""

import cocotb
from cocotb.triggers import RisingEdge

import kltb
import kltraffic
from kltb import check
from klmodel import formats
from klmodel.formats import Descriptor, Record
from kltraffic import descriptor_address, record_address


async def setup(env, number, slot, z=16, **ring_options):
    ring = env.ring(number, **ring_options)
    await ring.program()
    profile, _, _, data = kltraffic.small_profile(env, z=z)
    await kltb.load_profile(env, ring, slot, data)
    await ring.collect()
    return ring, profile


@cocotb.test()
async def prod_during_fetch(dut):
    """DESC_PROD written while the memory holds a descriptor's first or second beat."""
    env = await kltb.start(dut, "races_prod_fetch", delays=0.2)

    async def body():
        ring, profile = await setup(env, 1, 0, size=4, cpl_size=8)
        since = len(env.reads_seen)
        wanted = []
        for round_number, (beat, more) in enumerate(((0, 2), (1, 2), (0, 0), (1, 1))):
            index = ring.prod
            gate = kltraffic.hold_reads(env, descriptor_address(ring, index) + 16 * beat, 16)
            await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                   max_iter=2, label=f"round {round_number} fetched")
            await gate.wait()
            consumed = await env.read(ring.reg(kltb.DESC_CONS))
            check(consumed == index, f"round {round_number}: DESC_CONS {consumed} while descriptor "
                                     f"{index} is still being fetched")

            # more descriptors, or the same producer index written again
            for number in range(more):
                await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                       max_iter=2, label=f"round {round_number} posted {number}",
                                       doorbell=False)
            await ring.doorbell()
            await env.cycles(int(env.rng.integers(0, 24)))
            consumed = await env.read(ring.reg(kltb.DESC_CONS))
            check(consumed == index, f"round {round_number}: DESC_CONS {consumed} before the held "
                                     f"beat of descriptor {index} arrived")
            gate.release()
            wanted += [(index + offset) % ring.size for offset in range(more + 1)]
            await ring.collect()
            await env.cycles(100)

        fetched = kltraffic.descriptor_fetches(env, ring, since)
        env.log.info("descriptor fetches: %s", fetched)
        check(fetched == wanted, f"descriptor fetch order {fetched}, expected {wanted}")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def abort_during_fetch(dut):
    """ABORT while the memory holds a beat of the ring's descriptor fetch."""
    env = await kltb.start(dut, "races_abort_fetch", delays=0.2)

    async def body():
        ring, profile = await setup(env, 2, 1, size=8)
        since = len(env.reads_seen)
        for round_number, (beat, control) in enumerate(((1, kltb.RING_ABORT),
                                                        (0, kltb.RING_ABORT | kltb.RING_ENABLE))):
            index = ring.prod
            gate = kltraffic.hold_reads(env, descriptor_address(ring, index) + 16 * beat, 16)
            job = await kltb.post_decode(env, ring, 1, profile, kltraffic.samples(env, profile),
                                         max_iter=3, label=f"round {round_number} fetched",
                                         doorbell=False)
            later = await kltb.post_decode(env, ring, 1, profile, kltraffic.samples(env, profile),
                                           max_iter=3, label=f"round {round_number} not fetched")
            await gate.wait()
            await env.write(ring.reg(kltb.RING_CTRL), control)
            seen = await env.read(ring.reg(kltb.RING_CTRL))
            check(seen == kltb.RING_ABORT, f"round {round_number}: RING_CTRL 0x{seen:x} during "
                                           "the fetch, expected ABORT only")
            gate.release()

            # the fetched job is accepted and aborted, the next one stays on the ring
            kltraffic.expect_aborted(job)
            await kltraffic.poll(env, ring.reg(kltb.RING_CTRL), 0x3, 0)
            consumed = await env.read(ring.reg(kltb.DESC_CONS))
            wanted = (index + 1) % ring.size
            check(consumed == wanted, f"round {round_number}: DESC_CONS {consumed} after the "
                                      f"abort, expected {wanted}")
            await ring.collect(count=1)
            await env.cycles(200)
            check(await env.read(ring.reg(kltb.DESC_CONS)) == consumed,
                  f"round {round_number}: the aborted ring fetched again")
            status = await env.read(ring.reg(kltb.RING_STATUS))
            check(status & 0xFF0002 == 0, f"round {round_number}: RING_STATUS 0x{status:08x} "
                                          "after the abort completed")

            # enabled again, the ring goes on from the descriptor after the aborted one
            await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
            await ring.collect()
            check(later.record.status != formats.ABORTED, "job after the abort was aborted")

        fetched = kltraffic.descriptor_fetches(env, ring, since)
        check(fetched == [1, 2, 3, 4], f"descriptor fetch order {fetched}, expected [1, 2, 3, 4]")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def abort_during_record_write(dut):
    """ABORT while one record waits for its write response and the next job has completed."""
    env = await kltb.start(dut, "races_abort_record", delays=0.2)

    async def body():
        ring, profile = await setup(env, 3, 2, size=8, cpl_size=8)
        other, other_profile = await setup(env, 0, 3)
        irq_before = await env.read(kltb.IRQ_STATUS)
        await env.write(kltb.IRQ_STATUS, irq_before)

        gate = kltraffic.ResponseGate(env, record_address(ring, ring.cpl_cons), 16)
        written = await kltb.post_decode(env, ring, 2, profile, kltraffic.samples(env, profile),
                                         max_iter=1, label="record being written", doorbell=False)
        waiting = await kltb.post_decode(env, ring, 2, profile, kltraffic.samples(env, profile),
                                         max_iter=2, label="record not yet written", doorbell=False)
        running = await kltb.post_decode(env, ring, 2, profile, kltraffic.samples(env, profile),
                                         max_iter=32, label="still running", doorbell=False)
        await ring.doorbell()
        unaffected = await kltb.post_decode(env, other, 3, other_profile,
                                            kltraffic.samples(env, other_profile),
                                            max_iter=4, label="other ring")
        await gate.wait()

        # the second job's result is in memory, so its completion waits behind the held record
        result = waiting.descriptor.dst
        await kltraffic.wait_until(
            env, lambda: any(result <= address < result + 16 for _, address, _ in env.write_log),
            what="result write of the second job")
        await env.cycles(150)
        produced = await env.read(ring.reg(kltb.CPL_PROD))
        check(produced == ring.cpl_cons, f"CPL_PROD {produced} advanced before the write response")
        in_flight = (await env.read(ring.reg(kltb.RING_STATUS))) >> 16 & 0xFF
        check(in_flight == 3, f"{in_flight} jobs in flight before the abort, expected 3")

        env.log.info("ABORT written at cycle %d, record response held since %d", env.cycle(),
                     gate.cycle_reached)
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE | kltb.RING_ABORT)
        seen = await env.read(ring.reg(kltb.RING_CTRL))
        check(seen == kltb.RING_ABORT, f"RING_CTRL 0x{seen:x} with the abort pending")
        gate.release()

        # the record already in memory stands, the others say ABORTED
        kltraffic.expect_aborted(waiting)
        kltraffic.expect_aborted(running)
        await ring.collect()
        await kltraffic.poll(env, ring.reg(kltb.RING_CTRL), 0x3, 0)
        check(written.record.status != formats.ABORTED,
              "the job whose record was being written became ABORTED")
        status = await env.read(ring.reg(kltb.RING_STATUS))
        check(status & 0xFF0003 == 0, f"RING_STATUS 0x{status:08x} after the abort")
        await other.collect()
        check(unaffected.record.status != formats.ABORTED, "a job of another ring was aborted")

        # the ring runs again after ENABLE
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        await kltb.post_decode(env, ring, 2, profile, kltraffic.samples(env, profile), max_iter=2,
                               label="after the abort")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def abort_between_record_address_and_data(dut):
    """ABORT after a record's AW request has been taken and before its W beat is.

    The write of the record has begun, so the record keeps its unit's status.
    """
    env = await kltb.start(dut, "races_abort_record_data", delays=0.2)

    async def body():
        ring, profile = await setup(env, 2, 0, size=8, cpl_size=8)
        completing = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                            max_iter=1, label="completing", doorbell=False)
        running = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                         max_iter=32, label="still running", doorbell=False)
        result_gate = kltraffic.ResponseGate(env, completing.descriptor.dst, 16)
        await ring.doorbell()
        await result_gate.wait()

        # no W beat is taken from here, so the record's AW arrives alone
        beats = env.ram.write_if.w_channel
        beats.clear_pause_generator()
        beats.pause = True
        record = record_address(ring, ring.cpl_cons)
        count = len(env.writes_seen)
        result_gate.release()
        await kltraffic.wait_until(
            env, lambda: any(address == record for _, address, _, _ in env.writes_seen[count:]),
            what="AW request of the record")
        await env.cycles(int(env.rng.integers(0, 20)))
        check(env.ram.read(record, 16) == env.mirror.read(record, 16), "record data taken early")
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ABORT)
        seen = await env.read(ring.reg(kltb.RING_CTRL))
        check(seen == kltb.RING_ABORT, f"RING_CTRL 0x{seen:x} with the abort pending")
        beats.pause = False
        env.delays(0.2)

        kltraffic.expect_aborted(running)
        await ring.collect()
        await kltraffic.poll(env, ring.reg(kltb.RING_CTRL), 0x3, 0)
        status = await env.read(ring.reg(kltb.RING_STATUS))
        check(status & 0xFF0003 == 0, f"RING_STATUS 0x{status:08x} after the abort")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def completion_ring_full(dut):
    """A full completion ring stops its own fetches only."""
    env = await kltb.start(dut, "races_completion_full", delays=0.2)

    async def body():
        full, profile = await setup(env, 0, 0, size=8, cpl_size=4)
        other = env.ring(2)
        await other.program()
        for number in range(5):
            await kltb.post_decode(env, full, 0, profile, kltraffic.samples(env, profile),
                                   max_iter=2, label=f"full ring {number}", doorbell=False)
        await full.doorbell()

        # three records fill the ring (room is CPL_SIZE - 1), and then nothing is fetched
        filled = (full.cpl_cons + 3) % full.cpl_size
        await kltraffic.poll(env, full.reg(kltb.CPL_PROD), 0xFFFF, filled)
        since = len(env.reads_seen)
        for number in range(2):
            await kltb.post_decode(env, other, 0, profile, kltraffic.samples(env, profile),
                                   max_iter=2, label=f"other ring {number}")
        await other.collect()
        await env.cycles(200)
        consumed = await env.read(full.reg(kltb.DESC_CONS))
        check(consumed == 4, f"DESC_CONS {consumed} with the completion ring full, expected 4")
        fetched = kltraffic.descriptor_fetches(env, full, since)
        check(not fetched, f"descriptors {fetched} fetched while the completion ring was full")
        check(await env.read(full.reg(kltb.CPL_PROD)) == filled, "record written into a full ring")

        # software frees the records and the rest follow
        await full.collect()
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def counter_clear_while_adding(dut):
    """COUNTER_CLEAR during a decode restarts every counter from 0."""
    env = await kltb.start(dut, "races_counter_clear", delays=0.1)

    async def body():
        ring, profile = await setup(env, 1, 0, z=64)
        job = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                     max_iter=32, label="long decode")
        counters = (kltb.CN_ACTIVE, kltb.VN_ACTIVE, kltb.SYN_ACTIVE)
        cleared = 0
        for _ in range(3):
            for _ in range(200):
                before = await env.read(kltb.CN_ACTIVE)
                if before > 1500:
                    break
                await env.cycles(20)
            start = env.cycle()
            await env.write(kltb.COUNTER_CLEAR, 1)
            after = {}
            for address in counters:
                after[address] = await env.read(address)
                bound = env.lanes * (env.cycle() - start)
                check(after[address] <= bound,
                      f"counter 0x{address:03x} reads {after[address]} {env.cycle() - start} "
                      f"cycles after COUNTER_CLEAR, at most {bound} possible")

            # a round counts when CN_ACTIVE was past the bound before and counting after
            if before > env.lanes * (env.cycle() - start) and after[kltb.CN_ACTIVE]:
                cleared += 1
            await env.cycles(int(env.rng.integers(100, 400)))
        check(cleared, "no clear fell between two counting cycles of CN_ACTIVE")
        await ring.collect()
        check(job.record is not None, "no record")

        # idle: cleared counters stay 0
        await env.write(kltb.COUNTER_CLEAR, 1)
        await env.cycles(100)
        for address in counters + (kltb.TABLE_LOADS,):
            seen = await env.read(address)
            check(seen == 0, f"counter 0x{address:03x} reads {seen} after a clear while idle")
        await env.finish()

    await env.run(body(), 200000)


class FetchWindow:
    """First AR request and last R beat of the fetch of a descriptor, by cycle.

    The two beats may come in one burst or in two, and a response of an ID
    is matched to the oldest request of that ID.
    """

    def __init__(self, env, address):
        self.env = env
        self.address = address
        self.requested = None
        self.arrived = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut

        def high(signal):
            return str(signal.value) == "1"

        outstanding = {}  # id: list of beats of this descriptor per request, oldest first
        beats = 0
        while self.arrived is None:
            await RisingEdge(dut.clk)
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                requests = outstanding.get(int(dut.m_axi_rid.value))
                if requests and requests.pop(0) and beats >= 2 \
                        and not any(any(mine) for mine in outstanding.values()):
                    self.arrived = self.env.cycle()
            if high(dut.m_axi_arvalid) and high(dut.m_axi_arready):
                start = int(dut.m_axi_araddr.value)
                end = start + 16 * (int(dut.m_axi_arlen.value) + 1)
                mine = max(0, min(end, self.address + 32) - max(start, self.address)) // 16
                identifier = int(dut.m_axi_arid.value)
                if mine or identifier in outstanding:
                    outstanding.setdefault(identifier, []).append(mine)
                if mine and beats < 2:
                    beats += mine
                    if self.requested is None:
                        self.requested = self.env.cycle()


@cocotb.test()
async def abort_blocked_load_during_fetch(dut):
    """ABORT during the fetch of a LOAD_PROFILE that its slot would not accept.

    Ring 0 holds a load of slot 1 pending behind a decode on the slot, and
    the memory holds that decode's result response, so the slot's state stays
    put. Ring 1 then posts another load of slot 1, which is blocked at its
    descriptor, and aborts it while a beat of the fetch is held. In the second
    round a decode of ring 2 is also held behind the pending load.
    """
    env = await kltb.start(dut, "races_abort_blocked_load", delays=0.2)

    async def body():
        loads = env.ring(0, size=8, cpl_size=8)
        aborted = env.ring(1, size=8, cpl_size=8)
        held = env.ring(2, size=8, cpl_size=8)
        for ring in (loads, aborted, held):
            await ring.program()
        profile, _, _, data = kltraffic.small_profile(env, z=64)
        await kltb.load_profile(env, loads, 1, data, label="first load of slot 1")
        await loads.collect()
        writes = kltraffic.RegisterWrites(env)

        for round_number, beat in enumerate((1, 0)):
            what = f"round {round_number}"
            decode = await kltb.post_decode(env, loads, 1, profile, kltraffic.samples(env, profile),
                                            max_iter=6, label=f"{what}: decode on slot 1",
                                            doorbell=False)
            result = kltraffic.ResponseGate(env, decode.descriptor.dst, 16)
            new = kltb.image_for(env, profile=profile, designed=False)[3]
            await kltb.load_profile(env, loads, 1, new, label=f"{what}: pending load of slot 1")
            await kltraffic.wait_consumed(env, loads, loads.prod)
            if round_number:
                await kltb.post_decode(env, held, 1, profile, kltraffic.samples(env, profile),
                                       max_iter=2, label=f"{what}: held decode")
                await kltraffic.wait_consumed(env, held, held.prod)
            await result.wait()
            before = await kltb.profile_status(env, 1)
            wanted = 0x6 if round_number else 0x2
            check(before & 0x7 == wanted | 1,
                  f"{what}: slot 1 state 0x{before:02x} before the abort, expected "
                  f"0x{wanted | 1:x} in the low bits")

            # the blocked load, aborted while the memory holds a beat of its fetch
            index = aborted.prod
            address = descriptor_address(aborted, index)
            gate = kltraffic.hold_reads(env, address + 16 * beat, 16)
            window = FetchWindow(env, address)
            source = env.load_image(kltb.image_for(env, profile=profile, designed=False)[3],
                                    f"{what}: image of the aborted load")
            descriptor = Descriptor(formats.OP_LOAD_PROFILE, slot=1, src=source,
                                    cookie=int(env.rng.integers(1 << 32)))
            record = Record(cookie=descriptor.cookie, status=formats.ABORTED,
                            opcode=formats.OP_LOAD_PROFILE, desc_index=index)
            job = await aborted.post(descriptor, label=f"{what}: blocked load",
                                     expected=kltb.Expected(record))
            await gate.wait()
            await env.write(aborted.reg(kltb.RING_CTRL), kltb.RING_ABORT)
            taken = writes.taken(aborted.reg(kltb.RING_CTRL))[-1][0]
            await env.cycles(int(env.rng.integers(0, 8)))
            gate.release()
            await kltraffic.wait_until(env, lambda: window.arrived is not None,
                                       what=f"{what}: end of the held fetch")
            env.log.info("%s: descriptor AR at %s, ABORT taken at %d, last beat at %d", what,
                         window.requested, taken, window.arrived)
            check(window.requested is not None and window.requested < taken < window.arrived,
                  f"{what}: ABORT taken at edge {taken}, outside the fetch from "
                  f"{window.requested} to {window.arrived}")

            # accepted and aborted, and the slot untouched by it
            await kltraffic.poll(env, aborted.reg(kltb.RING_CTRL), 0x3, 0)
            consumed = await env.read(aborted.reg(kltb.DESC_CONS))
            check(consumed == aborted.prod, f"{what}: DESC_CONS {consumed} after the abort, "
                                            f"expected {aborted.prod}")
            await aborted.collect()
            check(job.record == record, f"{what}: record {job.record.describe()}")
            after = await kltb.profile_status(env, 1)
            check(after == before, f"{what}: slot 1 state 0x{after:02x} after the aborted load, "
                                   f"0x{before:02x} before it")
            status = await env.read(aborted.reg(kltb.RING_STATUS))
            check(status & 0xFF0003 == 0, f"{what}: ring 1 RING_STATUS 0x{status:08x}")

            # ring 0's decode and load, and the held decode, finish as the model says
            result.release()
            await env.wait_all()
            generation = before >> 4
            final = await kltb.profile_status(env, 1)
            check(final == ((generation + 1) & 0xF) << 4 | 1,
                  f"{what}: slot 1 state 0x{final:02x} at the end, expected valid with generation "
                  f"{(generation + 1) & 0xF} after one more load")
            await env.write(aborted.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        writes.stop()
        await env.finish()

    await env.run(body(), 300000)
