"""A reset with the idle interrupt pending, and encodes cut short before an encode of another code."""

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi.constants import AxiResp

import kltb
import kltraffic
from kltb import check
from klmodel import formats
from klmodel.formats import Record
from klmodel.job import Expected

IDLE_BIT = 0x100


class IrqTrace:
    """irq as sampled at every edge, by cycle."""

    def __init__(self, env):
        self.env = env
        self.seen = {}
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            self.seen[self.env.cycle()] = str(dut.irq.value)

    def high_between(self, first, last):
        return [cycle for cycle in range(first, last + 1) if self.seen.get(cycle) != "0"]


async def small_job(env, number, where):
    """A load and an encode of a small code, checked against the model."""
    ring = env.ring(number % 4, size=8, cpl_size=8)
    await ring.program()
    profile, _, _, data = kltraffic.small_profile(env)
    await kltb.load_profile(env, ring, number % 4, data, label=f"load {where}")
    await kltb.post_encode(env, ring, number % 4, profile, kltraffic.information(env, profile),
                           label=f"encode {where}")
    await ring.collect()


@cocotb.test()
async def reset_with_idle_interrupt(dut):
    env = await kltb.start(dut, "cut_short_reset_irq", watch_resets=True)
    trace = IrqTrace(env)

    # IRQ_ENABLE bit 8, IRQ_STATUS bit 8, rst_n low edges, first access a write
    cases = (
        (True, True, 1, False),
        (True, True, 1, True),
        (False, True, 1, False),
        (True, False, 1, True),
        (True, True, 6, False),
        (True, True, 6, True),
    )

    async def body():
        await small_job(env, 0, "before the resets")
        for number, (enabled, pending, low_edges, write) in enumerate(cases):
            where = (f"reset of {low_edges} edges with IRQ_ENABLE bit 8 "
                     f"{'set' if enabled else 'clear'} and IRQ_STATUS bit 8 "
                     f"{'set' if pending else 'clear'}")

            # interrupt state at the reset
            await env.write(kltb.IRQ_STATUS, 0x1FF)
            await env.write(kltb.IRQ_ENABLE, IDLE_BIT if enabled else 0)
            if pending:
                await env.write(kltb.CTRL, 1)
                await kltraffic.poll(env, kltb.STATUS, kltb.STATUS_IDLE, kltb.STATUS_IDLE, step=4)
            status = await env.read(kltb.IRQ_STATUS)
            check(status == (IDLE_BIT if pending else 0),
                  f"{where}: IRQ_STATUS 0x{status:x} before the reset")
            await env.cycles(2)
            irq = str(dut.irq.value)
            check(irq == ("1" if enabled and pending else "0"), f"{where}: irq {irq} before the reset")

            # The block alone may be reset once HALT has reached IDLE.
            await kltraffic.reset_and_access(env, memory_too=not pending, write=write,
                                             cycles=low_edges - 1)
            reset = env.resets_seen[-1]
            check(trace.seen.get(reset.first_low) == irq,
                  f"{where}: irq {trace.seen.get(reset.first_low)} at the first low edge, "
                  f"{irq} before it")

            # register values of the reset
            wanted = {kltb.IRQ_STATUS: 0, kltb.CTRL: 0, kltb.PROFILE_STATUS: 0,
                      kltb.STATUS: kltb.STATUS_IDLE | kltb.STATUS_QUIET}
            if not write:
                wanted[kltb.IRQ_ENABLE] = 0
            for address, value in wanted.items():
                seen = await env.read(address)
                check(seen == value,
                      f"{where}: register 0x{address:03x} reads 0x{seen:x}, reset 0x{value:x}")

            env.delays(0.2)
            await small_job(env, number + 1, f"after the {where}")

            # irq low from the logic's first reset edge through the job
            high = trace.high_between(reset.first_low + 2, env.cycle())
            check(not high, f"{where}: irq not low at edges {high[:8]} (first low edge at cycle "
                            f"{reset.first_low})")
            env.log.info("%s: irq low from cycle %d to %d", where, reset.first_low + 2,
                         env.cycle())

        # the idle interrupt still works after the resets
        await env.write(kltb.IRQ_ENABLE, IDLE_BIT)
        await env.write(kltb.CTRL, 1)
        await kltraffic.poll(env, kltb.STATUS, kltb.STATUS_IDLE, kltb.STATUS_IDLE, step=4)
        await env.cycles(2)
        check(str(dut.irq.value) == "1", "irq low after HALT was written on an idle block")
        await env.write(kltb.IRQ_STATUS, IDLE_BIT)
        await env.cycles(2)
        check(str(dut.irq.value) == "0", "irq high after IRQ_STATUS bit 8 was cleared")
        await env.write(kltb.CTRL, 0)
        await env.write(kltb.IRQ_ENABLE, 0)
        await env.finish()

    await env.run(body(), 200000)


