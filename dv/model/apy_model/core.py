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
ARITHMETIC = (OP_NTT, OP_INTT, OP_PMUL, OP_PADD, OP_PSUB, OP_BASEMUL)
HOST_ALIGNMENT = {OP_HLOAD: 32, OP_HSTORE: 32, OP_KEYLOAD: 64, OP_KEYSTORE: 64}
# Instructions whose effect can be seen outside the core
VISIBLE = (OP_HSTORE, OP_KSTORE, OP_KLOAD, OP_KEYLOAD, OP_KEYSTORE)


def stop_status(bus_error, illegal):
    """Status and index of a job from the first instruction of each stop reason it met.

    bus_error and illegal are instruction indices or None (a program or seed
    transfer counts as index 0). A job that meets both reports the bus
    error, whichever came first, because the completion is the only report
    of the lost transfer.
    """
    if bus_error is not None:
        return STATUS_BUS_ERROR, bus_error
    if illegal is not None:
        return STATUS_ILLEGAL, illegal
    return STATUS_OK, 0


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
    # (failing low, failing high, low, high): host ranges of later
    # instructions, which no burst may touch once the failing transfer's
    # error response has come back
    quiet: list = field(default_factory=list)


def slots_read(instruction):
    return {getattr(instruction, name) for name in READ_FIELDS.get(instruction.opcode, ())}


def slots_written(instruction):
    return {getattr(instruction, name) for name in WRITE_FIELDS.get(instruction.opcode, ())}


