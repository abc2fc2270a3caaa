"""GF(32) and GF(64) codes on the wide-field build, checked against the model."""

from dataclasses import replace

import cocotb
import numpy as np

import kltb
import klwide
from kltb import check
from klmodel import formats, ratematch
from test_rate_match import cases as rate_match_cases

FIELD_NAMES = {2: "GF(4)", 3: "GF(8)", 4: "GF(16)", 5: "GF(32)", 6: "GF(64)"}


async def load_encode_decode(env, m):
    name = FIELD_NAMES[m]
    ring = env.ring(int(env.rng.integers(4)))
    await ring.program()
    slot = int(env.rng.integers(4))
    code = klwide.rate_two_thirds(env.rng, m)
    profile, _, _, data = klwide.image_bytes(env, code, f"gf{1 << m}")
    check(profile.m == m, f"{name} case has m = {profile.m}")
    before = await kltb.profile_status(env, slot)
    await klwide.load(env, ring, slot, data, label=f"load {name}")
    await ring.collect()
    after = await kltb.profile_status(env, slot)
    check(after & 0x7 == 1, f"PROFILE_STATUS of slot {slot} is 0x{after:02x} after a {name} load")
    check(after >> 4 != before >> 4, f"generation of slot {slot} did not change")

    # full-length encode, checked with galois on the block's output
    information = env.rng.integers(0, 1 << m, size=profile.k)
    job = await klwide.encode(env, ring, slot, profile, information, label=f"{name} encode")
    await klwide.check_encode(env, ring, job, profile, f"{name} encode")
    word = job.expected.codeword

    # decodes of random samples, noisy codewords and short limits; the random
    # samples stop at iteration 10, the first of phase 3
    job = await kltb.post_decode(env, ring, slot, profile,
                                 kltb.random_samples(env.rng, profile.n, m), max_iter=10,
                                 label=f"{name} random samples")
    check(profile.phase_of(10) == 3, f"{name} case enters phase 3 at another iteration")
    check(job.expected.record.iterations == 10, f"model: {name} random samples converged")
    for ebn0 in (3.0, 6.0):
        samples = kltb.transmission_samples(env, profile, word, ebn0=ebn0)
        await kltb.post_decode(env, ring, slot, profile, samples, max_iter=12,
                               label=f"{name} codeword at {ebn0} dB")
    for max_iter in (1, 2):
        await kltb.post_decode(env, ring, slot, profile, kltb.random_samples(env.rng, profile.n, m),
                               max_iter=max_iter, label=f"{name} MAX_ITER {max_iter}")

    # rate-matched encode and decode
    s, p = 37, 61
    t = profile.n - s - p
    job = await klwide.encode(env, ring, slot, profile, information[: profile.k - s], s=s, p=p,
                              k0=t - 9, e=t + 100, label=f"{name} encode rate matched")
    samples = kltb.transmission_samples(env, profile, job.expected.codeword, s, p, t - 9, t + 100,
                                        ebn0=4.0)
    await kltb.post_decode(env, ring, slot, profile, samples, max_iter=6, s=s, p=p, k0=t - 9,
                           e=t + 100, label=f"{name} decode rate matched")

    # bring-up tables on another slot: a clean codeword converges at iteration 2
    other = (slot + 1) % 4
    _, _, _, hard = klwide.image_bytes(env, profile, "hard")
    await klwide.load(env, ring, other, hard, label=f"{name} bring-up tables")
    job = await kltb.post_decode(env, ring, other, profile,
                                 kltb.transmission_samples(env, profile, word), max_iter=8,
                                 label=f"{name} clean codeword")
    check(job.expected.record.status == formats.OK and job.expected.record.iterations == 2,
          f"model: a clean {name} codeword must converge at iteration 2")
    await env.finish()


@cocotb.test()
async def gf32_load_encode_decode(dut):
    env = await kltb.start(dut, "wide_gf32", delays=0.2)
    await env.run(load_encode_decode(env, 5), 400000)


@cocotb.test()
async def gf64_load_encode_decode(dut):
    env = await kltb.start(dut, "wide_gf64", delays=0.2)
    await env.run(load_encode_decode(env, 6), 400000)


