"""Encodes and a profile load pass decodes that wait for the decoder."""

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import formats
from klmodel.formats import Descriptor
from klmodel.job import Block, Memory


@cocotb.test()
async def encodes_and_load_pass_long_decodes(dut):
    env = await kltb.start(dut, "dispatch", delays=0.1)

    async def body():
        decodes = env.ring(2, size=8, cpl_size=8)
        others = env.ring(1, size=8, cpl_size=8)
        await decodes.program()
        await others.program()
        # images of 6-bit messages take several times longer to load, so the
        # long decode grows with them
        size = {"mb": 8, "z": 128} if env.msg_w >= 6 else {"z": 64}
        long_code, _, _, data = kltraffic.small_profile(env, **size)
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


def old_tables_outcome(env, descriptor, index, slot, old_image):
    """The model's record and writes if the decode ran on the slot's earlier tables."""
    block = Block(env.lanes, env.edges, env.msg_w)
    memory = Memory()
    memory.write(descriptor.src & ~0xF, env.mirror.read(descriptor.src & ~0xF, 4096))
    memory.write(0, old_image)
    block.run(Descriptor(formats.OP_LOAD_PROFILE, slot=slot, src=0), memory.read)
    return block.run(descriptor, memory.read, index)


@cocotb.test()
async def decode_behind_queued_loads(dut):
    """A decode fetched behind two loads waits for the second one, on one ring and on two."""
    env = await kltb.start(dut, "dispatch_loads", delays=0.1)

    async def body():
        first = env.ring(0, size=8, cpl_size=8)
        second = env.ring(1, size=8, cpl_size=8)
        await first.program()
        await second.program()
        profile = kltraffic.small_code(env)
        old = kltb.image_for(env, profile=profile, designed=False)[3]
        await kltb.load_profile(env, first, 1, old, label="old tables of slot 1")
        await env.wait_all()

        for where, decode_ring in (("one ring", first), ("two rings", second)):
            other = kltb.image_for(env, profile=profile, designed=False)[3]
            new = kltb.image_for(env, profile=profile, designed=False)[3]
            since = len(env.reads_seen)
            busy = await kltb.load_profile(env, first, 2, other, label=f"{where}: load of slot 2",
                                           doorbell=False)
            await kltb.load_profile(env, first, 1, new, label=f"{where}: new tables of slot 1",
                                    doorbell=decode_ring is not first)
            if decode_ring is not first:
                await kltraffic.wait_consumed(env, first, first.prod)
            decode = await kltb.post_decode(env, decode_ring, 1, profile,
                                            kltraffic.samples(env, profile), max_iter=6,
                                            label=f"{where}: decode on slot 1")
            stale = old_tables_outcome(env, decode.descriptor, decode.index, 1, old)
            check(stale.record != decode.expected.record or stale.writes != decode.expected.writes,
                  f"{where}: the old and new tables give the same decode, so the test cannot tell")
            await env.wait_all()

            # the decode was fetched before the profile unit had finished the first load
            address = kltraffic.descriptor_address(decode_ring, decode.index)
            fetched = [cycle for cycle, start, _, _ in env.reads_seen[since:] if start == address]
            busy_done = kltraffic.record_cycles(env, first)[busy.record_slot][-1]
            check(fetched and fetched[0] < busy_done,
                  f"{where}: decode fetched at {fetched[:1]}, after the first load ended at "
                  f"{busy_done}")
            old = new
        await env.finish()

    await env.run(body(), 200000)
