"""Latency, throughput, activity and table loads of the default profile, GF(64) and the layered default code."""

import os

import cocotb
import numpy as np

import kltb
import kltraffic
import klwide
from kltb import check
from klmodel import decoder, formats, frontend, image
from test_layered_tables import layer_steps

LATENCY_LIMIT = 18500
THROUGHPUT_TARGET = 150.0  # Mb/s of decoded information at 384 MHz
ACTIVITY_MARGIN = 1.05
# Lowest point of the 0.25 dB grid where the model averages at most four
# ITERATIONS with default_w5.img, as make accuracy measures it on 2000 frames.
# It must be measured again whenever that image is regenerated.
OPERATING_EBN0 = 5.75
# The same point for gf64_w6_g6.img on the wide-field build (FER 5.0e-3 there).
GF64_OPERATING_EBN0 = 11.25


def report(env, text):
    env.log.info("%s (measured by make test)", text)
    print(f"{text} (measured by make test)", flush=True)


def model_iterations(env, profile, phases, fe, ebn0, frames=200):
    """Mean ITERATIONS of the model at one Eb/N0, for the log."""
    rng = np.random.default_rng(env.seed)
    graph = decoder.Graph(profile)
    codewords = [kltb.random_codeword(env, profile) for _ in range(frames)]
    sigma = kltb.noise_sigma(ebn0, profile.k / profile.n)
    samples = kltb.symbol_samples(np.array(codewords), profile.m, sigma, rng)
    channel = frontend.channel_indices(samples, fe, profile.m)
    result = decoder.decode(profile, phases, channel, 20, graph)
    return float(result.iterations.mean())


async def latency_decode(env, ring, profile):
    """Post one decode that runs 20 iterations, and its cycles from descriptor
    fetch to completion record."""
    samples = kltb.random_samples(env.rng, profile.n, profile.m)
    job = await kltb.post_decode(env, ring, 0, profile, samples, max_iter=20, label="latency")
    check(job.expected.record.iterations == 20, "model: the input converged, pick another seed")
    await ring.collect(poll=16)
    done = kltraffic.job_record_cycles(env, ring, [job])[0]
    address = ring.desc_base + 32 * job.index
    fetches = [cycle for cycle, start, _, _ in env.reads_seen if start == address]
    check(fetches, "no descriptor fetch seen")
    return done - fetches[0]


async def counters(env):
    names = ("CN_ACTIVE", "VN_ACTIVE", "SYN_ACTIVE", "TABLE_LOADS")
    addresses = (kltb.CN_ACTIVE, kltb.VN_ACTIVE, kltb.SYN_ACTIVE, kltb.TABLE_LOADS)
    return {name: await env.read(address) for name, address in zip(names, addresses)}


def check_activity(env, values, iterations, edges, where):
    limit = ACTIVITY_MARGIN * edges * iterations
    for name in ("CN_ACTIVE", "VN_ACTIVE"):
        report(env, f"{name} {where}: {values[name]} lane-cycles for {iterations} iterations, "
                    f"limit {limit:.0f} ({values[name] / max(edges * iterations, 1):.3f} x edges x iterations)")
    return [f"{name} {values[name]} above {limit:.0f} {where}" for name in ("CN_ACTIVE", "VN_ACTIVE")
            if values[name] > limit or values[name] == 0]


@cocotb.test()
async def latency(dut):
    env = await kltb.start(dut, "targets_latency")

    async def body():
        ring = env.ring(0)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=True)
        await kltb.load_profile(env, ring, 0, data)
        await ring.collect()
        await env.write(kltb.COUNTER_CLEAR, 1)
        cycles = await latency_decode(env, ring, profile)
        report(env, f"latency from descriptor fetch to completion at MAX_ITER 20: {cycles} cycles, "
                    f"limit {LATENCY_LIMIT}")
        values = await counters(env)
        problems = check_activity(env, values, 20, profile.edges, "for one decode")
        report(env, f"TABLE_LOADS for one decode of 20 iterations: {values['TABLE_LOADS']}")
        await env.finish()
        check(cycles <= LATENCY_LIMIT, f"latency {cycles} cycles above {LATENCY_LIMIT}")
        check(not problems, "; ".join(problems))

    await env.run(body(), 200000)


