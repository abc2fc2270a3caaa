"""Traffic helpers for the race, reset, dispatch and quiescing tests."""

import bisect

import cocotb
from cocotb.triggers import Event, RisingEdge

import kltb
from kltb import check
from klmodel import formats


# small codes, so that a job takes hundreds of cycles rather than thousands
def small_code(env, mb=4, z=16, m=2, phase_start=(1, 3, 6, 10)):
    """A GF(2^m) code of Mb rows with row degree 4 and column degree 2."""
    columns = []
    for row in range(0, mb, 2):
        columns.append([row, (row + 1) % mb])
    for row in range(0, mb, 2):
        columns.append(sorted([(row + 1) % mb, (row + 2) % mb]))
    profile = kltb.make_profile(env.rng, m=m, z=z, mb=mb, info_rows=columns,
                                phase_start=phase_start)
    return kltb.fit_profile(profile, env.lanes, env.edges)


def small_profile(env, mb=4, z=16, m=2, phase_start=(1, 3, 6, 10)):
    """(profile, phase tables, frontend tables, image) of a small code with random tables."""
    profile = small_code(env, mb, z, m, phase_start)
    return kltb.image_for(env, profile=profile, designed=False)


def samples(env, profile):
    return kltb.random_samples(env.rng, profile.n, profile.m)


def information(env, profile):
    return env.rng.integers(0, 1 << profile.m, size=profile.k)


