"""Instruction, descriptor and completion encodings."""

import struct
from dataclasses import dataclass, field

import numpy as np

# Opcodes
OP_NTT = 0x01
OP_INTT = 0x02
OP_PMUL = 0x03
OP_PADD = 0x04
OP_PSUB = 0x05
OP_BASEMUL = 0x06
OP_HLOAD = 0x10
OP_HSTORE = 0x11
OP_KLOAD = 0x12
OP_KSTORE = 0x13
OP_KEYLOAD = 0x14
OP_KEYSTORE = 0x15

MNEMONIC = {
    OP_NTT: "NTT",
    OP_INTT: "INTT",
    OP_PMUL: "PMUL",
    OP_PADD: "PADD",
    OP_PSUB: "PSUB",
    OP_BASEMUL: "BASEMUL",
    OP_HLOAD: "HLOAD",
    OP_HSTORE: "HSTORE",
    OP_KLOAD: "KLOAD",
    OP_KSTORE: "KSTORE",
    OP_KEYLOAD: "KEYLOAD",
    OP_KEYSTORE: "KEYSTORE",
}

TRANSFORMS = (OP_NTT, OP_INTT)
POINTWISE = (OP_PMUL, OP_PADD, OP_PSUB, OP_BASEMUL)
HOST_OPS = (OP_HLOAD, OP_HSTORE, OP_KEYLOAD, OP_KEYSTORE)
KEY_OPS = (OP_KLOAD, OP_KSTORE, OP_KEYLOAD, OP_KEYSTORE)

# Status codes
STATUS_OK = 0
STATUS_ILLEGAL = 1
STATUS_DESC_ERROR = 2
STATUS_BUS_ERROR = 3
STATUS_ABORTED = 4

KEY_LINES = 4096
KEY_LINE_BYTES = 64
PROGRAM_MAX = 256
BEAT_BYTES = 32


@dataclass
class Instruction:
    opcode: int
    d: int = 0
    a: int = 0
    b: int = 0
    buffer: int = 0
    line: int = 0
    offset: int = 0
    ignored: int = 0

    def encode(self):
        return ((self.opcode & 0xFF)
                | (self.d & 3) << 8
                | (self.a & 3) << 10
                | (self.b & 3) << 12
                | (self.buffer & 3) << 14
                | (self.line & 0xFFF) << 16
                | (self.ignored & 0xF) << 28
                | (self.offset & 0xFFFFFFFF) << 32)

    @classmethod
    def decode(cls, word):
        return cls(opcode=word & 0xFF,
                   d=(word >> 8) & 3,
                   a=(word >> 10) & 3,
                   b=(word >> 12) & 3,
                   buffer=(word >> 14) & 3,
                   line=(word >> 16) & 0xFFF,
                   ignored=(word >> 28) & 0xF,
                   offset=(word >> 32) & 0xFFFFFFFF)

    def __str__(self):
        name = MNEMONIC.get(self.opcode, f"op{self.opcode:02x}")
        return (f"{name} d={self.d} a={self.a} b={self.b} buf={self.buffer} "
                f"line={self.line} off={self.offset:#x}")


# Assembler helpers

def NTT(d, **extra):
    return Instruction(OP_NTT, d=d, **extra)


def INTT(d, **extra):
    return Instruction(OP_INTT, d=d, **extra)


def PMUL(d, a, b, **extra):
    return Instruction(OP_PMUL, d=d, a=a, b=b, **extra)


def PADD(d, a, b, **extra):
    return Instruction(OP_PADD, d=d, a=a, b=b, **extra)


def PSUB(d, a, b, **extra):
    return Instruction(OP_PSUB, d=d, a=a, b=b, **extra)


def BASEMUL(d, a, b, **extra):
    return Instruction(OP_BASEMUL, d=d, a=a, b=b, **extra)


def HLOAD(d, buffer, offset=0, **extra):
    return Instruction(OP_HLOAD, d=d, buffer=buffer, offset=offset, **extra)


def HSTORE(a, buffer, offset=0, **extra):
    return Instruction(OP_HSTORE, a=a, buffer=buffer, offset=offset, **extra)


def KLOAD(d, line, **extra):
    return Instruction(OP_KLOAD, d=d, line=line, **extra)


def KSTORE(a, line, **extra):
    return Instruction(OP_KSTORE, a=a, line=line, **extra)


def KEYLOAD(line, buffer, offset=0, **extra):
    return Instruction(OP_KEYLOAD, line=line, buffer=buffer, offset=offset, **extra)


def KEYSTORE(line, buffer, offset=0, **extra):
    return Instruction(OP_KEYSTORE, line=line, buffer=buffer, offset=offset, **extra)


def RAW(word):
    return Instruction.decode(word)


# Descriptor

