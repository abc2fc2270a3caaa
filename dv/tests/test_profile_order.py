"""Profile loads ordered against the jobs of their slot, invalid slots and refused images."""

import cocotb

import kltb
from kltb import check
from klmodel import formats, image


async def wait_accepted(env, ring, count=None, limit=20000):
    """Wait until DESC_CONS has reached the ring's producer index."""
    target = ring.prod if count is None else count
    for _ in range(limit // 20):
        if await env.read(ring.reg(kltb.DESC_CONS)) == target:
            return
        await env.cycles(20)
    raise kltb.TestFailure(f"ring {ring.number}: descriptors up to {target} never accepted")


@cocotb.test()
async def one_ring_reload(dut):
    env = await kltb.start(dut, "profile_order_one_ring", delays=0.2)

    async def body():
        ring = env.ring(0)
        await ring.program()
        first = kltb.image_for(env, designed=False)
        second = kltb.image_for(env, profile=first[0], designed=False)
        profile = first[0]
        await kltb.load_profile(env, ring, 0, first[3], label="load A")
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
        await kltb.post_decode(env, ring, 0, profile, samples, max_iter=4, label="decode on A")
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        await kltb.post_encode(env, ring, 0, profile, information, label="encode on A")
        await kltb.load_profile(env, ring, 0, second[3], label="load B")
        await kltb.post_decode(env, ring, 0, profile, samples, max_iter=4, label="same samples on B")
        await kltb.post_decode(env, ring, 0, profile, samples, max_iter=3, label="again on B")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def two_rings_held_jobs(dut):
    env = await kltb.start(dut, "profile_order_two_rings", delays=0.1)

    async def body():
        first = env.ring(1)
        second = env.ring(2)
        await first.program()
        await second.program()
        slot = 2
        images = [kltb.image_for(env, designed=False) for _ in range(3)]
        profile = images[0][0]
        images[1] = kltb.image_for(env, profile=profile, designed=False)
        images[2] = kltb.image_for(env, profile=profile, designed=False)
        await kltb.load_profile(env, first, slot, images[0][3], label="load A")
        await first.collect()

        # a long decode on A keeps the next load pending
        samples = kltb.random_samples(env.rng, profile.n, profile.m)
        await kltb.post_decode(env, first, slot, profile, samples, max_iter=12, label="long decode on A")
        await kltb.load_profile(env, first, slot, images[1][3], label="load C")
        await wait_accepted(env, first)
        state = await kltb.profile_status(env, slot)
        check(state & 0x2, f"slot {slot} state 0x{state:02x}: load pending not set after acceptance")

        # a job of another ring on the slot is held and runs on C
        await kltb.post_decode(env, second, slot, profile, samples, max_iter=4, label="held decode on C")
        await wait_accepted(env, second)
        state = await kltb.profile_status(env, slot)
        check(state & 0x4, f"slot {slot} state 0x{state:02x}: held job not set")

        # a second load of the slot waits at its descriptor while the slot has a held job
        await kltb.load_profile(env, first, slot, images[2][3], label="load D")
        await env.cycles(100)
        consumed = await env.read(first.reg(kltb.DESC_CONS))
        check(consumed == (first.prod - 1) % first.size,
              f"LOAD_PROFILE accepted while slot {slot} had a load pending (DESC_CONS {consumed})")
        produced = await env.read(first.reg(kltb.CPL_PROD))
        check(produced == first.cpl_cons,
              f"the long decode on A ended before load D was checked (CPL_PROD {produced})")
        env.log.info("load D checked at cycle %d, while the long decode on A runs", env.cycle())
        await kltb.post_decode(env, first, slot, profile, samples, max_iter=4, label="decode on D")
        await env.wait_all()
        state = await kltb.profile_status(env, slot)
        check(state & 0x7 == 1, f"slot {slot} state 0x{state:02x} at the end, expected valid only")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def invalid_and_refused(dut):
    env = await kltb.start(dut, "profile_order_invalid", delays=0.2)

    async def body():
        ring = env.ring(3)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=False)
        samples = kltb.random_samples(env.rng, profile.n, profile.m)

        # never loaded
        await kltb.post_decode(env, ring, 3, profile, samples, max_iter=5, label="decode, slot 3 invalid")
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        await kltb.post_encode(env, ring, 3, profile, information, label="encode, slot 3 invalid")

        # a good load, then refused images on the same slot
        await kltb.load_profile(env, ring, 1, data, label="good load")
        await kltb.post_decode(env, ring, 1, profile, samples, max_iter=2, label="decode on good")
        broken = []
        bad = bytearray(data)
        bad[0] = 0x4A
        broken.append(("bad magic", bytes(bad)))
        bad = bytearray(data)
        bad[6] = 49
        broken.append(("49 circulants", bytes(bad)))
        entries = list(profile.circulants)
        bad = bytearray(data)
        bad[16 + 2] = profile.z  # shift of the first entry equal to Z
        broken.append(("shift Z", bytes(bad)))
        bad = bytearray(data)
        bad[208] = bad[209]
        broken.append(("column-order list with a repeat", bytes(bad)))
        parity = profile.nb - 1
        index = next(i for i, e in enumerate(entries) if e[1] == parity and e[2] == 0)
        bad = bytearray(data)
        bad[16 + 4 * index + 2] = 1  # parity shift 1
        broken.append(("parity shift 1", bytes(bad)))
        for name, payload in broken:
            check(image.image_errors(payload, env.lanes, env.edges), f"model accepts the {name} image")
            job = await kltb.load_profile(env, ring, 1, payload, label=f"load, {name}")
            check(job.expected.record.status == formats.PROFILE_REFUSED, "model status")
            await kltb.post_decode(env, ring, 1, profile, samples, max_iter=2,
                                   label=f"decode after {name}")
        await env.wait_all()
        state = await kltb.profile_status(env, 1)
        check(state & 0x7 == 0, f"slot 1 state 0x{state:02x} after a refused load, expected invalid")
        state = await kltb.profile_status(env, 3)
        check(state & 0x7 == 0, f"slot 3 state 0x{state:02x}, expected invalid")
        await env.finish()

    await env.run(body(), 300000)