# codes of the encoder cases: Mb = 2, Nb = 6 and Mb = 6, Nb = 10, both GF(4)
def code(env, z, mb):
    if mb == 2:
        info_rows = [[0, 1]] * 4
    else:
        info_rows = [[0, 1, 2], [3, 4, 5], [0, 2, 4], [1, 3, 5]]
    profile = kltb.make_profile(env.rng, m=2, z=z, mb=mb, info_rows=info_rows)
    profile, _, _, data = kltb.image_for(env, profile=profile, designed=False)
    check(profile.z == z, f"Z = {z} does not fit the build ({env.lanes} lanes, {env.edges} edges)")
    return profile, data


async def load_codes(env, ring, shapes):
    """Load (slot, Z, Mb) codes and return their profiles by slot."""
    profiles = {}
    for slot, z, mb in shapes:
        profile, data = code(env, z, mb)
        await kltb.load_profile(env, ring, slot, data, label=f"load Z = {z}, {mb} x {profile.nb}")
        profiles[slot] = profile
    await ring.collect()
    return profiles


# transmissions: the whole codeword, one starting inside a column, or random fields
KINDS = ("plain", "inside a column", "rate matched")


def rate_fields(env, profile, kind):
    """S, P, K0 and E of a transmission of the kind."""
    rng = env.rng
    if kind == "plain":
        return 0, 0, 0, profile.n
    if kind == "inside a column":
        column = int(rng.integers(0, profile.nb))
        return 0, 0, column * profile.z + int(rng.integers(1, profile.z)), profile.n
    s = int(rng.integers(0, profile.k))
    p = int(rng.integers(0, profile.n - profile.k + 1))
    t = profile.n - s - p
    return s, p, int(rng.integers(0, t)), int(rng.integers(1, 3 * t + 1))


def encode_descriptor(env, slot, profile, kind, label):
    """An ENCODE of random information with the fields of the kind, its buffers placed."""
    s, p, k0, e = rate_fields(env, profile, kind)
    information = env.rng.integers(0, 1 << profile.m, size=profile.k - s)
    data = formats.pack_symbols(information, profile.m)
    src = env.alloc(len(data), f"{label} information")
    env.put(src, data)
    dst = env.alloc(formats.packed_length(e, profile.m), f"{label} transmission")
    descriptor = formats.Descriptor(formats.OP_ENCODE, slot=slot,
                                    cookie=int(env.rng.integers(1 << 32)), e=e, k0=k0, s=s, p=p,
                                    src=src, dst=dst)
    return descriptor, len(data), f"{label} ({kind}, S {s} P {p} K0 {k0} E {e})"


async def post_encode(env, ring, slot, profile, kind, label, doorbell=True):
    descriptor, _, label = encode_descriptor(env, slot, profile, kind, label)
    return await ring.post(descriptor, label=label, doorbell=doorbell)


def transmission_writes(env, job, m, before=None):
    """Beats of the job's transmission whose AW the memory took, up to cycle before."""
    start = job.descriptor.dst
    end = start + formats.packed_length(job.descriptor.e, m)
    return sum(beats for cycle, address, beats, _ in env.writes_seen
               if start <= address < end and (before is None or cycle <= before))