@cocotb.test()
async def throughput(dut):
    env = await kltb.start(dut, "targets_throughput")

    async def body():
        profile, phases, fe, data = kltb.image_for(env, designed=True)
        check(kltb.designed_image("default", env.msg_w) is not None,
              "no designed tables for the default profile: the operating point cannot be set")
        ebn0 = OPERATING_EBN0
        mean = model_iterations(env, profile, phases, fe, ebn0)
        report(env, f"operating point: {ebn0:.2f} dB Eb/N0, model mean {mean:.2f} iterations on 200 frames")

        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        await kltb.load_profile(env, ring, 0, data)
        await ring.collect()
        await env.write(kltb.COUNTER_CLEAR, 1)
        jobs_count = 12
        jobs = []
        for number in range(jobs_count):
            codeword = kltb.random_codeword(env, profile)
            samples = kltb.transmission_samples(env, profile, codeword, ebn0=ebn0)
            jobs.append(await kltb.post_decode(env, ring, 0, profile, samples, max_iter=20,
                                               label=f"decode {number}", doorbell=False))
        await ring.doorbell()
        await ring.collect(poll=256)
        done = sorted(kltraffic.job_record_cycles(env, ring, jobs))
        values = await counters(env)
        iterations = sum(job.record.iterations for job in jobs)
        bits = (jobs_count - 1) * profile.k * profile.m
        cycles = done[-1] - done[0]
        rate = bits / (cycles / (kltb.CLOCK_MHZ * 1e6)) / 1e6
        report(env, f"throughput on {jobs_count} back-to-back decodes at {ebn0:.2f} dB: {rate:.1f} Mb/s "
                    f"({cycles} cycles for {jobs_count - 1} jobs, mean {iterations / jobs_count:.2f} "
                    f"iterations), target {THROUGHPUT_TARGET}")
        problems = check_activity(env, values, iterations, profile.edges, "for the run")
        report(env, f"TABLE_LOADS per job in the run: {values['TABLE_LOADS'] / jobs_count:.2f}")
        await env.finish()
        check(rate >= THROUGHPUT_TARGET, f"throughput {rate:.1f} Mb/s below {THROUGHPUT_TARGET}")
        check(not problems, "; ".join(problems))

    await env.run(body(), 600000)


@cocotb.test()
async def steady_state_table_loads(dut):
    env = await kltb.start(dut, "targets_table_loads")

    async def body():
        ring = env.ring(0)
        await ring.program()
        profile = kltb.fit_profile(kltb.default_profile(env.rng), env.lanes, env.edges)
        profile, _, _, data = kltb.hard_image(env, profile)
        await kltb.load_profile(env, ring, 0, data)
        await ring.collect()
        loads = []
        for number in range(5):
            codeword = kltb.random_codeword(env, profile)
            job = await kltb.post_decode(env, ring, 0, profile,
                                         kltb.transmission_samples(env, profile, codeword),
                                         max_iter=20, label=f"clean decode {number}")
            check(job.expected.record.iterations == 2, "model: clean decode must stop at 2")
            await ring.collect()
            loads.append(await env.read(kltb.TABLE_LOADS))
        steady = loads[-1] - loads[1]
        report(env, f"TABLE_LOADS after each of five decodes of one phase: {loads}")
        report(env, f"TABLE_LOADS in steady state over three jobs: {steady}")
        await env.finish()
        check(steady == 0, f"{steady} table loads over three jobs that stay in phase 0")

    await env.run(body(), 200000)


# figures of the wide-field build, reported as measured
def wide_profile(env):
    """(profile, phase tables, frontend tables, image, tables kind) of the GF(64) figures."""
    code = kltb.team_profile("gf64")
    kind = "designed" if klwide.designed_case(env, "gf64") else "random"
    return (*klwide.image_bytes(env, code, "gf64"), kind)


