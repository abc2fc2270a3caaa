"""Check the sum-product reference against a per-edge decoder: python3 -m accuracy.check_sumproduct (from dv/)."""

import sys

import galois
import numpy as np

from klmodel import image

from tabdesign import channel, codes, gf
from tabdesign.build_cases import CASES_DIR, file_name

from . import sumproduct
from .sumproduct import FLOOR, SumProduct

ITERATIONS = 20


def butterfly(values):
    """Textbook in-place Walsh-Hadamard butterfly over the last axis, bit 0 first."""
    values = values.copy()
    size = values.shape[-1]
    step = 1
    while step < size:
        shaped = values.reshape(values.shape[:-1] + (size // (2 * step), 2, step))
        low = shaped[..., 0, :].copy()
        high = shaped[..., 1, :]
        shaped[..., 0, :] = low + high
        shaped[..., 1, :] = low - high
        step *= 2
    return values


def edge_by_edge(profile, posterior, max_iter, totals):
    """Flooding sum-product with one pass per edge, the form the reference is checked against."""
    field = gf.field(profile.m)
    q, z = field.q, profile.z
    graph = sumproduct.codes_graph(profile)
    shifts, labels, columns = graph["shift"], graph["label"], graph["column"]
    count = len(labels)
    positions = np.arange(z)
    symbol_of = columns[:, None] * z + (positions[None, :] + shifts[:, None]) % z

    log_channel = np.log(np.maximum(posterior, FLOOR))
    decisions_out = np.argmax(posterior, axis=-1)
    iterations_out = np.full(posterior.shape[0], max_iter)
    alive = np.arange(posterior.shape[0])
    v2c = posterior[:, symbol_of, :]
    for iteration in range(1, max_iter + 1):
        # check nodes
        c2v = np.empty_like(v2c)
        for members in graph["rows"]:
            spectra = [butterfly(v2c[:, e][..., field.mul[field.inv[labels[e]]]]) for e in members]
            prefix = [np.ones_like(spectra[0])]
            for spectrum in spectra[:-1]:
                prefix.append(prefix[-1] * spectrum)
            suffix = np.ones_like(spectra[0])
            for k in range(len(members) - 1, -1, -1):
                extrinsic = butterfly(prefix[k] * suffix) / q
                extrinsic = np.maximum(extrinsic, FLOOR)
                extrinsic /= extrinsic.sum(axis=-1, keepdims=True)
                c2v[:, members[k]] = extrinsic[..., field.mul[labels[members[k]]]]
                suffix = suffix * spectra[k]

        # variable nodes
        total = log_channel.copy()
        logs = np.log(np.maximum(c2v, FLOOR))
        at_symbol = np.zeros_like(logs)
        for e in range(count):
            at_symbol[:, e] = np.roll(logs[:, e], shifts[e], axis=1)
            total[:, columns[e] * z : (columns[e] + 1) * z] += at_symbol[:, e]
        for e in range(count):
            extrinsic = total[:, columns[e] * z : (columns[e] + 1) * z] - at_symbol[:, e]
            extrinsic -= extrinsic.max(axis=-1, keepdims=True)
            message = np.exp(extrinsic)
            message /= message.sum(axis=-1, keepdims=True)
            v2c[:, e] = np.roll(message, -shifts[e], axis=1)
        decisions = np.argmax(total, axis=-1)

        done = ~codes.syndrome(profile, decisions).any(axis=1)
        if iteration == max_iter:
            done[:] = True
        decisions_out[alive[done]] = decisions[done]
        iterations_out[alive[done]] = iteration
        totals[alive[done]] = total[done]
        alive = alive[~done]
        if alive.size == 0:
            break
        v2c, log_channel = v2c[~done], log_channel[~done]
    return decisions_out, iterations_out


def image_profile(name, msg_w, gf_m_max):
    data = (CASES_DIR / file_name(name, msg_w, gf_m_max)).read_bytes()
    return image.read_profile_image(data, msg_w, gf_m_max)[0]


def gf32_z16_profile():
    info_rows = [[0, 1, 2], [1, 2, 3], [0, 3], [2, 3]]
    return codes.build_profile(5, 16, 4, info_rows, seed=19)[0]


# profile, frames, Eb/N0 (dB) near the waterfall, so that some frames fail
CASES = (
    ("z16", lambda: image_profile("z16", 5, 4), 60, 2.0),
    ("default", lambda: image_profile("default", 5, 4), 8, 1.4),
    ("drops", lambda: image_profile("drops", 5, 4), 30, 3.0),
    ("gf16", lambda: image_profile("gf16", 5, 4), 10, 2.0),
    ("gf32, Z = 16", gf32_z16_profile, 40, 1.5),
    ("z16_gf64", lambda: image_profile("z16_gf64", 6, 6), 30, 1.5),
    ("drops_gf64", lambda: image_profile("drops_gf64", 6, 6), 12, 3.0),
)


def check_field():
    """The field tables of the reference against galois, with the polynomials of the design."""
    ok = True
    for m in range(2, 7):
        field = gf.field(m)
        reference = galois.GF(2**m, irreducible_poly=galois.Poly.Int(gf.POLYNOMIALS[m]))
        letters = reference(np.arange(field.q))
        ok &= np.array_equal(field.mul, np.array(letters[:, None] * letters[None, :], dtype=np.int64))
        ok &= np.array_equal(field.inv[1:], np.array(letters[1:] ** -1, dtype=np.int64))
    print(f"multiplication and inverse tables of GF(4) to GF(64) against galois: {'pass' if ok else 'FAIL'}", flush=True)
    return ok


def check_transform(rng):
    """The transform is bit-exact with the butterfly and equals the Hadamard matrix."""
    ok = True
    for m in range(1, 7):
        q = 1 << m
        values = rng.random((3, 5, q))
        ours = sumproduct.walsh_hadamard(values)
        signs = 1.0 - 2.0 * (np.array([[bin(i & j).count("1") & 1 for j in range(q)] for i in range(q)]))
        ok &= np.array_equal(ours, butterfly(values)) and np.allclose(ours, values @ signs)
    print(f"transform against the butterfly and the Hadamard matrix: {'pass' if ok else 'FAIL'}", flush=True)
    return ok


def main():
    rng = np.random.default_rng(23)
    failed = not check_field()
    failed |= not check_transform(rng)
    for name, build, frames, ebn0 in CASES:
        profile = build()
        information = rng.integers(0, 1 << profile.m, size=(frames, profile.k))
        codewords = codes.encode(profile, information)
        sigma = channel.noise_sigma(ebn0, profile.k / profile.n)
        samples, _ = channel.symbol_samples(codewords, profile.m, sigma, rng)
        posterior = channel.quantized_posterior(samples, profile.m, sigma)

        our_totals, their_totals = np.empty_like(posterior), np.empty_like(posterior)
        ours, our_iterations = SumProduct(profile).decode(posterior, ITERATIONS, our_totals)
        theirs, their_iterations = edge_by_edge(profile, posterior, ITERATIONS, their_totals)
        same = np.array_equal(ours, theirs) and np.array_equal(our_iterations, their_iterations)
        exact = np.array_equal(our_totals, their_totals)
        errors = int((ours[:, : profile.k] != information).any(axis=1).sum())

        # a case whose frames all decode alike in one iteration would prove little
        varied = 0 < errors < frames and len(set(our_iterations.tolist())) > 2
        ok = same and exact and varied
        failed |= not ok
        print(
            f"GF({1 << profile.m}) {name}, {frames} frames at {ebn0} dB: {errors} frame errors, "
            f"iterations {our_iterations.min()} to {our_iterations.max()}, "
            f"decisions and iterations {'equal' if same else 'DIFFER'}, "
            f"a-posteriori values {'bit-exact' if exact else 'DIFFER'}{'' if varied else ', too few failures'}: "
            f"{'pass' if ok else 'FAIL'}",
            flush=True,
        )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
