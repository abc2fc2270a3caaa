"""Shortening, puncturing, the circular buffer and HARQ combining."""

import cocotb

import kltb
from kltb import check
from klmodel import formats, image, ratematch


def cases(profile, lanes):
    """(label, S, P, K0, E) of the rate-matching corners for one profile and build."""
    n, k = profile.n, profile.k
    out = []
    for s_back, p_back, a, b in ((3, 2, 3, 5), (2, 1, 7, 2), (1, 3, 10, 1)):
        s_low, p_low = lanes - s_back, lanes - p_back
        s = min(lanes * a + s_low, k - 1 - lanes + s_low)
        p = min(lanes * b + p_low, n - k)
        t = n - s - p
        out.append((f"S mod {lanes} = {s_low}, P mod {lanes} = {p_low}", s, p, t // 3, t + t // 2))
    out.append(("K0 = T - 1", 0, 0, n - 1, 40))
    out.append(("K0 = T - 2, wrap", 5, 7, n - 14, n))
    out.append(("E much larger than T", k - 10, n - k - 10, 7, 8192))
    out.append(("E = 8192 over the whole codeword", 0, 0, 100, 8192))
    out.append(("T = 1", k - 1, n - k, 0, 20))
    out.append(("T = 3, E = 12", k - 2, n - k - 1, 2, 12))
    if k == 1024 and n == 2048:
        out.append(("S = 1007, P = 1023, K0 = 16", 1007, 1023, 16, 100))
    return out


@cocotb.test()
async def shortening_and_puncturing(dut):
    env = await kltb.start(dut, "rate_match", delays=0.2)

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=True)
        await kltb.load_profile(env, ring, 0, data)
        for label, s, p, k0, e in cases(profile, env.lanes):
            t = ratematch.circular_buffer(profile, s, p).size
            check(k0 < t, f"case {label}: K0 {k0} not below T {t}")
            information = env.rng.integers(0, 1 << profile.m, size=profile.k - s)
            job = await kltb.post_encode(env, ring, 0, profile, information, s=s, p=p, k0=k0, e=e,
                                         label=f"encode, {label}")
            samples = kltb.transmission_samples(env, profile, job.expected.codeword, s, p, k0, e,
                                                ebn0=3.0)
            await kltb.post_decode(env, ring, 0, profile, samples, max_iter=3, s=s, p=p, k0=k0, e=e,
                                   label=f"decode, {label}")
            if ring.prod - ring.cpl_cons > 20:
                await ring.collect()
        await env.finish()

    await env.run(body(), 900000)


@cocotb.test()
async def puncture_mask(dut):
    env = await kltb.start(dut, "rate_match_mask", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        profile = kltb.fit_profile(kltb.default_profile(env.rng), env.lanes, env.edges)
        parity = profile.nb - profile.mb + 1
        profile.puncture_mask = 1 << 0 | 1 << parity  # one information and one parity circulant
        profile, _, _, data = kltb.image_for(env, profile=profile)
        check(not image.image_errors(data, env.lanes, env.edges), "masked profile refused by the model")
        await kltb.load_profile(env, ring, 1, data)
        for s, p, k0, e in ((0, 0, 0, profile.n), (17, 33, 5, 600), (0, profile.z + 3, 40, 3000)):
            information = env.rng.integers(0, 1 << profile.m, size=profile.k - s)
            job = await kltb.post_encode(env, ring, 1, profile, information, s=s, p=p, k0=k0, e=e,
                                         label=f"masked encode S {s} P {p}")
            samples = kltb.transmission_samples(env, profile, job.expected.codeword, s, p, k0, e,
                                                ebn0=4.0)
            await kltb.post_decode(env, ring, 1, profile, samples, max_iter=4, s=s, p=p, k0=k0, e=e,
                                   label=f"masked decode S {s} P {p}")
        await env.finish()

    await env.run(body(), 500000)


@cocotb.test()
async def harq_three_transmissions(dut):
    env = await kltb.start(dut, "rate_match_harq", delays=0.3)

    async def body():
        ring = env.ring(1)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=True)
        await kltb.load_profile(env, ring, 2, data)
        await ring.collect()
        s, p = 24, 100
        t = profile.n - s - p
        codeword = kltb.random_codeword(env, profile, s=s)
        harq = env.alloc(profile.n, "HARQ buffer")
        plan = [
            (False, True, 0, t),
            (True, True, t // 3, t // 2),
            (True, True, 2 * t // 3, t + 11),
        ]
        for number, (harq_in, harq_out, k0, e) in enumerate(plan, 1):
            samples = kltb.transmission_samples(env, profile, codeword, s, p, k0, e, ebn0=0.5)
            await kltb.post_decode(env, ring, 2, profile, samples, max_iter=5, s=s, p=p, k0=k0, e=e,
                                   harq_in=harq_in, harq_out=harq_out, harq=harq,
                                   label=f"transmission {number}")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def invalid_fields(dut):
    env = await kltb.start(dut, "rate_match_invalid", delays=0.3)

    async def body():
        ring = env.ring(3)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=False)
        profile.crc_type = 1
        data = image.write_profile_image(profile, *image.read_profile_image(data, env.msg_w)[1:],
                                         env.msg_w)
        await kltb.load_profile(env, ring, 0, data)
        n, k = profile.n, profile.k
        samples = kltb.random_samples(env.rng, 8, profile.m)
        bad = [
            ("MAX_ITER 0", dict(max_iter=0)),
            ("MAX_ITER 33", dict(max_iter=33)),
            ("E 0", dict(e=0)),
            ("E 8193", dict(e=8193)),
            ("S = K", dict(s=k)),
            ("P = N - K + 1", dict(p=n - k + 1)),
            ("K0 = T", dict(s=k - 2, p=n - k - 1, k0=3)),
            ("CRC longer than the information", dict(s=k - 8 // profile.m)),
        ]
        for label, fields in bad:
            options = dict(max_iter=5, e=8)
            options.update(fields)
            job = await kltb.post_decode(env, ring, 0, profile, samples, label=label, **options)
            check(job.expected.record.status == formats.DESC_INVALID, f"model: {label} not invalid")
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        job = await kltb.post_encode(env, ring, 0, profile, information, e=0, label="encode E 0")
        check(job.expected.record.status == formats.DESC_INVALID, "model: encode E 0")
        # reserved opcodes
        for opcode in (0, 4, 0xFF):
            descriptor = formats.Descriptor(opcode, cookie=int(env.rng.integers(1 << 32)))
            await ring.post(descriptor, label=f"opcode {opcode}")
        await env.finish()

    await env.run(body(), 100000)