@cocotb.test(skip=int(os.environ.get("KL_GF_M_MAX", 4)) < 6)
async def gf64_figures(dut):
    """Latency, throughput, lane activity and table loads of a GF(64) profile, without targets."""
    env = await kltb.start(dut, "targets_gf64")

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        profile, phases, fe, data, kind = wide_profile(env)
        report(env, f"GF(64) figures on {profile.mb} x {profile.nb}, Z = {profile.z}, "
                    f"{profile.edges} edges, {kind} tables")
        await klwide.load(env, ring, 0, data)
        await ring.collect()

        # latency at 20 iterations
        await env.write(kltb.COUNTER_CLEAR, 1)
        cycles = await latency_decode(env, ring, profile)
        report(env, f"GF(64) latency from descriptor fetch to completion at MAX_ITER 20: "
                    f"{cycles} cycles")
        values = await counters(env)
        report_activity(env, values, 20, profile.edges, "GF(64), one decode")
        report(env, f"GF(64) TABLE_LOADS for one decode of 20 iterations: {values['TABLE_LOADS']}")

        # throughput on back-to-back decodes at the operating point
        check(kind == "designed", "no designed GF(64) tables: the operating point cannot be set")
        ebn0 = GF64_OPERATING_EBN0
        mean = model_iterations(env, profile, phases, fe, ebn0)
        report(env, f"GF(64) operating point: {ebn0:.2f} dB Eb/N0, model mean {mean:.2f} iterations "
                    f"on 200 frames")
        await env.write(kltb.COUNTER_CLEAR, 1)
        jobs = []
        for number in range(24):
            word = klwide.codeword(env, profile)
            samples = kltb.transmission_samples(env, profile, word, ebn0=ebn0)
            jobs.append(await kltb.post_decode(env, ring, 0, profile, samples, max_iter=20,
                                               label=f"decode {number}", doorbell=False))
        await ring.doorbell()
        await ring.collect(poll=256)
        done = sorted(kltraffic.job_record_cycles(env, ring, jobs))
        values = await counters(env)
        iterations = sum(job.record.iterations for job in jobs)
        bits = (len(jobs) - 1) * profile.k * profile.m
        cycles = done[-1] - done[0]
        rate = bits / (cycles / (kltb.CLOCK_MHZ * 1e6)) / 1e6
        report(env, f"GF(64) throughput on {len(jobs)} back-to-back decodes at {ebn0:.2f} dB: "
                    f"{rate:.1f} Mb/s ({cycles} cycles for {len(jobs) - 1} jobs, mean "
                    f"{iterations / len(jobs):.2f} iterations)")
        report_activity(env, values, iterations, profile.edges, "GF(64), the run")
        report(env, f"GF(64) TABLE_LOADS per job in the run: {values['TABLE_LOADS'] / len(jobs):.2f}")
        check(values["CN_ACTIVE"] and values["VN_ACTIVE"], f"activity counters read {values}")
        await env.finish()

    await env.run(body(), 600000)


def report_activity(env, values, iterations, edges, where):
    for name in ("CN_ACTIVE", "VN_ACTIVE", "SYN_ACTIVE"):
        report(env, f"{name} for {where}: {values[name]} lane-cycles for {iterations} iterations "
                    f"({values[name] / max(edges * iterations, 1):.3f} x edges x iterations)")


# layered version of the default code, reported beside the flooding figures
def layered_default(env):
    """(profile, phase tables, frontend tables, image, source) of the layered default profile.

    A designed layered image is taken when the build has one, and otherwise
    the shipped default image with its schedule byte set to layered.
    """
    path = kltb.CASES / f"default_w{env.msg_w}_layered.img"
    if env.gf_m_max == 4 and path.exists():
        data = path.read_bytes()
        profile, phases, fe = image.read_profile_image(data, env.msg_w, env.gf_m_max)
        check(profile.schedule == image.LAYERED, f"{path.name} is not a layered image")
        return profile, phases, fe, data, path.name
    data = kltb.designed_image("default", env.msg_w)
    check(data is not None, "no designed tables for the default profile: the operating point "
                            "cannot be set")
    profile, phases, fe = image.read_profile_image(data, env.msg_w, env.gf_m_max)
    profile = image.Profile(**{**profile.__dict__, "schedule": image.LAYERED})
    data = image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)
    return profile, phases, fe, data, "the default image with the layered schedule"


