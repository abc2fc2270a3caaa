"""Regenerate the profile images in dv/tests/cases: python3 -m tabdesign.build_cases (from dv/)."""

import argparse
import multiprocessing
import os
import sys
from dataclasses import dataclass
from pathlib import Path

from klmodel import image

from . import codes
from .design import Designer

CASES_DIR = Path(__file__).resolve().parent.parent / "tests" / "cases"


@dataclass(frozen=True)
class Case:
    name: str
    msg_w: int
    ebn0_db: float
    phase_start: tuple
    seed: int = 1
    phase_ebn0: tuple = None


# The design Eb/N0, phase starts and seed of default at MSG_W = 5 and the
# design Eb/N0 of gf16 at MSG_W = 5 were chosen with python3 -m tabdesign.scan,
# the Eb/N0 of their later phases with python3 -m accuracy.variants. The other
# points are set by hand.
CASES = (
    Case("default", 5, 3.0, (1, 4, 8, 12), phase_ebn0=(3.0, 3.0, 2.75, 2.75)),
    Case("default", 6, 3.0, (1, 4, 8, 12), phase_ebn0=(3.0, 3.0, 2.75, 2.75)),
    Case("gf16", 4, 12.0, (1, 3, 6, 10)),
    Case("gf16", 5, 6.0, (1, 3, 6, 10), phase_ebn0=(6.0, 6.0, 5.75, 5.5)),
    Case("gf16", 6, 5.5, (1, 3, 6, 10)),
    Case("drops", 4, 6.0, (1, 3, 6, 10)),
    Case("drops", 5, 6.0, (1, 3, 6, 10)),
    Case("drops", 6, 6.0, (1, 3, 6, 10)),
    Case("z16", 4, 4.0, (1, 2, 4, 8)),
    Case("z16", 5, 4.0, (1, 2, 4, 8)),
    Case("z16", 6, 4.0, (1, 2, 4, 8)),
)

# builds each image is checked against: (lanes, edges)
BUILDS = {"default": (16, 6144), "l8": (8, 2048), "l32": (32, 12288), "m6": (16, 6144), "m4": (16, 2048)}
BUILD_MSG_W = {"default": 5, "l8": 4, "l32": 6, "m6": 6, "m4": 4}


def design_tables(name, msg_w, ebn0_db, phase_start, seed=1, phase_ebn0=None):
    """Profile, phase tables and frontend tables of one design point."""
    profile, _ = codes.PROFILES[name]()
    profile.phase_start = tuple(phase_start)
    designer = Designer(profile, msg_w, ebn0_db, seed=seed)
    phase_tables = designer.design(phase_start, phase_ebn0)
    tables = [image.PhaseTables(**t) for t in phase_tables]
    frontend = image.FrontendTables(**designer.frontend.tables)
    return profile, tables, frontend


def design_image(case):
    profile, tables, frontend = design_tables(case.name, case.msg_w, case.ebn0_db, case.phase_start, case.seed, case.phase_ebn0)
    data = image.write_profile_image(profile, tables, frontend, case.msg_w)
    return profile, data


def file_name(name, msg_w):
    return f"{name}_w{msg_w}.img"


def builds_accepting(profile, data, msg_w):
    accepted = []
    for build, (lanes, edges) in BUILDS.items():
        if BUILD_MSG_W[build] == msg_w and not image.image_errors(data, lanes, edges):
            accepted.append(build)
    return accepted


def write_readme(rows):
    lines = [
        "Generated test cases",
        "====================",
        "",
        "Every file here is written by ``python3 -m tabdesign.build_cases``, run from",
        "``dv/``. The profile images hold the profile header, four phase images and the",
        "frontend image in the layout of the interface specification, designed for the",
        "Eb/N0 given below. The same command rewrites them all.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - file",
        "     - code",
        "     - MSG_W",
        "     - design Eb/N0 (dB)",
        "     - phase Eb/N0 (dB)",
        "     - phase starts",
        "     - seed",
        "     - builds that accept it",
    ]
    for case, profile, accepted in rows:
        code = (
            f"GF({1 << profile.m}), Z = {profile.z}, {profile.mb} x {profile.nb}, "
            f"{profile.count} circulants"
        )
        lines += [
            f"   * - ``{file_name(case.name, case.msg_w)}``",
            f"     - {code}",
            f"     - {case.msg_w}",
            f"     - {case.ebn0_db}",
            f"     - {', '.join(str(e) for e in case.phase_ebn0) if case.phase_ebn0 else 'design point'}",
            f"     - {', '.join(str(s) for s in case.phase_start)}",
            f"     - {case.seed}",
            f"     - {', '.join(accepted) if accepted else 'none (model only)'}",
        ]
    lines += [
        "",
        "Profiles ``default`` and ``gf16`` are the accuracy profiles. ``drops`` lists",
        "its rows with degrees 12, 12, 4 and its columns with degree 3 before degree 2,",
        "and every label of its first row is alpha^(q-2). ``z16`` has Z = 16 and an",
        "information circulant with shift 15.",
        "",
    ]
    (CASES_DIR / "README.rst").write_text("\n".join(lines))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", help="profile names to rebuild")
    parser.add_argument("--out", type=Path, default=CASES_DIR)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--readme-only", action="store_true", help="rewrite README.rst from the images present")
    args = parser.parse_args(argv)
    args.out.mkdir(parents=True, exist_ok=True)
    rows = []
    cases = [] if args.readme_only else [case for case in CASES if not args.only or case.name in args.only]
    with multiprocessing.Pool(max(1, min(args.jobs, len(cases)))) as pool:
        designed = pool.map(design_image, cases, chunksize=1)
    for case, (profile, data) in zip(cases, designed):
        name = file_name(case.name, case.msg_w)
        errors = image.image_errors(data, lanes=16, edges=12288)
        if errors:
            print(f"{name}: header breaks {errors}", file=sys.stderr)
            return 1
        (args.out / name).write_bytes(data)
        print(f"{name}: {len(data)} bytes", flush=True)

    # the table lists every case, rebuilt now or before
    if args.out == CASES_DIR:
        for case in CASES:
            data = (args.out / file_name(case.name, case.msg_w)).read_bytes()
            profile = image.read_profile_image(data, case.msg_w)[0]
            rows.append((case, profile, builds_accepting(profile, data, case.msg_w)))
        write_readme(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
