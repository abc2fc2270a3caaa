"""Decode every GF(32) and GF(64) image with a parity column punctured: python3 -m tabdesign.check_punctured (from dv/)."""

import sys

import numpy as np

from klmodel import image, ratematch

from . import codes
from .build_cases import CASES, CASES_DIR, case_file
from .check_cases import FRAMES, MARGIN_DB, confusions, decode_frames, run_checks

# the frontend saturates well below this, so its channel indices are those without noise
NOISELESS_DB = 30.0


def punctured_columns(case, profile):
    """Columns erased in the decode: the profile's puncture mask and a tail of whole parity columns."""
    tail = len(case.erased) * profile.z
    mask = ratematch.punctured(profile, 0, tail)
    columns = sorted({int(c) for c in np.flatnonzero(mask) // profile.z})
    return mask, columns


def check(case, seed):
    data = (CASES_DIR / case_file(case)).read_bytes()
    profile, tables, fe_tables = image.read_profile_image(data, case.msg_w, case.gf_m_max)
    mask, columns = punctured_columns(case, profile)
    expected = sorted(set(case.erased) | {c for c in range(profile.nb) if profile.puncture_mask >> c & 1})
    problems = []
    if not columns or columns != expected or min(columns) < profile.nb - profile.mb:
        return [f"columns {columns} punctured, designed for parity columns {expected}"]

    rng = np.random.default_rng(seed)
    for ebn0 in (case.ebn0_db + MARGIN_DB, NOISELESS_DB):
        codewords, result = decode_frames(profile, tables, fe_tables, ebn0, rng, mask)
        wrong = (result.decisions != codewords).any(axis=1)
        if not result.converged.all() or wrong.any():
            problems.append(
                f"{ebn0:g} dB: {int((~result.converged).sum())} of {FRAMES} frames not converged, {int(wrong.sum())} wrong"
                f"{confusions(codewords[:, mask], result.decisions[:, mask])}"
            )
    return problems


def main():
    # optional image names: check only these, or with --skip all but these
    names = sys.argv[1:]
    skip = bool(names) and names[0] == "--skip"
    names = set(names[1:] if skip else names)
    wide = [(number, case) for number, case in enumerate(CASES) if codes.PROFILES[case.name]()[0].m >= 5]
    unknown = names - {case_file(case) for _, case in wide}
    if unknown:
        print(f"no such GF(32) or GF(64) case: {', '.join(sorted(unknown))}")
        return 1
    chosen = [(number, case) for number, case in wide if not names or (case_file(case) in names) != skip]
    if not chosen:
        print("no GF(32) or GF(64) case chosen")
        return 1
    return run_checks(chosen, check, 1000, " punctured")


if __name__ == "__main__":
    sys.exit(main())
