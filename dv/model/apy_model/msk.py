"""Apiary-Mask: instructions, descriptor, mask unit and one masked job on both shares."""

from dataclasses import dataclass, field

import numpy as np

from . import arith
from .core import JobOutcome
from .isa import (BEAT_BYTES, OP_HLOAD, OP_HSTORE, OP_INTT, OP_NTT, OP_PADD, OP_PMUL, OP_PSUB,
                  PROGRAM_MAX, STATUS_BUS_ERROR, STATUS_ILLEGAL, STATUS_OK, Descriptor,
                  bytes_to_words, words_to_bytes)
from .memory import ADDRESS_MASK, FULL_BEAT_MASK, AmbiguousTest
from .msk_trivium import Trivium, key_from_entropy, reduce_masks

OP_REFRESH = 0x07
OP_UNMASK = 0x08

MNEMONIC = {
    OP_NTT: "NTT",
    OP_INTT: "INTT",
    OP_PMUL: "PMUL",
    OP_PADD: "PADD",
    OP_PSUB: "PSUB",
    OP_REFRESH: "REFRESH",
    OP_UNMASK: "UNMASK",
    OP_HLOAD: "HLOAD",
    OP_HSTORE: "HSTORE",
}

SLOT_FIELDS = {
    OP_NTT: ("d",),
    OP_INTT: ("d",),
    OP_PMUL: ("d", "a", "b"),
    OP_PADD: ("d", "a", "b"),
    OP_PSUB: ("d", "a", "b"),
    OP_REFRESH: ("d", "a"),
    OP_UNMASK: ("d", "a"),
    OP_HLOAD: ("d",),
    OP_HSTORE: ("a",),
}
READ_FIELDS = {
    OP_NTT: ("d",),
    OP_INTT: ("d",),
    OP_PMUL: ("a", "b"),
    OP_PADD: ("a", "b"),
    OP_PSUB: ("a", "b"),
    OP_REFRESH: ("a",),
    OP_UNMASK: ("a",),
    OP_HSTORE: ("a",),
}
WRITE_FIELDS = {op: ("d",) for op in SLOT_FIELDS if op != OP_HSTORE}
HOST_OPS = (OP_HLOAD, OP_HSTORE)
MASK_OPS = (OP_PMUL, OP_REFRESH)

SEED_BYTES = 512
WORDS_PER_STREAM = 5

# Flags of a quiet range: a later instruction's write beats first offered
# after the error response carry no strobes, and the failing transfer may
# never issue, so its answer is not required
QUIET_ZERO_STROBES = 1
QUIET_MAYBE_UNANSWERED = 2


# Instructions

@dataclass
class MaskedInstruction:
    opcode: int
    d: int = 0
    a: int = 0
    b: int = 0
    buffer: int = 0
    shares: int = 0
    offset: int = 0
    ignored: int = 0

    def encode(self):
        return ((self.opcode & 0xFF)
                | (self.d & 3) << 8
                | (self.a & 3) << 10
                | (self.b & 3) << 12
                | (self.buffer & 3) << 14
                | (self.shares & 3) << 16
                | (self.ignored & 0x3FFF) << 18
                | (self.offset & 0xFFFFFFFF) << 32)

    def __int__(self):
        return self.encode()

    @classmethod
    def decode(cls, word):
        return cls(opcode=word & 0xFF, d=(word >> 8) & 3, a=(word >> 10) & 3,
                   b=(word >> 12) & 3, buffer=(word >> 14) & 3, shares=(word >> 16) & 3,
                   ignored=(word >> 18) & 0x3FFF, offset=(word >> 32) & 0xFFFFFFFF)

    def slots_read(self):
        return {getattr(self, name) for name in READ_FIELDS.get(self.opcode, ())}

    def slots_written(self):
        return {getattr(self, name) for name in WRITE_FIELDS.get(self.opcode, ())}

    def __str__(self):
        name = MNEMONIC.get(self.opcode, f"op{self.opcode:02x}")
        text = f"{name} d={self.d} a={self.a} b={self.b}"
        if self.opcode in HOST_OPS:
            text += f" buf={self.buffer} off={self.offset:#x} shares={self.shares}"
        return text