@dataclass
class Descriptor:
    job_tag: int
    log2n: int
    layers: int
    prog_len: int
    prog_addr: int
    q: int
    qinv: int
    scale: int
    seed_addr: int
    buffers: list = field(default_factory=lambda: [0, 0, 0])
    word1_extra: int = 0
    reserved7: int = 0

    def encode(self):
        word1 = ((self.log2n & 0xF)
                 | (self.layers & 0xF) << 8
                 | (self.prog_len & 0x1FF) << 16
                 | self.word1_extra)
        words = [self.job_tag & 0xFFFFFFFF, word1 & 0xFFFFFFFF,
                 self.prog_addr & 0xFFFFFFFF, self.prog_addr >> 32 & 0xFFFFFFFF,
                 self.q & 0xFFFFFFFF, self.qinv & 0xFFFFFFFF,
                 self.scale & 0xFFFFFFFF, self.reserved7 & 0xFFFFFFFF,
                 self.seed_addr & 0xFFFFFFFF, self.seed_addr >> 32 & 0xFFFFFFFF]
        for address in self.buffers:
            words += [address & 0xFFFFFFFF, address >> 32 & 0xFFFFFFFF]
        return struct.pack("<16I", *words)

    @classmethod
    def decode(cls, data):
        w = struct.unpack("<16I", bytes(data))
        return cls(job_tag=w[0],
                   log2n=w[1] & 0xF,
                   layers=(w[1] >> 8) & 0xF,
                   prog_len=(w[1] >> 16) & 0x1FF,
                   prog_addr=w[2] | w[3] << 32,
                   q=w[4],
                   qinv=w[5],
                   scale=w[6],
                   reserved7=w[7],
                   seed_addr=w[8] | w[9] << 32,
                   buffers=[w[10] | w[11] << 32, w[12] | w[13] << 32, w[14] | w[15] << 32])

    def error(self):
        """Reason the descriptor is refused, or None."""
        if not 6 <= self.log2n <= 12:
            return "log2 N outside 6 to 12"
        if self.layers not in (self.log2n, self.log2n - 1):
            return "layer count"
        if self.q % 2 == 0 or self.q < 3 or self.q >= 1 << 31:
            return "q"
        if not 1 <= self.prog_len <= PROGRAM_MAX:
            return "program length"
        if self.prog_addr % BEAT_BYTES:
            return "program address alignment"
        if self.seed_addr % BEAT_BYTES:
            return "seed address alignment"
        return None


# Completion record

@dataclass
class Completion:
    job_tag: int
    status: int
    index: int = 0
    core: int = 0
    phase: int = 1
    fault_count: int = 0
    fault_line: int = 0
    fault_line_valid: int = 0
    cycles: int = 0
    core_known: bool = True
    cycles_known: bool = False
    index_known: bool = True

    def encode(self):
        words = [self.job_tag & 0xFFFFFFFF,
                 (self.status & 0xFF) | (self.index & 0xFF) << 8
                 | (self.core & 0xFF) << 16 | (self.phase & 1) << 31,
                 self.fault_count & 0xFFFF,
                 (self.fault_line & 0xFFF) | (self.fault_line_valid & 1) << 31,
                 self.cycles & 0xFFFFFFFF, 0, 0, 0]
        return struct.pack("<8I", *words)

    def mask(self):
        masks = [0xFFFFFFFF] * 8
        if not self.core_known:
            masks[1] &= ~(0xFF << 16) & 0xFFFFFFFF
        if not self.index_known:
            masks[1] &= ~(0xFF << 8) & 0xFFFFFFFF
        if not self.cycles_known:
            masks[4] = 0
        return struct.pack("<8I", *masks)

    def signature(self):
        """Compared bits apart from the phase, which the queue entry decides."""
        words = struct.unpack("<8I", self.encode())
        masks = list(struct.unpack("<8I", self.mask()))
        masks[1] &= 0x7FFFFFFF
        return tuple(word & mask for word, mask in zip(words, masks))

    @classmethod
    def decode(cls, data):
        w = struct.unpack("<8I", bytes(data))
        return cls(job_tag=w[0], status=w[1] & 0xFF, index=(w[1] >> 8) & 0xFF,
                   core=(w[1] >> 16) & 0xFF, phase=w[1] >> 31, fault_count=w[2] & 0xFFFF,
                   fault_line=w[3] & 0xFFF, fault_line_valid=w[3] >> 31, cycles=w[4])


def program_bytes(instructions, pad_word=None):
    """Little-endian program image, padded to whole 32-byte beats."""
    words = [i.encode() if isinstance(i, Instruction) else int(i) for i in instructions]
    while len(words) % 4:
        words.append(pad_word if pad_word is not None else 0)
    return struct.pack(f"<{len(words)}Q", *words)


def words_to_bytes(words):
    return np.asarray(words, dtype="<u4").tobytes()


def bytes_to_words(data):
    return np.frombuffer(bytes(data), dtype="<u4").astype(np.uint64)
