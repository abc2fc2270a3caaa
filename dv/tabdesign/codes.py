"""Code profiles of the project: seeded shift and label search, encoder and syndrome."""

import numpy as np

from klmodel.image import Profile

from . import gf


# base graph cycles
def base_cycles(cells, longest=8):
    """Closed paths of the base graph up to a length, as (cell indices, signs) arrays.

    A path alternates row and column steps and never takes the same cell twice
    in a row. Each cycle appears once per start and direction, which only
    scales the counts.
    """
    by_row = {}
    by_column = {}
    for index, (row, column) in enumerate(cells):
        by_row.setdefault(row, []).append(index)
        by_column.setdefault(column, []).append(index)
    found = {length: [] for length in range(4, longest + 1, 2)}

    def walk(path, start_row):
        length = len(path)
        if length >= 4 and length % 2 == 0 and cells[path[-1]][0] == start_row:
            found[length].append(tuple(path))
        if length == longest:
            return
        last = cells[path[-1]]
        if length % 2 == 1:
            options = by_column[last[1]]
        else:
            options = by_row[last[0]]
        for nxt in options:
            if nxt != path[-1]:
                walk(path + [nxt], start_row)

    for index, (row, _) in enumerate(cells):
        walk([index], row)
    result = {}
    for length, paths in found.items():
        if paths:
            members = np.array(paths)
            signs = np.where(np.arange(length) % 2 == 0, 1, -1)
            result[length] = (members, signs)
    return result


def cycle_counts(cycles, shifts, z):
    counts = {}
    for length, (members, signs) in cycles.items():
        total = (shifts[members] * signs).sum(axis=1) % z
        counts[length] = int((total == 0).sum())
    return counts


def search_shifts(cells, fixed, z, rng, rounds=400, required=None):
    """Shifts that avoid short lifted cycles, by greedy moves from a random start."""
    cycles = base_cycles(cells)
    weight = {4: 1e6, 6: 1e3, 8: 1.0}
    free = [i for i in range(len(cells)) if i not in fixed and (required is None or i not in required)]
    shifts = np.zeros(len(cells), dtype=np.int64)
    for i in range(len(cells)):
        if i in fixed:
            shifts[i] = fixed[i]
        elif required is not None and i in required:
            shifts[i] = required[i]
        else:
            shifts[i] = rng.integers(z)

    def cost_of_moves(values, index):
        """Cost of every shift of one circulant with the others held."""
        costs = np.zeros(z)
        options = np.arange(z)
        for length, (members, signs) in cycles.items():
            coefficient = ((members == index) * signs).sum(axis=1)
            base = (values[members] * signs).sum(axis=1) - coefficient * values[index]
            hits = (base[None, :] + coefficient[None, :] * options[:, None]) % z == 0
            costs += weight[length] * hits.sum(axis=1)
        return costs

    best = sum(weight[length] * n for length, n in cycle_counts(cycles, shifts, z).items())
    for _ in range(rounds):
        if best == 0:
            break
        index = free[rng.integers(len(free))]
        costs = cost_of_moves(shifts, index)
        options = np.flatnonzero(costs == costs.min())
        shifts[index] = options[rng.integers(len(options))]
        best = costs.min()
    return shifts, cycle_counts(cycles, shifts, z)


