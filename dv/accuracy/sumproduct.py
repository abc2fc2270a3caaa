"""Double-precision sum-product decoder over GF(2^m) with the fast Walsh-Hadamard transform."""

import numpy as np

from tabdesign import gf

FLOOR = 1e-30

# values of one message array in a chunk of frames; beyond the caches a chunk decodes slower
CHUNK_VALUES = 1 << 18


def walsh_hadamard(values):
    """Unnormalized transform over the last axis (length 2^m)."""
    letters_first = np.moveaxis(values, -1, 0)[None]
    result = transform(letters_first.copy(), np.empty(letters_first.shape))
    return np.moveaxis(result[0], 0, -1)


def transform(values, work):
    """Transform over axis 1, overwriting both arrays, returning the one that holds it.

    The stages and the operands of every addition are those of the in-place
    butterfly from bit 0 up, so the result is bit-exact with it.
    """
    lead, size = values.shape[:2]
    source, target = values, work
    step = 1
    while step < size:
        paired = source.reshape((lead, size // (2 * step), 2, step) + source.shape[2:])
        into = target.reshape(paired.shape)
        np.add(paired[:, :, 0], paired[:, :, 1], out=into[:, :, 0])
        np.subtract(paired[:, :, 0], paired[:, :, 1], out=into[:, :, 1])
        source, target = target, source
        step *= 2
    return source


def letter_sum(values):
    """Sum over axis 1 in the order of NumPy's pairwise sum over a contiguous last axis.

    The check-node messages are laid out letter first, but the reference
    normalizes them with a sum over the last axis, so we repeat its order of
    additions (eight running sums, then a tree) to stay bit-exact with it.
    """
    size = values.shape[1]
    if size < 8:
        total = values[:, 0].copy()
        for letter in range(1, size):
            total += values[:, letter]
        return total
    lanes = values[:, :8].copy()
    letter = 8
    while letter < size - size % 8:
        lanes += values[:, letter : letter + 8]
        letter += 8
    total = ((lanes[:, 0] + lanes[:, 1]) + (lanes[:, 2] + lanes[:, 3])) + (
        (lanes[:, 4] + lanes[:, 5]) + (lanes[:, 6] + lanes[:, 7])
    )
    for rest in range(letter, size):
        total += values[:, rest]
    return total


class SumProduct:
    """Flooding sum-product over one profile, vectorized over frames and edges.

    Check-node messages are held as (frames, row slot, letter, row, Z) and
    variable-node messages as (frames, column, column slot, letter, Z), so
    that the butterflies, products, maxima and sums over the letters run over
    long contiguous blocks. One gather per half-iteration moves the messages between
    the two, with the circulant shift and the label permutation folded into
    its index. The stop rule is a zero syndrome of the hard decisions after a
    variable-node pass.

    Every result is bit-exact with the edge-by-edge decoder of
    ``accuracy.check_sumproduct``. Rows and columns of lower degree are padded
    with a spectrum of 1 and a log-message of 0, which change no product or
    sum, and the variable node adds the slots of a column in edge order.
    """

    def __init__(self, profile):
        self.profile = profile
        self.field = gf.field(profile.m)
        self.graph = codes_graph(profile)
        self._build_indices()

    def _build_indices(self):
        profile, field, graph = self.profile, self.field, self.graph
        q, z = field.q, profile.z
        rows, columns = graph["row"], graph["column"]
        shifts, labels = graph["shift"], graph["label"]
        count = len(labels)

        # slots of every edge in its row and its column, in edge order
        row_ids = sorted(set(rows.tolist()))
        column_ids = sorted(set(columns.tolist()))
        row_of = np.searchsorted(row_ids, rows)
        column_of = np.searchsorted(column_ids, columns)
        row_slot = np.zeros(count, dtype=np.int64)
        column_slot = np.zeros(count, dtype=np.int64)
        row_fill = np.zeros(len(row_ids), dtype=np.int64)
        column_fill = np.zeros(len(column_ids), dtype=np.int64)
        for e in range(count):
            row_slot[e], column_slot[e] = row_fill[row_of[e]], column_fill[column_of[e]]
            row_fill[row_of[e]] += 1
            column_fill[column_of[e]] += 1
        self.rows_used, self.row_degree = len(row_ids), int(row_fill.max())
        self.columns_used, self.column_degree = len(column_ids), int(column_fill.max())
        positions = np.arange(z)

        # check input of edge e at (a, p) = variable message[e, a / label, (p + shift) % z]
        column_base = (column_of * self.column_degree + column_slot) * q * z
        source_position = (positions[None, :] + shifts[:, None]) % z
        source_letter = field.mul[field.inv[labels]]
        to_check = np.zeros((self.row_degree, q, self.rows_used, z), dtype=np.int64)
        to_check[row_slot, :, row_of] = (
            column_base[:, None, None] + source_letter[:, :, None] * z + source_position[:, None, :]
        )

        # variable input of edge e at (a, s) = check message[e, a x label, (s - shift) % z]
        letter_stride = self.rows_used * z
        row_base = (row_slot * q * self.rows_used + row_of) * z
        source_position = (positions[None, :] - shifts[:, None]) % z
        source_letter = field.mul[labels]
        to_variable = np.zeros((self.columns_used, self.column_degree, q, z), dtype=np.int64)
        to_variable[column_of, column_slot] = (
            row_base[:, None, None] + source_letter[:, :, None] * letter_stride + source_position[:, None, :]
        )

        # symbols and labels of the check sums, label 0 in a padded slot
        self.check_symbols = np.zeros((self.rows_used, self.row_degree, z), dtype=np.int64)
        self.check_symbols[row_of, row_slot] = columns[:, None] * z + (positions[None, :] + shifts[:, None]) % z
        self.check_labels = np.zeros((self.rows_used, self.row_degree, 1), dtype=np.int64)
        self.check_labels[row_of, row_slot, 0] = labels

        self.to_check = to_check.reshape(-1)
        self.to_variable = to_variable.reshape(-1)
        row_used = np.zeros((self.rows_used, self.row_degree), dtype=bool)
        row_used[row_of, row_slot] = True
        column_used = np.zeros((self.columns_used, self.column_degree), dtype=bool)
        column_used[column_of, column_slot] = True
        self.row_pads = np.argwhere(~row_used)
        self.column_pads = np.argwhere(~column_used)
        self.symbol_columns = (np.array(column_ids)[:, None] * z + positions[None, :]).reshape(-1)
        self._gathers = {}

    def _gather(self, values, name, frames):
        """values[f].flat[index] for every frame f, with one flat index per frame count."""
        if (name, frames) not in self._gathers:
            index = getattr(self, name)
            step = values.size // frames
            self._gathers[name, frames] = (np.arange(frames)[:, None] * step + index[None, :]).reshape(-1)
        return values.reshape(-1)[self._gathers[name, frames]]

    def decode(self, posterior, max_iter, totals=None):
        """posterior (frames, N, q) -> decisions (frames, N), iterations (frames,).

        totals, if given (frames, N, q), receives the log a-posteriori values
        of the last iteration of every frame.
        """
        frames = posterior.shape[0]
        per_frame = max(self.rows_used * self.row_degree, self.columns_used * self.column_degree)
        chunk = max(1, CHUNK_VALUES // (per_frame * self.profile.z * self.field.q))
        decisions = np.empty(posterior.shape[:2], dtype=np.int64)
        iterations = np.empty(frames, dtype=np.int64)
        for start in range(0, frames, chunk):
            part = slice(start, min(frames, start + chunk))
            totals_part = None if totals is None else totals[part]
            decisions[part], iterations[part] = self._decode_chunk(posterior[part], max_iter, totals_part)
        return decisions, iterations

    def _decode_chunk(self, posterior, max_iter, totals_out):
        profile, field = self.profile, self.field
        q, z = field.q, profile.z
        frames = posterior.shape[0]
        rows, row_degree = self.rows_used, self.row_degree
        columns, column_degree = self.columns_used, self.column_degree

        log_channel = np.log(np.maximum(posterior, FLOOR))
        decisions_out = np.argmax(posterior, axis=-1)
        iterations_out = np.full(frames, max_iter)
        alive = np.arange(frames)

        # channel and first messages in the column layout
        column_shape = (frames, columns, 1, z, q)
        channel = np.ascontiguousarray(log_channel[:, self.symbol_columns].reshape(column_shape).swapaxes(3, 4))
        variable = posterior[:, self.symbol_columns].reshape(column_shape).swapaxes(3, 4)
        variable = np.broadcast_to(variable, (frames, columns, column_degree, q, z)).copy()
        decisions = np.argmax(log_channel, axis=-1)
        if totals_out is not None:
            totals_out[...] = log_channel

        for iteration in range(1, max_iter + 1):
            alive_count = variable.shape[0]
            row_shape = (alive_count, row_degree, q, rows, z)
            transform_shape = (alive_count * row_degree, q, rows * z)

            # check nodes: products in the transform domain, excluding each edge
            permuted = self._gather(variable, "to_check", alive_count)
            spectra = transform(permuted.reshape(transform_shape), np.empty(transform_shape)).reshape(row_shape)
            if len(self.row_pads):
                spectra[:, self.row_pads[:, 1], :, self.row_pads[:, 0]] = 1.0
            product = np.empty(row_shape)
            suffix = None
            for k in range(row_degree - 1, -1, -1):
                if suffix is None:
                    product[:, k] = 1.0
                    suffix = spectra[:, k].copy()
                else:
                    product[:, k] = suffix
                    suffix *= spectra[:, k]
            prefix = spectra[:, 0].copy()
            for k in range(1, row_degree):
                product[:, k] *= prefix
                if k + 1 < row_degree:
                    prefix *= spectra[:, k]
            extrinsic = transform(product.reshape(transform_shape), spectra.reshape(transform_shape))
            extrinsic /= q
            np.maximum(extrinsic, FLOOR, out=extrinsic)
            extrinsic /= letter_sum(extrinsic)[:, None]
            np.maximum(extrinsic, FLOOR, out=extrinsic)
            np.log(extrinsic, out=extrinsic)

            # variable nodes in the log domain
            logs = self._gather(extrinsic, "to_variable", alive_count)
            logs = logs.reshape(alive_count, columns, column_degree, q, z)
            if len(self.column_pads):
                logs[:, self.column_pads[:, 0], self.column_pads[:, 1]] = 0.0
            total = channel[:, :, 0] + logs[:, :, 0]
            for k in range(1, column_degree):
                total += logs[:, :, k]
            np.subtract(total[:, :, None], logs, out=logs)
            logs -= logs.max(axis=3, keepdims=True)
            np.exp(logs, out=logs)
            letters_second = logs.reshape(-1, q, z)
            letters_second /= letter_sum(letters_second)[:, None]
            variable = logs
            decisions[:, self.symbol_columns] = np.argmax(total, axis=2).reshape(alive_count, -1)

            # check sums of the decisions
            sums = field.mul[self.check_labels, decisions[:, self.check_symbols]]
            done = ~np.bitwise_xor.reduce(sums, axis=2).any(axis=(1, 2))
            if iteration == max_iter:
                done[:] = True
            if done.any():
                decisions_out[alive[done]] = decisions[done]
                iterations_out[alive[done]] = iteration
                if totals_out is not None:
                    finished = total[done].swapaxes(2, 3).reshape(int(done.sum()), -1, q)
                    totals_out[alive[done][:, None], self.symbol_columns[None, :]] = finished
                keep = ~done
                alive = alive[keep]
                if alive.size == 0:
                    break
                variable, channel, decisions = variable[keep], channel[keep], decisions[keep]
        return decisions_out, iterations_out


def codes_graph(profile):
    entries = np.array(profile.circulants, dtype=np.int64)
    rows = []
    for index, entry in enumerate(profile.circulants):
        if not rows or profile.circulants[rows[-1][0]][0] != entry[0]:
            rows.append([])
        rows[-1].append(index)
    return {
        "row": entries[:, 0],
        "column": entries[:, 1],
        "shift": entries[:, 2],
        "label": entries[:, 3],
        "rows": rows,
    }
