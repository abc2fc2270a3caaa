"""Bus errors, abort, HALT and reset of the block alone."""

import cocotb
from cocotbext.axi.constants import AxiResp

import kltb
from kltb import check
from klmodel import formats
from klmodel.formats import Record
from klmodel.job import Expected


async def poll(env, address, mask, value, limit=30000, step=20):
    for _ in range(limit // step):
        seen = await env.read(address)
        if seen & mask == value:
            return seen
        await env.cycles(step)
    raise kltb.TestFailure(f"register 0x{address:03x} never reached 0x{value:x} under mask 0x{mask:x} "
                           f"(last 0x{seen:08x})")


async def setup(env, ring_number, slot=0, **ring_options):
    ring = env.ring(ring_number, **ring_options)
    await ring.program()
    profile, _, _, data = kltb.image_for(env, designed=False)
    await kltb.load_profile(env, ring, slot, data)
    await ring.collect()
    return ring, profile


def samples(env, profile):
    return kltb.random_samples(env.rng, profile.n, profile.m)


@cocotb.test()
async def read_errors(dut):
    env = await kltb.start(dut, "errors_read", delays=0.2)

    async def body():
        ring, profile = await setup(env, 0)
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=3, label="before")
        job = await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=3,
                                     label="sample read error", status=formats.DMA_READ_ERR,
                                     doorbell=False)
        env.read_errors.append((job.descriptor.src + 16, job.descriptor.src + 32))
        harq = env.alloc(profile.n, "HARQ with a read error")
        env.read_errors.append((harq + 48, harq + 64))
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=3, harq_in=True,
                               harq=harq, label="HARQ read error", status=formats.DMA_READ_ERR,
                               doorbell=False)
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        job = await kltb.post_encode(env, ring, 0, profile, information, label="encode",
                                     doorbell=False)
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=3, label="after")
        await env.wait_all()

        # a failed profile load leaves the slot invalid
        _, _, _, data = kltb.image_for(env, designed=False)
        load = await kltb.load_profile(env, ring, 1, data, label="image read error",
                                       status=formats.DMA_READ_ERR, doorbell=False)
        env.read_errors.append((load.descriptor.src + 1024, load.descriptor.src + 1040))
        env.block.slots[1].valid = False
        await kltb.post_decode(env, ring, 1, profile, samples(env, profile), max_iter=3,
                               label="decode on the failed slot")
        await env.finish()
        state = await kltb.profile_status(env, 1)
        check(state & 1 == 0, f"slot 1 state 0x{state:02x} after a failed load, expected invalid")

    await env.run(body(), 300000)