def edge_steps(env, jobs):
    """Edges processed by the layers that the model ran for the jobs."""
    total = 0
    for job in jobs:
        graph = env.block.slots[job.descriptor.slot].graph
        degree = {row: len(members) for row, members in graph.rows}
        total += sum(degree[step.row] * graph.profile.z for step in layer_steps(job))
    return total


def report_layered_activity(env, values, steps, where):
    for name in ("CN_ACTIVE", "VN_ACTIVE"):
        report(env, f"layered {name} {where}: {values[name]} lane-cycles for {steps} edges in the "
                    f"layers run ({values[name] / max(steps, 1):.3f} x edges x layers / Mb)")


@cocotb.test()
async def layered_figures(dut):
    """Iterations, throughput, latency, lane activity and table loads of the layered default code.

    The figures are reported without targets. Every job is checked against
    the model.
    """
    env = await kltb.start(dut, "targets_layered")

    async def body():
        profile, phases, fe, data, source = layered_default(env)
        report(env, f"layered figures from {source}")
        ebn0 = OPERATING_EBN0
        mean = model_iterations(env, profile, phases, fe, ebn0)
        report(env, f"layered operating point: {ebn0:.2f} dB Eb/N0, model mean {mean:.2f} "
                    f"iterations on 200 frames")

        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        await kltb.load_profile(env, ring, 0, data)
        await ring.collect()
        check(ring.done[-1].record.status == formats.OK, "layered default image refused")

        # latency at 20 iterations
        await env.write(kltb.COUNTER_CLEAR, 1)
        cycles = await latency_decode(env, ring, profile)
        report(env, f"layered latency from descriptor fetch to completion at MAX_ITER 20: "
                    f"{cycles} cycles")
        values = await counters(env)
        report_layered_activity(env, values, edge_steps(env, ring.done[-1:]), "for one decode")
        report(env, f"layered TABLE_LOADS for one decode of 20 iterations: {values['TABLE_LOADS']}")

        # back-to-back decodes at the operating point
        await env.write(kltb.COUNTER_CLEAR, 1)
        jobs = []
        for number in range(12):
            codeword = kltb.random_codeword(env, profile)
            samples = kltb.transmission_samples(env, profile, codeword, ebn0=ebn0)
            jobs.append(await kltb.post_decode(env, ring, 0, profile, samples, max_iter=20,
                                               label=f"layered decode {number}", doorbell=False))
        steps = edge_steps(env, jobs)
        await ring.doorbell()
        await ring.collect(poll=256)
        done = sorted(kltraffic.job_record_cycles(env, ring, jobs))
        values = await counters(env)
        iterations = sum(job.record.iterations for job in jobs)
        bits = (len(jobs) - 1) * profile.k * profile.m
        cycles = done[-1] - done[0]
        rate = bits / (cycles / (kltb.CLOCK_MHZ * 1e6)) / 1e6
        report(env, f"layered throughput on {len(jobs)} back-to-back decodes at {ebn0:.2f} dB: "
                    f"{rate:.1f} Mb/s ({cycles} cycles for {len(jobs) - 1} jobs, mean "
                    f"{iterations / len(jobs):.2f} iterations)")
        report_layered_activity(env, values, steps, "for the run")
        report(env, f"layered TABLE_LOADS per job in the run: "
                    f"{values['TABLE_LOADS'] / len(jobs):.2f}")
        check(values["CN_ACTIVE"] and values["VN_ACTIVE"], f"activity counters read {values}")
        await env.finish()

    await env.run(body(), 300000)
