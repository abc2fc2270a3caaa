"""Bit-exact flooding and layered decoders with the table equations, vectorized over frames."""

from dataclasses import dataclass
from typing import NamedTuple

import numpy as np

from . import gf

FLOODING = 0
LAYERED = 1


class LayerStep(NamedTuple):
    """One layer of a layered decode as the stop rule saw it."""

    iteration: int
    layer: int  # position in the layer order
    row: int
    syndrome_zero: bool  # every check of the row sums to zero on the decisions read
    changed: int  # symbols whose written decision differs from the one read
    clean: bool
    window: int  # consecutive clean layers after this one


@dataclass
class LayerTrace:
    """Per-layer arrays of a layered decode, (F, MAX_ITER Mb) each, and the layers run (F,)."""

    rows: list
    syndrome_zero: np.ndarray
    changed: np.ndarray
    window: np.ndarray
    run: np.ndarray

    def steps(self, frame):
        mb = len(self.rows)
        return [
            LayerStep(
                iteration=i // mb + 1,
                layer=i % mb,
                row=self.rows[i % mb],
                syndrome_zero=bool(self.syndrome_zero[frame, i]),
                changed=int(self.changed[frame, i]),
                clean=bool(self.syndrome_zero[frame, i]) and self.changed[frame, i] == 0,
                window=int(self.window[frame, i]),
            )
            for i in range(int(self.run[frame]))
        ]


@dataclass
class DecodeResult:
    decisions: np.ndarray  # (F, N)
    iterations: np.ndarray  # (F,)
    syndrome_weight: np.ndarray  # (F,)
    trace: LayerTrace = None  # layered decodes only

    @property
    def converged(self):
        return self.syndrome_weight == 0

    @property
    def layers(self):
        """LayerStep lists, one per frame, of a layered decode (None under flooding).

        Iteration 1 entries compare against decisions that the model starts at
        0, where the block may hold an earlier job's. The stop rule ignores
        them, so they say nothing about the block.
        """
        if self.trace is None:
            return None
        return [self.trace.steps(f) for f in range(self.decisions.shape[0])]


class Graph:
    """Index arrays of one profile."""

    def __init__(self, profile):
        self.profile = profile
        z = profile.z
        entries = np.array(profile.circulants, dtype=np.int64).reshape(-1, 4)
        self.row, self.column, self.shift, self.label = entries.T
        self.rows = []
        for index, (row, _, _, _) in enumerate(profile.circulants):
            if not self.rows or self.rows[-1][0] != row:
                self.rows.append((row, []))
            self.rows[-1][1].append(index)
        self.columns = []
        for index in profile.col_order:
            column = profile.circulants[index][1]
            if not self.columns or self.columns[-1][0] != column:
                self.columns.append((column, []))
            self.columns[-1][1].append(index)
        # symbol of edge (c, z) seen from check r Z + z
        offsets = np.arange(z)
        self.edge_symbol = self.column[:, None] * z + (offsets[None, :] + self.shift[:, None]) % z
        self.field = gf.field(profile.m)
        self.decision_mask = (1 << profile.m) - 1

        # layered schedule: the column's other circulants a and b (-1 where
        # absent) and whether this job has written them before iteration 2
        count = len(self.row)
        self.other_a = np.full(count, -1, dtype=np.int64)
        self.other_b = np.full(count, -1, dtype=np.int64)
        for _, members in self.columns:
            for c in members:
                others = [o for o in members if o != c]
                if others:
                    self.other_a[c] = others[0]
                if len(others) > 1:
                    self.other_b[c] = others[1]
        position = {row: p for p, (row, _) in enumerate(self.rows)}
        layer_of = np.array([position[r] for r in self.row], dtype=np.int64)
        self.first_a = (self.other_a >= 0) & (layer_of[self.other_a] < layer_of)
        self.first_b = (self.other_b >= 0) & (layer_of[self.other_b] < layer_of)
        # offset in the other circulant's message of the symbol at check offset z
        self.offset_a = (offsets[None, :] + self.shift[:, None] - self.shift[self.other_a][:, None]) % z
        self.offset_b = (offsets[None, :] + self.shift[:, None] - self.shift[self.other_b][:, None]) % z

    def syndrome(self, decisions):
        """Check sums (F, Mb Z) of decisions (F, N)."""
        profile = self.profile
        frames = decisions.shape[0]
        sums = np.zeros((frames, profile.mb, profile.z), dtype=np.int64)
        mul = self.field.mul_table
        for c in range(len(self.row)):
            sums[:, self.row[c], :] ^= mul[self.label[c], decisions[:, self.edge_symbol[c]]]
        return sums.reshape(frames, -1)