def build_profile(m, z, mb, info_rows, seed, labels=None, required=None, row_order=None, column_order=None, phase_start=(1, 3, 6, 10), **options):
    """A profile from the rows of each information column.

    info_rows lists, for each information column, the rows it meets. Shifts of
    information circulants come from the cycle search (parity shifts are 0),
    labels are random unless given per cell. Rows and columns are listed in
    non-decreasing degree order unless an order is given.
    """
    rng = np.random.default_rng(seed)
    field = gf.field(m)
    info_columns = len(info_rows)
    nb = info_columns + mb
    cells = []
    for column, rows in enumerate(info_rows):
        for row in rows:
            cells.append((row, column))
    parity_start = len(cells)
    for j in range(mb):
        cells.append((j, info_columns + j))
        cells.append(((j + 1) % mb, info_columns + j))
    fixed = {i: 0 for i in range(parity_start, len(cells))}
    shifts, counts = search_shifts(cells, fixed, z, rng, required=required)

    cell_labels = [int(v) for v in rng.integers(1, field.q, size=len(cells))]
    if labels:
        for index, value in labels.items():
            cell_labels[index] = value
    while True:
        numerator = denominator = 1
        for j in range(mb):
            denominator = field.mul[denominator, cell_labels[parity_start + 2 * j]]
            numerator = field.mul[numerator, cell_labels[parity_start + 2 * j + 1]]
        if numerator != denominator:
            break
        free = [i for i in range(parity_start, len(cells)) if not labels or i not in labels]
        cell_labels[free[rng.integers(len(free))]] = int(rng.integers(1, field.q))

    row_degree = [sum(1 for r, _ in cells if r == row) for row in range(mb)]
    column_degree = [sum(1 for _, c in cells if c == column) for column in range(nb)]
    if row_order is None:
        row_order = sorted(range(mb), key=lambda r: (row_degree[r], r))
    if column_order is None:
        column_order = sorted(range(nb), key=lambda c: (column_degree[c], c))
    circulants = []
    for row in row_order:
        for index, (r, c) in enumerate(cells):
            if r == row:
                circulants.append((r, c, int(shifts[index]), int(cell_labels[index])))
    col_order = []
    for column in column_order:
        for index, entry in enumerate(circulants):
            if entry[1] == column:
                col_order.append(index)
    profile = Profile(
        m=m,
        z=z,
        mb=mb,
        nb=nb,
        circulants=circulants,
        col_order=col_order,
        phase_start=tuple(phase_start),
        **options,
    )
    return profile, counts


# the project's profiles
def default_profile(seed=11):
    """GF(4), Z = 128, 8 x 16, rate 1/2, information degree 3, check degree 5."""
    info_rows = [sorted({j % 8, (j + 1) % 8, (j + 3) % 8}) for j in range(8)]
    return build_profile(2, 128, 8, info_rows, seed)


def gf16_profile(seed=12):
    """GF(16), Z = 64, 4 x 12, rate 2/3, information degree 3, check degree 8."""
    info_rows = [sorted(set(range(4)) - {j % 4}) for j in range(8)]
    return build_profile(4, 64, 4, info_rows, seed)


def drops_profile(seed=13):
    """GF(8), Z = 32, 3 x 13, listed with degree drops (rows 12, 12, 4; columns 3 then 2).

    Every label of the first degree-12 row is alpha^(q-2).
    """
    m = 3
    field = gf.field(m)
    info_rows = [[0, 1, 2], [0, 1, 2]] + [[0, 2]] * 8
    labels = {}
    index = 0
    for column, rows in enumerate(info_rows):
        for row in rows:
            if row == 0:
                labels[index] = field.power(field.q - 2)
            index += 1
    parity_start = index
    labels[parity_start] = field.power(field.q - 2)  # d_0 in row 0
    labels[parity_start + 5] = field.power(field.q - 2)  # l_2 in row 0
    column_degree = [3, 3] + [2] * 11
    column_order = sorted(range(13), key=lambda c: (-column_degree[c], c))
    return build_profile(m, 32, 3, info_rows, seed, labels=labels, row_order=[0, 2, 1], column_order=column_order)


def z16_profile(seed=14):
    """GF(4), Z = 16, 4 x 8, information degrees 3, 3, 2, 2, one information shift of 15."""
    info_rows = [[0, 1, 2], [1, 2, 3], [0, 3], [2, 3]]
    return build_profile(2, 16, 4, info_rows, seed, required={0: 15})


def gf32_profile(seed=15):
    """GF(32), Z = 128, 8 x 16, rate 1/2, information degree 3, check degree 5."""
    info_rows = [sorted({j % 8, (j + 1) % 8, (j + 3) % 8}) for j in range(8)]
    return build_profile(5, 128, 8, info_rows, seed)


