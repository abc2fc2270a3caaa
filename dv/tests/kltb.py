"""Top-level testbench of kl_top: clock, AXI agents, rings and checkers."""

import logging
import os
import zlib
from collections import deque
from dataclasses import dataclass, field as dataclass_field, replace
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout
from cocotbext.axi import AxiBus, AxiLiteBus, AxiLiteMaster, AxiRam
from cocotbext.axi.constants import AxiResp

from klmodel import formats, image
from klmodel.formats import Descriptor, Record
from klmodel.job import Block, Expected, Memory

PERIOD_PS = 2600
CLOCK_MHZ = 384.0

# global registers
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
PROFILE_STATUS = 0x018
BUILD_GF = 0x01C
CN_ACTIVE = 0x020
VN_ACTIVE = 0x024
SYN_ACTIVE = 0x028
TABLE_LOADS = 0x02C
COUNTER_CLEAR = 0x030
TABLE_WAIT = 0x034

# ring registers, offset within the ring block
RING_CTRL = 0x00
RING_STATUS = 0x04
DESC_BASE = 0x08
DESC_SIZE = 0x0C
DESC_PROD = 0x10
DESC_CONS = 0x14
CPL_BASE = 0x18
CPL_SIZE = 0x1C
CPL_PROD = 0x20
CPL_CONS = 0x24
DROP_COUNT = 0x28
DROP_COOKIE = 0x2C

ID_VALUE = 0x4B4C4450
STATUS_IDLE = 1
STATUS_BUSY = 2
STATUS_QUIET = 4
RING_ENABLE = 1
RING_ABORT = 2

MEMORY_BASE = 0x0010_0000

# valid and ready outputs of both ports
HANDSHAKE_OUTPUTS = (
    "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
    "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
)

CASES = Path(__file__).resolve().parent / "cases"


def ring_register(ring, offset):
    return 0x100 + 0x40 * ring + offset


class TestFailure(AssertionError):
    pass


class MemoryFault(IOError):
    """Injected error of the memory model, answered with resp."""

    def __init__(self, resp):
        super().__init__(f"injected {resp.name}")
        self.resp = resp


def check(condition, message):
    if not condition:
        raise TestFailure(message)


def build_parameters():
    return (
        int(os.environ.get("KL_LANES", 16)),
        int(os.environ.get("KL_EDGES", 6144)),
        int(os.environ.get("KL_MSG_W", 5)),
    )


def build_field_limit():
    return int(os.environ.get("KL_GF_M_MAX", 4))


def random_pauses(rng, probability):
    """Endless pause pattern for a cocotbext-axi channel."""
    while True:
        block = rng.random(256) < probability
        for value in block:
            yield bool(value)


@dataclass
class Job:
    ring: "Ring"
    index: int
    descriptor: Descriptor
    expected: Expected
    label: str = ""
    check_writes: bool = True
    loose: bool = False  # only status, cookie, opcode and index are checked
    record: Record = None
    record_slot: int = -1
    overwritten: set = dataclass_field(default_factory=set)  # writes a later job replaces
    cycle_posted: int = 0
    cycle_done: int = 0

    def describe(self):
        d = self.descriptor
        return (
            f"{self.label or 'job'} ring {self.ring.number} index {self.index} opcode {d.opcode} "
            f"slot {d.slot} E {d.e} K0 {d.k0} S {d.s} P {d.p} MAX_ITER {d.max_iter} "
            f"HARQ_IN {int(d.harq_in)} HARQ_OUT {int(d.harq_out)}"
        )


@dataclass
class ResetSeen:
    first_low: int  # cycle of the first edge with rst_n sampled low
    first_high: int  # cycle of the first edge with rst_n sampled high again
    low_edges: int
    checked: int  # edges at which every handshake output was checked