@cocotb.test()
async def harq_read_errors(dut):
    """SLVERR and DECERR on the HARQ buffer read of decodes in a chain of transmissions.

    The failed job writes neither its result nor its HARQ buffer, and the
    transmissions after it combine with the buffer of the last good one.
    """
    env = await kltb.start(dut, "errors_harq_read", delays=0.2)

    async def body():
        ring, profile = await setup(env, 2, slot=1)
        codeword = kltb.random_codeword(env, profile)

        def transmission():
            return kltb.transmission_samples(env, profile, codeword, ebn0=1.0)

        first = await kltb.post_decode(env, ring, 1, profile, transmission(), max_iter=3,
                                       harq_out=True, label="first transmission")
        harq = first.descriptor.harq
        last_beat = (profile.n - 1) // 16
        for number, (resp, beat) in enumerate(((AxiResp.SLVERR, 0), (AxiResp.DECERR, last_beat))):
            buffer = env.alloc(profile.n, f"HARQ buffer with {resp.name}")
            env.read_errors.append((buffer + 16 * beat, buffer + 16 * beat + 16, resp))
            failed = Record(cookie=int(env.rng.integers(1 << 32)), status=formats.DMA_READ_ERR,
                            opcode=formats.OP_DECODE, desc_index=ring.prod)
            src = env.alloc(formats.sample_beats(profile.n, profile.m) * 16, "samples")
            env.put(src, formats.pack_samples(transmission()))
            dst = env.alloc(formats.packed_length(profile.k, profile.m), "result, never written")
            descriptor = formats.Descriptor(formats.OP_DECODE, slot=1, harq_in=True,
                                            harq_out=True, max_iter=3, cookie=failed.cookie,
                                            e=profile.n, src=src, dst=dst, harq=buffer)
            await ring.post(descriptor, label=f"HARQ read {resp.name}", expected=Expected(failed))
            await kltb.post_decode(env, ring, 1, profile, transmission(), max_iter=3,
                                   harq_in=True, harq_out=True, harq=harq,
                                   label=f"transmission {number + 2}")
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        await kltb.post_encode(env, ring, 1, profile, information, label="encode after")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def write_errors(dut):
    env = await kltb.start(dut, "errors_write", delays=0.2)

    async def body():
        ring, profile = await setup(env, 1)
        job = await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=3,
                                     label="result write error", status=formats.DMA_WRITE_ERR,
                                     doorbell=False)
        env.write_errors.append((job.descriptor.dst, job.descriptor.dst + 16))
        job = await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=2,
                                     harq_out=True, label="HARQ write error",
                                     status=formats.DMA_WRITE_ERR, doorbell=False)
        env.write_errors.append((job.descriptor.harq + 512, job.descriptor.harq + 528))
        information = env.rng.integers(0, 1 << profile.m, size=profile.k)
        job = await kltb.post_encode(env, ring, 0, profile, information, label="encode write error",
                                     status=formats.DMA_WRITE_ERR, doorbell=False)
        env.write_errors.append((job.descriptor.dst + 32, job.descriptor.dst + 48))
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=3, label="after")
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def descriptor_fetch_error(dut):
    env = await kltb.start(dut, "errors_fetch", delays=0.2)

    async def body():
        ring, profile = await setup(env, 1)
        await env.write(kltb.IRQ_STATUS, 0x1FF)
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=2, label="first")
        index = ring.prod
        address = ring.desc_base + 32 * index
        env.read_errors.append((address, address + 32))
        fetch_error = Record(cookie=0, status=formats.DESC_FETCH_ERR, opcode=0, desc_index=index)
        descriptor = formats.Descriptor(formats.OP_DECODE, cookie=0x5EED)
        await ring.post(descriptor, label="descriptor fetch error",
                        expected=kltb.Expected(fetch_error))
        await ring.collect()

        status = await poll(env, ring.reg(kltb.RING_STATUS), 1, 1)
        check(status >> 8 & 0xFF == formats.DESC_FETCH_ERR,
              f"RING_STATUS 0x{status:08x}: halt cause is not DESC_FETCH_ERR")
        check(await env.read(ring.reg(kltb.RING_CTRL)) & 1 == 0, "ENABLE still set after the halt")
        consumed = await env.read(ring.reg(kltb.DESC_CONS))
        check(consumed == (index + 1) % ring.size, f"DESC_CONS {consumed}, expected {index + 1}")
        irq_status = await env.read(kltb.IRQ_STATUS)
        check(irq_status >> 5 & 1, f"IRQ_STATUS 0x{irq_status:x} lacks the ring error bit")

        # nothing is fetched while halted; enabling again goes on
        env.read_errors.clear()
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=2,
                               label="after the halt")
        await env.cycles(300)
        check(await env.read(ring.reg(kltb.DESC_CONS)) == consumed, "halted ring fetched")
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        status = await env.read(ring.reg(kltb.RING_STATUS))
        check(status & 0xFF01 == 0, f"RING_STATUS 0x{status:08x} after ENABLE, expected cleared")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def completion_write_error(dut):
    env = await kltb.start(dut, "errors_completion", delays=0.2)

    async def body():
        ring, profile = await setup(env, 2)
        jobs = []
        for number, max_iter in enumerate((2, 6, 2)):
            jobs.append(await kltb.post_decode(env, ring, 0, profile, samples(env, profile),
                                               max_iter=max_iter, label=f"job {number}",
                                               doorbell=False))
        slot = ring.cpl_cons + 1
        env.write_errors.append((ring.cpl_base + 16 * slot, ring.cpl_base + 16 * slot + 16))
        await ring.doorbell()
        await ring.collect(count=1)

        status = await poll(env, ring.reg(kltb.RING_STATUS), 0xFF0001, 1)
        check(status >> 8 & 0xFF == formats.DMA_WRITE_ERR,
              f"RING_STATUS 0x{status:08x}: halt cause is not DMA_WRITE_ERR")
        dropped = await env.read(ring.reg(kltb.DROP_COUNT))
        cookie = await env.read(ring.reg(kltb.DROP_COOKIE))
        produced = await env.read(ring.reg(kltb.CPL_PROD))
        check(dropped == 2, f"DROP_COUNT {dropped}, expected 2")
        check(cookie == jobs[1].descriptor.cookie,
              f"DROP_COOKIE 0x{cookie:08x}, expected 0x{jobs[1].descriptor.cookie:08x}")
        check(produced == slot, f"CPL_PROD {produced} advanced over the failed record, expected {slot}")
        check(await env.read(ring.reg(kltb.RING_CTRL)) & 1 == 0, "ENABLE still set after the halt")
        irq_status = await env.read(kltb.IRQ_STATUS)
        check(irq_status >> 6 & 1, f"IRQ_STATUS 0x{irq_status:x} lacks the ring error bit")

        # the dropped jobs still wrote their results
        for job in list(ring.pending):
            ring._check_writes(job)
        ring.pending.clear()
        env.write_errors.clear()
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE)
        status = await env.read(ring.reg(kltb.RING_STATUS))
        check(status & 0xFF01 == 0, f"RING_STATUS 0x{status:08x} after ENABLE")
        check(await env.read(ring.reg(kltb.DROP_COUNT)) == 0, "DROP_COUNT not cleared by ENABLE")
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=2, label="after")
        await env.finish()

    await env.run(body(), 200000)