def limit_profiles(env):
    """(label, profile) pairs near the Z and C Z limits of the build."""
    rng = env.rng
    two_rows = [[0, 1]] * 6  # 16 circulants
    three_rows = [[0, 1], [1, 2], [0, 2], [0, 1], [0, 1, 2]]  # 17 circulants
    out = [
        ("16 circulants at Z = 128", kltb.make_profile(rng, 2, 128, 2, two_rows)),
        ("17 circulants at Z = 128", kltb.make_profile(rng, 3, 128, 3, three_rows)),
        ("17 circulants at Z = 112", kltb.make_profile(rng, 3, 112, 3, three_rows)),
        ("Z = 48", kltb.make_profile(rng, 4, 48, 3, three_rows)),
        ("Z = 16", kltb.make_profile(rng, 2, 16, 2, two_rows)),
    ]
    for name in ("default", "z16"):
        profile = kltb.team_profile(name)
        if profile is not None:
            out.append((f"{name} profile, Z = {profile.z}, {profile.count} circulants", profile))
    return out


@cocotb.test()
async def build_limits(dut):
    """Profiles that this build must refuse for Z or C Z, and the ones it must take."""
    env = await kltb.start(dut, "profile_order_limits", delays=0.2)

    async def body():
        ring = env.ring(0, size=32, cpl_size=32)
        await ring.program()
        refused = 0

        async def check_state(slot, wanted, label):
            # the load, decode and encode of the profile, while the next load runs
            await ring.collect(count=3)
            state = await kltb.profile_status(env, slot)
            check(state & 1 == (0 if wanted else 1),
                  f"slot {slot} state 0x{state:02x} after the load of {label}")

        previous = None
        for number, (label, profile) in enumerate(limit_profiles(env)):
            slot = number % 4
            data = kltb.table_image(env, profile)
            wanted = profile.z % env.lanes != 0 or profile.count * profile.z > env.edges
            errors = image.image_errors(data, env.lanes, env.edges)
            check(bool(errors) == wanted,
                  f"{label}: model rules {errors} disagree with the Z and EDGES limits of the build")
            load = await kltb.load_profile(env, ring, slot, data, label=f"load, {label}")
            status = formats.PROFILE_REFUSED if wanted else formats.OK
            check(load.expected.record.status == status, f"model status for {label}")
            if previous is not None:
                await check_state(*previous)
            refused += wanted
            samples = kltb.random_samples(env.rng, profile.n, profile.m)
            job = await kltb.post_decode(env, ring, slot, profile, samples, max_iter=2,
                                         label=f"decode, {label}")
            if wanted:
                check(job.expected.record.status == formats.PROFILE_INVALID,
                      f"model: decode after the refused {label}")
            information = env.rng.integers(0, 1 << profile.m, size=profile.k)
            await kltb.post_encode(env, ring, slot, profile, information, label=f"encode, {label}")
            previous = (slot, wanted, label)
        await check_state(*previous)
        env.log.info("%d of the limit profiles refused at LANES %d, EDGES %d", refused, env.lanes,
                     env.edges)
        await env.finish()

    await env.run(body(), 300000)
