"""Decode rate with a CRC profile, and the read channel during a profile load beside table set loads."""

import dataclasses

import cocotb
import numpy as np

import kltb
import klwide
import kltraffic
from kltb import check
from klmodel import formats, image

# phase 0 runs to iteration 39, so the rate runs stay in phase 0
PHASE_ZERO_ONLY = (1, 40, 40, 40)

# every iteration from 1 to 4 enters a new phase, so each loads both sets
PHASE_EVERY_ITERATION = (1, 2, 3, 4)

CRC_24 = 2

# The CRC field is part of the K - S result symbols, so a decode of a CRC
# profile reads the same decisions and writes the same result beats as the
# same decode without the CRC. The output stage takes one decision word a
# cycle, and a check that keeps that pace can only add its own pipeline and
# the compare after the last word. We allow 32 cycles a job for that. The
# specification gives no figure, so the allowance is this test's own.
CRC_ALLOWANCE = 32

# The memory answers every burst at once here, so a beat that waits with
# RVALID high waits only for the block. The DMA keeps its own buffer of four
# beats and RREADY is a flop ahead of it, and no client may hold the channel
# while it waits for other traffic. We take 16 cycles as the longest wait of
# an offered beat. The specification gives no bound, so this one is the
# test's own.
STALL_LIMIT = 16

RATE_JOBS = 8


def widest_code(env, m):
    """3 x 16 at Z = 128, the largest information part the profile rules allow.

    Nb is at most 16 and a row carries at most 12 circulants, so three rows
    with degree-2 information columns give 13 information columns (1,664
    symbols, 32 circulants, 4,096 edges). Two rows cannot hold 14 columns.
    """
    info_rows = [sorted({j % 3, (j + 1) % 3}) for j in range(13)]
    code = klwide.make_code(env.rng, m, 128, 3, info_rows, crc_type=CRC_24,
                            phase_start=PHASE_ZERO_ONLY)
    check(max(code.row_degrees()) <= 12 and code.edges <= env.edges,
          f"code of row degrees {code.row_degrees()} and {code.edges} edges breaks the rules")
    return code


async def rate_batch(env, ring, slot, profile, words, where):
    """Cycles a job over back-to-back decodes, from the second record to the last."""
    jobs = []
    for number, word in enumerate(words):
        samples = kltb.transmission_samples(env, profile, word)
        job = await kltb.post_decode(env, ring, slot, profile, samples, max_iter=20,
                                     doorbell=False, label=f"{where} decode {number}")
        record = job.expected.record
        check(record.syndrome_weight == 0 and record.status in (formats.OK, formats.CRC_FAIL),
              f"model: {job.label} gives {record.describe()}, the run needs converging decodes")
        jobs.append(job)
    await ring.doorbell()
    await ring.collect(poll=256)
    for job in jobs:
        if profile.crc_length:
            check(job.record.crc_checked, f"{job.label}: CRC_CHECKED is 0")
    done = sorted(kltraffic.job_record_cycles(env, ring, jobs))
    period = (done[-1] - done[1]) / (len(done) - 2)
    iterations = sum(job.record.iterations for job in jobs) / len(jobs)
    env.log.info("%s: %.1f cycles a job over %d back-to-back decodes, %.2f iterations a job",
                 where, period, len(jobs), iterations)
    return period