class Env:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.seed = int(cocotb.RANDOM_SEED)
        self.rng = np.random.default_rng([self.seed, zlib.crc32(name.encode())])
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.log.setLevel(logging.INFO)
        self.lanes, self.edges, self.msg_w = build_parameters()
        self.gf_m_max = build_field_limit()
        self.block = Block(self.lanes, self.edges, self.msg_w, self.gf_m_max)
        self.mirror = Memory()
        self.next_address = MEMORY_BASE
        self.regions = []  # (address, length, label)
        # (start, end) or (start, end, resp); DECERR needs the reordering
        # memory of reorder(), the plain one answers every error with SLVERR
        self.read_errors = []
        self.write_errors = []
        self.rings = {}
        self.reads_seen = []  # (cycle, address, length, id)
        self.write_log = []  # (cycle, address, length)
        self.protocol_errors = []
        self.b_pool = []
        self.acceptor = None
        self.register_reads = deque()
        self.unknown_reads = []
        self.reset_watch = None
        self.resets_seen = []  # ResetSeen per reset, in order
        self.reset_errors = []
        # functions called by finish() after the memory is compared
        self.end_checks = []

        self.clock = Clock(dut.clk, PERIOD_PS, unit="ps")
        self.clock.start()
        dut.rst_n.value = 0
        dut.test_en.value = 0
        self._idle_inputs()
        self.axil = AxiLiteMaster(
            AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False
        )
        # The memory has its own reset, so the block can be reset alone.
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, None, size=2**32)
        for logger in ("cocotb.kl_top.s_axil", "cocotb.kl_top.m_axi", "cocotb.kl_top"):
            logging.getLogger(logger).setLevel(logging.WARNING)
        self._hook_ram()

    def _idle_inputs(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(dut, f"s_axil_{name}").value = 0
        for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
            getattr(dut, f"m_axi_{name}").value = 0

    # memory model hooks: fault injection, burst checks, traffic log
    def _hook_ram(self):
        env = self
        ram = self.ram

        async def read(address, length):
            for start, end, *resp in env.read_errors:
                if start <= address < end:
                    raise MemoryFault(resp[0] if resp else AxiResp.SLVERR)
            return ram.read(address % ram.size, length)

        async def write(address, data):
            if any(start <= address < end for start, end in env.write_errors):
                raise IOError("injected write error")
            env.write_log.append((env.cycle(), address, len(data)))
            ram.write(address % ram.size, data)

        ram.read_if._read = read
        ram.write_if._write = write

        # Unknown read data is recorded against the address and read as 0, so
        # the test fails with the register named.
        sink = self.axil.read_if.r_channel
        receive_r = sink.recv

        async def resolved():
            response = await receive_r()
            if not response.rdata.is_resolvable:
                address = env.register_reads[0] if env.register_reads else -1
                env.unknown_reads.append((address, str(response.rdata)))
                response.rdata = 0
            return response

        sink.recv = resolved

        def watch(channel, kind):
            receive = channel.recv

            async def checked():
                request = await receive()
                env._check_burst(request, kind)
                return request

            channel.recv = checked

        watch(ram.read_if.ar_channel, "ar")
        watch(ram.write_if.aw_channel, "aw")
        self.writes_seen = []

    def _check_burst(self, request, kind):
        address = int(getattr(request, f"{kind}addr"))
        length = int(getattr(request, f"{kind}len"))
        size = int(getattr(request, f"{kind}size"))
        burst = int(getattr(request, f"{kind}burst"))
        extras = [int(getattr(request, f"{kind}{name}")) for name in ("lock", "cache", "prot")]
        problems = []
        if size != 4:
            problems.append(f"size {size}")
        if burst != 1:
            problems.append(f"burst type {burst}")
        if length > 15:
            problems.append(f"len {length}")
        if address % 16:
            problems.append("unaligned")
        if (address % 4096) + 16 * (length + 1) > 4096:
            problems.append("crosses 4 KB")
        if any(extras):
            problems.append(f"lock/cache/prot {extras}")
        if kind == "ar":
            identifier = int(request.arid)
            self.reads_seen.append((self.cycle(), address, length + 1, identifier))
        else:
            self.writes_seen.append((self.cycle(), address, length + 1, int(request.awid)))
        if problems:
            message = f"{kind.upper()} burst at 0x{address:08x}: " + ", ".join(problems)
            self.protocol_errors.append(message)
            self.log.error(message)

    # time
    def cycle(self):
        return int(get_sim_time("ps")) // PERIOD_PS

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def run(self, body, limit_cycles):
        """Run a coroutine under a cycle watchdog, then the end-of-test checks."""
        try:
            await with_timeout(body, limit_cycles * PERIOD_PS, "ps")
        except cocotb.triggers.SimTimeoutError:
            pending = [job.describe() for ring in self.rings.values() for job in ring.pending]
            raise TestFailure(
                f"watchdog: {limit_cycles} cycles passed; jobs without a record: {pending[:4]}"
            )
        check(not self.protocol_errors, f"AXI protocol: {self.protocol_errors[:4]}")
        check(not self.reset_errors, f"ports in reset: {self.reset_errors[:4]}")

    # reset and traffic shaping
    def _memory_parts(self):
        ram = self.ram
        return (ram.read_if, ram.write_if, ram.read_if.ar_channel, ram.read_if.r_channel,
                ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel)

    async def reset(self, cycles=10, memory_too=True):
        """Reset the block, and the memory with it unless memory_too is False."""
        self.dut.rst_n.value = 0
        if memory_too:
            for part in self._memory_parts():
                part.assert_reset(True)
            self.b_pool.clear()
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        if memory_too:
            for part in self._memory_parts():
                part.assert_reset(False)
        self.block.reset()
        for ring in self.rings.values():
            ring.forget()
        await RisingEdge(self.dut.clk)

    def watch_resets(self):
        """Check the handshake outputs at every edge at which the logic is in reset."""
        if self.reset_watch is None:
            self.reset_watch = cocotb.start_soon(self._watch_resets())

    async def _watch_resets(self):
        # The edge after each low sample is checked, so the first low edge is
        # not (a transfer may still complete there) and the first high edge is.
        dut = self.dut
        outputs = [(name, getattr(dut, name)) for name in HANDSHAKE_OUTPUTS]
        while True:
            while str(dut.rst_n.value) == "1":
                await dut.rst_n.value_change
            low_edges = 0
            checked = 0
            first_low = None
            while True:
                await RisingEdge(dut.clk)
                sampled_high = str(dut.rst_n.value) == "1"
                if low_edges:
                    high = [f"{name}={signal.value}" for name, signal in outputs
                            if str(signal.value) != "0"]
                    if high:
                        where = ("first edge with rst_n high" if sampled_high
                                 else f"low edge {low_edges + 1}")
                        self.reset_errors.append(f"cycle {self.cycle()} ({where}): "
                                                 + ", ".join(high))
                    checked += 1
                if sampled_high:
                    break
                if not low_edges:
                    first_low = self.cycle()
                low_edges += 1
            if low_edges:
                self.resets_seen.append(ResetSeen(first_low, self.cycle(), low_edges, checked))

    def check_reset_seen(self, where, low_edges):
        """The last reset had low_edges edges with rst_n low, all checked and clean."""
        check(self.reset_watch is not None, f"{where}: reset watch not started")
        check(self.resets_seen, f"{where}: the reset watch saw no reset")
        seen = self.resets_seen[-1]
        check(seen.low_edges == low_edges and seen.checked == low_edges,
              f"{where}: reset watch saw {seen}, expected {low_edges} low edges")
        check(not self.reset_errors, f"{where}: handshake outputs high in reset: "
              f"{self.reset_errors[:4]}")

    def memory_dont_care(self, start, length):
        """Take the memory's bytes as expected, for buffers of jobs cut short."""
        self.mirror.write(start, self.ram.read(start, length))

    def forget_regions(self):
        for start, length, _ in self.regions:
            self.memory_dont_care(start, length)

    def delays(self, probability=0.3, register_port=True):
        """Random back-pressure and response delays on both ports."""
        ram = self.ram
        rng = self.rng
        for channel in (ram.read_if.ar_channel, ram.write_if.aw_channel, ram.write_if.w_channel,
                        ram.read_if.r_channel, ram.write_if.b_channel):
            channel.set_pause_generator(random_pauses(np.random.default_rng(rng.integers(1 << 30)),
                                                      probability))
        if register_port:
            for channel in (self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                            self.axil.write_if.b_channel, self.axil.read_if.ar_channel,
                            self.axil.read_if.r_channel):
                channel.set_pause_generator(
                    random_pauses(np.random.default_rng(rng.integers(1 << 30)), probability)
                )

    def reorder(self, seed=None):
        """Let the memory keep up to 16 bursts and answer different IDs out of order.

        Bursts of one ID keep their order, and the beats of a burst stay
        together, as the interface allows. The number of bursts outstanding
        at the memory is checked against eight in each direction.
        """
        rng = np.random.default_rng(self.rng.integers(1 << 30) if seed is None else seed)
        env = self
        ram = self.ram
        reader = ram.read_if
        writer = ram.write_if

        async def process_read():
            pending = []
            arrived = cocotb.triggers.Event()

            async def accept():
                while True:
                    request = await reader.ar_channel.recv()
                    pending.append((int(request.arid), int(request.araddr), int(request.arlen) + 1))
                    if len(pending) > 8:
                        env.protocol_errors.append(f"{len(pending)} read bursts outstanding")
                    arrived.set()

            # A reset of the memory restarts this process; the old acceptor must
            # not keep taking requests.
            if env.acceptor is not None and not env.acceptor.done():
                env.acceptor.cancel()
            env.acceptor = cocotb.start_soon(accept())
            while True:
                if not pending:
                    arrived.clear()
                    await arrived.wait()
                    continue
                await ClockCycles(env.dut.clk, int(rng.integers(0, 4)))
                heads = {}
                for position, (identifier, _, _) in enumerate(pending):
                    heads.setdefault(identifier, position)
                choice = list(heads.values())[int(rng.integers(len(heads)))]
                identifier, address, length = pending[choice]
                for beat in range(length):
                    response = reader.r_channel._transaction_obj()
                    response.rid = identifier
                    response.rlast = beat == length - 1
                    response.rresp = AxiResp.OKAY
                    try:
                        data = await reader._read(address + 16 * beat, 16)
                    except MemoryFault as fault:
                        data = bytes(16)
                        response.rresp = fault.resp
                    response.rdata = int.from_bytes(data, "little")
                    await reader.r_channel.send(response)
                # the burst counts as outstanding until its last beat is taken
                while not reader.r_channel.idle():
                    await RisingEdge(env.dut.clk)
                pending.pop(choice)

        reader._process_read = process_read
        if reader._process_read_cr is not None:
            reader._process_read_cr.kill()
            reader._process_read_cr = cocotb.start_soon(process_read())

        # write responses held in a pool and released in random order across IDs
        pool = self.b_pool
        released = cocotb.triggers.Event()
        send_b = writer.b_channel.send

        async def hold(response):
            pool.append(response)
            if len(pool) > 8:
                env.protocol_errors.append(f"{len(pool)} write bursts outstanding")
            released.set()

        async def release():
            while True:
                if not pool:
                    released.clear()
                    await released.wait()
                    continue
                await ClockCycles(env.dut.clk, int(rng.integers(0, 6)))
                heads = {}
                for position, response in enumerate(pool):
                    heads.setdefault(int(response.bid), position)
                choice = list(heads.values())[int(rng.integers(len(heads)))]
                await send_b(pool.pop(choice))

        writer.b_channel.send = hold
        self.release_task = cocotb.start_soon(release())

    def no_delays(self):
        ram = self.ram
        for channel in (ram.read_if.ar_channel, ram.write_if.aw_channel, ram.write_if.w_channel,
                        ram.read_if.r_channel, ram.write_if.b_channel,
                        self.axil.write_if.aw_channel, self.axil.write_if.w_channel,
                        self.axil.write_if.b_channel, self.axil.read_if.ar_channel,
                        self.axil.read_if.r_channel):
            channel.clear_pause_generator()
            channel.pause = False

    # register port
    async def read(self, address):
        self.register_reads.append(address)
        try:
            response = await self.axil.read(address, 4)
        finally:
            self.register_reads.popleft()
        check(not self.unknown_reads,
              f"register 0x{address:03x} read unknown bits: {self.unknown_reads[:1]}")
        check(response.resp == AxiResp.OKAY, f"read of 0x{address:03x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def write(self, address, value):
        response = await self.axil.write(address, int(value).to_bytes(4, "little"))
        check(response.resp == AxiResp.OKAY, f"write of 0x{address:03x} answered {response.resp}")

    async def write_bytes(self, address, data):
        response = await self.axil.write(address, bytes(data))
        check(response.resp == AxiResp.OKAY, f"write of 0x{address:03x} answered {response.resp}")

    # memory
    def alloc(self, length, label="", cross_4k=False):
        """A 16-byte aligned buffer filled with random bytes in memory and mirror."""
        start = self.next_address
        if cross_4k:
            # The next 4 KB line that leaves room below it for the buffer's head
            head = 16 * int(self.rng.integers(1, 8))
            start = (start + head + 4095) // 4096 * 4096 - head
        else:
            start += 16 * int(self.rng.integers(0, 64))
        end = start + length
        self.next_address = (end + 64 + 15) // 16 * 16
        filler = self.rng.integers(0, 256, size=length + 64, dtype=np.uint8).tobytes()
        self.ram.write(start, filler)
        self.mirror.write(start, filler)
        self.regions.append((start, length + 64, label))
        return start

    def put(self, address, data):
        self.ram.write(address, bytes(data))
        self.mirror.write(address, bytes(data))

    def compare_memory(self):
        for start, length, label in self.regions:
            seen = self.ram.read(start, length)
            wanted = self.mirror.read(start, length)
            if seen != wanted:
                offset = next(i for i in range(length) if seen[i] != wanted[i])
                raise TestFailure(
                    f"memory of {label or 'buffer'} at 0x{start:08x}: byte {offset} is "
                    f"0x{seen[offset]:02x}, expected 0x{wanted[offset]:02x} "
                    f"(seen {seen[offset:offset + 8].hex()}, expected {wanted[offset:offset + 8].hex()})"
                )

    # profiles
    def load_image(self, data, label="profile image"):
        address = self.alloc(len(data), label)
        self.put(address, data)
        return address

    # rings
    def ring(self, number, size=16, cpl_size=16):
        ring = Ring(self, number, size, cpl_size)
        self.rings[number] = ring
        return ring

    async def wait_all(self, poll=64):
        """Wait until every posted job has its record, checking each."""
        await cocotb.triggers.gather(*[ring.collect(poll) for ring in self.rings.values()])

    async def finish(self, settle=400):
        """End-of-test checks: no stray record, no stray write, quiet block."""
        await self.wait_all()
        await self.cycles(settle)
        for ring in self.rings.values():
            await ring.check_no_more()
        self.compare_memory()
        check(not self.protocol_errors, f"AXI protocol: {self.protocol_errors[:4]}")
        for end_check in self.end_checks:
            end_check()


class Ring:
    def __init__(self, env, number, size=16, cpl_size=16):
        self.env = env
        self.number = number
        self.size = size
        self.cpl_size = cpl_size
        self.desc_base = env.alloc(32 * size, f"ring {number} descriptors")
        self.cpl_base = env.alloc(16 * cpl_size, f"ring {number} completions")
        self.prod = 0
        self.cpl_cons = 0
        self.pending = deque()
        self.done = []
        self.irq_checks = True
        # CPL_PROD as read just after our last clear of the completion bit
        self.acknowledged = 0
        # records whose slots were handed back by a completed CPL_CONS write
        self.records_freed = 0

    def reg(self, offset):
        return ring_register(self.number, offset)

    async def program(self, enable=True, prod=None, cons=None):
        env = self.env
        await env.write(self.reg(RING_CTRL), 0)
        await env.write(self.reg(DESC_BASE), self.desc_base)
        await env.write(self.reg(DESC_SIZE), self.size)
        await env.write(self.reg(DESC_CONS), self.prod if cons is None else cons)
        await env.write(self.reg(DESC_PROD), self.prod if prod is None else prod)
        await env.write(self.reg(CPL_BASE), self.cpl_base)
        await env.write(self.reg(CPL_SIZE), self.cpl_size)
        await env.write(self.reg(CPL_PROD), self.cpl_cons)
        await env.write(self.reg(CPL_CONS), self.cpl_cons)
        self.acknowledged = self.cpl_cons
        if enable:
            await env.write(self.reg(RING_CTRL), RING_ENABLE)

    def model(self, descriptor, index):
        env = self.env
        expected = env.block.run(descriptor, env.mirror.read, index)
        for address, data in expected.writes:
            env.mirror.write(address, data)
        return expected

    async def post(self, descriptor, label="", doorbell=True, expected=None, loose=False,
                   status=None, dont_care=False):
        """Write a descriptor, model its job, and ring the doorbell.

        status replaces the model's status for a job with an injected fault;
        its record is then compared loosely and its buffers are not checked.
        """
        env = self.env
        index = self.prod
        if expected is None:
            if status is None:
                expected = self.model(descriptor, index)
            else:
                expected = env.block.run(descriptor, env.mirror.read, index)
                expected.record.status = status
                loose = True
                dont_care = True
        job = Job(self, index, descriptor, expected, label=label, loose=loose,
                  check_writes=not dont_care, cycle_posted=env.cycle())
        # A buffer that a later job writes again (a HARQ chain) can only be
        # checked at the end of the test.
        for ring in env.rings.values():
            for earlier in ring.pending:
                for address, data in earlier.expected.writes:
                    for new_address, new_data in expected.writes:
                        if address < new_address + len(new_data) and new_address < address + len(data):
                            earlier.overwritten.add(address)
        env.put(self.desc_base + 32 * index, descriptor.pack())
        self.prod = (self.prod + 1) % self.size
        self.pending.append(job)
        if doorbell:
            await self.doorbell()
        return job

    def forget(self):
        """Drop the ring's state after a reset; its buffers become don't care."""
        for job in self.pending:
            for address, data in job.expected.writes:
                self.env.memory_dont_care(address, len(data) + 32)
        self.pending.clear()
        self.prod = 0
        self.cpl_cons = 0
        self.acknowledged = 0
        self.env.memory_dont_care(self.cpl_base, 16 * self.cpl_size)

    async def doorbell(self):
        await self.env.write(self.reg(DESC_PROD), self.prod)

    async def collect(self, poll=64, count=None):
        """Check records as CPL_PROD advances, until no job is pending or count records are taken.

        poll is the pause in cycles between reads of CPL_PROD, or a function
        that returns it. The completion bit must be set whenever CPL_PROD has
        moved past the index we read just after our last clear of it.
        """
        env = self.env
        target = None if count is None else len(self.done) + count

        def wanted():
            return len(self.pending) if target is None else target - len(self.done)

        while wanted() > 0:
            produced = await env.read(self.reg(CPL_PROD))
            check(produced < self.cpl_size, f"ring {self.number} CPL_PROD {produced} out of range")
            if produced != self.acknowledged and self.irq_checks:
                status = await env.read(IRQ_STATUS)
                check(status >> self.number & 1,
                      f"ring {self.number}: CPL_PROD advanced to {produced}, IRQ_STATUS 0x{status:x} "
                      f"lacks the completion bit")

                # A clear also acknowledges records that land while it is on its
                # way, so we clear only when every pending job's record is ours
                # to take. A job posted from now on rings its doorbell after the
                # clear on the same register port, so it cannot land before it.
                if len(self.pending) <= wanted():
                    await env.write(IRQ_STATUS, 1 << self.number)
                    produced = self.acknowledged = await env.read(self.reg(CPL_PROD))
            while self.cpl_cons != produced and wanted() > 0:
                self._check_record(self.cpl_cons)
                self.cpl_cons = (self.cpl_cons + 1) % self.cpl_size
            await env.write(self.reg(CPL_CONS), self.cpl_cons)
            self.records_freed = len(self.done)
            if wanted() > 0:
                await env.cycles(poll() if callable(poll) else poll)

    def _check_record(self, slot):
        env = self.env
        address = self.cpl_base + 16 * slot
        data = env.ram.read(address, 16)
        seen = Record.unpack(data)
        check(self.pending, f"ring {self.number}: record with no job pending: {seen.describe()}")
        job = self.pending.popleft()
        job.record = seen
        job.record_slot = slot
        job.cycle_done = env.cycle()
        wanted = job.expected.record
        if job.loose:
            same = (seen.cookie, seen.status, seen.opcode, seen.desc_index) == (
                wanted.cookie, wanted.status, wanted.opcode, wanted.desc_index)
        else:
            same = seen == wanted
        check(same, f"{job.describe()}: record {seen.describe()}, expected {wanted.describe()}")
        env.mirror.write(address, data)
        if job.check_writes:
            self._check_writes(job)
        else:
            self.release(job)
        self.done.append(job)
        env.log.info("ring %d index %d: %s", self.number, job.index, seen.describe())

    def release(self, job):
        """The buffers a job may have written become don't care."""
        for address, data in job.expected.writes:
            self.env.memory_dont_care(address, len(data) + 32)

    def _check_writes(self, job):
        env = self.env
        for address, data in job.expected.writes:
            if address in job.overwritten:
                continue
            seen = env.ram.read(address, len(data))
            if seen != data:
                offset = next(i for i in range(len(data)) if seen[i] != data[i])
                what = "result"
                if job.descriptor.harq_out and address == job.descriptor.harq & ~0xF:
                    what = "HARQ buffer"
                elif job.descriptor.opcode == formats.OP_ENCODE:
                    what = "transmission"
                record = job.record.describe() if job.record is not None else "dropped"
                raise TestFailure(
                    f"{job.describe()}: {what} byte {offset} of {len(data)} is 0x{seen[offset]:02x}, "
                    f"expected 0x{data[offset]:02x} (record {record})"
                )
            tail = address + len(data)
            guard = 16 - tail % 16 + 16
            check(env.ram.read(tail, guard) == env.mirror.read(tail, guard),
                  f"{job.describe()}: bytes written past the end of the buffer at 0x{tail:08x}")

    async def check_no_more(self):
        env = self.env
        check(not self.pending, f"ring {self.number}: {len(self.pending)} jobs without a record")
        produced = await env.read(self.reg(CPL_PROD))
        check(produced == self.cpl_cons,
              f"ring {self.number}: CPL_PROD {produced}, expected {self.cpl_cons} (extra record)")
        status = await env.read(self.reg(RING_STATUS))
        check(status >> 16 & 0xFF == 0, f"ring {self.number}: {status >> 16 & 0xFF} jobs still in flight")


# channel and cases
def channel_module():
    try:
        from tabdesign import channel
    except ImportError:
        return None
    return channel


def noise_sigma(ebn0_db, rate):
    channel = channel_module()
    if channel is not None:
        return channel.noise_sigma(ebn0_db, rate)
    return float(np.sqrt(1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))))


