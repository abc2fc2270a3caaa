"""A memory that takes a write address only while the write data is offered too."""

import cocotb
from cocotb.triggers import RisingEdge

import kltb
import kltraffic

STALL_CYCLES = 2000


def address_waits_for_data(env):
    """Pause pattern for the memory's AW channel: ready only after AWVALID and WVALID were high.

    AXI4 lets a slave wait for WVALID before it raises AWREADY, so the
    master must offer the first W beat of a burst without waiting for its
    AW handshake.
    """
    dut = env.dut
    while True:
        yield not (str(dut.m_axi_awvalid.value) == "1" and str(dut.m_axi_wvalid.value) == "1")


async def watch_address_stall(env):
    """Fail when AWVALID waits far longer than any back-pressure of this memory explains."""
    dut = env.dut
    waited = 0
    while True:
        await RisingEdge(dut.clk)
        waiting = str(dut.m_axi_awvalid.value) == "1" and str(dut.m_axi_awready.value) != "1"
        waited = waited + 1 if waiting else 0
        if waited == STALL_CYCLES:
            raise kltb.TestFailure(
                f"AWVALID waited {STALL_CYCLES} cycles for AWREADY with WVALID "
                f"{dut.m_axi_wvalid.value}: the master holds the write data back until its "
                f"address is taken (address 0x{int(dut.m_axi_awaddr.value):08x})")


@cocotb.test()
async def jobs_with_address_after_data(dut):
    env = await kltb.start(dut, "write_channel", delays=0.2)
    env.ram.write_if.aw_channel.set_pause_generator(address_waits_for_data(env))
    cocotb.start_soon(watch_address_stall(env))

    async def body():
        ring = env.ring(3, size=16, cpl_size=16)
        await ring.program()
        profile, _, _, data = kltraffic.small_profile(env, z=32)
        await kltb.load_profile(env, ring, 1, data)
        for number in range(2):
            await kltb.post_decode(env, ring, 1, profile, kltraffic.samples(env, profile),
                                   max_iter=3, harq_out=number == 1, label=f"decode {number}")
            await kltb.post_encode(env, ring, 1, profile, kltraffic.information(env, profile),
                                   e=3 * profile.n // 2, label=f"encode {number}")
        await env.finish()

    await env.run(body(), 60000)
