"""Discrete density evolution over a protograph with shared lookup tables."""

import numpy as np

from . import ib
from .channel import CHANNEL_INDICES



def label_rows(gf_m_max):
    """Label rows of CN_MUL and CN_INV; label h uses row h - 1."""
    return (1 << gf_m_max) - 1


class Graph:
    """Row and column structure of a profile as lists of circulant numbers."""

    def __init__(self, profile):
        self.profile = profile
        self.labels = [entry[3] for entry in profile.circulants]
        self.columns_of = [entry[1] for entry in profile.circulants]
        self.rows = []
        for index, entry in enumerate(profile.circulants):
            if not self.rows or profile.circulants[self.rows[-1][0]][0] != entry[0]:
                self.rows.append([])
            self.rows[-1].append(index)
        self.columns = []
        for index in profile.col_order:
            column = profile.circulants[index][1]
            if not self.columns or self.columns[-1][0] != column:
                self.columns.append((column, []))
            self.columns[-1][1].append(index)

        # other circulants of each circulant's column, a before b in column order
        self.others = [None] * len(self.labels)
        for _, edges in self.columns:
            for e in edges:
                self.others[e] = [other for other in edges if other != e]


# joint distributions of table inputs
def push(joint, table, outputs):
    """p(x, T[input]) from p(x, input)."""
    table = np.asarray(table).reshape(-1)
    result = np.empty((joint.shape[0], outputs))
    for x in range(joint.shape[0]):
        result[x] = np.bincount(table, weights=joint[x], minlength=outputs)

    # Symbols are uniform on every edge. Rounding errors in that marginal grow
    # by about q per iteration through the equality joints, so we pin it here.
    marginal = result.sum(axis=1, keepdims=True)
    return result * np.where(marginal > 0, 1.0 / (joint.shape[0] * np.maximum(marginal, ib.TINY)), 0.0)


def scale(field, label, joint):
    """Joint of label times x: row x' holds p(x = x' / label, t)."""
    return joint[field.mul[field.inv[label]]]


def conv_joint(field, first, second):
    """p(x1 + x2, a, b) flattened to (q, A * B)."""
    joint = np.einsum("ia,xib->xab", first, second[field.xor], optimize=True)
    return joint.reshape(field.q, -1)


def equal_joint(first, second):
    """p(x, a, b) when a and b observe the same symbol, flattened to (q, A * B)."""
    q = first.shape[0]
    return (q * first[:, :, None] * second[:, None, :]).reshape(q, -1)


class Mixtures:
    """Table input joints summed over their uses. inner_weight weighs the VN_A uses inside degree-3 columns."""

    def __init__(self, q, messages, inner_weight=1.0, rows=15):
        self.q = q
        self.messages = messages
        self.inner_weight = inner_weight
        sizes = {
            "cn_mul": rows * messages,
            "cn_conv": messages * messages,
            "cn_inv": rows * messages,
            "ch2msg": CHANNEL_INDICES,
            "vn_a": CHANNEL_INDICES * messages,
            "vn_b": messages * messages,
            "vn_dec": messages * messages,
        }
        self.joint = {name: np.zeros((q, size)) for name, size in sizes.items()}
        self.column_weight = {}

    def add(self, name, joint, weight=1.0):
        self.joint[name] += weight * joint

    def add_labelled(self, name, joint, label, weight=1.0):
        m = self.messages
        self.joint[name][:, (label - 1) * m : label * m] += weight * joint


class Step:
    """Outcome of one iteration of density evolution.

    state is what the next iteration starts from: the variable-to-check joints
    under flooding, the stored check-to-variable joints under the layered
    schedule.
    """

    def __init__(self, v2c, c2v, decision_error, information, state=None):
        self.v2c = v2c
        self.c2v = c2v
        self.decision_error = decision_error
        self.information = information
        self.state = v2c if state is None else state


def check_row(field, graph, tables, row, v2c, messages, mixtures=None):
    """Check-to-variable joints of the circulants of one row, in row-order list order."""
    d = len(row)
    labels = [graph.labels[e] for e in row]
    products = []
    for k, e in enumerate(row):
        joint = scale(field, labels[k], v2c[e])
        if mixtures is not None:
            mixtures.add_labelled("cn_mul", joint, labels[k])
        products.append(push(joint, tables["cn_mul"][labels[k] - 1], messages))

    def conv(first, second):
        joint = conv_joint(field, first, second)
        if mixtures is not None:
            mixtures.add("cn_conv", joint)
        return push(joint, tables["cn_conv"], messages)

    forward = [products[0]]
    for k in range(1, d - 1):
        forward.append(conv(forward[-1], products[k]))
    backward = [None] * d
    backward[d - 1] = products[d - 1]
    for k in range(d - 2, 0, -1):
        backward[k] = conv(products[k], backward[k + 1])
    combined = [backward[1]]
    for k in range(1, d - 1):
        combined.append(conv(forward[k - 1], backward[k + 1]))
    combined.append(forward[d - 2])

    out = []
    for k, e in enumerate(row):
        joint = combined[k][field.mul[labels[k]]]
        if mixtures is not None:
            mixtures.add_labelled("cn_inv", joint, labels[k], mixtures.column_weight.get(graph.columns_of[e], 1.0))
        out.append(push(joint, tables["cn_inv"][labels[k] - 1], messages))
    return out