def residues(values, q):
    """True when every value lies in [0, q), where results are defined."""
    return values.size == 0 or int(values.max()) < q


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

    def run(self, descriptor, context, past_error=0, error_first=False, cut_short=0):
        """Run one job.

        past_error is the number of instructions after a failing HLOAD that
        the test knows to have issued before its error came back. They must
        be KLOADs, whose faults then count. With error_first the test knows
        instead that the failing transfer's error comes back before any later
        instruction can issue, so none of them runs, and their host ranges
        are listed for the testbench to keep quiet. With cut_short the test
        knows that this many host transfers after the failing one are under
        way when its error comes back. Their bursts issued before it finish
        and none after it issues, so their host writes may or may not land,
        and the host ranges of every later instruction are kept quiet as
        with error_first.
        """
        if past_error and (error_first or cut_short):
            raise ValueError("past_error excludes error_first and cut_short")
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
            outcome.status, outcome.index = stop_status(0, None)
            return outcome

        if seed_error:
            # The seeds are fetched for every job, so a refusal does not hide their error
            stop = len(program)
            illegal = None
            written = [False] * 3
            for k, instruction in enumerate(program):
                if illegal_reason(instruction, d, written):
                    stop = illegal = k
                    break
                if instruction.opcode in USES_TWIDDLES:
                    stop = k
                    break
                for slot in slots_written(instruction):
                    written[slot] = True
            self._quiet_prefix(program, stop, d, "seed fetch error")
            outcome.status, outcome.index = stop_status(0, illegal)
            return outcome

        seeds = bytes_to_words(self.hostmem.read(d.seed_addr, SEED_BYTES))
        zeta = arith.zeta_from_seeds(seeds[:64], seeds[64:], q, d.layers)
        zeta_defined = arith.seeds_in_range(seeds[:64], seeds[64:], q, d.layers)

        # Execute
        slots = [np.zeros(n, dtype=np.uint64) for _ in range(3)]
        # Slots whose values the specification leaves open
        unspecified = [False] * 3
        written = [False] * 3
        bus_error = illegal = None
        first_fault_lines = None
        for k, instruction in enumerate(program):
            reason = illegal_reason(instruction, d, written)
            if reason:
                illegal = k
                outcome.executed.append((k, str(instruction), "illegal: " + reason))
                break
            op = instruction.opcode
            key = key_range(instruction, n)
            if key:
                outcome.key_ranges.append(key)
            faults = []
            failed = False
            note = ""

            if op in ARITHMETIC:
                sources = [getattr(instruction, name) for name in READ_FIELDS[op]]
                defined = all(not unspecified[slot] and residues(slots[slot], q)
                              for slot in sources)
                if op in USES_TWIDDLES:
                    defined = defined and zeta_defined
                if op == OP_INTT:
                    defined = defined and d.scale < q
                if defined:
                    slots[instruction.d] = self._compute(instruction, slots, zeta, d)
                else:
                    slots[instruction.d] = np.zeros(n, dtype=np.uint64)
                    note = "operand not below q, result unspecified"
                unspecified[instruction.d] = not defined
            elif op == OP_HLOAD:
                address = host_address(d, instruction)
                if self.hostmem.error_at(address, 4 * n):
                    failed = True
                else:
                    slots[instruction.d] = bytes_to_words(self.hostmem.read(address, 4 * n))
                    unspecified[instruction.d] = False
            elif op == OP_HSTORE:
                address = host_address(d, instruction)
                beats = range(4 * n // BEAT_BYTES) if unspecified[instruction.a] else ()
                failed = bool(self.hostmem.write(address, words_to_bytes(slots[instruction.a]),
                                                 error_allowed=True, unspecified=beats))
            elif op == OP_KLOAD:
                value = np.zeros(n, dtype=np.uint64)
                open_lines = False
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, False)
                    words, fault = self.keymem.read(line, context)
                    value[16 * i:16 * i + 16] = words
                    open_lines = open_lines or self.keymem.unspecified_for(line, context)
                    if fault:
                        faults.append(line)
                slots[instruction.d] = value
                unspecified[instruction.d] = open_lines
            elif op == OP_KSTORE:
                value = slots[instruction.a]
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, True)
                    if self.keymem.write(line, value[16 * i:16 * i + 16], context,
                                         unspecified=unspecified[instruction.a]):
                        faults.append(line)
            elif op == OP_KEYLOAD:
                address = host_address(d, instruction)
                if self.hostmem.error_at(address, 4 * n):
                    # Which lines of the range were written is left open, so
                    # the lines stay unusable until their context is released.
                    for i in range(n // 16):
                        self._touch(outcome, instruction.line + i, True)
                    self.keymem.spoil(instruction.line, n // 16, context)
                    failed = True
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
                beats = []
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, False)
                    words, fault = self.keymem.read(line, context)
                    value[16 * i:16 * i + 16] = words
                    if self.keymem.unspecified_for(line, context):
                        beats += [2 * i, 2 * i + 1]
                    if fault:
                        faults.append(line)
                failed = bool(self.hostmem.write(address, words_to_bytes(value),
                                                 error_allowed=True, unspecified=beats))

            for slot in slots_written(instruction):
                written[slot] = True
            if faults:
                outcome.fault_count = min(FAULT_COUNT_MAX, outcome.fault_count + len(faults))
                if first_fault_lines is None:
                    first_fault_lines = faults
            if failed:
                # The transfer's other bursts complete, nothing later issues
                bus_error = k
                outcome.executed.append((k, str(instruction), "bus error"))
                if cut_short:
                    self._cut_short(program, k, cut_short, d, slots, unspecified, written,
                                    outcome, context)
                if error_first or cut_short:
                    self._quiet_ranges(program, k, d, outcome)
                else:
                    first_fault_lines, illegal = self._past_error(
                        program, k, past_error, d, written, outcome, context, first_fault_lines)
                break
            if faults:
                note = f"faults {len(faults)}"
            outcome.executed.append((k, str(instruction), note))

        outcome.status, outcome.index = stop_status(bus_error, illegal)
        if first_fault_lines is not None:
            outcome.fault_line_valid = 1
            outcome.fault_line = min(first_fault_lines)
        return outcome

    @staticmethod
    def _compute(instruction, slots, zeta, d):
        op = instruction.opcode
        q = d.q
        if op == OP_NTT:
            return arith.ntt(slots[instruction.d], zeta, q, d.layers)
        if op == OP_INTT:
            return arith.intt(slots[instruction.d], zeta, q, d.layers, d.scale)
        a, b = slots[instruction.a], slots[instruction.b]
        if op == OP_PMUL:
            return arith.pmul(a, b, q)
        if op == OP_PADD:
            return arith.padd(a, b, q)
        if op == OP_PSUB:
            return arith.psub(a, b, q)
        return arith.basemul(a, b, zeta, q, d.layers)

    def _quiet_ranges(self, program, failing, descriptor, outcome):
        """Host ranges of the instructions after the failing one, none of which runs."""
        n = 1 << descriptor.log2n
        low = host_address(descriptor, program[failing])
        high = low + 4 * n - 1
        for later in program[failing + 1:]:
            if later.opcode not in USES_BUFFER or later.buffer == 3:
                continue
            start = host_address(descriptor, later)
            end = start + 4 * n - 1
            if start <= high and end >= low:
                raise AmbiguousTest(f"{later} touches the failing transfer's host range")
            outcome.quiet.append((low, high, start, end))
        outcome.executed.append((failing, "later instructions", "none issues after the error"))

    def _cut_short(self, program, failing, count, descriptor, slots, unspecified, written,
                   outcome, context):
        """Host transfers under way at the failing transfer's error response.

        Their writes to host memory and key memory may or may not land, so
        they go to the optional list and no later read may use them.
        """
        n = 1 << descriptor.log2n
        later = program[failing + 1:failing + 1 + count]
        if len(later) < count:
            raise ValueError("fewer instructions after the bus error than cut short")
        written = list(written)
        self.hostmem.cut(True)
        for index, instruction in enumerate(later, failing + 1):
            op = instruction.opcode
            if op not in USES_BUFFER or illegal_reason(instruction, descriptor, written) or \
                    hazard(program[failing], instruction):
                raise AmbiguousTest(f"{instruction} cannot be under way at the bus error")
            address = host_address(descriptor, instruction)
            if self.hostmem.error_at(address, 4 * n):
                raise AmbiguousTest(f"{instruction} cut short meets an error range")
            if op == OP_HLOAD:
                self.hostmem.read(address, 4 * n)
            elif op == OP_HSTORE:
                beats = range(4 * n // BEAT_BYTES) if unspecified[instruction.a] else ()
                self.hostmem.write(address, words_to_bytes(slots[instruction.a]),
                                   unspecified=beats)
            elif op == OP_KEYSTORE:
                value = np.zeros(n, dtype=np.uint64)
                beats = []
                for i in range(n // 16):
                    line = instruction.line + i
                    self._touch(outcome, line, False)
                    words, fault = self.keymem.read(line, context)
                    if fault:
                        raise AmbiguousTest("faults of a KEYSTORE cut short are not counted")
                    value[16 * i:16 * i + 16] = words
                    if self.keymem.unspecified_for(line, context):
                        beats += [2 * i, 2 * i + 1]
                self.hostmem.write(address, words_to_bytes(value), unspecified=beats)
            else:
                self.hostmem.read(address, 4 * n)
                for i in range(n // 16):
                    self._touch(outcome, instruction.line + i, True)
                self.keymem.spoil(instruction.line, n // 16, context)
            key = key_range(instruction, n)
            if key:
                outcome.key_ranges.append(key)
            for slot in slots_written(instruction):
                written[slot] = True
            outcome.executed.append((index, str(instruction), "under way at the bus error"))
        self.hostmem.cut(False)

    def _past_error(self, program, failing, past_error, descriptor, written, outcome, context,
                    first_fault_lines):
        """Run the KLOADs known to issue before the error returns; check the rest stay quiet.

        Returns the first fault lines and the index of an illegal instruction
        met after them, or None.
        """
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
        illegal = self._quiet_after(program, failing, descriptor, written, outcome, past_error)
        return first_fault_lines, illegal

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

    def _quiet_after(self, program, failing, descriptor, written, outcome, skip=0):
        """Later instructions that may issue before the error returns must show nothing.

        An illegal one ends the search, because nothing after it runs and the
        bus error sets the status either way. Its index is returned.
        """
        written = list(written)
        for instruction in program[failing:failing + 1 + skip]:
            for slot in slots_written(instruction):
                written[slot] = True
        for index in range(failing + 1 + skip, len(program)):
            instruction = program[index]
            if hazard(program[failing], instruction):
                return None
            reason = illegal_reason(instruction, descriptor, written)
            if reason:
                outcome.executed.append((index, str(instruction), "illegal: " + reason
                                         + ", after the bus error"))
                return index
            if instruction.opcode in VISIBLE:
                raise AmbiguousTest(f"bus error races instruction {instruction}")
            for slot in slots_written(instruction):
                written[slot] = True
        return None