def NTT(d, **extra):
    return MaskedInstruction(OP_NTT, d=d, **extra)


def INTT(d, **extra):
    return MaskedInstruction(OP_INTT, d=d, **extra)


def PMUL(d, a, b, **extra):
    return MaskedInstruction(OP_PMUL, d=d, a=a, b=b, **extra)


def PADD(d, a, b, **extra):
    return MaskedInstruction(OP_PADD, d=d, a=a, b=b, **extra)


def PSUB(d, a, b, **extra):
    return MaskedInstruction(OP_PSUB, d=d, a=a, b=b, **extra)


def REFRESH(d, a, **extra):
    return MaskedInstruction(OP_REFRESH, d=d, a=a, **extra)


def UNMASK(d, a, **extra):
    return MaskedInstruction(OP_UNMASK, d=d, a=a, **extra)


def HLOAD(d, buffer, offset=0, shares=2, **extra):
    return MaskedInstruction(OP_HLOAD, d=d, buffer=buffer, offset=offset, shares=shares, **extra)


def HSTORE(a, buffer, offset=0, shares=2, **extra):
    return MaskedInstruction(OP_HSTORE, a=a, buffer=buffer, offset=offset, shares=shares, **extra)


def RAW(word):
    return MaskedInstruction.decode(word)


# Descriptor

class MaskedDescriptor(Descriptor):
    """The engine's descriptor with SHARE_OFFSET in word 7 and complete transforms only."""

    @property
    def share_offset(self):
        return self.reserved7

    @share_offset.setter
    def share_offset(self, value):
        self.reserved7 = value & 0xFFFFFFFF

    def error(self):
        if not 6 <= self.log2n <= 12:
            return "log2 N outside 6 to 12"
        if self.layers != self.log2n:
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


def share_address(descriptor, instruction, share):
    address = descriptor.buffers[instruction.buffer] + instruction.offset
    if share:
        address += descriptor.share_offset
    return address & ADDRESS_MASK


def illegal_reason(instruction, descriptor, written):
    op = instruction.opcode
    if op not in MNEMONIC:
        return "opcode"
    for name in SLOT_FIELDS[op]:
        if getattr(instruction, name) == 3:
            return f"slot field {name} is 3"
    if op in HOST_OPS:
        if instruction.buffer == 3:
            return "buffer field is 3"
        if instruction.shares not in (1, 2):
            return f"shares {instruction.shares}"
        for share in range(instruction.shares):
            if share_address(descriptor, instruction, share) % BEAT_BYTES:
                return f"share {share} host address alignment"
    for slot in sorted(instruction.slots_read()):
        if not written[slot]:
            return f"slot {slot} read before written"
    return None


def written_before(program, k):
    """Slots that the instructions ahead of instruction k write."""
    written = [False] * 3
    for instruction in program[:k]:
        for slot in instruction.slots_written():
            written[slot] = True
    return written


def hazard(first, later):
    """True when the later instruction waits for the first one to end."""
    first_slots = first.slots_read() | first.slots_written()
    later_slots = later.slots_read() | later.slots_written()
    if first.slots_written() & later_slots or later.slots_written() & first_slots:
        return True
    if first.opcode in HOST_OPS and later.opcode in HOST_OPS and first.buffer == later.buffer:
        return True
    return first.opcode in MASK_OPS and later.opcode in MASK_OPS


# Masked arithmetic

def lane_of(n, lanes):
    return (np.arange(n) >> 1) % lanes


