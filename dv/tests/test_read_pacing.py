"""The shared read channel while the HARQ, sample and encoder information reads are busy."""

import cocotb

import kltb
import klwide
import kltraffic
from kltb import check
from klmodel import formats

# The memory answers every burst at once here, so a beat that waits with
# RVALID high waits only for the block. We hold every reader to the 16 cycles
# of the read channel test of the table set loads. The specification gives
# no bound, so this one is the tests' own. It is checked twice: on the beat
# offered (the run of RVALID without RREADY, as in that test), and on each
# burst from its AR to its last beat. The second also counts the cycles a
# beat spent behind a slow burst ahead of it, which a reader taking a beat
# every few cycles never shows in the first.
STALL_LIMIT = 16

# phase 0 runs to iteration 39, so a decode loads its sets once
PHASE_ZERO_ONLY = (1, 40, 40, 40)


def long_code(env, m=2):
    """2 x 8 at Z = 128 with six information columns of degree 2, 768 symbols in 16 circulants."""
    code = klwide.make_code(env.rng, m, 128, 2, [[0, 1]] * 6, phase_start=PHASE_ZERO_ONLY)
    check(code.edges <= env.edges, f"{code.edges} edges, the build has {env.edges}")
    return code


async def load_slot(env, ring, slot, code, label):
    profile, _, _, data = klwide.image_bytes(env, code)
    await klwide.load(env, ring, slot, data, label=label)
    return profile


def sample_buffer(job, m):
    return job.descriptor.src, 16 * formats.sample_beats(job.descriptor.e, m)


def information_buffer(job, profile):
    return job.descriptor.src, formats.packed_length(profile.k - job.descriptor.s, profile.m)


async def keep_busy(ring, running, post):
    """Post jobs through post(number) two at a time, collecting each pair, until running is done."""
    jobs = []
    while not running.done():
        for _ in range(2):
            jobs.append(await post(len(jobs)))
        await ring.collect(poll=16)
    return jobs


class Watch:
    """R beat waits and read bursts over the busy part of a test."""

    def __init__(self, env):
        self.env = env
        self.stalls = kltraffic.ReadStalls(env)
        self.bursts = kltraffic.ReadBursts(env)

    def stop(self):
        self.stalls.stop()
        self.bursts.stop()

    def busy(self, *buffers):
        return kltraffic.busy_cycles(self.bursts.inside([buffer for group in buffers
                                                         for buffer in group]))

    def overlap(self, first, second):
        """Cycles in which a burst of each group of buffers was outstanding."""
        return len(self.busy(first) & self.busy(second))

    def fills(self, jobs, buffers_of):
        """(first AR, last beat) of each job's reads, the buffers of a job given by buffers_of."""
        out = []
        for job in jobs:
            bursts = [burst for burst in self.bursts.inside(buffers_of(job))
                      if burst[2] is not None]
            if bursts:
                out.append((min(burst[0] for burst in bursts), max(burst[2] for burst in bursts)))
        return out

    def during(self, windows, buffers):
        """Bursts of the buffers outstanding in some cycle of one of the windows."""
        return sum(1 for burst in self.bursts.inside(buffers) if burst[2] is not None
                   and any(burst[0] <= end and start <= burst[2] for start, end in windows))

    def spans(self, buffers):
        """AR cycle and last beat of each burst of the buffers, for failure messages."""
        return [(burst[0], burst[2]) for burst in self.bursts.inside(buffers)]

    def name_of(self, run, buffers):
        return self.buffer_of(self.bursts.owner(run[0], run[2]), buffers)

    @staticmethod
    def buffer_of(burst, buffers):
        if burst is None:
            return "unknown"
        for name, group in buffers.items():
            if any(start <= burst[3] < start + length for start, length in group):
                return name
        return "other"

    def finish(self, where, buffers, notes=""):
        """Report the waits by the buffer whose beat waited, then check them."""
        longest = self.stalls.longest()
        held = [run for run in self.stalls.runs if run[1] > STALL_LIMIT]
        counts = {}
        for run in held:
            name = self.name_of(run, buffers)
            counts[name] = counts.get(name, 0) + 1
        owner = self.name_of(longest, buffers) if longest[0] is not None else "none"

        # waits of whole bursts, by the buffer read
        bursts = self.bursts.bursts()
        short = [burst for burst in bursts if burst[2] is None]
        check(bursts and not short, f"{len(short)} of {len(bursts)} read bursts seen without "
                                    f"their last beat, the first {short[:1]}")
        waits = kltraffic.burst_waits(bursts, self.stalls.runs)
        worst = {}
        for cycles, burst in waits:
            name = self.buffer_of(burst, buffers)
            if cycles > worst.get(name, (-1, None))[0]:
                worst[name] = (cycles, burst)
        burst_wait, burst = max(worst.values(), key=lambda item: item[0], default=(0, None))
        late = sum(1 for cycles, _ in waits if cycles > STALL_LIMIT)

        spans = []
        for name, group in buffers.items():
            span, longest_burst = kltraffic.longest_span(self.bursts.inside(group))
            if longest_burst is not None:
                spans.append(f"{name} {span + 1}")
        waited = sum(run[1] for run in self.stalls.runs)
        text = (f"{where}: longest wait of an offered R beat {longest[1]} cycles from cycle "
                f"{longest[0]} (ID {longest[2]}, {owner}), {len(held)} above {STALL_LIMIT} "
                f"{dict(sorted(counts.items()))}; longest wait of a burst from its AR "
                f"{burst_wait} cycles (AR at cycle {burst[0] if burst else None}, ID "
                f"{burst[5] if burst else None}), {late} of {len(waits)} bursts above "
                f"{STALL_LIMIT}, by buffer "
                f"{ {name: cycles for name, (cycles, _) in sorted(worst.items())} }; "
                f"{waited} cycles of RVALID without RREADY in all; longest first-to-last beat of "
                f"a burst: {', '.join(spans)}; {notes}")
        self.env.log.info("%s", text)
        print(text, flush=True)
        check(longest[1] <= STALL_LIMIT and burst_wait <= STALL_LIMIT,
              f"R beats waited up to {longest[1]} cycles once offered and bursts up to "
              f"{burst_wait} cycles from their AR, limit {STALL_LIMIT}: {text}")


