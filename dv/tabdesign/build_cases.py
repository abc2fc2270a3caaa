"""Regenerate the profile images in dv/tests/cases: python3 -m tabdesign.build_cases (from dv/)."""

import argparse
import multiprocessing
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

from klmodel import image
from klmodel.image import FLOODING, LAYERED

from . import codes
from .design import Designer

CASES_DIR = Path(__file__).resolve().parent.parent / "tests" / "cases"

SCHEDULE_NAMES = {FLOODING: "flooding", LAYERED: "layered"}


@dataclass(frozen=True)
class Case:
    name: str
    msg_w: int
    ebn0_db: float
    phase_start: tuple
    seed: int = 1
    phase_ebn0: tuple = None
    gf_m_max: int = 4
    passes: int = 6
    restarts: int = 10
    name_symbols: bool = False
    erased: tuple = ()
    erasure_weight: float = 1.0
    erased_share: float = 1.0
    schedule: int = FLOODING

    def design_key(self):
        return (self.name, self.msg_w, self.ebn0_db, self.phase_start, self.seed, self.phase_ebn0, self.passes, self.restarts,
                self.name_symbols, self.erased, self.erasure_weight, self.erased_share, self.schedule)


# The design Eb/N0, phase starts and seed of default at MSG_W = 5 and the
# design Eb/N0 of gf16 at MSG_W = 5 were chosen with python3 -m tabdesign.scan,
# the Eb/N0 of their later phases with python3 -m accuracy.variants. The other
# points are set by hand. A case at field limit 6 of a profile up to GF(16)
# holds the tables of the same design point at field limit 4. The tables of
# the first iteration of gf64 began to improve on the channel decisions in
# density evolution at 10 dB (not at 6 or 8 dB), but designed there gf64 lost
# 2 of 100 frames at 12 dB, and at 12 dB none. drops_gf64 takes the same
# point. The GF(32) and GF(64) cases refine each phase in two passes instead
# of six and keep the best of three starts instead of ten, so that they
# design in minutes rather than hours. The 64 check-to-variable letters of
# drops_gf64 merged symbols 44 and 45, which its punctured column cannot
# tell apart without a channel, so its last phase gives every symbol a letter.
# gf32, gf64 and z16_gf64 are also designed with their last parity column
# erased, the column that a tail puncturing of Z symbols removes. That code
# has a quarter of the weight of the code as sent. At GF(64) the erased
# column's tables take eight times the weight of the other columns, because
# 64 letters cannot hold every symbol at every reliability. GF(32) needs no
# such weight, and with it gf32 lost two to six times the frames as sent.
# The layered cases come last, so that the flooding cases keep the seeds of
# their checks. The phase starts, phase Eb/N0 and seed of the layered default
# and gf16 cases were chosen with python3 -m tabdesign.scan --layered, and the
# layered gf64 case takes the options of its flooding twin.
CASES = (
    Case("default", 5, 3.0, (1, 4, 8, 12), phase_ebn0=(3.0, 3.0, 2.75, 2.75)),
    Case("default", 6, 3.0, (1, 4, 8, 12), phase_ebn0=(3.0, 3.0, 2.75, 2.75)),
    Case("default", 6, 3.0, (1, 4, 8, 12), phase_ebn0=(3.0, 3.0, 2.75, 2.75), gf_m_max=6),
    Case("gf16", 4, 12.0, (1, 3, 6, 10)),
    Case("gf16", 5, 6.0, (1, 3, 6, 10), phase_ebn0=(6.0, 6.0, 5.75, 5.5)),
    Case("gf16", 6, 5.5, (1, 3, 6, 10)),
    Case("gf16", 6, 5.5, (1, 3, 6, 10), gf_m_max=6),
    Case("drops", 4, 6.0, (1, 3, 6, 10)),
    Case("drops", 5, 6.0, (1, 3, 6, 10)),
    Case("drops", 6, 6.0, (1, 3, 6, 10)),
    Case("drops", 6, 6.0, (1, 3, 6, 10), gf_m_max=6),
    Case("z16", 4, 4.0, (1, 2, 4, 8)),
    Case("z16", 5, 4.0, (1, 2, 4, 8)),
    Case("z16", 6, 4.0, (1, 2, 4, 8)),
    Case("z16", 6, 4.0, (1, 2, 4, 8), gf_m_max=6),
    Case("gf32", 6, 7.0, (1, 3, 6, 10), gf_m_max=6, passes=2, restarts=3, erased=(15,), erased_share=0.25),
    Case("gf64", 6, 12.0, (1, 3, 6, 10), gf_m_max=6, passes=2, restarts=3, erased=(7,), erasure_weight=8.0,
         erased_share=0.25),
    Case("z16_gf64", 6, 10.0, (1, 2, 4, 8), gf_m_max=6, passes=2, restarts=3, erased=(7,), erasure_weight=8.0,
         erased_share=0.25),
    Case("drops_gf64", 6, 12.0, (1, 3, 6, 10), gf_m_max=6, passes=2, restarts=3, name_symbols=True),
    Case("default", 5, 3.0, (1, 2, 4, 8), seed=3, phase_ebn0=(3.0, 2.75, 2.5, 2.25), schedule=LAYERED),
    Case("gf16", 5, 6.0, (1, 2, 5, 10), seed=3, phase_ebn0=(6.0, 5.5, 5.25, 5.0), schedule=LAYERED),
    Case("gf64", 6, 12.0, (1, 3, 6, 10), gf_m_max=6, passes=2, restarts=3, erased=(7,), erasure_weight=8.0,
         erased_share=0.25, schedule=LAYERED),
)

