"""Table set loads around failed and aborted jobs, and four resident GF(64) profiles."""

import cocotb

import kltb
import klwide
import kltraffic
from kltb import check
from klmodel import formats, image
from test_phase_switch import TableLoadLog
from test_wide_tables import load_ends

# phase 0 runs to iteration 39, so every decode here stays in phase 0
PHASE_ZERO_ONLY = (1, 40, 40, 40)

# cycles from the last sample AR of a 16-symbol decode that we allow for its
# fill to end and the decoder to take it as the next job
HANDOVER_CYCLES = 64


def generation(env, slot):
    return env.block.slots[slot].generation


def track(env, banks, job, profile, idle=False):
    d = job.descriptor
    banks.decode(d.slot, generation(env, d.slot), profile, d.max_iter, job.expected.record, idle)


async def check_loads(env, banks, base, where):
    loads = await env.read(kltb.TABLE_LOADS) - base
    check(loads in banks.counts(),
          f"{where}: TABLE_LOADS counted {loads} set loads, the load rules give {banks.counts()}")
    env.log.info("%s: %d set loads so far, the load rules give %s", where, loads, banks.counts())
    return loads


def never_converges(job, max_iter):
    record = job.expected.record
    check(record.status == formats.NOT_CONVERGED and record.iterations == max_iter,
          f"model: {job.label} gives {record.describe()}, the case needs {max_iter} iterations")


def last_read(env, start, length):
    cycles = [cycle for cycle, address, beats, _ in env.reads_seen
              if address < start + length and start < address + 16 * beats]
    check(cycles, f"no read of 0x{start:08x} seen")
    return cycles[-1]


def record_cycle(env, job):
    return kltraffic.record_cycles(env, job.ring)[job.record_slot][-1]


