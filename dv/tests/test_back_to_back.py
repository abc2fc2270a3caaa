"""Back-to-back decodes on one ring, and on two rings with strict priority."""

import cocotb

import kltb
from kltb import check


@cocotb.test()
async def one_ring(dut):
    env = await kltb.start(dut, "back_to_back_one_ring", delays=0.2)

    async def body():
        ring = env.ring(2, size=8, cpl_size=4)
        await ring.program()
        profile, _, _, data = kltb.image_for(env, designed=True)
        await kltb.load_profile(env, ring, 1, data)
        await ring.collect()
        # More jobs than the completion ring holds, so fetching waits for CPL_CONS.
        for number in range(6):
            codeword = kltb.random_codeword(env, profile)
            samples = kltb.transmission_samples(env, profile, codeword, ebn0=2.0 + number % 3)
            await kltb.post_decode(env, ring, 1, profile, samples,
                                   max_iter=int(env.rng.integers(2, 9)), label=f"decode {number}")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def two_rings_priority(dut):
    env = await kltb.start(dut, "back_to_back_two_rings", delays=0.2)

    async def body():
        low = env.ring(0)
        high = env.ring(3)
        await low.program()
        await high.program()
        profile, _, _, data = kltb.image_for(env, designed=False)
        await kltb.load_profile(env, low, 0, data)
        await low.collect()

        # both rings ready at one fetch decision
        await env.write(kltb.CTRL, 1)
        jobs = {}
        for ring in (high, low):
            jobs[ring.number] = []
            for number in range(3):
                samples = kltb.random_samples(env.rng, profile.n, profile.m)
                job = await kltb.post_decode(env, ring, 0, profile, samples, max_iter=3,
                                             label=f"ring {ring.number} decode {number}")
                jobs[ring.number].append(job)
        await env.cycles(50)
        fetches_before = len(env.reads_seen)
        await env.write(kltb.CTRL, 0)
        await env.wait_all()

        # descriptor fetch order: all of ring 0 ahead of ring 3 while both were ready
        descriptors = {}
        for ring in (low, high):
            for index in range(ring.size):
                descriptors[ring.desc_base + 32 * index] = ring.number
        order = [descriptors[address] for _, address, _, _ in env.reads_seen[fetches_before:]
                 if address in descriptors]
        env.log.info("descriptor fetch order after HALT cleared: %s", order)
        check(order and order[0] == 0, f"first fetch after HALT cleared was ring {order[:1]}, expected 0")
        check(order.index(3) >= order.count(0) if 3 in order else False,
              f"ring 3 fetched before ring 0 was empty: {order}")
        await env.finish()

    await env.run(body(), 300000)
