"""Profile images: header, phase images and frontend image."""

from dataclasses import dataclass

import numpy as np

from . import gf

MAGIC = 0x4B
VERSION = 3
# images made before the schedule byte, read as flooding
VERSION_FLOODING = 2
HEADER_BYTES = 288
WORD_BYTES = 32
LIST_ENTRIES = 48
PHASES = 4
CHANNEL_INDICES = 64
SAMPLE_LEVELS = 16
FE_WIDTH = 6
CRC_LENGTH = {0: 0, 1: 16, 2: 24}

# header bytes that name the table layout
MSG_W_BYTE = 256
FIELD_LIMIT_BYTE = 257
SCHEDULE_BYTE = 258

# schedule byte values
FLOODING = 0
LAYERED = 1

# (MSG_W, GF_M_MAX) pairs a build can have
LAYOUTS = {(4, 4), (5, 4), (6, 4), (6, 6)}


def field_limit(m):
    """Smallest build field limit that holds GF(2^m)."""
    return 4 if m <= 4 else 6


def label_rows(gf_m_max):
    return (1 << gf_m_max) - 1


def phase_layout(msg_w, gf_m_max):
    """(table, shape, entry width) of a phase image, check-node set first."""
    q = 1 << msg_w
    rows = label_rows(gf_m_max)
    return (
        ("cn_mul", (rows, q), msg_w),
        ("cn_conv", (q, q), msg_w),
        ("cn_inv", (rows, q), msg_w),
        ("ch2msg", (CHANNEL_INDICES,), msg_w),
        ("vn_a", (CHANNEL_INDICES, q), msg_w),
        ("vn_b", (q, q), msg_w),
        ("vn_dec", (q, q), gf_m_max),
    )


CN_SET = ("cn_mul", "cn_conv", "cn_inv", "ch2msg")


def frontend_layout(gf_m_max):
    stages = [("t1", (SAMPLE_LEVELS, SAMPLE_LEVELS))]
    stages += [(f"t{k}", (CHANNEL_INDICES, SAMPLE_LEVELS)) for k in range(2, gf_m_max)]
    return tuple(stages) + (("comb", (CHANNEL_INDICES, CHANNEL_INDICES)),)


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
    schedule: int = FLOODING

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
    t4: np.ndarray = None
    t5: np.ndarray = None

    def stages(self, m):
        """T2 to T(m - 1), the tables after T1 that GF(2^m) chains."""
        return [getattr(self, f"t{k}") for k in range(2, m)]


def _words(entries, width):
    return -(-entries * width // 256)


def set_words(msg_w, gf_m_max=4):
    """Words of the check-node set and of the variable-node set."""
    cn = vn = 0
    for name, shape, width in phase_layout(msg_w, gf_m_max):
        words = _words(int(np.prod(shape)), width)
        if name in CN_SET:
            cn += words
        else:
            vn += words
    return cn, vn


def phase_words(msg_w, gf_m_max=4):
    return sum(set_words(msg_w, gf_m_max))


def frontend_words(gf_m_max=4):
    return sum(_words(int(np.prod(shape)), FE_WIDTH) for _, shape in frontend_layout(gf_m_max))


def image_size(msg_w, gf_m_max=4):
    return HEADER_BYTES + WORD_BYTES * (PHASES * phase_words(msg_w, gf_m_max) + frontend_words(gf_m_max))


def _as_tables(tables, cls):
    if isinstance(tables, cls):
        return tables
    return cls(**{name: None if value is None else np.asarray(value) for name, value in dict(tables).items()})


def _tables_limit(phase_tables):
    """Field limit that the label rows of the phase tables were made for."""
    rows = np.asarray(_as_tables(phase_tables[0], PhaseTables).cn_mul).shape[0]
    for gf_m_max in (4, 6):
        if rows == label_rows(gf_m_max):
            return gf_m_max
    raise ValueError(f"CN_MUL has {rows} label rows")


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
    words = _words(entries, width)
    raw = np.frombuffer(data, dtype=np.uint8, count=words * WORD_BYTES, offset=offset)
    bits = np.unpackbits(raw, bitorder="little")[: entries * width].reshape(entries, width)
    values = (bits.astype(np.int64) << np.arange(width)).sum(axis=1)
    return values, offset + words * WORD_BYTES


# header
def _pack_header(profile, msg_w, gf_m_max, version):
    header = bytearray(HEADER_BYTES)
    header[0] = MAGIC
    header[1] = version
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
    header[MSG_W_BYTE] = msg_w
    header[FIELD_LIMIT_BYTE] = gf_m_max
    if version != VERSION_FLOODING:
        header[SCHEDULE_BYTE] = profile.schedule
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
        schedule=header[SCHEDULE_BYTE] if header[1] == VERSION else FLOODING,
    )


def image_layout(data):
    """(message width, field limit) named by an image's header."""
    return data[MSG_W_BYTE], data[FIELD_LIMIT_BYTE]


