"""Register file, rings, dispatch and key-memory release of the whole block.

Jobs take no time here: a job runs to its end as soon as it can be fetched.
Register reads therefore give the value the block settles at, and the
scenario only reads registers once the hardware has settled too. A ring can
be given a fate for the jobs fetched next: "abort" jobs are still running when
the ring is aborted, "reset" jobs are still running when the block is reset.
Such jobs write no host memory, unless the ring is also marked partial: their
writes are then optional, because any prefix of them may have happened.

Jobs that the model fetches while a ring is marked maybe may not have been
fetched by the block when the ring stops or the block resets. All their host
writes, completions included, are optional, and the ring's SQ_HEAD, CQ_TAIL
and completion interrupt bit are unknown until it is enabled again.
"""

from dataclasses import dataclass, field

from .core import Core
from .isa import (STATUS_ABORTED, STATUS_DESC_ERROR, STATUS_OK, Completion, Descriptor)
from .memory import Accesses, AmbiguousTest, HostMemory, KeyMemory

RINGS = 8
ID_VALUE = 0x41504E54
VERSION = 0x10

# Global registers
REG_ID = 0x000
REG_CONFIG = 0x004
REG_STATUS = 0x008
REG_ERROR = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_RELEASE = 0x018
REG_CORE_STATE = 0x300
RING_BASE = 0x100
RING_STRIDE = 0x40

# Ring registers, offset from the ring base
SQ_BASE_LO = 0x00
SQ_BASE_HI = 0x04
CQ_BASE_LO = 0x08
CQ_BASE_HI = 0x0C
SIZE = 0x10
CONTEXT = 0x14
CONTROL = 0x18
STATUS = 0x1C
SQ_TAIL = 0x20
SQ_HEAD = 0x24
CQ_TAIL = 0x28
CQ_HEAD = 0x2C
CONFIG_REGISTERS = (SQ_BASE_LO, SQ_BASE_HI, CQ_BASE_LO, CQ_BASE_HI, SIZE, CONTEXT)

# Ring status bits
RING_ENABLED = 1 << 0
RING_IDLE = 1 << 1
RING_ERROR = 1 << 2
RING_CONFIG_ERROR = 1 << 3
RING_ABORTING = 1 << 4

CONTROL_ENABLE = 1 << 0
CONTROL_ABORT = 1 << 1

STATUS_RESET_SWEEP_BUSY = 1 << 0
STATUS_RELEASE_BUSY = 1 << 1
ERROR_RELEASE_REFUSED = 1 << 0

POINTER_MASK = 0xFFFF


def ring_register(ring, offset):
    return RING_BASE + RING_STRIDE * ring + offset


@dataclass
class Ring:
    sq_base: int = 0
    cq_base: int = 0
    size: int = 0
    context: int = 0
    enabled: bool = False
    error: bool = False
    config_error: bool = False
    sq_tail: int = 0
    sq_head: int = 0
    cq_tail: int = 0
    cq_head: int = 0
    # A fetched job that the scenario knows is still running
    held: bool = False
    # Jobs that may or may not have been fetched, so the pointers are unknown
    uncertain: bool = False
    # Completion writes whose responses the testbench parks, and how many
    # records are written but wait for their response (CQ_TAIL stays behind)
    parked: bool = False
    cq_waiting: int = 0

    def entries(self):
        return 1 << self.size

    def idle(self):
        # Jobs finish at once in this model unless the scenario holds them.
        return not self.held and self.cq_waiting == 0

    def can_fetch(self):
        # CQ_HEAD may pass CQ_TAIL, so the reservation is counted from CQ_HEAD alone
        if not self.enabled or self.error or self.sq_tail == self.sq_head:
            return False
        return (self.sq_head - self.cq_head) & POINTER_MASK < self.entries()


@dataclass
class JobRecord:
    ring: int
    valid: bool
    key_ranges: list = field(default_factory=list)
    key_lines: dict = field(default_factory=dict)
    context: int = 0
    accesses: Accesses = field(default_factory=Accesses)
    signature: tuple = None
    fate: str = None