def _lookup2(table, a, b):
    # flat lookup, faster than indexing with two arrays
    table = np.asarray(table)
    return table.reshape(-1).take(a * table.shape[1] + b)


def _check_row(tables, labels, messages):
    """c2v of every edge of a row from its v2c messages, in row-order list order."""
    cn_mul = np.asarray(tables.cn_mul)
    conv = np.asarray(tables.cn_conv)
    cn_inv = np.asarray(tables.cn_inv)
    d = len(labels)
    t = [cn_mul[labels[k] - 1].take(messages[k]) for k in range(d)]
    forward = [t[0]]
    for k in range(1, d):
        forward.append(_lookup2(conv, forward[k - 1], t[k]))
    backward = [None] * d
    backward[d - 1] = t[d - 1]
    for k in range(d - 2, -1, -1):
        backward[k] = _lookup2(conv, t[k], backward[k + 1])
    out = []
    for k in range(d):
        if k == 0:
            combined = backward[1]
        elif k == d - 1:
            combined = forward[d - 2]
        else:
            combined = _lookup2(conv, forward[k - 1], backward[k + 1])
        out.append(cn_inv[labels[k] - 1].take(combined))
    return out


def _check_pass(graph, tables, v2c):
    c2v = np.empty_like(v2c)
    for _, members in graph.rows:
        labels = [graph.label[c] for c in members]
        out = _check_row(tables, labels, [v2c[:, c, :] for c in members])
        for k, c in enumerate(members):
            c2v[:, c, :] = out[k]
    return c2v


def _variable_pass(graph, tables, channel, c2v):
    """New v2c messages and decisions (F, N)."""
    z = graph.profile.z
    vn_a = np.asarray(tables.vn_a)
    vn_b = np.asarray(tables.vn_b)
    vn_dec = np.asarray(tables.vn_dec)
    v2c = np.empty_like(c2v)
    decisions = np.zeros(channel.shape, dtype=np.int64)
    for column, members in graph.columns:
        x = channel[:, column * z : (column + 1) * z]
        y = [np.roll(c2v[:, c, :], graph.shift[c], axis=-1) for c in members]
        if len(members) == 2:
            out = [_lookup2(vn_a, x, y[1]), _lookup2(vn_a, x, y[0])]
        elif len(members) == 3:
            a0 = _lookup2(vn_a, x, y[0])
            a1 = _lookup2(vn_a, x, y[1])
            out = [_lookup2(vn_b, a1, y[2]), _lookup2(vn_b, a0, y[2]), _lookup2(vn_b, a0, y[1])]
        else:
            raise ValueError(f"column {column} has degree {len(members)}")
        for k, c in enumerate(members):
            v2c[:, c, :] = np.roll(out[k], -graph.shift[c], axis=-1)
        decision = _lookup2(vn_dec, out[0], y[0]) & graph.decision_mask
        decisions[:, column * z : (column + 1) * z] = decision
    return v2c, decisions


def decode(profile, phase_tables, channel, max_iter, graph=None):
    """Decode channel indices (F, N) with MAX_ITER iterations, in the profile's schedule."""
    graph = graph or Graph(profile)
    channel = np.atleast_2d(np.asarray(channel, dtype=np.int64))
    if getattr(profile, "schedule", FLOODING) == LAYERED:
        return _decode_layered(graph, phase_tables, channel, max_iter)
    frames = channel.shape[0]
    decisions_out = np.zeros(channel.shape, dtype=np.int64)
    iterations_out = np.zeros(frames, dtype=np.int64)
    weight_out = np.zeros(frames, dtype=np.int64)

    alive = np.arange(frames)
    first = phase_tables[profile.phase_of(1)]
    v2c = np.asarray(first.ch2msg)[channel[:, graph.edge_symbol]]
    decisions = None
    for iteration in range(1, max_iter + 1):
        tables = phase_tables[profile.phase_of(iteration)]
        c2v = _check_pass(graph, tables, v2c)

        # early stop on the decisions of the previous variable-node pass
        if iteration >= 2:
            stopped = ~graph.syndrome(decisions).any(axis=1)
            if stopped.any():
                done = alive[stopped]
                decisions_out[done] = decisions[stopped]
                iterations_out[done] = iteration
                keep = ~stopped
                alive = alive[keep]
                channel, c2v, decisions = channel[keep], c2v[keep], decisions[keep]
                if alive.size == 0:
                    break

        v2c, decisions = _variable_pass(graph, tables, channel, c2v)

    # final check after the last allowed iteration
    if alive.size:
        decisions_out[alive] = decisions
        iterations_out[alive] = max_iter
        weight_out[alive] = (graph.syndrome(decisions) != 0).sum(axis=1)
    return DecodeResult(decisions_out, iterations_out, weight_out)