@cocotb.test()
async def gf4_and_gf64_resident(dut):
    """A GF(4) and a GF(64) profile in two slots, with jobs alternating between them."""
    env = await kltb.start(dut, "wide_two_fields", delays=0.15)

    async def body():
        ring = env.ring(1, size=32, cpl_size=32)
        await ring.program()
        codes = {}
        for slot, m, phase_start in ((0, 2, (1, 2, 4, 6)), (3, 6, (1, 3, 3, 5))):
            code = klwide.rate_two_thirds(env.rng, m, z=32, phase_start=phase_start)
            codes[slot], _, _, data = klwide.image_bytes(env, code)
            await klwide.load(env, ring, slot, data, label=f"load {FIELD_NAMES[m]} into slot {slot}")
        await ring.collect()

        # posted together, so each decode's first phase is loaded behind the other field's job
        for number in range(10):
            slot = (0, 3)[number % 2]
            profile = codes[slot]
            if number % 4 < 2:
                await kltb.post_decode(env, ring, slot, profile,
                                       kltb.random_samples(env.rng, profile.n, profile.m),
                                       max_iter=int(env.rng.integers(1, 8)), doorbell=False,
                                       label=f"decode {number} on slot {slot}")
            else:
                information = env.rng.integers(0, 1 << profile.m, size=profile.k)
                await klwide.encode(env, ring, slot, profile, information, doorbell=False,
                                    label=f"encode {number} on slot {slot}")
        await ring.doorbell()
        await ring.collect()
        for job in ring.done:
            if job.descriptor.opcode == formats.OP_ENCODE:
                profile = codes[job.descriptor.slot]
                weight = klwide.nonzero_checks(profile, klwide.transmitted(env, job, profile))
                check(weight == 0, f"{job.label}: the block's codeword has {weight} nonzero checks")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def z16_shift_15_gf64(dut):
    """Z = 16 with an information circulant of shift Z - 1 at GF(64)."""
    env = await kltb.start(dut, "wide_z16", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        code = klwide.small_code(env.rng, 6, z=16, shifts={(0, 0): 15, (3, 3): 15},
                                 phase_start=(1, 2, 4, 8))
        profile, _, _, data = klwide.image_bytes(env, code, "z16_gf64")
        check(profile.z == 16 and profile.m == 6, f"Z {profile.z}, m {profile.m}")
        check(any(column < profile.nb - profile.mb and shift == 15
                  for _, column, shift, _ in profile.circulants), "no information shift of 15")
        await klwide.load(env, ring, 1, data)
        _, _, _, hard = klwide.image_bytes(env, profile, "hard")
        await klwide.load(env, ring, 2, hard, label="bring-up tables")
        for number in range(3):
            information = env.rng.integers(0, 64, size=profile.k)
            job = await klwide.encode(env, ring, 1, profile, information, label=f"encode {number}")
            await klwide.check_encode(env, ring, job, profile, f"encode {number}")
            samples = kltb.transmission_samples(env, profile, job.expected.codeword, ebn0=4.0 + number)
            await kltb.post_decode(env, ring, 1, profile, samples, max_iter=9,
                                   label=f"decode {number}")
            await kltb.post_decode(env, ring, 2, profile,
                                   kltb.transmission_samples(env, profile, job.expected.codeword),
                                   max_iter=4, label=f"clean decode {number}")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def row12_inverse_labels_gf64(dut):
    """Rows of degree 12, 4, 12 at GF(64), every label of the first row alpha^62."""
    env = await kltb.start(dut, "wide_row12", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        m = 6
        label = klwide.inverse_alpha(m)
        info_rows = [[0, 1, 2], [0, 1, 2]] + [[0, 2]] * 8
        labels = {(0, column): label for column in range(10)}
        labels[(0, 10)] = label  # d_0
        labels[(0, 12)] = label  # l_2
        degrees = [3, 3] + [2] * 11
        columns = sorted(range(13), key=lambda c: -degrees[c])
        code = klwide.make_code(env.rng, m, 32, 3, info_rows, labels=labels,
                                row_order=[0, 1, 2], column_order=columns,
                                phase_start=(1, 2, 4, 7))
        profile, _, _, data = klwide.image_bytes(env, code, "drops_gf64")
        check(profile.m == m and profile.row_degrees() == [12, 4, 12],
              f"m {profile.m}, row degrees {profile.row_degrees()}")
        row = [h for r, _, _, h in profile.circulants if r == 0]
        check(len(row) == 12 and set(row) == {label}, f"labels of row 0: {row}")
        await klwide.load(env, ring, 1, data)
        # bring-up tables cannot fill an erased column, so their copy sends every column
        clean, _, _, hard = klwide.image_bytes(env, replace(profile, puncture_mask=0), "hard")
        await klwide.load(env, ring, 3, hard, label="bring-up tables")
        for number in range(3):
            information = env.rng.integers(0, 64, size=profile.k)
            job = await klwide.encode(env, ring, 1, profile, information, label=f"encode {number}")
            await klwide.check_encode(env, ring, job, profile, f"encode {number}")
            samples = kltb.transmission_samples(env, profile, job.expected.codeword, ebn0=3.0 + number)
            await kltb.post_decode(env, ring, 1, profile, samples, max_iter=8, label=f"decode {number}")
            job = await kltb.post_decode(env, ring, 3, clean,
                                         kltb.transmission_samples(env, clean, job.expected.codeword),
                                         max_iter=6, label=f"clean decode {number}")
            check(job.expected.record.status == formats.OK, "model: clean codeword does not converge")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def punctured_parity_circulant(dut):
    """A parity column in the puncture mask, and tails of P at least Z, at m = 5 and 6."""
    env = await kltb.start(dut, "wide_punctured_parity", delays=0.2)

    async def body():
        ring = env.ring(3, size=32, cpl_size=32)
        loads = env.ring(0)
        await ring.program()
        await loads.program()

        # both loads first, so that the second runs beside the jobs of the first
        profiles = []
        for slot, m in ((1, 5), (2, 6)):
            profile = klwide.rate_two_thirds(env.rng, m)
            parity = profile.nb - profile.mb + 1
            profile.puncture_mask = 1 << 0 | 1 << parity
            _, _, _, data = klwide.image_bytes(env, profile)
            check(not klwide.image_errors(env, data), "masked profile refused by the model")
            await klwide.load_beside(env, loads, slot, data, label=f"load masked {FIELD_NAMES[m]}")
            profiles.append((slot, m, profile))

        for slot, m, profile in profiles:
            for s, p, k0, e in ((0, 0, 0, profile.n), (17, 33, 5, 600),
                                (0, profile.z + 3, 40, 3000), (3, 2 * profile.z, 0, 200)):
                information = env.rng.integers(0, 1 << m, size=profile.k - s)
                job = await klwide.encode(env, ring, slot, profile, information, s=s, p=p, k0=k0,
                                          e=e, label=f"{FIELD_NAMES[m]} masked encode S {s} P {p}")
                samples = kltb.transmission_samples(env, profile, job.expected.codeword, s, p, k0, e,
                                                    ebn0=4.0)
                await kltb.post_decode(env, ring, slot, profile, samples, max_iter=4, s=s, p=p,
                                       k0=k0, e=e, label=f"{FIELD_NAMES[m]} masked decode S {s} P {p}")
        await env.finish()

    await env.run(body(), 500000)


@cocotb.test()
async def rate_match_5_and_6_bit_symbols(dut):
    """The rate-matching corners of top_rate_match with 5-bit and 6-bit symbols."""
    env = await kltb.start(dut, "wide_rate_match", delays=0.2)

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        loads = env.ring(1)
        await ring.program()
        await loads.program()

        # both loads first, so that the second runs beside the jobs of the first
        profiles = []
        for slot, m in ((0, 5), (1, 6)):
            profile = klwide.rate_two_thirds(env.rng, m)
            _, _, _, data = klwide.image_bytes(env, profile)
            await klwide.load_beside(env, loads, slot, data, label=f"load {FIELD_NAMES[m]}")
            profiles.append((slot, m, profile))

        for slot, m, profile in profiles:
            for label, s, p, k0, e in rate_match_cases(profile, env.lanes):
                label = f"{FIELD_NAMES[m]} {label}"
                t = ratematch.circular_buffer(profile, s, p).size
                check(k0 < t, f"case {label}: K0 {k0} not below T {t}")
                information = env.rng.integers(0, 1 << m, size=profile.k - s)
                job = await klwide.encode(env, ring, slot, profile, information, s=s, p=p, k0=k0,
                                          e=e, label=f"encode, {label}")
                samples = kltb.transmission_samples(env, profile, job.expected.codeword, s, p, k0, e,
                                                    ebn0=4.0)
                await kltb.post_decode(env, ring, slot, profile, samples, max_iter=3, s=s, p=p,
                                       k0=k0, e=e, label=f"decode, {label}")
                if (ring.prod - ring.cpl_cons) % ring.size > 20:
                    await ring.collect()
        await env.finish()

    await env.run(body(), 900000)


@cocotb.test()
async def harq_third_transmission_busy_reads(dut):
    """Three HARQ transmissions at m = 6 while the read channel stalls and a profile image is read."""
    env = await kltb.start(dut, "wide_harq", delays=0.3)

    async def body():
        # The memory holds back R beats most of the time once the profile is
        # loaded. The pattern is drawn first, so the other draws stay as they were.
        stalls = kltb.random_pauses(np.random.default_rng(env.rng.integers(1 << 30)), 0.7)
        ring = env.ring(1)
        other = env.ring(2)
        await ring.program()
        await other.program()
        profile = klwide.rate_two_thirds(env.rng, 6)
        _, _, _, data = klwide.image_bytes(env, profile)
        await klwide.load(env, ring, 2, data)
        await ring.collect()
        env.ram.read_if.r_channel.set_pause_generator(stalls)
        _, _, _, competing = klwide.image_bytes(env, klwide.small_code(env.rng, 5))

        s, p = 24, 100
        t = profile.n - s - p
        word = klwide.codeword(env, profile, s=s)
        harq = env.alloc(profile.n, "HARQ buffer")
        plan = [(False, True, 0, t), (True, True, t // 3, t // 2), (True, True, 2 * t // 3, t + 11)]
        competitors = []
        for number, (harq_in, harq_out, k0, e) in enumerate(plan, 1):
            samples = kltb.transmission_samples(env, profile, word, s, p, k0, e, ebn0=0.5)
            if number == 3:
                # a competing reader: a profile image and an encode on the other ring
                competitors.append(await klwide.load(env, other, 0, competing,
                                                     label="competing image read"))
                competitors.append(await klwide.encode(env, other, 2, profile,
                                                       env.rng.integers(0, 64, size=profile.k),
                                                       label="competing information read"))
            job = await kltb.post_decode(env, ring, 2, profile, samples, max_iter=5, s=s, p=p,
                                         k0=k0, e=e, harq_in=harq_in, harq_out=harq_out, harq=harq,
                                         label=f"transmission {number}")
        await env.wait_all()

        # competing bursts must be requested while the third transmission reads its samples
        def bursts(start, length):
            start &= ~0xF
            return [cycle for cycle, address, _, _ in env.reads_seen
                    if start <= address < start + length]

        cycles = bursts(job.descriptor.src, 16 * formats.sample_beats(job.descriptor.e, 6))
        check(len(cycles) > 1, f"{len(cycles)} sample bursts of the third transmission seen")
        first, last = cycles[0], cycles[-1]
        others = [read for competitor in competitors for read in competitor.expected.reads]
        check(others, "model: the competing jobs read nothing")
        beside = [cycle for start, length in others for cycle in bursts(start, length)
                  if first < cycle < last]
        env.log.info("third transmission sample bursts from cycle %d to %d, %d competing bursts "
                     "between", first, last, len(beside))
        check(beside, f"no competing burst between cycles {first} and {last}, while the third "
                      f"transmission read its samples")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def crc_symbols_straddle_bytes(dut):
    """CRC-16 and CRC-24 over 5-bit and 6-bit symbols, passing, failing and not converged."""
    env = await kltb.start(dut, "wide_crc", delays=0.2)

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        loads = env.ring(1)
        await ring.program()
        await loads.program()
        slot = 0
        for m in (5, 6):
            for crc_type, length in ((1, 16), (2, 24)):
                name = f"{FIELD_NAMES[m]} CRC-{length}"
                profile = klwide.rate_two_thirds(env.rng, m, crc_type=crc_type)
                _, _, _, data = klwide.image_bytes(env, profile, "hard")

                # each load runs beside the decodes of the slot before
                await klwide.load_beside(env, loads, slot, data, label=f"load {name}")
                if len(ring.pending) > 20:
                    await ring.collect(count=len(ring.pending) - 20)
                for s in (0, 3, 13):
                    bits = (profile.k - s) * m
                    good = klwide.codeword(env, profile, s=s, crc_length=length)
                    clean = kltb.transmission_samples(env, profile, good, s=s)
                    job = await kltb.post_decode(env, ring, slot, profile, clean, s=s, max_iter=6,
                                                 label=f"{name} S {s} ({bits} result bits)")
                    check(job.expected.record.status == formats.OK and job.expected.record.crc_ok,
                          f"model: {name} clean codeword must pass")
                    bad = klwide.codeword(env, profile, s=s)
                    job = await kltb.post_decode(env, ring, slot, profile,
                                                 kltb.transmission_samples(env, profile, bad, s=s),
                                                 s=s, max_iter=6, label=f"{name} S {s} wrong CRC")
                    check(job.expected.record.status in (formats.CRC_FAIL, formats.OK),
                          f"model: {name} wrong CRC decodes to {job.expected.record.status}")
                    noisy = clean.copy()
                    noisy[: 4 * m] ^= 0x8
                    await kltb.post_decode(env, ring, slot, profile, noisy, s=s, max_iter=1,
                                           label=f"{name} S {s} flipped, one iteration")
                slot = (slot + 1) % 4
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def switch_on_last_iteration_gf64(dut):
    """Phase switches on the last iteration while the next job's sets load, at GF(64) and GF(32)."""
    env = await kltb.start(dut, "wide_phase_switch", delays=0.15)

    async def body():
        ring = env.ring(0, size=16, cpl_size=16)
        await ring.program()
        profiles = []
        for slot, m, starts in ((0, 6, (1, 2, 3, 4)), (1, 6, (1, 5, 9, 13)), (2, 5, (1, 2, 2, 3))):
            profile = klwide.rate_two_thirds(env.rng, m, z=32, phase_start=starts)
            _, _, _, data = klwide.image_bytes(env, profile)
            await klwide.load(env, ring, slot, data, label=f"load slot {slot}")
            profiles.append(profile)

        # a clean codeword on bring-up tables stops in the first pass of phase 1
        hard = klwide.rate_two_thirds(env.rng, 6, z=32, phase_start=(1, 2, 5, 6))
        await klwide.load(env, ring, 3, klwide.image_bytes(env, hard, "hard")[3],
                          label="bring-up tables")
        profiles.append(hard)

        await ring.collect()
        base = await env.read(kltb.TABLE_LOADS)

        # The decoder may run dry between two jobs, so every job is followed
        # with both bank choices open at its start. The bring-up job stops in
        # its first pass, and its variable-node set may have been preloaded
        # in full behind the job before it.
        banks = klwide.SetBanks()
        plan = [(0, 4), (1, 5), (0, 3), (2, 3), (1, 9), (0, 2), (2, 2), (0, 4), (3, 2), (1, 1),
                (0, 4)]
        for slot, max_iter in plan:
            profile = profiles[slot]
            if slot == 3:
                samples = kltb.transmission_samples(env, profile, klwide.codeword(env, profile))
            else:
                samples = kltb.random_samples(env.rng, profile.n, profile.m)
            job = await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                         doorbell=False, label=f"slot {slot} MAX_ITER {max_iter}")
            banks.decode(slot, env.block.slots[slot].generation, profile, max_iter,
                         job.expected.record, idle=True, cancel_may_count=True)
        await ring.doorbell()
        await env.finish()
        loads = await env.read(kltb.TABLE_LOADS) - base
        env.log.info("%d set loads in the run, the load rules give %s", loads, banks.counts())
        check(loads in banks.counts(),
              f"TABLE_LOADS counted {loads} set loads, the load rules give {banks.counts()}")

    await env.run(body(), 400000)
