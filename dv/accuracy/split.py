"""Loss of the table decoder by alphabet and phases: python3 -m accuracy.split (from dv/)."""

import argparse
import multiprocessing
import sys
import time
import zipfile
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from klmodel import decoder, frontend, image

from tabdesign import channel, codes, ib
from tabdesign.design import DESIGN_ORDER, Designer
from tabdesign.scan import frame_error_rate

from .measure import ITERATIONS, SumProductRun, crossing, curve
from .variants import PhaseList

FOUR_PHASES = (1, 4, 8, 12)
EVERY_ITERATION = tuple(range(1, ITERATIONS + 1))


@dataclass(frozen=True)
class Variant:
    profile: str
    msg_w: int
    phase_start: tuple
    ebn0_db: float = 3.0
    # design Eb/N0 by the first iteration it applies from, as in the four-phase images
    schedule: tuple = ((1, 3.0), (8, 2.75))
    start_db: float = 2.0
    phase_mixture: bool = True
    inner_weight: float = 1.0
    seed: int = 1
    # Eb/N0 offsets (dB) of the densities that every phase is designed on
    spread: tuple = (0.0,)

    @property
    def label(self):
        phases = "4ph" if self.phase_start == FOUR_PHASES else "-".join(str(s) for s in self.phase_start)
        if self.phase_start == EVERY_ITERATION:
            phases = "20ph"
        points = "-".join(f"{k}:{e}" for k, e in self.schedule)
        options = ("" if self.phase_mixture else "_first") + ("" if self.inner_weight == 1.0 else f"_inner{self.inner_weight}")
        options += "" if self.spread == (0.0,) else "_spread" + "".join(f"{o:+.2f}" for o in self.spread)
        options += "" if self.seed == 1 else f"_seed{self.seed}"
        return f"{self.profile}_w{self.msg_w}_{phases}_{self.ebn0_db}_{points}{options}"

    def phase_ebn0(self):
        return tuple([e for k, e in self.schedule if k <= start][-1] for start in self.phase_start)


def design(variant, folder):
    """Tables of one variant, kept in folder so that later runs can read them."""
    path = folder / f"{variant.label}.npz"
    began = time.time()
    profile, _ = codes.PROFILES[variant.profile]()
    profile.phase_start = variant.phase_start[:4]
    designer = Designer(
        profile,
        variant.msg_w,
        variant.ebn0_db,
        seed=variant.seed,
        phase_mixture=variant.phase_mixture,
        inner_weight=variant.inner_weight,
        spread=variant.spread,
    )
    phases = designer.design(variant.phase_start, variant.phase_ebn0())
    arrays = {f"{p}_{name}": np.asarray(t[name]) for p, t in enumerate(phases) for name in DESIGN_ORDER}
    arrays.update({f"fe_{name}": np.asarray(v) for name, v in designer.frontend.tables.items()})
    arrays["phase_start"] = np.asarray(variant.phase_start)
    np.savez_compressed(path, **arrays)
    seconds = time.time() - began
    print(f"designed {variant.label} in {seconds:.0f} s", flush=True)
    return seconds


class WideTableRun:
    """The model's table decoder on designed tables of any MSG_W and any number of phases."""

    def __init__(self, variant, folder):
        data = np.load(folder / f"{variant.label}.npz")
        starts = tuple(int(s) for s in data["phase_start"])
        profile, _ = codes.PROFILES[variant.profile]()
        profile.phase_start = starts[:4]
        self.profile = PhaseList(profile, starts) if len(starts) != 4 else profile
        self.tables = [image.PhaseTables(**{name: data[f"{p}_{name}"] for name in DESIGN_ORDER}) for p in range(len(starts))]
        self.frontend = image.FrontendTables(**{name: data[f"fe_{name}"] for name in ("t1", "t2", "t3", "comb")})
        self.graph = decoder.Graph(profile)

    def frames(self, information, codewords, sigma, rng):
        samples, _ = channel.symbol_samples(codewords, self.profile.m, sigma, rng)
        indices = frontend.channel_indices(samples, self.frontend, self.profile.m)
        result = decoder.decode(self.profile, self.tables, indices, ITERATIONS, graph=self.graph)
        errors = (result.decisions[:, : self.profile.k] != information).any(axis=1)
        return errors, result.iterations


