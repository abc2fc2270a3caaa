"""Profile images: header, phase images and frontend image."""

from dataclasses import dataclass

import numpy as np

from . import gf

MAGIC = 0x4B
VERSION = 1
HEADER_BYTES = 256
WORD_BYTES = 32
LIST_ENTRIES = 48
PHASES = 4
LABEL_ROWS = 16
CHANNEL_INDICES = 64
SAMPLE_LEVELS = 16
FE_WORDS = 150
CRC_LENGTH = {0: 0, 1: 16, 2: 24}

# table name, shape as a function of the message alphabet size, entry width (0 = MSG_W)
PHASE_LAYOUT = (
    ("cn_mul", lambda q: (LABEL_ROWS, q), 0),
    ("cn_conv", lambda q: (q, q), 0),
    ("cn_inv", lambda q: (LABEL_ROWS, q), 0),
    ("ch2msg", lambda q: (CHANNEL_INDICES,), 0),
    ("vn_a", lambda q: (CHANNEL_INDICES, q), 0),
    ("vn_b", lambda q: (q, q), 0),
    ("vn_dec", lambda q: (q, q), 4),
)
FE_LAYOUT = (
    ("t1", (SAMPLE_LEVELS, SAMPLE_LEVELS)),
    ("t2", (CHANNEL_INDICES, SAMPLE_LEVELS)),
    ("t3", (CHANNEL_INDICES, SAMPLE_LEVELS)),
    ("comb", (CHANNEL_INDICES, CHANNEL_INDICES)),
)
FE_WIDTH = 6


@dataclass
class Profile:
    m: int
    z: int
    mb: int
    nb: int
    circulants: list  # row-order list of (row, column, shift, label)
    col_order: list  # column-order list, indices into circulants
    phase_start: tuple = (1, 5, 10, 20)
    crc_type: int = 0
    erasure: int = 0
    known_zero: int = 63
    puncture_mask: int = 0

    @property
    def count(self):
        return len(self.circulants)

    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return (self.nb - self.mb) * self.z

    @property
    def edges(self):
        return self.count * self.z

    @property
    def crc_length(self):
        return CRC_LENGTH.get(self.crc_type, 0)

    def row_degrees(self):
        degrees = [0] * self.mb
        for row, _, _, _ in self.circulants:
            degrees[row] += 1
        return degrees

    def column_degrees(self):
        degrees = [0] * self.nb
        for _, column, _, _ in self.circulants:
            degrees[column] += 1
        return degrees

    def phase_of(self, iteration):
        phase = 0
        for p in range(PHASES):
            if self.phase_start[p] <= iteration:
                phase = p
        return phase


@dataclass
class PhaseTables:
    cn_mul: np.ndarray
    cn_conv: np.ndarray
    cn_inv: np.ndarray
    ch2msg: np.ndarray
    vn_a: np.ndarray
    vn_b: np.ndarray
    vn_dec: np.ndarray


@dataclass
class FrontendTables:
    t1: np.ndarray
    t2: np.ndarray
    t3: np.ndarray
    comb: np.ndarray