# builds each image is checked against: (lanes, edges, MSG_W, GF_M_MAX)
BUILDS = {
    "default": (16, 6144, 5, 4),
    "l8": (8, 2048, 4, 4),
    "l32": (32, 12288, 6, 4),
    "m6": (16, 6144, 6, 6),
    "m4": (16, 2048, 4, 4),
}


def design_tables(name, msg_w, ebn0_db, phase_start, seed=1, phase_ebn0=None, passes=6, restarts=10, name_symbols=False,
                  erased=(), erasure_weight=1.0, erased_share=1.0, schedule=FLOODING):
    """Profile, phase tables and frontend tables of one design point, at the profile's smallest field limit."""
    profile, _ = codes.PROFILES[name]()
    profile.phase_start = tuple(phase_start)
    profile.schedule = schedule
    designer = Designer(profile, msg_w, ebn0_db, seed=seed, passes=passes, restarts=restarts, name_symbols=name_symbols,
                        erased=erased, erasure_weight=erasure_weight, erased_share=erased_share, schedule=schedule)
    phase_tables = designer.design(phase_start, phase_ebn0)
    tables = [image.PhaseTables(**t) for t in phase_tables]
    frontend = image.FrontendTables(**designer.frontend.tables)
    return profile, tables, frontend


def _design(key):
    return key, design_tables(*key)


def case_image(case, profile, tables, frontend):
    # the case names the schedule, also for tables read from an image that predates it
    profile.schedule = case.schedule
    tables, frontend = image.with_field_limit(tables, frontend, profile.m, case.gf_m_max)
    return image.write_profile_image(profile, tables, frontend, case.msg_w, case.gf_m_max)


def design_image(case):
    profile, tables, frontend = design_tables(*case.design_key())
    return profile, case_image(case, profile, tables, frontend)


def file_name(name, msg_w, gf_m_max=4, schedule=FLOODING):
    limit = "" if gf_m_max == 4 else f"_g{gf_m_max}"
    layered = "_layered" if schedule == LAYERED else ""
    return f"{name}_w{msg_w}{limit}{layered}.img"


def case_file(case):
    return file_name(case.name, case.msg_w, case.gf_m_max, case.schedule)


def builds_accepting(data):
    accepted = []
    for build, (lanes, edges, msg_w, gf_m_max) in BUILDS.items():
        if not image.image_errors(data, lanes, edges, msg_w, gf_m_max):
            accepted.append(build)
    return accepted


# tables of a committed image, for rewriting it in the current layout
VERSION1_HEADER = 256
VERSION1_LABEL_ROWS = 16
VERSION1_FE = ("t1", "t2", "t3", "comb")


def _read_version1(data, msg_w):
    """Profile and tables of a version 1 image (labels index 16 rows by value, 4-bit VN_DEC)."""
    header = bytes(data[:VERSION1_HEADER]) + bytes(image.HEADER_BYTES - VERSION1_HEADER)
    profile = image._parse_header(header)
    q = 1 << msg_w
    shapes = {
        "cn_mul": ((VERSION1_LABEL_ROWS, q), msg_w),
        "cn_conv": ((q, q), msg_w),
        "cn_inv": ((VERSION1_LABEL_ROWS, q), msg_w),
        "ch2msg": ((image.CHANNEL_INDICES,), msg_w),
        "vn_a": ((image.CHANNEL_INDICES, q), msg_w),
        "vn_b": ((q, q), msg_w),
        "vn_dec": ((q, q), 4),
    }
    offset = VERSION1_HEADER
    phases = []
    for _ in range(image.PHASES):
        tables = {}
        for name, (shape, width) in shapes.items():
            values, offset = image._unpack_table(data, offset, int(np.prod(shape)), width)
            tables[name] = values.reshape(shape)
        # row h - 1 holds label h in the current layout
        for name in ("cn_mul", "cn_inv"):
            tables[name] = tables[name][1:]
        phases.append(image.PhaseTables(**tables))
    fe = {}
    for name, shape in image.frontend_layout(4):
        values, offset = image._unpack_table(data, offset, int(np.prod(shape)), image.FE_WIDTH)
        fe[name] = values.reshape(shape)
    return profile, phases, image.FrontendTables(**fe)


