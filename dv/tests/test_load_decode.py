"""LOAD_PROFILE then DECODE on one slot, checked against the model."""

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import formats


async def load_and_decode(env, designed):
    ring = env.ring(int(env.rng.integers(4)))
    await ring.program()
    slot = int(env.rng.integers(4))
    before = await kltb.profile_status(env, slot)
    profile, _, _, data = kltb.image_for(env, designed=designed)
    load = await kltb.load_profile(env, ring, slot, data)
    await ring.collect()
    check(load.record.status == formats.OK, "load refused")
    after = await kltb.profile_status(env, slot)
    check(after & 0x7 == 1, f"PROFILE_STATUS of slot {slot} is 0x{after:02x} after a load, expected valid")
    check(after >> 4 != before >> 4, f"generation of slot {slot} did not change ({before:02x} to {after:02x})")

    # random samples, then a noisy codeword, then short iteration limits; the
    # first two may run to the first iteration of phase 3
    limit = profile.phase_start[3]
    samples = kltb.random_samples(env.rng, profile.n, profile.m)
    job = await kltb.post_decode(env, ring, slot, profile, samples, max_iter=limit,
                                 label="random samples")
    check(job.expected.record.iterations == limit, "model: random samples converged")
    codeword = kltb.random_codeword(env, profile)
    samples = kltb.transmission_samples(env, profile, codeword, ebn0=3.0)
    await kltb.post_decode(env, ring, slot, profile, samples, max_iter=limit,
                           label="codeword at 3 dB")
    for max_iter in (1, 2):
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
        await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                               label=f"MAX_ITER {max_iter}")
    await env.finish()


@cocotb.test()
async def random_tables(dut):
    env = await kltb.start(dut, "load_decode_random")
    await env.run(load_and_decode(env, designed=False), 200000)


@cocotb.test()
async def designed_tables(dut):
    env = await kltb.start(dut, "load_decode_designed", delays=0.3)
    await env.run(load_and_decode(env, designed=True), 250000)


@cocotb.test()
async def converging(dut):
    """Bring-up tables on clean codewords: OK at iteration 2, CRC checked."""
    env = await kltb.start(dut, "load_decode_converging", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        profile = kltb.default_profile(env.rng)
        profile = kltb.fit_profile(profile, env.lanes, env.edges)
        for slot, crc_type, length in ((3, 2, 24), (1, 1, 16)):
            profile.crc_type = crc_type
            profile, _, _, data = kltb.hard_image(env, profile)
            await kltb.load_profile(env, ring, slot, data)
            good = kltb.random_codeword(env, profile, crc_length=length)
            job = await kltb.post_decode(env, ring, slot, profile,
                                         kltb.transmission_samples(env, profile, good), max_iter=10,
                                         label=f"clean codeword with CRC-{length}")
            check(job.expected.record.status == formats.OK and job.expected.record.iterations == 2,
                  "model: clean codeword must converge at iteration 2")
            bad = kltb.random_codeword(env, profile)
            job = await kltb.post_decode(env, ring, slot, profile,
                                         kltb.transmission_samples(env, profile, bad), max_iter=10,
                                         label=f"clean codeword, wrong CRC-{length}")
            check(job.expected.record.status == formats.CRC_FAIL, "model: CRC_FAIL expected")
            noisy = kltb.transmission_samples(env, profile, good)
            noisy[:8] ^= 0x8
            await kltb.post_decode(env, ring, slot, profile, noisy, max_iter=5,
                                   label=f"flipped samples, CRC-{length}")
            shortened = 100
            good = kltb.random_codeword(env, profile, s=shortened, crc_length=length)
            await kltb.post_decode(env, ring, slot, profile,
                                   kltb.transmission_samples(env, profile, good, s=shortened),
                                   s=shortened, max_iter=4, label=f"shortened, CRC-{length}")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def iteration_limit_32(dut):
    """MAX_ITER 32 on a code whose four phases start at 1, 9, 17 and 25."""
    env = await kltb.start(dut, "load_decode_limit_32", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        profile, _, _, data = kltraffic.small_profile(env, z=32, phase_start=(1, 9, 17, 25))
        await kltb.load_profile(env, ring, 0, data)
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
        job = await kltb.post_decode(env, ring, 0, profile, samples, max_iter=32,
                                     label="random samples")
        check(job.expected.record.iterations == 32, "model: random samples must run to the limit")
        codeword = kltb.random_codeword(env, profile)
        samples = kltb.transmission_samples(env, profile, codeword, ebn0=1.5)
        await kltb.post_decode(env, ring, 0, profile, samples, max_iter=32, label="codeword at 1.5 dB")
        await env.finish()

    await env.run(body(), 200000)