async def crc_rate(env, m):
    ring = env.ring(0, size=32, cpl_size=32)
    await ring.program()
    with_crc, _, _, data = klwide.image_bytes(env, widest_code(env, m), "hard")
    await klwide.load(env, ring, 0, data, label=f"load GF({1 << m}) with CRC-24")
    plain = dataclasses.replace(with_crc, crc_type=0)
    plain, _, _, data = klwide.image_bytes(env, plain, "hard")
    await klwide.load(env, ring, 1, data, label=f"load GF({1 << m}) without CRC")
    await ring.collect()
    count = with_crc.k
    env.log.info("GF(%d) code %d x %d, Z = %d: %d information symbols (%d result bytes), "
                 "%d edges", 1 << m, with_crc.mb, with_crc.nb, with_crc.z, count,
                 formats.packed_length(count, m), with_crc.edges)

    # every third word fails its CRC, so both CRC outcomes are checked
    words = [klwide.codeword(env, with_crc, crc_length=0 if number % 3 == 2 else 24)
             for number in range(RATE_JOBS)]
    without = await rate_batch(env, ring, 1, plain, words, "no CRC")
    crc = await rate_batch(env, ring, 0, with_crc, words, "CRC-24")
    text = (f"GF({1 << m}), {count} information symbols: {crc:.1f} cycles a job with CRC-24, "
            f"{without:.1f} without, {crc - without:+.1f} cycles a job, allowance {CRC_ALLOWANCE}")
    env.log.info("%s", text)
    print(text, flush=True)
    await env.finish()
    check(crc <= without + CRC_ALLOWANCE,
          f"CRC-24 costs {crc - without:.1f} cycles a job ({crc:.1f} against {without:.1f} "
          f"without it), above the allowance of {CRC_ALLOWANCE}")


@cocotb.test()
async def crc_rate_gf64(dut):
    """Back-to-back converging GF(64) decodes of 1,664 information symbols with and without CRC-24."""
    env = await kltb.start(dut, "review_crc_rate_gf64")
    check(env.gf_m_max == 6, f"the build's field limit is {env.gf_m_max}, GF(64) needs 6")
    await env.run(crc_rate(env, 6), 200000)


@cocotb.test()
async def crc_rate_gf16(dut):
    """The same at GF(16), 2,048 symbols with 1,664 of information."""
    env = await kltb.start(dut, "review_crc_rate_gf16")
    await env.run(crc_rate(env, 4), 200000)


class TableLoadSamples:
    """TABLE_LOADS read again and again over the register port, with the cycle of each answer."""

    def __init__(self, env):
        self.env = env
        self.seen = []
        self.running = True
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while self.running:
            value = await self.env.read(kltb.TABLE_LOADS)
            self.seen.append((self.env.cycle(), value))
            await self.env.cycles(16)

    async def stop(self):
        self.running = False
        await self.task

    def loads_between(self, start, end):
        inside = [value for cycle, value in self.seen if start <= cycle <= end]
        before = [value for cycle, value in self.seen if cycle < start]
        if not inside or not before:
            return 0
        return inside[-1] - before[-1]


def buffer_reads(env, start, length, since=0):
    return [read for read in env.reads_seen[since:]
            if read[1] < start + length and start < read[1] + 16 * read[2]]