def tables_of_image(data, msg_w):
    """Profile and tables of a committed image of either version."""
    if data[1] == 1:
        return _read_version1(data, msg_w)
    return image.read_profile_image(data, msg_w)


def relayout_image(case, folder):
    """The case rewritten from the tables of its own image, or of its field limit 4 twin."""
    for name in (case_file(case), file_name(case.name, case.msg_w, schedule=case.schedule)):
        path = folder / name
        if path.exists():
            profile, tables, frontend = tables_of_image(path.read_bytes(), case.msg_w)
            return profile, case_image(case, profile, tables, frontend)
    raise FileNotFoundError(f"no image to take the tables of {case_file(case)} from")


def write_readme(rows):
    lines = [
        "Generated test cases",
        "====================",
        "",
        "Every file here is written by ``python3 -m tabdesign.build_cases``, run from",
        "``dv/``. The profile images hold the profile header, four phase images and the",
        "frontend image in the layout of the interface specification (profile format",
        "version 2), designed for the Eb/N0 given below. The same command rewrites them",
        "all, and with ``--relayout`` it rewrites them from the tables of the images",
        "present, without a design run, after a change of the image layout.",
        "",
        "A file name gives the profile and the message width, and ``_g6`` marks an",
        "image for field limit 6 (the wide-field build). Up to GF(16) such an image",
        "holds the same tables as its field limit 4 twin, with more padding rows.",
        "``_layered`` marks a layered image, written in profile format version 3 with",
        "schedule byte 1, whose tables are designed for the layered schedule. The",
        "flooding images stay at version 2, which has no schedule byte.",
        "",
        ".. list-table::",
        "   :header-rows: 1",
        "",
        "   * - file",
        "     - code",
        "     - MSG_W",
        "     - field limit",
        "     - schedule",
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
            f"   * - ``{case_file(case)}``",
            f"     - {code}",
            f"     - {case.msg_w}",
            f"     - {case.gf_m_max}",
            f"     - {SCHEDULE_NAMES[case.schedule]}",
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
        "``gf32`` and ``gf64`` are the GF(32) and GF(64) profiles of the wide-field",
        "build. ``z16_gf64`` is ``z16`` over GF(64), and ``drops_gf64`` is ``drops``",
        "over GF(64) with parity column 11 punctured by its puncture mask. These four",
        "are designed with two refinement passes a phase and the best of three starts,",
        "where the others take six passes and ten starts. The last phase of",
        "``drops_gf64`` gives every symbol a check-to-variable letter of its own",
        "(``name_symbols``), because its punctured column has no channel to separate",
        "two symbols that share one. ``gf32``, ``gf64`` and ``z16_gf64`` are designed",
        "both as sent and with their last parity column erased (``erased``), so that",
        "they decode when a job punctures that column with a tail of Z symbols.",
        "",
        "The layered images are designed with density evolution of the layered",
        "schedule. ``gf64`` takes the design options of its flooding twin, and the",
        "phase starts, phase Eb/N0 and seed of ``default`` and ``gf16`` come from",
        "scans of layered designs (``dv/tabdesign/README.rst``).",
        "",
    ]
    (CASES_DIR / "README.rst").write_text("\n".join(lines))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", help="profile names to rebuild")
    parser.add_argument("--out", type=Path, default=CASES_DIR)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--readme-only", action="store_true", help="rewrite README.rst from the images present")
    parser.add_argument("--relayout", action="store_true",
                        help="rewrite the images from the tables of the committed ones, without a design run")
    args = parser.parse_args(argv)
    args.out.mkdir(parents=True, exist_ok=True)
    rows = []
    cases = [] if args.readme_only else [case for case in CASES if not args.only or case.name in args.only]
    def write(case, data):
        name = case_file(case)
        errors = image.image_errors(data, 16, 12288, case.msg_w, case.gf_m_max)
        if errors:
            print(f"{name}: header breaks {errors}", file=sys.stderr)
            return False
        (args.out / name).write_bytes(data)
        print(f"{name}: {len(data)} bytes", flush=True)
        return True

    if args.relayout:
        for case in cases:
            if not write(case, relayout_image(case, CASES_DIR)[1]):
                return 1
    else:
        # every design point once, its images written as soon as it is done
        keys = list(dict.fromkeys(case.design_key() for case in cases))
        with multiprocessing.Pool(max(1, min(args.jobs, len(keys)))) as pool:
            for key, designed in pool.imap_unordered(_design, keys):
                for case in cases:
                    if case.design_key() == key and not write(case, case_image(case, *designed)):
                        return 1

    # the table lists every case, rebuilt now or before
    if args.out == CASES_DIR:
        for case in CASES:
            data = (args.out / case_file(case)).read_bytes()
            profile = image.read_profile_image(data, case.msg_w, case.gf_m_max)[0]
            rows.append((case, profile, builds_accepting(data)))
        write_readme(rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