def write_profile_image(profile, phase_tables, fe_tables, msg_w, gf_m_max=None, version=None):
    """Image bytes as LOAD_PROFILE reads them.

    gf_m_max defaults to the field limit that the label rows of the phase
    tables were made for. Frontend stages that the profile's field never
    chains may be left out (None) and are written as zeros. version defaults
    to 2 for a flooding profile and 3 for a layered one, and a version 2
    image leaves byte 258 at 0.
    """
    if len(phase_tables) != PHASES:
        raise ValueError("four phase images are needed")
    if version is None:
        # flooding images keep the version that has no schedule byte
        version = VERSION_FLOODING if profile.schedule == FLOODING else VERSION
    if version == VERSION_FLOODING and profile.schedule != FLOODING:
        raise ValueError("a version 2 image has no schedule byte")
    if gf_m_max is None:
        gf_m_max = _tables_limit(phase_tables)
    if (msg_w, gf_m_max) not in LAYOUTS:
        raise ValueError(f"no build has MSG_W {msg_w} and GF_M_MAX {gf_m_max}")
    parts = [_pack_header(profile, msg_w, gf_m_max, version)]
    for tables in phase_tables:
        tables = _as_tables(tables, PhaseTables)
        for name, shape, width in phase_layout(msg_w, gf_m_max):
            values = np.asarray(getattr(tables, name))
            if values.shape != shape:
                raise ValueError(f"{name} has shape {values.shape}, expected {shape}")
            parts.append(_pack_table(values, width))
    fe_tables = _as_tables(fe_tables, FrontendTables)
    for name, shape in frontend_layout(gf_m_max):
        values = getattr(fe_tables, name)
        if values is None and name != "comb" and int(name[1:]) >= profile.m:
            values = np.zeros(shape, dtype=np.int64)
        values = np.asarray(values)
        if values.shape != shape:
            raise ValueError(f"{name} has shape {values.shape}, expected {shape}")
        parts.append(_pack_table(values, FE_WIDTH))
    for name in ("t4", "t5"):
        if getattr(fe_tables, name) is not None and int(name[1:]) >= gf_m_max:
            raise ValueError(f"{name} given, but the field limit is {gf_m_max}")
    data = b"".join(parts)
    assert len(data) == image_size(msg_w, gf_m_max)
    return data


def read_profile_image(data, msg_w, gf_m_max=None):
    """Inverse of write_profile_image; the header is not checked.

    gf_m_max defaults to the field limit that the header names, or 4 when the
    header names none that a build can have.
    """
    data = bytes(data)
    if gf_m_max is None:
        gf_m_max = data[FIELD_LIMIT_BYTE] if len(data) > FIELD_LIMIT_BYTE and data[FIELD_LIMIT_BYTE] in (4, 6) else 4
    size = image_size(msg_w, gf_m_max)
    if len(data) < size:
        raise ValueError(f"image has {len(data)} bytes, expected {size}")
    profile = _parse_header(data[:HEADER_BYTES])
    offset = HEADER_BYTES
    phase_tables = []
    for _ in range(PHASES):
        tables = {}
        for name, shape, width in phase_layout(msg_w, gf_m_max):
            values, offset = _unpack_table(data, offset, int(np.prod(shape)), width)
            tables[name] = values.reshape(shape)
        phase_tables.append(PhaseTables(**tables))
    tables = {}
    for name, shape in frontend_layout(gf_m_max):
        values, offset = _unpack_table(data, offset, int(np.prod(shape)), FE_WIDTH)
        tables[name] = values.reshape(shape)
    return profile, phase_tables, FrontendTables(**tables)


def with_field_limit(phase_tables, fe_tables, m, gf_m_max):
    """The same tables of a GF(2^m) profile laid out for another field limit.

    The label rows of the field are kept and the padding rows are 0, and so
    are frontend stages that GF(2^m) does not chain.
    """
    if m > gf_m_max:
        raise ValueError(f"GF(2^{m}) does not fit field limit {gf_m_max}")
    rows = label_rows(gf_m_max)
    used = (1 << m) - 1
    widened = []
    for tables in phase_tables:
        tables = _as_tables(tables, PhaseTables)
        values = {name: np.asarray(getattr(tables, name)) for name in tables.__dict__}
        for name in ("cn_mul", "cn_inv"):
            table = np.zeros((rows, values[name].shape[1]), dtype=np.int64)
            table[:used] = values[name][:used]
            values[name] = table
        widened.append(PhaseTables(**values))
    fe_tables = _as_tables(fe_tables, FrontendTables)
    stages = {}
    for name, shape in frontend_layout(gf_m_max):
        value = getattr(fe_tables, name)
        used_stage = name == "comb" or int(name[1:]) < m
        stages[name] = np.asarray(value) if used_stage else np.zeros(shape, dtype=np.int64)
    return widened, FrontendTables(**stages)