@cocotb.test()
async def next_job_with_error_loads_nothing(dut):
    """A next decode whose fill failed, or whose ring is aborted, wants no table set.

    Each round runs a long decode on slot 0 whose sets are already in the
    banks, and behind it a decode on a slot of its own that fails (SLVERR on
    a sample beat, SLVERR on the HARQ buffer) or whose ring is aborted during
    its fill. No set of that slot may be loaded, so the round loads nothing,
    and the first good decode of each of these slots later loads both of its
    sets.
    """
    env = await kltb.start(dut, "review_error_next_job")

    async def body():
        decodes = env.ring(0)
        aborted = env.ring(1)
        await decodes.program()
        await aborted.program()
        m = env.gf_m_max
        cn_words, vn_words = image.set_words(env.msg_w, env.gf_m_max)
        profiles = {}
        for slot in range(4):
            code = klwide.rate_two_thirds(env.rng, m, z=32, phase_start=PHASE_ZERO_ONLY)
            profiles[slot], _, _, data = klwide.image_bytes(env, code)
            await klwide.load(env, decodes, slot, data, label=f"load GF({1 << m}) into slot {slot}")
        await env.wait_all()
        base = await env.read(kltb.TABLE_LOADS)
        banks = klwide.SetBanks()

        def samples(slot):
            return kltraffic.samples(env, profiles[slot])

        job = await kltb.post_decode(env, decodes, 0, profiles[0], samples(0), max_iter=2,
                                     label="slot 0 sets into the banks")
        track(env, banks, job, profiles[0], idle=True)
        await env.wait_all()
        await check_loads(env, banks, base, "first decode of slot 0")

        async def long_decode(label):
            job = await kltb.post_decode(env, decodes, 0, profiles[0], samples(0), max_iter=24,
                                         label=label)
            never_converges(job, 24)
            track(env, banks, job, profiles[0], idle=True)
            return job

        async def decode_after(label):
            job = await kltb.post_decode(env, decodes, 0, profiles[0], samples(0), max_iter=3,
                                         label=label)
            track(env, banks, job, profiles[0])

        # the failed job's last read must come early enough in the long decode
        # for both of its sets to load there, or the round shows nothing
        def check_window(current, failed_at, where):
            window = record_cycle(env, current) - failed_at
            env.log.info("%s: the long decode wrote its record %d cycles after the failed read",
                         where, window)
            check(window > 2 * (cn_words + vn_words),
                  f"{where}: only {window} cycles of the long decode left after the failed read")

        # SLVERR on a sample beat
        first = await long_decode("long decode before a sample read error")
        failed = await kltb.post_decode(env, decodes, 1, profiles[1], samples(1), max_iter=4,
                                        label="sample read error on slot 1",
                                        status=formats.DMA_READ_ERR, doorbell=False)
        beats = formats.sample_beats(failed.descriptor.e, m)
        bad = failed.descriptor.src + 16 * (beats // 2)
        env.read_errors.append((bad, bad + 16))
        await decodes.doorbell()
        await decode_after("decode after the sample read error")
        await env.wait_all()
        check_window(first, last_read(env, failed.descriptor.src, 16 * beats), "sample read error")
        await check_loads(env, banks, base, "round with a sample read error")

        # SLVERR on the HARQ buffer
        first = await long_decode("long decode before a HARQ read error")
        harq = env.alloc(profiles[2].n, "HARQ buffer with an error")
        env.read_errors.append((harq + 32, harq + 48))
        failed = await kltb.post_decode(env, decodes, 2, profiles[2], samples(2), max_iter=4,
                                        harq_in=True, harq=harq, label="HARQ read error on slot 2",
                                        status=formats.DMA_READ_ERR)
        await decode_after("decode after the HARQ read error")
        await env.wait_all()
        check_window(first, last_read(env, harq, profiles[2].n), "HARQ read error")
        await check_loads(env, banks, base, "round with a HARQ read error")

        # abort of ring 1 while its decode fills
        first = await long_decode("long decode on ring 0 beside an abort")
        failed = await kltb.post_decode(env, aborted, 3, profiles[3], samples(3), max_iter=4,
                                        label="decode of aborted ring 1 on slot 3", doorbell=False)
        kltraffic.expect_aborted(failed)
        gate = kltraffic.hold_reads(env, failed.descriptor.src, 16)
        await aborted.doorbell()
        await gate.wait()
        control = aborted.reg(kltb.RING_CTRL)
        await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
        await env.cycles(20)
        released = env.cycle()
        gate.release()
        await decode_after("decode after the abort")
        await kltraffic.poll(env, control, 0x3, 0)
        await env.wait_all()
        await env.write(control, kltb.RING_ENABLE)
        check_window(first, released, "abort during the fill")
        await check_loads(env, banks, base, "round with an aborted ring")

        # the failed jobs' slots still have no set in a bank
        for slot in (1, 2, 3):
            job = await kltb.post_decode(env, decodes, slot, profiles[slot], samples(slot),
                                         max_iter=2, label=f"first good decode of slot {slot}")
            track(env, banks, job, profiles[slot], idle=slot == 1)
        await env.wait_all()
        await check_loads(env, banks, base, "first good decodes of slots 1 to 3")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def abort_keeps_set_load_of_next_job(dut):
    """ABORT of ring 1 while a set loads that the next decode, of ring 0, needs too.

    Both decodes are on slot 0, which is loaded again before each round so
    that its sets are in no bank. The decode of ring 1 becomes the current
    job and loads its check-node set and then its variable-node set, and the
    decode of ring 0 behind it has a short transmission, so that its fill
    ends early. A round without an abort gives the cycles at which the two
    loads end. The abort comes late in one load, and that load must go on:
    it ends before the abort plus a whole set's words, which a restarted load
    cannot, and TABLE_LOADS counts each set once. A load that ends too soon
    after ring 0's samples were read is left out, because ring 0's decode
    may not be the next job yet at the abort, and the load could then be
    cancelled rightly. At the default build this leaves out the check-node
    set.
    """
    env = await kltb.start(dut, "review_abort_keeps_load")

    async def body():
        others = env.ring(0)
        aborted = env.ring(1)
        await others.program()
        await aborted.program()
        writes = kltraffic.RegisterWrites(env)
        m = env.gf_m_max
        words = image.set_words(env.msg_w, env.gf_m_max)
        code = klwide.rate_two_thirds(env.rng, m, z=32, phase_start=PHASE_ZERO_ONLY)
        profile, _, _, data = klwide.image_bytes(env, code)
        control = aborted.reg(kltb.RING_CTRL)

        async def round_with(label, kind=None, reference=None):
            await klwide.load(env, others, 0, data, label=f"load slot 0 before {label}")
            await env.wait_all()
            before = await env.read(kltb.TABLE_LOADS)
            log = TableLoadLog(env, step=1)
            first = await kltb.post_decode(env, aborted, 0, profile, kltraffic.samples(env, profile),
                                           max_iter=2, label=f"ring 1 decode, {label}")
            rung = writes.taken(aborted.reg(kltb.DESC_PROD))[-1][0]
            await kltraffic.wait_consumed(env, aborted, aborted.prod)
            e = 16
            second = await kltb.post_decode(env, others, 0, profile,
                                            kltb.random_samples(env.rng, e, m), max_iter=2, e=e,
                                            label=f"ring 0 decode, {label}")
            abort_at = None
            if kind is not None:
                kltraffic.expect_aborted(first)
                end = reference[kind]
                await kltraffic.at_cycle(env, rung + end - words[kind] // 3)
                await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
                abort_at = writes.taken(control)[-1][0] - rung
                await kltraffic.poll(env, control, 0x3, 0)
            await env.wait_all()
            await log.stop()
            if kind is not None:
                await env.write(control, kltb.RING_ENABLE)
            ends = load_ends(log, rung, before)
            loads = await env.read(kltb.TABLE_LOADS) - before
            check(loads == 2, f"{label}: {loads} set loads for two decodes of one slot in phase 0, "
                              f"expected its check-node and variable-node set once each")
            filled = last_read(env, second.descriptor.src, 16) - rung
            env.log.info("%s: loads end %s cycles after the doorbell, abort taken at %s, ring 0's "
                         "samples read at %d", label, ends, abort_at, filled)
            return ends, abort_at, filled

        reference, _, read_at = await round_with("no abort")
        check(len(reference) == 2 and reference[0] > words[0] and reference[1] - reference[0] > words[1],
              f"reference loads end at {reference} cycles after the doorbell")

        rounds = 0
        for kind, name in ((0, "check-node"), (1, "variable-node")):
            label = f"abort during the {name} set load"
            if reference[kind] - words[kind] // 3 < read_at + HANDOVER_CYCLES:
                env.log.info("%s left out: the load ends %d cycles after ring 0's samples were read",
                             label, reference[kind] - read_at)
                continue
            rounds += 1
            ends, abort_at, filled = await round_with(label, kind, reference)
            start = reference[kind] - words[kind]
            check(start < abort_at < reference[kind],
                  f"{label}: abort taken {abort_at} cycles after the doorbell, outside the load "
                  f"from {start} to {reference[kind]} of the reference round")
            check(filled + HANDOVER_CYCLES < abort_at,
                  f"{label}: ring 0's samples were read at {filled}, too close to the abort at "
                  f"{abort_at} for its fill to have ended")
            check(len(ends) == 2, f"{label}: loads ended at {ends}")
            check(ends[kind] < abort_at + words[kind],
                  f"{label}: the load ended {ends[kind] - abort_at} cycles after the abort, so it "
                  f"was started again ({words[kind]} words)")
        check(rounds, "no set load ends late enough after ring 0's fill for an abort")
        writes.stop()
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def four_gf64_slots(dut):
    """Four GF(64) profiles resident, then slot 2 loaded again with a GF(4) profile.

    Each slot has random tables, so a frontend or phase image read from
    another slot's place would change the decisions. Decodes of 12 iterations
    enter all four phases and load up to eight sets each, and decodes of 6
    iterations stay in phase 0, so alternating between two slots loads
    nothing once both are in the banks. Every decode of a batch after the
    first is longer than the fill of the one behind it, so the next job is
    handed over while the current one runs.
    """
    env = await kltb.start(dut, "review_four_gf64_slots")

    async def body():
        check(env.gf_m_max == 6, f"the build's field limit is {env.gf_m_max}, GF(64) needs 6")
        ring = env.ring(2, size=32, cpl_size=32)
        await ring.program()
        starts = (1, 7, 9, 11)
        codes = (
            klwide.rate_two_thirds(env.rng, 6, z=32, phase_start=starts),
            klwide.small_code(env.rng, 6, z=64, phase_start=starts),
            klwide.small_code(env.rng, 6, z=32, phase_start=starts),
            klwide.rate_two_thirds(env.rng, 6, z=48, phase_start=starts),
        )
        profiles = {}
        for slot, code in enumerate(codes):
            profiles[slot], _, _, data = klwide.image_bytes(env, code)
            check(len(data) == image.image_size(6, 6), "GF(64) image size")
            await klwide.load(env, ring, slot, data, label=f"load GF(64) into slot {slot}")
        await ring.collect()
        state = await env.read(kltb.PROFILE_STATUS)
        for slot in range(4):
            check(state >> 8 * slot & 0x7 == 1,
                  f"PROFILE_STATUS 0x{state:08x}: slot {slot} not valid with no load pending")
        base = await env.read(kltb.TABLE_LOADS)
        banks = klwide.SetBanks()

        async def batch(plan, where):
            for number, (slot, max_iter) in enumerate(plan):
                profile = profiles[slot]
                job = await kltb.post_decode(env, ring, slot, profile,
                                             kltraffic.samples(env, profile), max_iter=max_iter,
                                             doorbell=False,
                                             label=f"{where}: decode {number} on slot {slot}")
                never_converges(job, max_iter)
                track(env, banks, job, profile, idle=number == 0)
            await ring.doorbell()
            await ring.collect()
            return await check_loads(env, banks, base, where)

        async def encodes(where):
            for slot, profile in profiles.items():
                information = env.rng.integers(0, 1 << profile.m, size=profile.k)
                job = await klwide.encode(env, ring, slot, profile, information,
                                          label=f"{where}: encode on slot {slot}")
                await klwide.check_encode(env, ring, job, profile, f"{where}: encode on slot {slot}")

        every_phase = [(slot, 12) for slot in range(4)]
        alternating = [(0, 6), (1, 6), (0, 6), (1, 6), (3, 6), (2, 6), (3, 6), (2, 6), (0, 12),
                       (3, 12), (0, 6), (3, 6)]
        await batch(every_phase, "each GF(64) slot through four phases")
        await batch(alternating, "GF(64) slots alternating")
        await encodes("four GF(64) slots")

        # slot 2 again, now GF(4)
        code = klwide.rate_two_thirds(env.rng, 2, z=32, phase_start=starts)
        profiles[2], _, _, data = klwide.image_bytes(env, code)
        before = await kltb.profile_status(env, 2)
        await klwide.load(env, ring, 2, data, label="load GF(4) into slot 2")
        await ring.collect()
        after = await kltb.profile_status(env, 2)
        check(after & 0x7 == 1 and after >> 4 != before >> 4,
              f"slot 2 state 0x{after:02x} after the GF(4) load (0x{before:02x} before)")
        await batch(every_phase, "slot 2 GF(4), each slot through four phases")
        await batch([(2, 6), (0, 6), (2, 6), (0, 6), (3, 6), (2, 6), (1, 6), (2, 12)],
                    "slot 2 GF(4), slots alternating")
        await encodes("slot 2 GF(4)")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def gf64_harq_fill_rate(dut):
    """Fill rate of a GF(64) decode with and without HARQ input, reported with no target.

    Each decode is posted alone, so that its fill meets no other reader and
    no channel half is taken, and its sets are in the banks after the first
    one. We time the fill from the first AR of the job's HARQ buffer or
    samples. The last R beat of its samples comes before the fill ends, and
    the first rise of CN_ACTIVE after it, so the two give an upper and a
    lower bound of the rate.
    """
    env = await kltb.start(dut, "review_gf64_fill_rate")

    async def body():
        check(env.gf_m_max == 6, f"the build's field limit is {env.gf_m_max}, GF(64) needs 6")
        ring = env.ring(3)
        await ring.program()
        code = klwide.rate_two_thirds(env.rng, 6, z=128, phase_start=PHASE_ZERO_ONLY)
        profile, _, _, data = klwide.image_bytes(env, code)
        await klwide.load(env, ring, 1, data, label="load GF(64), Z = 128")
        await ring.collect()
        watched = len(env.reads_seen)
        beats = kltraffic.ReadBeats(env)
        word = klwide.codeword(env, profile)
        harq = env.alloc(profile.n, "HARQ buffer")
        rates = []
        # the first decode loads the sets and is not timed
        for number, harq_in in enumerate((False, False, True, True)):
            samples = kltb.transmission_samples(env, profile, word, ebn0=1.0)
            since = len(env.reads_seen)
            active = await env.read(kltb.CN_ACTIVE)
            job = await kltb.post_decode(env, ring, 1, profile, samples, max_iter=2,
                                         harq_in=harq_in, harq_out=True, harq=harq,
                                         label=f"transmission {number + 1}")
            while await env.read(kltb.CN_ACTIVE) == active:
                pass
            started = env.cycle()
            await ring.collect()
            start = job.descriptor.src
            length = 16 * formats.sample_beats(job.descriptor.e, profile.m)
            reads = [(cycle, address, count, identifier)
                     for cycle, address, count, identifier in env.reads_seen[since:]
                     if start <= address < start + length
                     or (harq_in and harq <= address < harq + profile.n)]
            check(reads, f"{job.label}: no read of its buffers seen")
            sample_reads = [read for read in reads if start <= read[1] < start + length]
            last_ar = env.reads_seen.index(sample_reads[-1], watched)
            identifier = sample_reads[-1][3]
            # beats of one ID come back in order, so the beat that ends the
            # last sample burst is found by counting the ID's beats
            wanted = sum(count for _, _, count, rid in env.reads_seen[watched:last_ar + 1]
                         if rid == identifier)
            returned = [cycle for cycle, rid in beats.seen if rid == identifier]
            check(len(returned) >= wanted,
                  f"{job.label}: {len(returned)} R beats of ID {identifier}, {wanted} requested")
            first = reads[0][0]
            last_beat = returned[wanted - 1]
            check(first < last_beat < started,
                  f"{job.label}: first AR at {first}, last sample beat at {last_beat}, CN_ACTIVE "
                  f"seen rising at {started}")
            e = job.descriptor.e
            if number:
                rates.append((e / (started - first), e / (last_beat - first)))
            env.log.info("%s: E %d GF(64) symbols, HARQ_IN %d, last sample beat %d cycles and "
                         "CN_ACTIVE rising %d cycles after the first AR, %.2f to %.2f symbols a "
                         "cycle", job.label, e, int(harq_in), last_beat - first, started - first,
                         e / (started - first), e / (last_beat - first))
        beats.stop()
        env.log.info("fill rate at GF(64): %s symbols a cycle without HARQ input, %s with it",
                     "%.2f to %.2f" % rates[0],
                     ", ".join("%.2f to %.2f" % rate for rate in rates[1:]))
        await env.finish()

    await env.run(body(), 200000)
