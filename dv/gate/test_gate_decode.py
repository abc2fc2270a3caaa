"""One profile load and one decode, with the ports recorded for a netlist replay."""

import os

import cocotb
from cocotb.triggers import FallingEdge

import kltb
from kltb import check
from klmodel import formats

# The order of dv/gate/tb_replay.sv, most significant first.
INPUTS = (
    "rst_n", "test_en",
    "s_axil_awaddr", "s_axil_awprot", "s_axil_awvalid", "s_axil_wdata", "s_axil_wstrb",
    "s_axil_wvalid", "s_axil_bready", "s_axil_araddr", "s_axil_arprot", "s_axil_arvalid",
    "s_axil_rready",
    "m_axi_awready", "m_axi_wready", "m_axi_bid", "m_axi_bresp", "m_axi_bvalid", "m_axi_arready",
    "m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid",
)
OUTPUTS = (
    "s_axil_awready", "s_axil_wready", "s_axil_bresp", "s_axil_bvalid", "s_axil_arready",
    "s_axil_rdata", "s_axil_rresp", "s_axil_rvalid",
    "m_axi_awid", "m_axi_awaddr", "m_axi_awlen", "m_axi_awsize", "m_axi_awburst", "m_axi_awlock",
    "m_axi_awcache", "m_axi_awprot", "m_axi_awvalid", "m_axi_wdata", "m_axi_wstrb", "m_axi_wlast",
    "m_axi_wvalid", "m_axi_bready", "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize",
    "m_axi_arburst", "m_axi_arlock", "m_axi_arcache", "m_axi_arprot", "m_axi_arvalid",
    "m_axi_rready", "irq",
)


async def record(dut, lines):
    """Every port at every falling clock edge, as binary digits with x and z."""
    inputs = [getattr(dut, name) for name in INPUTS]
    outputs = [getattr(dut, name) for name in OUTPUTS]
    while True:
        await FallingEdge(dut.clk)
        stimulus = "".join(str(handle.value) for handle in inputs)
        response = "".join(str(handle.value) for handle in outputs)
        lines.append(f"{stimulus} {response}\n")


@cocotb.test()
async def load_decode(dut):
    trace = os.environ.get("KL_TRACE")
    lines = []
    if trace:
        cocotb.start_soon(record(dut, lines))
    env = await kltb.start(dut, "gate_load_decode")

    async def body():
        ring = env.ring(0)
        await ring.program()
        slot = 2
        profile = kltb.fit_profile(kltb.default_profile(env.rng), env.lanes, env.edges)
        profile.crc_type = 2
        profile, _, _, data = kltb.hard_image(env, profile)
        load = await kltb.load_profile(env, ring, slot, data)
        await ring.collect()
        check(load.record.status == formats.OK, "load refused")

        good = kltb.random_codeword(env, profile, crc_length=24)
        job = await kltb.post_decode(env, ring, slot, profile,
                                     kltb.transmission_samples(env, profile, good), max_iter=10,
                                     label="clean codeword with CRC-24")
        check(job.expected.record.status == formats.OK and job.expected.record.iterations == 2,
              "model: clean codeword must converge at iteration 2")
        await env.finish()

    await env.run(body(), 20000)

    if trace:
        widths = [sum(len(getattr(dut, name)) for name in names) for names in (INPUTS, OUTPUTS)]
        with open(trace, "w") as handle:
            handle.write(f"# {widths[0]} {widths[1]} {len(lines)}\n")
            handle.writelines(lines)