def check_pass(field, graph, tables, v2c, messages, mixtures=None):
    """Check-to-variable joints of every circulant from variable-to-check joints."""
    c2v = [None] * len(v2c)
    for row in graph.rows:
        for e, joint in zip(row, check_row(field, graph, tables, row, v2c, messages, mixtures)):
            c2v[e] = joint
    return c2v


def variable_pass(field, graph, tables, c2v, channel, messages, mixtures=None):
    """Variable-to-check joints and the decision error of every column."""
    v2c = [None] * len(c2v)
    errors = []

    def node(name, first, second, inner=False):
        joint = equal_joint(first, second)
        if mixtures is not None:
            mixtures.add(name, joint, (mixtures.inner_weight if inner else 1.0) * weight)
        return push(joint, tables[name], messages)

    for column, edges in graph.columns:
        ch = channel[column]
        weight = 1.0 if mixtures is None else mixtures.column_weight.get(column, 1.0)
        y = [c2v[e] for e in edges]
        if len(edges) == 2:
            out = [node("vn_a", ch, y[1]), node("vn_a", ch, y[0])]
        else:
            a0 = node("vn_a", ch, y[0], inner=True)
            a1 = node("vn_a", ch, y[1], inner=True)
            out = [node("vn_b", a1, y[2]), node("vn_b", a0, y[2]), node("vn_b", a0, y[1])]
        for e, joint in zip(edges, out):
            v2c[e] = joint

        decision = equal_joint(out[0], y[0])
        if mixtures is not None:
            mixtures.add("vn_dec", decision, weight)
        correct = decision[tables["vn_dec"].reshape(-1), np.arange(decision.shape[1])].sum()
        errors.append(1.0 - correct)
    return v2c, float(np.mean(errors))


def channel_messages(graph, tables, channel, messages, mixtures=None):
    v2c = []
    for e in range(len(graph.labels)):
        joint = channel[graph.columns_of[e]]
        if mixtures is not None:
            mixtures.add("ch2msg", joint)
        v2c.append(push(joint, tables["ch2msg"], messages))
    return v2c


def iterate(field, graph, tables, v2c, channel, messages, mixtures=None):
    c2v = check_pass(field, graph, tables, v2c, messages, mixtures)
    v2c, error = variable_pass(field, graph, tables, c2v, channel, messages, mixtures)
    information = float(np.mean([ib.mutual_information(j) for j in c2v]))
    return Step(v2c, c2v, error, information)


def layered_iterate(field, graph, tables, c2v, channel, messages, mixtures=None):
    """One layered iteration, the rows as layers in row-order list order.

    c2v holds the stored check-to-variable joint of every circulant, None for
    one that the job has not written yet (an unavailable edge of iteration 1).
    """
    c2v = list(c2v)
    last_error = {}

    def node(name, first, second, weight):
        joint = equal_joint(first, second)
        if mixtures is not None:
            mixtures.add(name, joint, weight)
        return push(joint, tables[name], messages)

    for row in graph.rows:
        v2c = {}
        for e in row:
            column = graph.columns_of[e]
            ch = channel[column]
            weight = 1.0 if mixtures is None else mixtures.column_weight.get(column, 1.0)
            available = [c2v[other] for other in graph.others[e] if c2v[other] is not None]
            if not available:
                if mixtures is not None:
                    mixtures.add("ch2msg", ch)
                v2c[e] = push(ch, tables["ch2msg"], messages)
            elif len(available) == 1:
                v2c[e] = node("vn_a", ch, available[0], weight)
            else:
                inner = mixtures.inner_weight if mixtures is not None else 1.0
                first = node("vn_a", ch, available[0], inner * weight)
                v2c[e] = node("vn_b", first, available[1], weight)

        for e, joint in zip(row, check_row(field, graph, tables, row, v2c, messages, mixtures)):
            c2v[e] = joint
            column = graph.columns_of[e]
            decision = equal_joint(v2c[e], joint)
            if mixtures is not None:
                mixtures.add("vn_dec", decision, mixtures.column_weight.get(column, 1.0))
            correct = decision[tables["vn_dec"].reshape(-1), np.arange(decision.shape[1])].sum()
            last_error[column] = 1.0 - correct

    information = float(np.mean([ib.mutual_information(j) for j in c2v]))
    return Step(None, c2v, float(np.mean(list(last_error.values()))), information, state=c2v)