@cocotb.test()
async def abort_in_flight(dut):
    env = await kltb.start(dut, "errors_abort", delays=0.1)

    async def body():
        other, profile = await setup(env, 0, slot=0)
        ring = env.ring(1)
        await ring.program()
        await env.write(kltb.IRQ_STATUS, 0x1FF)
        for number in range(3):
            await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=32,
                                   label=f"aborted {number}", doorbell=False)
        await ring.doorbell()
        await kltb.post_decode(env, other, 0, profile, samples(env, profile), max_iter=6,
                               label="other ring")
        for _ in range(1000):
            if await env.read(ring.reg(kltb.DESC_CONS)) >= 2:
                break
            await env.cycles(10)
        await env.cycles(int(env.rng.integers(200, 3000)))
        env.log.info("ABORT of ring 1 written at %d ns", env.cycle() * kltb.PERIOD_PS // 1000)
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE | kltb.RING_ABORT)
        control = await env.read(ring.reg(kltb.RING_CTRL))
        check(control & 1 == 0, f"RING_CTRL 0x{control:x}: ENABLE not cleared by ABORT")
        await poll(env, ring.reg(kltb.RING_CTRL), kltb.RING_ABORT, 0)
        consumed = await env.read(ring.reg(kltb.DESC_CONS))
        check(consumed >= 2, f"DESC_CONS {consumed} after the abort, expected at least 2")

        # every accepted job completes once, ABORTED after the abort took hold
        accepted = list(ring.pending)[:consumed]
        for job in accepted:
            job.expected.record.status = formats.ABORTED
            job.loose = True
            job.check_writes = False
        for job in list(ring.pending)[consumed:]:
            ring.pending.remove(job)
            for address, data in job.expected.writes:
                env.memory_dont_care(address, len(data))
        ring.prod = consumed
        await ring.collect()
        status = await env.read(ring.reg(kltb.RING_STATUS))
        check(status >> 16 & 0xFF == 0, f"RING_STATUS 0x{status:08x}: jobs in flight after the abort")
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def abort_profile_load(dut):
    env = await kltb.start(dut, "errors_abort_load", delays=0.1)

    async def body():
        ring = env.ring(1)
        other = env.ring(2)
        await ring.program()
        await other.program()
        profile, _, _, data = kltb.image_for(env, designed=False)
        load = await kltb.load_profile(env, ring, 3, data, label="aborted load", status=formats.ABORTED)
        await poll(env, ring.reg(kltb.DESC_CONS), 0xFFFF, 1, step=4)
        env.block.slots[3].valid = False
        await kltb.post_decode(env, other, 3, profile, samples(env, profile), max_iter=2,
                               label="held decode", status=formats.PROFILE_INVALID, doorbell=False)
        await other.doorbell()
        await env.write(ring.reg(kltb.RING_CTRL), kltb.RING_ENABLE | kltb.RING_ABORT)
        await poll(env, ring.reg(kltb.RING_CTRL), kltb.RING_ABORT, 0)
        await env.wait_all()
        check(load.record.status == formats.ABORTED, "load not aborted")
        state = await kltb.profile_status(env, 3)
        check(state & 0x7 == 0, f"slot 3 state 0x{state:02x} after an aborted load, expected invalid")
        await env.finish()

    await env.run(body(), 200000)


