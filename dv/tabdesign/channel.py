"""BPSK over AWGN, the 4-bit sample quantizer and the frontend channel tables."""

import math

import numpy as np

from . import ib

SAMPLE_LEVELS = 16
CHANNEL_INDICES = 64

# Sample code of a received value r: clip(floor(r / QUANT_STEP) + 8, 0, 15).
# Bit 0 is sent as +1 and bit 1 as -1, so codes 8 to 15 lean to bit 0.
QUANT_STEP = 0.25

ERASURE_INDEX = 0
KNOWN_ZERO_INDEX = 63


def noise_sigma(ebn0_db, rate):
    """Noise standard deviation per real sample for unit-energy BPSK."""
    return math.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0)))


def modulate(bits):
    return 1.0 - 2.0 * np.asarray(bits, dtype=float)


def quantize(received):
    codes = np.floor(np.asarray(received) / QUANT_STEP) + 8
    return np.clip(codes, 0, SAMPLE_LEVELS - 1).astype(np.int64)


def symbol_samples(symbols, m, sigma, rng):
    """Quantized samples (..., m) of GF(2^m) symbols, sample b carrying bit b."""
    symbols = np.asarray(symbols)
    bits = (symbols[..., None] >> np.arange(m)) & 1
    received = modulate(bits) + sigma * rng.standard_normal(bits.shape)
    return quantize(received), received


def sample_likelihood(sigma):
    """p(code | bit) as an array (2, 16)."""
    edges = (np.arange(1, SAMPLE_LEVELS) - 8) * QUANT_STEP
    rows = []
    for mean in (1.0, -1.0):
        cdf = np.array([0.5 * math.erfc(-(e - mean) / (sigma * math.sqrt(2))) for e in edges])
        cdf = np.concatenate([[0.0], cdf, [1.0]])
        rows.append(np.diff(cdf))
    return np.array(rows)


def quantized_posterior(samples, m, sigma):
    """Exact p(c | sample codes) from the quantizer cells, shape (..., 2^m)."""
    q = 1 << m
    bits = (np.arange(q)[:, None] >> np.arange(m)) & 1
    log_likelihood = np.log(np.maximum(sample_likelihood(sigma), 1e-300))
    samples = np.asarray(samples)
    metric = np.zeros(samples.shape[:-1] + (q,))
    for b in range(m):
        metric += np.moveaxis(log_likelihood[:, samples[..., b]][bits[:, b]], 0, -1)
    metric -= metric.max(axis=-1, keepdims=True)
    posterior = np.exp(metric)
    return posterior / posterior.sum(axis=-1, keepdims=True)


def symbol_posterior(received, m, sigma):
    """Exact p(c | r) of unquantized samples (..., m), shape (..., 2^m)."""
    q = 1 << m
    bits = (np.arange(q)[:, None] >> np.arange(m)) & 1
    # log p(r | c) up to a constant: sum_b r_b x_b / sigma^2
    signs = 1.0 - 2.0 * bits
    metric = np.asarray(received) @ signs.T / sigma**2
    metric -= metric.max(axis=-1, keepdims=True)
    posterior = np.exp(metric)
    return posterior / posterior.sum(axis=-1, keepdims=True)


