"""ENCODE then DECODE of the default code over BPSK, AWGN and the 4-bit quantizer."""

import cocotb
import galois
import numpy as np

import kltb
from kltb import check
from klmodel import formats, gf

EBN0_POINTS = (1.0, 2.0, 3.0, 4.0)


def parity_check(profile, codeword):
    """Number of nonzero checks of H c with galois."""
    field = galois.GF(2**profile.m, irreducible_poly=galois.Poly.Int(gf.POLYNOMIALS[profile.m]))
    z = profile.z
    h = np.zeros((profile.mb * z, profile.n), dtype=np.int64)
    for row, column, shift, label in profile.circulants:
        for offset in range(z):
            h[row * z + offset, column * z + (offset + shift) % z] = label
    column = field(np.asarray(codeword, dtype=np.int64).reshape(-1, 1))
    return int(np.count_nonzero(np.array(field(h) @ column)))


@cocotb.test()
async def encode_then_decode(dut):
    env = await kltb.start(dut, "encode_decode", delays=0.2)

    async def body():
        ring = env.ring(1)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=True)
        await kltb.load_profile(env, ring, 0, data)

        # full codeword out of the block, checked with galois
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        job = await kltb.post_encode(env, ring, 0, profile, information, label="encode E = N")
        check(parity_check(profile, job.expected.codeword) == 0, "model codeword fails H c = 0")
        await ring.collect()
        address = job.descriptor.dst
        sent = formats.unpack_symbols(env.ram.read(address, profile.n * profile.m // 8),
                                      profile.m, profile.n)
        weight = parity_check(profile, sent)
        check(weight == 0, f"encoder output of the block has {weight} nonzero checks of H c")

        # rate-matched encode
        s, p = 100, 300
        t = profile.n - s - p
        await kltb.post_encode(env, ring, 0, profile, information[: profile.k - s], s=s, p=p,
                               k0=t - 5, e=2 * t + 7, label="encode rate matched")

        # decodes at several Eb/N0 points; the two lowest seldom converge, so
        # they stop at the first iteration of phase 3
        codeword = job.expected.codeword
        for ebn0 in EBN0_POINTS:
            samples = kltb.transmission_samples(env, profile, codeword, ebn0=ebn0)
            max_iter = 20 if ebn0 >= 3.0 else profile.phase_start[3]
            await kltb.post_decode(env, ring, 0, profile, samples, max_iter=max_iter,
                                   label=f"decode at {ebn0} dB")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def gf16_rate_two_thirds(dut):
    env = await kltb.start(dut, "encode_decode_gf16", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, name="gf16", designed=True)
        await kltb.load_profile(env, ring, 3, data)
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        job = await kltb.post_encode(env, ring, 3, profile, information, label="GF(16) encode")
        await ring.collect()
        sent = formats.unpack_symbols(env.ram.read(job.descriptor.dst, profile.n * profile.m // 8),
                                      profile.m, profile.n)
        weight = parity_check(profile, sent)
        check(weight == 0, f"GF(16) encoder output of the block has {weight} nonzero checks of H c")
        for ebn0 in (2.0, 4.0):
            samples = kltb.transmission_samples(env, profile, job.expected.codeword, ebn0=ebn0)
            await kltb.post_decode(env, ring, 3, profile, samples, max_iter=12,
                                   label=f"GF(16) decode at {ebn0} dB")
        s, p = 37, 61
        t = profile.n - s - p
        job = await kltb.post_encode(env, ring, 3, profile, information[: profile.k - s], s=s, p=p,
                                     k0=t - 9, e=t + 100, label="GF(16) encode rate matched")
        samples = kltb.transmission_samples(env, profile, job.expected.codeword, s, p, t - 9, t + 100,
                                            ebn0=3.0)
        await kltb.post_decode(env, ring, 3, profile, samples, max_iter=6, s=s, p=p, k0=t - 9,
                               e=t + 100, label="GF(16) decode rate matched")
        await env.finish()

    await env.run(body(), 300000)
