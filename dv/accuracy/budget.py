"""Loss budget of one iteration and a Monte Carlo check of density evolution: python3 -m accuracy.budget (from dv/)."""

import argparse
import sys

import numpy as np

from klmodel import decoder, frontend, image

from tabdesign import channel, codes, density, gf, ib
from tabdesign.build_cases import CASES_DIR, file_name


def tables_dict(phase):
    return {name: np.asarray(getattr(phase, name)) for name in density.Mixtures(2, 2).joint}


def channel_joints(profile, fe_tables, sigma):
    tables = {f"t{k}": np.asarray(getattr(fe_tables, f"t{k}")) for k in range(1, profile.m)}
    fe = channel.Frontend(profile.m, tables, None, None)
    joint = fe.joint_at(sigma)
    return [fe.erasure_joint() if profile.puncture_mask >> j & 1 else joint for j in range(profile.nb)], joint


class Exact:
    """I(X; inputs) of the exact node operation, by sampling the inputs given the symbols."""

    def __init__(self, field, samples, seed):
        self.field = field
        self.samples = samples
        self.rng = np.random.default_rng(seed)
        q = field.q
        self.hadamard = np.array([[(-1) ** bin(a & b).count("1") for b in range(q)] for a in range(q)], dtype=float)

    def _letters(self, joint, symbols):
        # letter drawn from p(y | x) for every sampled symbol
        conditional = joint / np.maximum(joint.sum(axis=1, keepdims=True), ib.TINY)
        cumulative = np.cumsum(conditional[symbols], axis=1)
        draw = self.rng.random((len(symbols), 1))
        letters = np.minimum((cumulative < draw).sum(axis=1), joint.shape[1] - 1)
        posterior = joint[:, letters].T
        return posterior / np.maximum(posterior.sum(axis=1, keepdims=True), ib.TINY)

    def check(self, joints):
        """I(x_1 + ... + x_n; y_1 ... y_n) for independent inputs."""
        q = self.field.q
        symbols = self.rng.integers(0, q, size=(len(joints), self.samples))
        spectrum = np.ones((self.samples, q))
        for joint, x in zip(joints, symbols):
            spectrum *= self._letters(joint, x) @ self.hadamard
        posterior = np.maximum(spectrum @ self.hadamard / q, ib.TINY)
        total = np.bitwise_xor.reduce(symbols, axis=0)
        return self._information(posterior, total)

    def variable(self, joints):
        """I(x; y_1 ... y_n) for inputs that observe the same symbol."""
        x = self.rng.integers(0, self.field.q, size=self.samples)
        log_posterior = np.zeros((self.samples, self.field.q))
        for joint in joints:
            log_posterior += np.log(np.maximum(self._letters(joint, x), ib.TINY))
        posterior = np.exp(log_posterior - log_posterior.max(axis=1, keepdims=True))
        return self._information(posterior, x)

    def _information(self, posterior, truth):
        posterior = posterior / posterior.sum(axis=1, keepdims=True)
        return self.field.m + float(np.mean(np.log2(np.maximum(posterior[np.arange(len(truth)), truth], ib.TINY))))


def sample_joint(m, sigma):
    """p(x, sample codes) of one symbol."""
    likelihood = channel.sample_likelihood(sigma)
    joint = np.ones((1 << m, 1))
    for b in range(m):
        bit = (np.arange(1 << m) >> b) & 1
        joint = (joint[:, :, None] * likelihood[bit][:, None, :]).reshape(1 << m, -1)
    return joint / joint.sum()


def mi(joint):
    return ib.mutual_information(joint)


