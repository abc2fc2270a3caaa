"""Seeded random codes decoded on the build and checked against the model."""

import math
import os

import cocotb
import numpy as np

import kltb
import klwide
from kltb import check
from klmodel import formats, image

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


def describe(profile):
    listed = []
    for row, _, _, _ in profile.circulants:
        if not listed or listed[-1][0] != row:
            listed.append([row, 0])
        listed[-1][1] += 1
    return (f"GF({1 << profile.m}) Z {profile.z} {profile.mb} x {profile.nb}, "
            f"{profile.count} circulants, row degrees in list order "
            f"{[d for _, d in listed]}, phases {profile.phase_start}, CRC type {profile.crc_type}")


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
        if record.iterations == job.descriptor.max_iter:
            self.to_limit += 1
        elif record.syndrome_weight == 0:
            self.early += 1

    def report(self, env, fields, z16_allowed):
        env.log.info("decodes %d, fields %s, Z %s, row degrees %s, iteration counts %s, early "
                     "stops %d, not converged %d, at the limit %d, degree changes between "
                     "jobs %d", self.jobs, sorted(self.fields), sorted(self.liftings),
                     sorted(self.degrees), sorted(self.iterations), self.early,
                     self.not_converged, self.to_limit, self.degree_changes)
        fields = set(fields)
        check(self.fields == fields, f"fields decoded {sorted(self.fields)}, wanted {sorted(fields)}")
        check(self.degrees >= set(DEGREES), f"row degrees seen {sorted(self.degrees)}")
        check(not z16_allowed or self.z16_shift_15, "no Z = 16 code with shift 15 decoded")
        check(self.early >= 2, f"{self.early} decodes stopped early")
        check(self.not_converged >= 2, f"{self.not_converged} decodes not converged")
        check(self.to_limit >= 2, f"{self.to_limit} decodes ran to MAX_ITER")
        check(len(self.iterations) >= 5, f"iteration counts seen {sorted(self.iterations)}")
        check(self.degree_changes >= 3, f"{self.degree_changes} back-to-back jobs changed degrees")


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
    z16_allowed = env.lanes <= 16
    resident = {}
    last_degrees = None

    for first in range(0, count, 4):
        loaded = []
        for index in range(first, min(first + 4, count)):
            slot = index % 4
            # Z = 16 first when the build takes it, then the largest Z that fits
            z = {0: 16 if z16_allowed else None, 1: "largest"}.get(index)
            profile = random_code(env.rng, fields[index], env.lanes, env.edges, groups[index], z=z)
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
