"""FER of the table decoder against sum-product: python3 -m accuracy.measure (from dv/)."""

import argparse
import collections
import math
import multiprocessing
import os
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

from klmodel import decoder, frontend, image
from klmodel.image import FLOODING, LAYERED

from tabdesign import channel, codes
from tabdesign.build_cases import CASES_DIR, file_name

from .sumproduct import SumProduct

TARGET_FER = 1e-2
TARGET_GAP = {"default": 0.4, "gf16": 0.8}
ITERATIONS = 20
DEFAULT_MSG_W = 5

# Sum-product inputs: the 4-bit samples every decoder sees (the reference the
# targets use), and the unquantized samples, reported for information.
REFERENCES = ("quantized", "unquantized")
TARGET_REFERENCE = "quantized"


class TableRun:
    def __init__(self, profile_name, msg_w, schedule=FLOODING):
        gf_m_max = FIELD_LIMIT.get(profile_name, 4)
        data = (CASES_DIR / file_name(profile_name, msg_w, gf_m_max, schedule)).read_bytes()
        self.profile, self.tables, self.frontend = image.read_profile_image(data, msg_w, gf_m_max)
        self.graph = decoder.Graph(self.profile)

    def frames(self, information, codewords, sigma, rng):
        samples, _ = channel.symbol_samples(codewords, self.profile.m, sigma, rng)
        indices = frontend.channel_indices(samples, self.frontend, self.profile.m)
        result = decoder.decode(self.profile, self.tables, indices, ITERATIONS, graph=self.graph)
        errors = (result.decisions[:, : self.profile.k] != information).any(axis=1)
        return errors, result.iterations


class SumProductRun:
    def __init__(self, profile, reference):
        self.profile = profile
        self.reference = reference
        self.decoder = SumProduct(profile)

    def frames(self, information, codewords, sigma, rng):
        return self.decode(information, self.channel(codewords, sigma, rng), sigma)

    def channel(self, codewords, sigma, rng):
        samples, received = channel.symbol_samples(codewords, self.profile.m, sigma, rng)
        return samples if self.reference == "quantized" else received

    def decode(self, information, stimulus, sigma):
        if self.reference == "quantized":
            posterior = channel.quantized_posterior(stimulus, self.profile.m, sigma)
        else:
            posterior = channel.symbol_posterior(stimulus, self.profile.m, sigma)
        decisions, iterations = self.decoder.decode(posterior, ITERATIONS)
        errors = (decisions[:, : self.profile.k] != information).any(axis=1)
        return errors, iterations


class BatchPool:
    """Decodes the sum-product batches of a curve in the worker processes.

    The caller draws every batch in order from the point's generator, so the
    frames are those of the sequential loop, and counts the results in the
    same order. Batches drawn beyond the stop are decoded and dropped.
    """

    def __init__(self, pool, size):
        self.pool = pool
        self.size = size

    def submit(self, key, information, stimulus, sigma):
        return self.pool.apply_async(_decode_batch, (key, information, stimulus, sigma))


_RUNS = {}


def _decode_batch(key, information, stimulus, sigma):
    if key not in _RUNS:
        reference, name, msg_w = key
        _RUNS[key] = SumProductRun(TableRun(name, msg_w).profile, reference)
    return _RUNS[key].decode(information, stimulus, sigma)


