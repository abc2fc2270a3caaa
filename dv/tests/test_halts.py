"""Ring halts after record write errors, alone and beside fetch errors, and HALT of an idle block."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

import kltb
import kltraffic
from kltb import check
from klmodel import formats
from klmodel.formats import Descriptor, Record
from kltraffic import descriptor_address, record_address

OP_INVALID = 0x5A
HALTED = 1
IDLE_REACHED = 1 << 8


class Pins:
    """Handshakes on the memory port, with their cycles."""

    def __init__(self, env):
        self.env = env
        self.reads = []  # (cycle, address, id)
        self.last_beats = []  # (cycle, id, resp)
        self.responses = []  # (cycle, id, resp)
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut

        def high(signal):
            return str(signal.value) == "1"

        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle()
            if high(dut.m_axi_arvalid) and high(dut.m_axi_arready):
                self.reads.append((cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arid.value)))
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                self.last_beats.append((cycle, int(dut.m_axi_rid.value),
                                        int(dut.m_axi_rresp.value)))
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self.responses.append((cycle, int(dut.m_axi_bid.value),
                                       int(dut.m_axi_bresp.value)))

    def read_cycle(self, address, since=0):
        """Cycle of the first AR request for address after cycle since, or None."""
        cycles = [cycle for cycle, at, _ in self.reads if at == address and cycle >= since]
        return cycles[0] if cycles else None

    def fetch_done(self, address, since=0):
        """Cycle of the last R beat of the first read of address after since, or None."""
        for cycle, at, identifier in self.reads:
            if at == address and cycle >= since:
                done = [c for c, i, _ in self.last_beats if i == identifier and c > cycle]
                return done[0] if done else None
        return None

    def error_responses(self, since=0):
        return [cycle for cycle, _, resp in self.responses if resp and cycle >= since]


async def short_code(env, ring, slot):
    profile, _, _, data = kltraffic.small_profile(env)
    await kltb.load_profile(env, ring, slot, data, label=f"load of slot {slot}")
    await ring.collect()
    return profile


def record_writes(env, ring, since):
    return [(cycle, address) for cycle, address, _, _ in env.writes_seen
            if cycle >= since and ring.cpl_base <= address < ring.cpl_base + 16 * ring.cpl_size]


async def expect_halted(env, ring, cause, what):
    """The ring has halted with cause, has no job in flight and ENABLE is clear."""
    status = await kltraffic.poll(env, ring.reg(kltb.RING_STATUS), 0xFF0001, HALTED)
    check(status == HALTED | cause << 8,
          f"{what}: ring {ring.number} RING_STATUS 0x{status:08x}, expected halted with cause "
          f"{formats.STATUS_NAMES[cause]} (0x{HALTED | cause << 8:08x})")
    control = await env.read(ring.reg(kltb.RING_CTRL))
    check(control == 0, f"{what}: ring {ring.number} RING_CTRL 0x{control:x} after the halt")


def check_written(env, job, what):
    """The buffers of a job whose record was dropped hold the model's data."""
    for address, data in job.expected.writes:
        seen = env.ram.read(address, len(data))
        if seen != data:
            offset = next(i for i in range(len(data)) if seen[i] != data[i])
            bursts = sum(address <= at < address + len(data) for _, at, _, _ in env.writes_seen)
            raise kltb.TestFailure(f"{what}: byte {offset} of {len(data)} written by the dropped "
                                   f"job at 0x{address:08x} is 0x{seen[offset]:02x}, expected "
                                   f"0x{data[offset]:02x} ({bursts} write bursts to the buffer)")


def drop_job(ring, job):
    """Take a job whose record was dropped off the ring's pending list."""
    ring.pending = deque(pending for pending in ring.pending if pending is not job)