class Block:
    # Encodings of the descriptor and completion record
    descriptor_type = Descriptor
    completion_type = Completion

    def __init__(self, cores=1, lanes=2):
        self.cores = cores
        self.lanes = lanes
        self.hostmem = HostMemory()
        self.keymem = KeyMemory()
        self.core = Core(self.hostmem, self.keymem)
        self.log = []
        self.completions = []
        # Host ranges kept quiet after an error response, for the testbench
        self.quiet = []
        self.reset()

    # Reset

    def reset(self):
        self.rings = [Ring() for _ in range(RINGS)]
        self.error = 0
        self.irq_status = 0
        self.irq_unknown = 0
        self.irq_enable = 0
        self.release_context = 0
        self.reset_sweep = True
        self.release_sweep = False
        self.round_robin = 0
        self.in_flight = []
        self.fate = [None] * RINGS
        self.partial = [False] * RINGS
        self.maybe = [False] * RINGS
        self.past_error = [0] * RINGS
        self.error_first = [False] * RINGS
        self.cut_short = [0] * RINGS
        self.keymem.reset()
        self.hostmem.reset()

    def settle(self):
        """Called where the testbench waits: every sweep has ended by then."""
        self.reset_sweep = False
        self.release_sweep = False
        self.advance()

    def park(self, ring_index, on):
        """Completion responses of the ring wait from now on until let go one by one."""
        ring = self.rings[ring_index]
        if not on and ring.cq_waiting:
            raise AmbiguousTest(f"ring {ring_index} still has parked completion responses")
        ring.parked = on

    def unpark(self, ring_index):
        """The response of the ring's oldest waiting record arrives, OKAY."""
        ring = self.rings[ring_index]
        if not ring.cq_waiting:
            raise ValueError(f"ring {ring_index} has no parked completion response")
        ring.cq_waiting -= 1
        ring.cq_tail = (ring.cq_tail + 1) & POINTER_MASK
        self.irq_status |= 1 << ring_index
        self.irq_unknown &= ~(1 << ring_index)
        self.advance()

    def written(self, ring_index):
        """Completion records written so far, their responses arrived or not."""
        ring = self.rings[ring_index]
        return (ring.cq_tail + ring.cq_waiting) & POINTER_MASK

    def waited_for(self, ring):
        """The testbench saw every completion of this ring."""
        self.in_flight = [job for job in self.in_flight if job.ring != ring]
        self.rings[ring].held = False

    # Registers

    def unknown_bits(self, address):
        """Bits of a register that jobs which may not have been fetched leave open."""
        address &= 0xFFC
        if address == REG_IRQ_STATUS:
            return self.irq_unknown
        if RING_BASE <= address < RING_BASE + RING_STRIDE * RINGS:
            ring = self.rings[(address - RING_BASE) // RING_STRIDE]
            if ring.uncertain and (address - RING_BASE) % RING_STRIDE in (SQ_HEAD, CQ_TAIL):
                return POINTER_MASK
        return 0

    def read(self, address):
        address &= 0xFFC
        if address == REG_ID:
            return ID_VALUE
        if address == REG_CONFIG:
            return self.cores | self.lanes << 8 | RINGS << 16 | VERSION << 24
        if address == REG_STATUS:
            return (STATUS_RESET_SWEEP_BUSY if self.reset_sweep else 0) | \
                (STATUS_RELEASE_BUSY if self.release_sweep else 0)
        if address == REG_ERROR:
            return self.error
        if address == REG_IRQ_STATUS:
            return self.irq_status
        if address == REG_IRQ_ENABLE:
            return self.irq_enable
        if address == REG_RELEASE:
            return self.release_context
        if REG_CORE_STATE <= address < REG_CORE_STATE + 4 * self.cores:
            return 0
        if RING_BASE <= address < RING_BASE + RING_STRIDE * RINGS:
            ring = self.rings[(address - RING_BASE) // RING_STRIDE]
            return self._read_ring(ring, (address - RING_BASE) % RING_STRIDE)
        return 0

    def _read_ring(self, ring, offset):
        values = {
            SQ_BASE_LO: ring.sq_base & 0xFFFFFFC0,
            SQ_BASE_HI: ring.sq_base >> 32,
            CQ_BASE_LO: ring.cq_base & 0xFFFFFFE0,
            CQ_BASE_HI: ring.cq_base >> 32,
            SIZE: ring.size,
            CONTEXT: ring.context,
            CONTROL: int(ring.enabled),
            STATUS: (RING_ENABLED if ring.enabled else 0) | (RING_IDLE if ring.idle() else 0)
            | (RING_ERROR if ring.error else 0) | (RING_CONFIG_ERROR if ring.config_error else 0),
            SQ_TAIL: ring.sq_tail,
            SQ_HEAD: ring.sq_head,
            CQ_TAIL: ring.cq_tail,
            CQ_HEAD: ring.cq_head,
        }
        return values.get(offset, 0)

    def write(self, address, data):
        address &= 0xFFC
        data &= 0xFFFFFFFF
        if address == REG_ERROR:
            self.error &= ~data
        elif address == REG_IRQ_STATUS:
            self.irq_status &= ~data
            self.irq_unknown &= ~data
        elif address == REG_IRQ_ENABLE:
            self.irq_enable = data & 0xFFFF
        elif address == REG_RELEASE:
            self._release(data & 0xFF)
        elif RING_BASE <= address < RING_BASE + RING_STRIDE * RINGS:
            self._write_ring((address - RING_BASE) // RING_STRIDE,
                             (address - RING_BASE) % RING_STRIDE, data)
        self.advance()

    def _write_ring(self, ring_index, offset, data):
        ring = self.rings[ring_index]
        if offset in CONFIG_REGISTERS:
            if ring.enabled or not ring.idle():
                ring.config_error = True
                return
            if offset == SQ_BASE_LO:
                ring.sq_base = (ring.sq_base & ~0xFFFFFFFF) | (data & 0xFFFFFFC0)
            elif offset == SQ_BASE_HI:
                ring.sq_base = (ring.sq_base & 0xFFFFFFFF) | data << 32
            elif offset == CQ_BASE_LO:
                ring.cq_base = (ring.cq_base & ~0xFFFFFFFF) | (data & 0xFFFFFFE0)
            elif offset == CQ_BASE_HI:
                ring.cq_base = (ring.cq_base & 0xFFFFFFFF) | data << 32
            elif offset == SIZE:
                ring.size = data & 0xF
            elif offset == CONTEXT:
                ring.context = data & 0xFF
        elif offset == CONTROL:
            if data & CONTROL_ABORT:
                if ring.enabled:
                    self._abort(ring_index)
                elif data & CONTROL_ENABLE:
                    raise AmbiguousTest("ABORT with ENABLE written to a disabled ring")
                return
            if data & CONTROL_ENABLE:
                if ring.enabled:
                    return
                if not ring.idle() or not 1 <= ring.size <= 12 or ring.context == 0:
                    ring.config_error = True
                    return
                ring.enabled = True
                ring.error = False
                ring.uncertain = False
                ring.sq_tail = ring.sq_head = ring.cq_tail = ring.cq_head = 0
            else:
                ring.enabled = False
        elif offset == STATUS:
            if data & RING_CONFIG_ERROR:
                ring.config_error = False
        elif offset == SQ_TAIL:
            ring.sq_tail = data & POINTER_MASK
        elif offset == CQ_HEAD:
            ring.cq_head = data & POINTER_MASK

    def _abort(self, ring_index):
        """Every fetched job of the ring has its fate "abort" or has been waited for."""
        for job in self.in_flight:
            if job.ring == ring_index and job.fate != "abort":
                raise AmbiguousTest("the abort may meet a job that the model ran to its end")
        ring = self.rings[ring_index]
        ring.enabled = False
        ring.held = False
        self.log.append(f"ring {ring_index}: aborted")

    # Release

    def release_refusal(self, context):
        if context == 0:
            return "context 0"
        if any(ring.context == context for ring in self.rings):
            return "bound to a ring"
        if any(ring.held and ring.context == context for ring in self.rings):
            return "a job of the context has not completed"
        if self.reset_sweep:
            return "reset sweep running"
        if self.release_sweep:
            return "release sweep running"
        return None

    def _release(self, context):
        reason = self.release_refusal(context)
        self.log.append(f"release {context}: {reason or 'accepted'}")
        if reason:
            self.error |= ERROR_RELEASE_REFUSED
            return
        for job in self.in_flight:
            if job.context == context:
                raise AmbiguousTest("a release may meet a running job of its own context")
            for line, (_, written) in job.key_lines.items():
                if written and self.keymem.tags[line] == context:
                    raise AmbiguousTest("a release sweep may meet a write to a line it clears")
        self.release_context = context
        self.release_sweep = True
        self.keymem.release(context)

    # Dispatch

    def advance(self):
        if self.reset_sweep:
            return
        while True:
            ready = [r for r in range(RINGS) if self.rings[r].can_fetch()]
            if not ready:
                return
            ring_index = min(ready, key=lambda r: (r - self.round_robin) % RINGS)
            self.round_robin = (ring_index + 1) % RINGS
            self._fetch_and_run(ring_index)

    def _fetch_and_run(self, ring_index):
        ring = self.rings[ring_index]
        fate = self.fate[ring_index]
        maybe = self.maybe[ring_index]
        entry = ring.sq_head % ring.entries()
        address = ring.sq_base + 64 * entry
        if maybe and self.hostmem.error_at(address, 64):
            raise AmbiguousTest("a descriptor that may not be fetched meets an error range")
        if self.hostmem.error_at(address, 64):
            self.log.append(f"ring {ring_index} entry {entry}: descriptor read error")
            self._ring_error(ring_index)
            return
        descriptor = self.descriptor_type.decode(self.hostmem.read(address, 64))
        ring.sq_head = (ring.sq_head + 1) & POINTER_MASK
        reason = descriptor.error()
        if reason:
            if fate:
                raise AmbiguousTest(f"a descriptor error cannot meet an {fate}")
            job = JobRecord(ring_index, valid=False)
            record = self.completion_type(descriptor.job_tag, STATUS_DESC_ERROR, cycles_known=True)
            self.log.append(f"ring {ring_index} job {descriptor.job_tag:#x}: DESC_ERROR ({reason})")
        else:
            accesses = Accesses()
            writes_before = len(self.hostmem.writes)
            partial = (bool(fate) and self.partial[ring_index]) or maybe
            self.hostmem.track(accesses)
            self.hostmem.cut(partial)
            # Only the engine's core takes error_first and cut_short
            extra = {"error_first": True} if self.error_first[ring_index] else {}
            if self.cut_short[ring_index]:
                extra["cut_short"] = self.cut_short[ring_index]
            outcome = self.core.run(descriptor, ring.context, self.past_error[ring_index], **extra)
            quiet = getattr(outcome, "quiet", [])
            self.hostmem.cut(False)
            self.hostmem.track(None)
            if fate and quiet:
                raise AmbiguousTest(f"a bus error known to come first cannot meet an {fate}")
            touched = accesses.reads | accesses.writes
            for _, _, low, high in self.quiet:
                if any(low <= beat <= high for beat in touched):
                    raise AmbiguousTest(f"a job touches {low:#x}, kept quiet after an error")
            self.quiet += quiet
            if fate:
                self._check_fate(fate, outcome, len(self.hostmem.writes) - writes_before,
                                 partial)
            elif maybe and any(is_write for _, _, is_write in outcome.key_ranges):
                raise AmbiguousTest("a job that may not be fetched writes key memory")
            record = self.completion_type(descriptor.job_tag, outcome.status, index=outcome.index,
                                core=0, fault_count=outcome.fault_count,
                                fault_line=outcome.fault_line,
                                fault_line_valid=outcome.fault_line_valid,
                                core_known=self.cores == 1)
            if fate == "abort":
                record.status = STATUS_ABORTED
                record.index_known = False
            job = JobRecord(ring_index, valid=True, key_ranges=outcome.key_ranges,
                            key_lines=outcome.key_lines, context=ring.context,
                            accesses=accesses, fate=fate)
            self.log.append(f"ring {ring_index} job {descriptor.job_tag:#x}: status "
                            f"{record.status} index {outcome.index} faults {outcome.fault_count}"
                            + (f", ended by {fate}" if fate else ""))
            for step in outcome.executed:
                self.log.append(f"    {step[0]:3d} {step[1]} {step[2]}".rstrip())
        # A job ended by reset writes no completion, so it takes no entry.
        job.signature = None if fate == "reset" and not maybe else record.signature()
        self._check_order(job)
        if fate or maybe:
            ring.held = True
        if fate == "reset" and not maybe:
            return
        count = self.written(ring_index)
        record.phase = 1 if ((count >> ring.size) & 1) == 0 else 0
        address = ring.cq_base + 32 * (count % ring.entries())
        self.hostmem.cut(maybe)
        failed = self.hostmem.write(address, record.encode(), record.mask(), error_allowed=True)
        self.hostmem.cut(False)
        self.completions.append((ring_index, record))
        if ring.parked:
            if failed or maybe:
                raise AmbiguousTest("a parked completion response meets an error or an "
                                    "uncertain fetch")
            ring.cq_waiting += 1
            return
        ring.cq_tail = (ring.cq_tail + 1) & POINTER_MASK
        if maybe:
            ring.uncertain = True
            if not self.irq_status >> ring_index & 1:
                self.irq_unknown |= 1 << ring_index
            self.irq_status |= 1 << ring_index
            return
        if failed:
            index = (ring.cq_tail - 1) & POINTER_MASK
            self.log.append(f"ring {ring_index} completion {index}: write error")
            self._ring_error(ring_index)
        else:
            self.irq_status |= 1 << ring_index
            self.irq_unknown &= ~(1 << ring_index)

    @staticmethod
    def _check_fate(fate, outcome, host_writes, partial=False):
        """A job cut short must show the same outside effects at every cut point.

        With partial, its host writes are optional beats, and an aborted job
        may read key lines of its own context, which leaves no trace.
        """
        if outcome.status != STATUS_OK:
            raise AmbiguousTest(f"a job ended by {fate} must otherwise run to its end")
        if host_writes:
            raise AmbiguousTest(f"a job ended by {fate} writes host memory")
        if fate == "abort" and outcome.key_ranges:
            if not partial or outcome.fault_count or any(
                    is_write for _, _, is_write in outcome.key_ranges):
                raise AmbiguousTest("an aborted job writes key memory or faults")

    @staticmethod
    def _key_race(earlier, later):
        """True when the order of two jobs' accesses to a shared key line shows.

        Jobs of one context race on any line that one of them writes. Jobs of
        two contexts only race when both write a line that was free: a write
        to a line of either owner, or of a third, has one outcome in any
        order, and a read by the context that does not own the line gets
        zeros with a fault either way.
        """
        for line in earlier.key_lines.keys() & later.key_lines.keys():
            tag, earlier_writes = earlier.key_lines[line]
            later_writes = later.key_lines[line][1]
            if earlier.context == later.context:
                if earlier_writes or later_writes:
                    return True
            elif earlier_writes and later_writes and tag == 0:
                return True
        return False

    def _ring_error(self, ring_index):
        self.rings[ring_index].error = True
        self.irq_status |= 1 << (RINGS + ring_index)

    def _check_order(self, job):
        """Refuse tests whose outcome would depend on timing."""
        for other in self.in_flight:
            same_ring = other.ring == job.ring
            if same_ring and (self.cores > 1 or (other.valid and not job.valid)):
                # Either job may take the earlier completion entry.
                if None not in (other.signature, job.signature) and \
                        other.signature != job.signature:
                    raise AmbiguousTest("completions of one ring may land in either order")
            if same_ring and self.cores == 1:
                continue
            if job.fate == other.fate == "reset":
                # Whatever these two leave behind, the reset clears.
                continue
            if self._key_race(other, job):
                raise AmbiguousTest("jobs that may run together share key lines")
            if job.accesses.conflicts(other.accesses):
                raise AmbiguousTest("jobs that may run together share host memory")
        self.in_flight.append(job)