@cocotb.test()
async def harq_decodes_beside_load_and_encode(dut):
    """Back-to-back decodes with HARQ input on ring 1 while ring 0 loads profiles and encodes.

    The decodes take turns on two slots of 2 x 8 GF(4) codes at Z = 128, each
    with its own HARQ buffer of 1,024 bytes, so every fill copies the
    frontend tables before it takes its HARQ bytes. A completion ring of
    three records keeps ring 1 to two jobs in flight, one decoding and one
    filling, so no more than four jobs are active and ring 0 is fetched as
    soon as it posts. Ring 0 posts an encode and a load when each fill's
    first read is seen, because an encode's information read is a single
    burst and seldom met a fill when posted at other times.
    """
    env = await kltb.start(dut, "read_pacing_harq")

    async def body():
        others = env.ring(0)
        decodes = env.ring(1, cpl_size=3)
        await others.program()
        await decodes.program()
        profiles = [await load_slot(env, decodes, slot, long_code(env), f"load slot {slot}")
                    for slot in (0, 1)]
        late = [klwide.image_bytes(env, klwide.small_code(env.rng, 2, z=32))[3] for _ in range(2)]
        await decodes.collect()

        watch = Watch(env)
        reads = kltraffic.FirstReads(env)
        jobs = []
        for number in range(8):
            slot = number % 2
            profile = profiles[slot]
            samples = kltraffic.samples(env, profile)
            job = await kltb.post_decode(env, decodes, slot, profile, samples, max_iter=2,
                                         harq_in=True, doorbell=False,
                                         label=f"decode {number} on slot {slot}")
            jobs.append(job)
        await decodes.doorbell()
        collecting = cocotb.start_soon(decodes.collect())

        def fill_buffers(job):
            return [(job.descriptor.harq, profiles[0].n), sample_buffer(job, 2)]

        # an encode and a load on ring 0 at the start of each fill
        loads = []
        encodes = []
        for number, job in enumerate(jobs):
            await reads.wait(fill_buffers(job), f"read of {job.label}")
            information = kltraffic.information(env, profiles[1])
            encodes.append(await klwide.encode(env, others, 1, profiles[1], information,
                                               label=f"encode {number}"))
            slot = 2 + number % 2
            load = await kltb.load_profile(env, others, slot, late[number % 2],
                                           label=f"load {number} into slot {slot}")
            check(load.expected.record.status == formats.OK,
                  f"model: {load.label} gives status {load.expected.record.status}")
            loads.append(load)
            await others.collect(poll=16)
        await collecting
        await env.wait_all()
        watch.stop()
        await env.finish()

        # the case must have happened as planned
        buffers = {
            "HARQ": [(job.descriptor.harq, profiles[0].n) for job in jobs],
            "samples": [sample_buffer(job, 2) for job in jobs],
            "image": [(job.descriptor.src, len(late[0])) for job in loads],
            "information": [information_buffer(job, profiles[1]) for job in encodes],
        }
        fills = watch.fills(jobs, fill_buffers)
        images = watch.during(fills, buffers["image"])
        informations = watch.during(fills, buffers["information"])
        with_image = watch.overlap(buffers["HARQ"], buffers["image"])
        with_information = watch.overlap(buffers["HARQ"], buffers["information"])
        check(images > 0 and informations > 0,
              f"{images} image and {informations} information bursts were outstanding while a "
              f"decode read its HARQ bytes and samples, the case needs both (image bursts "
              f"{watch.spans(buffers['image'])[:4]}, information bursts "
              f"{watch.spans(buffers['information'])[:4]}, fills {fills})")
        check(with_image + with_information > 0,
              f"no image or information burst was outstanding beside a HARQ burst (HARQ bursts "
              f"{watch.spans(buffers['HARQ'])})")
        watch.finish("HARQ decodes beside loads and encodes", buffers,
                     f"{images} image and {informations} information bursts outstanding during "
                     f"the decodes' HARQ and sample reads, HARQ bursts outstanding beside image "
                     f"bursts for {with_image} cycles and beside information bursts for "
                     f"{with_information}")

    await env.run(body(), 200000)