def simulate(run, profile, ebn0_db, seed, min_errors, max_frames, batch, batches=None, key=None):
    rng = np.random.default_rng(seed)
    # sum-product keeps q probabilities per edge, so wide fields take fewer frames a batch
    batch = max(1, batch * 16 // max(16, 1 << profile.m))
    sigma = channel.noise_sigma(ebn0_db, profile.k / profile.n)
    errors = frames = 0
    iterations = []
    if batches is None:
        while errors < min_errors and frames < max_frames:
            information = rng.integers(0, 1 << profile.m, size=(batch, profile.k))
            codewords = codes.encode(profile, information)
            frame_errors, frame_iterations = run.frames(information, codewords, sigma, rng)
            errors += int(frame_errors.sum())
            frames += batch
            iterations.append(frame_iterations)
    else:
        pending = collections.deque()
        drawn = 0
        while True:
            while len(pending) < batches.size and drawn < max_frames:
                information = rng.integers(0, 1 << profile.m, size=(batch, profile.k))
                codewords = codes.encode(profile, information)
                stimulus = run.channel(codewords, sigma, rng)
                pending.append(batches.submit(key, information, stimulus, sigma))
                drawn += batch
            frame_errors, frame_iterations = pending.popleft().get()
            errors += int(frame_errors.sum())
            frames += batch
            iterations.append(frame_iterations)
            if errors >= min_errors or frames >= max_frames:
                break
    return {
        "ebn0": ebn0_db,
        "frames": frames,
        "errors": errors,
        "fer": errors / frames,
        "iterations": float(np.concatenate(iterations).mean()),
    }


def curve(run, profile, start, step, args, label, batches=None, key=None):
    """Points from start upwards until the FER is below the target with enough errors."""
    points = []
    ebn0 = start
    while ebn0 <= args.highest + 1e-9:
        began = time.time()
        point = simulate(
            run, profile, ebn0, args.seed + len(points), args.errors, args.max_frames, args.batch, batches, key
        )
        points.append(point)
        print(
            f"{label} {ebn0:5.2f} dB  FER {point['fer']:.3e}  ({point['errors']}/{point['frames']})"
            f"  iterations {point['iterations']:.2f}  {time.time() - began:.0f} s",
            flush=True,
        )
        if point["fer"] < TARGET_FER:
            break
        if point["fer"] >= 0.5:
            ebn0 = round(ebn0 + 2 * step, 4)
        elif point["fer"] >= 0.1:
            ebn0 = round(ebn0 + step, 4)
        else:
            ebn0 = round(ebn0 + step / 2, 4)
    return points


def crossing(points):
    """Eb/N0 at the target FER, linear in log FER between the two bracketing points."""
    for low, high in zip(points, points[1:]):
        if low["fer"] >= TARGET_FER > high["fer"] and high["errors"] > 0:
            a, b = math.log10(low["fer"]), math.log10(high["fer"])
            return low["ebn0"] + (math.log10(TARGET_FER) - a) / (b - a) * (high["ebn0"] - low["ebn0"])
    return None


def four_iterations(run, profile, start, args):
    """Lowest Eb/N0 on a 0.25 dB grid where the mean ITERATIONS is at most 4."""
    ebn0 = start
    while ebn0 <= args.highest + 3:
        point = simulate(run, profile, ebn0, args.seed + 1000, 10**9, args.iteration_frames, args.batch)
        print(f"iterations {ebn0:5.2f} dB  mean {point['iterations']:.2f}  FER {point['fer']:.3e}", flush=True)
        if point["iterations"] <= 4.0:
            return point
        ebn0 = round(ebn0 + 0.25, 4)
    return None


def table_rows(name, msg_w, curves):
    lines = [f"{name} (MSG_W = {msg_w})", "-" * (len(name) + 12), ""]
    lines += [".. list-table::", "   :header-rows: 1", ""]
    lines += ["   * - decoder", "     - Eb/N0 (dB)", "     - frames", "     - frame errors", "     - FER", "     - mean iterations"]
    for label, points in curves:
        for p in points:
            lines += [
                f"   * - {label}",
                f"     - {p['ebn0']:.2f}",
                f"     - {p['frames']}",
                f"     - {p['errors']}",
                f"     - {p['fer']:.3e}",
                f"     - {p['iterations']:.2f}",
            ]
    return lines


def _task(job):
    kind, name, msg_w, args = job
    schedule = LAYERED if kind in ("layered", "iterations-layered") else FLOODING
    table_run = TableRun(name, msg_w, schedule)
    profile = table_run.profile
    table_start = STARTS.get(name, (1.0, 1.0))[1]
    if kind in ("tables", "layered"):
        start = table_start + TABLE_OFFSET.get((name, msg_w), 0.0)
        label = f"{name} tables MSG_W={msg_w}{' layered' if schedule == LAYERED else ''}"
        return curve(table_run, profile, start, args.step, args, label)
    if kind.startswith("iterations-"):
        # the seed of the grid search, so the flooding point repeats its point at this Eb/N0
        point = simulate(table_run, profile, ITERATION_POINT, args.seed + 1000, 10**9, args.iteration_frames, args.batch)
        print(f"{name} {kind} {ITERATION_POINT:5.2f} dB  mean {point['iterations']:.2f}  FER {point['fer']:.3e}", flush=True)
        return point
    return four_iterations(table_run, profile, ITERATION_START.get(name, table_start), args)


def _sum_product_curve(job, batches):
    kind, name, msg_w, args = job
    profile = TableRun(name, msg_w).profile
    start = args.sum_product_start.get(name, STARTS.get(name, (1.0, 1.0))[0])
    run = SumProductRun(profile, kind)
    return curve(run, profile, start, args.step, args, f"{name} sum-product {kind}", batches, (kind, name, msg_w))


# first Eb/N0 of each curve (sum-product, tables) and the extra start of some widths
STARTS = {"default": (1.0, 2.0), "gf16": (1.5, 3.0), "gf32": (1.2, 3.0), "gf64": (1.3, 4.0)}
TABLE_OFFSET = {("gf16", 5): 2.0, ("gf16", 4): 4.0}

# The GF(32) and GF(64) profiles exist only at MSG_W = 6 on the wide-field
# build, and have no target.
WIDTHS = {"gf32": (6,), "gf64": (6,)}
FIELD_LIMIT = {"gf32": 6, "gf64": 6}

# profiles whose four-iteration point sets the operating point of the targets test
OPERATING_PROFILES = ("default", "gf64")

# Profiles with a layered image, at MSG_W = 5 only, measured beside their
# flooding image without a target. The mean ITERATIONS of both schedules of
# default is also measured at the flooding operating point.
LAYERED_PROFILES = ("default", "gf16")
LAYERED_MSG_W = 5
ITERATION_POINT = 5.75
ITERATION_PROFILES = ("default",)

# The GF(64) tables average about 14 iterations at 9 dB, so the grid search
# starts there rather than at 4 dB, to save 20 points of 2000 frames. A start
# must stay below the point it searches for, or the start itself is reported.
ITERATION_START = {"gf64": 9.0}


def widths_of(name, args):
    return [w for w in args.msg_w if w in WIDTHS.get(name, args.msg_w)] or list(WIDTHS.get(name, args.msg_w))


def operating_width(name, args):
    widths = widths_of(name, args)
    return DEFAULT_MSG_W if DEFAULT_MSG_W in widths else widths[0]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--profiles", nargs="*", default=["default", "gf16", "gf32", "gf64"])
    parser.add_argument("--msg-w", type=int, nargs="*", default=[5, 6])
    parser.add_argument("--errors", type=int, default=50)
    parser.add_argument("--max-frames", type=int, default=200000)
    parser.add_argument("--iteration-frames", type=int, default=2000)
    parser.add_argument("--batch", type=int, default=200)
    parser.add_argument("--step", type=float, default=0.2)
    parser.add_argument("--highest", type=float, default=14.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--tables-only", action="store_true", help="skip the sum-product curves")
    parser.add_argument("--sum-product-only", action="store_true", help="skip the table curves and operating points")
    parser.add_argument("--flooding-only", action="store_true", help="skip the layered images")
    parser.add_argument("--references", nargs="*", choices=REFERENCES, default=list(REFERENCES))
    parser.add_argument(
        "--sum-product-start",
        nargs="*",
        default=[],
        metavar="PROFILE=EBN0",
        help="first Eb/N0 of a sum-product curve, for example gf64=1.4",
    )
    parser.add_argument("--out", type=Path, default=Path("../build/tables/accuracy.rst"))
    args = parser.parse_args(argv)
    args.sum_product_start = dict(
        (name, float(value)) for name, value in (item.split("=") for item in args.sum_product_start)
    )

    began = time.time()
    jobs = []
    for name in args.profiles:
        widths = widths_of(name, args)
        if not args.tables_only:
            jobs += [(reference, name, widths[0], args) for reference in args.references]
        if args.sum_product_only:
            continue
        jobs += [("tables", name, msg_w, args) for msg_w in widths]
        if name in LAYERED_PROFILES and LAYERED_MSG_W in widths and not args.flooding_only:
            jobs.append(("layered", name, LAYERED_MSG_W, args))
        if name in OPERATING_PROFILES:
            jobs.append(("iterations", name, operating_width(name, args), args))
        if name in ITERATION_PROFILES and LAYERED_MSG_W in widths and not args.flooding_only:
            jobs += [(kind, name, LAYERED_MSG_W, args) for kind in ("iterations-flooding", "iterations-layered")]
    # The table curves and operating points are whole tasks, queued first so
    # that they print early. The sum-product curves are walked here, one
    # thread each, and their batches share the same workers, because one
    # GF(64) point below FER 1e-2 is hours of decoding for a single process.
    curve_jobs = [job for job in jobs if job[0] in REFERENCES]
    task_jobs = [job for job in jobs if job[0] not in REFERENCES]
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        tasks = pool.map_async(_task, task_jobs, chunksize=1)
        batches = BatchPool(pool, max(1, args.jobs))
        with ThreadPoolExecutor(max(1, len(curve_jobs))) as threads:
            walks = list(threads.map(lambda job: _sum_product_curve(job, batches), curve_jobs))
        results = tasks.get()
    found = {(kind, name, msg_w): result for (kind, name, msg_w, _), result in zip(task_jobs, results)}
    found.update({(kind, name, msg_w): points for (kind, name, msg_w, _), points in zip(curve_jobs, walks)})

    lines = ["Accuracy against sum-product", "============================", ""]
    summary = []
    layered_summary = []
    failed = False
    for name in args.profiles:
        widths = widths_of(name, args)
        references = {r: found.get((r, name, widths[0]), []) for r in REFERENCES}
        reference_at = {r: crossing(points) for r, points in references.items()}
        for msg_w in widths:
            table_points = found.get(("tables", name, msg_w), [])
            table_at = crossing(table_points)
            gaps = {
                r: None if at is None or table_at is None else table_at - at
                for r, at in reference_at.items()
            }
            gap = gaps[TARGET_REFERENCE]
            target = TARGET_GAP.get(name) if msg_w == DEFAULT_MSG_W else None
            met = gap is not None and target is not None and gap <= target
            failed |= target is not None and not met
            summary.append((name, msg_w, reference_at, table_at, gaps, target, met))
            curves = [(f"sum-product {r}", references[r]) for r in REFERENCES] + [("tables", table_points)]
            layered_points = found.get(("layered", name, msg_w))
            if layered_points is not None:
                curves.append(("tables, layered", layered_points))
                layered_at = crossing(layered_points)
                # no target, but a curve without a crossing leaves the figure unmeasured
                failed |= layered_at is None
                layered_summary.append((name, msg_w, reference_at, table_at, layered_at))
            lines += table_rows(name, msg_w, curves) + [""]
        if name in OPERATING_PROFILES and not args.sum_product_only:
            msg_w = operating_width(name, args)
            point = found[("iterations", name, msg_w)]
            note = (
                "not reached"
                if point is None
                else f"{point['ebn0']:.2f} dB (mean {point['iterations']:.2f}, FER {point['fer']:.2e})"
            )
            lines += [f"Lowest Eb/N0 on a 0.25 dB grid with mean ITERATIONS at most 4 ({name}, MSG_W = {msg_w}): {note}.", ""]

    def fmt(value):
        return "n/a" if value is None else f"{value:.2f}"

    def difference(first, second):
        return None if first is None or second is None else first - second

    if layered_summary:
        lines += ["Layered schedule", "----------------", "", ".. list-table::", "   :header-rows: 1", ""]
        lines += [
            "   * - profile",
            "     - MSG_W",
            "     - flooding tables (dB)",
            "     - layered tables (dB)",
            "     - layered minus flooding (dB)",
            "     - layered gap to 4-bit reference (dB)",
            "     - layered gap to unquantized (dB)",
        ]
        for name, msg_w, reference_at, table_at, layered_at in layered_summary:
            lines += [
                f"   * - {name}",
                f"     - {msg_w}",
                f"     - {fmt(table_at)}",
                f"     - {fmt(layered_at)}",
                f"     - {fmt(difference(layered_at, table_at))}",
                f"     - {fmt(difference(layered_at, reference_at['quantized']))}",
                f"     - {fmt(difference(layered_at, reference_at['unquantized']))}",
            ]
        lines += ["", "The layered schedule has no target.", ""]
        for name in ITERATION_PROFILES:
            for kind in ("iterations-flooding", "iterations-layered"):
                point = found.get((kind, name, LAYERED_MSG_W))
                if point is not None:
                    lines += [
                        f"Mean ITERATIONS of {name} ({kind.split('-')[1]}, MSG_W = {LAYERED_MSG_W}) at"
                        f" {ITERATION_POINT:.2f} dB: {point['iterations']:.2f}, FER {point['fer']:.2e}"
                        f" ({point['errors']} / {point['frames']}).",
                        "",
                    ]

    lines += ["Summary", "-------", "", ".. list-table::", "   :header-rows: 1", ""]
    lines += [
        "   * - profile",
        "     - MSG_W",
        "     - sum-product, 4-bit samples (dB)",
        "     - sum-product, unquantized (dB)",
        "     - tables (dB)",
        "     - gap to 4-bit reference (dB)",
        "     - gap to unquantized (dB)",
        "     - target (dB)",
        "     - met",
    ]
    for name, msg_w, reference_at, table_at, gaps, target, met in summary:
        lines += [
            f"   * - {name}",
            f"     - {msg_w}",
            f"     - {fmt(reference_at['quantized'])}",
            f"     - {fmt(reference_at['unquantized'])}",
            f"     - {fmt(table_at)}",
            f"     - {fmt(gaps['quantized'])}",
            f"     - {fmt(gaps['unquantized'])}",
            f"     - {fmt(target)}",
            f"     - {'n/a' if target is None else ('yes' if met else 'no')}",
        ]
    lines += [
        "",
        f"Eb/N0 at FER 1e-2, {ITERATIONS} iterations, at least {args.errors} frame errors per point"
        f" (or {args.max_frames} frames), seed {args.seed}, run time {time.time() - began:.0f} s."
        f" The targets are measured against the sum-product decoder on the 4-bit samples.",
        "",
    ]
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text("\n".join(lines))
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
