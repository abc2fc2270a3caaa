"""One function per opcode: memory image in, expected writes and record out."""

from dataclasses import dataclass, field as dataclass_field

import numpy as np

from . import crc, decoder, encoder, formats, frontend, image, ratematch, readings
from .formats import Descriptor, Record

ADDRESS_MASK = 0xFFFFFFF0


class Memory:
    """Sparse byte memory for the model's own view of the system memory."""

    PAGE = 4096

    def __init__(self, fill=0):
        self.pages = {}
        self.fill = fill

    def _page(self, number):
        if number not in self.pages:
            self.pages[number] = bytearray([self.fill]) * self.PAGE
        return self.pages[number]

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            page = self._page((address + offset) // self.PAGE)
            start = (address + offset) % self.PAGE
            length = min(self.PAGE - start, len(data) - offset)
            page[start : start + length] = data[offset : offset + length]
            offset += length

    def read(self, address, length):
        out = bytearray()
        while len(out) < length:
            page = self._page((address + len(out)) // self.PAGE)
            start = (address + len(out)) % self.PAGE
            take = min(self.PAGE - start, length - len(out))
            out += page[start : start + take]
        return bytes(out)


@dataclass
class Slot:
    valid: bool = False
    generation: int = 0
    profile: image.Profile = None
    phase_tables: list = None
    fe_tables: image.FrontendTables = None
    graph: decoder.Graph = None


@dataclass
class Expected:
    record: Record
    writes: list = dataclass_field(default_factory=list)  # (address, bytes)
    reads: list = dataclass_field(default_factory=list)  # (address, length)
    channel: np.ndarray = None
    decisions: np.ndarray = None
    codeword: np.ndarray = None
    layers: list = None  # LayerStep list of a layered decode


class Block:
    def __init__(self, lanes=16, edges=6144, msg_w=5, gf_m_max=4):
        self.lanes = lanes
        self.edges = edges
        self.msg_w = msg_w
        self.gf_m_max = gf_m_max
        self.slots = [Slot() for _ in range(4)]

    def reset(self):
        self.slots = [Slot() for _ in range(4)]

    def run(self, descriptor, read, desc_index=0):
        """Expected outcome of one job run in acceptance order."""
        if not isinstance(descriptor, Descriptor):
            descriptor = Descriptor.unpack(descriptor)
        record = Record(cookie=descriptor.cookie, opcode=descriptor.opcode, desc_index=desc_index)
        if descriptor.opcode == formats.OP_LOAD_PROFILE:
            return self.load_profile(descriptor, read, record)
        if descriptor.opcode == formats.OP_DECODE:
            return self.decode(descriptor, read, record)
        if descriptor.opcode == formats.OP_ENCODE:
            return self.encode(descriptor, read, record)
        record.status = formats.DESC_INVALID
        return Expected(record)

    def _admit(self, descriptor, record):
        """Status of the dispatch checks, or None to go on."""
        slot = self.slots[descriptor.slot]
        if not slot.valid:
            return formats.PROFILE_INVALID
        profile = slot.profile
        if descriptor.opcode == formats.OP_DECODE and not 1 <= descriptor.max_iter <= 32:
            return formats.DESC_INVALID
        d = descriptor
        if ratematch.field_errors(profile, d.s, d.p, d.k0, d.e):
            return formats.DESC_INVALID
        length = profile.crc_length
        if d.opcode == formats.OP_DECODE and length and (profile.k - d.s) * profile.m <= length:
            return formats.DESC_INVALID
        return None

    def load_profile(self, descriptor, read, record):
        size = image.image_size(self.msg_w, self.gf_m_max)
        address = descriptor.src & ADDRESS_MASK
        data = read(address, size)
        expected = Expected(record, reads=[(address, size)])
        slot = self.slots[descriptor.slot]
        if image.image_errors(data, self.lanes, self.edges, self.msg_w, self.gf_m_max):
            slot.valid = False
            record.status = formats.PROFILE_REFUSED
            return expected
        profile, phase_tables, fe_tables = image.read_profile_image(data, self.msg_w, self.gf_m_max)
        slot.valid = True
        slot.generation = (slot.generation + 1) & 0xF
        slot.profile = profile
        slot.phase_tables = phase_tables
        slot.fe_tables = fe_tables
        slot.graph = decoder.Graph(profile)
        record.status = formats.OK
        return expected

    def decode(self, descriptor, read, record):
        status = self._admit(descriptor, record)
        if status is not None:
            record.status = status
            return Expected(record)
        d = descriptor
        slot = self.slots[d.slot]
        profile = slot.profile
        m = profile.m
        expected = Expected(record)

        # HARQ buffer and samples
        harq = None
        if d.harq_in:
            address = d.harq & ADDRESS_MASK
            harq = np.frombuffer(read(address, profile.n), dtype=np.uint8).astype(np.int64)
            expected.reads.append((address, profile.n))
        address = d.src & ADDRESS_MASK
        length = formats.sample_beats(d.e, m) * 16
        samples = formats.unpack_samples(read(address, length), d.e * m).reshape(d.e, m)
        expected.reads.append((address, length))

        x = frontend.channel_indices(samples, slot.fe_tables, m)
        channel = frontend.combine(profile, slot.fe_tables, x[None, :], d.s, d.p, d.k0, harq)
        result = decoder.decode(profile, slot.phase_tables, channel, d.max_iter, slot.graph)
        decisions = result.decisions[0]
        expected.channel = channel[0]
        expected.decisions = decisions
        if result.trace is not None:
            expected.layers = result.layers[0]

        # record
        record.iterations = int(result.iterations[0])
        record.syndrome_weight = int(result.syndrome_weight[0])
        converged = record.syndrome_weight == 0
        record.status = formats.OK if converged else formats.NOT_CONVERGED
        information = decisions[: profile.k - d.s]
        crc_length = profile.crc_length
        if crc_length and (converged or readings.CRC_CHECKED_ON_NOT_CONVERGED):
            bits = formats.symbols_to_bits(information, m)
            received, computed = crc.check(bits, crc_length)
            record.crc = int(received)
            record.crc_checked = True
            record.crc_ok = bool(received == computed)
            if converged and not record.crc_ok:
                record.status = formats.CRC_FAIL

        # writes
        expected.writes.append((d.dst & ADDRESS_MASK, formats.pack_symbols(information, m)))
        if d.harq_out:
            expected.writes.append(
                (d.harq & ADDRESS_MASK, (channel[0] & 0x3F).astype(np.uint8).tobytes())
            )
        return expected

    def encode(self, descriptor, read, record):
        status = self._admit(descriptor, record)
        if status is not None:
            record.status = status
            return Expected(record)
        d = descriptor
        profile = self.slots[d.slot].profile
        m = profile.m
        count = profile.k - d.s
        address = d.src & ADDRESS_MASK
        length = formats.packed_length(count, m)
        information = formats.unpack_symbols(read(address, length), m, count)
        codeword = encoder.encode(profile, information[None, :], d.s)
        sent = encoder.transmit(profile, codeword, d.s, d.p, d.k0, d.e)[0]
        record.status = formats.OK
        expected = Expected(record, reads=[(address, length)], codeword=codeword[0])
        expected.writes.append((d.dst & ADDRESS_MASK, formats.pack_symbols(sent, m)))
        return expected

    def profile_status(self):
        """Valid and generation fields of PROFILE_STATUS, with the expected mask."""
        value = 0
        for s, slot in enumerate(self.slots):
            value |= int(slot.valid) << (8 * s)
        return value