def symbol_samples(symbols, m, sigma, rng):
    """Quantized samples (..., m) of BPSK over AWGN with the team's quantizer."""
    channel = channel_module()
    if channel is not None:
        samples, _ = channel.symbol_samples(symbols, m, sigma, rng)
        return samples
    symbols = np.asarray(symbols)
    bits = (symbols[..., None] >> np.arange(m)) & 1
    received = 1.0 - 2.0 * bits + sigma * rng.standard_normal(bits.shape)
    return np.clip(np.floor(received / 0.25) + 8, 0, 15).astype(np.int64)


def team_profile(name):
    """A profile of the table designer, or None when its package is missing."""
    try:
        from tabdesign import codes
    except ImportError:
        return None
    return codes.PROFILES[name]()[0]


def designed_image(name, msg_w, gf_m_max=4):
    """Image bytes of a committed case for profile name at MSG_W and GF_M_MAX, or None."""
    suffix = "" if gf_m_max == 4 else f"_g{gf_m_max}"
    for pattern in (f"{name}_w{msg_w}{suffix}.img",):
        found = sorted(CASES.glob(pattern))
        if found:
            return found[0].read_bytes()
    return None


def default_profile(rng):
    profile = team_profile("default")
    if profile is None:
        profile = image.random_profile(rng, m=2, z=128, mb=8, nb=16, info_degrees=3, balanced=True,
                                       phase_start=(1, 3, 6, 10))
    return profile


