"""Sanity decode of every generated image in the model: python3 -m tabdesign.check_cases (from dv/)."""

import sys

import numpy as np

from klmodel import decoder, frontend, image, ratematch

from . import channel, codes
from .build_cases import CASES, CASES_DIR, case_file

FRAMES = 40
MARGIN_DB = 2.0


def confusions(sent, decided, shown=3):
    """The commonest sent and decided symbol pairs among wrong symbols, for the failure message."""
    wrong = sent != decided
    if not wrong.any():
        return ""
    pairs, counts = np.unique(np.stack([sent[wrong], decided[wrong]]), axis=1, return_counts=True)
    order = np.argsort(-counts, kind="stable")[:shown]
    listed = ", ".join(f"{pairs[0, i]} as {pairs[1, i]} ({counts[i]})" for i in order)
    return f" ({int(wrong.sum())} wrong symbols: {listed})"


def decode_frames(profile, tables, fe_tables, ebn0_db, rng, erased):
    """FRAMES random codewords at ebn0_db, half of them shortened, decoded with the erased symbols."""
    sigma = channel.noise_sigma(ebn0_db, profile.k / profile.n)
    information = rng.integers(0, 1 << profile.m, size=(FRAMES, profile.k))
    shortened = profile.k // 4
    information[FRAMES // 2 :, profile.k - shortened :] = 0
    codewords = codes.encode(profile, information)
    samples, _ = channel.symbol_samples(codewords, profile.m, sigma, rng)
    indices = frontend.channel_indices(samples, fe_tables, profile.m)
    indices[FRAMES // 2 :, profile.k - shortened : profile.k] = profile.known_zero
    indices[:, erased] = profile.erasure
    return codewords, decoder.decode(profile, tables, indices, 20)


def run_checks(chosen, check, seed_offset, suffix=""):
    """Check each chosen case, print a line for it and a count; the exit code."""
    failures = 0
    for number, case in chosen:
        problems = check(case, seed=number * 10 + case.msg_w + seed_offset)
        status = "ok" if not problems else "FAIL " + "; ".join(problems)
        print(f"{case_file(case)}{suffix}: {status}", flush=True)
        failures += bool(problems)
    print(f"{len(chosen) - failures} passed, {failures} failed")
    return 1 if failures else 0


def check(case, seed):
    name, msg_w, ebn0_db = case.name, case.msg_w, case.ebn0_db
    data = (CASES_DIR / case_file(case)).read_bytes()
    profile, tables, fe_tables = image.read_profile_image(data, msg_w, case.gf_m_max)
    built, _ = codes.PROFILES[name]()
    problems = []
    errors = image.image_errors(data, 16, 12288, msg_w, case.gf_m_max)
    if errors:
        problems.append(f"header breaks {errors}")
    if profile.circulants != built.circulants or profile.col_order != built.col_order:
        problems.append("profile differs from its generator")
    if profile.schedule != case.schedule:
        problems.append(f"schedule byte {profile.schedule}, the case has {case.schedule}")
    if image.write_profile_image(profile, tables, fe_tables, msg_w, case.gf_m_max) != data:
        problems.append("image does not survive a read and write")

    # random codewords well above the design point
    rng = np.random.default_rng(seed)
    codewords, result = decode_frames(profile, tables, fe_tables, ebn0_db + MARGIN_DB, rng,
                                      ratematch.punctured(profile, 0, 0))
    wrong = (result.decisions != codewords).any(axis=1)
    if not result.converged.all() or wrong.any():
        problems.append(
            f"{int((~result.converged).sum())} of {FRAMES} frames not converged, {int(wrong.sum())} wrong"
            f"{confusions(codewords, result.decisions)}"
        )

    # a frame of nothing but erasures except known zeros must not claim success wrongly
    erased = np.full((1, profile.n), profile.erasure)
    result = decoder.decode(profile, tables, erased, 3)
    if result.converged[0] and result.decisions.any():
        problems.append("all-erasure frame converged to a nonzero word")
    return problems


def main():
    # optional image names: check only these, or with --skip all but these
    names = sys.argv[1:]
    skip = bool(names) and names[0] == "--skip"
    names = set(names[1:] if skip else names)
    unknown = names - {case_file(case) for case in CASES}
    if unknown:
        print(f"no such case: {', '.join(sorted(unknown))}")
        return 1
    chosen = [(number, case) for number, case in enumerate(CASES)
              if not names or (case_file(case) in names) != skip]
    return run_checks(chosen, check, 0)


if __name__ == "__main__":
    sys.exit(main())