def gf64_profile(seed=16):
    """GF(64), Z = 128, 4 x 8, rate 1/2, information degree 3, check degree 5."""
    info_rows = [sorted(set(range(4)) - {j}) for j in range(4)]
    return build_profile(6, 128, 4, info_rows, seed)


def z16_gf64_profile(seed=17):
    """GF(64), Z = 16, 4 x 8, information degrees 3, 3, 2, 2, one information shift of 15."""
    info_rows = [[0, 1, 2], [1, 2, 3], [0, 3], [2, 3]]
    return build_profile(6, 16, 4, info_rows, seed, required={0: 15})


def drops_gf64_profile(seed=18):
    """GF(64), Z = 32, 3 x 13, the rows and columns of drops, parity column 11 punctured.

    Every label of the first degree-12 row is alpha^(q-2).
    """
    m = 6
    field = gf.field(m)
    info_rows = [[0, 1, 2], [0, 1, 2]] + [[0, 2]] * 8
    labels = {}
    index = 0
    for rows in info_rows:
        for row in rows:
            if row == 0:
                labels[index] = field.power(field.q - 2)
            index += 1
    labels[index] = field.power(field.q - 2)  # d_0 in row 0
    labels[index + 5] = field.power(field.q - 2)  # l_2 in row 0
    column_degree = [3, 3] + [2] * 11
    column_order = sorted(range(13), key=lambda c: (-column_degree[c], c))
    return build_profile(m, 32, 3, info_rows, seed, labels=labels, row_order=[0, 2, 1],
                         column_order=column_order, puncture_mask=1 << 11)


PROFILES = {
    "default": default_profile,
    "gf16": gf16_profile,
    "drops": drops_profile,
    "z16": z16_profile,
    "gf32": gf32_profile,
    "gf64": gf64_profile,
    "z16_gf64": z16_gf64_profile,
    "drops_gf64": drops_gf64_profile,
}


# encoder and syndrome
def syndrome(profile, codewords):
    """Check sums (frames, Mb Z) of codewords (frames, N)."""
    field = gf.field(profile.m)
    z = profile.z
    codewords = np.atleast_2d(codewords)
    frames = codewords.shape[0]
    sums = np.zeros((frames, profile.mb, z), dtype=np.int64)
    positions = np.arange(z)
    for row, column, shift, label in profile.circulants:
        symbols = codewords[:, column * z + (positions + shift) % z]
        sums[:, row] ^= field.mul[label, symbols]
    return sums.reshape(frames, -1)


def encode(profile, information):
    """Codewords (frames, N) from information symbols (frames, K), staircase solve per z."""
    field = gf.field(profile.m)
    z, mb, nb = profile.z, profile.mb, profile.nb
    information = np.atleast_2d(information)
    frames = information.shape[0]
    info_columns = nb - mb
    codewords = np.zeros((frames, nb * z), dtype=np.int64)
    codewords[:, : info_columns * z] = information
    partial = syndrome(profile, codewords).reshape(frames, mb, z)

    d = [0] * mb
    l_label = [0] * mb
    for row, column, shift, label in profile.circulants:
        if column >= info_columns:
            j = column - info_columns
            if row == j:
                d[j] = label
            else:
                l_label[j] = label

    # p_j = a_j p_0 + b_j from rows 1 to Mb - 1, then row 0 closes the ring
    mul, inv = field.mul, field.inv
    a = [1]
    b = [np.zeros((frames, z), dtype=np.int64)]
    for j in range(1, mb):
        scale = mul[inv[d[j]], l_label[j - 1]]
        a.append(int(mul[scale, a[-1]]))
        b.append(mul[inv[d[j]], partial[:, j] ^ mul[l_label[j - 1], b[-1]]])
    last = l_label[mb - 1]
    pivot = d[0] ^ int(mul[last, a[-1]])
    p0 = mul[inv[pivot], partial[:, 0] ^ mul[last, b[-1]]]
    for j in range(mb):
        parity = mul[a[j], p0] ^ b[j]
        codewords[:, (info_columns + j) * z : (info_columns + j + 1) * z] = parity
    return codewords