def fit_profile(profile, lanes, edges):
    """Change Z so that a profile fits the build (the code changes, the structure stays).

    Z shrinks until it fits the edges and is a multiple of the lanes, and a Z
    below the lane count grows to it.
    """
    z = profile.z
    while z > 0 and (profile.count * z > edges or z % lanes):
        z -= 16
    if z <= 0:
        z = lanes
    check(profile.count * z <= edges, f"no Z fits {profile.count} circulants in {edges} edges")
    if z == profile.z:
        return profile
    circulants = [(r, c, s % z, h) for r, c, s, h in profile.circulants]
    return replace(profile, z=z, circulants=circulants, col_order=list(profile.col_order))


def with_schedule(data, schedule):
    """Image bytes as version 3 with another schedule byte."""
    data = bytearray(data)
    data[1] = image.VERSION
    data[image.SCHEDULE_BYTE] = schedule
    return bytes(data)


def image_for(env, profile=None, name="default", seed=None, designed=True, schedule=None):
    """(profile, phase tables, frontend tables, image bytes) for this build.

    Designed tables are used when the case exists; otherwise random tables.
    schedule replaces the schedule of the case or of the profile given.
    """
    rng = env.rng if seed is None else np.random.default_rng(seed)
    if designed and profile is None:
        data = designed_image(name, env.msg_w, env.gf_m_max)
        if data is not None:
            if schedule is not None:
                data = with_schedule(data, schedule)
            parsed = image.read_profile_image(data, env.msg_w, env.gf_m_max)
            if not image.image_errors(data, env.lanes, env.edges, env.msg_w, env.gf_m_max):
                return (*parsed, data)
            env.log.warning("case %s does not fit this build, using random tables", name)
        else:
            env.log.warning("no designed case for %s at MSG_W %d and GF_M_MAX %d, using random tables",
                            name, env.msg_w, env.gf_m_max)
    if profile is None:
        profile = default_profile(rng) if name == "default" else team_profile(name)
    profile = fit_profile(profile, env.lanes, env.edges)
    if schedule is not None:
        profile = replace(profile, schedule=schedule)
    phases = [image.random_phase_tables(rng, env.msg_w, profile.m, env.gf_m_max) for _ in range(4)]
    fe = image.random_frontend_tables(rng, env.gf_m_max)
    return profile, phases, fe, image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)


