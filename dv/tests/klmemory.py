"""Slow memory responses, port stall counts and HARQ buffer captures for kl_top tests."""

from collections import deque
from dataclasses import dataclass, field as dataclass_field

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, Event, RisingEdge

from kltb import TestFailure, check


@dataclass
class Pressure:
    """Response delays of the memory, changed by the test as it goes.

    A read beat waits 1 to read_wait cycles with probability read_chance
    before its data is fetched, which delays the burst and every burst behind
    it. A write response is held b_wait_low to b_wait cycles after its burst.
    """

    read_chance: float = 0.0
    read_wait: int = 1
    b_wait_low: int = 0
    b_wait: int = 0
    read_beats_delayed: int = 0
    responses_delayed: int = 0


class SlowMemory:
    """Extra read latency and write response delays on top of env.reorder().

    Install after kltb.start with delays set, so that the memory's reordering
    processes are running. Write responses keep their order, so bursts of one
    ID still answer in order.
    """

    def __init__(self, env):
        self.env = env
        self.pressure = Pressure()
        self.rng = np.random.default_rng(env.rng.integers(1 << 30))
        reader = env.ram.read_if
        writer = env.ram.write_if

        fetch = reader._read

        async def slow_read(address, length):
            pressure = self.pressure
            if pressure.read_chance and self.rng.random() < pressure.read_chance:
                pressure.read_beats_delayed += 1
                await ClockCycles(env.dut.clk, int(self.rng.integers(1, pressure.read_wait + 1)))
            return await fetch(address, length)

        reader._read = slow_read

        # write responses leave in order, each no earlier than its release cycle
        send = writer.b_channel.send
        queue = deque()
        queued = Event()

        async def delayed(response):
            pressure = self.pressure
            wait = 0
            if pressure.b_wait:
                wait = int(self.rng.integers(pressure.b_wait_low, pressure.b_wait + 1))
            if wait:
                pressure.responses_delayed += 1
            queue.append((env.cycle() + wait, response))
            queued.set()

        async def forward():
            while True:
                if not queue:
                    queued.clear()
                    await queued.wait()
                    continue
                release, response = queue[0]
                if release > env.cycle():
                    await ClockCycles(env.dut.clk, release - env.cycle())
                queue.popleft()
                await send(response)

        writer.b_channel.send = delayed
        self.forwarder = cocotb.start_soon(forward())

    def set(self, **values):
        for name, value in values.items():
            setattr(self.pressure, name, value)


class PortMonitor:
    """Stall cycles of the request channels, AR issue cycles and B handshakes.

    A stall is a cycle in which the block holds a request valid that the
    memory does not take.
    """

    CHANNELS = ("ar", "aw", "w")

    def __init__(self, env):
        self.env = env
        self.stalls = dict.fromkeys(self.CHANNELS, 0)
        self.ar_issues = []  # (cycle ARVALID rose, address)
        self.b_handshakes = {}  # ID: [cycle, ...]
        self.running = True
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        env = self.env
        dut = env.dut
        pairs = [(name, getattr(dut, f"m_axi_{name}valid"), getattr(dut, f"m_axi_{name}ready"))
                 for name in self.CHANNELS]
        arvalid, arready, araddr = dut.m_axi_arvalid, dut.m_axi_arready, dut.m_axi_araddr
        bvalid, bready, bid = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid
        ar_open = False
        while self.running:
            await RisingEdge(dut.clk)
            for name, valid, ready in pairs:
                if str(valid.value) == "1" and str(ready.value) != "1":
                    self.stalls[name] += 1
            if str(arvalid.value) == "1":
                if not ar_open:
                    self.ar_issues.append((env.cycle(), int(araddr.value)))
                ar_open = str(arready.value) != "1"
            if str(bvalid.value) == "1" and str(bready.value) == "1":
                self.b_handshakes.setdefault(int(bid.value), []).append(env.cycle())

    def stop(self):
        self.running = False

    def issue_cycle(self, address, before):
        """Cycle in which the last AR request for address up to cycle before was issued."""
        issues = [cycle for cycle, issued in self.ar_issues
                  if issued == address and cycle <= before]
        return issues[-1] if issues else None

    def response_cycles(self, writes):
        """B handshake cycle of every AW burst of writes, None where none came.

        Bursts of one ID are answered in order, so the j-th response with an
        ID belongs to the j-th burst of that ID.
        """
        counts = {}
        cycles = []
        for _, _, _, identifier in writes:
            j = counts.get(identifier, 0)
            counts[identifier] = j + 1
            answered = self.b_handshakes.get(identifier, [])
            cycles.append(answered[j] if j < len(answered) else None)
        return cycles


