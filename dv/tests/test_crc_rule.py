"""DECODE and ENCODE on CRC profiles with an information part near the CRC length."""

import cocotb

import kltb
import klwide
from kltb import check
from klmodel import formats

FIELD_NAMES = {2: "GF(4)", 3: "GF(8)", 4: "GF(16)", 5: "GF(32)", 6: "GF(64)"}

# CRC polynomials of the interface specification, kept apart from the model
POLYNOMIALS = {16: 0x1021, 24: 0x864CFB}
CRC_TYPES = ((1, 16), (2, 24))


def spec_crc(bits, length):
    register = 0
    mask = (1 << length) - 1
    for bit in bits:
        feedback = (register >> (length - 1) & 1) ^ int(bit)
        register = register << 1 & mask
        if feedback:
            register ^= POLYNOMIALS[length]
    return register


def stream_bits(data, count):
    return [data[j // 8] >> (j % 8) & 1 for j in range(count)]


def information_counts(m, length):
    """K - S values around the limit, refused ones first.

    limit is the largest K - S with (K - S) m <= L. It lands exactly on L
    only where m divides L: GF(4) and GF(16) with both lengths, GF(8) and
    GF(64) with CRC-24.
    """
    limit = length // m
    return [count for count in (1, limit - 1, limit) if count >= 1], [limit + 1, limit + 2]


def sample_reads(env, job):
    """AR bursts that touched the job's sample buffer."""
    start = job.descriptor.src
    end = start + 16 * formats.sample_beats(job.descriptor.e, job.m)
    return [read for read in env.reads_seen
            if read[1] < end and start < read[1] + 16 * read[2]]


def check_refused(env, job, before):
    """DESC_INVALID with every other field 0, no sample read and the result buffer untouched."""
    record = job.record
    wanted = formats.Record(cookie=job.descriptor.cookie, status=formats.DESC_INVALID,
                            opcode=formats.OP_DECODE, desc_index=job.index)
    check(record == wanted, f"{job.label}: record {record.describe()}, the specification gives "
          f"{wanted.describe()}")
    reads = sample_reads(env, job)
    check(not reads, f"{job.label}: refused job read its samples {reads[:2]}")
    seen = env.ram.read(job.descriptor.dst, len(before))
    check(seen == before, f"{job.label}: refused job wrote its result buffer")


def check_result(env, job, length, information=None):
    """Record fields of an accepted decode against its result stream as the specification reads it."""
    record = job.record
    m = job.m
    count = job.count * m
    data = env.ram.read(job.descriptor.dst, formats.packed_length(job.count, m))
    bits = stream_bits(data, len(data) * 8)
    check(not any(bits[count:]), f"{job.label}: unused bits of the last result byte are not 0")
    bits = bits[:count]
    received = int("".join(str(bit) for bit in bits[-length:]), 2)
    computed = spec_crc(bits[:-length], length)
    check(record.status in (formats.OK, formats.CRC_FAIL, formats.NOT_CONVERGED),
          f"{job.label}: accepted decode completed {record.describe()}")
    check(record.iterations >= 1, f"{job.label}: no iteration reported")
    check(record.crc_checked, f"{job.label}: result written but CRC_CHECKED is 0")
    check(record.crc == received, f"{job.label}: CRC field 0x{record.crc:06x}, the result holds "
          f"0x{received:06x}")
    check(record.crc_ok == (received == computed),
          f"{job.label}: CRC_OK {int(record.crc_ok)}, received 0x{received:06x}, computed "
          f"0x{computed:06x}")
    if record.status != formats.NOT_CONVERGED:
        check(record.syndrome_weight == 0, f"{job.label}: converged with a nonzero syndrome")
        wanted = formats.OK if received == computed else formats.CRC_FAIL
        check(record.status == wanted, f"{job.label}: status {record.status}, expected {wanted}")
    if information is not None:
        symbols = [sum(bits[i * m + b] << b for b in range(m)) for i in range(job.count)]
        check(symbols == [int(x) for x in information],
              f"{job.label}: result differs from the transmitted information")


async def decode(env, ring, slot, profile, samples, count, label, **options):
    job = await kltb.post_decode(env, ring, slot, profile, samples, s=profile.k - count,
                                 label=label, **options)
    job.m = profile.m
    job.count = count
    return job


async def limit_cases(env, fields):
    ring = env.ring(0, size=32, cpl_size=32)
    await ring.program()
    slot = 0
    for m in fields:
        for crc_type, length in CRC_TYPES:
            name = f"{FIELD_NAMES[m]} CRC-{length}"
            profile = klwide.rate_two_thirds(env.rng, m, crc_type=crc_type)
            _, _, _, data = klwide.image_bytes(env, profile, "hard")
            await klwide.load(env, ring, slot, data, label=f"load {name}")
            refused_counts, accepted_counts = information_counts(m, length)
            refused = []
            accepted = []

            for count in refused_counts:
                s = profile.k - count
                word = klwide.codeword(env, profile, s=s)
                job = await decode(env, ring, slot, profile,
                                   kltb.transmission_samples(env, profile, word, s=s), count,
                                   f"{name} K - S {count} ({count * m} bits) refused",
                                   max_iter=6)
                check(job.expected.record.status == formats.DESC_INVALID,
                      f"model: {job.label} gives {job.expected.record.describe()}")
                refused.append((job, env.mirror.read(job.descriptor.dst,
                                                     formats.packed_length(count, m))))

            # the rule is for DECODE only
            count = refused_counts[-1]
            information = env.rng.integers(0, 1 << m, size=count)
            encode = await klwide.encode(env, ring, slot, profile, information, s=profile.k - count,
                                         label=f"{name} encode K - S {count}")
            check(encode.expected.record.status == formats.OK,
                  f"model: {encode.label} gives {encode.expected.record.describe()}")

            for count in accepted_counts:
                s = profile.k - count
                bits = f"{count * m} bits"
                good = klwide.codeword(env, profile, s=s, crc_length=length)
                clean = kltb.transmission_samples(env, profile, good, s=s)
                job = await decode(env, ring, slot, profile, clean, count,
                                   f"{name} K - S {count} ({bits}) clean", max_iter=6)
                check(job.expected.record.status == formats.OK and job.expected.record.crc_ok,
                      f"model: {job.label} gives {job.expected.record.describe()}")
                accepted.append((job, good[:count]))

                bad = klwide.codeword(env, profile, s=s)
                job = await decode(env, ring, slot, profile,
                                   kltb.transmission_samples(env, profile, bad, s=s), count,
                                   f"{name} K - S {count} ({bits}) random CRC field", max_iter=6)
                check(job.expected.record.syndrome_weight == 0,
                      f"model: {job.label} gives {job.expected.record.describe()}")
                accepted.append((job, bad[:count]))

                # E = T, so no repeated sample covers the flipped information symbols
                noisy = kltb.transmission_samples(env, profile, good, s=s, e=profile.n - s)
                noisy[: min(count, 4) * m] ^= 0x8
                job = await decode(env, ring, slot, profile, noisy, count,
                                   f"{name} K - S {count} ({bits}) flipped, one iteration",
                                   max_iter=1)
                accepted.append((job, None))

            await ring.collect()
            for job, before in refused:
                check_refused(env, job, before)
            for job, information in accepted:
                check_result(env, job, length, information)
            check(encode.record.status == formats.OK,
                  f"{encode.label}: record {encode.record.describe()}")
            slot = (slot + 1) % 4
    await env.finish()


@cocotb.test()
async def wide_field_limit(dut):
    """GF(32) and GF(64) with CRC-16 and CRC-24."""
    env = await kltb.start(dut, "crc_rule_wide", delays=0.2)
    check(env.gf_m_max == 6, f"needs the wide-field build, GF_M_MAX is {env.gf_m_max}")
    await env.run(limit_cases(env, (5, 6)), 800000)


@cocotb.test()
async def narrow_field_limit(dut):
    """GF(4), GF(8) and GF(16) with CRC-16 and CRC-24."""
    env = await kltb.start(dut, "crc_rule_narrow", delays=0.2)
    await env.run(limit_cases(env, (2, 3, 4)), 800000)