async def enable_again(env, ring, what):
    await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
    status = await env.read(ring.reg(kltb.RING_STATUS))
    dropped = await env.read(ring.reg(kltb.DROP_COUNT))
    cookie = await env.read(ring.reg(kltb.DROP_COOKIE))
    check((status & 0xFFFF, dropped, cookie) == (0, 0, 0),
          f"{what}: ring {ring.number} after ENABLE: RING_STATUS 0x{status:08x}, DROP_COUNT "
          f"{dropped}, DROP_COOKIE 0x{cookie:08x}, expected all cleared")


@cocotb.test()
async def record_error_with_fetch_in_flight(dut):
    """The first record of a ring fails while the ring's next descriptor is being fetched.

    Descriptor 0 has an invalid opcode and completes at once, and descriptor
    1 (an ENCODE) is fetched behind it. The fetch is in flight when the record
    write fails, so job 1 is accepted, finishes, and its record is dropped
    too. In most trials the memory holds a beat of descriptor 1 until some
    cycles after the error response; the last trials leave the timing free.
    """
    env = await kltb.start(dut, "halts_record_error_fetch")

    async def body():
        ring = env.ring(0, size=8, cpl_size=8)
        other = env.ring(1, size=8, cpl_size=8)
        await ring.program()
        await other.program()
        code = await short_code(env, ring, 0)
        pins = Pins(env)

        trials = [(1, later) for later in (0, 1, 2, 3, 5, 8, 16)] + [(0, 0), (0, 4)]
        trials += [(None, 0.0), (None, 0.2), (None, 0.2)]
        for held, later in trials:
            what = (f"beat {held} held until {later} cycles after the error" if held is not None
                    else f"free timing, pauses {later}")
            await env.write(kltb.IRQ_STATUS, 0x1FF)
            busy = await kltb.post_decode(env, other, 0, code, kltraffic.samples(env, code),
                                          max_iter=12, label=f"{what}: other ring")
            await kltraffic.wait_consumed(env, other, other.prod)
            if held is None and later:
                env.delays(later, register_port=False)

            slot = ring.cpl_cons
            failing = record_address(ring, slot)
            env.write_errors.append((failing, failing + 16))
            first = await ring.post(Descriptor(OP_INVALID, cookie=int(env.rng.integers(1 << 32))),
                                    label=f"{what}: invalid opcode", doorbell=False)
            second = await kltb.post_encode(env, ring, 0, code, kltraffic.information(env, code),
                                            label=f"{what}: encode", doorbell=False)
            check(first.expected.record.status == formats.DESC_INVALID, "model: opcode not invalid")
            start = env.cycle()
            gate = None
            if held is not None:
                gate = kltraffic.hold_reads(env, descriptor_address(ring, second.index) + 16 * held,
                                            16)
            await ring.doorbell()

            if gate is not None:
                await gate.wait()
                await kltraffic.wait_until(env, lambda: pins.error_responses(start), what=
                                           f"{what}: error response of the first record")
                check(gate.cycle_reached <= pins.error_responses(start)[0],
                      f"{what}: descriptor 1 was not being fetched when the record failed")
                await env.cycles(later)
                gate.release()
            # A descriptor whose fetch is in flight is no job yet, so the ring
            # can read halted with no job in flight before it is accepted. We
            # wait for the fetch at the port and then for its job.
            await kltraffic.poll(env, ring.reg(kltb.RING_STATUS), HALTED, HALTED)
            await env.cycles(20)
            address = descriptor_address(ring, second.index)
            asked = pins.read_cycle(address, start)
            if asked is not None:
                await kltraffic.wait_until(env, lambda: pins.fetch_done(address, start),
                                           what=f"{what}: end of the fetch of descriptor 1")
            await expect_halted(env, ring, formats.DMA_WRITE_ERR, what)
            env.no_delays()

            # a fetch that was issued counts as in flight, so its job is accepted
            failed_at = pins.error_responses(start)[0]
            consumed = await env.read(ring.reg(kltb.DESC_CONS))
            accepted = consumed == (second.index + 1) % ring.size
            env.log.info("%s: record error response at cycle %d, AR of descriptor 1 at %s, "
                         "DESC_CONS %d", what, failed_at, asked, consumed)
            check(accepted or consumed == second.index % ring.size,
                  f"{what}: DESC_CONS {consumed}")
            if asked is None:
                check(not accepted, f"{what}: descriptor 1 accepted without a fetch")
            else:
                check(accepted, f"{what}: descriptor 1 was fetched from cycle {asked} (record "
                                f"error at {failed_at}) but DESC_CONS is {consumed}")

            # every accepted job is dropped, none is written, CPL_PROD stays
            dropped = await env.read(ring.reg(kltb.DROP_COUNT))
            cookie = await env.read(ring.reg(kltb.DROP_COOKIE))
            produced = await env.read(ring.reg(kltb.CPL_PROD))
            wanted = 2 if accepted else 1
            check(dropped == wanted, f"{what}: DROP_COUNT {dropped}, expected {wanted}")
            check(cookie == first.descriptor.cookie,
                  f"{what}: DROP_COOKIE 0x{cookie:08x}, expected 0x{first.descriptor.cookie:08x}")
            check(produced == slot, f"{what}: CPL_PROD {produced}, expected {slot}")
            writes = record_writes(env, ring, start)
            check(len(writes) == 1 and writes[0][1] == failing,
                  f"{what}: record writes of the halted ring (cycle, address) {writes}, expected "
                  f"only the failed one at 0x{failing:08x}")
            check(env.ram.read(failing, 16) == env.mirror.read(failing, 16),
                  f"{what}: completion slot {slot} changed after its failed write")
            irq_status = await env.read(kltb.IRQ_STATUS)
            check(irq_status & 0x11 == 0x10,
                  f"{what}: IRQ_STATUS 0x{irq_status:x}, expected the error bit of ring 0 and not "
                  "its completion bit")
            status = await env.read(other.reg(kltb.RING_STATUS))
            check(status & 0xFFFF == 0, f"{what}: ring 1 RING_STATUS 0x{status:08x}")

            # the dropped encode still wrote its transmission
            drop_job(ring, first)
            if accepted:
                check_written(env, second, what)
                drop_job(ring, second)
            env.write_errors.clear()
            await enable_again(env, ring, what)
            await ring.collect()
            await other.collect()
            check(busy.record.status != formats.ABORTED, "other ring aborted")

        await kltb.post_encode(env, ring, 0, code, kltraffic.information(env, code),
                               label="encode after the trials")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def halt_causes_in_one_cycle(dut):
    """A record write error of ring 0 and a descriptor fetch error of ring 1, swept against each other.

    Ring 0's job has an invalid opcode, so it needs no read while the memory
    holds the second beat of ring 1's descriptor. The memory also holds the
    error response of ring 0's record, then lets them go with a swept offset, so
    that in some trial the two errors reach the block in one cycle.
    """
    env = await kltb.start(dut, "halts_causes")

    async def body():
        write_ring = env.ring(0, size=8, cpl_size=8)
        fetch_ring = env.ring(1, size=8, cpl_size=8)
        await write_ring.program()
        await fetch_ring.program()
        code = await short_code(env, write_ring, 0)
        pins = Pins(env)

        offsets = []
        for offset in range(-6, 7):
            what = f"fetch released {offset} cycles after the record response"
            await env.write(kltb.IRQ_STATUS, 0x1FF)
            start = env.cycle()

            slot = write_ring.cpl_cons
            failing = record_address(write_ring, slot)
            env.write_errors.append((failing, failing + 16))
            written = await write_ring.post(
                Descriptor(OP_INVALID, cookie=int(env.rng.integers(1 << 32))),
                label=f"{what}: invalid opcode", doorbell=False)
            response = kltraffic.ResponseGate(env, failing, 16)

            index = fetch_ring.prod
            fetched = descriptor_address(fetch_ring, index)
            env.read_errors.append((fetched, fetched + 32))
            fetch_error = Record(cookie=0, status=formats.DESC_FETCH_ERR, opcode=0,
                                 desc_index=index)
            await fetch_ring.post(Descriptor(formats.OP_DECODE, cookie=0x5EED),
                                  label=f"{what}: descriptor fetch error",
                                  expected=kltb.Expected(fetch_error), doorbell=False)
            beat = kltraffic.hold_reads(env, fetched + 16, 16)
            await write_ring.doorbell()
            await fetch_ring.doorbell()
            await beat.wait()
            await response.wait()

            if offset < 0:
                beat.release()
                await env.cycles(-offset)
                response.release()
            else:
                response.release()
                await env.cycles(offset)
                beat.release()

            await expect_halted(env, write_ring, formats.DMA_WRITE_ERR, what)
            await expect_halted(env, fetch_ring, formats.DESC_FETCH_ERR, what)
            record_error = pins.error_responses(start)
            fetch_done = pins.fetch_done(fetched, start)
            distance = fetch_done - record_error[0]
            offsets.append(distance)
            env.log.info("%s: last descriptor beat %d cycles after the record's error response",
                         what, distance)

            # ring 0: its one job dropped, nothing written
            dropped = await env.read(write_ring.reg(kltb.DROP_COUNT))
            cookie = await env.read(write_ring.reg(kltb.DROP_COOKIE))
            produced = await env.read(write_ring.reg(kltb.CPL_PROD))
            consumed = await env.read(write_ring.reg(kltb.DESC_CONS))
            check((dropped, cookie, produced, consumed) ==
                  (1, written.descriptor.cookie, slot, write_ring.prod),
                  f"{what}: ring 0 DROP_COUNT {dropped}, DROP_COOKIE 0x{cookie:08x}, CPL_PROD "
                  f"{produced}, DESC_CONS {consumed}, expected 1, 0x{written.descriptor.cookie:08x}, "
                  f"{slot}, {write_ring.prod}")
            writes = record_writes(env, write_ring, start)
            check(len(writes) == 1, f"{what}: ring 0 record writes {writes}, expected the failed one")
            drop_job(write_ring, written)

            # ring 1: its fetch error record, DESC_CONS past the descriptor
            await fetch_ring.collect()
            consumed = await env.read(fetch_ring.reg(kltb.DESC_CONS))
            check(consumed == fetch_ring.prod, f"{what}: ring 1 DESC_CONS {consumed}, expected "
                                               f"{fetch_ring.prod}")
            dropped = await env.read(fetch_ring.reg(kltb.DROP_COUNT))
            check(dropped == 0, f"{what}: ring 1 DROP_COUNT {dropped}")
            irq_status = await env.read(kltb.IRQ_STATUS)
            check(irq_status & 0x33 == 0x30,
                  f"{what}: IRQ_STATUS 0x{irq_status:x}, expected the error bits of rings 0 and "
                  "1 and no completion bit (ring 1's was cleared when its record was read)")

            env.write_errors.clear()
            env.read_errors.clear()
            await enable_again(env, write_ring, what)
            await enable_again(env, fetch_ring, what)

        env.log.info("last descriptor beat minus record error response, by trial: %s", offsets)
        check(0 in offsets, f"no trial brought the two errors into one cycle: {offsets}")
        await kltb.post_encode(env, write_ring, 0, code, kltraffic.information(env, code),
                               label="encode after the trials")
        await kltb.post_decode(env, fetch_ring, 0, code, kltraffic.samples(env, code), max_iter=2,
                               label="decode after the trials")
        await env.finish()

    await env.run(body(), 300000)


