"""ABORT against the build and AW request of a completion record."""

import cocotb

import kltb
import kltraffic
from kltb import check
from klmodel import formats


async def setup(env, number, slot):
    ring = env.ring(number)
    await ring.program()
    profile, _, _, data = kltraffic.small_profile(env)
    await kltb.load_profile(env, ring, slot, data)
    await ring.collect()
    return ring, profile


# An ABORT taken this many edges or more before the record's AW request
# makes the record ABORTED when the write address channel was free
ABORT_TAKES_RECORD = 6


@cocotb.test()
async def abort_around_record_address(dut):
    """ABORT swept across the cycles around the AW request of a completing job's record.

    Each round holds the write response of a decode's result, releases it at
    a known edge and writes ABORT at an edge chosen from the previous rounds,
    so that the ABORT lands well before the record build, in the cycles
    between the build and the AW request, or while the request waits for
    AWREADY. The memory has no random delays here, so those latencies repeat.
    The distance d counts edges from the register port taking the ABORT write
    (the later of its AW and W handshakes) to the first edge with the
    record's AWVALID. By the specification the record keeps the unit's status
    for d of 5 or less, and says ABORTED for d of 6 or more when, two edges
    before the request, AWVALID was low and fewer than eight write bursts were
    outstanding, counting a burst whose B was taken one edge earlier. HALT
    stays 0 here. Otherwise either status is correct.
    """
    env = await kltb.start(dut, "races_abort_window")

    async def body():
        ring, profile = await setup(env, 1, 0)
        other, other_profile = await setup(env, 2, 1)
        writes = kltraffic.RegisterWrites(env)
        channel = kltraffic.WriteChannel(env)
        control = ring.reg(kltb.RING_CTRL)
        latency = {"release to AW": None, "register write": None}
        targets = [None, 12, 8, 7, 6, 5, 4, 3, 2, 1, 0, -1, -2, -4]
        rounds = []
        mismatches = []

        for number, target in enumerate(targets):
            completing = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                                max_iter=1, label=f"round {number} completing",
                                                doorbell=False)
            running = await kltb.post_decode(env, ring, 0, profile, kltraffic.samples(env, profile),
                                             max_iter=32, label=f"round {number} running",
                                             doorbell=False)
            await kltb.post_decode(env, other, 1, other_profile,
                                   kltraffic.samples(env, other_profile), max_iter=8,
                                   label=f"round {number} other ring, in flight")
            result_gate = kltraffic.ResponseGate(env, completing.descriptor.dst, 16)
            record = kltraffic.record_address(ring, ring.cpl_cons)
            issue = kltraffic.AddressIssue(env, record, 16)
            await ring.doorbell()
            await result_gate.wait()
            await kltraffic.wait_consumed(env, ring, ring.prod)
            await env.cycles(20)

            # the record's AW request waits for AWREADY a few cycles
            address_channel = env.ram.write_if.aw_channel

            async def hold_address():
                address_channel.pause = True
                await issue.wait()
                await env.cycles(6)
                address_channel.pause = False

            start = env.cycle() + 4
            release_at = start
            write_at = None
            if target is not None:
                lead = target + latency["register write"] - latency["release to AW"]
                release_at = start + max(0, lead)
                write_at = release_at - lead

            async def abort():
                await kltraffic.at_cycle(env, write_at)
                await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)

            aborting = cocotb.start_soon(abort()) if target is not None else None
            writes_before = len(writes.taken(control))
            await kltraffic.at_cycle(env, release_at)
            holder = cocotb.start_soon(hold_address())
            released = env.cycle()
            result_gate.release()
            await issue.wait()
            latency["release to AW"] = issue.cycle - released
            await holder

            if aborting is None:
                # calibration round: no abort, a harmless write for the register latency
                called = env.cycle()
                await env.write(kltb.IRQ_ENABLE, 0)
                taken = writes.taken(kltb.IRQ_ENABLE)[-1][0]
                latency["register write"] = taken - called
                await env.wait_all()
                env.log.info("calibration: release to AW %d edges, register write %d edges",
                             latency["release to AW"], latency["register write"])
                continue

            await aborting
            taken = writes.taken(control)[writes_before:]
            check(len(taken) == 1, f"round {number}: {len(taken)} RING_CTRL writes seen")
            latency["register write"] = taken[0][0] - write_at
            distance = issue.cycle - taken[0][0]

            # the record says what the ordering gives; the sweep goes on after a mismatch
            free = channel.free(issue.cycle - 2)
            unit = completing.expected.record.status
            if distance < ABORT_TAKES_RECORD:
                allowed = {unit}
            else:
                allowed = {formats.ABORTED} if free else {formats.ABORTED, unit}
            await kltraffic.wait_produced(env, ring, 1)
            seen = formats.Record.unpack(env.ram.read(record, 16)).status
            rounds.append((target, distance, free,
                           " or ".join(formats.STATUS_NAMES[status] for status in sorted(allowed)),
                           formats.STATUS_NAMES.get(seen, str(seen))))
            if seen not in allowed:
                mismatches.append(rounds[-1])
            if seen == formats.ABORTED:
                kltraffic.expect_aborted(completing)
            kltraffic.expect_aborted(running)
            await kltraffic.poll(env, control, 0x3, 0)
            await ring.collect()
            status = await env.read(ring.reg(kltb.RING_STATUS))
            check(status & 0xFF0003 == 0, f"round {number}: RING_STATUS 0x{status:08x} after the abort")

            # other rings go on, and the aborted ring runs again once enabled
            await kltb.post_decode(env, other, 1, other_profile,
                                   kltraffic.samples(env, other_profile), max_iter=4,
                                   label=f"round {number} other ring, after the abort")
            await env.write(control, kltb.RING_ENABLE)
            await env.wait_all()

        writes.stop()
        channel.stop()
        for target, distance, free, wanted, seen in rounds:
            env.log.info("ABORT aimed at d = %d, landed at d = %d, channel %s: expected %s, "
                         "record %s", target, distance, "free" if free else "busy", wanted, seen)

        # the cut, both sides of it, the cycles up to the request and past it
        strict = {distance for _, distance, free, _, _ in rounds
                  if free or distance < ABORT_TAKES_RECORD}
        wanted = set(range(ABORT_TAKES_RECORD + 1)) | {ABORT_TAKES_RECORD + 2}
        check(wanted <= strict and min(strict) < 0,
              f"the sweep landed at d = {sorted(strict)} with a free channel, "
              f"it must reach {sorted(wanted)} and below 0")
        await env.finish()
        check(not mismatches, "records against the ABORT distance d (aimed, landed, channel free, "
                              f"expected, seen): {mismatches}")

    await env.run(body(), 400000)