def budget(profile, tables, channel_list, messages, state, exact):
    """Mutual information after every lookup of one iteration, on the first check and column of largest degree."""
    field = gf.field(profile.m)
    graph = density.Graph(profile)
    rows = []
    if state is None:
        state = density.channel_messages(graph, tables, channel_list, messages)
        column = graph.columns_of[0]
        rows.append(("CH2MSG", mi(channel_list[column]), mi(state[0])))

    row = max(graph.rows, key=len)
    d = len(row)
    labels = [graph.labels[e] for e in row]
    scaled = [density.scale(field, labels[k], state[e]) for k, e in enumerate(row)]
    products = [density.push(j, tables["cn_mul"][labels[k] - 1], messages) for k, j in enumerate(scaled)]
    rows.append(("CN_MUL", np.mean([mi(j) for j in scaled]), np.mean([mi(j) for j in products])))

    def conv(first, second, name):
        joint = density.conv_joint(field, first, second)
        out = density.push(joint, tables["cn_conv"], messages)
        rows.append((name, mi(joint), mi(out)))
        return out

    forward = [products[0]]
    for k in range(1, d - 1):
        forward.append(conv(forward[-1], products[k], f"CN_CONV forward {k}"))
    backward = [None] * d
    backward[d - 1] = products[d - 1]
    for k in range(d - 2, 0, -1):
        backward[k] = conv(products[k], backward[k + 1], f"CN_CONV backward {k}")
    combined = [backward[1]]
    for k in range(1, d - 1):
        combined.append(conv(forward[k - 1], backward[k + 1], f"CN_CONV combine {k}"))
    combined.append(forward[d - 2])
    c2v = [density.push(combined[k][field.mul[labels[k]]], tables["cn_inv"][labels[k] - 1], messages) for k in range(d)]
    rows.append(("CN_INV", np.mean([mi(j) for j in combined]), np.mean([mi(j) for j in c2v])))

    others = [[products[j] for j in range(d) if j != k] for k in range(d)]
    before = [[scaled[j] for j in range(d) if j != k] for k in range(d)]
    rows.append(("check node, exact on CN_MUL outputs", np.mean([exact.check(o) for o in others]), np.mean([mi(j) for j in c2v])))
    rows.append(("check node, exact on its inputs", np.mean([exact.check(o) for o in before]), np.mean([mi(j) for j in c2v])))

    full_c2v = density.check_pass(field, graph, tables, state, messages)
    column, edges = max(graph.columns, key=lambda c: len(c[1]))
    ch = channel_list[column]
    y = [full_c2v[e] for e in edges]

    def node(name, first, second):
        joint = density.equal_joint(first, second)
        out = density.push(joint, tables[name], messages)
        rows.append((name.upper(), mi(joint), mi(out)))
        return out

    if len(edges) == 2:
        out = [node("vn_a", ch, y[1]), node("vn_a", ch, y[0])]
        exact_out = [exact.variable([ch, y[1]]), exact.variable([ch, y[0]])]
    else:
        a0 = node("vn_a", ch, y[0])
        a1 = node("vn_a", ch, y[1])
        out = [node("vn_b", a1, y[2]), node("vn_b", a0, y[2]), node("vn_b", a0, y[1])]
        exact_out = [exact.variable([ch, y[1], y[2]]), exact.variable([ch, y[0], y[2]]), exact.variable([ch, y[0], y[1]])]
    rows.append(("variable node, exact on its inputs", np.mean(exact_out), np.mean([mi(j) for j in out])))
    decision = density.equal_joint(out[0], y[0])
    correct = decision[tables["vn_dec"].reshape(-1), np.arange(decision.shape[1])].sum()
    rows.append(("VN_DEC symbol error, MAP on exact posterior / table", None, None, 1 - exact_map(exact, [ch] + y), 1 - correct))
    return rows


def exact_map(exact, joints):
    x = exact.rng.integers(0, exact.field.q, size=exact.samples)
    log_posterior = np.zeros((exact.samples, exact.field.q))
    for joint in joints:
        log_posterior += np.log(np.maximum(exact._letters(joint, x), ib.TINY))
    return float(np.mean(np.argmax(log_posterior, axis=1) == x))