async def poll(env, address, mask, value, limit=40000, step=10):
    """Read a register until its masked bits equal value."""
    seen = 0
    for _ in range(limit // step):
        seen = await env.read(address)
        if seen & mask == value:
            return seen
        await env.cycles(step)
    raise kltb.TestFailure(f"register 0x{address:03x} never reached 0x{value:x} under mask "
                           f"0x{mask:x} (last 0x{seen:08x})")


async def wait_consumed(env, ring, index):
    """Wait until DESC_CONS of the ring reads index."""
    await poll(env, ring.reg(kltb.DESC_CONS), 0xFFFF, index % ring.size)


async def wait_produced(env, ring, count, limit=40000, step=10):
    """Wait until CPL_PROD is at least count records past the ring's consumer index."""
    for _ in range(limit // step):
        produced = await env.read(ring.reg(kltb.CPL_PROD))
        if (produced - ring.cpl_cons) % ring.cpl_size >= count:
            return produced
        await env.cycles(step)
    raise kltb.TestFailure(f"ring {ring.number}: fewer than {count} records after CPL_CONS "
                           f"{ring.cpl_cons} within {limit} cycles")


async def wait_until(env, condition, limit=40000, what="condition"):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(env.dut.clk)
    raise kltb.TestFailure(f"{what} not seen within {limit} cycles")


async def at_cycle(env, cycle):
    """Wait until the given cycle, or not at all when it has passed."""
    if cycle > env.cycle():
        await env.cycles(cycle - env.cycle())


def descriptor_address(ring, index):
    return ring.desc_base + 32 * (index % ring.size)


def record_address(ring, slot):
    return ring.cpl_base + 16 * (slot % ring.cpl_size)


# holding the memory at one address
class Gate:
    """Holds the memory's reads or writes of a byte range until released.

    The hook sits in the memory model's per-beat access, so a held read
    keeps its R beat back, and a held write has taken its W beat but sends
    no B response. While one access is held the memory serves nothing else
    in that direction, which only adds back-pressure.
    """

    def __init__(self, env, kind, start, end):
        self.env = env
        self.kind = kind
        self.start = start
        self.end = end
        self.reached = Event()
        self.opened = Event()
        self.cycle_reached = None
        interface = env.ram.read_if if kind == "read" else env.ram.write_if
        self.interface = interface
        self.inner = interface._read if kind == "read" else interface._write
        gate = self

        async def held(address, payload):
            if not gate.opened.is_set() and gate.start <= address < gate.end:
                if gate.cycle_reached is None:
                    gate.cycle_reached = env.cycle()
                gate.reached.set()
                await gate.opened.wait()
            return await gate.inner(address, payload)

        if kind == "read":
            interface._read = held
        else:
            interface._write = held

    async def wait(self, limit=40000):
        await wait_until(self.env, lambda: self.reached.is_set(), limit,
                         f"{self.kind} at 0x{self.start:08x}")

    def release(self):
        self.opened.set()
        if self.kind == "read":
            self.interface._read = self.inner
        else:
            self.interface._write = self.inner


class ResponseGate:
    """Holds the B response of the first write burst that touches a byte range.

    The data reach the memory as usual and the memory goes on with other
    bursts. Only that one response is kept back until release.
    """

    def __init__(self, env, start, length):
        self.env = env
        self.start = start
        self.end = start + length
        self.reached = Event()
        self.matched = False
        self.held = None
        self.cycle_reached = None
        writer = env.ram.write_if
        self.writer = writer
        self.inner_write = writer._write
        self.inner_send = writer.b_channel.send
        gate = self

        async def write(address, data):
            if gate.held is None and gate.start <= address < gate.end:
                gate.matched = True
            return await gate.inner_write(address, data)

        async def send(response):
            if gate.matched and gate.held is None:
                gate.held = response
                gate.cycle_reached = env.cycle()
                gate.reached.set()
                return
            await gate.inner_send(response)

        writer._write = write
        writer.b_channel.send = send

    async def wait(self, limit=40000):
        await wait_until(self.env, lambda: self.reached.is_set(), limit,
                         f"write response for 0x{self.start:08x}")

    def release(self):
        self.writer._write = self.inner_write
        self.writer.b_channel.send = self.inner_send
        if self.held is not None:
            cocotb.start_soon(self.inner_send(self.held))


def hold_reads(env, start, length):
    return Gate(env, "read", start, start + length)


def hold_writes(env, start, length):
    return Gate(env, "write", start, start + length)


# port monitors
class Handshakes:
    """Cycle and ID of every handshake of one memory port channel ("b" or "r")."""

    def __init__(self, env, channel):
        self.env = env
        self.channel = channel
        self.seen = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        valid = getattr(dut, f"m_axi_{self.channel}valid")
        ready = getattr(dut, f"m_axi_{self.channel}ready")
        identifier = getattr(dut, f"m_axi_{self.channel}id")
        while True:
            await RisingEdge(dut.clk)
            if str(valid.value) == "1" and str(ready.value) == "1":
                self.seen.append((self.env.cycle(), int(identifier.value)))

    def stop(self):
        self.task.cancel()


class ReadBeats(Handshakes):
    """Cycle and ID of every R handshake on the memory port."""

    def __init__(self, env):
        super().__init__(env, "r")


class WriteResponses(Handshakes):
    """Cycle and ID of every B handshake on the memory port."""

    def __init__(self, env):
        super().__init__(env, "b")

    def record_id(self, ring):
        """AXI ID of the ring's completion record writes."""
        for _, address, _, identifier in self.env.writes_seen:
            if ring.cpl_base <= address < ring.cpl_base + 16 * ring.cpl_size:
                return identifier
        raise kltb.TestFailure(f"ring {ring.number}: no completion record write seen")

    def last(self, identifier):
        cycles = [cycle for cycle, bid in self.seen if bid == identifier]
        return cycles[-1] if cycles else None


class ReadStalls:
    """Runs of cycles in which the memory offers an R beat and the block does not take it.

    Each run is (first cycle, length, ID of the beat offered).
    """

    def __init__(self, env):
        self.env = env
        self.runs = []
        self.open = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            waiting = str(dut.m_axi_rvalid.value) == "1" and str(dut.m_axi_rready.value) != "1"
            if waiting and self.open is None:
                self.open = (self.env.cycle(), int(dut.m_axi_rid.value))
            elif not waiting and self.open is not None:
                self._close()

    def _close(self):
        start, identifier = self.open
        self.runs.append((start, self.env.cycle() - start, identifier))
        self.open = None

    def longest(self):
        return max(self.runs, key=lambda run: run[1], default=(None, 0, None))

    def stop(self):
        self.task.cancel()
        if self.open is not None:
            self._close()


class RegisterWrites:
    """Edge at which the register port took each write, with its address and data.

    A write counts as taken at the later of its AW and W handshakes.
    """

    def __init__(self, env):
        self.env = env
        self.addresses = []  # (edge, address)
        self.data = []  # (edge, data)
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if str(dut.s_axil_awvalid.value) == "1" and str(dut.s_axil_awready.value) == "1":
                self.addresses.append((self.env.cycle(), int(dut.s_axil_awaddr.value)))
            if str(dut.s_axil_wvalid.value) == "1" and str(dut.s_axil_wready.value) == "1":
                self.data.append((self.env.cycle(), int(dut.s_axil_wdata.value)))

    def taken(self, address=None):
        out = [(max(a[0], w[0]), a[1], w[1]) for a, w in zip(self.addresses, self.data)]
        return [entry for entry in out if address is None or entry[1] == address]

    def stop(self):
        self.task.cancel()


class WriteChannel:
    """AWVALID and the write bursts outstanding (AW taken, B not yet taken) at every edge."""

    def __init__(self, env):
        self.env = env
        self.outstanding = 0
        self.history = {}  # edge: (awvalid, outstanding, B taken at the edge)
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            valid = str(dut.m_axi_awvalid.value) == "1"
            taken = str(dut.m_axi_bvalid.value) == "1" and str(dut.m_axi_bready.value) == "1"
            self.history[self.env.cycle()] = (valid, self.outstanding, taken)
            if valid and str(dut.m_axi_awready.value) == "1":
                self.outstanding += 1
            if taken:
                self.outstanding -= 1

    def free(self, edge):
        """AWVALID low and fewer than eight write bursts outstanding at the edge.

        A burst whose B handshake is at the edge before still counts, because
        the block registers write responses at the port.
        """
        valid, outstanding, _ = self.history[edge]
        previous = self.history.get(edge - 1)
        if previous is not None and previous[2]:
            outstanding += 1
        return not valid and outstanding < 8

    def stop(self):
        self.task.cancel()


class AddressIssue:
    """First edge at which AWVALID (or ARVALID) is seen with an address inside a byte range.

    The address of a valid request cannot change before it is taken, so this
    is the cycle in which the block issued the request, whatever the ready
    signal does.
    """

    def __init__(self, env, start, length, channel="aw"):
        self.env = env
        self.start = start
        self.end = start + length
        self.channel = channel
        self.cycle = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        valid = getattr(dut, f"m_axi_{self.channel}valid")
        address_bus = getattr(dut, f"m_axi_{self.channel}addr")
        while self.cycle is None:
            await RisingEdge(dut.clk)
            if str(valid.value) == "1":
                address = int(address_bus.value)
                if self.start <= address < self.end:
                    self.cycle = self.env.cycle()

    async def wait(self, limit=40000):
        await wait_until(self.env, lambda: self.cycle is not None, limit,
                         f"{self.channel.upper()} request at 0x{self.start:08x}")


def record_cycles(env, ring):
    """Cycle at which the memory took each record of the ring, by record slot."""
    out = {}
    for cycle, address, _ in env.write_log:
        if ring.cpl_base <= address < ring.cpl_base + 16 * ring.cpl_size:
            out.setdefault((address - ring.cpl_base) // 16, []).append(cycle)
    return out


def job_record_cycles(env, ring, jobs):
    """Cycle at which the memory took the last record write of each job, in job order."""
    slots = record_cycles(env, ring)
    cycles = []
    for job in jobs:
        check(job.record_slot in slots, f"{job.describe()}: no record write seen")
        cycles.append(slots[job.record_slot][-1])
    return cycles


def descriptor_fetches(env, ring, since=0):
    """Descriptor indices of the ring in fetch order, from the AR requests."""
    out = []
    for _, address, _, _ in env.reads_seen[since:]:
        offset = address - ring.desc_base
        if 0 <= offset < 32 * ring.size and offset % 32 == 0:
            out.append(offset // 32)
    return out


def expect_aborted(job):
    job.expected.record.status = formats.ABORTED
    job.loose = True
    job.check_writes = False


# reset with an access in the first cycle after it
async def reset_and_access(env, memory_too, write=False, cycles=6):
    """Reset the block (and the memory with it when memory_too) and access it in the first cycle.

    rst_n is sampled low at cycles + 1 edges. The access is presented in the
    cycle after the last of them and must be taken at the second edge with
    rst_n high: a read of ID, or a write of IRQ_ENABLE that is read back. The
    ring drivers and the model forget every job, as after kltb.Env.reset.
    """
    dut = env.dut
    env.no_delays()
    dut.rst_n.value = 0
    if memory_too:
        for part in env._memory_parts():
            part.assert_reset(True)
        env.b_pool.clear()
    await env.cycles(cycles)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    if memory_too:
        for part in env._memory_parts():
            part.assert_reset(False)
    if write:
        dut.s_axil_awaddr.value = kltb.IRQ_ENABLE
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = 0x1A5
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        requests = ("awvalid", "wvalid")
        response = "bvalid"
    else:
        dut.s_axil_araddr.value = kltb.ID
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        requests = ("arvalid",)
        response = "rvalid"
    env.block.reset()
    for ring in env.rings.values():
        ring.forget()
    env.rings.clear()

    # every request channel must be taken at the second edge with rst_n high
    taken = {}
    for cycle in range(1, 40):
        await RisingEdge(dut.clk)
        if taken and str(getattr(dut, f"s_axil_{response}").value) == "1":
            break
        for name in requests:
            ready = getattr(dut, f"s_axil_{name.replace('valid', 'ready')}")
            if name not in taken and str(ready.value) == "1":
                taken[name] = cycle
                getattr(dut, f"s_axil_{name}").value = 0
    else:
        raise kltb.TestFailure(f"access presented in the first cycle after reset never completed "
                               f"(taken {taken})")
    env.check_reset_seen("reset with an access in the first cycle", cycles + 1)
    check(all(taken.get(name) == 2 for name in requests),
          f"access presented in the first cycle after reset taken at edges {taken}, "
          f"counted from the first edge with rst_n high")
    if write:
        check(str(dut.s_axil_bresp.value) == "00", "first write after reset not OKAY")
        dut.s_axil_bready.value = 0
    else:
        check(str(dut.s_axil_rresp.value) == "00", "first read after reset not OKAY")
        data = int(dut.s_axil_rdata.value)
        check(data == kltb.ID_VALUE, f"first read after reset gave 0x{data:08x}")
        dut.s_axil_rready.value = 0

    # The register port's own sinks saw the handshake too, so their queues are emptied.
    await RisingEdge(dut.clk)
    env.axil.read_if.r_channel.clear()
    env.axil.write_if.b_channel.clear()
    if write:
        seen = await env.read(kltb.IRQ_ENABLE)
        check(seen == 0x1A5, f"IRQ_ENABLE reads 0x{seen:x} after the write in the first cycle")
        await env.write(kltb.IRQ_ENABLE, 0)


# read bursts and the buffers they serve
class ReadBursts:
    """Every read burst from now on, with its AR cycle and its first and last R beat.

    Beats of one ID come back in AR order, so each R handshake of an ID
    belongs to the oldest burst of that ID still short of beats. Start it
    while no read burst is outstanding.
    """

    def __init__(self, env):
        self.env = env
        self.since = len(env.reads_seen)
        self.beats = ReadBeats(env)

    def stop(self):
        self.beats.stop()

    def bursts(self):
        """(AR cycle, first beat, last beat, address, beats, ID) per burst, None if not seen."""
        waiting = {}
        entries = []
        for cycle, address, length, identifier in self.env.reads_seen[self.since:]:
            entry = [cycle, None, None, address, length, identifier, 0]
            waiting.setdefault(identifier, []).append(entry)
            entries.append(entry)
        for cycle, identifier in self.beats.seen:
            queue = waiting.get(identifier)
            if not queue:
                continue
            entry = queue[0]
            if entry[1] is None:
                entry[1] = cycle
            entry[6] += 1
            if entry[6] == entry[4]:
                entry[2] = cycle
                queue.pop(0)
        return [tuple(entry[:6]) for entry in entries]

    def inside(self, buffers):
        """Bursts whose address falls in one of the (start, length) buffers."""
        return [burst for burst in self.bursts()
                if any(start <= burst[3] < start + length for start, length in buffers)]

    def owner(self, cycle, identifier):
        """The burst of the ID whose beats were due at the cycle."""
        for burst in self.bursts():
            if burst[5] == identifier and burst[0] <= cycle and (burst[2] is None
                                                                 or cycle <= burst[2]):
                return burst
        return None


def busy_cycles(bursts):
    """Cycles in which at least one of the bursts was outstanding, AR to last beat."""
    out = set()
    for ar_cycle, _, last, _, _, _ in bursts:
        if last is not None:
            out.update(range(ar_cycle, last + 1))
    return out


def longest_span(bursts):
    """The burst of the longest time from its first beat to its last, and that time."""
    spans = [(burst[2] - burst[1], burst) for burst in bursts
             if burst[1] is not None and burst[2] is not None]
    if not spans:
        return 0, None
    span, burst = max(spans, key=lambda item: item[0])
    return span, burst


def burst_waits(bursts, runs):
    """(cycles, burst) per burst: cycles from its AR to its last beat with an offered beat held.

    runs are the (first cycle, length, ID) runs of ReadStalls. With a memory
    that answers at once, every such cycle delays the burst's last beat,
    whether the beat held was its own or one of a burst ahead of it.
    """
    held = sorted(cycle for start, length, _ in runs for cycle in range(start, start + length))
    out = []
    for burst in bursts:
        ar_cycle, _, last = burst[0], burst[1], burst[2]
        if last is None:
            continue
        out.append((bisect.bisect_left(held, last) - bisect.bisect_left(held, ar_cycle), burst))
    return out


def ring_record_cycles(env, ring, jobs):
    """Cycle at which the memory took the record of each job, in job order, with record slots reused.

    The k-th record write to a slot belongs to the k-th job of the ring that
    used the slot, so jobs must hold every job the ring has completed.
    """
    slots = record_cycles(env, ring)
    used = {}
    cycles = []
    for job in jobs:
        count = used.get(job.record_slot, 0)
        used[job.record_slot] = count + 1
        writes = slots.get(job.record_slot, [])
        check(count < len(writes), f"{job.describe()}: no record write seen")
        cycles.append(writes[count])
    return cycles


class FirstReads:
    """Waits for the first AR inside given buffers, reading the AR log once."""

    def __init__(self, env):
        self.env = env
        self.position = len(env.reads_seen)

    async def wait(self, buffers, what="read", limit=40000):
        env = self.env
        for _ in range(limit):
            while self.position < len(env.reads_seen):
                address = env.reads_seen[self.position][1]
                self.position += 1
                if any(start <= address < start + length for start, length in buffers):
                    return
            await RisingEdge(env.dut.clk)
        raise kltb.TestFailure(f"no {what} within {limit} cycles")