def _task(job):
    kind, item, folder, args = job
    if kind == "design":
        return design(item, folder)
    if kind == "score":
        run = WideTableRun(item, folder)
        return [frame_error_rate(run.profile, run.tables, run.frontend, at, args.frames, seed=100 + i) for i, at in enumerate(args.at)]
    if kind == "sum-product":
        profile, _ = codes.PROFILES[item]()
        start = SUM_PRODUCT_START[item] if args.sp_start is None else args.sp_start
        return curve(SumProductRun(profile, "quantized"), profile, start, args.step, args, f"{item} sum-product")
    run = _wait_for_tables(item, folder, args.wait)
    return curve(run, run.profile, item.start_db, args.step, args, item.label)


def _wait_for_tables(variant, folder, seconds):
    """Tables of a variant, waiting for a design that another run is still writing."""
    deadline = time.time() + seconds
    while True:
        try:
            return WideTableRun(variant, folder)
        except (OSError, ValueError, KeyError, EOFError, zipfile.BadZipFile):
            if time.time() > deadline:
                raise
            time.sleep(20)


# Wider alphabets decode lower, so they are designed lower too. Designed at
# 3.0 / 2.75 dB, they have density evolution thresholds 0.1 to 0.2 dB higher.
WIDE_SCHEDULE = ((1, 2.5), (8, 2.25))

# gf16 as in its MSG_W = 5 image (starts 1, 3, 6, 10 at 6.0, 6.0, 5.75, 5.5 dB),
# the wider alphabets 0.5 and 0.75 dB lower
GF16_PHASES = (1, 3, 6, 10)
GF16_SCHEDULE = ((1, 6.0), (6, 5.75), (10, 5.5))
GF16_WIDE_SCHEDULE = {
    7: ((1, 5.5), (6, 5.25), (10, 5.0)),
    8: ((1, 5.25), (6, 5.0), (10, 4.75)),
}

# first Eb/N0 of the sum-product curve
SUM_PRODUCT_START = {"default": 1.4, "gf16": 1.8}