def pmul_masked(a, b, r, r_prime, q):
    """Both shares of PMUL with the masks of each coefficient."""
    a0, a1 = a
    b0, b1 = b
    b0_fresh = arith.add_mod(b0, r_prime, q)
    b1_fresh = arith.sub_mod(b1, r_prime, q)
    cross0 = arith.add_mod(arith.mont(a0, b1_fresh, q), r, q)
    cross1 = arith.sub_mod(arith.mont(a1, b0_fresh, q), r, q)
    d0 = arith.add_mod(arith.mont(a0, b0_fresh, q), cross0, q)
    d1 = arith.add_mod(arith.mont(a1, b1_fresh, q), cross1, q)
    return d0, d1


def refresh_masked(a, r, q):
    return arith.add_mod(a[0], r, q), arith.sub_mod(a[1], r, q)


def unmask(a, q):
    return arith.add_mod(a[0], a[1], q), np.zeros_like(a[0])


# Mask unit

class MaskUnit:
    """The 2 * LANES Trivium streams, keyed from entropy words."""

    def __init__(self, lanes, entropy):
        self.lanes = lanes
        self.entropy = entropy
        self.streams = None
        self.taken = []
        self.jobs = 0
        self.keyings = 0
        # An earlier job may or may not have issued, so which keys and
        # stream positions hold is unknown until reset
        self.unknown = False
        # Masks taken from here to the next reset are left to timing, so
        # their outputs are checked by range and share sum only
        self.free = False

    @property
    def keyed(self):
        return self.streams is not None

    def words_per_keying(self):
        return WORDS_PER_STREAM * 2 * self.lanes

    def key(self, words):
        if len(words) != self.words_per_keying():
            raise ValueError("a keying takes 10 * LANES words")
        self.streams = []
        for s in range(2 * self.lanes):
            key_bits, iv_bits = key_from_entropy(words[WORDS_PER_STREAM * s:
                                                       WORDS_PER_STREAM * (s + 1)])
            self.streams.append(Trivium(key_bits, iv_bits))
        self.taken = [0] * (2 * self.lanes)
        self.jobs = 0

    def drop(self):
        self.streams = None

    def reset(self):
        self.streams = None
        self.unknown = False
        self.free = False

    def start_job(self):
        """A job's first issue: it waits for keys, which come from the next entropy words."""
        if self.streams is None:
            self.key([self.entropy() for _ in range(self.words_per_keying())])
            self.keyings += 1
        self.jobs += 1

    def masks(self, stream, count, q):
        words = self.streams[stream].words(count)
        self.taken[stream] += count
        return reduce_masks(words, q)

    def pointwise(self, n, q, with_prime):
        """r (and r' for PMUL) of every coefficient of one pointwise instruction."""
        lanes = lane_of(n, self.lanes)
        r = np.zeros(n, dtype=np.uint64)
        r_prime = np.zeros(n, dtype=np.uint64)
        for lane in range(self.lanes):
            where = np.nonzero(lanes == lane)[0]
            r[where] = self.masks(2 * lane, where.size, q)
            if with_prime:
                r_prime[where] = self.masks(2 * lane + 1, where.size, q)
        return r, r_prime


# One job

@dataclass
class MaskedOutcome(JobOutcome):
    issued: bool = False
    # The job may or may not have issued, so the keys it leaves are unknown
    issue_unknown: bool = False
    masks: bool = False
    # Flags of each entry of quiet, in the same order
    quiet_flags: list = field(default_factory=list)
    # Two transfers may fail, and the specification does not say which one
    # the instruction index names
    index_open: bool = False
    # Quiet ranges of a job that an abort ends while it drains after the
    # error, kept apart from quiet because the engine's rings refuse a fate
    # beside a bus error
    drained_quiet: list = field(default_factory=list)


