"""Self-test of the model: python3 -m klmodel.selftest (exit 1 on any mismatch)."""

import sys
from pathlib import Path

import galois
import numpy as np

from . import crc, decoder, encoder, formats, frontend, gf, image, ratematch
from .job import Block, Memory

failures = []


def expect(condition, message):
    if not condition:
        failures.append(message)
        print(f"FAIL {message}", flush=True)


def galois_field(m):
    return galois.GF(2**m, irreducible_poly=galois.Poly.Int(gf.POLYNOMIALS[m]))


def parity_check_matrix(profile):
    field = galois_field(profile.m)
    z = profile.z
    h = np.zeros((profile.mb * z, profile.n), dtype=np.int64)
    for row, column, shift, label in profile.circulants:
        for offset in range(z):
            h[row * z + offset, column * z + (offset + shift) % z] = label
    return field(h)


def test_field():
    # known answers of the wide fields, worked by hand from the polynomials
    gf32 = gf.field(5)
    expect(gf.POLYNOMIALS[5] == 0b100101 and gf.POLYNOMIALS[6] == 0b1000011, "wide field polynomials")
    expect(gf32.power(5) == 0b00101, "alpha^5 = alpha^2 + 1 in GF(32)")
    expect(int(gf32.mul(0b10000, 2)) == 0b00101, "x^4 x in GF(32)")
    expect(int(gf32.mul(19, 6)) == 5, "(x^4 + x + 1)(x^2 + x) = x^2 + 1 in GF(32)")
    expect(int(gf32.inv(2)) == 18, "1 / x = x^4 + x in GF(32)")
    gf64 = gf.field(6)
    expect(gf64.power(6) == 0b000011, "alpha^6 = alpha + 1 in GF(64)")
    expect(int(gf64.mul(0b100000, 2)) == 0b000011, "x^5 x in GF(64)")
    expect(int(gf64.mul(33, 10)) == 5, "(x^5 + 1)(x^3 + x) = x^2 + 1 in GF(64)")
    expect(int(gf64.inv(2)) == 33, "1 / x = x^5 + 1 in GF(64)")
    for m, text in ((5, "x^5 + x^2 + 1"), (6, "x^6 + x + 1")):
        reference = galois_field(m)
        expect(str(reference.irreducible_poly) == text, f"galois GF(2^{m}) polynomial {reference.irreducible_poly}")
        expect(reference.is_primitive_poly, f"GF(2^{m}) polynomial not primitive")
        powers = {gf.field(m).power(k) for k in range(1, 1 << m)}
        expect(len(powers) == (1 << m) - 1, f"alpha does not generate GF(2^{m})")

    for m in (2, 3, 4, 5, 6):
        reference = galois_field(m)
        ours = gf.field(m)
        q = 1 << m
        a, b = np.meshgrid(np.arange(q), np.arange(q), indexing="ij")
        expect(
            np.array_equal(ours.mul_table, np.array(reference(a) * reference(b))),
            f"GF(2^{m}) multiplication",
        )
        nonzero = np.arange(1, q)
        expect(
            np.array_equal(ours.inv_table[1:], np.array(reference(nonzero) ** -1)),
            f"GF(2^{m}) inverse",
        )


