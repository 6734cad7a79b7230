"""One job run on one core, instruction by instruction in program order."""

from dataclasses import dataclass, field

import numpy as np

from . import arith
from .isa import (BEAT_BYTES, KEY_LINES, MNEMONIC, OP_BASEMUL,
                  OP_HLOAD, OP_HSTORE, OP_INTT, OP_KEYLOAD, OP_KEYSTORE, OP_KLOAD,
                  OP_KSTORE, OP_NTT, OP_PADD, OP_PMUL, OP_PSUB, STATUS_BUS_ERROR,
                  STATUS_ILLEGAL, STATUS_OK, Instruction, bytes_to_words,
                  words_to_bytes)
from .memory import ADDRESS_MASK, AmbiguousTest

SEED_BYTES = 512
FAULT_COUNT_MAX = 0xFFFF

# Slot and buffer fields each opcode uses
SLOT_FIELDS = {
    OP_NTT: ("d",),
    OP_INTT: ("d",),
    OP_PMUL: ("d", "a", "b"),
    OP_PADD: ("d", "a", "b"),
    OP_PSUB: ("d", "a", "b"),
    OP_BASEMUL: ("d", "a", "b"),
    OP_HLOAD: ("d",),
    OP_HSTORE: ("a",),
    OP_KLOAD: ("d",),
    OP_KSTORE: ("a",),
    OP_KEYLOAD: (),
    OP_KEYSTORE: (),
}
READ_FIELDS = {
    OP_NTT: ("d",),
    OP_INTT: ("d",),
    OP_PMUL: ("a", "b"),
    OP_PADD: ("a", "b"),
    OP_PSUB: ("a", "b"),
    OP_BASEMUL: ("a", "b"),
    OP_HSTORE: ("a",),
    OP_KSTORE: ("a",),
}
WRITE_FIELDS = {
    OP_NTT: ("d",),
    OP_INTT: ("d",),
    OP_PMUL: ("d",),
    OP_PADD: ("d",),
    OP_PSUB: ("d",),
    OP_BASEMUL: ("d",),
    OP_HLOAD: ("d",),
    OP_KLOAD: ("d",),
}
USES_BUFFER = (OP_HLOAD, OP_HSTORE, OP_KEYLOAD, OP_KEYSTORE)
USES_TWIDDLES = (OP_NTT, OP_INTT, OP_BASEMUL)
HOST_ALIGNMENT = {OP_HLOAD: 32, OP_HSTORE: 32, OP_KEYLOAD: 64, OP_KEYSTORE: 64}
# Instructions whose effect can be seen outside the core
VISIBLE = (OP_HSTORE, OP_KSTORE, OP_KLOAD, OP_KEYLOAD, OP_KEYSTORE)


@dataclass
class JobOutcome:
    status: int = STATUS_OK
    index: int = 0
    fault_count: int = 0
    fault_line: int = 0
    fault_line_valid: int = 0
    key_ranges: list = field(default_factory=list)
    # line: [tag before the job's first access, written by the job]
    key_lines: dict = field(default_factory=dict)
    executed: list = field(default_factory=list)


def slots_read(instruction):
    return {getattr(instruction, name) for name in READ_FIELDS.get(instruction.opcode, ())}


def slots_written(instruction):
    return {getattr(instruction, name) for name in WRITE_FIELDS.get(instruction.opcode, ())}


def host_address(descriptor, instruction):
    return (descriptor.buffers[instruction.buffer] + instruction.offset) & ADDRESS_MASK


def illegal_reason(instruction, descriptor, written):
    """Why the instruction is refused before it issues, or None."""
    op = instruction.opcode
    if op not in MNEMONIC:
        return "opcode"
    n = 1 << descriptor.log2n
    for name in SLOT_FIELDS[op]:
        if getattr(instruction, name) == 3:
            return f"slot field {name} is 3"
    if op in USES_BUFFER and instruction.buffer == 3:
        return "buffer field is 3"
    if op in (OP_KLOAD, OP_KSTORE, OP_KEYLOAD, OP_KEYSTORE):
        if instruction.line + n // 16 > KEY_LINES:
            return "key range"
    if op in HOST_ALIGNMENT:
        if host_address(descriptor, instruction) % HOST_ALIGNMENT[op]:
            return "host address alignment"
    if op == OP_BASEMUL:
        if descriptor.layers == descriptor.log2n:
            return "BASEMUL after a complete transform"
        if instruction.d in (instruction.a, instruction.b):
            return "BASEMUL destination equals a source"
    for slot in sorted(slots_read(instruction)):
        if not written[slot]:
            return f"slot {slot} read before written"
    return None


