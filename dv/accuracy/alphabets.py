"""Cost of message alphabets closed under the label permutations: python3 -m accuracy.alphabets (from dv/)."""

import argparse
import sys

import numpy as np

from klmodel import image

from tabdesign import channel, density, gf, ib
from tabdesign.build_cases import CASES_DIR, file_name

from .budget import channel_joints, tables_dict


def rotate(field, posterior, power):
    """p(x / alpha^power), the posterior of alpha^power times the symbol."""
    return posterior[..., field.mul[field.inv[field.power(power)]]]


def closed_information(joint, field, letters, seed=1):
    """I(X; T) of the best clustering found whose letters form whole orbits of the label group.

    Every input is rotated so that its most likely nonzero symbol becomes 1,
    the rotated posteriors are clustered into letters / (q - 1) shapes, and
    the letter is the pair of shape and rotation. Multiplying by a label then
    only changes the rotation, so CN_MUL and CN_INV would be exact.
    """
    q = field.q
    weight = joint.sum(axis=0)
    live = weight > 0
    posterior = (joint[:, live] / weight[live]).T
    weight = weight[live]
    power = field.log[1 + np.argmax(posterior[:, 1:], axis=1)]
    canonical = np.array([rotate(field, p, -k) for p, k in zip(posterior, power)])
    shapes = letters // (q - 1)
    result = ib.cluster((canonical * weight[:, None]).T, shapes, seed=seed, restarts=3)
    letter = result.assignment * (q - 1) + power
    closed = np.zeros((q, shapes * (q - 1)))
    for x in range(q):
        closed[x] = np.bincount(letter, weights=posterior[:, x] * weight, minlength=closed.shape[1])
    return ib.mutual_information(closed), shapes * (q - 1)


def mixtures_of(profile, phases, fe_tables, messages, ebn0_db, iterations):
    field = gf.field(profile.m)
    graph = density.Graph(profile)
    sigma = channel.noise_sigma(ebn0_db, profile.k / profile.n)
    channel_list, _ = channel_joints(profile, fe_tables, sigma)
    mixtures = density.Mixtures(field.q, messages, rows=np.asarray(phases[0].cn_mul).shape[0])
    state = None
    for k in range(1, iterations + 1):
        tables = tables_dict(phases[profile.phase_of(k)])
        if state is None:
            state = density.channel_messages(graph, tables, channel_list, messages, mixtures)
        state = density.iterate(field, graph, tables, state, channel_list, messages, mixtures).v2c
    return field, mixtures.joint


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("profile")
    parser.add_argument("msg_w", type=int)
    parser.add_argument("ebn0", type=float)
    parser.add_argument("--iterations", type=int, default=3)
    args = parser.parse_args(argv)
    data = (CASES_DIR / file_name(args.profile, args.msg_w)).read_bytes()
    profile, phases, fe_tables = image.read_profile_image(data, args.msg_w)
    letters = 1 << args.msg_w
    field, joint = mixtures_of(profile, phases, fe_tables, letters, args.ebn0, args.iterations)
    groups = {
        "variable to check": ("ch2msg", "vn_a", "vn_b"),
        "product": ("cn_mul", "cn_conv"),
    }
    print(f"{args.profile} MSG_W={args.msg_w} at {args.ebn0} dB, iterations 1 to {args.iterations}: I(X; T) of the table inputs, free and closed alphabets")
    for name, tables in groups.items():
        mixed = np.concatenate([joint[t] for t in tables], axis=1)
        closed, used = closed_information(mixed, field, letters)
        free = ib.cluster(mixed, used, seed=1, restarts=3).information
        full = ib.cluster(mixed, letters, seed=1, restarts=3).information
        print(f"  {name:<18} free {letters} letters {full:.4f}  free {used} letters {free:.4f}  closed {used} letters {closed:.4f}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
