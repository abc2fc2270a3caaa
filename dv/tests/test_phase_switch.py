"""Phase switches on the last iteration while the next job's tables load."""

import cocotb

import kltb
from klmodel import image


@cocotb.test()
async def switch_on_last_iteration(dut):
    env = await kltb.start(dut, "phase_switch", delays=0.15)

    async def body():
        ring = env.ring(0, size=16, cpl_size=16)
        await ring.program()
        base = kltb.fit_profile(kltb.default_profile(env.rng), env.lanes, env.edges)
        profiles = []
        for slot, starts in ((0, (1, 2, 3, 4)), (1, (1, 5, 9, 13)), (2, (1, 2, 2, 3))):
            profile = image.Profile(**{**base.__dict__, "phase_start": starts})
            _, _, _, data = kltb.image_for(env, profile=profile)
            await kltb.load_profile(env, ring, slot, data, label=f"load slot {slot}")
            profiles.append(profile)

        # clean codeword on bring-up tables: the stop comes in the first pass of phase 1
        hard = image.Profile(**{**base.__dict__, "phase_start": (1, 2, 5, 6)})
        await kltb.load_profile(env, ring, 3, kltb.hard_image(env, hard)[3], label="bring-up tables")

        plan = [(0, 4), (1, 2), (0, 3), (2, 3), (1, 5), (0, 2), (2, 2), (0, 4), (3, 2), (1, 1), (0, 4)]
        for slot, max_iter in plan:
            profile = hard if slot == 3 else profiles[slot]
            if slot == 3:
                samples = kltb.transmission_samples(env, profile, kltb.random_codeword(env, profile))
            else:
                samples = kltb.random_samples(env.rng, profile.n, profile.m)
            await kltb.post_decode(env, ring, slot, profile, samples, max_iter=max_iter,
                                   label=f"slot {slot} MAX_ITER {max_iter}")
        await env.finish()

    await env.run(body(), 400000)