async def halt_sets_idle_bit(env, what):
    """Write HALT to an idle block, twice, and expect IRQ_STATUS bit 8 and irq after each write."""
    status = await env.read(kltb.STATUS)
    check(status & kltb.STATUS_IDLE, f"{what}: STATUS 0x{status:x} before HALT, expected IDLE")
    irq_status = await env.read(kltb.IRQ_STATUS)
    check(irq_status == 0, f"{what}: IRQ_STATUS 0x{irq_status:x} before HALT, expected 0")
    await env.write(kltb.CTRL, 1)
    irq_status = await env.read(kltb.IRQ_STATUS)
    check(irq_status == IDLE_REACHED,
          f"{what}: IRQ_STATUS 0x{irq_status:x} after HALT, expected bit 8 only")
    await RisingEdge(env.dut.clk)
    check(str(env.dut.irq.value) == "1", f"{what}: irq {env.dut.irq.value} with bit 8 enabled")

    # cleared, it stays clear while HALT stays 1
    await env.write(kltb.IRQ_STATUS, IDLE_REACHED)
    await env.cycles(20)
    irq_status = await env.read(kltb.IRQ_STATUS)
    check(irq_status == 0, f"{what}: IRQ_STATUS 0x{irq_status:x} after the W1C under HALT")
    check(str(env.dut.irq.value) == "0", f"{what}: irq {env.dut.irq.value} after the W1C")
    status = await env.read(kltb.STATUS)
    check(status & kltb.STATUS_IDLE, f"{what}: STATUS 0x{status:x} under HALT, expected IDLE")

    # a second write of 1 sets it again, a write of 0 does not
    await env.write(kltb.CTRL, 1)
    irq_status = await env.read(kltb.IRQ_STATUS)
    check(irq_status == IDLE_REACHED,
          f"{what}: IRQ_STATUS 0x{irq_status:x} after a second HALT write, expected bit 8 only")
    await RisingEdge(env.dut.clk)
    check(str(env.dut.irq.value) == "1", f"{what}: irq {env.dut.irq.value} after a second HALT")
    await env.write(kltb.IRQ_STATUS, IDLE_REACHED)
    await env.write(kltb.CTRL, 0)
    await env.cycles(20)
    irq_status = await env.read(kltb.IRQ_STATUS)
    check(irq_status == 0, f"{what}: IRQ_STATUS 0x{irq_status:x} after HALT was cleared")