class Frontend:
    """Channel tables of one field and their channel-index alphabet."""

    def __init__(self, m, tables, centroids, channel_joint):
        self.m = m
        self.tables = tables
        self.centroids = centroids
        self.channel_joint = channel_joint

    def channel_index(self, samples):
        index = self.tables["t1"][samples[..., 0], samples[..., 1]]
        for k in range(2, self.m):
            index = self.tables[f"t{k}"][index, samples[..., k]]
        return index

    def joint_at(self, sigma):
        """p(x, channel index) of these tables at another noise level."""
        likelihood = sample_likelihood(sigma)
        codes = np.arange(SAMPLE_LEVELS)
        if self.m <= 4:
            # Every sample word, as the committed images were designed. The
            # stagewise sum below agrees to rounding and avoids 16^6 words at GF(64).
            q = 1 << self.m
            joint = np.zeros((q, CHANNEL_INDICES))
            grids = np.stack(np.meshgrid(*[codes] * self.m, indexing="ij"), axis=-1).reshape(-1, self.m)
            index = self.channel_index(grids)
            for x in range(q):
                bits = (x >> np.arange(self.m)) & 1
                weight = np.prod(likelihood[bits[None, :], grids], axis=1)
                joint[x] = np.bincount(index, weights=weight / q, minlength=CHANNEL_INDICES)
            return joint
        t1 = self.tables["t1"]
        joint = np.zeros((4, CHANNEL_INDICES))
        for x in range(4):
            weight = np.outer(likelihood[x & 1], likelihood[x >> 1]) / 4
            joint[x] = np.bincount(t1.reshape(-1), weights=weight.reshape(-1), minlength=CHANNEL_INDICES)
        for k in range(2, self.m):
            table = self.tables[f"t{k}"].reshape(-1)
            stage = np.zeros((2 * joint.shape[0], CHANNEL_INDICES))
            for bit in (0, 1):
                weight = 0.5 * joint[:, :, None] * likelihood[bit][None, None, codes]
                for x in range(joint.shape[0]):
                    stage[x + bit * joint.shape[0]] = np.bincount(table, weights=weight[x].reshape(-1), minlength=CHANNEL_INDICES)
            joint = stage
        return joint

    def erasure_joint(self):
        q = 1 << self.m
        joint = np.zeros((q, CHANNEL_INDICES))
        joint[:, ERASURE_INDEX] = 1.0 / q
        return joint


def _stage_joint(previous, likelihood):
    """p(x', (index, s)) for x' = x + bit * 2^b from p(x, index) and p(s | bit)."""
    q_in, indices = previous.shape
    joint = np.zeros((2 * q_in, indices, SAMPLE_LEVELS))
    for value in (0, 1):
        joint[value * q_in : (value + 1) * q_in] = (
            0.5 * previous[:, :, None] * likelihood[value][None, None, :]
        )
    return joint.reshape(2 * q_in, indices * SAMPLE_LEVELS)


def _stage_meaning(previous_centroids, likelihood):
    """p(x' | index, s) of every stage input, used for inputs with no mass."""
    indices, q_in = previous_centroids.shape
    meaning = np.zeros((indices, SAMPLE_LEVELS, 2 * q_in))
    for value in (0, 1):
        meaning[:, :, value * q_in : (value + 1) * q_in] = (
            previous_centroids[:, None, :] * likelihood[value][None, :, None]
        )
    meaning = meaning.reshape(indices * SAMPLE_LEVELS, 2 * q_in)
    return meaning / meaning.sum(axis=1, keepdims=True)


def _table(clustering, meaning):
    assignment = clustering.assignment.copy()
    dead = assignment < 0
    if dead.any():
        assignment[dead] = ib.nearest(meaning[dead], clustering.centroids)
    return assignment


def _combined(centroids):
    product = centroids[:, None, :] * centroids[None, :, :]
    return product / np.maximum(product.sum(axis=-1, keepdims=True), ib.TINY)


