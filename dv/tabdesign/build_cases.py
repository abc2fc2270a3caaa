"""Regenerate the profile images in dv/tests/cases: python3 -m tabdesign.build_cases (from dv/)."""

import argparse
import sys
from pathlib import Path

from klmodel import image

from . import codes
from .design import Designer

CASES_DIR = Path(__file__).resolve().parent.parent / "tests" / "cases"

# profile, design Eb/N0 in dB per MSG_W, phase starts
CASES = (
    ("default", {5: 3.0, 6: 3.0}, (1, 4, 8, 12)),
    ("gf16", {4: 12.0, 5: 5.5, 6: 5.5}, (1, 3, 6, 10)),
    ("drops", {4: 6.0, 5: 6.0, 6: 6.0}, (1, 3, 6, 10)),
    ("z16", {4: 4.0, 5: 4.0, 6: 4.0}, (1, 2, 4, 8)),
)

# builds each image is checked against: (lanes, edges)
BUILDS = {"default": (16, 6144), "l8": (8, 2048), "l32": (32, 12288), "m6": (16, 6144), "m4": (16, 2048)}
BUILD_MSG_W = {"default": 5, "l8": 4, "l32": 6, "m6": 6, "m4": 4}


def design_image(name, msg_w, ebn0_db, phase_start):
    profile, _ = codes.PROFILES[name]()
    profile.phase_start = tuple(phase_start)
    designer = Designer(profile, msg_w, ebn0_db)
    phase_tables = designer.design(phase_start)
    tables = [image.PhaseTables(**t) for t in phase_tables]
    frontend = image.FrontendTables(**designer.frontend.tables)
    data = image.write_profile_image(profile, tables, frontend, msg_w)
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
        "     - phase starts",
        "     - builds that accept it",
    ]
    for name, profile, msg_w, ebn0_db, phase_start, accepted in rows:
        code = (
            f"GF({1 << profile.m}), Z = {profile.z}, {profile.mb} x {profile.nb}, "
            f"{profile.count} circulants"
        )
        lines += [
            f"   * - ``{file_name(name, msg_w)}``",
            f"     - {code}",
            f"     - {msg_w}",
            f"     - {ebn0_db}",
            f"     - {', '.join(str(s) for s in phase_start)}",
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
    args = parser.parse_args(argv)
    args.out.mkdir(parents=True, exist_ok=True)
    rows = []
    for name, design_points, phase_start in CASES:
        if args.only and name not in args.only:
            continue
        for msg_w, ebn0_db in design_points.items():
            profile, data = design_image(name, msg_w, ebn0_db, phase_start)
            errors = image.image_errors(data, lanes=16, edges=12288)
            if errors:
                print(f"{file_name(name, msg_w)}: header breaks {errors}", file=sys.stderr)
                return 1
            (args.out / file_name(name, msg_w)).write_bytes(data)
            print(f"{file_name(name, msg_w)}: {len(data)} bytes", flush=True)
            rows.append((name, profile, msg_w, ebn0_db, phase_start, builds_accepting(profile, data, msg_w)))
    if not args.only and args.out == CASES_DIR:
        write_readme(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
