"""GF(32) and GF(64) codes, their images and the H c check for the wide-field tests."""

import galois
import numpy as np

import kltb
import kltraffic
from kltb import check
from klmodel import formats, image

# primitive polynomials of the interface specification, written out here so
# that the H c check does not take the field from the model
POLYNOMIALS = {2: 0b111, 3: 0b1011, 4: 0b10011, 5: 0b100101, 6: 0b1000011}

# (MSG_W, GF_M_MAX) of the shipped builds
LAYOUTS = {"default": (5, 4), "l8": (4, 4), "m4": (4, 4), "l32": (6, 4), "m6": (6, 6)}

_FIELDS = {}


def field(m):
    if m not in _FIELDS:
        _FIELDS[m] = galois.GF(2**m, irreducible_poly=galois.Poly.Int(POLYNOMIALS[m]))
    return _FIELDS[m]


def inverse_alpha(m):
    """alpha^(q-2), alpha being x."""
    return int(field(m)(2) ** ((1 << m) - 2))


# model calls that know the layout
def write_image(profile, phases, fe, msg_w, gf_m_max):
    return image.write_profile_image(profile, phases, fe, msg_w, gf_m_max=gf_m_max)


def image_errors(env, data):
    return image.image_errors(data, env.lanes, env.edges, msg_w=env.msg_w, gf_m_max=env.gf_m_max)


def random_tables(rng, m, msg_w, gf_m_max):
    phases = [image.random_phase_tables(rng, msg_w, m, gf_m_max=gf_m_max) for _ in range(4)]
    return phases, image.random_frontend_tables(rng, gf_m_max=gf_m_max)


def hard_tables(m, msg_w, gf_m_max):
    phases = [image.hard_phase_tables(m, msg_w, gf_m_max=gf_m_max)] * 4
    return phases, image.hard_frontend_tables(gf_m_max=gf_m_max)


def image_bytes(env, profile, tables="random", layout=None):
    """(profile, phase tables, frontend tables, image) of a profile as it is.

    tables is "random", "hard" (a clean codeword converges at iteration 2)
    or the name of a designed case. layout is (MSG_W, GF_M_MAX) of the
    tables, the build's own by default.
    """
    msg_w, gf_m_max = layout or (env.msg_w, env.gf_m_max)
    if tables == "hard":
        # every GF(64) index is a hard decision, so the known zero must be index 0
        if profile.m == 6:
            profile.known_zero = 0
        phases, fe = hard_tables(profile.m, msg_w, gf_m_max)
    elif tables == "random":
        phases, fe = random_tables(env.rng, profile.m, msg_w, gf_m_max)
    else:
        return designed(env, tables, profile)
    return profile, phases, fe, write_image(profile, phases, fe, msg_w, gf_m_max)


def designed_case(env, name):
    """Image bytes of the committed case of a profile name that this build accepts, or None."""
    data = kltb.designed_image(name, env.msg_w, env.gf_m_max)
    if data is not None and image_errors(env, data):
        env.log.warning("case %s is refused on this build", name)
        return None
    return data


def designed(env, name, profile):
    """The designed case of a profile name, or random tables on the given profile."""
    data = designed_case(env, name)
    if data is None:
        env.log.warning("no designed case %s for this build, using random tables", name)
        return image_bytes(env, profile, "random")
    return (*image.read_profile_image(data, env.msg_w, gf_m_max=env.gf_m_max), data)


# codes
def make_code(rng, m, z, mb, info_rows, labels=None, shifts=None, row_order=None,
              column_order=None, phase_start=(1, 3, 6, 10), **options):
    """A legal profile from the rows of each information column.

    Shifts and labels are random unless fixed per (row, column). Parity labels
    are drawn again until the parity part is solvable, in the field of the
    specification.
    """
    gf = field(m)
    labels = dict(labels or {})
    shifts = dict(shifts or {})
    info_columns = len(info_rows)
    nb = info_columns + mb
    value = {}
    for column, rows in enumerate(info_rows):
        for row in rows:
            cell = (row, column)
            value[cell] = (shifts.get(cell, int(rng.integers(z))),
                           labels.get(cell, int(rng.integers(1, 1 << m))))
    parity = [[(j, info_columns + j), ((j + 1) % mb, info_columns + j)] for j in range(mb)]
    while True:
        for pair in parity:
            for cell in pair:
                value[cell] = (0, labels.get(cell, int(rng.integers(1, 1 << m))))
        ratio = gf(1)
        for upper, lower in parity:
            ratio = ratio * gf(value[lower][1]) / gf(value[upper][1])
        if ratio != 1:
            break
    row_order = row_order if row_order is not None else list(range(mb))
    column_order = column_order if column_order is not None else list(range(nb))
    circulants = [(row, column, *value[(row, column)])
                  for row in row_order for column in range(nb) if (row, column) in value]
    col_order = [i for column in column_order
                 for i, entry in enumerate(circulants) if entry[1] == column]
    options.setdefault("erasure", 0)
    options.setdefault("known_zero", 63)
    return image.Profile(m=m, z=z, mb=mb, nb=nb, circulants=circulants, col_order=col_order,
                         phase_start=tuple(phase_start), **options)