def table_image(env, profile, seed=None):
    """Image of a profile as it is, with random tables, for loads the build may refuse."""
    rng = env.rng if seed is None else np.random.default_rng(seed)
    # in the build's layout even when m is above its field limit, so that only the m rule breaks
    m = min(profile.m, env.gf_m_max)
    phases = [image.random_phase_tables(rng, env.msg_w, m, env.gf_m_max) for _ in range(4)]
    fe = image.random_frontend_tables(rng, env.gf_m_max)
    return image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)


def random_samples(rng, e, m):
    return rng.integers(0, 16, size=e * m)


async def load_profile(env, ring, slot, data, label="load", **options):
    address = env.load_image(data, f"image for slot {slot}")
    descriptor = Descriptor(formats.OP_LOAD_PROFILE, slot=slot, src=address,
                            cookie=int(env.rng.integers(1 << 32)))
    return await ring.post(descriptor, label=label, **options)


# A load refused on its header reads the header and at most the 64 table words
# that the loader has asked for ahead, in beats of 16 bytes.
REFUSED_HEADER_BEATS = (image.HEADER_BYTES + 64 * image.WORD_BYTES) // 16


def image_beats_read(env, job):
    """Beats of a LOAD_PROFILE job's image that the memory was asked for, from the AR bursts.

    The loader's ID is the one of the burst at the image's first address.
    """
    start = job.descriptor.src
    end = start + image.image_size(env.msg_w, env.gf_m_max)
    first = next(((cycle, identifier) for cycle, address, _, identifier in env.reads_seen
                  if address == start and cycle >= job.cycle_posted), None)
    check(first is not None, f"{job.label}: no read of the image at 0x{start:08x}")
    begin, loader = first
    return sum(beats for cycle, address, beats, identifier in env.reads_seen
               if identifier == loader and cycle >= begin and start <= address < end)


