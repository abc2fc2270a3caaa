"""One profile load and one decode, short enough for the synthesized netlist."""

import cocotb

import kltb
from kltb import check
from klmodel import formats


@cocotb.test()
async def load_decode(dut):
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