def rate_two_thirds(rng, m, z=64, **options):
    """4 x 12, information degree 3, check degree 8."""
    info_rows = [sorted(set(range(4)) - {j % 4}) for j in range(8)]
    return make_code(rng, m, z, 4, info_rows, **options)


def small_code(rng, m, z=32, **options):
    """4 x 8 with information degrees 3, 3, 2, 2."""
    return make_code(rng, m, z, 4, [[0, 1, 2], [1, 2, 3], [0, 3], [2, 3]], **options)


def nonzero_checks(profile, codeword):
    """Checks of H c that do not sum to zero, with galois."""
    gf = field(profile.m)
    z = profile.z
    c = gf(np.asarray(codeword, dtype=np.int64).reshape(-1))
    check(c.size == profile.n, f"codeword of {c.size} symbols, expected {profile.n}")
    sums = gf.Zeros((profile.mb, z))
    positions = np.arange(z)
    for row, column, shift, label in profile.circulants:
        sums[row] = sums[row] + gf(label) * c[column * z + (positions + shift) % z]
    return int(np.count_nonzero(sums))


def transmitted(env, job, profile):
    """Symbols an ENCODE wrote to DST."""
    e = job.descriptor.e
    data = env.ram.read(job.descriptor.dst, formats.packed_length(e, profile.m))
    return formats.unpack_symbols(data, profile.m, e)


