"""Layered decodes checked against the model, beside flooding jobs and at the code's corners."""

import math
from dataclasses import replace

import cocotb
import numpy as np

import kltb
import klwide
from kltb import check
from klmodel import decoder, encoder, formats, frontend, image, ratematch

LAYERED = image.LAYERED
FLOODING = image.FLOODING
SCHEDULE_NAMES = {FLOODING: "flooding", LAYERED: "layered"}

# designed tables of each field, first case found is used
TABLE_CASES = {2: ("z16", "default"), 3: ("drops",), 4: ("gf16",)}


def lifting(env, z=16):
    """The smallest Z of at least z that the build takes."""
    step = math.lcm(16, env.lanes)
    return max(step, -(-z // step) * step)


def tables(env, m=2):
    """Phase and frontend tables of a designed case of GF(2^m), random ones where none fits."""
    for name in TABLE_CASES[m]:
        data = kltb.designed_image(name, env.msg_w, env.gf_m_max)
        if data is not None:
            _, phases, fe = image.read_profile_image(data, env.msg_w, env.gf_m_max)
            return phases, fe, True
    env.log.warning("no designed GF(%d) tables at MSG_W %d, using random tables", 1 << m, env.msg_w)
    return (*klwide.random_tables(env.rng, m, env.msg_w, env.gf_m_max), False)


def code_image(env, profile, phases, fe):
    data = image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)
    errors = klwide.image_errors(env, data)
    check(not errors, f"model refuses the profile: {errors}")
    check(data[image.SCHEDULE_BYTE] == profile.schedule, "schedule byte not written")
    return data


def schedule_matters(job, profile, phases):
    """The other schedule would give this job another record or result."""
    other = replace(profile, schedule=1 - profile.schedule)
    result = decoder.decode(other, phases, job.expected.channel[None, :], job.descriptor.max_iter)
    record = job.expected.record
    return (int(result.iterations[0]) != record.iterations
            or int(result.syndrome_weight[0]) != record.syndrome_weight
            or not np.array_equal(result.decisions[0], job.expected.decisions))


def check_layered(job, profile):
    """The model ran the job in the profile's schedule."""
    layered = job.expected.layers is not None
    check(layered == (profile.schedule == LAYERED),
          f"model: {job.label} ran {'layered' if layered else 'flooding'}")


def noisy_samples(env, profile, codeword, ebn0):
    return kltb.transmission_samples(env, profile, codeword, ebn0=ebn0)


def pick_frame(env, profile, phases, fe, max_iter, wanted, ebn0_range, what, batch=48, tries=6):
    """Samples of a codeword whose layered decode in the model shows the wanted event.

    wanted(result, frame) picks a frame. Codewords are sent whole, in
    transmission order, at Eb/N0 drawn from ebn0_range.
    """
    rate = profile.k / profile.n
    order = ratematch.transmission(profile, 0, 0, 0, profile.n)
    for _ in range(tries):
        information = env.rng.integers(0, 1 << profile.m, size=(batch, profile.k))
        words = encoder.encode(profile, information)
        ebn0 = env.rng.uniform(*ebn0_range, size=batch)
        samples = np.stack([kltb.symbol_samples(words[f, order], profile.m,
                                                kltb.noise_sigma(ebn0[f], rate), env.rng)
                            for f in range(batch)])
        x = frontend.channel_indices(samples, fe, profile.m)
        channel = frontend.combine(profile, fe, x, 0, 0, 0)
        result = decoder.decode(profile, phases, channel, max_iter)
        for f in range(batch):
            if wanted(result, f):
                env.log.info("%s: frame at %.2f dB, %d iterations, layers %s", what, ebn0[f],
                             result.iterations[f], [(s.iteration, s.layer, s.syndrome_zero,
                                                     s.changed, s.window)
                                                    for s in result.layers[f][-2 * profile.mb:]])
                return samples[f].reshape(-1)
    check(False, f"model: no frame with {what} in {tries * batch} draws")


def small_code(env, m=2, z=16, **options):
    """4 x 8, information degrees 3, 3, 2, 2, at the build's smallest Z of at least z."""
    options.setdefault("phase_start", (1, 2, 4, 8))
    return klwide.small_code(env.rng, m, z=lifting(env, z), **options)


# the default code on every build
@cocotb.test()
async def default_code(dut):
    """The designed default profile with schedule 1: noisy codewords, random samples, a short limit."""
    env = await kltb.start(dut, "layered_default", delays=0.2)

    async def body():
        ring = env.ring(1)
        await ring.program()
        profile, phases, _, data = kltb.image_for(env, designed=True, schedule=LAYERED)
        designed = kltb.designed_image("default", env.msg_w, env.gf_m_max) is not None
        check(profile.schedule == LAYERED and data[image.SCHEDULE_BYTE] == LAYERED,
              "default image not layered")
        load = await kltb.load_profile(env, ring, 2, data, label="layered default profile")
        check(load.expected.record.status == formats.OK, "model refused the layered default profile")
        jobs = []
        for ebn0 in (2.5, 3.0, 3.5):
            codeword = kltb.random_codeword(env, profile)
            jobs.append(await kltb.post_decode(env, ring, 2, profile,
                                               noisy_samples(env, profile, codeword, ebn0),
                                               max_iter=20, label=f"layered codeword at {ebn0} dB"))
        jobs.append(await kltb.post_decode(env, ring, 2, profile,
                                           kltb.random_samples(env.rng, profile.n, profile.m),
                                           max_iter=3, label="layered random samples"))
        await env.finish()

        for job in jobs:
            check_layered(job, profile)
        check(any(schedule_matters(job, profile, phases) for job in jobs),
              "model: flooding gives every job the same record and result")
        if designed:
            early = [job.record.iterations for job in jobs
                     if job.record.status == formats.OK and job.record.iterations < 20]
            check(early, "no layered decode of the designed default profile stopped early")

    await env.run(body(), 300000)


# flooding and layered jobs together
@cocotb.test()
async def alternating_reloaded_slot(dut):
    """One slot reloaded between flooding and layered images of one code, jobs posted back to back."""
    env = await kltb.start(dut, "layered_reloaded_slot", delays=0.2)

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        phases, fe, _ = tables(env)
        flooding = small_code(env)
        layered = replace(flooding, schedule=LAYERED)
        images = {FLOODING: code_image(env, flooding, phases, fe),
                  LAYERED: code_image(env, layered, phases, fe)}
        jobs = {FLOODING: [], LAYERED: []}
        for number in range(6):
            schedule = (LAYERED, FLOODING)[number % 2]
            profile = (flooding, layered)[schedule]
            name = SCHEDULE_NAMES[schedule]
            load = await kltb.load_profile(env, ring, 3, images[schedule], label=f"load {number}, {name}")
            check(load.expected.record.status == formats.OK, f"model refused the {name} image")
            for job_number in range(2):
                codeword = kltb.random_codeword(env, profile)
                ebn0 = float(env.rng.uniform(2.0, 4.5))
                jobs[schedule].append(await kltb.post_decode(
                    env, ring, 3, profile, noisy_samples(env, profile, codeword, ebn0),
                    max_iter=int(env.rng.integers(4, 13)),
                    label=f"{name} decode {job_number} after load {number} at {ebn0:.2f} dB"))
        await env.finish()

        for schedule, profile in ((FLOODING, flooding), (LAYERED, layered)):
            for job in jobs[schedule]:
                check_layered(job, profile)
            check(any(schedule_matters(job, profile, phases) for job in jobs[schedule]),
                  f"model: every {SCHEDULE_NAMES[schedule]} job decodes the same in the other schedule")

    await env.run(body(), 300000)


@cocotb.test()
async def two_slots_resident(dut):
    """Flooding and layered slots of one code resident together, alternating on one ring, then on two."""
    env = await kltb.start(dut, "layered_two_slots", delays=0.2)

    async def body():
        first = env.ring(0, size=32, cpl_size=32)
        second = env.ring(2, size=32, cpl_size=32)
        await first.program()
        await second.program()
        phases, fe, _ = tables(env)
        flooding = small_code(env)
        layered = replace(flooding, schedule=LAYERED)
        slots = {1: flooding, 2: layered}
        for slot, profile in slots.items():
            await kltb.load_profile(env, first, slot, code_image(env, profile, phases, fe),
                                    label=f"load {SCHEDULE_NAMES[profile.schedule]} slot {slot}")
        await first.collect()

        async def decode(ring, slot, label):
            profile = slots[slot]
            codeword = kltb.random_codeword(env, profile)
            ebn0 = float(env.rng.uniform(2.0, 4.5))
            return await kltb.post_decode(env, ring, slot, profile,
                                          noisy_samples(env, profile, codeword, ebn0),
                                          max_iter=int(env.rng.integers(3, 13)),
                                          label=f"{label} at {ebn0:.2f} dB")

        # one ring, slots taking turns
        jobs = []
        for number in range(8):
            slot = (1, 2)[number % 2]
            jobs.append(await decode(first, slot, f"one ring, job {number} on slot {slot}"))
        await first.collect()

        # two rings, each mostly on its own slot, with one job each on the other
        for number in range(5):
            for ring, slot in ((first, 1), (second, 2)):
                if number == 2:
                    slot = 3 - slot
                jobs.append(await decode(ring, slot,
                                         f"ring {ring.number}, job {number} on slot {slot}"))
        await env.finish()

        for job in jobs:
            check_layered(job, slots[job.descriptor.slot])
        for slot, profile in slots.items():
            check(any(schedule_matters(job, profile, phases) for job in jobs
                      if job.descriptor.slot == slot),
                  f"model: every job of slot {slot} decodes the same in the other schedule")

    await env.run(body(), 400000)


# code corners
@cocotb.test()
async def z16_shift_15(dut):
    """Z = 16 with information circulants of shift Z - 1, designed and bring-up tables."""
    env = await kltb.start(dut, "layered_z16", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        code = small_code(env, shifts={(0, 0): 15, (3, 3): 15}, schedule=LAYERED)
        check(code.z == 16, f"this build takes no Z = 16 (Z {code.z})")
        check(any(column < code.nb - code.mb and shift == 15
                  for _, column, shift, _ in code.circulants), "no information shift of 15")
        phases, fe, _ = tables(env)
        await kltb.load_profile(env, ring, 1, code_image(env, code, phases, fe))
        hard, hard_fe = klwide.hard_tables(2, env.msg_w, env.gf_m_max)
        await kltb.load_profile(env, ring, 2, code_image(env, code, hard, hard_fe),
                                label="bring-up tables")
        jobs = []
        for number, ebn0 in enumerate((2.5, 3.5, 5.0)):
            codeword = kltb.random_codeword(env, code)
            jobs.append(await kltb.post_decode(env, ring, 1, code,
                                               noisy_samples(env, code, codeword, ebn0),
                                               max_iter=12, label=f"decode {number} at {ebn0} dB"))
            clean = await kltb.post_decode(env, ring, 2, code,
                                           kltb.transmission_samples(env, code, codeword),
                                           max_iter=4, label=f"clean decode {number}")
            check(clean.expected.record.status == formats.OK and clean.expected.record.iterations == 2,
                  "model: a clean codeword did not stop at iteration 2")
            jobs.append(clean)
        await env.finish()
        for job in jobs:
            check_layered(job, code)

    await env.run(body(), 300000)


@cocotb.test()
async def row12_inverse_labels(dut):
    """GF(16) rows of degree 12, 4 and 12, every label of the first row alpha^14."""
    env = await kltb.start(dut, "layered_row12", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        m = 4
        label = klwide.inverse_alpha(m)
        info_rows = [[0, 1, 2], [0, 1, 2]] + [[0, 2]] * 8
        labels = {(0, column): label for column in range(10)}
        labels[(0, 10)] = label  # d_0
        labels[(0, 12)] = label  # l_2
        degrees = [3, 3] + [2] * 11
        columns = sorted(range(13), key=lambda c: -degrees[c])
        code = klwide.make_code(env.rng, m, lifting(env), 3, info_rows, labels=labels,
                                row_order=[0, 1, 2], column_order=columns,
                                phase_start=(1, 2, 4, 7), schedule=LAYERED)
        check(code.row_degrees() == [12, 4, 12], f"row degrees {code.row_degrees()}")
        row = [h for r, _, _, h in code.circulants if r == 0]
        check(len(row) == 12 and set(row) == {label}, f"labels of row 0: {row}")
        phases, fe, _ = tables(env, m)
        await kltb.load_profile(env, ring, 1, code_image(env, code, phases, fe))
        hard, hard_fe = klwide.hard_tables(m, env.msg_w, env.gf_m_max)
        await kltb.load_profile(env, ring, 3, code_image(env, code, hard, hard_fe),
                                label="bring-up tables")
        jobs = []
        for number, ebn0 in enumerate((4.0, 6.0, 8.0)):
            codeword = kltb.random_codeword(env, code)
            jobs.append(await kltb.post_decode(env, ring, 1, code,
                                               noisy_samples(env, code, codeword, ebn0),
                                               max_iter=8, label=f"decode {number} at {ebn0} dB"))
            clean = await kltb.post_decode(env, ring, 3, code,
                                           kltb.transmission_samples(env, code, codeword),
                                           max_iter=6, label=f"clean decode {number}")
            check(clean.expected.record.status == formats.OK, "model: a clean codeword did not converge")
        await env.finish()
        for job in jobs:
            check_layered(job, code)

    await env.run(body(), 300000)


@cocotb.test()
async def punctured_parity_circulant(dut):
    """A GF(4) parity column in the puncture mask beside an information column, with tails of Z and more."""
    env = await kltb.start(dut, "layered_punctured_parity", delays=0.2)

    async def body():
        ring = env.ring(3, size=32, cpl_size=32)
        await ring.program()
        # the designed GF(16) tables fill no erased column, so GF(4) it is
        m = 2
        code = klwide.rate_two_thirds(env.rng, m, z=lifting(env), phase_start=(1, 2, 4, 8),
                                      schedule=LAYERED)
        parity = code.nb - code.mb + 1
        code.puncture_mask = 1 << 0 | 1 << parity
        phases, fe, designed = tables(env, m)
        await kltb.load_profile(env, ring, 2, code_image(env, code, phases, fe))
        jobs = []
        for s, p, k0, e in ((0, 0, 0, code.n), (5, 9, 3, 300), (0, code.z + 3, 20, 900),
                            (3, 2 * code.z, 0, 200)):
            codeword = kltb.random_codeword(env, code, s=s)
            samples = kltb.transmission_samples(env, code, codeword, s, p, k0, e, ebn0=6.0)
            jobs.append(await kltb.post_decode(env, ring, 2, code, samples, max_iter=10, s=s, p=p,
                                               k0=k0, e=e, label=f"masked decode S {s} P {p} E {e}"))
        await env.finish()
        for job in jobs:
            check_layered(job, code)
            punctured = ratematch.punctured(code, job.descriptor.s, job.descriptor.p)
            column = slice(parity * code.z, (parity + 1) * code.z)
            check(np.all(punctured[column]), "model: the parity column was sent")
        if designed:
            check(any(job.record.status == formats.OK for job in jobs),
                  "no decode with the parity column punctured converged")

    await env.run(body(), 300000)


@cocotb.test()
async def harq_third_transmission(dut):
    """Three rate-matched transmissions of one codeword combined through the HARQ buffer."""
    env = await kltb.start(dut, "layered_harq", delays=0.3)

    async def body():
        ring = env.ring(1)
        await ring.program()
        code = small_code(env, schedule=LAYERED)
        phases, fe, _ = tables(env)
        await kltb.load_profile(env, ring, 2, code_image(env, code, phases, fe))
        s, p = 5, 20
        t = ratematch.circular_buffer(code, s, p).size
        word = kltb.random_codeword(env, code, s=s)
        harq = env.alloc(code.n, "HARQ buffer")
        plan = [(False, True, 0, t // 2), (True, True, t // 3, t // 2), (True, True, 2 * t // 3, t + 5)]
        jobs = []
        for number, (harq_in, harq_out, k0, e) in enumerate(plan, 1):
            samples = kltb.transmission_samples(env, code, word, s, p, k0, e, ebn0=1.5)
            jobs.append(await kltb.post_decode(env, ring, 2, code, samples, max_iter=6, s=s, p=p,
                                               k0=k0, e=e, harq_in=harq_in, harq_out=harq_out,
                                               harq=harq, label=f"transmission {number}"))
        await env.finish()
        for job in jobs:
            check_layered(job, code)
        channels = [job.expected.channel for job in jobs]
        check(not np.array_equal(channels[1], channels[2]), "model: the third transmission combined nothing")
        check(np.count_nonzero(channels[2] != code.erasure) > np.count_nonzero(channels[0] != code.erasure),
              "model: the third transmission fills no more symbols than the first")

    await env.run(body(), 300000)


# iteration limits and the stop rule
@cocotb.test()
async def iteration_limits(dut):
    """MAX_ITER 1, 2 and 32 with phases at 1, 2, 9 and 25, on random samples and noisy codewords."""
    env = await kltb.start(dut, "layered_limits", delays=0.2)

    async def body():
        ring = env.ring(3)
        await ring.program()
        code = small_code(env, phase_start=(1, 2, 9, 25), schedule=LAYERED)
        phases, fe, _ = tables(env)
        await kltb.load_profile(env, ring, 0, code_image(env, code, phases, fe))
        jobs = []
        for max_iter in (1, 2, 32):
            job = await kltb.post_decode(env, ring, 0, code,
                                         kltb.random_samples(env.rng, code.n, code.m),
                                         max_iter=max_iter, label=f"random samples, MAX_ITER {max_iter}")
            check(job.expected.record.iterations == max_iter
                  and job.expected.record.status == formats.NOT_CONVERGED,
                  f"model: random samples ended {job.expected.record.describe()}")
            check(len(job.expected.layers) == max_iter * code.mb, "model: layers run")
            jobs.append(job)
            codeword = kltb.random_codeword(env, code)
            jobs.append(await kltb.post_decode(env, ring, 0, code,
                                               noisy_samples(env, code, codeword, 2.5),
                                               max_iter=max_iter,
                                               label=f"codeword at 2.5 dB, MAX_ITER {max_iter}"))
        await env.finish()
        for job in jobs:
            check_layered(job, code)

    await env.run(body(), 300000)


def closes(result, frame, mb):
    """The frame succeeded by a window of clean layers."""
    steps = result.layers[frame]
    return bool(steps) and steps[-1].window == mb


@cocotb.test()
async def earliest_success(dut):
    """Success at the last layer of iteration 2, the earliest point, with bring-up and designed tables."""
    env = await kltb.start(dut, "layered_earliest", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        code = small_code(env, schedule=LAYERED)
        phases, fe, designed = tables(env)
        hard, hard_fe = klwide.hard_tables(2, env.msg_w, env.gf_m_max)
        await kltb.load_profile(env, ring, 0, code_image(env, code, hard, hard_fe),
                                label="bring-up tables")
        await kltb.load_profile(env, ring, 1, code_image(env, code, phases, fe))
        codeword = kltb.random_codeword(env, code)
        jobs = [await kltb.post_decode(env, ring, 0, code, kltb.transmission_samples(env, code, codeword),
                                       max_iter=20, label="clean codeword, bring-up tables")]
        if designed:
            def wanted(result, f):
                return result.iterations[f] == 2 and closes(result, f, code.mb)

            samples = pick_frame(env, code, phases, fe, 20, wanted, (4.0, 7.0), "success at iteration 2")
            jobs.append(await kltb.post_decode(env, ring, 1, code, samples, max_iter=20,
                                               label="noisy codeword, designed tables"))
        await env.finish()
        for job in jobs:
            steps = job.expected.layers
            check(job.expected.record.status == formats.OK and job.expected.record.iterations == 2
                  and len(steps) == 2 * code.mb and steps[-1].window == code.mb,
                  f"model: {job.label} did not succeed at the last layer of iteration 2")
            check(job.record.iterations == 2, f"{job.label}: ITERATIONS {job.record.iterations}")

    await env.run(body(), 300000)


@cocotb.test()
async def window_across_iterations(dut):
    """Successes whose window of Mb clean layers closes after layer 0 of a later iteration."""
    env = await kltb.start(dut, "layered_window_boundary", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        code = small_code(env, schedule=LAYERED)
        phases, fe, designed = tables(env)
        check(designed, "no designed GF(4) tables for this build")
        await kltb.load_profile(env, ring, 3, code_image(env, code, phases, fe))

        def wanted(result, f):
            return closes(result, f, code.mb) and result.layers[f][-1].layer != code.mb - 1

        jobs = []
        for number in range(2):
            samples = pick_frame(env, code, phases, fe, 20, wanted, (2.0, 4.0),
                                 "a window across an iteration boundary")
            jobs.append(await kltb.post_decode(env, ring, 3, code, samples, max_iter=20,
                                               label=f"window across iterations {number}"))
        await env.finish()
        for job in jobs:
            steps = job.expected.layers
            last = steps[-1]
            check(last.window == code.mb and 0 <= last.layer < code.mb - 1
                  and steps[-1 - last.layer - 1].iteration == last.iteration - 1,
                  f"model: {job.label} closed at iteration {last.iteration} layer {last.layer}")
            check(job.record.iterations == last.iteration,
                  f"{job.label}: ITERATIONS {job.record.iterations}, window closed in {last.iteration}")

    await env.run(body(), 300000)


@cocotb.test()
async def window_reset_by_changed_decision(dut):
    """A layer whose checks all sum to zero but which changes a decision sets the window back to 0."""
    env = await kltb.start(dut, "layered_window_reset", delays=0.2)

    def resets(steps):
        return [i for i, step in enumerate(steps) if i and step.iteration > 1 and step.syndrome_zero
                and step.changed and steps[i - 1].window > 0]

    async def body():
        ring = env.ring(1)
        await ring.program()
        code = small_code(env, schedule=LAYERED)
        phases, fe, designed = tables(env)
        check(designed, "no designed GF(4) tables for this build")
        await kltb.load_profile(env, ring, 0, code_image(env, code, phases, fe))

        jobs = []
        for number, converge in enumerate((True, False)):
            def wanted(result, f, converge=converge):
                return resets(result.layers[f]) and (result.syndrome_weight[f] == 0) == converge

            samples = pick_frame(env, code, phases, fe, 16, wanted, (1.5, 4.0),
                                 f"a window reset by a changed decision ({'OK' if converge else 'NOT_CONVERGED'})")
            jobs.append(await kltb.post_decode(env, ring, 0, code, samples, max_iter=16,
                                               label=f"window reset {number}"))
        await env.finish()
        for job in jobs:
            found = resets(job.expected.layers)
            check(found and job.expected.layers[found[0]].window == 0,
                  f"model: {job.label} has no window reset by a changed decision")

    await env.run(body(), 300000)


# loader
@cocotb.test()
async def schedule_refused(dut):
    """Schedule bytes 2 and 255 are refused, and jobs on the slot then complete with PROFILE_INVALID."""
    env = await kltb.start(dut, "layered_refused", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        code = small_code(env)
        phases, fe, _ = tables(env)
        good = code_image(env, code, phases, fe)
        slot = 1
        jobs = []
        await kltb.load_profile(env, ring, slot, good, label="flooding load")
        jobs.append(await kltb.post_decode(env, ring, slot, code,
                                           kltb.random_samples(env.rng, code.n, code.m),
                                           max_iter=2, label="decode on the valid slot"))
        for value in (2, 255):
            bad = kltb.with_schedule(good, value)
            check(klwide.image_errors(env, bad) == ["schedule"], f"model: schedule {value} not refused alone")
            load = await kltb.load_profile(env, ring, slot, bad, label=f"schedule {value}")
            check(load.expected.record.status == formats.PROFILE_REFUSED, "model: load not refused")
            # one decode held by the load, one posted after its record
            held = await kltb.post_decode(env, ring, slot, code,
                                          kltb.random_samples(env.rng, code.n, code.m),
                                          max_iter=2, label=f"decode held by schedule {value}")
            await ring.collect()
            status = await kltb.profile_status(env, slot)
            check(status & 0x7 == 0, f"PROFILE_STATUS of slot {slot} is 0x{status:02x} after a refused load")
            later = await kltb.post_decode(env, ring, slot, code,
                                           kltb.random_samples(env.rng, code.n, code.m),
                                           max_iter=2, label=f"decode after schedule {value}")
            await ring.collect()
            for job in (held, later):
                check(job.expected.record.status == formats.PROFILE_INVALID,
                      f"model: {job.label} ended {job.expected.record.describe()}")
        layered = replace(code, schedule=LAYERED)
        await kltb.load_profile(env, ring, slot, code_image(env, layered, phases, fe),
                                label="layered load")
        jobs.append(await kltb.post_decode(env, ring, slot, layered,
                                           kltb.random_samples(env.rng, code.n, code.m),
                                           max_iter=2, label="decode on the layered slot"))
        await env.finish()
        check_layered(jobs[-1], layered)

    await env.run(body(), 200000)


@cocotb.test()
async def version_2_flooding(dut):
    """Version 2 images load as flooding whatever their byte 258 holds."""
    env = await kltb.start(dut, "layered_version_2", delays=0.2)

    async def body():
        ring = env.ring(3)
        await ring.program()
        code = small_code(env)
        phases, fe, _ = tables(env)
        old = image.write_profile_image(code, phases, fe, env.msg_w, env.gf_m_max, version=2)
        jobs = []
        for value in (1, 2, 255):
            data = bytearray(old)
            data[image.SCHEDULE_BYTE] = value
            check(data[1] == 2 and not klwide.image_errors(env, bytes(data)),
                  f"model refuses a version 2 image with byte 258 = {value}")
            load = await kltb.load_profile(env, ring, 0, bytes(data), label=f"version 2, byte 258 = {value}")
            check(load.expected.record.status == formats.OK, "model: version 2 load not OK")
            for number in range(2):
                codeword = kltb.random_codeword(env, code)
                ebn0 = float(env.rng.uniform(2.0, 4.0))
                jobs.append(await kltb.post_decode(env, ring, 0, code,
                                                   noisy_samples(env, code, codeword, ebn0),
                                                   max_iter=12,
                                                   label=f"decode {number} on version 2 with {value}"))
        await env.finish()
        for job in jobs:
            check_layered(job, code)
        check(any(schedule_matters(job, code, phases) for job in jobs),
              "model: every job decodes the same in the layered schedule")

    await env.run(body(), 200000)
