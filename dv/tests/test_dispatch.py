"""Encodes and a profile load pass decodes that wait for the decoder."""

import cocotb

import kltb
import kltraffic
from kltb import check


@cocotb.test()
async def encodes_and_load_pass_long_decodes(dut):
    env = await kltb.start(dut, "dispatch", delays=0.1)

    async def body():
        decodes = env.ring(2, size=8, cpl_size=8)
        others = env.ring(1, size=8, cpl_size=8)
        await decodes.program()
        await others.program()
        long_code, _, _, data = kltraffic.small_profile(env, z=64)
        await kltb.load_profile(env, decodes, 0, data, label="load for decodes")
        short_code, _, _, data = kltraffic.small_profile(env)
        await kltb.load_profile(env, others, 1, data, label="load for encodes")
        await env.wait_all()

        # the decode pipeline fills up: one decode runs, one waits in the
        # frontend and the third waits for a channel half
        first = await kltb.post_decode(env, decodes, 0, long_code,
                                       kltraffic.samples(env, long_code), max_iter=32,
                                       label="long decode", doorbell=False)
        for number in range(2):
            await kltb.post_decode(env, decodes, 0, long_code, kltraffic.samples(env, long_code),
                                   max_iter=4, label=f"decode {number + 1}", doorbell=False)
        await decodes.doorbell()
        await kltraffic.wait_consumed(env, decodes, decodes.prod)
        posted = env.cycle()

        # encodes and a load of another slot behind them
        behind = []
        for number in range(2):
            behind.append(await kltb.post_encode(env, others, 1, short_code,
                                                 kltraffic.information(env, short_code),
                                                 label=f"encode {number}", doorbell=False))
        _, _, _, data = kltraffic.small_profile(env)
        behind.append(await kltb.load_profile(env, others, 2, data, label="load of slot 2",
                                              doorbell=False))
        await others.doorbell()
        await env.wait_all()

        cycles = kltraffic.record_cycles(env, decodes)
        first_done = cycles[first.record_slot][-1]
        done = {}
        for job in behind:
            done[job.label] = kltraffic.record_cycles(env, others)[job.record_slot][-1]
        env.log.info("posted at cycle %d, long decode record at %d, others at %s", posted,
                     first_done, done)
        late = [label for label, cycle in done.items() if cycle > first_done]
        check(not late, f"{', '.join(late)} completed after the long decode (record at cycle "
                        f"{first_done}), so they waited for the decoder: {done}")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def decode_passes_long_encodes(dut):
    env = await kltb.start(dut, "dispatch_encodes", delays=0.1)

    async def body():
        encodes = env.ring(0, size=8, cpl_size=8)
        decodes = env.ring(3, size=8, cpl_size=8)
        await encodes.program()
        await decodes.program()
        long_code, _, _, data = kltraffic.small_profile(env, mb=8, z=128, m=4)
        await kltb.load_profile(env, encodes, 1, data, label="load for encodes")
        short_code, _, _, data = kltraffic.small_profile(env)
        await kltb.load_profile(env, decodes, 2, data, label="load for the decode")
        await kltb.post_decode(env, decodes, 2, short_code, kltraffic.samples(env, short_code),
                               max_iter=1, label="decode that loads the tables")
        await env.wait_all()

        # one long encode runs and two more wait for the encoder; the decode
        # is fetched after them, because ring 0 wins every fetch decision
        queued = []
        for number in range(3):
            queued.append(await kltb.post_encode(env, encodes, 1, long_code,
                                                 kltraffic.information(env, long_code), e=8192,
                                                 label=f"long encode {number}", doorbell=False))
        await encodes.doorbell()
        posted = env.cycle()
        decode = await kltb.post_decode(env, decodes, 2, short_code,
                                        kltraffic.samples(env, short_code), max_iter=1,
                                        label="short decode")
        await env.wait_all()

        cycles = kltraffic.record_cycles(env, encodes)
        encode_done = [cycles[job.record_slot][-1] for job in queued]
        decode_done = kltraffic.record_cycles(env, decodes)[decode.record_slot][-1]
        env.log.info("decode posted at cycle %d, its record at %d, encode records at %s", posted,
                     decode_done, encode_done)
        check(decode_done < encode_done[0],
              f"the decode completed at cycle {decode_done}, after the running encode at "
              f"{encode_done[0]}, so it waited for the encoder")
        await env.finish()

    await env.run(body(), 200000)