@cocotb.test()
async def long_encodes_beside_decodes(dut):
    """Twelve encodes of 768 GF(4) symbols back to back on ring 0, beside decodes on ring 1.

    A completion ring of three records keeps each ring to two jobs in flight,
    so the next encode is fetched while one runs, and the decodes take the
    other two job places. The decodes stop after one iteration and
    read HARQ input, so a fill is under way for most of the time the encodes
    run.
    """
    env = await kltb.start(dut, "read_pacing_encodes")

    async def body():
        encodes_ring = env.ring(0, cpl_size=3)
        decodes_ring = env.ring(1, cpl_size=3)
        await encodes_ring.program()
        await decodes_ring.program()
        decoded = await load_slot(env, decodes_ring, 0, long_code(env), "load slot 0")
        encoded = await load_slot(env, decodes_ring, 1, long_code(env), "load slot 1")
        await decodes_ring.collect()

        watch = Watch(env)
        decodes = []
        for number in range(8):
            samples = kltraffic.samples(env, decoded)
            job = await kltb.post_decode(env, decodes_ring, 0, decoded, samples, max_iter=1,
                                         harq_in=True, doorbell=False, label=f"decode {number}")
            decodes.append(job)
        encodes = []
        for number in range(12):
            information = kltraffic.information(env, encoded)
            encodes.append(await klwide.encode(env, encodes_ring, 1, encoded, information,
                                               doorbell=False, label=f"encode {number}"))
        await decodes_ring.doorbell()
        await encodes_ring.doorbell()
        await env.wait_all()
        watch.stop()
        await env.finish()

        # the case must have happened as planned
        buffers = {
            "information": [information_buffer(job, encoded) for job in encodes],
            "samples": [sample_buffer(job, 2) for job in decodes],
            "HARQ": [(job.descriptor.harq, decoded.n) for job in decodes],
        }
        records = kltraffic.ring_record_cycles(env, encodes_ring, encodes)
        fetched = []
        starts = []
        for job in encodes:
            address = kltraffic.descriptor_address(encodes_ring, job.index)
            fetches = [read[0] for read in env.reads_seen[watch.bursts.since:]
                       if read[1] == address]
            bursts = watch.bursts.inside([information_buffer(job, encoded)])
            check(fetches and bursts, f"{job.label}: {len(fetches)} descriptor fetches and "
                                      f"{len(bursts)} information reads seen")
            fetched.append(fetches[0])
            starts.append(bursts[0][0])
        later = range(1, len(encodes))
        waiting = sum(1 for number in later if fetched[number] < records[number - 1])
        early = sum(1 for number in later if starts[number] < records[number - 1])
        check(waiting > 0, "no encode was fetched before the encode ahead of it ended")
        fills = watch.fills(decodes, lambda job: [sample_buffer(job, 2),
                                                  (job.descriptor.harq, decoded.n)])
        during = watch.during(fills, buffers["information"])
        beside = watch.overlap(buffers["information"], buffers["samples"] + buffers["HARQ"])
        check(during > 0, f"no information burst was outstanding while a decode read its "
                          f"samples (information bursts {watch.spans(buffers['information'])}, "
                          f"fills {fills})")
        watch.finish("long encodes beside decodes", buffers,
                     f"{waiting} of {len(encodes) - 1} encodes fetched and {early} reading their "
                     f"information before the one ahead ended; {during} information bursts "
                     f"outstanding during the decodes' sample and HARQ reads, beside sample or "
                     f"HARQ bursts for {beside} cycles")

    await env.run(body(), 200000)