def test_image(rng):
    # sizes of the interface specification, in 256-bit words
    sizes = {(4, 4): (13, 24, 150), (5, 4): (42, 76, 150), (6, 4): (144, 256, 150), (6, 6): (288, 288, 198)}
    for (msg_w, gf_m_max), (cn, vn, fe) in sizes.items():
        expect(image.set_words(msg_w, gf_m_max) == (cn, vn), f"set words at MSG_W {msg_w} GF_M_MAX {gf_m_max}")
        expect(image.frontend_words(gf_m_max) == fe, f"frontend words at GF_M_MAX {gf_m_max}")
        size = 288 + 32 * (4 * (cn + vn) + fe)
        expect(image.image_size(msg_w, gf_m_max) == size, f"image size at MSG_W {msg_w} GF_M_MAX {gf_m_max}")

    for msg_w, gf_m_max in sorted(sizes):
        for _ in range(3):
            m = int(rng.integers(2, gf_m_max + 1))
            profile, phases, fe, data = image.random_image(rng, msg_w=msg_w, gf_m_max=gf_m_max, m=m, z=64, mb=4, nb=8)
            expect(len(data) == image.image_size(msg_w, gf_m_max), f"image size at MSG_W {msg_w}")
            errors = image.image_errors(data, msg_w=msg_w, gf_m_max=gf_m_max)
            expect(not errors, f"random profile refused: {errors}")
            expect(data[1] == 2 and data[256] == msg_w and data[257] == gf_m_max, "version and layout bytes")
            back, phases_back, fe_back = image.read_profile_image(data, msg_w, gf_m_max)
            expect(back == profile, "profile round trip")
            for ours, theirs in zip(phases, phases_back):
                for name in ours.__dict__:
                    expect(np.array_equal(getattr(ours, name), getattr(theirs, name)), f"{name} round trip")
            for name in fe.__dict__:
                expect(np.array_equal(getattr(fe, name), getattr(fe_back, name)), f"{name} round trip")

            # bit layout: CN_MUL row 0 (label 1) first, VN_DEC entries of GF_M_MAX bits last in the phase
            q = 1 << msg_w
            first = int.from_bytes(data[288:296], "little")
            expect(first & (q - 1) == phases[0].cn_mul[0, 0], "CN_MUL entry 0 at bit 0")
            expect((first >> msg_w) & (q - 1) == phases[0].cn_mul[0, 1], "CN_MUL entry 1 at bit W")
            cn, vn = sizes[(msg_w, gf_m_max)][:2]
            dec_words = -(-q * q * gf_m_max // 256)
            dec = 288 + 32 * (cn + vn - dec_words)
            entries = int.from_bytes(data[dec : dec + 8], "little")
            mask = (1 << gf_m_max) - 1
            expect(entries & mask == phases[0].vn_dec[0, 0] and (entries >> gf_m_max) & mask == phases[0].vn_dec[0, 1],
                   f"VN_DEC entries of {gf_m_max} bits")
            fe_start = 288 + 32 * 4 * (cn + vn)
            comb = fe_start + 32 * (sizes[(msg_w, gf_m_max)][2] - 96)
            expect(int(data[comb]) & 0x3F == fe.comb[0, 0], "COMB last in the frontend image")

    # every rule refuses
    profile, phases, fe, data = image.random_image(rng, msg_w=5, m=2, z=128, mb=8, nb=16, info_degrees=3)
    broken = {
        0: 0x4C,
        1: 1,
        2: 5,
        3: 24,
        4: 1,
        5: 8,
        6: 0,
        7: 3,
        8: 2,
        12: 64,
        13: 70,
        256: 6,
        257: 6,
    }
    expect(not image.image_errors(data, msg_w=5, gf_m_max=4), "good image refused")
    for offset, value in broken.items():
        bad = bytearray(data)
        bad[offset] = value
        expect(image.image_errors(bytes(bad), msg_w=5, gf_m_max=4), f"header byte {offset} = {value} accepted")
    for offset, value in {1: 1, 256: 7, 257: 5, 2: 5}.items():
        bad = bytearray(data)
        bad[offset] = value
        expect(image.image_errors(bytes(bad)), f"header byte {offset} = {value} accepted without a build")
    expect(image.image_errors(data, msg_w=6, gf_m_max=4), "MSG_W 5 image accepted at MSG_W 6")
    expect(image.image_errors(data, msg_w=5, gf_m_max=6), "field limit 4 image accepted at field limit 6")
    bad = bytearray(data)
    bad[15] = 0x80 if profile.nb < 16 else 0
    if profile.nb < 16:
        expect(image.image_errors(bytes(bad)), "puncture mask above Nb accepted")
    bad = bytearray(data)
    bad[16 + 3] = 0
    expect(image.image_errors(bytes(bad)), "label 0 accepted")
    bad = bytearray(data)
    bad[208], bad[209] = bad[209], bad[209]
    expect(image.image_errors(bytes(bad)), "column-order list with a repeat accepted")
    expect(image.image_errors(data, lanes=16, edges=4096), "C Z above EDGES accepted")

    # schedule byte of version 3, ignored in version 2
    expect(data[1] == 2 and data[258] == 0 and profile.schedule == 0, "flooding as version 2 by default")
    current = image.write_profile_image(profile, phases, fe, 5, version=3)
    expect(current[1] == 3 and current[2:] == data[2:], "version 3 flooding differs in the version alone")
    expect(not image.image_errors(current, msg_w=5, gf_m_max=4), "version 3 flooding image refused")
    for version in (0, 1, 4, 255):
        bad = bytearray(current)
        bad[1] = version
        expect(image.image_errors(bytes(bad), msg_w=5, gf_m_max=4) == ["version"], f"version {version} accepted")
    for value, accepted in ((0, True), (1, True), (2, False), (255, False)):
        bad = bytearray(current)
        bad[258] = value
        errors = image.image_errors(bytes(bad), msg_w=5, gf_m_max=4)
        expect(not errors if accepted else errors == ["schedule"], f"schedule byte {value}: {errors}")
        old = bytearray(bad)
        old[1] = 2
        errors = image.image_errors(bytes(old), msg_w=5, gf_m_max=4)
        expect(not errors and image.read_profile_image(bytes(old), 5)[0].schedule == 0,
               f"version 2 image with byte 258 = {value}: {errors}")
    layered = image.Profile(**{**profile.__dict__, "schedule": 1})
    written = image.write_profile_image(layered, phases, fe, 5)
    expect(written[258] == 1 and written[:258] == current[:258] and written[259:] == current[259:],
           "schedule 1 changes byte 258 alone")
    expect(image.read_profile_image(written, 5)[0] == layered, "schedule round trip")

    # m against the field limit of the wide build
    for m, accepted in ((5, True), (6, True)):
        profile, _, _, wide = image.random_image(rng, msg_w=6, gf_m_max=6, m=m, z=64, mb=4, nb=8)
        expect(not image.image_errors(wide, msg_w=6, gf_m_max=6), f"GF(2^{m}) image refused at field limit 6")
        expect(image.image_errors(wide, msg_w=6, gf_m_max=4), f"GF(2^{m}) image accepted at field limit 4")
    bad = bytearray(wide)
    bad[2] = 7
    expect(image.image_errors(bytes(bad), msg_w=6, gf_m_max=6), "m = 7 accepted at field limit 6")
    bad = bytearray(wide)
    bad[16 + 3] = 64
    expect(image.image_errors(bytes(bad), msg_w=6, gf_m_max=6), "label 64 accepted in GF(64)")


def test_crc():
    message = np.array([[(byte >> (7 - i)) & 1 for byte in b"123456789" for i in range(8)]])
    expect(int(crc.crc_bits(message, 16)[0]) == 0x31C3, "CRC-16 check value")
    expect(int(crc.crc_bits(message, 24)[0]) == 0xCDE703, "CRC-24 check value")
    stream = crc.append(np.concatenate([message, np.zeros((1, 24), dtype=np.int64)], axis=1), 24)
    received, computed = crc.check(stream, 24)
    expect(received[0] == computed[0] == 0xCDE703, "CRC-24 field round trip")


def test_encoder(rng):
    cases = [dict(m=2, z=128, mb=8, nb=16, info_degrees=3, balanced=True)]
    cases += [dict(m=int(m), z=int(z), mb=int(mb), nb=int(nb)) for m, z, mb, nb in
              [(3, 32, 4, 12), (4, 64, 4, 12), (2, 16, 3, 9), (4, 16, 8, 16), (3, 48, 2, 6),
               (5, 64, 4, 12), (6, 32, 4, 8), (5, 16, 8, 16), (6, 128, 8, 16)]]
    for options in cases:
        profile = image.random_profile(rng, lanes=16, edges=12288, **options)
        h = parity_check_matrix(profile)
        for s in (0, 1, profile.z + 3):
            info = rng.integers(0, 1 << profile.m, size=(4, profile.k - s))
            codeword = encoder.encode(profile, info, s)
            field = galois_field(profile.m)
            syndrome = h @ field(codeword.T)
            expect(not np.any(syndrome), f"H c != 0 for {options} S {s}")
            expect(not np.any(codeword[:, profile.k - s : profile.k]), "shortened symbols not zero")
            expect(np.array_equal(codeword[:, : profile.k - s], info), "systematic part")
            graph = decoder.Graph(profile)
            expect(not graph.syndrome(codeword).any(), "model syndrome of a codeword")
            noisy = codeword.copy()
            noisy[:, rng.integers(profile.n, size=4)] ^= 1
            ours = graph.syndrome(noisy)
            theirs = np.array(h @ field(noisy.T)).T
            expect(np.array_equal(ours, theirs), "model syndrome against galois")


def test_ratematch(rng):
    profile = image.random_profile(rng, m=2, z=128, mb=8, nb=16, info_degrees=3, balanced=True)
    n, k = profile.n, profile.k
    expect(ratematch.circular_buffer(profile, 0, 0).size == n, "T without rate matching")
    t = ratematch.circular_buffer(profile, 1007, 1023).size
    expect(t == n - 1007 - 1023 == 18, "T with S 1007 and P 1023")
    masked = image.random_profile(rng, m=2, z=128, mb=8, nb=16, info_degrees=3, puncture_mask=0b11)
    buffer = ratematch.circular_buffer(masked, 10, 5)
    expect(buffer.size == n - 256 - 10 - 5 and buffer[0] == 256, "puncture mask")
    sent = ratematch.transmission(profile, 0, 1023, 1020, 12)
    expect(list(sent[:4]) == [1020, 1021, 1022, 1023] and sent[4] == 1024 and sent[5] == 0, "wrap")
    expect(ratematch.field_errors(profile, 1024, 0, 0, 1) == ["S"], "S = K refused")
    expect(ratematch.field_errors(profile, k - 1, n - k, 0, 1) == [], "T = 1 accepted")
    expect(ratematch.field_errors(profile, k - 1, n - k, 1, 1) == ["K0"], "K0 = T refused")
    expect(ratematch.field_errors(profile, 0, 0, 0, 8193) == ["E"], "E above 8192 refused")


def reference_combine(profile, fe, x, s, p, k0, harq):
    """Scalar frontend, one symbol at a time."""
    y = [profile.erasure] * profile.n if harq is None else [int(b) & 0x3F for b in harq]
    for v in range(profile.k - s, profile.k):
        y[v] = profile.known_zero
    symbols = ratematch.transmission(profile, s, p, k0, len(x))
    seen = set()
    for i, v in enumerate(symbols):
        if harq is None and v not in seen:
            y[v] = int(x[i])
        else:
            y[v] = int(fe.comb[y[v], x[i]])
        seen.add(v)
    return np.array(y)


def test_frontend(rng):
    profile = image.random_profile(rng, m=3, z=32, mb=4, nb=10)
    fe = image.random_frontend_tables(rng)
    samples = rng.integers(0, 16, size=(50, 3))
    x = frontend.channel_indices(samples, fe, 3)
    expect(
        all(x[i] == fe.t2[fe.t1[samples[i, 0], samples[i, 1]], samples[i, 2]] for i in range(50)),
        "channel index m = 3",
    )
    wide = image.random_frontend_tables(rng, 6)
    for m in (2, 4, 5, 6):
        samples = rng.integers(0, 16, size=(50, m))
        x = frontend.channel_indices(samples, wide, m)
        for i in range(50):
            index = wide.t1[samples[i, 0], samples[i, 1]]
            for k in range(2, m):
                index = getattr(wide, f"t{k}")[index, samples[i, k]]
            expect(x[i] == index, f"channel index m = {m}, symbol {i}")
    for s, p, k0, e, harq_in in [(0, 0, 0, 400, False), (5, 7, 100, 700, True), (20, 60, 3, 33, True)]:
        x = rng.integers(0, 64, size=e)
        harq = rng.integers(0, 256, size=profile.n) if harq_in else None
        ours = frontend.combine(profile, fe, x[None, :], s, p, k0, harq)[0]
        theirs = reference_combine(profile, fe, x, s, p, k0, harq)
        expect(np.array_equal(ours, theirs), f"combining S {s} P {p} K0 {k0} E {e}")
    packed = formats.pack_samples([1, 2, 3, 4, 5])
    expect(packed == bytes([0x21, 0x43, 0x05]), "sample packing")
    expect(formats.pack_symbols([1, 2, 3, 0, 1], 2) == bytes([0b00111001, 0b01]), "symbol packing")
    expect(formats.pack_symbols([1, 2, 3], 5) == bytes([0x41, 0x0C]), "5-bit symbol packing")
    expect(formats.pack_symbols([63, 1, 32], 6) == bytes([0x7F, 0x00, 0x02]), "6-bit symbol packing")
    expect(list(formats.unpack_symbols(bytes([0x7F, 0x00, 0x02]), 6, 3)) == [63, 1, 32], "6-bit symbol unpacking")
    expect(formats.sample_beats(5, 6) == 1 and formats.sample_beats(6, 6) == 2, "sample beats at m = 6")


def reference_decode(profile, tables, channel, max_iter):
    """Scalar decoder: one check and one symbol at a time, edges from the lists."""
    field = gf.field(profile.m)
    z = profile.z
    circulants = profile.circulants
    v2c = {}
    c2v = {}
    check_edges = {}
    for index, (row, column, shift, _) in enumerate(circulants):
        for offset in range(z):
            check_edges.setdefault((row, offset), []).append(index)
    symbol_edges = {}
    for index in profile.col_order:
        row, column, shift, _ = circulants[index]
        for u in range(z):
            symbol_edges.setdefault(column * z + u, []).append((index, (u - shift) % z))

    def symbol_of(index, offset):
        _, column, shift, _ = circulants[index]
        return column * z + (offset + shift) % z

    decisions = None
    for iteration in range(1, max_iter + 1):
        t = tables[profile.phase_of(iteration)]
        for (row, offset), members in check_edges.items():
            labels = [circulants[i][3] for i in members]
            if iteration == 1:
                y = [t.ch2msg[channel[symbol_of(i, offset)]] for i in members]
            else:
                y = [v2c[(i, offset)] for i in members]
            d = len(members)
            prod = [t.cn_mul[labels[k] - 1, y[k]] for k in range(d)]
            fwd = [prod[0]]
            for k in range(1, d):
                fwd.append(t.cn_conv[fwd[-1], prod[k]])
            bwd = [0] * d
            bwd[d - 1] = prod[d - 1]
            for k in range(d - 2, -1, -1):
                bwd[k] = t.cn_conv[prod[k], bwd[k + 1]]
            for k, i in enumerate(members):
                if k == 0:
                    comb = bwd[1]
                elif k == d - 1:
                    comb = fwd[d - 2]
                else:
                    comb = t.cn_conv[fwd[k - 1], bwd[k + 1]]
                c2v[(i, offset)] = t.cn_inv[labels[k] - 1, comb]
        if iteration >= 2:
            weight = 0
            for (row, offset), members in check_edges.items():
                total = 0
                for i in members:
                    total ^= int(field.mul(circulants[i][3], decisions[symbol_of(i, offset)]))
                weight += total != 0
            if weight == 0:
                return decisions, iteration, 0
        decisions = [0] * profile.n
        for v, members in symbol_edges.items():
            x = channel[v]
            y = [c2v[e] for e in members]
            if len(y) == 2:
                out = [t.vn_a[x, y[1]], t.vn_a[x, y[0]]]
            else:
                a0, a1 = t.vn_a[x, y[0]], t.vn_a[x, y[1]]
                out = [t.vn_b[a1, y[2]], t.vn_b[a0, y[2]], t.vn_b[a0, y[1]]]
            for e, value in zip(members, out):
                v2c[e] = value
            decisions[v] = int(t.vn_dec[out[0], y[0]]) & ((1 << profile.m) - 1)
    weight = 0
    for (row, offset), members in check_edges.items():
        total = 0
        for i in members:
            total ^= int(field.mul(circulants[i][3], decisions[symbol_of(i, offset)]))
        weight += total != 0
    return decisions, max_iter, weight


def test_decoder(rng):
    # scalar against vectorized, random tables
    layouts = [(2, 4, 4), (3, 5, 4), (4, 6, 4), (2, 6, 6), (4, 6, 6), (5, 6, 6), (6, 6, 6), (6, 6, 6)]
    for case, (m, msg_w, gf_m_max) in enumerate(layouts):
        profile = image.random_profile(rng, m=m, z=16, mb=int(rng.integers(3, 6)), nb=12,
                                       phase_start=(1, 2, 2, 4))
        tables = [image.random_phase_tables(rng, msg_w, m, gf_m_max) for _ in range(4)]
        # decisions from every bit of VN_DEC, so that the low m bits must be taken
        for t in tables:
            t.vn_dec = rng.integers(0, 1 << gf_m_max, size=t.vn_dec.shape)
        channel = rng.integers(0, 64, size=(3, profile.n))
        max_iter = int(rng.integers(1, 6))
        result = decoder.decode(profile, tables, channel, max_iter)
        for f in range(3):
            decisions, iterations, weight = reference_decode(profile, tables, channel[f], max_iter)
            expect(np.array_equal(result.decisions[f], decisions), f"decisions, case {case} frame {f}")
            expect(result.iterations[f] == iterations, f"iterations, case {case} frame {f}")
            expect(result.syndrome_weight[f] == weight, f"syndrome weight, case {case} frame {f}")

    # early stop on a clean codeword, and a mix of frames
    profile = image.random_profile(rng, m=2, z=32, mb=4, nb=8, info_degrees=3, phase_start=(1, 2, 3, 4))
    tables = [image.hard_phase_tables(2, 5)] * 4
    codeword = encoder.encode(profile, rng.integers(0, 4, size=(2, profile.k)))
    channel = codeword.copy()
    channel[1, 3] ^= 1
    result = decoder.decode(profile, tables, channel, 7)
    expect(result.iterations[0] == 2 and result.syndrome_weight[0] == 0, "early stop at 2")
    expect(np.array_equal(result.decisions[0], codeword[0]), "clean decisions")
    expect(result.iterations[1] == 7 and result.syndrome_weight[1] > 0, "no stop on an error")
    for f in range(2):
        decisions, iterations, weight = reference_decode(profile, tables, channel[f], 7)
        expect(np.array_equal(result.decisions[f], decisions) and result.iterations[f] == iterations
               and result.syndrome_weight[f] == weight, f"hard tables frame {f}")
    h = parity_check_matrix(profile)
    field = galois_field(2)
    theirs = int(np.count_nonzero(np.array(h @ field(result.decisions[1][:, None]))))
    expect(theirs == result.syndrome_weight[1], "syndrome weight against galois")
    single = decoder.decode(profile, tables, codeword[:1], 1)
    expect(single.iterations[0] == 1 and single.syndrome_weight[0] == 0, "MAX_ITER 1 final check")


def galois_products(m):
    field = galois_field(m)
    q = 1 << m
    a, b = np.meshgrid(np.arange(q), np.arange(q), indexing="ij")
    return np.array(field(a) * field(b)).tolist()


def reference_layered(profile, tables, channel, max_iter, cases=None):
    """Scalar layered decoder, one layer, check and edge at a time, messages keyed by symbol.

    Returns decisions, iterations, weight and (syndrome zero, changed, window)
    per layer run. cases counts the availability of the other edges of
    degree-3 columns in iteration 1.
    """
    mul = galois_products(profile.m)
    z = profile.z
    mask = (1 << profile.m) - 1
    circulants = profile.circulants
    layer_rows = []
    for row, _, _, _ in circulants:
        if row not in layer_rows:
            layer_rows.append(row)
    row_members = {row: [i for i, entry in enumerate(circulants) if entry[0] == row] for row in layer_rows}
    column_members = {}
    for index in profile.col_order:
        column_members.setdefault(circulants[index][1], []).append(index)
    position = {row: p for p, row in enumerate(layer_rows)}

    def phase(iteration):
        return max(p for p in range(4) if profile.phase_start[p] <= iteration)

    def syndrome_weight(decision):
        h = parity_check_matrix(profile)
        return int(np.count_nonzero(np.array(h @ galois_field(profile.m)(np.array(decision)[:, None]))))

    message = {}  # (circulant, symbol) -> c2v of its last update
    decision = [0] * profile.n
    window = 0
    steps = []
    for iteration in range(1, max_iter + 1):
        t = tables[phase(iteration)]
        for layer, row in enumerate(layer_rows):
            members = row_members[row]
            labels = [circulants[i][3] for i in members]
            before = list(decision)
            syndrome_zero = True
            changed = 0
            for offset in range(z):
                symbols = [circulants[i][1] * z + (offset + circulants[i][2]) % z for i in members]
                total = 0
                for label, v in zip(labels, symbols):
                    total ^= mul[label][before[v]]
                syndrome_zero = syndrome_zero and total == 0

                v2c = []
                for i, v in zip(members, symbols):
                    others = [o for o in column_members[circulants[i][1]] if o != i]
                    seen = [iteration > 1 or position[circulants[o][0]] < layer for o in others]
                    x = int(channel[v])
                    if len(others) == 2 and iteration == 1 and cases is not None:
                        key = {(False, False): "neither", (True, False): "a only",
                               (False, True): "b only", (True, True): "both"}[tuple(seen)]
                        cases[key] = cases.get(key, 0) + 1
                    ys = [message[(o, v)] for o, ok in zip(others, seen) if ok]
                    if not ys:
                        v2c.append(int(t.ch2msg[x]))
                    elif len(ys) == 1:
                        v2c.append(int(t.vn_a[x, ys[0]]))
                    else:
                        v2c.append(int(t.vn_b[t.vn_a[x, ys[0]], ys[1]]))

                d = len(members)
                prod = [int(t.cn_mul[labels[k] - 1, v2c[k]]) for k in range(d)]
                fwd = [prod[0]]
                for k in range(1, d):
                    fwd.append(int(t.cn_conv[fwd[-1], prod[k]]))
                bwd = [0] * d
                bwd[d - 1] = prod[d - 1]
                for k in range(d - 2, -1, -1):
                    bwd[k] = int(t.cn_conv[prod[k], bwd[k + 1]])
                for k, (i, v) in enumerate(zip(members, symbols)):
                    if k == 0:
                        comb = bwd[1]
                    elif k == d - 1:
                        comb = fwd[d - 2]
                    else:
                        comb = int(t.cn_conv[fwd[k - 1], bwd[k + 1]])
                    c2v = int(t.cn_inv[labels[k] - 1, comb])
                    message[(i, v)] = c2v
                    new = int(t.vn_dec[v2c[k], c2v]) & mask
                    changed += new != before[v]
                    decision[v] = new
            if iteration >= 2:
                window = window + 1 if syndrome_zero and not changed else 0
            steps.append((syndrome_zero, changed, window))
            if window == profile.mb:
                return decision, iteration, 0, steps
    return decision, max_iter, syndrome_weight(decision), steps


def compare_layered(result, f, reference, what):
    decisions, iterations, weight, steps = reference
    trace = result.layers[f]
    same = (np.array_equal(result.decisions[f], decisions) and result.iterations[f] == iterations
            and result.syndrome_weight[f] == weight
            and [(s.syndrome_zero, s.changed, s.window) for s in trace] == steps)
    expect(same, f"layered {what}: model iterations {result.iterations[f]} weight "
                 f"{result.syndrome_weight[f]} layers {len(trace)}, reference {iterations} {weight} {len(steps)}")


def test_layered(rng):
    # random tables against the scalar decoder, row and column orders shuffled
    cases = {}
    layouts = [(2, 4, 4, 2), (2, 5, 4, 2), (3, 5, 4, 3), (4, 6, 4, 4), (2, 6, 6, 5), (5, 6, 6, 3),
               (6, 6, 6, 4), (4, 5, 4, 5), (2, 5, 4, 3), (3, 4, 4, 4)]
    for case, (m, msg_w, gf_m_max, mb) in enumerate(layouts):
        profile = image.random_profile(rng, m=m, z=16, mb=mb, nb=2 * mb + int(rng.integers(1, 4)),
                                       sort_by_degree=False, phase_start=(1, 2, 2, 4), schedule=1)
        tables = [image.random_phase_tables(rng, msg_w, m, gf_m_max) for _ in range(4)]
        for t in tables:
            t.vn_dec = rng.integers(0, 1 << gf_m_max, size=t.vn_dec.shape)
        channel = rng.integers(0, 64, size=(3, profile.n))
        max_iter = int(rng.integers(1, 6))
        result = decoder.decode(profile, tables, channel, max_iter)
        for f in range(3):
            compare_layered(result, f, reference_layered(profile, tables, channel[f], max_iter, cases),
                            f"random tables case {case} frame {f}")
    for key in ("neither", "a only", "b only", "both"):
        expect(cases.get(key, 0) > 0, f"iteration 1 availability '{key}' never drawn")

    # hard decisions: a clean codeword stops at the last layer of iteration 2
    profile = image.random_profile(rng, m=3, z=32, mb=4, nb=9, info_degrees=3, sort_by_degree=False,
                                   phase_start=(1, 2, 3, 4), schedule=1)
    tables = [image.hard_phase_tables(3, 5)] * 4
    codeword = encoder.encode(profile, rng.integers(0, 8, size=(2, profile.k)))
    channel = codeword.copy()
    channel[1, 5] ^= 3
    result = decoder.decode(profile, tables, channel, 6)
    layers = result.layers[0]
    expect(result.iterations[0] == 2 and result.syndrome_weight[0] == 0, "layered early stop at 2")
    expect(np.array_equal(result.decisions[0], codeword[0]), "layered clean decisions")
    expect(len(layers) == 2 * profile.mb and layers[-1].window == profile.mb, "window closes at layer Mb - 1")
    expect(result.iterations[1] == 6 and result.syndrome_weight[1] > 0, "layered: no stop on an error")
    theirs = int(np.count_nonzero(np.array(parity_check_matrix(profile) @ galois_field(3)(result.decisions[1][:, None]))))
    expect(theirs == result.syndrome_weight[1], "layered syndrome weight against galois")
    single = decoder.decode(profile, tables, codeword[:1], 1)
    expect(single.iterations[0] == 1 and single.syndrome_weight[0] == 0, "layered MAX_ITER 1 final check")
    for f in range(2):
        compare_layered(result, f, reference_layered(profile, tables, channel[f], 6), f"hard tables frame {f}")

    # designed tables over a noisy channel: every success is a codeword, and
    # frames with the window's special events match the scalar decoder
    path = Path(__file__).resolve().parents[2] / "tests" / "cases" / "z16_w5.img"
    profile, tables, fe = image.read_profile_image(path.read_bytes(), 5, 4)
    profile.schedule = 1
    frames = 300
    info = rng.integers(0, 4, size=(frames, profile.k))
    codeword = encoder.encode(profile, info)
    bits = formats.symbols_to_bits(codeword, 2).reshape(frames, profile.n, 2)
    sigma = np.sqrt(1.0 / (2.0 * 0.5 * 10.0 ** (np.linspace(1.0, 4.0, frames)[:, None, None] / 10.0)))
    received = 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.shape)
    samples = np.clip(np.floor(received / 0.25) + 8, 0, 15).astype(np.int64)
    channel = frontend.combine(profile, fe, frontend.channel_indices(samples, fe, 2), 0, 0, 0)
    result = decoder.decode(profile, tables, channel, 20)
    h = parity_check_matrix(profile)
    field = galois_field(2)
    success = np.flatnonzero(result.syndrome_weight == 0)
    expect(success.size > frames // 2, f"{success.size} of {frames} designed-table frames decoded")
    for f in success:
        expect(not np.any(np.array(h @ field(result.decisions[f][:, None]))), f"success of frame {f} is no codeword")
    layers = result.layers
    events = {
        "closes across an iteration boundary": [f for f in success
                                                if result.layers[f][-1].layer != profile.mb - 1],
        "closes at the last layer after iteration 2": [f for f in success if result.iterations[f] > 2
                                                       and layers[f][-1].layer == profile.mb - 1],
        "window reset by a changed decision": [f for f in range(frames) if any(
            s.iteration > 1 and s.syndrome_zero and s.changed and i and layers[f][i - 1].window
            for i, s in enumerate(layers[f]))],
        "window reset by a syndrome": [f for f in range(frames) if any(
            s.iteration > 1 and not s.syndrome_zero and i and layers[f][i - 1].window
            for i, s in enumerate(layers[f]))],
        "not converged": list(np.flatnonzero(result.syndrome_weight != 0)),
    }
    for name, found in events.items():
        expect(found, f"designed tables: no frame {name}")
        for f in found[:2]:
            compare_layered(result, f, reference_layered(profile, tables, channel[f], 20), f"{name}, frame {f}")

    # the same frames under flooding need more iterations on average
    flooding = decoder.decode(image.Profile(**{**profile.__dict__, "schedule": 0}), tables, channel, 20)
    both = (result.syndrome_weight == 0) & (flooding.syndrome_weight == 0)
    expect(result.iterations[both].mean() < flooding.iterations[both].mean(),
           f"layered {result.iterations[both].mean():.2f} iterations against flooding "
           f"{flooding.iterations[both].mean():.2f}")

    # the job model: a layered load and decode, and schedule bytes it refuses
    block = Block(lanes=16, edges=6144, msg_w=5)
    memory = Memory()
    hard = image.Profile(**{**profile.__dict__, "phase_start": (1, 2, 3, 4)})
    data = image.write_profile_image(hard, [image.hard_phase_tables(2, 5)] * 4, image.hard_frontend_tables(), 5)
    memory.write(0x10000, data)
    load = formats.Descriptor(formats.OP_LOAD_PROFILE, slot=2, src=0x10000)
    expect(block.run(load, memory.read).record.status == formats.OK, "layered load")
    memory.write(0x40000, formats.pack_samples(np.where(formats.symbols_to_bits(codeword[0], 2) == 1, 3, 12)))
    decode = formats.Descriptor(formats.OP_DECODE, slot=2, e=profile.n, max_iter=9, src=0x40000, dst=0x50000)
    expected = block.run(decode, memory.read)
    expect(expected.record.status == formats.OK and expected.record.iterations == 2
           and len(expected.layers) == 2 * profile.mb, f"layered decode job {expected.record.describe()}")
    expect(expected.writes[0][1] == formats.pack_symbols(info[0], 2), "layered result bytes")
    for value in (2, 255):
        bad = bytearray(data)
        bad[258] = value
        memory.write(0x10000, bytes(bad))
        expect(block.run(load, memory.read).record.status == formats.PROFILE_REFUSED, f"schedule {value} loaded")
        expect(block.run(decode, memory.read).record.status == formats.PROFILE_INVALID,
               f"decode after a refused schedule {value}")
    old = bytearray(data)
    old[1] = 2
    memory.write(0x10000, bytes(old))
    expect(block.run(load, memory.read).record.status == formats.OK, "version 2 image with byte 258 = 1 refused")
    expected = block.run(decode, memory.read)
    expect(expected.layers is None and expected.record.status == formats.OK, "version 2 image decoded layered")


def test_jobs(rng):
    block = Block(lanes=16, edges=6144, msg_w=5)
    memory = Memory()
    profile, phases, fe, data = image.random_image(rng, msg_w=5, m=2, info_degrees=3, balanced=True)
    phases = [image.hard_phase_tables(2, 5)] * 4
    fe = image.hard_frontend_tables()
    profile.crc_type = 1
    data = image.write_profile_image(profile, phases, fe, 5)
    memory.write(0x10000, data)
    expected = block.run(formats.Descriptor(formats.OP_LOAD_PROFILE, slot=1, src=0x10000, cookie=7), memory.read)
    expect(expected.record.status == formats.OK and block.slots[1].valid, "load")

    bits = crc.append(rng.integers(0, 2, size=(1, profile.k * 2)), 16)
    info = formats.bits_to_symbols(bits, 2)[0]
    memory.write(0x20000, formats.pack_symbols(info, 2))
    descriptor = formats.Descriptor(formats.OP_ENCODE, slot=1, e=profile.n, src=0x20000, dst=0x30000)
    expected = block.run(descriptor, memory.read)
    codeword = expected.codeword
    expect(expected.record.status == formats.OK, "encode status")
    memory.write(*expected.writes[0])
    sent = formats.unpack_symbols(memory.read(0x30000, profile.n // 4), 2, profile.n)
    expect(np.array_equal(sent, codeword), "transmission of E = N")

    samples = np.where(formats.symbols_to_bits(codeword, 2) == 1, 3, 12)
    memory.write(0x40000, formats.pack_samples(samples))
    descriptor = formats.Descriptor(formats.OP_DECODE, slot=1, e=profile.n, max_iter=10,
                                    src=0x40000, dst=0x50000)
    expected = block.run(descriptor, memory.read)
    record = expected.record
    expect(record.status == formats.OK and record.iterations == 2, f"decode {record.describe()}")
    expect(record.crc_checked and record.crc_ok, "CRC passes")
    expect(expected.writes[0][1] == formats.pack_symbols(info, 2), "result bytes")

    bad = formats.Descriptor(formats.OP_DECODE, slot=2, e=10, max_iter=10)
    expect(block.run(bad, memory.read).record.status == formats.PROFILE_INVALID, "invalid slot")
    bad = formats.Descriptor(formats.OP_DECODE, slot=1, e=10, max_iter=33)
    expect(block.run(bad, memory.read).record.status == formats.DESC_INVALID, "MAX_ITER 33")
    bad = formats.Descriptor(formats.OP_DECODE, slot=1, e=10, max_iter=5, s=profile.k - 4)
    expect(block.run(bad, memory.read).record.status == formats.DESC_INVALID, "CRC longer than info")
    expect(block.run(formats.Descriptor(0), memory.read).record.status == formats.DESC_INVALID, "opcode 0")


def test_wide_jobs(rng):
    """GF(32) and GF(64) jobs on the wide-field build: load, encode, decode with CRC and rate matching."""
    block = Block(lanes=16, edges=6144, msg_w=6, gf_m_max=6)
    narrow = Block(lanes=16, edges=6144, msg_w=5)
    memory = Memory()
    for m, z, crc_type, s, p in ((5, 64, 1, 7, 10), (6, 32, 2, 3, 0), (6, 16, 0, 0, 5)):
        length = {0: 0, 1: 16, 2: 24}[crc_type]
        profile = image.random_profile(rng, m=m, z=z, mb=4, nb=8, info_degrees=3, balanced=True,
                                       phase_start=(1, 2, 3, 4), crc_type=crc_type)
        profile.known_zero = 0  # the hard GF(64) tables have no spare index
        phases = [image.hard_phase_tables(m, 6, 6)] * 4
        fe = image.hard_frontend_tables(6)
        data = image.write_profile_image(profile, phases, fe, 6, 6)
        expect(len(data) == 80352, f"GF(2^{m}) image size {len(data)}")
        memory.write(0x10000, data)
        load = formats.Descriptor(formats.OP_LOAD_PROFILE, slot=0, src=0x10000)
        expect(block.run(load, memory.read).record.status == formats.OK, f"GF(2^{m}) load")
        expect(narrow.run(load, memory.read).record.status == formats.PROFILE_REFUSED,
               f"GF(2^{m}) image accepted by a field limit 4 build")

        count = profile.k - s
        bits = rng.integers(0, 2, size=(1, count * m))
        if length:
            bits = crc.append(bits, length)
        info = formats.bits_to_symbols(bits, m)[0]
        memory.write(0x20000, formats.pack_symbols(info, m))
        e = profile.n - s - p
        descriptor = formats.Descriptor(formats.OP_ENCODE, slot=0, e=e, s=s, p=p, src=0x20000, dst=0x30000)
        expected = block.run(descriptor, memory.read)
        codeword = expected.codeword
        field = galois_field(m)
        expect(not np.any(parity_check_matrix(profile) @ field(codeword[:, None])), f"GF(2^{m}) codeword")
        written = expected.writes[0][1]
        expect(len(written) == -(-e * m // 8), f"GF(2^{m}) transmission length")
        sent = formats.unpack_symbols(written, m, e)
        expect(np.array_equal(sent, codeword[ratematch.transmission(profile, s, p, 0, e)]), f"GF(2^{m}) transmission")

        samples = np.where(formats.symbols_to_bits(sent, m) == 1, 3, 12)
        memory.write(0x40000, formats.pack_samples(samples))
        descriptor = formats.Descriptor(formats.OP_DECODE, slot=0, e=e, s=s, p=p, max_iter=10,
                                        src=0x40000, dst=0x50000)
        expected = block.run(descriptor, memory.read)
        record = expected.record
        expect(expected.reads[-1] == (0x40000, 16 * -(-e * m // 32)), f"GF(2^{m}) sample reads")
        if p == 0:
            expect(record.status == formats.OK and record.iterations == 2, f"GF(2^{m}) decode {record.describe()}")
            expect(expected.writes[0][1] == formats.pack_symbols(info, m), f"GF(2^{m}) result bytes")
            expect(record.crc_checked == bool(length) and record.crc_ok == bool(length), f"GF(2^{m}) CRC fields")
        else:
            # hard tables cannot fill in punctured symbols, so we check what the frontend stored
            punctured = ratematch.punctured(profile, s, p)
            expect(np.all(expected.channel[punctured] == profile.erasure), f"GF(2^{m}) punctured symbols erased")
            expect(np.array_equal(expected.channel[~punctured], codeword[~punctured]), f"GF(2^{m}) hard channel indices")

    # a field limit 4 image on the wide build
    _, _, _, data = image.random_image(rng, msg_w=6, gf_m_max=4, m=2, z=64, mb=4, nb=8)
    memory.write(0x10000, data)
    load = formats.Descriptor(formats.OP_LOAD_PROFILE, slot=1, src=0x10000)
    expect(block.run(load, memory.read).record.status == formats.PROFILE_REFUSED, "field limit 4 image on the wide build")


def main():
    rng = np.random.default_rng(20260101)
    for test in (test_field, test_image, test_crc, test_encoder, test_ratematch, test_frontend,
                 test_decoder, test_layered, test_jobs, test_wide_jobs):
        before = len(failures)
        test(rng) if test.__code__.co_argcount else test()
        print(f"{'ok  ' if len(failures) == before else 'FAIL'} {test.__name__}", flush=True)
    if failures:
        print(f"klmodel self-test FAILED: {len(failures)} mismatches")
        return 1
    print("klmodel self-test passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