def key_range(instruction, n):
    op = instruction.opcode
    if op not in (OP_KLOAD, OP_KSTORE, OP_KEYLOAD, OP_KEYSTORE):
        return None
    is_write = op in (OP_KSTORE, OP_KEYLOAD)
    return (instruction.line, instruction.line + n // 16 - 1, is_write)


def hazard(first, later):
    """True when the later instruction must wait for the first one to end."""
    first_slots = slots_read(first) | slots_written(first)
    later_slots = slots_read(later) | slots_written(later)
    if slots_written(first) & later_slots or slots_written(later) & first_slots:
        return True
    if first.opcode in USES_BUFFER and later.opcode in USES_BUFFER:
        if first.buffer == later.buffer:
            return True
    key_ops = (OP_KLOAD, OP_KSTORE, OP_KEYLOAD, OP_KEYSTORE)
    return first.opcode in key_ops and later.opcode in key_ops


class Core:
    """Sequential model of one core running one job."""

    def __init__(self, hostmem, keymem):
        self.hostmem = hostmem
        self.keymem = keymem

    def run(self, descriptor, context, past_error=0):
        """Run one job.

        past_error is the number of instructions after a failing HLOAD that
        the test knows to have issued before its error came back. They must
        be KLOADs, whose faults then count.
        """
        d = descriptor
        n = 1 << d.log2n
        q = d.q
        outcome = JobOutcome()

        # Fetch
        program_beats = (d.prog_len * 8 + BEAT_BYTES - 1) // BEAT_BYTES
        program_raw = self.hostmem.read(d.prog_addr, program_beats * BEAT_BYTES)
        program = [Instruction.decode(int.from_bytes(program_raw[8 * k:8 * k + 8], "little"))
                   for k in range(d.prog_len)]
        first_bad_instruction = None
        for beat in range(program_beats):
            if self.hostmem.error_at(d.prog_addr + beat * BEAT_BYTES, BEAT_BYTES):
                first_bad_instruction = beat * 4
                break
        seed_error = bool(self.hostmem.error_at(d.seed_addr, SEED_BYTES))

        if first_bad_instruction is not None:
            self._quiet_prefix(program, first_bad_instruction, d, "program fetch error")
            outcome.status = STATUS_BUS_ERROR
            return outcome

        if seed_error:
            stop = len(program)
            written = [False] * 3
            for k, instruction in enumerate(program):
                if instruction.opcode in USES_TWIDDLES or illegal_reason(instruction, d, written):
                    stop = k
                    break
                for slot in slots_written(instruction):
                    written[slot] = True
            if stop < len(program) and illegal_reason(program[stop], d, written):
                raise AmbiguousTest("seed error races an illegal instruction")
            self._quiet_prefix(program, stop, d, "seed fetch error")
            outcome.status = STATUS_BUS_ERROR
            return outcome

        seeds = bytes_to_words(self.hostmem.read(d.seed_addr, SEED_BYTES))
        zeta = arith.zeta_from_seeds(seeds[:64], seeds[64:], q, d.layers)

        # Execute
        slots = [np.zeros(n, dtype=np.uint64) for _ in range(3)]
        written = [False] * 3
        first_fault_lines = None
        for k, instruction in enumerate(program):
            reason = illegal_reason(instruction, d, written)
            if reason:
                outcome.status = STATUS_ILLEGAL
                outcome.index = k
                outcome.executed.append((k, str(instruction), "illegal: " + reason))
                break
            op = instruction.opcode
            key = key_range(instruction, n)
            if key:
                outcome.key_ranges.append(key)
            faults = []
            bus_error = False

            if op == OP_NTT:
                slots[instruction.d] = arith.ntt(slots[instruction.d], zeta, q, d.layers)
            elif op == OP_INTT:
                slots[instruction.d] = arith.intt(slots[instruction.d], zeta, q, d.layers, d.scale)
            elif op == OP_PMUL:
                slots[instruction.d] = arith.pmul(slots[instruction.a], slots[instruction.b], q)
            elif op == OP_PADD:
                slots[instruction.d] = arith.padd(slots[instruction.a], slots[instruction.b], q)
            elif op == OP_PSUB:
                slots[instruction.d] = arith.psub(slots[instruction.a], slots[instruction.b], q)
            elif op == OP_BASEMUL:
                slots[instruction.d] = arith.basemul(slots[instruction.a], slots[instruction.b],
                                                     zeta, q, d.layers)
            elif op == OP_HLOAD:
                address = host_address(d, instruction)
                if self.hostmem.error_at(address, 4 * n):
                    outcome.status = STATUS_BUS_ERROR
                    outcome.index = k
                    outcome.executed.append((k, str(instruction), "bus error"))
                    first_fault_lines = self._past_error(program, k, past_error, d, written,
                                                         outcome, context, first_fault_lines)
                    break
                slots[instruction.d] = bytes_to_words(self.hostmem.read(address, 4 * n))
            elif op == OP_HSTORE:
                address = host_address(d, instruction)
                bus_error = self.hostmem.write(address, words_to_bytes(slots[instruction.a]),
                                               error_allowed=True)
            elif op == OP_KLOAD:
                value = np.zeros(n, dtype=np.uint64)
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, False)
                    words, fault = self.keymem.read(line, context)
                    value[16 * i:16 * i + 16] = words
                    if fault:
                        faults.append(line)
                slots[instruction.d] = value
            elif op == OP_KSTORE:
                value = slots[instruction.a]
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, True)
                    if self.keymem.write(line, value[16 * i:16 * i + 16], context):
                        faults.append(line)
            elif op == OP_KEYLOAD:
                address = host_address(d, instruction)
                if self.hostmem.error_at(address, 4 * n):
                    # Which lines of the range were written is left open, so
                    # the lines stay unusable until their context is released.
                    for i in range(n // 16):
                        self._touch(outcome, instruction.line + i, True)
                    self.keymem.spoil(instruction.line, n // 16, context)
                    bus_error = True
                    value = None
                else:
                    value = bytes_to_words(self.hostmem.read(address, 4 * n))
                for i in range(n // 16 if value is not None else 0):
                    line = instruction.line + i
                    self._touch(outcome, line, True)
                    if self.keymem.write(line, value[16 * i:16 * i + 16], context):
                        faults.append(line)
            elif op == OP_KEYSTORE:
                address = host_address(d, instruction)
                value = np.zeros(n, dtype=np.uint64)
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, False)
                    words, fault = self.keymem.read(line, context)
                    value[16 * i:16 * i + 16] = words
                    if fault:
                        faults.append(line)
                bus_error = self.hostmem.write(address, words_to_bytes(value), error_allowed=True)

            for slot in slots_written(instruction):
                written[slot] = True
            if faults:
                outcome.fault_count = min(FAULT_COUNT_MAX, outcome.fault_count + len(faults))
                if first_fault_lines is None:
                    first_fault_lines = faults
            if bus_error:
                # The transfer's other bursts complete, nothing later issues
                outcome.status = STATUS_BUS_ERROR
                outcome.index = k
                outcome.executed.append((k, str(instruction), "bus error"))
                for slot in slots_written(instruction):
                    written[slot] = True
                first_fault_lines = self._past_error(program, k, past_error, d, written,
                                                     outcome, context, first_fault_lines)
                break
            note = f"faults {len(faults)}" if faults else ""
            outcome.executed.append((k, str(instruction), note))

        if first_fault_lines is not None:
            outcome.fault_line_valid = 1
            outcome.fault_line = min(first_fault_lines)
        return outcome

    def _past_error(self, program, failing, past_error, descriptor, written, outcome, context,
                    first_fault_lines):
        """Run the KLOADs known to issue before the error returns; check the rest stay quiet."""
        n = 1 << descriptor.log2n
        issued = program[failing + 1:failing + 1 + past_error]
        if len(issued) < past_error:
            raise ValueError("fewer instructions after the bus error than issued")
        for later, instruction in enumerate(issued, failing + 1):
            if instruction.opcode != OP_KLOAD or illegal_reason(instruction, descriptor, written):
                raise AmbiguousTest("only legal KLOADs are known to issue past a bus error")
            outcome.key_ranges.append(key_range(instruction, n))
            faults = self._key_read(outcome, instruction, n, context)
            if faults:
                outcome.fault_count = min(FAULT_COUNT_MAX, outcome.fault_count + len(faults))
                if first_fault_lines is None:
                    first_fault_lines = faults
            outcome.executed.append((later, str(instruction),
                                     f"issued before the error, faults {len(faults)}"))
        self._quiet_after(program, failing, descriptor, written, skip=past_error)
        return first_fault_lines

    def _key_read(self, outcome, instruction, n, context):
        """Key reads of a KLOAD whose data no later instruction uses; faulting lines."""
        faults = []
        for i in range(n // 16):
            line = instruction.line + i
            self._touch(outcome, line, False)
            if self.keymem.read(line, context)[1]:
                faults.append(line)
        return faults

    def _touch(self, outcome, line, write):
        entry = outcome.key_lines.setdefault(line, [int(self.keymem.tags[line]), False])
        entry[1] = entry[1] or write

    def _quiet_prefix(self, program, stop, descriptor, what):
        written = [False] * 3
        for instruction in program[:stop]:
            if instruction.opcode in VISIBLE or illegal_reason(instruction, descriptor, written):
                raise AmbiguousTest(f"{what} races instruction {instruction}")
            if instruction.opcode == OP_HLOAD:
                address = host_address(descriptor, instruction)
                if self.hostmem.error_at(address, 4 << descriptor.log2n):
                    raise AmbiguousTest(f"{what} races another bus error")
            for slot in slots_written(instruction):
                written[slot] = True

    def _quiet_after(self, program, failing, descriptor, written, skip=0):
        """Later instructions that may issue before the error returns must show nothing."""
        written = list(written)
        for instruction in program[failing:failing + 1 + skip]:
            for slot in slots_written(instruction):
                written[slot] = True
        for instruction in program[failing + 1 + skip:]:
            if hazard(program[failing], instruction):
                return
            if instruction.opcode in VISIBLE or illegal_reason(instruction, descriptor, written):
                raise AmbiguousTest(f"bus error races instruction {instruction}")
            for slot in slots_written(instruction):
                written[slot] = True