@cocotb.test()
async def gf64_harq_decodes_beside_encode(dut):
    """GF(64) decodes with HARQ input and samples on ring 1 while ring 0 encodes GF(64).

    Six decodes use a 4 x 12 code at Z = 128, so each reads 96 HARQ beats and
    288 sample beats. A completion ring of three records keeps ring 1 to
    two jobs in flight, and ring 0 posts encodes of the same code, two at a
    time, until the last decode completes.
    """
    env = await kltb.start(dut, "read_pacing_gf64")

    async def body():
        check(env.gf_m_max == 6, f"the build's field limit is {env.gf_m_max}, GF(64) needs 6")
        encodes_ring = env.ring(0)
        decodes_ring = env.ring(1, cpl_size=3)
        await encodes_ring.program()
        await decodes_ring.program()
        code = klwide.rate_two_thirds(env.rng, 6, z=128, phase_start=PHASE_ZERO_ONLY)
        profile = await load_slot(env, decodes_ring, 0, code, "load GF(64) into slot 0")
        await decodes_ring.collect()

        watch = Watch(env)
        decodes = []
        for number in range(6):
            samples = kltraffic.samples(env, profile)
            job = await kltb.post_decode(env, decodes_ring, 0, profile, samples, max_iter=2,
                                         harq_in=True, doorbell=False,
                                         label=f"GF(64) decode {number}")
            decodes.append(job)
        await decodes_ring.doorbell()
        collecting = cocotb.start_soon(decodes_ring.collect())

        async def post(number):
            information = kltraffic.information(env, profile)
            return await klwide.encode(env, encodes_ring, 0, profile, information,
                                       label=f"GF(64) encode {number}")

        encodes = await keep_busy(encodes_ring, collecting, post)
        await collecting
        await env.wait_all()
        watch.stop()
        await env.finish()

        # the case must have happened as planned
        buffers = {
            "HARQ": [(job.descriptor.harq, profile.n) for job in decodes],
            "samples": [sample_buffer(job, 6) for job in decodes],
            "information": [information_buffer(job, profile) for job in encodes],
        }
        fills = watch.fills(decodes, lambda job: [(job.descriptor.harq, profile.n),
                                                  sample_buffer(job, 6)])
        during = watch.during(fills, buffers["information"])
        with_harq = watch.overlap(buffers["information"], buffers["HARQ"])
        with_samples = watch.overlap(buffers["information"], buffers["samples"])
        check(during > 0, f"no information burst was outstanding while a decode read its HARQ "
                          f"bytes and samples (information bursts "
                          f"{watch.spans(buffers['information'])}, fills {fills})")
        check(with_harq + with_samples > 0,
              f"no information burst was outstanding beside a HARQ or sample burst (HARQ bursts "
              f"{watch.spans(buffers['HARQ'])})")
        watch.finish("GF(64) HARQ decodes beside encodes", buffers,
                     f"{during} information bursts outstanding during the decodes' HARQ and "
                     f"sample reads, beside HARQ bursts for {with_harq} cycles and beside "
                     f"sample bursts for {with_samples}")

    await env.run(body(), 200000)
