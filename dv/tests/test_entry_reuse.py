"""A job entry freed by an abort during the field check and taken by the next descriptor."""

import cocotb
from cocotb.triggers import RisingEdge

import kltb
import kltraffic
from kltb import check
from klmodel import formats, ratematch


def high(signal):
    return str(signal.value) == "1"


class DescriptorArrival:
    """Cycle of the last R beat of the descriptor fetch at one address."""

    def __init__(self, env, address):
        self.env = env
        self.address = address
        self.cycle = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        identifier = None
        while True:
            await RisingEdge(dut.clk)
            if identifier is None:
                if high(dut.m_axi_arvalid) and high(dut.m_axi_arready) \
                        and int(dut.m_axi_araddr.value) == self.address:
                    identifier = int(dut.m_axi_arid.value)
            elif high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast) \
                    and int(dut.m_axi_rid.value) == identifier:
                self.cycle = self.env.cycle()
                return

    async def wait(self, limit=20000):
        await kltraffic.wait_until(self.env, lambda: self.cycle is not None, limit,
                                   f"descriptor fetch at 0x{self.address:08x}")


def invalid_encode(env, profile):
    """An ENCODE whose K0 is T + 1, so DESC_INVALID, with its buffers."""
    t = ratematch.circular_buffer(profile, 0, 0).size
    information = kltraffic.information(env, profile)
    data = formats.pack_symbols(information, profile.m)
    src = env.alloc(len(data), "invalid encode information")
    env.put(src, data)
    dst = env.alloc(formats.packed_length(profile.n, profile.m), "invalid encode transmission")
    return formats.Descriptor(formats.OP_ENCODE, slot=0, cookie=int(env.rng.integers(1 << 32)),
                              e=profile.n, k0=t + 1, src=src, dst=dst)


@cocotb.test()
async def abort_during_field_check(dut):
    """ABORT of a job's ring while its fields are checked, with the next job waiting for its entry.

    Three encodes of ring 2 hold three of the four entries. A (a DECODE of
    ring 0) takes the last one, and B (an ENCODE of ring 1 with K0 = T + 1)
    waits for it. ABORT of ring 0 is written a swept number of cycles after
    A's descriptor arrived, so A's record frees the entry while A's fields
    may still be checked, and B is fetched into it. B must be checked on its
    own fields and never reach the encoder.
    """
    env = await kltb.start(dut, "entry_reuse_abort_check")

    async def body():
        aborted = env.ring(0, size=4, cpl_size=4)
        invalid = env.ring(1, size=4, cpl_size=4)
        holders = env.ring(2, size=8, cpl_size=8)
        for ring in (aborted, invalid, holders):
            await ring.program()
        code, _, _, data = kltraffic.small_profile(env)
        await kltb.load_profile(env, aborted, 0, data, label="load of the short code")
        long_code, _, _, data = kltraffic.small_profile(env, mb=8, z=128, m=4)
        await kltb.load_profile(env, holders, 1, data, label="load of the long code")
        await env.wait_all()

        # ABORT swept over the check, first with a memory that answers at
        # once and then with random pauses on every memory channel
        trials = [(delay, 0.0) for delay in range(20)] + [(delay, 0.3) for delay in range(8)]
        for delay, pauses in trials:
            name = f"delay {delay}" + (" with pauses" if pauses else "")
            if pauses:
                env.delays(pauses, register_port=False)
            # the encoder runs one job at a time, so only the first holder needs to be long
            holding = []
            for number in range(3):
                slot, held = (1, long_code) if number == 0 else (0, code)
                holding.append(await kltb.post_encode(
                    env, holders, slot, held, kltraffic.information(env, held),
                    e=4096 if number == 0 else 256, label=f"{name} holder {number}",
                    doorbell=False))
            await holders.doorbell()
            await kltraffic.wait_consumed(env, holders, holders.prod)
            await env.write(kltb.CTRL, 1)

            a = await kltb.post_decode(env, aborted, 0, code, kltraffic.samples(env, code),
                                       max_iter=4, label=f"{name} A")
            kltraffic.expect_aborted(a)
            b = await invalid.post(invalid_encode(env, code), label=f"{name} B")
            check(b.expected.record.status == formats.DESC_INVALID,
                  f"the model gives B {b.expected.record.describe()}")
            arrival = DescriptorArrival(env, kltraffic.descriptor_address(aborted, a.index))
            writes_before = len(env.writes_seen)
            await env.write(kltb.CTRL, 0)

            await arrival.wait()
            await env.cycles(delay)
            await env.write(aborted.reg(kltb.RING_CTRL), kltb.RING_ABORT)
            landed = env.cycle() - arrival.cycle
            await aborted.collect()
            await invalid.collect()
            in_flight = (await env.read(holders.reg(kltb.RING_STATUS))) >> 16 & 0xFF
            env.log.info("%s: ABORT response %d cycles after A's descriptor, B's record at cycle %d",
                         name, landed, env.cycle())
            check(in_flight == 3, f"{name}: ring 2 has {in_flight} jobs in flight after "
                                  "B's record, so B did not meet a full set of entries")

            # B reached no unit, so nothing was written for it
            dst = b.descriptor.dst
            length = formats.packed_length(code.n, code.m)
            stray = [(cycle, address) for cycle, address, _, _ in env.writes_seen[writes_before:]
                     if dst <= address < dst + length]
            check(not stray, f"{name}: B is DESC_INVALID but its transmission was written "
                             f"(AW at cycle, address {stray[:2]})")

            # the abort completed, ring 0 stopped after A and runs again
            await kltraffic.poll(env, aborted.reg(kltb.RING_CTRL), 0x3, 0)
            status = await env.read(aborted.reg(kltb.RING_STATUS))
            check(status == 0, f"{name}: ring 0 RING_STATUS 0x{status:08x} after the abort")
            consumed = await env.read(aborted.reg(kltb.DESC_CONS))
            check(consumed == aborted.prod, f"{name}: ring 0 DESC_CONS {consumed}, "
                                            f"expected {aborted.prod}")
            for ring in (invalid, holders):
                status = await env.read(ring.reg(kltb.RING_STATUS))
                check(status & 0xFFFF == 0, f"{name}: ring {ring.number} RING_STATUS "
                                            f"0x{status:08x}")
            await holders.collect()
            await env.write(aborted.reg(kltb.RING_CTRL), kltb.RING_ENABLE)

        # every ring still runs
        await kltb.post_decode(env, aborted, 0, code, kltraffic.samples(env, code), max_iter=2,
                               label="decode after the trials")
        await kltb.post_encode(env, invalid, 0, code, kltraffic.information(env, code),
                               label="encode after the trials")
        await env.finish()

    await env.run(body(), 600000)