def design_frontend(m, sigma, harq_weight=0.2, seed=1):
    """IB design of T1 to T(m - 1) and COMB for one field at one noise level.

    The last stage maps onto the channel alphabet, which holds the erasure
    (uniform) and known-zero (symbol 0) indices and 62 clusters designed on a
    mix of single and combined transmissions, so COMB keeps some of the
    combining gain.
    """
    q = 1 << m
    likelihood = sample_likelihood(sigma)

    # first bit pair and intermediate stages
    pair = np.zeros((4, SAMPLE_LEVELS, SAMPLE_LEVELS))
    for b0 in (0, 1):
        for b1 in (0, 1):
            pair[b0 + 2 * b1] = 0.25 * np.outer(likelihood[b0], likelihood[b1])
    stage_joint = pair.reshape(4, SAMPLE_LEVELS * SAMPLE_LEVELS)
    stage_meaning = stage_joint.T / stage_joint.sum(axis=0)[:, None]

    tables = {"t1": np.zeros((SAMPLE_LEVELS, SAMPLE_LEVELS), dtype=np.int64)}
    for k in range(2, max(m, 4)):
        tables[f"t{k}"] = np.zeros((CHANNEL_INDICES, SAMPLE_LEVELS), dtype=np.int64)
    names = [f"t{k}" for k in range(1, m)]
    for name in names[:-1]:
        result = ib.cluster(stage_joint, CHANNEL_INDICES, seed=seed, restarts=4)
        table = _table(result, stage_meaning)
        tables[name][...] = table.reshape(tables[name].shape)
        stage_out = np.zeros((stage_joint.shape[0], CHANNEL_INDICES))
        for x in range(stage_joint.shape[0]):
            stage_out[x] = np.bincount(table, weights=stage_joint[x], minlength=CHANNEL_INDICES)
        centroids = result.centroids
        stage_joint = _stage_joint(stage_out, likelihood)
        stage_meaning = _stage_meaning(centroids, likelihood)

    # channel alphabet
    fixed = np.zeros((2, q))
    fixed[0] = 1.0 / q
    fixed[1, 0] = 1.0
    free = CHANNEL_INDICES - 2
    result = ib.cluster(stage_joint, CHANNEL_INDICES, seed=seed, restarts=4, fixed=fixed)
    if harq_weight > 0:
        # widen the alphabet towards combined transmissions
        for _ in range(3):
            table = _table(result, stage_meaning)
            single = np.zeros((q, CHANNEL_INDICES))
            for x in range(q):
                single[x] = np.bincount(table, weights=stage_joint[x], minlength=CHANNEL_INDICES)
            pair = q * single[:, :, None] * single[:, None, :]
            pair = pair.reshape(q, -1)
            mixed = np.concatenate(
                [(1 - harq_weight) * stage_joint, harq_weight * pair / pair.sum()], axis=1
            )
            init = np.concatenate([result.assignment[: stage_joint.shape[1]], np.full(pair.shape[1], -1)])
            result = ib.cluster(mixed, CHANNEL_INDICES, seed=seed, restarts=0, init=init, fixed=fixed)
            result.assignment = result.assignment[: stage_joint.shape[1]]
    table = _table(result, stage_meaning)

    # channel index order: erasure first, known zero last, the rest by decision and reliability
    centroids = result.centroids
    rest = np.arange(2, CHANNEL_INDICES)
    key = [(int(np.argmax(centroids[t])), float(centroids[t].max())) for t in rest]
    rest = rest[sorted(range(free), key=lambda i: key[i])]
    order = np.zeros(CHANNEL_INDICES, dtype=np.int64)
    order[0] = ERASURE_INDEX
    order[1] = KNOWN_ZERO_INDEX
    others = [i for i in range(CHANNEL_INDICES) if i not in (ERASURE_INDEX, KNOWN_ZERO_INDEX)]
    order[rest] = others
    tables[names[-1]][...] = order[table].reshape(tables[names[-1]].shape)
    channel_centroids = np.zeros((CHANNEL_INDICES, q))
    channel_centroids[order] = centroids

    channel_joint = np.zeros((q, CHANNEL_INDICES))
    for x in range(q):
        channel_joint[x] = np.bincount(order[table], weights=stage_joint[x], minlength=CHANNEL_INDICES)

    # combine table onto the same alphabet
    combined = _combined(channel_centroids).reshape(-1, q)
    comb = ib.nearest(combined, channel_centroids).reshape(CHANNEL_INDICES, CHANNEL_INDICES)
    comb[KNOWN_ZERO_INDEX, :] = KNOWN_ZERO_INDEX
    comb[:, KNOWN_ZERO_INDEX] = KNOWN_ZERO_INDEX
    tables["comb"] = comb
    return Frontend(m, tables, channel_centroids, channel_joint)