# validation rules of LOAD_PROFILE
def header_errors(header, lanes=16, edges=6144, msg_w=None, gf_m_max=None):
    """Rules the header breaks; an empty list means LOAD_PROFILE accepts it.

    msg_w and gf_m_max are the build's. Where they are not given, the layout
    bytes need only name some build's layout, and m is held to the field
    limit that the header names.
    """
    header = bytes(header[:HEADER_BYTES]).ljust(HEADER_BYTES, b"\0")
    errors = []
    if header[0] != MAGIC:
        errors.append("magic")
    if header[1] not in (VERSION, VERSION_FLOODING):
        errors.append("version")
    layout = image_layout(header)
    if msg_w is None and gf_m_max is None:
        if layout not in LAYOUTS:
            errors.append("table layout")
    elif layout != (msg_w if msg_w is not None else layout[0], gf_m_max if gf_m_max is not None else layout[1]):
        errors.append("table layout")
    limit = gf_m_max if gf_m_max is not None else min(layout[1], 6)
    m, z, mb, nb, count, crc_type = header[2:8]
    if not 2 <= m <= limit:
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
    if header[1] == VERSION and header[SCHEDULE_BYTE] not in (FLOODING, LAYERED):
        errors.append("schedule")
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


def image_errors(data, lanes=16, edges=6144, msg_w=None, gf_m_max=None):
    return header_errors(bytes(data[:HEADER_BYTES]), lanes, edges, msg_w, gf_m_max)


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
    schedule=FLOODING,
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
        schedule=schedule,
    )


def random_phase_tables(seed, msg_w, m=4, gf_m_max=None):
    """Random phase tables; decisions stay below 2^m."""
    rng = _rng(seed)
    gf_m_max = gf_m_max or field_limit(m)
    tables = {}
    for name, shape, width in phase_layout(msg_w, gf_m_max):
        limit = (1 << m) if name == "vn_dec" else (1 << width)
        tables[name] = rng.integers(0, limit, size=shape)
    return PhaseTables(**tables)


def random_frontend_tables(seed, gf_m_max=4):
    rng = _rng(seed)
    return FrontendTables(
        **{name: rng.integers(0, 1 << FE_WIDTH, size=shape) for name, shape in frontend_layout(gf_m_max)}
    )


def random_image(seed, msg_w=5, gf_m_max=None, **profile_options):
    """Profile, tables and image bytes, all from one seed."""
    rng = _rng(seed)
    profile = random_profile(rng, **profile_options)
    gf_m_max = gf_m_max or field_limit(profile.m)
    phase_tables = [random_phase_tables(rng, msg_w, profile.m, gf_m_max) for _ in range(PHASES)]
    fe_tables = random_frontend_tables(rng, gf_m_max)
    return profile, phase_tables, fe_tables, write_profile_image(
        profile, phase_tables, fe_tables, msg_w, gf_m_max
    )


def hard_phase_tables(m, msg_w, gf_m_max=None):
    """Tables that pass hard decisions around, so a clean codeword converges at iteration 2."""
    field = gf.field(m)
    gf_m_max = gf_m_max or field_limit(m)
    q = 1 << msg_w
    symbols = np.arange(q) & ((1 << m) - 1)
    labels = np.arange(1, label_rows(gf_m_max) + 1)
    labels = np.where(labels < (1 << m), labels, 1)
    cn_mul = field.mul_table[labels[:, None], symbols[None, :]].astype(np.int64)
    cn_conv = symbols[:, None] ^ symbols[None, :]
    cn_inv = field.mul_table[field.inv_table[labels][:, None], symbols[None, :]].astype(np.int64)
    ch2msg = np.arange(CHANNEL_INDICES) & ((1 << m) - 1)
    # Index 63 never comes from the hard frontend below GF(64), so it can stand
    # for a known zero. A GF(64) profile needs known-zero index 0 with these tables.
    if m < 6:
        ch2msg[CHANNEL_INDICES - 1] = 0
    vn_a = np.broadcast_to(ch2msg[:, None], (CHANNEL_INDICES, q)).copy()
    vn_b = np.broadcast_to(symbols[:, None], (q, q)).copy()
    return PhaseTables(cn_mul, cn_conv, cn_inv, ch2msg, vn_a, vn_b, vn_b.copy())


def hard_frontend_tables(gf_m_max=4):
    """Channel index = hard decisions of the samples (code below 8 reads as bit 1)."""
    levels = np.arange(SAMPLE_LEVELS)
    bit = (levels < 8).astype(np.int64)
    tables = {"t1": bit[:, None] | bit[None, :] << 1}
    for k in range(2, gf_m_max):
        tables[f"t{k}"] = (np.arange(CHANNEL_INDICES)[:, None] & ((1 << k) - 1)) | bit[None, :] << k
    tables["comb"] = np.broadcast_to(np.arange(CHANNEL_INDICES)[None, :], (CHANNEL_INDICES,) * 2).copy()
    return FrontendTables(**tables)