# rate matching and symbol packing as the interface specification gives them,
# kept apart from the model so that an encode is checked without it
def buffer_positions(profile, s, p):
    """Codeword positions B[0] to B[T - 1]."""
    z = profile.z
    k = (profile.nb - profile.mb) * z
    n = profile.nb * z
    positions = []
    for i in range(n):
        if k - s <= i < k:
            continue
        if profile.puncture_mask >> (i // z) & 1 or i >= n - p:
            continue
        positions.append(i)
    return np.array(positions, dtype=np.int64)


def unpacked(data, m, count):
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    check(bits.size >= count * m, f"{len(data)} bytes hold fewer than {count} symbols of {m} bits")
    weights = 1 << np.arange(m)
    return bits[: count * m].reshape(count, m).astype(np.int64) @ weights


def check_transmission(env, job):
    """An OK encode's DST against the codeword that galois takes for its information."""
    profile, information = job.encoded
    d = job.descriptor
    z = profile.z
    k = (profile.nb - profile.mb) * z
    word = np.asarray(job.expected.codeword, dtype=np.int64).reshape(-1)
    weight = nonzero_checks(profile, word)
    check(weight == 0, f"{job.label}: codeword has {weight} nonzero checks of H c")
    check(len(information) >= k - d.s and np.array_equal(word[: k - d.s], information[: k - d.s]),
          f"{job.label}: codeword does not start with the information symbols")
    check(not np.any(word[k - d.s: k]), f"{job.label}: shortened symbols of the codeword not zero")
    buffer = buffer_positions(profile, d.s, d.p)
    check(buffer.size > 0, f"{job.label}: empty circular buffer")
    positions = buffer[(d.k0 + np.arange(d.e)) % buffer.size]
    data = env.ram.read(d.dst, (d.e * profile.m + 7) // 8)
    seen = unpacked(data, profile.m, d.e)
    wrong = np.nonzero(seen != word[positions])[0]
    first = int(wrong[0]) if wrong.size else -1
    check(wrong.size == 0, f"{job.label}: {wrong.size} of {d.e} transmitted symbols differ from "
                           f"the codeword, the first at transmission position {first}")


def _check_encodes(env):
    checked = 0
    for job in env.wide_encodes:
        if job.record is None or job.record.status != formats.OK:
            continue
        if not job.transmission_checked:
            check_transmission(env, job)
            job.transmission_checked = True
        checked += 1
    env.log.info("%d encoder outputs checked with galois", checked)


async def encode(env, ring, slot, profile, information, label="encode", **options):
    """post_encode whose model codeword must satisfy H c = 0.

    Every OK encode posted here has its transmission checked against galois,
    by check_encode or at the end of the test.
    """
    job = await kltb.post_encode(env, ring, slot, profile, information, label=label, **options)
    if job.expected.codeword is not None:
        weight = nonzero_checks(profile, job.expected.codeword)
        check(weight == 0, f"{label}: model codeword has {weight} nonzero checks of H c")
    if not hasattr(env, "wide_encodes"):
        env.wide_encodes = []
        env.end_checks.append(lambda: _check_encodes(env))
    job.encoded = (profile, np.array(information, dtype=np.int64))
    job.transmission_checked = False
    env.wide_encodes.append(job)
    return job


async def check_encode(env, ring, job, profile, label):
    """The block's transmission matches the codeword that galois takes for its information."""
    await ring.collect()
    check(job.record is not None and job.record.status == formats.OK, f"{label}: no OK record")
    check_transmission(env, job)
    job.transmission_checked = True


def codeword(env, profile, s=0, crc_length=0):
    """A codeword from the model's encoder, checked with galois."""
    word = kltb.random_codeword(env, profile, s=s, crc_length=crc_length)
    weight = nonzero_checks(profile, word)
    check(weight == 0, f"model codeword has {weight} nonzero checks of H c")
    return word


async def load(env, ring, slot, data, label="load", status=formats.OK):
    """LOAD_PROFILE whose model status must be status."""
    job = await kltb.load_profile(env, ring, slot, data, label=label)
    check(job.expected.record.status == status,
          f"model: {label} gives status {job.expected.record.status}, expected {status}")
    return job


async def load_beside(env, ring, slot, data, label="load"):
    """load() on a ring that carries loads only, returning once the block has accepted it.

    Jobs of the slot posted from then on, on any ring, are held until the load
    ends, while the jobs of other slots run beside it.
    """
    job = await load(env, ring, slot, data, label=label)
    await kltraffic.wait_consumed(env, ring, ring.prod)
    return job


# table set loads as the load rules of the interface specification give them
DECODED = (formats.OK, formats.NOT_CONVERGED, formats.CRC_FAIL)


class SetBanks:
    """Expected TABLE_LOADS of a run of decodes, from two banks of each set kind.

    A set is loaded only when no bank of its kind holds it, into the bank that
    the running job no longer needs. When no job holds a bank, either bank may
    take the load, so we follow both choices and keep every count they give.
    A decode whose converged stop may have come in the check-node pass of its
    last iteration is followed both ways too.
    """

    KINDS = ("cn", "vn")

    def __init__(self):
        # per state: banks of each kind, active bank of each kind, loads
        self.states = {(((None, None), (None, None)), (0, 0), 0)}

    def counts(self):
        return sorted({loads for _, _, loads in self.states})

    def _use(self, state, kind, tag, free, count=True):
        banks, active, loads = state
        k = self.KINDS.index(kind)
        if tag in banks[k]:
            if not count:
                return {state}
            return {(banks, _put(active, k, banks[k].index(tag)), loads)}
        targets = (0, 1) if free else (1 - active[k],)
        out = set()
        for target in targets:
            kept = tag if count else None
            new_banks = _put(banks, k, _put(banks[k], target, kept))
            new_active = _put(active, k, target) if count else active
            out.add((new_banks, new_active, loads + int(count)))
        return out

    def use(self, kind, tag, free=False, count=True):
        self.states = {new for state in self.states
                       for new in self._use(state, kind, tag, free, count)}

    def decode(self, slot, generation, profile, max_iter, record, idle=False,
               cancel_may_count=False):
        """Follow one decode; idle when no other job holds a bank at its start.

        With cancel_may_count, a set load that the rules cancel may also have
        completed first (a preload for this job that ended before it stopped).
        """
        if record.status not in DECODED:
            return
        iterations = record.iterations
        converged = record.syndrome_weight == 0
        before = self.states
        endings = [True]
        if converged and iterations == max_iter:
            endings = [True, False]
        elif converged:
            endings = [False]
        results = set()
        for ran_last_vn in endings:
            self.states = before
            for k in range(1, iterations + 1):
                phase = profile.phase_of(k)
                first = k == 1
                new_phase = first or phase != profile.phase_of(k - 1)
                tag = (slot, generation, phase)
                self.use("cn", tag, free=idle and first)
                if k < iterations or ran_last_vn:
                    self.use("vn", tag, free=idle and first)
                elif new_phase:
                    # the set loading for a pass that never runs is cancelled
                    cancelled = self.states
                    self.use("vn", tag, free=idle and first, count=False)
                    if cancel_may_count:
                        kept = self.states
                        self.states = cancelled
                        self.use("vn", tag, free=idle and first)
                        self.states |= kept
            results |= self.states
        self.states = results


def _put(items, index, value):
    items = list(items)
    items[index] = value
    return tuple(items)
