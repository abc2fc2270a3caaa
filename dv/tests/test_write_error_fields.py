"""Record fields of decodes whose result write fails, on a CRC profile."""

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import formats


def crc_fields(record):
    return (record.crc, int(record.crc_checked), int(record.crc_ok))


@cocotb.test()
async def crc_fields_on_result_write_error(dut):
    """DMA_WRITE_ERR decodes with a converged, a CRC_FAIL and a not converged outcome.

    A decode whose result write fails has all three CRC fields 0. The
    model's fields for the same decode are nonzero, so a record that keeps
    any of them is caught.
    """
    env = await kltb.start(dut, "write_error_fields", delays=0.1)

    async def body():
        ring = env.ring(1, size=16, cpl_size=16)
        await ring.program()
        profile = kltraffic.small_code(env, z=32)
        profile.crc_type = 1
        profile, _, _, data = kltb.hard_image(env, profile)
        await kltb.load_profile(env, ring, 2, data)
        await ring.collect()

        good = kltb.random_codeword(env, profile, crc_length=16)
        bad = kltb.random_codeword(env, profile)
        noisy = kltb.transmission_samples(env, profile, good)
        noisy[:24] ^= 0x8
        cases = [
            ("CRC matches", kltb.transmission_samples(env, profile, good), 0),
            ("CRC differs", kltb.transmission_samples(env, profile, bad), 0),
            ("not converged", noisy, 1),
            ("CRC matches, error on the last beat", kltb.transmission_samples(env, profile, good),
             -1),
        ]
        failed = []
        for label, samples, beat in cases:
            job = await kltb.post_decode(env, ring, 2, profile, samples, max_iter=2,
                                         label=f"{label}, result write error", doorbell=False,
                                         status=formats.DMA_WRITE_ERR)
            model = job.expected.record
            check(model.crc_checked and model.crc,
                  f"model: {label} gives {model.describe()}, whose CRC fields are 0 already")
            length = formats.packed_length(profile.k, profile.m)
            offset = 16 * (beat % -(-length // 16))
            dst = job.descriptor.dst + offset
            env.write_errors.append((dst, dst + 16))
            failed.append(job)
            await kltb.post_decode(env, ring, 2, profile, samples, max_iter=2,
                                   label=f"{label}, written", doorbell=False)
        await ring.doorbell()
        await ring.collect()

        for job in failed:
            seen = crc_fields(job.record)
            filled = crc_fields(job.expected.record)
            env.log.info("%s: record %s, model %s", job.label, job.record.describe(),
                         job.expected.record.describe())
            check(seen == (0, 0, 0),
                  f"{job.label}: CRC fields (CRC, CRC_CHECKED, CRC_OK) = (0x{seen[0]:06x}, "
                  f"{seen[1]}, {seen[2]}), expected all 0 (the written result would give "
                  f"(0x{filled[0]:06x}, {filled[1]}, {filled[2]}))")
        await env.finish()

    await env.run(body(), 200000)