def phase_words(msg_w):
    q = 1 << msg_w
    words = 0
    for _, shape, width in PHASE_LAYOUT:
        entries = int(np.prod(shape(q)))
        words += -(-entries * (width or msg_w) // 256)
    return words


def image_size(msg_w):
    return HEADER_BYTES + WORD_BYTES * (PHASES * phase_words(msg_w) + FE_WORDS)


def _as_tables(tables, cls):
    if isinstance(tables, cls):
        return tables
    return cls(**{name: np.asarray(value) for name, value in dict(tables).items()})


# bit strings
def _pack_table(values, width):
    values = np.asarray(values, dtype=np.int64).reshape(-1)
    if values.size and (values.min() < 0 or values.max() >= (1 << width)):
        raise ValueError(f"table entry does not fit in {width} bits")
    bits = ((values[:, None] >> np.arange(width)) & 1).astype(np.uint8).reshape(-1)
    padded = -(-bits.size // 256) * 256
    bits = np.concatenate([bits, np.zeros(padded - bits.size, dtype=np.uint8)])
    return np.packbits(bits, bitorder="little").tobytes()


def _unpack_table(data, offset, entries, width):
    words = -(-entries * width // 256)
    raw = np.frombuffer(data, dtype=np.uint8, count=words * WORD_BYTES, offset=offset)
    bits = np.unpackbits(raw, bitorder="little")[: entries * width].reshape(entries, width)
    values = (bits.astype(np.int64) << np.arange(width)).sum(axis=1)
    return values, offset + words * WORD_BYTES


# header
def _pack_header(profile):
    header = bytearray(HEADER_BYTES)
    header[0] = MAGIC
    header[1] = VERSION
    header[2] = profile.m
    header[3] = profile.z & 0xFF
    header[4] = profile.mb
    header[5] = profile.nb
    header[6] = len(profile.circulants)
    header[7] = profile.crc_type
    for p in range(PHASES):
        header[8 + p] = profile.phase_start[p]
    header[12] = profile.erasure
    header[13] = profile.known_zero
    header[14:16] = (profile.puncture_mask & 0xFFFF).to_bytes(2, "little")
    for i, entry in enumerate(profile.circulants[:LIST_ENTRIES]):
        header[16 + 4 * i : 20 + 4 * i] = bytes(entry)
    for i, index in enumerate(profile.col_order[:LIST_ENTRIES]):
        header[208 + i] = index
    return bytes(header)


def _parse_header(header):
    count = min(header[6], LIST_ENTRIES)
    circulants = [tuple(header[16 + 4 * i : 20 + 4 * i]) for i in range(count)]
    col_order = list(header[208 : 208 + count])
    return Profile(
        m=header[2],
        z=header[3],
        mb=header[4],
        nb=header[5],
        circulants=circulants,
        col_order=col_order,
        phase_start=tuple(header[8:12]),
        crc_type=header[7],
        erasure=header[12],
        known_zero=header[13],
        puncture_mask=int.from_bytes(header[14:16], "little"),
    )


def write_profile_image(profile, phase_tables, fe_tables, msg_w):
    """Image bytes as LOAD_PROFILE reads them."""
    if len(phase_tables) != PHASES:
        raise ValueError("four phase images are needed")
    q = 1 << msg_w
    parts = [_pack_header(profile)]
    for tables in phase_tables:
        tables = _as_tables(tables, PhaseTables)
        for name, shape, width in PHASE_LAYOUT:
            values = np.asarray(getattr(tables, name))
            if values.shape != shape(q):
                raise ValueError(f"{name} has shape {values.shape}, expected {shape(q)}")
            parts.append(_pack_table(values, width or msg_w))
    fe_tables = _as_tables(fe_tables, FrontendTables)
    for name, shape in FE_LAYOUT:
        values = np.asarray(getattr(fe_tables, name))
        if values.shape != shape:
            raise ValueError(f"{name} has shape {values.shape}, expected {shape}")
        parts.append(_pack_table(values, FE_WIDTH))
    data = b"".join(parts)
    assert len(data) == image_size(msg_w)
    return data


def read_profile_image(data, msg_w):
    """Inverse of write_profile_image; the header is not checked."""
    data = bytes(data)
    if len(data) < image_size(msg_w):
        raise ValueError(f"image has {len(data)} bytes, expected {image_size(msg_w)}")
    q = 1 << msg_w
    profile = _parse_header(data[:HEADER_BYTES])
    offset = HEADER_BYTES
    phase_tables = []
    for _ in range(PHASES):
        tables = {}
        for name, shape, width in PHASE_LAYOUT:
            values, offset = _unpack_table(data, offset, int(np.prod(shape(q))), width or msg_w)
            tables[name] = values.reshape(shape(q))
        phase_tables.append(PhaseTables(**tables))
    tables = {}
    for name, shape in FE_LAYOUT:
        values, offset = _unpack_table(data, offset, int(np.prod(shape)), FE_WIDTH)
        tables[name] = values.reshape(shape)
    return profile, phase_tables, FrontendTables(**tables)


# validation rules of LOAD_PROFILE
def header_errors(header, lanes=16, edges=6144):
    """Rules the header breaks; an empty list means LOAD_PROFILE accepts it."""
    header = bytes(header[:HEADER_BYTES])
    errors = []
    if header[0] != MAGIC:
        errors.append("magic")
    if header[1] != VERSION:
        errors.append("version")
    m, z, mb, nb, count, crc_type = header[2:8]
    if m not in (2, 3, 4):
        errors.append("m")
    if not (16 <= z <= 128 and z % 16 == 0 and z % lanes == 0):
        errors.append("Z")
    if not 2 <= mb <= 8:
        errors.append("Mb")
    if not mb + 1 <= nb <= 16:
        errors.append("Nb")
    if not 1 <= count <= LIST_ENTRIES or count * z > edges:
        errors.append("circulant count")
    if crc_type > 2:
        errors.append("CRC type")
    starts = header[8:12]
    if starts[0] != 1 or any(starts[p] < starts[p - 1] for p in range(1, PHASES)):
        errors.append("phase starts")
    if header[12] >= 64:
        errors.append("erasure index")
    if header[13] >= 64:
        errors.append("known-zero index")
    mask = int.from_bytes(header[14:16], "little")
    if mask >> nb:
        errors.append("puncture mask")
    if errors:
        return errors

    profile = _parse_header(header)
    entries = profile.circulants
    seen = set()
    for row, column, shift, label in entries:
        if row >= mb or column >= nb or shift >= z or label == 0 or label >= (1 << m):
            errors.append(f"entry {(row, column, shift, label)} out of range")
        if (row, column) in seen:
            errors.append(f"row {row} column {column} repeated")
        seen.add((row, column))
    if errors:
        return errors

    rows = [entry[0] for entry in entries]
    for row in range(mb):
        places = [i for i, r in enumerate(rows) if r == row]
        if places and places[-1] - places[0] + 1 != len(places):
            errors.append(f"row {row} not contiguous")
        if not 4 <= len(places) <= 12:
            errors.append(f"row {row} has degree {len(places)}")
    order = profile.col_order
    if sorted(order) != list(range(count)):
        errors.append("column-order list is not a permutation")
        return errors
    columns = [entries[i][1] for i in order]
    for column in range(nb):
        places = [i for i, c in enumerate(columns) if c == column]
        if places and places[-1] - places[0] + 1 != len(places):
            errors.append(f"column {column} not contiguous")
        if not places:
            errors.append(f"column {column} has no circulant")
        elif column < nb - mb and len(places) not in (2, 3):
            errors.append(f"information column {column} has degree {len(places)}")
    errors += _parity_errors(profile)
    return errors


def _parity_errors(profile):
    errors = []
    field = gf.field(profile.m)
    numerator = 1
    denominator = 1
    for j in range(profile.mb):
        column = profile.nb - profile.mb + j
        found = {(row, shift): label for row, c, shift, label in profile.circulants if c == column}
        expected_rows = {j, (j + 1) % profile.mb}
        if len(found) != 2 or {row for row, _ in found} != expected_rows:
            errors.append(f"parity column {column} rows")
            continue
        if any(shift != 0 for _, shift in found):
            errors.append(f"parity column {column} shift")
            continue
        numerator = int(field.mul(numerator, found[((j + 1) % profile.mb, 0)]))
        denominator = int(field.mul(denominator, found[(j, 0)]))
    if not errors and numerator == denominator:
        errors.append("parity label ratio is 1")
    return errors


def image_errors(data, lanes=16, edges=6144):
    return header_errors(bytes(data[:HEADER_BYTES]), lanes, edges)


# random profiles and tables for bring-up
def _rng(seed):
    return seed if isinstance(seed, np.random.Generator) else np.random.default_rng(seed)


def random_profile(
    seed,
    m=2,
    z=128,
    mb=8,
    nb=16,
    info_degrees=None,
    lanes=16,
    edges=6144,
    sort_by_degree=True,
    balanced=False,
    phase_start=None,
    crc_type=0,
    puncture_mask=0,
    max_tries=1000,
):
    """A random profile that passes every LOAD_PROFILE rule."""
    rng = _rng(seed)
    field = gf.field(m)
    info_columns = nb - mb
    for _ in range(max_tries):
        if info_degrees is None:
            degrees = [int(d) for d in rng.choice([2, min(3, mb)], size=info_columns)]
        elif isinstance(info_degrees, int):
            degrees = [info_degrees] * info_columns
        else:
            degrees = list(info_degrees)
        count = sum(degrees) + 2 * mb
        if count > LIST_ENTRIES or count * z > edges:
            raise ValueError("profile does not fit")
        cells = []
        row_load = [2] * mb
        for column, degree in enumerate(degrees):
            if balanced:
                tiebreak = rng.random(mb)
                rows = sorted(range(mb), key=lambda r: (row_load[r], tiebreak[r]))[:degree]
            else:
                weights = np.array([1.0 / (1 + row_load[r]) for r in range(mb)])
                rows = rng.choice(mb, size=degree, replace=False, p=weights / weights.sum())
            for row in rows:
                row_load[row] += 1
                cells.append([int(row), column, int(rng.integers(z)), int(rng.integers(1, 1 << m))])
        if any(not 4 <= load <= 12 for load in row_load):
            continue
        while True:
            d = [int(rng.integers(1, 1 << m)) for _ in range(mb)]
            l_labels = [int(rng.integers(1, 1 << m)) for _ in range(mb)]
            numerator = denominator = 1
            for j in range(mb):
                numerator = int(field.mul(numerator, l_labels[j]))
                denominator = int(field.mul(denominator, d[j]))
            if numerator != denominator:
                break
        for j in range(mb):
            column = info_columns + j
            cells.append([j, column, 0, d[j]])
            cells.append([(j + 1) % mb, column, 0, l_labels[j]])
        break
    else:
        raise ValueError("no valid profile found")

    row_list = list(range(mb))
    rng.shuffle(row_list)
    if sort_by_degree:
        row_list.sort(key=lambda r: row_load[r])
    circulants = []
    for row in row_list:
        members = [tuple(c) for c in cells if c[0] == row]
        order = rng.permutation(len(members))
        circulants += [members[i] for i in order]
    column_list = list(range(nb))
    rng.shuffle(column_list)
    column_degree = [sum(1 for c in circulants if c[1] == j) for j in range(nb)]
    if sort_by_degree:
        column_list.sort(key=lambda j: column_degree[j])
    col_order = []
    for column in column_list:
        members = [i for i, c in enumerate(circulants) if c[1] == column]
        col_order += [members[i] for i in rng.permutation(len(members))]
    if phase_start is None:
        starts = sorted(int(s) for s in rng.integers(1, 24, size=3))
        phase_start = (1, *starts)
    return Profile(
        m=m,
        z=z,
        mb=mb,
        nb=nb,
        circulants=circulants,
        col_order=col_order,
        phase_start=tuple(phase_start),
        crc_type=crc_type,
        erasure=int(rng.integers(64)),
        known_zero=int(rng.integers(64)),
        puncture_mask=puncture_mask,
    )


def random_phase_tables(seed, msg_w, m=4):
    """Random phase tables; decisions stay below 2^m."""
    rng = _rng(seed)
    q = 1 << msg_w
    tables = {}
    for name, shape, width in PHASE_LAYOUT:
        limit = (1 << m) if name == "vn_dec" else (1 << (width or msg_w))
        tables[name] = rng.integers(0, limit, size=shape(q))
    return PhaseTables(**tables)


def random_frontend_tables(seed):
    rng = _rng(seed)
    return FrontendTables(
        **{name: rng.integers(0, 1 << FE_WIDTH, size=shape) for name, shape in FE_LAYOUT}
    )


def random_image(seed, msg_w=5, **profile_options):
    """Profile, tables and image bytes, all from one seed."""
    rng = _rng(seed)
    profile = random_profile(rng, **profile_options)
    phase_tables = [random_phase_tables(rng, msg_w, profile.m) for _ in range(PHASES)]
    fe_tables = random_frontend_tables(rng)
    return profile, phase_tables, fe_tables, write_profile_image(
        profile, phase_tables, fe_tables, msg_w
    )


def hard_phase_tables(m, msg_w):
    """Tables that pass hard decisions around, so a clean codeword converges at iteration 2."""
    field = gf.field(m)
    q = 1 << msg_w
    symbols = np.arange(q) & ((1 << m) - 1)
    labels = np.arange(LABEL_ROWS) & ((1 << m) - 1)
    cn_mul = field.mul_table[labels[:, None], symbols[None, :]].astype(np.int64)
    cn_conv = symbols[:, None] ^ symbols[None, :]
    safe = np.where(labels == 0, 1, labels)
    cn_inv = field.mul_table[field.inv_table[safe][:, None], symbols[None, :]].astype(np.int64)
    ch2msg = np.arange(CHANNEL_INDICES) & ((1 << m) - 1)
    # index 63 never comes from the hard frontend, so it can stand for a known zero
    ch2msg[CHANNEL_INDICES - 1] = 0
    vn_a = np.broadcast_to(ch2msg[:, None], (CHANNEL_INDICES, q)).copy()
    vn_b = np.broadcast_to(symbols[:, None], (q, q)).copy()
    return PhaseTables(cn_mul, cn_conv, cn_inv, ch2msg, vn_a, vn_b, vn_b.copy())


def hard_frontend_tables():
    """Channel index = hard decisions of the samples (code below 8 reads as bit 1)."""
    levels = np.arange(SAMPLE_LEVELS)
    bit = (levels < 8).astype(np.int64)
    t1 = bit[:, None] | bit[None, :] << 1
    t2 = (np.arange(CHANNEL_INDICES)[:, None] & 3) | bit[None, :] << 2
    t3 = (np.arange(CHANNEL_INDICES)[:, None] & 7) | bit[None, :] << 3
    comb = np.broadcast_to(np.arange(CHANNEL_INDICES)[None, :], (CHANNEL_INDICES,) * 2).copy()
    return FrontendTables(t1, t2, t3, comb)
