"""Bit-exact flooding decoder with the table equations, vectorized over frames."""

from dataclasses import dataclass

import numpy as np

from . import gf


@dataclass
class DecodeResult:
    decisions: np.ndarray  # (F, N)
    iterations: np.ndarray  # (F,)
    syndrome_weight: np.ndarray  # (F,)

    @property
    def converged(self):
        return self.syndrome_weight == 0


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


def _check_pass(graph, tables, v2c):
    cn_mul = np.asarray(tables.cn_mul)
    conv = np.asarray(tables.cn_conv)
    cn_inv = np.asarray(tables.cn_inv)
    c2v = np.empty_like(v2c)
    for _, members in graph.rows:
        d = len(members)
        t = [cn_mul[graph.label[c] - 1].take(v2c[:, c, :]) for c in members]
        forward = [t[0]]
        for k in range(1, d):
            forward.append(_lookup2(conv, forward[k - 1], t[k]))
        backward = [None] * d
        backward[d - 1] = t[d - 1]
        for k in range(d - 2, -1, -1):
            backward[k] = _lookup2(conv, t[k], backward[k + 1])
        for k, c in enumerate(members):
            if k == 0:
                combined = backward[1]
            elif k == d - 1:
                combined = forward[d - 2]
            else:
                combined = _lookup2(conv, forward[k - 1], backward[k + 1])
            c2v[:, c, :] = cn_inv[graph.label[c] - 1].take(combined)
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
    """Decode channel indices (F, N) with MAX_ITER iterations."""
    graph = graph or Graph(profile)
    channel = np.atleast_2d(np.asarray(channel, dtype=np.int64))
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
