"""Profiles whose list orders drop in degree, and the smallest lifting."""

import cocotb

import kltb
from kltb import check
from klmodel import formats, gf, image


def drop_profile(rng):
    """GF(8), Z = 32: rows of degree 12, 4, 12 and columns of degree 3 then 2 in list order.

    Every label of the first degree-12 row is alpha^(q-2).
    """
    m = 3
    field = gf.field(m)
    info_rows = [[0, 1, 2], [0, 1, 2]] + [[0, 2]] * 8
    inverse_alpha = field.power(field.q - 2)
    labels = {(0, column): inverse_alpha for column in range(10)}
    labels[(0, 10)] = inverse_alpha  # d_0
    labels[(0, 12)] = inverse_alpha  # l_2
    degrees = [3, 3] + [2] * 11
    columns = sorted(range(13), key=lambda c: -degrees[c])
    return kltb.make_profile(rng, m, 32, 3, info_rows, row_order=[0, 1, 2], column_order=columns,
                             labels=labels, phase_start=(1, 2, 4, 7))


@cocotb.test()
async def rows_and_columns_drop(dut):
    env = await kltb.start(dut, "degree_drop", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        profile = drop_profile(env.rng)
        check(profile.row_degrees() == [12, 4, 12], f"row degrees {profile.row_degrees()}")
        _, _, _, data = kltb.image_for(env, profile=profile)
        check(not image.image_errors(data, env.lanes, env.edges), "drop profile refused by the model")
        await kltb.load_profile(env, ring, 1, data)
        for number in range(3):
            information = env.rng.integers(0, 1 << profile.m, size=profile.k)
            job = await kltb.post_encode(env, ring, 1, profile, information, label=f"encode {number}")
            samples = kltb.transmission_samples(env, profile, job.expected.codeword, ebn0=2.0 + number)
            await kltb.post_decode(env, ring, 1, profile, samples, max_iter=8, label=f"decode {number}")
        hard = kltb.hard_image(env, profile)[3]
        await kltb.load_profile(env, ring, 2, hard, label="bring-up tables")
        codeword = kltb.random_codeword(env, profile)
        await kltb.post_decode(env, ring, 2, profile, kltb.transmission_samples(env, profile, codeword),
                               max_iter=6, label="clean codeword")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def lifting_16_shift_15(dut):
    env = await kltb.start(dut, "degree_drop_z16", delays=0.2)

    async def body():
        ring = env.ring(1)
        await ring.program()
        info_rows = [[0, 1, 2], [1, 2, 3], [0, 3], [2, 3]]
        profile = kltb.make_profile(env.rng, 2, 16, 4, info_rows, shifts={(0, 0): 15, (3, 3): 15})
        # A build with more than 16 lanes refuses Z = 16, and the jobs on the
        # slot then complete with PROFILE_INVALID.
        refused = profile.z % env.lanes != 0
        load = await kltb.load_profile(env, ring, 0, kltb.table_image(env, profile))
        wanted = formats.PROFILE_REFUSED if refused else formats.OK
        check(load.expected.record.status == wanted,
              f"model: load of Z = 16 at LANES {env.lanes} gives {load.expected.record.status}")
        for number in range(3):
            information = env.rng.integers(0, 1 << profile.m, size=profile.k)
            job = await kltb.post_encode(env, ring, 0, profile, information, label=f"encode {number}")
            codeword = kltb.random_codeword(env, profile) if refused else job.expected.codeword
            samples = kltb.transmission_samples(env, profile, codeword, ebn0=3.0)
            job = await kltb.post_decode(env, ring, 0, profile, samples, max_iter=10,
                                         label=f"decode {number}")
            check(not refused or job.expected.record.status == formats.PROFILE_INVALID,
                  "model: decode on the refused slot")
        await env.finish()
        state = await kltb.profile_status(env, 0)
        check(state & 1 == int(not refused), f"slot 0 state 0x{state:02x} after the Z = 16 load")

    await env.run(body(), 200000)