def check_refused_reads(env, job):
    """A load refused on its header read no more of its image than the bound; returns the beats."""
    beats = image_beats_read(env, job)
    check(beats <= REFUSED_HEADER_BEATS,
          f"{job.label}: {beats} image beats read by a load refused on its header, at most "
          f"{REFUSED_HEADER_BEATS} allowed")
    env.log.info("%s: %d image beats read", job.label, beats)
    return beats


async def post_decode(env, ring, slot, profile, samples, max_iter=20, s=0, p=0, k0=0, e=None,
                      harq_in=False, harq_out=False, harq=None, label="decode", cross_4k=False,
                      **options):
    """Place samples and buffers for one DECODE and post it."""
    e = e if e is not None else len(samples) // profile.m
    src = env.alloc(formats.sample_beats(e, profile.m) * 16, f"{label} samples", cross_4k=cross_4k)
    env.put(src, formats.pack_samples(samples))
    dst = env.alloc(formats.packed_length(max(profile.k - s, 1), profile.m), f"{label} result",
                    cross_4k=cross_4k)
    if (harq_in or harq_out) and harq is None:
        harq = env.alloc(profile.n, f"{label} HARQ")
    descriptor = Descriptor(formats.OP_DECODE, slot=slot, harq_in=harq_in, harq_out=harq_out,
                            max_iter=max_iter, cookie=int(env.rng.integers(1 << 32)), e=e, k0=k0,
                            s=s, p=p, src=src, dst=dst, harq=harq or 0)
    return await ring.post(descriptor, label=label, **options)