@cocotb.test()
async def read_channel_during_set_load(dut):
    """LOAD_PROFILE on ring 1 during the GF(64) set loads of a decode, beside the next job's fill.

    Slot 0 holds a GF(64) code whose decode enters a new phase in each of
    iterations 1 to 4, so it loads a 288-word set in nearly every pass. The
    decode behind it, on slot 1, reads HARQ input and samples. Ring 1 posts
    a LOAD_PROFILE for slot 2, whose 80 KB image is read while those set
    loads go on. The memory answers at once, and no R beat may wait longer
    than STALL_LIMIT cycles for the block.
    """
    env = await kltb.start(dut, "review_read_channel")

    async def body():
        check(env.gf_m_max == 6, f"the build's field limit is {env.gf_m_max}, GF(64) needs 6")
        decodes = env.ring(0)
        loads = env.ring(1)
        await decodes.program()
        await loads.program()
        busy = klwide.rate_two_thirds(env.rng, 6, z=128, phase_start=PHASE_EVERY_ITERATION)
        busy, _, _, data = klwide.image_bytes(env, busy)
        await klwide.load(env, decodes, 0, data, label="load GF(64), four phases, slot 0")
        nxt = klwide.rate_two_thirds(env.rng, 6, z=128, phase_start=PHASE_ZERO_ONLY)
        nxt, _, _, data = klwide.image_bytes(env, nxt)
        await klwide.load(env, decodes, 1, data, label="load GF(64), slot 1")
        late = klwide.small_code(env.rng, 6, z=32, phase_start=PHASE_ZERO_ONLY)
        late, _, _, late_data = klwide.image_bytes(env, late)
        await decodes.collect()
        set_words = image.set_words(env.msg_w, env.gf_m_max)
        check(set_words == (288, 288), f"GF(64) sets of {set_words} words, expected 288 and 288")

        since = len(env.reads_seen)
        stalls = kltraffic.ReadStalls(env)
        table_loads = TableLoadSamples(env)

        # the current decode, through four phases
        max_iter = 6
        current = await kltb.post_decode(env, decodes, 0, busy, kltraffic.samples(env, busy),
                                         max_iter=max_iter, doorbell=False,
                                         label="slot 0 decode through four phases")
        record = current.expected.record
        check(record.status == formats.NOT_CONVERGED and record.iterations == max_iter,
              f"model: {current.label} gives {record.describe()}, the case needs {max_iter} "
              f"iterations")

        # the next decode, with HARQ input
        harq = env.alloc(nxt.n, "HARQ buffer of slot 1")
        env.put(harq, env.rng.integers(0, 64, size=nxt.n, dtype=np.uint8).tobytes())
        following = await kltb.post_decode(env, decodes, 1, nxt, kltraffic.samples(env, nxt),
                                           max_iter=2, harq_in=True, harq_out=True, harq=harq,
                                           doorbell=False, label="slot 1 decode with HARQ input")
        await decodes.doorbell()

        # the profile load, fetched after both decodes by ring priority
        load = await klwide.load(env, loads, 2, late_data, label="load GF(64) into slot 2")
        await env.wait_all()
        await table_loads.stop()
        stalls.stop()

        # the case must have happened as planned
        image_reads = buffer_reads(env, load.descriptor.src, len(late_data), since)
        check(image_reads, "no read of the slot 2 image seen")
        window = (image_reads[0][0], image_reads[-1][0])
        during = table_loads.loads_between(*window)
        check(during > 0, f"no table set load completed while the slot 2 image was read "
                          f"(cycles {window[0]} to {window[1]})")
        fill = buffer_reads(env, harq, nxt.n, since) + buffer_reads(
            env, following.descriptor.src, 16 * formats.sample_beats(following.descriptor.e, 6),
            since)
        check(any(window[0] <= cycle <= window[1] for cycle, _, _, _ in fill),
              f"the slot 1 fill issued no read while the slot 2 image was read "
              f"(cycles {window[0]} to {window[1]})")
        ends = kltraffic.job_record_cycles(env, decodes, [current])
        check(ends[0] > window[0], "the slot 0 decode ended before the image read began")

        # the loaded slot decodes
        await kltb.post_decode(env, decodes, 2, late, kltraffic.samples(env, late),
                               max_iter=2, label="slot 2 decode after its load")
        await env.wait_all()
        await env.finish()

        identifiers = {identifier for _, _, _, identifier in image_reads}
        longest = stalls.longest()
        held = [run for run in stalls.runs if run[1] > STALL_LIMIT]
        others = [run for run in held if run[2] not in identifiers]
        text = (f"longest R beat wait {longest[1]} cycles from cycle {longest[0]} (ID "
                f"{longest[2]}); {len(held)} waits above {STALL_LIMIT} of "
                f"{sum(run[1] for run in held)} cycles in all, {len(others)} of them on an ID "
                f"other than the image's {sorted(identifiers)}; {during} set loads "
                f"completed while the image was read (cycles {window[0]} to {window[1]})")
        env.log.info("%s", text)
        print(text, flush=True)
        check(longest[1] <= STALL_LIMIT,
              f"an R beat waited {longest[1]} cycles for RREADY, limit {STALL_LIMIT}: {text}")

    await env.run(body(), 300000)