async def halt_until_idle(env):
    await env.write(kltb.IRQ_STATUS, 0x100)
    await env.write(kltb.CTRL, 1)
    await poll(env, kltb.STATUS, kltb.STATUS_IDLE, kltb.STATUS_IDLE, step=8)
    irq_status = await env.read(kltb.IRQ_STATUS)
    check(irq_status >> 8 & 1, f"IRQ_STATUS 0x{irq_status:x} lacks the idle bit after IDLE rose")
    reads, writes = len(env.reads_seen), len(env.writes_seen)
    await env.cycles(500)
    check(len(env.reads_seen) == reads and len(env.writes_seen) == writes,
          "bursts issued while HALT was set and IDLE read 1")
    status = await env.read(kltb.STATUS)
    check(status & kltb.STATUS_IDLE, f"STATUS 0x{status:x}: IDLE fell while halted")


@cocotb.test()
async def halt_and_resume(dut):
    env = await kltb.start(dut, "errors_halt_resume", delays=0.3)

    async def body():
        ring, profile = await setup(env, 0)
        for number in range(4):
            codeword = kltb.random_codeword(env, profile)
            await kltb.post_decode(env, ring, 0, profile,
                                   kltb.transmission_samples(env, profile, codeword, ebn0=3.0),
                                   max_iter=5, harq_out=number == 1, label=f"decode {number}")
        await env.cycles(int(env.rng.integers(500, 4000)))
        await halt_until_idle(env)
        await env.write(kltb.CTRL, 0)
        await env.finish()

    await env.run(body(), 300000)


@cocotb.test()
async def halt_then_reset_alone(dut):
    env = await kltb.start(dut, "errors_halt_reset", delays=0.3)

    async def body():
        ring, profile = await setup(env, 3)
        for number in range(3):
            await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=4,
                                   harq_out=True, label=f"decode {number}")
        await env.cycles(int(env.rng.integers(1000, 5000)))
        await halt_until_idle(env)
        await env.reset(cycles=5, memory_too=False)
        status = await env.read(kltb.STATUS)
        check(status == kltb.STATUS_IDLE | kltb.STATUS_QUIET, f"STATUS 0x{status:x} after reset")
        check(await env.read(kltb.CTRL) == 0, "CTRL not reset")

        ring, profile = await setup(env, 3)
        await kltb.post_decode(env, ring, 0, profile, samples(env, profile), max_iter=4,
                               harq_out=True, label="after reset")
        await env.finish()

    await env.run(body(), 300000)