VARIANTS = {
    "spread": [
        Variant("default", 5, starts, seed=seed, spread=(0.0, -0.25, -0.5))
        for starts in (FOUR_PHASES, EVERY_ITERATION)
        for seed in (1, 2, 3)
    ],
    "points": [
        Variant("default", 5, starts, schedule[0][1], schedule, seed=seed)
        for seed in (1, 2, 3)
        for starts in (FOUR_PHASES, (1, 3, 6, 10), (1, 6, 10, 14))
        for schedule in (((1, 3.0), (8, 2.75)), ((1, 2.75),), ((1, 3.25), (4, 3.0), (8, 2.75)))
    ],
    "levers": [
        Variant("default", 5, starts, seed=seed, phase_mixture=mixture, inner_weight=inner)
        for seed in (1, 2, 3)
        for starts, mixture, inner in (
            (FOUR_PHASES, True, 1.0),
            (FOUR_PHASES, False, 1.0),
            (FOUR_PHASES, True, 0.0),
            (EVERY_ITERATION, True, 1.0),
        )
    ],
    "alphabet": [
        Variant("default", 5, FOUR_PHASES, start_db=2.4),
        Variant("default", 5, EVERY_ITERATION, start_db=2.4),
        Variant("default", 7, FOUR_PHASES, 2.5, WIDE_SCHEDULE),
        Variant("default", 7, EVERY_ITERATION, 2.5, WIDE_SCHEDULE),
        Variant("default", 8, FOUR_PHASES, 2.5, WIDE_SCHEDULE),
        Variant("default", 8, EVERY_ITERATION, 2.5, WIDE_SCHEDULE),
    ],
    "alphabet-gf16": [
        Variant("gf16", 5, GF16_PHASES, 6.0, GF16_SCHEDULE, start_db=5.0),
        Variant("gf16", 5, EVERY_ITERATION, 6.0, GF16_SCHEDULE, start_db=5.0),
        Variant("gf16", 7, GF16_PHASES, 5.5, GF16_WIDE_SCHEDULE[7], start_db=4.2),
        Variant("gf16", 8, GF16_PHASES, 5.25, GF16_WIDE_SCHEDULE[8], start_db=4.0),
    ],
}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("set", choices=sorted(VARIANTS))
    parser.add_argument("--only", nargs="*", help="labels of the variants to run")
    parser.add_argument("--folder", type=Path, default=Path("../build/accuracy/split"))
    parser.add_argument("--reuse", action="store_true", help="decode the tables already in the folder")
    parser.add_argument("--designs-only", action="store_true")
    parser.add_argument("--errors", type=int, default=50)
    parser.add_argument("--max-frames", type=int, default=200000)
    parser.add_argument("--batch", type=int, default=200)
    parser.add_argument("--step", type=float, default=0.2)
    parser.add_argument("--sp-start", type=float, help="first Eb/N0 of the sum-product curve, by profile unless given")
    parser.add_argument("--highest", type=float, default=9.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--at", type=float, nargs="*", help="score FER on the same frames at these Eb/N0 values instead of curves")
    parser.add_argument("--frames", type=int, default=2000)
    parser.add_argument("--out", type=Path, help="file for the summary")
    parser.add_argument("--block-search", action="store_true", help="use the block search of sequential IB at every size")
    parser.add_argument("--tables-only", action="store_true", help="leave out the sum-product curve")
    parser.add_argument("--wait", type=float, default=0.0, help="seconds to wait for tables that are still being designed")
    args = parser.parse_args(argv)

    if args.block_search:
        ib.BY_INPUT_CLUSTERS = 0
    variants = [v for v in VARIANTS[args.set] if not args.only or v.label in args.only]
    args.folder.mkdir(parents=True, exist_ok=True)
    began = time.time()
    with multiprocessing.Pool(max(1, min(args.jobs, len(variants) + 1))) as pool:
        design_seconds = {}
        if not args.reuse:
            jobs = [("design", v, args.folder, args) for v in variants]
            design_seconds = dict(zip([v.label for v in variants], pool.map(_task, jobs, chunksize=1)))
        if args.designs_only:
            return 0
        if args.at:
            rates = pool.map(_task, [("score", v, args.folder, args) for v in variants], chunksize=1)
            for v, row in zip(variants, rates):
                print(f"{v.label}: FER " + "  ".join(f"{at} dB {r:.4f}" for at, r in zip(args.at, row)) + f" ({args.frames} frames)")
            return 0
        profiles = [] if args.tables_only else sorted({v.profile for v in variants})
        jobs = [("sum-product", name, args.folder, args) for name in profiles]
        jobs += [("tables", v, args.folder, args) for v in variants]
        results = pool.map(_task, jobs, chunksize=1)

    reference = {name: crossing(points) for name, points in zip(profiles, results)}
    lines = ["variant | design (s) | Eb/N0 at FER 1e-2 (dB) | gap (dB) | points"]
    def trace_of(points):
        return ", ".join(f"{p['ebn0']:.2f}:{p['fer']:.2e}({p['errors']}/{p['frames']})" for p in points)

    for name, points in zip(profiles, results):
        at = reference[name]
        lines.append(f"{name} sum-product | | {'n/a' if at is None else f'{at:.2f}'} | | {trace_of(points)}")
    for v, points in zip(variants, results[len(profiles) :]):
        at = crossing(points)
        gap = None if at is None or reference.get(v.profile) is None else at - reference[v.profile]
        seconds = design_seconds.get(v.label)
        trace = trace_of(points)
        lines.append(
            f"{v.label} | {'-' if seconds is None else f'{seconds:.0f}'} | "
            f"{'n/a' if at is None else f'{at:.2f}'} | {'n/a' if gap is None else f'{gap:.2f}'} | {trace}"
        )
    lines.append(f"run time {time.time() - began:.0f} s, {args.jobs} processes, seed {args.seed}")
    print("\n".join(lines), flush=True)
    if args.out:
        args.out.write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
