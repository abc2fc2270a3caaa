"""Decodes after as many profile loads into one slot as its generation count has values."""

import cocotb
from cocotb.triggers import RisingEdge

import kltb
import kltraffic
from kltb import check

LOADS = 16


async def slot_state(env, slot):
    return await kltb.profile_status(env, slot)


async def watch_write_data(env):
    """Log a W beat with unknown data, which the memory model can only refuse."""
    dut = env.dut
    while True:
        await RisingEdge(dut.clk)
        if str(dut.m_axi_wvalid.value) == "1" and not dut.m_axi_wdata.value.is_resolvable:
            cycle, address, _, _ = env.writes_seen[-1]
            labels = [label for start, length, label in env.regions
                      if start <= address < start + length]
            env.log.error("W beat with unknown data at cycle %d; the last AW request, at cycle %d, "
                          "was for 0x%08x (%s)", env.cycle(), cycle, address,
                          labels[0] if labels else "no buffer")
            return


@cocotb.test()
async def decode_after_generation_wrap(dut):
    """Decode on profile A, load profile B sixteen times into the same slot, decode on B.

    A and B have the same size (GF(4), Z 32, Mb 4, Nb 8) but B has other
    rows for its information columns, three of them of degree 3, and other
    row and column orders. Every copy of a slot's lists or tables kept by
    a unit must be dropped by a load, however many loads there were, so
    the decodes on B must give the model's records and results on B.
    """
    env = await kltb.start(dut, "generation_wrap", delays=0.1)
    cocotb.start_soon(watch_write_data(env))

    async def body():
        ring = env.ring(2, size=32, cpl_size=32)
        await ring.program()
        first = kltb.make_profile(env.rng, m=2, z=32, mb=4,
                                  info_rows=[[0, 1], [2, 3], [1, 2], [0, 3]])
        second = kltb.make_profile(env.rng, m=2, z=32, mb=4,
                                   info_rows=[[0, 1, 2], [1, 2, 3], [0, 3], [1, 3]],
                                   row_order=[2, 0, 3, 1], column_order=[7, 2, 0, 5, 1, 6, 3, 4])
        check(first.row_degrees() != second.row_degrees()
              and first.column_degrees() != second.column_degrees(), "A and B differ too little")
        _, _, _, first_image = kltb.image_for(env, profile=first, designed=False)
        _, _, _, second_image = kltb.image_for(env, profile=second, designed=False)

        await kltb.load_profile(env, ring, 0, first_image, label="load of A")
        for number in range(2):
            await kltb.post_decode(env, ring, 0, first, kltraffic.samples(env, first), max_iter=3,
                                   label=f"decode {number} on A")
        await ring.collect()
        state = await slot_state(env, 0)
        check(state & 0x7 == 1, f"slot 0 state 0x{state:02x} after the load of A")
        generations = [state >> 4]

        for number in range(LOADS):
            await kltb.load_profile(env, ring, 0, second_image, label=f"load {number} of B")
            await ring.collect()
            state = await slot_state(env, 0)
            check(state & 0x7 == 1, f"slot 0 state 0x{state:02x} after load {number} of B")
            check(state >> 4 != generations[-1],
                  f"generation of slot 0 stayed {generations[-1]} over load {number} of B")
            generations.append(state >> 4)
        env.log.info("generations of slot 0 from the load of A on: %s", generations)

        for number in range(3):
            await kltb.post_decode(env, ring, 0, second, kltraffic.samples(env, second),
                                   max_iter=3, label=f"decode {number} on B")
        codeword = kltb.random_codeword(env, second)
        await kltb.post_decode(env, ring, 0, second,
                               kltb.transmission_samples(env, second, codeword, ebn0=4.0),
                               max_iter=3, label="decode of a noisy codeword on B")
        await env.finish()

    await env.run(body(), 200000)