class MaskedCore:
    """Runs one job on both shares, taking its masks from the block's mask unit.

    Before the run the block sets fate (as in the engine's rings) and
    waiting, which marks a job that is aborted before its first issue, and
    after_error, which marks a job whose abort arrives after its bus error
    has come back, while it drains.
    """

    def __init__(self, hostmem, unit):
        self.hostmem = hostmem
        self.unit = unit
        self.fate = None
        self.waiting = False
        self.after_error = False
        self.last = MaskedOutcome()
        self.prefetch = set()
        # (share 0 address, share 1 address, bytes) of every transfer with shares = 2
        self.pairs = set()
        # Shares of the slots after the last job, for the model's own checks
        self.slots = None
        # Stored beats whose value timing decides, and their checks:
        # (share 0 beat, share 1 beat or None, q, share sums of the beat's words)
        self.free_beats = set()
        self.sums = []

    def run(self, d, context=None, past_error=0):
        del context, past_error
        outcome = MaskedOutcome()
        self.last = outcome
        beats = (d.prog_len * 8 + BEAT_BYTES - 1) // BEAT_BYTES
        self.prefetch = {(d.prog_addr + BEAT_BYTES * beat) & ADDRESS_MASK for beat in range(beats)}
        self.prefetch |= {(d.seed_addr + BEAT_BYTES * beat) & ADDRESS_MASK
                          for beat in range(SEED_BYTES // BEAT_BYTES)}
        if self.waiting:
            if self.fate != "abort":
                raise AmbiguousTest("only an abort ends a job waiting for keys")
            outcome.executed.append((0, "waiting for keys", "aborted"))
            return outcome
        n = 1 << d.log2n
        q = d.q

        if self.prefetch & self.free_beats:
            raise AmbiguousTest("a program or seed that holds shares left to timing")

        # Fetch
        raw = self.hostmem.read(d.prog_addr, beats * BEAT_BYTES)
        program = [MaskedInstruction.decode(int.from_bytes(raw[8 * k:8 * k + 8], "little"))
                   for k in range(d.prog_len)]
        bad_beat = next((beat for beat in range(beats)
                         if self.hostmem.error_at(d.prog_addr + BEAT_BYTES * beat, BEAT_BYTES)),
                        None)
        seed_error = bool(self.hostmem.error_at(d.seed_addr, SEED_BYTES))
        if bad_beat is not None or seed_error:
            # Instructions ahead of a failing program beat, or any instruction
            # while the seeds fail, may issue before the error returns
            if bad_beat is None:
                # An instruction that needs twiddles cannot issue before the
                # seeds. An illegal one ends the instructions that may issue,
                # because the bus error is reported over it.
                stop = next((k for k, instruction in enumerate(program)
                             if instruction.opcode in (OP_NTT, OP_INTT)
                             or illegal_reason(instruction, d, written_before(program, k))),
                            len(program))
            else:
                stop = 4 * bad_beat
            if bad_beat is not None:
                failing = [(d.prog_addr + BEAT_BYTES * bad_beat,
                            d.prog_addr + BEAT_BYTES * bad_beat + BEAT_BYTES - 1)]
            else:
                failing = [(d.seed_addr, d.seed_addr + SEED_BYTES - 1)]
            zeta = None
            if not seed_error:
                seeds = bytes_to_words(self.hostmem.read(d.seed_addr, SEED_BYTES))
                zeta = arith.zeta_from_seeds(seeds[:64], seeds[64:], q, d.layers)
            empty = [[np.zeros(n, dtype=np.uint64), np.zeros(n, dtype=np.uint64)]
                     for _ in range(3)]
            self._may_issue(program, 0, stop, d, empty, [False] * 3, zeta, None, outcome)
            # Which instructions count as later than a program or seed
            # transfer is not given, so their strobes are not checked
            self._quiet_ranges(program, d, failing, outcome, 0)
            outcome.status = STATUS_BUS_ERROR
            outcome.issue_unknown = stop > 0
            where = "program" if bad_beat is not None else "seed"
            outcome.executed.append((0, "fetch", f"{where} bus error, {stop} may issue"))
            return self._after_error(outcome)
        seeds = bytes_to_words(self.hostmem.read(d.seed_addr, SEED_BYTES))
        zeta = arith.zeta_from_seeds(seeds[:64], seeds[64:], q, d.layers)

        # Execute
        slots = [[np.zeros(n, dtype=np.uint64), np.zeros(n, dtype=np.uint64)] for _ in range(3)]
        written = [False] * 3
        free = [False] * 3
        for k, instruction in enumerate(program):
            reason = illegal_reason(instruction, d, written)
            if reason:
                outcome.status = STATUS_ILLEGAL
                outcome.index = k
                outcome.executed.append((k, str(instruction), "illegal: " + reason))
                break
            if k == 0:
                outcome.issued = True
                self.unit.start_job()
            if instruction.opcode in MASK_OPS:
                if self.unit.unknown and not self.unit.free:
                    raise AmbiguousTest("masks taken from keys that an earlier job left unknown")
                outcome.masks = True
            op = instruction.opcode
            target = instruction.d
            error = 0
            note = ""
            if op in (OP_NTT, OP_INTT):
                for share in range(2):
                    value = slots[target][share]
                    slots[target][share] = arith.ntt(value, zeta, q, d.layers) if op == OP_NTT \
                        else arith.intt(value, zeta, q, d.layers, d.scale)
            elif op in (OP_PADD, OP_PSUB):
                combine = arith.padd if op == OP_PADD else arith.psub
                a, b = slots[instruction.a], slots[instruction.b]
                slots[target] = [combine(a[0], b[0], q), combine(a[1], b[1], q)]
            elif op == OP_PMUL:
                r, r_prime = self.unit.pointwise(n, q, True)
                slots[target] = list(pmul_masked(slots[instruction.a], slots[instruction.b],
                                                 r, r_prime, q))
                note = "masks " + " ".join(str(count) for count in self.unit.taken)
            elif op == OP_REFRESH:
                r, _ = self.unit.pointwise(n, q, False)
                slots[target] = list(refresh_masked(slots[instruction.a], r, q))
                note = "masks " + " ".join(str(count) for count in self.unit.taken)
            elif op == OP_UNMASK:
                slots[target] = list(unmask(slots[instruction.a], q))
            free_before = list(free)
            if op in MASK_OPS:
                free[target] = self.unit.free or any(free[slot]
                                                     for slot in instruction.slots_read())
            elif op in (OP_PADD, OP_PSUB):
                free[target] = free[instruction.a] or free[instruction.b]
            elif op == OP_UNMASK:
                free[target] = False
            elif op == OP_HLOAD:
                free[target] = self._load_is_free(d, instruction, n)
            if op in HOST_OPS and instruction.shares == 2:
                self.pairs.add((share_address(d, instruction, 0), share_address(d, instruction, 1),
                                4 * n))
            if op == OP_HLOAD:
                value = [np.zeros(n, dtype=np.uint64), np.zeros(n, dtype=np.uint64)]
                for share in range(instruction.shares):
                    address = share_address(d, instruction, share)
                    error = error or self.hostmem.error_at(address, 4 * n)
                    if not error:
                        value[share] = bytes_to_words(self.hostmem.read(address, 4 * n))
                if not error:
                    slots[target] = value
            elif op == OP_HSTORE:
                error = self._store(d, instruction, slots[instruction.a], n, free[instruction.a],
                                    q)

            if error:
                free = free_before
                outcome.status = STATUS_BUS_ERROR
                outcome.index = k
                outcome.executed.append((k, str(instruction), "bus error"))
                self._may_issue(program, k + 1, len(program), d, slots, written, zeta,
                                program[k], outcome)
                failing = [(address, address + 4 * n - 1) for address in
                           (share_address(d, instruction, share)
                            for share in range(instruction.shares))
                           if self.hostmem.error_at(address, 4 * n)]
                self._quiet_ranges(program[k + 1:], d, failing, outcome, QUIET_ZERO_STROBES)
                break
            for slot in instruction.slots_written():
                written[slot] = True
            outcome.executed.append((k, str(instruction), note))
        self.slots = slots
        return self._after_error(outcome)

    def _after_error(self, outcome):
        if not self.after_error:
            return outcome
        if outcome.status != STATUS_BUS_ERROR or self.fate != "abort":
            raise AmbiguousTest("an abort after the error response needs a job that meets a "
                                "bus error")
        outcome.drained_quiet = list(zip(outcome.quiet, outcome.quiet_flags))
        outcome.quiet = []
        outcome.quiet_flags = []
        return outcome

    def _optional_write(self, address, data):
        """Beats that may or may not be written; those in an error range never reach memory."""
        for index in range(0, len(data), BEAT_BYTES):
            beat = (address + index) & ADDRESS_MASK
            chunk = data[index:index + BEAT_BYTES]
            if self.hostmem.error_at(beat, BEAT_BYTES):
                if self.hostmem.tracker is not None:
                    self.hostmem.tracker.writes.add(beat)
                self.hostmem.optional_writes.append((beat, chunk, FULL_BEAT_MASK))
            else:
                self.hostmem.write(beat, chunk)

    def _store(self, d, instruction, value, n, free, q):
        """Share 0, then share 1. Every burst is sent; beats in an error range are lost.

        A slot whose shares timing decides is stored with its beats unchecked
        bit for bit; each beat is listed with its share sums instead.
        """
        first = 0
        addresses = [share_address(d, instruction, share) for share in range(instruction.shares)]
        for share, address in enumerate(addresses):
            data = words_to_bytes(value[share])
            if self.hostmem.optional and not free:
                # A job cut short: every beat is optional, and the error still counts
                response = self.hostmem.error_at(address, 4 * n)
                self._optional_write(address, data)
            elif free:
                response = self.hostmem.write(address, data, bytes(BEAT_BYTES),
                                              error_allowed=True)
            else:
                response = self.hostmem.write(address, data, error_allowed=True)
            first = first or response
            beats = {(address + offset) & ADDRESS_MASK for offset in range(0, 4 * n, BEAT_BYTES)}
            if free:
                self.free_beats |= beats
            else:
                self.free_beats -= beats
        if free and not self.hostmem.optional:
            total = arith.add_mod(value[0], value[1], q)
            per_beat = BEAT_BYTES // 4
            for beat in range(n // per_beat):
                offset = BEAT_BYTES * beat
                share1 = (addresses[1] + offset) & ADDRESS_MASK if len(addresses) > 1 else None
                self.sums.append(((addresses[0] + offset) & ADDRESS_MASK, share1, q,
                                  total[per_beat * beat:per_beat * (beat + 1)]))
        return first

    def _load_is_free(self, d, instruction, n):
        """A masked load of shares that timing decides gives shares of the same sum."""
        for share in range(instruction.shares):
            address = share_address(d, instruction, share)
            beats = {(address + offset) & ADDRESS_MASK for offset in range(0, 4 * n, BEAT_BYTES)}
            if beats & self.free_beats:
                if instruction.shares == 1:
                    raise AmbiguousTest("a public load of one share that timing decides")
                return True
        return False

    def _may_issue(self, program, first, stop, d, slots, written, zeta, failing, outcome):
        """Instructions first to stop that may issue before an error returns.

        With failing, those after it up to the first one that waits for it.
        Their bursts offered before the error response go out, so a store
        among them may write any of its beats, and those are optional. Loads
        and arithmetic run on copies of the slots only to give such a store
        its data. An illegal instruction ends the list, because the job
        reports the bus error over it.

        A transfer among them that meets an error range may fail as well, or
        never issue. Its host ranges and those after it are kept quiet once
        it is answered in error, if it is, the instructions that wait for it
        end the list too, and the instruction index is left open.
        """
        n = 1 << d.log2n
        slots = [list(pair) for pair in slots]
        written = list(written)
        known = [True] * 3
        masks = failing is not None and not self.unit.free and not self.unit.unknown
        saved = self.hostmem.optional
        stopping = [] if failing is None else [failing]
        for index in range(first, min(stop, len(program))):
            instruction = program[index]
            if any(hazard(earlier, instruction) for earlier in stopping):
                break
            if illegal_reason(instruction, d, written):
                break
            outcome.executed.append((index, str(instruction), "may issue before the error returns"))
            op = instruction.opcode
            target = instruction.d
            sources = sorted(instruction.slots_read())
            if op in HOST_OPS and instruction.shares == 2:
                self.pairs.add((share_address(d, instruction, 0), share_address(d, instruction, 1),
                                4 * n))
            failing_here = []
            if op in HOST_OPS:
                failing_here = [(address, address + 4 * n - 1) for address in
                                (share_address(d, instruction, share)
                                 for share in range(instruction.shares))
                                if self.hostmem.error_at(address, 4 * n)]
            if failing_here:
                outcome.index_open = True
                stopping.append(instruction)
                self._quiet_ranges(program[index + 1:], d, failing_here, outcome,
                                   QUIET_ZERO_STROBES | QUIET_MAYBE_UNANSWERED)
                outcome.executed.append((index, str(instruction),
                                         "may fail as well, index left open"))
            if op == OP_HLOAD and failing_here:
                known[target] = False
            elif op == OP_HLOAD:
                value = [np.zeros(n, dtype=np.uint64), np.zeros(n, dtype=np.uint64)]
                for share in range(instruction.shares):
                    address = share_address(d, instruction, share)
                    value[share] = bytes_to_words(self.hostmem.read(address, 4 * n))
                slots[target] = value
                known[target] = not self._load_is_free(d, instruction, n)
            elif op == OP_HSTORE:
                if not known[instruction.a] or self.unit.free:
                    raise AmbiguousTest(f"{instruction} may issue before a bus error returns, "
                                        "with data left to timing")
                self.hostmem.optional = True
                try:
                    for share in range(instruction.shares):
                        self._optional_write(share_address(d, instruction, share),
                                             words_to_bytes(slots[instruction.a][share]))
                finally:
                    self.hostmem.optional = saved
            elif not all(known[slot] for slot in sources) or \
                    (op in MASK_OPS and not masks) or (op in (OP_NTT, OP_INTT) and zeta is None):
                known[target] = False
            else:
                slots[target] = self._compute(instruction, slots, zeta, d, n)
            for slot in instruction.slots_written():
                written[slot] = True

    def _compute(self, instruction, slots, zeta, d, n):
        op = instruction.opcode
        q = d.q
        if op in (OP_NTT, OP_INTT):
            value = slots[instruction.d]
            if op == OP_NTT:
                return [arith.ntt(share, zeta, q, d.layers) for share in value]
            return [arith.intt(share, zeta, q, d.layers, d.scale) for share in value]
        if op in (OP_PADD, OP_PSUB):
            combine = arith.padd if op == OP_PADD else arith.psub
            a, b = slots[instruction.a], slots[instruction.b]
            return [combine(a[0], b[0], q), combine(a[1], b[1], q)]
        if op == OP_PMUL:
            r, r_prime = self.unit.pointwise(n, q, True)
            return list(pmul_masked(slots[instruction.a], slots[instruction.b], r, r_prime, q))
        if op == OP_REFRESH:
            r, _ = self.unit.pointwise(n, q, False)
            return list(refresh_masked(slots[instruction.a], r, q))
        return list(unmask(slots[instruction.a], q))

    @staticmethod
    def _quiet_ranges(program, d, failing, outcome, flags):
        """Host ranges of the instructions given, kept quiet once a failing range answers in error.

        A range that meets the failing transfer's own cannot be told apart
        on the bus and is left out.
        """
        n = 1 << d.log2n
        for instruction in program:
            if instruction.opcode not in HOST_OPS or instruction.buffer == 3 or \
                    instruction.shares not in (1, 2):
                continue
            for share in range(instruction.shares):
                low = share_address(d, instruction, share)
                high = low + 4 * n - 1
                if high > ADDRESS_MASK or any(low <= fail_high and high >= fail_low
                                              for fail_low, fail_high in failing):
                    continue
                for fail_low, fail_high in failing:
                    outcome.quiet.append((fail_low, fail_high, low, high))
                    outcome.quiet_flags.append(flags)
