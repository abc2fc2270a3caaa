"""Density evolution of sum-product by population dynamics: python3 -m accuracy.spdensity (from dv/)."""

import argparse
import sys

import numpy as np

from tabdesign import channel, codes, density, gf

from .sumproduct import FLOOR, walsh_hadamard


def channel_population(m, sigma, size, rng, frontend=None):
    """Posteriors of the all-zero symbol on the 4-bit samples, or on their channel index.

    The channel is symmetric under adding a symbol, and every node operation
    commutes with that, so the all-zero word stands for every codeword.
    """
    samples, _ = channel.symbol_samples(np.zeros(size, dtype=np.int64), m, sigma, rng)
    if frontend is None:
        return channel.quantized_posterior(samples, m, sigma)
    joint = frontend.joint_at(sigma)
    posterior = (joint / np.maximum(joint.sum(axis=0, keepdims=True), FLOOR)).T
    return posterior[frontend.channel_index(samples)]


def normalize(values):
    values = np.maximum(values, FLOOR)
    return values / values.sum(axis=-1, keepdims=True)


def evolve(profile, ebn0_db, iterations, size, seed, frontend=None):
    """Symbol error of the decision after every iteration."""
    rng = np.random.default_rng(seed)
    field = gf.field(profile.m)
    graph = density.Graph(profile)
    sigma = channel.noise_sigma(ebn0_db, profile.k / profile.n)
    channels = [channel_population(profile.m, sigma, size, rng, frontend) for _ in range(profile.nb)]
    v2c = [channels[graph.columns_of[e]][rng.permutation(size)] for e in range(len(graph.labels))]
    errors = []
    for _ in range(iterations):
        c2v = [None] * len(v2c)
        for row in graph.rows:
            # messages about h x in the transform domain, each edge drawn independently
            spectra = []
            for e in row:
                label = graph.labels[e]
                scaled = v2c[e][rng.permutation(size)][:, field.mul[field.inv[label]]]
                spectra.append(walsh_hadamard(scaled))
            for k, e in enumerate(row):
                product = np.ones_like(spectra[0])
                for j in range(len(row)):
                    if j != k:
                        product = product * spectra[j]
                total = walsh_hadamard(product) / product.shape[-1]
                c2v[e] = normalize(total[:, field.mul[graph.labels[e]]])

        column_errors = []
        for column, edges in graph.columns:
            incoming = [c2v[e][rng.permutation(size)] for e in edges]
            log_channel = np.log(channels[column][rng.permutation(size)])
            logs = [np.log(m) for m in incoming]
            total = log_channel + sum(logs)
            for e, log_in in zip(edges, logs):
                out = total - log_in
                v2c[e] = normalize(np.exp(out - out.max(axis=-1, keepdims=True)))
            column_errors.append(np.mean(np.argmax(total, axis=-1) != 0))
        errors.append(float(np.mean(column_errors)))
    return errors


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("profile")
    parser.add_argument("--ebn0", type=float, nargs="+", required=True)
    parser.add_argument("--iterations", type=int, default=20)
    parser.add_argument("--size", type=int, default=50000, help="population per edge type")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channel-index", type=float, metavar="EBN0", help="start from the 64-letter channel index designed at this Eb/N0")
    args = parser.parse_args(argv)
    profile, _ = codes.PROFILES[args.profile]()
    frontend = None
    if args.channel_index is not None:
        frontend = channel.design_frontend(profile.m, channel.noise_sigma(args.channel_index, profile.k / profile.n))
    for ebn0 in args.ebn0:
        errors = evolve(profile, ebn0, args.iterations, args.size, args.seed, frontend)
        trace = " ".join(f"{e:.1e}" for e in errors[::3])
        print(f"{args.profile} sum-product density evolution at {ebn0} dB, symbol error at 1, 4, ... 19: {trace}, at {args.iterations}: {errors[-1]:.2e}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