@cocotb.test()
async def encode_after_abort(dut):
    """ABORT 4 to 20 cycles after the information read request of an encode, then another encode.

    The register port runs without pauses, so that the ABORT write is taken
    at the edge aimed for.
    """
    env = await kltb.start(dut, "cut_short_abort")
    env.delays(0.2, register_port=False)

    async def body():
        ring = env.ring(1)
        other = env.ring(0)
        await ring.program()
        await other.program()
        profiles = await load_codes(env, ring, ((0, 32, 2), (1, 16, 6)))
        first, second = profiles[0], profiles[1]
        control = ring.reg(kltb.RING_CTRL)

        # register write latency, from the call to the handshake
        writes = kltraffic.RegisterWrites(env)
        await RisingEdge(dut.clk)
        called = env.cycle()
        await env.write(kltb.IRQ_ENABLE, 0)
        latency = writes.taken(kltb.IRQ_ENABLE)[-1][0] - called

        # both codes once without an abort
        for kind in KINDS:
            await post_encode(env, ring, 0, first, kind, "first code")
            await post_encode(env, ring, 1, second, kind, "second code")
        await ring.collect()

        rounds = [(offset, kind) for offset in range(4, 21) for kind in KINDS]
        for number, (offset, kind) in enumerate(rounds):
            job = await post_encode(env, ring, 0, first, kind,
                                    f"encode aborted {offset} cycles after its information read",
                                    doorbell=False)
            job.expected.record.status = formats.ABORTED
            job.check_writes = False
            request = kltraffic.AddressIssue(env, job.descriptor.src, 16, channel="ar")
            await ring.doorbell()
            await request.wait()
            await kltraffic.at_cycle(env, request.cycle + offset - latency)
            await env.write(control, kltb.RING_ENABLE | kltb.RING_ABORT)
            taken = writes.taken(control)[-1][0]
            check(taken - request.cycle == offset,
                  f"{job.label}: ABORT taken {taken - request.cycle} cycles after the request")
            written = transmission_writes(env, job, first.m, taken)
            total = (formats.packed_length(job.descriptor.e, first.m) + 15) // 16
            check(written < total, f"{job.label}: the whole transmission was written before the "
                                   f"ABORT, so the encode was not cut short")
            env.log.info("%s: ABORT taken with %d of %d transmission beats written", job.label,
                         written, total)

            # The next encode is posted on another ring right after the ABORT
            # in odd rounds, and on the aborted ring after its record in even
            # rounds.
            next_kind = KINDS[number % 3]
            if number % 2:
                await post_encode(env, other, 1, second, next_kind, "encode behind the abort")
            await kltraffic.poll(env, control, kltb.RING_ABORT, 0, step=4)
            await ring.collect()
            await env.write(control, kltb.RING_ENABLE)
            if not number % 2:
                await post_encode(env, ring, 1, second, next_kind, "encode after the abort")
            await env.wait_all()
        await env.finish()

    await env.run(body(), 400000)


@cocotb.test()
async def encode_after_read_error(dut):
    """SLVERR and DECERR on the last information beat of an encode, then another encode."""
    env = await kltb.start(dut, "cut_short_read_error", delays=0.2)

    async def body():
        ring = env.ring(2)
        await ring.program()
        profiles = await load_codes(env, ring, ((2, 64, 2), (1, 16, 6)))
        failing, second = profiles[2], profiles[1]
        for kind in KINDS:
            await post_encode(env, ring, 2, failing, kind, "first code")
            await post_encode(env, ring, 1, second, kind, "second code")
        await ring.collect()

        rounds = [(resp, kind, behind) for resp in (AxiResp.SLVERR, AxiResp.DECERR)
                  for kind in KINDS for behind in (False, True)]
        for number, (resp, kind, behind) in enumerate(rounds):
            descriptor, length, label = encode_descriptor(
                env, 2, failing, kind, f"encode with {resp.name} on its last information beat")
            last = descriptor.src + (length - 1) // 16 * 16
            env.read_errors.append((last, last + 16, resp))
            record = Record(cookie=descriptor.cookie, status=formats.DMA_READ_ERR,
                            opcode=formats.OP_ENCODE, desc_index=ring.prod)
            job = await ring.post(descriptor, label=label, expected=Expected(record),
                                  doorbell=False)
            env.log.info("%s, next encode %s", label,
                         "queued behind it" if behind else "posted after its record")

            # the next encode queued behind it, or posted after its record
            next_kind = KINDS[number % 3]
            if behind:
                await post_encode(env, ring, 1, second, next_kind, "encode queued behind",
                                  doorbell=False)
                await ring.doorbell()
            else:
                await ring.doorbell()
                await ring.collect()
                await post_encode(env, ring, 1, second, next_kind, "encode after the record")
            await ring.collect()
            check(transmission_writes(env, job, failing.m) == 0, f"{label}: transmission written")
        await env.finish()

    await env.run(body(), 300000)