def _decode_layered(graph, phase_tables, channel, max_iter):
    profile = graph.profile
    frames = channel.shape[0]
    mb = len(graph.rows)
    decisions_out = np.zeros(channel.shape, dtype=np.int64)
    iterations_out = np.zeros(frames, dtype=np.int64)
    weight_out = np.zeros(frames, dtype=np.int64)
    steps = max_iter * mb
    trace = LayerTrace(
        rows=[row for row, _ in graph.rows],
        syndrome_zero=np.zeros((frames, steps), dtype=bool),
        changed=np.zeros((frames, steps), dtype=np.int64),
        window=np.zeros((frames, steps), dtype=np.int64),
        run=np.zeros(frames, dtype=np.int64),
    )
    mul = graph.field.mul_table

    # Messages are read only once this job has written them, and the first
    # decisions only feed iteration 1's layer checks, which the stop rule ignores.
    alive = np.arange(frames)
    messages = np.zeros((frames, len(graph.row), profile.z), dtype=np.int64)
    decisions = np.zeros(channel.shape, dtype=np.int64)
    window = np.zeros(frames, dtype=np.int64)
    for iteration in range(1, max_iter + 1):
        tables = phase_tables[profile.phase_of(iteration)]
        ch2msg = np.asarray(tables.ch2msg)
        vn_a = np.asarray(tables.vn_a)
        vn_b = np.asarray(tables.vn_b)
        vn_dec = np.asarray(tables.vn_dec)
        for layer, (_, members) in enumerate(graph.rows):
            step = (iteration - 1) * mb + layer
            symbols = [graph.edge_symbol[c] for c in members]
            read = [decisions[:, v] for v in symbols]

            # layer syndrome on the decisions read
            sums = np.zeros((alive.size, profile.z), dtype=np.int64)
            for k, c in enumerate(members):
                sums ^= mul[graph.label[c], read[k]]
            syndrome_zero = ~sums.any(axis=1)

            # v2c from the channel and the other edges of each symbol
            v2c = []
            for k, c in enumerate(members):
                x = channel[:, symbols[k]]
                a, b = graph.other_a[c], graph.other_b[c]
                has_a = a >= 0 and (iteration > 1 or graph.first_a[c])
                has_b = b >= 0 and (iteration > 1 or graph.first_b[c])
                y_a = messages[:, a, graph.offset_a[c]] if has_a else None
                y_b = messages[:, b, graph.offset_b[c]] if has_b else None
                if has_a and has_b:
                    v2c.append(_lookup2(vn_b, _lookup2(vn_a, x, y_a), y_b))
                elif has_a:
                    v2c.append(_lookup2(vn_a, x, y_a))
                elif has_b:
                    v2c.append(_lookup2(vn_a, x, y_b))
                else:
                    v2c.append(ch2msg.take(x))

            c2v = _check_row(tables, [graph.label[c] for c in members], v2c)

            # write back messages and decisions
            changed = np.zeros(alive.size, dtype=np.int64)
            for k, c in enumerate(members):
                messages[:, c, :] = c2v[k]
                new = _lookup2(vn_dec, v2c[k], c2v[k]) & graph.decision_mask
                changed += (new != read[k]).sum(axis=1)
                decisions[:, symbols[k]] = new

            clean = syndrome_zero & (changed == 0)
            if iteration >= 2:
                window = np.where(clean, window + 1, 0)
            trace.syndrome_zero[alive, step] = syndrome_zero
            trace.changed[alive, step] = changed
            trace.window[alive, step] = window
            trace.run[alive] = step + 1

            stopped = window >= mb
            if stopped.any():
                done = alive[stopped]
                decisions_out[done] = decisions[stopped]
                iterations_out[done] = iteration
                keep = ~stopped
                alive = alive[keep]
                channel, messages = channel[keep], messages[keep]
                decisions, window = decisions[keep], window[keep]
                if alive.size == 0:
                    return DecodeResult(decisions_out, iterations_out, weight_out, trace)

    # final check after the last layer of the last allowed iteration
    decisions_out[alive] = decisions
    iterations_out[alive] = max_iter
    weight_out[alive] = (graph.syndrome(decisions) != 0).sum(axis=1)
    return DecodeResult(decisions_out, iterations_out, weight_out, trace)
