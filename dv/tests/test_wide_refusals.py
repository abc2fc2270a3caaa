"""Field degrees and image layouts that a build must refuse, on every shipped build."""

import cocotb

import kltb
import klwide
import kltraffic
from kltb import check
from klmodel import formats

BUILD_GF = 0x01C


async def refused_then_invalid(env, ring, slot, profile, data, label, valid_first=True):
    """A refused load, then a DECODE and an ENCODE on the slot that answer PROFILE_INVALID.

    With valid_first the slot holds a good profile when the refused load comes.
    Every refusal here is decided on the header, so the load must stop reading
    its image within the bound of the interface specification.
    """
    if valid_first:
        await good_load(env, ring, slot)
    load = await klwide.load(env, ring, slot, data, label=label, status=formats.PROFILE_REFUSED)
    decode = await kltb.post_decode(env, ring, slot, profile,
                                    kltb.random_samples(env.rng, profile.n, profile.m),
                                    max_iter=4, label=f"decode after {label}")
    information = env.rng.integers(0, 1 << min(profile.m, 6), size=profile.k)
    encode = await klwide.encode(env, ring, slot, profile, information,
                                 label=f"encode after {label}")
    for job in (decode, encode):
        check(job.expected.record.status == formats.PROFILE_INVALID,
              f"model: {job.label} gives {job.expected.record.status}, expected PROFILE_INVALID")
    await ring.collect()
    kltb.check_refused_reads(env, load)
    status = await kltb.profile_status(env, slot)
    check(status & 0x7 == 0, f"PROFILE_STATUS of slot {slot} is 0x{status:02x} after {label}")


async def good_load(env, ring, slot):
    profile = klwide.small_code(env.rng, 2, z=32)
    _, _, _, data = klwide.image_bytes(env, profile)
    await klwide.load(env, ring, slot, data, label=f"good load of slot {slot}")
    await ring.collect()
    status = await kltb.profile_status(env, slot)
    check(status & 0x7 == 1, f"PROFILE_STATUS of slot {slot} is 0x{status:02x} after a good load")


async def good_load_and_decode(env, ring, slot):
    profile = klwide.small_code(env.rng, 2, z=32)
    _, _, _, data = klwide.image_bytes(env, profile)
    await klwide.load(env, ring, slot, data, label="good load")
    await kltb.post_decode(env, ring, slot, profile,
                           kltb.random_samples(env.rng, profile.n, profile.m), max_iter=5,
                           label="decode after the good load")
    await ring.collect()


@cocotb.test()
async def field_limit_register(dut):
    env = await kltb.start(dut, "refusal_build_gf")

    async def body():
        value = await env.read(BUILD_GF)
        check(value == env.gf_m_max, f"BUILD_GF reads 0x{value:x}, the build has GF_M_MAX "
                                     f"{env.gf_m_max}")
        await env.write(BUILD_GF, 0xFFFF_FFFF)
        value = await env.read(BUILD_GF)
        check(value == env.gf_m_max, f"BUILD_GF reads 0x{value:x} after a write")

    await env.run(body(), 5000)


@cocotb.test()
async def wide_fields_refused(dut):
    """GF(32) and GF(64) on a build whose field limit is 4, m = 7 on the wide build, m = 1 on all."""
    env = await kltb.start(dut, "refusal_fields", delays=0.2)

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        slot = 2
        for m in (5, 6, 7, 1):
            code = klwide.small_code(env.rng, max(2, min(m, 6)), z=32)
            # tables for the largest field the build has, and the header's m set afterwards
            code.m = min(code.m, env.gf_m_max)
            profile, phases, fe, _ = klwide.image_bytes(env, code)
            profile.m = m
            data = klwide.write_image(profile, phases, fe, env.msg_w, env.gf_m_max)
            label = f"load of m = {m}"
            if 2 <= m <= env.gf_m_max:
                await klwide.load(env, ring, slot, data, label=label)
                information = env.rng.integers(0, 1 << m, size=profile.k)
                job = await klwide.encode(env, ring, slot, profile, information,
                                          label=f"encode at m = {m}")
                await klwide.check_encode(env, ring, job, profile, f"encode at m = {m}")
                await kltb.post_decode(env, ring, slot, profile,
                                       kltb.transmission_samples(env, profile, job.expected.codeword,
                                                                 ebn0=4.0),
                                       max_iter=5, label=f"decode at m = {m}")
                await ring.collect()
            else:
                await refused_then_invalid(env, ring, slot, profile, data, label)
        await good_load_and_decode(env, ring, slot)
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def foreign_layout_refused(dut):
    """Images made for the layout of another build, whole or by one header byte."""
    env = await kltb.start(dut, "refusal_layout", delays=0.2)

    async def body():
        ring = env.ring(3, size=32, cpl_size=32)
        await ring.program()
        own = (env.msg_w, env.gf_m_max)
        slot = 1
        profile = klwide.small_code(env.rng, 2, z=32)

        # whole images in every other shipped layout, the first over a valid slot
        builds = [build for build, layout in sorted(klwide.LAYOUTS.items())
                  if layout != own and build != "m4"]
        for build in builds:
            layout = klwide.LAYOUTS[build]
            _, _, _, data = klwide.image_bytes(env, profile, layout=layout)
            check(data[256] == layout[0] and data[257] == layout[1],
                  f"image for {build}: layout bytes {data[256]}, {data[257]}")
            await refused_then_invalid(env, ring, slot, profile, data,
                                       f"image for {build} (MSG_W {layout[0]}, GF_M_MAX {layout[1]})",
                                       valid_first=build == builds[0])

        # the build's own image with one layout byte changed
        _, _, _, good = klwide.image_bytes(env, profile)
        check(good[256] == own[0] and good[257] == own[1], "own image has other layout bytes")
        edits = [(256, width) for width in (4, 5, 6, 0, 7) if width != own[0]]
        edits += [(257, limit) for limit in (4, 6, 0, 5) if limit != own[1]]
        for number, (offset, value) in enumerate(edits):
            data = bytearray(good)
            data[offset] = value
            name = "message width" if offset == 256 else "field limit"
            await refused_then_invalid(env, ring, slot, profile, bytes(data),
                                       f"own image with {name} byte {value}",
                                       valid_first=number == 0)
        await klwide.load(env, ring, slot, good, label="own image unchanged")
        await kltb.post_decode(env, ring, slot, profile, kltraffic.samples(env, profile),
                               max_iter=5, label="decode on the own image")
        await good_load_and_decode(env, ring, 0)
        await env.finish()

    await env.run(body(), 300000)