@dataclass
class Chain:
    """HARQ buffer of one codeword and the transmissions that use it."""

    label: str
    address: int
    length: int
    jobs: list = dataclass_field(default_factory=list)
    written: bool = False
    captures: list = dataclass_field(default_factory=list)  # (cycle, first address, bytes)
    compared: int = 0


class HarqWatch:
    """The HARQ buffer contents that each transmission after the first reads.

    The interface issues a job's HARQ read only after the write responses of
    every earlier HARQ write, and a transmission writes its own HARQ output
    only after it has read its input. So the buffer at the first read burst
    that follows a write into it holds exactly what the previous transmission
    wrote, and we keep a copy of it there. Later bursts of the same read find
    no new write and are passed by.
    """

    def __init__(self, env):
        self.env = env
        self.chains = []
        ram = env.ram
        store = ram.write_if._write

        async def write(address, data):
            await store(address, data)
            for chain in self.chains:
                if chain.address <= address < chain.address + chain.length:
                    chain.written = True

        ram.write_if._write = write

        channel = ram.read_if.ar_channel
        receive = channel.recv

        async def request():
            burst = await receive()
            address = int(burst.araddr)
            end = address + 16 * (int(burst.arlen) + 1)
            for chain in self.chains:
                if chain.written and address < chain.address + chain.length and chain.address < end:
                    chain.captures.append((env.cycle(), address,
                                           ram.read(chain.address, chain.length)))
                    chain.written = False
            return burst

        channel.recv = request

    def chain(self, label, address, length):
        chain = Chain(label, address, length)
        self.chains.append(chain)
        return chain

    def check(self, chain):
        """Every HARQ output that a later transmission read, against the model's.

        Returns the number of outputs compared.
        """
        readers = [i for i, job in enumerate(chain.jobs) if job.descriptor.harq_in and i > 0]
        check(len(chain.captures) == len(readers),
              f"{chain.label}: {len(chain.captures)} HARQ reads found after a HARQ write, "
              f"{len(readers)} transmissions read the buffer")
        for (cycle, _, seen), index in zip(chain.captures, readers):
            writer = chain.jobs[index - 1]
            check(writer.descriptor.harq_out, f"{chain.label}: transmission {index} reads a "
                                              f"buffer that transmission {index - 1} did not write")
            wanted = next(data for address, data in writer.expected.writes
                          if address == chain.address)
            if seen != wanted:
                offset = next(i for i in range(len(wanted)) if seen[i] != wanted[i])
                raise TestFailure(
                    f"{writer.describe()}: HARQ output symbol {offset} of {len(wanted)} is "
                    f"{seen[offset]}, expected {wanted[offset]} (buffer as transmission "
                    f"{index + 1} began to read it at cycle {cycle})")
        return len(readers)

    def check_order(self, chain, monitor):
        """Each HARQ read issued only after the responses of the chain's earlier HARQ writes.

        Returns the cycles from the last such response to each read's issue.
        """
        env = self.env
        writes = env.writes_seen
        answered = monitor.response_cycles(writes)
        gaps = []
        for number, (cycle, address, _) in enumerate(chain.captures, 2):
            issued = monitor.issue_cycle(address, cycle)
            check(issued is not None, f"{chain.label}: no AR issue seen for the HARQ read of "
                                      f"transmission {number} at 0x{address:08x}")
            last = None
            for (seen, start, beats, identifier), response in zip(writes, answered):
                if seen >= cycle or not (chain.address <= start < chain.address + chain.length):
                    continue
                check(response is not None and response < issued,
                      f"{chain.label}: transmission {number} issued its HARQ read at cycle "
                      f"{issued}, before the write response of the HARQ burst at 0x{start:08x} "
                      f"(ID {identifier}, {beats} beats, taken at cycle {seen}) "
                      + ("that never came" if response is None else f"at cycle {response}"))
                last = response if last is None else max(last, response)
            check(last is not None, f"{chain.label}: no HARQ write seen before the read of "
                                    f"transmission {number}")
            gaps.append(issued - last)
        return gaps
