"""Seeded random codes decoded on the build and checked against the model."""

import math
import os
import zlib

import cocotb
import numpy as np

import klmemory
import kltb
import klwide
from kltb import check
from klmodel import formats, image, ratematch

DEGREES = tuple(range(4, 13))

# designed cases whose tables decode each field, first found is used
TABLE_CASES = {2: ("default", "z16"), 3: ("drops",), 4: ("gf16",), 5: ("gf32",),
               6: ("gf64", "z16_gf64")}

# Eb/N0 window of each field, from a sweep of the model over random codes:
# at the low end most frames fail with the designed tables, at the high end
# most converge within a few iterations
SNR_WINDOW = {2: (2.5, 6.0), 3: (3.5, 8.0), 4: (5.5, 12.0), 5: (7.0, 13.0), 6: (8.5, 14.0)}


# codes
def row_needs(rng, mb, wanted, top):
    """Row degrees: the wanted ones, the rest random up to top, in row number order."""
    degrees = list(wanted) + [int(rng.integers(4, top + 1)) for _ in range(mb - len(wanted))]
    rng.shuffle(degrees)
    return degrees


def information_rows(rng, degrees, columns_max):
    """Rows of each information column for the row degrees given, or None.

    Every column has two or three rows, and columns of three rows take the
    rows that still need the most edges first.
    """
    needs = [d - 2 for d in degrees]
    total = sum(needs)
    low = max(max(needs), math.ceil(total / 3))
    high = min(columns_max, total // 2)
    if low > high:
        return None
    columns = int(rng.integers(low, high + 1))
    column_degrees = [3] * (total - 2 * columns) + [2] * (3 * columns - total)
    remaining = np.array(needs)
    rows = []
    for degree in column_degrees:
        # ties broken at random
        order = np.lexsort((rng.random(remaining.size), -remaining))
        chosen = sorted(int(r) for r in order[:degree])
        if remaining[chosen].min() <= 0:
            return None
        remaining[chosen] -= 1
        rows.append(chosen)
    if remaining.any():
        return None
    rng.shuffle(rows)
    return rows


def lifting_choices(lanes, edges, count):
    step = math.lcm(16, lanes)
    return [z for z in range(step, 129, step) if z * count <= edges]


def phase_starts(rng):
    starts = np.sort(rng.integers(1, 12, size=3))
    return (1, *(int(s) for s in starts))


def random_code(rng, m, lanes, edges, wanted=(), z=None):
    """A legal profile with the wanted row degrees among its rows.

    Rows are listed so that the degree drops at least once. Z is the given
    one, the largest that fits when z is "largest", or else drawn from what
    the build takes, small ones the more likely because they simulate faster.
    """
    top = max(wanted, default=4)
    while True:
        mb_high = min(8, 18 - top)
        mb = int(rng.integers(max(2, len(wanted)), mb_high + 1))
        degrees = row_needs(rng, mb, wanted, min(12, 18 - mb))
        info_rows = information_rows(rng, degrees, 16 - mb)
        if info_rows is None:
            continue
        count = sum(degrees)
        if count > 48:
            continue
        choices = lifting_choices(lanes, edges, count)
        if z == "largest":
            choices = choices[-1:]
        elif z is not None:
            choices = [z] if z in choices else []
        if not choices:
            continue
        weights = 1.0 / np.array(choices) ** 2
        lifting = int(rng.choice(choices, p=weights / weights.sum()))

        # list orders: random with a drop, or by falling degree
        rows = list(range(mb))
        if rng.random() < 0.3:
            rows.sort(key=lambda r: -degrees[r])
        else:
            rng.shuffle(rows)
        listed = [degrees[r] for r in rows]
        if all(a <= b for a, b in zip(listed, listed[1:])):
            rows.reverse()
        if 12 in listed and 4 in listed:
            # a row of degree 4 straight after one of 12, the steepest drop
            short = next(r for r in rows if degrees[r] == 4)
            rows.remove(short)
            rows.insert(rows.index(next(r for r in rows if degrees[r] == 12)) + 1, short)
        columns = list(range(len(info_rows) + mb))
        if rng.random() < 0.5:
            rng.shuffle(columns)

        # Z = 16 always has an information circulant at shift 15
        shifts = {}
        if lifting == 16:
            column = int(rng.integers(len(info_rows)))
            shifts[(info_rows[column][0], column)] = 15
        crc_type = int(rng.choice([0, 0, 1, 2]))
        return klwide.make_code(rng, m, lifting, mb, info_rows, row_order=rows,
                                column_order=columns, shifts=shifts,
                                phase_start=phase_starts(rng), crc_type=crc_type)


def layered_share(env, count):
    """Which of count codes take the layered schedule: half of them, at least one each way.

    The draw has its own generator, so the codes stay those of the main stream.
    """
    rng = np.random.default_rng([env.seed, zlib.crc32(env.name.encode()), image.SCHEDULE_BYTE])
    layered = set(int(i) for i in rng.permutation(count)[:count // 2])
    return [int(i in layered) for i in range(count)]


def describe(profile):
    listed = []
    for row, _, _, _ in profile.circulants:
        if not listed or listed[-1][0] != row:
            listed.append([row, 0])
        listed[-1][1] += 1
    return (f"GF({1 << profile.m}) Z {profile.z} {profile.mb} x {profile.nb}, "
            f"{profile.count} circulants, row degrees in list order "
            f"{[d for _, d in listed]}, phases {profile.phase_start}, CRC type {profile.crc_type}, "
            f"{'layered' if profile.schedule == image.LAYERED else 'flooding'}")


def designed_tables(env, m):
    """Phase and frontend tables of a designed case of field m, or None."""
    for name in TABLE_CASES[m]:
        data = kltb.designed_image(name, env.msg_w, env.gf_m_max)
        if data is not None:
            _, phases, fe = image.read_profile_image(data, env.msg_w, env.gf_m_max)
            return phases, fe
    return None


def code_image(env, profile):
    tables = designed_tables(env, profile.m)
    check(tables is not None, f"no designed tables for GF({1 << profile.m}) at MSG_W {env.msg_w} "
                              f"and field limit {env.gf_m_max}")
    phases, fe = tables
    data = image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)
    errors = image.image_errors(data, env.lanes, env.edges, env.msg_w, env.gf_m_max)
    check(not errors, f"random code refused by the model: {errors} ({describe(profile)})")
    return data


# run plan
def degree_groups(rng, count):
    """The degrees 4 to 12 dealt over count profiles, 12 and 4 kept together."""
    rest = [d for d in DEGREES if d not in (4, 12)]
    rng.shuffle(rest)
    groups = [[12, 4]] + [[] for _ in range(count - 1)]
    for index, degree in enumerate(rest):
        groups[1 + index % (count - 1)].append(degree)
    return groups


def build_fields(env):
    """Field degrees of this run: KL_CODES_FIELDS (such as "5,6"), or all the build decodes."""
    words = os.environ.get("KL_CODES_FIELDS", "")
    fields = [int(w) for w in words.replace(",", " ").split()] or list(range(2, env.gf_m_max + 1))
    check(all(2 <= m <= env.gf_m_max for m in fields),
          f"KL_CODES_FIELDS {words} outside 2 to {env.gf_m_max}")
    return sorted(set(fields))


def field_plan(env, fields, count):
    plan = fields + [int(env.rng.choice(fields)) for _ in range(count - len(fields))]
    env.rng.shuffle(plan)
    return plan


def decode_plan(rng, profile):
    """(label, Eb/N0 or None for random samples, MAX_ITER) of one code's own jobs."""
    low, high = SNR_WINDOW[profile.m]
    return [("short limit", float(rng.uniform(low, high)), int(rng.integers(1, 4))),
            ("random samples", None, int(rng.integers(3, 9))),
            ("codeword", float(rng.uniform(low, high)), int(rng.choice([12, 20, 32]))),
            ("codeword above the window", float(rng.uniform(high, high + 3.0)), 20)]


class Seen:
    """Cases the run reached, checked at its end."""

    def __init__(self):
        self.degrees = set()
        self.fields = set()
        self.liftings = set()
        self.z16_shift_15 = False
        self.iterations = set()
        self.early = 0
        self.not_converged = 0
        self.to_limit = 0
        self.degree_changes = 0
        self.jobs = 0
        self.schedule_changes = 0
        self.layered_early = 0
        self.layered_limit = 0

    def code(self, profile):
        self.degrees |= set(profile.row_degrees())
        self.fields.add(profile.m)
        self.liftings.add(profile.z)
        if profile.z == 16 and any(s == 15 for _, _, s, _ in profile.circulants):
            self.z16_shift_15 = True

    def result(self, job):
        record = job.record
        check(record is not None, f"{job.label}: no record")
        check(record.status in klwide.DECODED, f"{job.label}: status {record.status}")
        self.jobs += 1
        self.iterations.add(record.iterations)
        if record.status == formats.NOT_CONVERGED:
            self.not_converged += 1
        layered = job.expected.layers is not None
        if record.iterations == job.descriptor.max_iter:
            self.to_limit += 1
            self.layered_limit += layered
        elif record.syndrome_weight == 0:
            self.early += 1
            self.layered_early += layered

    def report(self, env, fields, z16_allowed):
        env.log.info("decodes %d, fields %s, Z %s, row degrees %s, iteration counts %s, early "
                     "stops %d, not converged %d, at the limit %d, degree changes between "
                     "jobs %d, layered early stops %d, layered at the limit %d, schedule changes "
                     "between jobs %d", self.jobs, sorted(self.fields), sorted(self.liftings),
                     sorted(self.degrees), sorted(self.iterations), self.early,
                     self.not_converged, self.to_limit, self.degree_changes, self.layered_early,
                     self.layered_limit, self.schedule_changes)
        fields = set(fields)
        check(self.fields == fields, f"fields decoded {sorted(self.fields)}, wanted {sorted(fields)}")
        check(self.degrees >= set(DEGREES), f"row degrees seen {sorted(self.degrees)}")
        check(not z16_allowed or self.z16_shift_15, "no Z = 16 code with shift 15 decoded")
        check(self.early >= 2, f"{self.early} decodes stopped early")
        check(self.not_converged >= 2, f"{self.not_converged} decodes not converged")
        check(self.to_limit >= 2, f"{self.to_limit} decodes ran to MAX_ITER")
        check(len(self.iterations) >= 5, f"iteration counts seen {sorted(self.iterations)}")
        check(self.degree_changes >= 3, f"{self.degree_changes} back-to-back jobs changed degrees")
        check(self.layered_early >= 1, f"{self.layered_early} layered decodes stopped early")
        check(self.layered_limit >= 1, f"{self.layered_limit} layered decodes ran to MAX_ITER")
        check(self.schedule_changes >= 2, f"{self.schedule_changes} back-to-back jobs changed schedule")


async def post_job(env, ring, slot, profile, label, ebn0, max_iter):
    if ebn0 is None:
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
    else:
        word = klwide.codeword(env, profile, crc_length=profile.crc_length)
        samples = kltb.transmission_samples(env, profile, word, ebn0=ebn0)
    label = f"slot {slot} {label}" + ("" if ebn0 is None else f" at {ebn0:.2f} dB")
    return await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                  label=f"{label}, MAX_ITER {max_iter}")


async def sweep(env):
    """Random codes four slots at a time: loads, each code's own jobs, then alternating slots."""
    ring = env.ring(int(env.rng.integers(4)), size=16, cpl_size=16)
    await ring.program()
    seen = Seen()
    run_fields = build_fields(env)
    count = max(4, len(run_fields))
    groups = degree_groups(env.rng, count)
    fields = field_plan(env, run_fields, count)
    schedules = layered_share(env, count)
    z16_allowed = env.lanes <= 16
    resident = {}
    last_degrees = None
    last_schedule = None

    for first in range(0, count, 4):
        loaded = []
        for index in range(first, min(first + 4, count)):
            slot = index % 4
            # Z = 16 first when the build takes it, then the largest Z that fits
            z = {0: 16 if z16_allowed else None, 1: "largest"}.get(index)
            profile = random_code(env.rng, fields[index], env.lanes, env.edges, groups[index], z=z)
            profile.schedule = schedules[index]
            env.log.info("code %d on slot %d: %s", index, slot, describe(profile))
            load = await kltb.load_profile(env, ring, slot, code_image(env, profile),
                                           label=f"load of code {index}")
            check(load.expected.record.status == formats.OK, f"model refused code {index}")
            resident[slot] = profile
            loaded.append(slot)
        await ring.collect()

        # each new code's own jobs, back to back on its slot
        jobs = []
        for slot in loaded:
            profile = resident[slot]
            for label, ebn0, max_iter in decode_plan(env.rng, profile):
                jobs.append(await post_job(env, ring, slot, profile, label, ebn0, max_iter))
        await ring.collect()

        # then every resident slot in turn, so that passes of different degrees meet
        order = [int(s) for s in env.rng.permutation(sorted(resident))]
        for slot in order + order[:2]:
            profile = resident[slot]
            low, high = SNR_WINDOW[profile.m]
            ebn0 = float(env.rng.uniform(low, high)) if env.rng.random() < 0.8 else None
            max_iter = int(env.rng.integers(1, 21))
            jobs.append(await post_job(env, ring, slot, profile, "alternating", ebn0, max_iter))
        await ring.collect()

        for job in jobs:
            seen.result(job)
            degrees = sorted(resident[job.descriptor.slot].row_degrees())
            if last_degrees is not None and degrees != last_degrees:
                seen.degree_changes += 1
            last_degrees = degrees
            schedule = resident[job.descriptor.slot].schedule
            if last_schedule is not None and schedule != last_schedule:
                seen.schedule_changes += 1
            last_schedule = schedule
        for slot in loaded:
            seen.code(resident[slot])

    await env.finish()
    seen.report(env, run_fields, z16_allowed)


@cocotb.test()
async def random_codes(dut):
    # The codes differ from build to build and with the fields of the run, and
    # KL_CODES_STREAM draws another set from the same seed.
    stream = int(os.environ.get("KL_CODES_STREAM", 0))
    lanes, edges, msg_w = kltb.build_parameters()
    fields = os.environ.get("KL_CODES_FIELDS", "all").replace(",", "")
    name = (f"random_codes_l{lanes}_e{edges}_w{msg_w}_g{kltb.build_field_limit()}_f{fields}"
            f"_s{stream}")
    env = await kltb.start(dut, name, delays=0.1)
    env.log.info("random codes of %s, seed %s", name, os.environ.get("COCOTB_RANDOM_SEED"))
    await env.run(sweep(env), 600000)


# rate matching, HARQ and several rings
RATE_CASES = ("shortening", "tail puncturing", "column puncturing", "repetition", "tiny T",
              "wrap", "HARQ chain", "interleaved HARQ chains", "HARQ input from software",
              "4 KB crossing", "encoder rate matching", "long repetition")

STATUS_NAMES = {formats.OK: "OK", formats.NOT_CONVERGED: "NOT_CONVERGED",
                formats.CRC_FAIL: "CRC_FAIL"}

# (label, AXI channel pause chance, read beat delay chance, longest read beat
# delay, shortest and longest write response delay) of each round
PRESSURE_ROUNDS = (("heavy back-pressure", 0.5, 0.1, 8, 0, 16),
                   ("long responses", 0.25, 0.35, 40, 16, 64),
                   ("back-pressure and long responses", 0.6, 0.3, 24, 8, 48))


def buffer_size(profile, s, p):
    return ratematch.circular_buffer(profile, s, p).size


def shortening_limit(profile):
    """Largest S that leaves the CRC shorter than the information."""
    return profile.k - 1 - profile.crc_length // profile.m


def column_punctured(profile, s):
    """Symbols that the puncture mask removes and shortening leaves."""
    return int(np.count_nonzero(ratematch.punctured(profile, s, 0)))


def rate_fields(rng, profile, kind):
    """(S, P, K0, E) of a draw of one kind on one profile."""
    n, k = profile.n, profile.k
    s_high = shortening_limit(profile)
    if kind in ("tiny T", "long repetition"):
        # all parity punctured but a few symbols, then the largest S that keeps T >= 1
        p = n - k - int(rng.integers(0, 3))
        s = next(s for s in range(s_high, -1, -1) if buffer_size(profile, s, p) >= 1)
        t = buffer_size(profile, s, p)
        if kind == "long repetition":
            e = 8192 if rng.random() < 0.5 else int(rng.integers(4096, 8192))
        else:
            e = int(rng.integers(4 * t, 12 * t + 1))
        return s, p, int(rng.integers(t)), e
    s = int(rng.integers(1, max(2, min(s_high, k // 2) + 1)))
    # keep part of a masked column that shortening would cover
    while profile.puncture_mask and not column_punctured(profile, s):
        s = int(rng.integers(1, s))
    p = int(rng.integers(1, (n - k) // 2 + 1))
    t = buffer_size(profile, s, p)
    k0 = int(rng.integers(t))
    if kind == "repetition":
        e = int(rng.integers(t + 1, min(3 * t, 8192) + 1))
    else:
        e = int(rng.integers(max(1, t // 2), t + 1))
    return s, p, k0, e


def check_no_overlap(env):
    """Buffers of the run, with their guard bytes, lie apart."""
    regions = sorted(env.regions)
    for (start, length, label), (after, _, after_label) in zip(regions, regions[1:]):
        check(start + length <= after, f"testbench: {label} at 0x{start:08x} runs into "
                                       f"{after_label} at 0x{after:08x}")


def crosses_4k(address, length):
    return address % 4096 + length > 4096


def reached_cases(profile, descriptor):
    d = descriptor
    t = buffer_size(profile, d.s, d.p)
    reached = set()
    if d.opcode == formats.OP_DECODE:
        buffers = [(d.src, formats.sample_beats(d.e, profile.m) * 16),
                   (d.dst, formats.packed_length(profile.k - d.s, profile.m))]
        if d.harq_in or d.harq_out:
            buffers.append((d.harq, profile.n))
        if any(crosses_4k(address, length) for address, length in buffers):
            reached.add("4 KB crossing")
    if d.s:
        reached.add("shortening")
    if d.p:
        reached.add("tail puncturing")
    if column_punctured(profile, d.s):
        reached.add("column puncturing")
    if d.e > t:
        reached.add("repetition")
    if t <= 3:
        reached.add("tiny T")
    if d.e >= 4096:
        reached.add("long repetition")
    if d.k0 + d.e > t:
        reached.add("wrap")
    if d.opcode == formats.OP_ENCODE:
        reached.add("encoder rate matching")
    return reached


class Draw:
    """Jobs of one random draw, the cases it was meant to reach and those it did."""

    def __init__(self, label, slot, profile, meant):
        self.label = label
        self.slot = slot
        self.profile = profile
        self.meant = set(meant)
        self.jobs = []
        self.chains = []

    def reached(self):
        reached = set()
        for job in self.jobs:
            record = job.record
            if job.descriptor.opcode == formats.OP_ENCODE:
                if record is None or record.status != formats.OK:
                    return set()
            elif record is None or record.status not in klwide.DECODED:
                return set()
            reached |= reached_cases(self.profile, job.descriptor)
        if self.chains and all(len(chain.jobs) >= 3 and chain.compared == len(chain.jobs) - 1
                               for chain in self.chains):
            reached.add("HARQ chain")
            if len(self.chains) > 1:
                reached.add("interleaved HARQ chains")
            if any(chain.jobs[0].descriptor.harq_in for chain in self.chains):
                reached.add("HARQ input from software")
        return reached


def draw_ebn0(rng, profile, low_end=False):
    """Eb/N0 in the low half of the field's window, or anywhere up to 3 dB above it.

    Puncturing takes the rate well above the design's, so single
    transmissions get the higher range to converge now and then.
    """
    low, high = SNR_WINDOW[profile.m]
    return float(rng.uniform(low, (low + high) / 2 if low_end else high + 3.0))


async def post_draw(env, ring, draw, kind, watch):
    """Post the jobs of one draw back to back on its ring."""
    rng = env.rng
    profile = draw.profile
    slot = draw.slot
    crc_length = profile.crc_length

    if kind in ("HARQ chain", "interleaved HARQ chains"):
        # transmissions of each codeword at spread K0, the chains taking turns
        count = int(rng.integers(3, 5))
        posts = []
        for chain_number in range(2 if kind == "interleaved HARQ chains" else 1):
            s, p, _, _ = rate_fields(rng, profile, "rate")
            t = buffer_size(profile, s, p)
            word = klwide.codeword(env, profile, s=s, crc_length=crc_length)
            label = f"{draw.label} chain {chain_number + 1}"
            cross = rng.random() < 0.4
            harq = env.alloc(profile.n, f"{label} HARQ", cross_4k=cross)
            chain = watch.chain(label, harq, profile.n)
            draw.chains.append(chain)
            ebn0 = draw_ebn0(rng, profile, low_end=True)

            # the second of two chains, and some single ones, begin from the
            # buffer's random bytes, whose bits 7:6 the block must ignore
            software = chain_number == 1 or rng.random() < 0.35
            if software:
                draw.meant.add("HARQ input from software")
            for number in range(count):
                k0 = (number * t // count + int(rng.integers(0, 4))) % t
                e = int(rng.integers(max(1, t // 3), t + t // 4 + 2))
                last = number == count - 1
                samples = kltb.transmission_samples(env, profile, word, s, p, k0, e, ebn0=ebn0)
                options = dict(max_iter=int(rng.integers(1, 5)), s=s, p=p, k0=k0, e=e,
                               harq_in=number > 0 or software,
                               harq_out=not last or rng.random() < 0.7,
                               harq=harq, label=f"{label} transmission {number + 1} of {count}")
                posts.append((number, chain, samples, options))
        for _, chain, samples, options in sorted(posts, key=lambda post: post[0]):
            job = await kltb.post_decode(env, ring, slot, profile, samples, **options)
            draw.jobs.append(job)
            chain.jobs.append(job)
        return

    s, p, k0, e = rate_fields(rng, profile, kind if kind in ("tiny T", "long repetition",
                                                             "repetition") else "rate")
    if kind == "crossing":
        # samples longer than the seven beats that alloc leaves below the 4 KB line
        e = max(e, 256 // profile.m)
    if kind == "encode":
        information = rng.integers(0, 1 << profile.m, size=profile.k - s)
        job = await klwide.encode(env, ring, slot, profile, information, s=s, p=p, k0=k0, e=e,
                                  label=f"{draw.label} encode")
        draw.jobs.append(job)
        word = job.expected.codeword
    else:
        word = klwide.codeword(env, profile, s=s, crc_length=crc_length)
    samples = kltb.transmission_samples(env, profile, word, s, p, k0, e,
                                        ebn0=draw_ebn0(rng, profile))
    short = kind in ("tiny T", "long repetition")
    max_iter = int(rng.integers(1, 4)) if short else int(rng.integers(1, 9))
    draw.jobs.append(await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                            s=s, p=p, k0=k0, e=e, label=f"{draw.label} decode",
                                            cross_4k=kind == "crossing"))


def meant_cases(kind, profile, masked):
    meant = {"HARQ chain": {"HARQ chain", "shortening", "tail puncturing"},
             "interleaved HARQ chains": {"HARQ chain", "interleaved HARQ chains", "shortening",
                                         "tail puncturing"},
             "crossing": {"4 KB crossing", "shortening", "tail puncturing"},
             "tiny T": {"tiny T", "repetition", "tail puncturing"},
             "long repetition": {"tiny T", "long repetition", "repetition", "tail puncturing"},
             "repetition": {"repetition", "shortening", "tail puncturing", "wrap"},
             "encode": {"encoder rate matching", "shortening", "tail puncturing"},
             "rate": {"shortening", "tail puncturing"}}[kind]
    if masked and kind not in ("tiny T", "long repetition"):
        meant = meant | {"column puncturing"}
    return meant


class RingWatch:
    """The most rings seen with jobs in flight at once, from RING_STATUS."""

    def __init__(self, env, rings, period=64):
        self.env = env
        self.rings = rings
        self.period = period
        self.most = 0
        self.running = True
        self.task = cocotb.start_soon(self._poll())

    async def _poll(self):
        env = self.env
        while self.running:
            busy = 0
            for number in self.rings:
                status = await env.read(kltb.ring_register(number, kltb.RING_STATUS))
                busy += int(status >> 16 & 0xFF > 0)
            self.most = max(self.most, busy)
            await env.cycles(self.period)

    async def stop(self):
        self.running = False
        await self.task


async def ring_work(ring, posts, waiting=1):
    """Post each draw's jobs once at most waiting jobs of the ring are without a record.

    A ring whose descriptors queue up takes every job entry at once, because
    the lowest ring wins each fetch, so we keep each ring short to let all
    rings hold jobs together.
    """
    for post in posts:
        if len(ring.pending) > waiting:
            await ring.collect(count=len(ring.pending) - waiting)
        await post()
    await ring.collect()


async def rate_sweep(env):
    """Random codes with rate matching and HARQ on four rings, round by round."""
    rng = env.rng
    memory = klmemory.SlowMemory(env)
    ports = klmemory.PortMonitor(env)
    watch = klmemory.HarqWatch(env)
    rings = [env.ring(number, size=16, cpl_size=16) for number in range(4)]
    for ring in rings:
        await ring.program()

    # small codes, one at twice the smallest Z, two with columns in the puncture mask
    run_fields = build_fields(env)
    fields = field_plan(env, run_fields, 4)
    step = math.lcm(16, env.lanes)
    wider = int(rng.integers(4))
    masked = set(int(s) for s in rng.choice(4, size=2, replace=False))
    tiny = int(rng.choice(sorted(set(range(4)) - masked)))
    schedules = layered_share(env, 4)
    profiles = {}
    for slot in range(4):
        z = 2 * step if slot == wider else step
        profile = random_code(rng, fields[slot], env.lanes, env.edges, (), z=z)
        profile.schedule = schedules[slot]
        if slot in masked:
            info_columns = profile.nb - profile.mb
            profile.puncture_mask = 1 << int(rng.integers(info_columns))
            if rng.random() < 0.5:
                profile.puncture_mask |= 1 << int(rng.integers(info_columns, profile.nb))
        if slot == tiny:
            profile.crc_type = 0
        env.log.info("slot %d: %s, puncture mask 0x%x", slot, describe(profile),
                     profile.puncture_mask)
        load = await kltb.load_profile(env, rings[0], slot, code_image(env, profile),
                                       label=f"load of slot {slot}")
        check(load.expected.record.status == formats.OK, f"model refused the code of slot {slot}")
        profiles[slot] = profile
    await rings[0].collect()

    kinds = ["HARQ chain", "interleaved HARQ chains", "repetition", "repetition", "rate",
             "crossing", "encode", "encode"]
    draws = []
    for round_number, pressure in enumerate(PRESSURE_ROUNDS):
        label, pause, read_chance, read_wait, b_low, b_high = pressure
        env.delays(pause, register_port=False)
        memory.set(read_chance=read_chance, read_wait=read_wait, b_wait_low=b_low, b_wait=b_high)
        before = dict(ports.stalls)
        delayed_before = (memory.pressure.read_beats_delayed, memory.pressure.responses_delayed)

        # every kind once a round and a tiny T draw on its slot, in the second
        # round with E of 4,096 or more, dealt over the rings
        plan = [(kind, int(rng.choice(sorted(set(range(4)) - {tiny})))) for kind in kinds]
        plan.append(("long repetition" if round_number == 1 else "tiny T", tiny))
        # Each ring begins with a draw of one or two short jobs, so all four
        # rings have a job in flight within a few register writes of the
        # round's start. The memory serves one read burst at a time, and the
        # long repetition's samples would hold back the other rings' fetches.
        def late(index):
            return "chain" in plan[index][0] or plan[index][0] == "long repetition"

        order = sorted(rng.permutation(len(plan)), key=late)
        rest = order[4:]
        order = order[:4] + [rest[i] for i in rng.permutation(len(rest))]
        per_ring = {number: [] for number in range(4)}
        for position, index in enumerate(order):
            kind, slot = plan[index]
            name = f"{label} draw {position} ({kind}, slot {slot})"
            draw = Draw(name, slot, profiles[slot], meant_cases(kind, profiles[slot],
                                                                 slot in masked))
            draws.append(draw)
            number = position % 4

            async def post(draw=draw, kind=kind, ring=rings[number]):
                await post_draw(env, ring, draw, kind, watch)

            per_ring[number].append(post)
        polls = RingWatch(env, range(4))
        await cocotb.triggers.gather(*[ring_work(rings[n], per_ring[n]) for n in range(4)])
        await polls.stop()

        added = {name: ports.stalls[name] - before[name] for name in ports.stalls}
        delayed = (memory.pressure.read_beats_delayed - delayed_before[0],
                   memory.pressure.responses_delayed - delayed_before[1])
        env.log.info("%s: stall cycles %s, read beats delayed %d, write responses delayed %d, "
                     "most rings in flight at once %d", label, added, delayed[0], delayed[1],
                     polls.most)
        check(all(added.values()), f"{label}: a request channel never stalled: {added}")
        check(all(delayed), f"{label}: read beats delayed {delayed[0]}, write responses "
                            f"delayed {delayed[1]}")
        check(polls.most >= 3, f"{label}: at most {polls.most} rings had jobs in flight at once")

    ports.stop()
    await env.finish()
    check_no_overlap(env)

    # each draw's cases, its HARQ outputs against the model's
    compared = 0
    gaps = []
    for draw in draws:
        for chain in draw.chains:
            chain.compared = watch.check(chain)
            compared += chain.compared
            gaps += watch.check_order(chain, ports)
    seen = {case: 0 for case in RATE_CASES}
    statuses = {}
    decoded = {image.FLOODING: 0, image.LAYERED: 0}
    for draw in draws:
        for job in draw.jobs:
            if job.descriptor.opcode == formats.OP_DECODE and job.record.status in klwide.DECODED:
                decoded[draw.profile.schedule] += 1
        reached = draw.reached()
        for case in reached:
            seen[case] += 1
        for job in draw.jobs:
            name = STATUS_NAMES.get(job.record.status, str(job.record.status))
            statuses[name] = statuses.get(name, 0) + 1
        env.log.info("%s: %d jobs, reached %s", draw.label, len(draw.jobs), sorted(reached))
        missed = draw.meant - reached
        check(not missed, f"{draw.label}: meant to reach {sorted(missed)}, reached {sorted(reached)} "
                          f"(jobs: {[job.describe() for job in draw.jobs]})")
    env.log.info("rate matching draws %d, cases %s, HARQ outputs compared %d, HARQ reads "
                 "checked behind their write responses %d (cycles between, %d to %d), statuses %s",
                 len(draws), seen, compared, len(gaps), min(gaps), max(gaps), statuses)
    check(all(seen.values()), f"cases not reached: {[c for c, n in seen.items() if not n]}")
    check(all(decoded.values()), f"decodes with a result by schedule (flooding, layered): "
                                 f"{decoded[image.FLOODING]}, {decoded[image.LAYERED]}")


@cocotb.test()
async def random_rate_matching(dut):
    lanes, edges, msg_w = kltb.build_parameters()
    fields = os.environ.get("KL_CODES_FIELDS", "all").replace(",", "")
    name = f"random_rate_matching_l{lanes}_e{edges}_w{msg_w}_g{kltb.build_field_limit()}_f{fields}"
    env = await kltb.start(dut, name, delays=0.2)
    env.log.info("random rate matching of %s, seed %s", name, os.environ.get("COCOTB_RANDOM_SEED"))
    await env.run(rate_sweep(env), 400000)