def monte_carlo(profile, phases, fe_tables, messages, sigma, iterations, frames, seed):
    """Per-circulant joints of (symbol, v2c letter) and (symbol, c2v letter) of the model, iteration by iteration."""
    rng = np.random.default_rng(seed)
    graph = decoder.Graph(profile)
    q = 1 << profile.m
    information = rng.integers(0, q, size=(frames, profile.k))
    codewords = codes.encode(profile, information)
    samples, _ = channel.symbol_samples(codewords, profile.m, sigma, rng)
    indices = frontend.channel_indices(samples, fe_tables, profile.m)
    truth = codewords[:, graph.edge_symbol]
    v2c = np.asarray(phases[profile.phase_of(1)].ch2msg)[indices[:, graph.edge_symbol]]
    count = len(graph.row)

    def joints(letters):
        result = np.zeros((count, q, messages))
        for c in range(count):
            np.add.at(result[c], (truth[:, c].reshape(-1), letters[:, c].reshape(-1)), 1.0)
        return result / result.sum(axis=(1, 2), keepdims=True)

    trace = []
    for iteration in range(1, iterations + 1):
        tables = phases[profile.phase_of(iteration)]
        entering = joints(v2c)
        c2v = decoder._check_pass(graph, tables, v2c)
        trace.append((entering, joints(c2v)))
        v2c, _ = decoder._variable_pass(graph, tables, indices, c2v)
    return trace


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("profile")
    parser.add_argument("msg_w", type=int)
    parser.add_argument("ebn0", type=float)
    parser.add_argument("--iterations", type=int, nargs="+", default=[1, 2, 5])
    parser.add_argument("--frames", type=int, default=400)
    parser.add_argument("--samples", type=int, default=200000)
    parser.add_argument("--image", help="profile image, default the one in dv/tests/cases")
    args = parser.parse_args(argv)

    path = args.image or (CASES_DIR / file_name(args.profile, args.msg_w))
    profile, phases, fe_tables = image.read_profile_image(open(path, "rb").read(), args.msg_w)
    messages = 1 << args.msg_w
    sigma = channel.noise_sigma(args.ebn0, profile.k / profile.n)
    channel_list, joint = channel_joints(profile, fe_tables, sigma)
    field = gf.field(profile.m)
    graph = density.Graph(profile)
    exact = Exact(field, args.samples, seed=1)
    print(f"{args.profile} MSG_W={args.msg_w} at {args.ebn0} dB: I(X; 4-bit samples) {mi(sample_joint(profile.m, sigma)):.4f}, I(X; channel index) {mi(joint):.4f}")

    state = None
    de = []
    for iteration in range(1, max(args.iterations) + 1):
        tables = tables_dict(phases[profile.phase_of(iteration)])
        if iteration in args.iterations:
            print(f"iteration {iteration}: lookup, I before (exact operation), I after (table), bit")
            for entry in budget(profile, tables, channel_list, messages, state, exact):
                if entry[1] is None:
                    print(f"  {entry[0]:<52} {entry[3]:.4f} {entry[4]:.4f}")
                else:
                    print(f"  {entry[0]:<52} {entry[1]:.4f} {entry[2]:.4f}  loss {entry[1] - entry[2]:+.4f}")
        if state is None:
            state = density.channel_messages(graph, tables, channel_list, messages)
        entering = state
        step = density.iterate(field, graph, tables, state, channel_list, messages)
        de.append((entering, step.c2v))
        state = step.v2c

    print(f"density evolution against the model, {args.frames} frames: mean I over circulants (DE / Monte Carlo), largest total variation of p(x, letter)")
    trace = monte_carlo(profile, phases, fe_tables, messages, sigma, max(args.iterations), args.frames, seed=7)
    for iteration in range(1, max(args.iterations) + 1):
        line = [f"  iteration {iteration:2d}"]
        for kind, (de_joints, mc_joints) in zip(("v2c", "c2v"), zip(de[iteration - 1], trace[iteration - 1])):
            de_mi = np.mean([mi(j) for j in de_joints])
            mc_mi = np.mean([mi(j) for j in mc_joints])
            tv = max(0.5 * np.abs(d / d.sum() - m).sum() for d, m in zip(de_joints, mc_joints))
            line.append(f"{kind} {de_mi:.4f} / {mc_mi:.4f} (TV {tv:.3f})")
        print("  ".join(line), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
