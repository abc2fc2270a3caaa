"""Design point scan scored by Monte Carlo: python3 -m tabdesign.scan (from dv/)."""

import argparse
import itertools
import multiprocessing
import os
import sys
import time

import numpy as np

from klmodel import decoder, frontend
from klmodel.image import FLOODING, LAYERED

from . import channel, codes
from .build_cases import design_tables

ITERATIONS = 20


def frame_error_rate(profile, tables, fe_tables, ebn0_db, frames, seed, batch=200):
    """FER of the bit-exact model at one Eb/N0, with the same noise for every candidate."""
    rng = np.random.default_rng(seed)
    sigma = channel.noise_sigma(ebn0_db, profile.k / profile.n)
    graph = decoder.Graph(profile)
    errors = 0
    for _ in range(frames // batch):
        information = rng.integers(0, 1 << profile.m, size=(batch, profile.k))
        codewords = codes.encode(profile, information)
        samples, _ = channel.symbol_samples(codewords, profile.m, sigma, rng)
        indices = frontend.channel_indices(samples, fe_tables, profile.m)
        result = decoder.decode(profile, tables, indices, ITERATIONS, graph=graph)
        errors += int((result.decisions[:, : profile.k] != information).any(axis=1).sum())
    return errors / (frames // batch * batch)


def _score(job):
    name, msg_w, ebn0_db, phase_start, seed, points, frames, phase_ebn0, schedule = job
    began = time.time()
    profile, tables, fe_tables = design_tables(name, msg_w, ebn0_db, phase_start, seed, phase_ebn0, schedule=schedule)
    rates = [frame_error_rate(profile, tables, fe_tables, at, frames, seed=100 + i) for i, at in enumerate(points)]
    return job, rates, time.time() - began


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("profile")
    parser.add_argument("msg_w", type=int)
    parser.add_argument("--design", type=float, nargs="+", required=True, help="design Eb/N0 values (dB)")
    parser.add_argument("--starts", nargs="+", default=["1,4,8,12"], help="phase starts, comma separated")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--phase-ebn0", nargs="+", default=["design"],
                        help="Eb/N0 of each phase, comma separated, or design for the design point")
    parser.add_argument("--layered", action="store_true", help="design and decode in the layered schedule")
    parser.add_argument("--at", type=float, nargs="+", required=True, help="scoring Eb/N0 values (dB)")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args(argv)

    starts = [tuple(int(v) for v in text.split(",")) for text in args.starts]
    phase_ebn0 = [None if text == "design" else tuple(float(v) for v in text.split(",")) for text in args.phase_ebn0]
    schedule = LAYERED if args.layered else FLOODING
    jobs = [
        (args.profile, args.msg_w, ebn0_db, phase_start, seed, tuple(args.at), args.frames, per_phase, schedule)
        for ebn0_db, phase_start, seed, per_phase in itertools.product(args.design, starts, args.seeds, phase_ebn0)
    ]
    results = []
    with multiprocessing.Pool(max(1, min(args.jobs, len(jobs)))) as pool:
        for job, rates, seconds in pool.imap_unordered(_score, jobs):
            results.append((job, rates))
            fers = "  ".join(f"{at:.2f} dB {rate:.4f}" for at, rate in zip(job[5], rates))
            per_phase = f"  phases {job[7]}" if job[7] else ""
            print(f"design {job[2]:.2f} dB{per_phase}  starts {job[3]}  seed {job[4]}:  FER {fers}  ({seconds:.0f} s)", flush=True)

    results.sort(key=lambda item: tuple(item[1][::-1]))
    job, rates = results[0]
    print(f"best: design {job[2]} dB, phase Eb/N0 {job[7] or 'design point'}, phase starts {job[3]}, seed {job[4]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