async def post_encode(env, ring, slot, profile, information, s=0, p=0, k0=0, e=None, label="encode",
                      **options):
    e = e if e is not None else profile.n
    data = formats.pack_symbols(information, profile.m)
    src = env.alloc(len(data), f"{label} information")
    env.put(src, data)
    dst = env.alloc(formats.packed_length(e, profile.m), f"{label} transmission")
    descriptor = Descriptor(formats.OP_ENCODE, slot=slot, cookie=int(env.rng.integers(1 << 32)),
                            e=e, k0=k0, s=s, p=p, src=src, dst=dst)
    return await ring.post(descriptor, label=label, **options)


async def start(dut, name, delays=0.0, watch_resets=False):
    """Environment out of reset, with random delays and reordering when delays is set.

    With watch_resets the handshake outputs are checked through every reset,
    the first one included.
    """
    env = Env(dut, name)
    if watch_resets:
        env.watch_resets()
    await env.reset()
    if delays:
        env.delays(delays)
        env.reorder()
    return env


def hard_image(env, profile):
    """Bring-up tables that converge on a clean codeword."""
    phases = [image.hard_phase_tables(profile.m, env.msg_w, env.gf_m_max)] * 4
    fe = image.hard_frontend_tables(env.gf_m_max)
    return profile, phases, fe, image.write_profile_image(profile, phases, fe, env.msg_w, env.gf_m_max)


