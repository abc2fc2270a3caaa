"""Descriptors, completion records and the packing of symbols and samples."""

import struct
from dataclasses import dataclass

import numpy as np

OP_DECODE = 1
OP_ENCODE = 2
OP_LOAD_PROFILE = 3

OK = 0
NOT_CONVERGED = 1
CRC_FAIL = 2
DESC_INVALID = 3
PROFILE_INVALID = 4
PROFILE_REFUSED = 5
DMA_READ_ERR = 6
DMA_WRITE_ERR = 7
DESC_FETCH_ERR = 8
ABORTED = 9

STATUS_NAMES = {
    OK: "OK",
    NOT_CONVERGED: "NOT_CONVERGED",
    CRC_FAIL: "CRC_FAIL",
    DESC_INVALID: "DESC_INVALID",
    PROFILE_INVALID: "PROFILE_INVALID",
    PROFILE_REFUSED: "PROFILE_REFUSED",
    DMA_READ_ERR: "DMA_READ_ERR",
    DMA_WRITE_ERR: "DMA_WRITE_ERR",
    DESC_FETCH_ERR: "DESC_FETCH_ERR",
    ABORTED: "ABORTED",
}

DESCRIPTOR_BYTES = 32
RECORD_BYTES = 16


@dataclass
class Descriptor:
    opcode: int
    slot: int = 0
    harq_in: bool = False
    harq_out: bool = False
    max_iter: int = 20
    cookie: int = 0
    e: int = 0
    k0: int = 0
    s: int = 0
    p: int = 0
    src: int = 0
    dst: int = 0
    harq: int = 0

    def pack(self):
        word0 = (
            (self.opcode & 0xFF)
            | (self.slot & 0x3) << 8
            | int(self.harq_in) << 16
            | int(self.harq_out) << 17
            | (self.max_iter & 0x3F) << 24
        )
        return struct.pack(
            "<8I",
            word0,
            self.cookie & 0xFFFFFFFF,
            (self.e & 0xFFFF) | (self.k0 & 0xFFFF) << 16,
            (self.s & 0xFFFF) | (self.p & 0xFFFF) << 16,
            self.src & 0xFFFFFFFF,
            self.dst & 0xFFFFFFFF,
            self.harq & 0xFFFFFFFF,
            0,
        )

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<8I", bytes(data[:DESCRIPTOR_BYTES]))
        return cls(
            opcode=words[0] & 0xFF,
            slot=words[0] >> 8 & 0x3,
            harq_in=bool(words[0] >> 16 & 1),
            harq_out=bool(words[0] >> 17 & 1),
            max_iter=words[0] >> 24 & 0x3F,
            cookie=words[1],
            e=words[2] & 0xFFFF,
            k0=words[2] >> 16,
            s=words[3] & 0xFFFF,
            p=words[3] >> 16,
            src=words[4],
            dst=words[5],
            harq=words[6],
        )


@dataclass
class Record:
    cookie: int = 0
    status: int = 0
    iterations: int = 0
    opcode: int = 0
    syndrome_weight: int = 0
    desc_index: int = 0
    crc: int = 0
    crc_checked: bool = False
    crc_ok: bool = False

    def pack(self):
        return struct.pack(
            "<4I",
            self.cookie & 0xFFFFFFFF,
            (self.status & 0xFF) | (self.iterations & 0xFF) << 8 | (self.opcode & 0xFF) << 16,
            (self.syndrome_weight & 0xFFFF) | (self.desc_index & 0xFFFF) << 16,
            (self.crc & 0xFFFFFF) | int(self.crc_checked) << 24 | int(self.crc_ok) << 25,
        )

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<4I", bytes(data[:RECORD_BYTES]))
        return cls(
            cookie=words[0],
            status=words[1] & 0xFF,
            iterations=words[1] >> 8 & 0xFF,
            opcode=words[1] >> 16 & 0xFF,
            syndrome_weight=words[2] & 0xFFFF,
            desc_index=words[2] >> 16,
            crc=words[3] & 0xFFFFFF,
            crc_checked=bool(words[3] >> 24 & 1),
            crc_ok=bool(words[3] >> 25 & 1),
        )

    def describe(self):
        name = STATUS_NAMES.get(self.status, str(self.status))
        return (
            f"cookie 0x{self.cookie:08x} {name} iterations {self.iterations} "
            f"opcode {self.opcode} weight {self.syndrome_weight} index {self.desc_index} "
            f"crc 0x{self.crc:06x} checked {int(self.crc_checked)} ok {int(self.crc_ok)}"
        )


def symbols_to_bits(symbols, m):
    symbols = np.asarray(symbols, dtype=np.int64)
    return ((symbols[..., None] >> np.arange(m)) & 1).reshape(*symbols.shape[:-1], -1)


def bits_to_symbols(bits, m):
    bits = np.asarray(bits, dtype=np.int64)
    grouped = bits.reshape(*bits.shape[:-1], -1, m)
    return (grouped << np.arange(m)).sum(axis=-1)


def pack_symbols(symbols, m):
    """Symbols of one frame as the result packing, ceil(count m / 8) bytes."""
    bits = symbols_to_bits(np.asarray(symbols).reshape(-1), m).astype(np.uint8)
    return np.packbits(bits, bitorder="little").tobytes()


def unpack_symbols(data, m, count):
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    return bits_to_symbols(bits[: count * m], m)


def packed_length(count, m):
    return -(-count * m // 8)


def pack_samples(samples):
    """4-bit sample codes in order, two to a byte, low nibble first."""
    samples = np.asarray(samples, dtype=np.int64).reshape(-1)
    if samples.size % 2:
        samples = np.concatenate([samples, [0]])
    return ((samples[0::2] & 0xF) | (samples[1::2] & 0xF) << 4).astype(np.uint8).tobytes()


def unpack_samples(data, count):
    raw = np.frombuffer(bytes(data), dtype=np.uint8).astype(np.int64)
    samples = np.stack([raw & 0xF, raw >> 4], axis=-1).reshape(-1)
    return samples[:count]


def sample_beats(e, m):
    return -(-e * m // 32)