@cocotb.test()
async def halt_while_idle(dut):
    """HALT written to a block that is already idle sets IRQ_STATUS bit 8."""
    env = await kltb.start(dut, "halts_while_idle", delays=0.2)

    async def body():
        await env.write(kltb.IRQ_ENABLE, IDLE_REACHED)
        check(str(dut.irq.value) == "0", f"irq {dut.irq.value} after reset")
        await halt_sets_idle_bit(env, "after reset")

        # with bit 8 disabled the status still sets and irq stays low
        await env.write(kltb.IRQ_ENABLE, 0)
        await env.write(kltb.CTRL, 1)
        irq_status = await env.read(kltb.IRQ_STATUS)
        check(irq_status == IDLE_REACHED,
              f"IRQ_STATUS 0x{irq_status:x} after HALT with the enable clear, expected bit 8")
        await env.cycles(4)
        check(str(dut.irq.value) == "0", f"irq {dut.irq.value} with IRQ_ENABLE 0")
        await env.write(kltb.IRQ_STATUS, IDLE_REACHED)
        await env.write(kltb.CTRL, 0)
        await env.write(kltb.IRQ_ENABLE, IDLE_REACHED)

        # a job runs and ends, then HALT again
        ring = env.ring(2, size=4, cpl_size=4)
        await ring.program()
        code = await short_code(env, ring, 1)
        await kltb.post_decode(env, ring, 1, code, kltraffic.samples(env, code), max_iter=3,
                               label="decode between the halts")
        await ring.collect()
        await kltraffic.poll(env, kltb.STATUS, kltb.STATUS_IDLE | kltb.STATUS_BUSY,
                             kltb.STATUS_IDLE)
        await env.write(kltb.IRQ_STATUS, 0x1FF)
        await halt_sets_idle_bit(env, "after a decode")
        await env.finish()

    await env.run(body(), 100000)