def transmission_samples(env, profile, codeword, s=0, p=0, k0=0, e=None, ebn0=None):
    """Samples of the transmitted symbols of a codeword, clean when ebn0 is None."""
    from klmodel import ratematch

    e = e if e is not None else profile.n
    symbols = np.asarray(codeword)[ratematch.transmission(profile, s, p, k0, e)]
    if ebn0 is None:
        bits = (symbols[:, None] >> np.arange(profile.m)) & 1
        return np.where(bits == 1, 3, 12).reshape(-1)
    rate = (profile.k - s) / e
    sigma = noise_sigma(ebn0, rate)
    return symbol_samples(symbols, profile.m, sigma, env.rng).reshape(-1)


def random_codeword(env, profile, s=0, crc_length=0):
    from klmodel import crc, encoder

    information = env.rng.integers(0, 1 << profile.m, size=profile.k - s)
    if crc_length:
        bits = formats.symbols_to_bits(information, profile.m)
        information = formats.bits_to_symbols(crc.append(bits, crc_length), profile.m)
    return encoder.encode(profile, information[None, :], s)[0]


async def profile_status(env, slot):
    value = await env.read(PROFILE_STATUS)
    return value >> (8 * slot) & 0xFF


def make_profile(rng, m, z, mb, info_rows, row_order=None, column_order=None, labels=None,
                 shifts=None, phase_start=(1, 3, 6, 10)):
    """A profile from the rows of each information column, random shifts and labels.

    labels and shifts map (row, column) to a fixed value. Parity labels are
    redrawn until the parity part is solvable.
    """
    from klmodel import gf

    field = gf.field(m)
    labels = dict(labels or {})
    shifts = dict(shifts or {})
    info_columns = len(info_rows)
    nb = info_columns + mb
    cells = [(row, column) for column, rows in enumerate(info_rows) for row in rows]
    parity = [(j, info_columns + j) for j in range(mb)] + [((j + 1) % mb, info_columns + j)
                                                           for j in range(mb)]
    value = {}
    for cell in cells:
        value[cell] = (shifts.get(cell, int(rng.integers(z))),
                       labels.get(cell, int(rng.integers(1, 1 << m))))
    while True:
        for cell in parity:
            value[cell] = (0, labels.get(cell, int(rng.integers(1, 1 << m))))
        numerator = denominator = 1
        for j in range(mb):
            denominator = int(field.mul(denominator, value[(j, info_columns + j)][1]))
            numerator = int(field.mul(numerator, value[((j + 1) % mb, info_columns + j)][1]))
        if numerator != denominator:
            break
    cells += parity
    row_order = row_order if row_order is not None else list(range(mb))
    column_order = column_order if column_order is not None else list(range(nb))
    circulants = []
    for row in row_order:
        for column in range(nb):
            if (row, column) in value:
                circulants.append((row, column, *value[(row, column)]))
    col_order = []
    for column in column_order:
        col_order += [i for i, entry in enumerate(circulants) if entry[1] == column]
    return image.Profile(m=m, z=z, mb=mb, nb=nb, circulants=circulants, col_order=col_order,
                         phase_start=tuple(phase_start), erasure=0, known_zero=63)
