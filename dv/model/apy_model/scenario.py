"""Test builder: drives the block model and records the testbench's vectors."""

import os
from dataclasses import dataclass

import numpy as np

from . import arith
from .block import (CONTEXT, CONTROL, CONTROL_ABORT, CQ_BASE_HI, CQ_BASE_LO, CQ_HEAD,
                    CQ_TAIL, REG_CONFIG, REG_CORE_STATE, REG_ID, REG_RELEASE, REG_STATUS,
                    RING_ABORTING, RING_ENABLED, RING_IDLE, SIZE, SQ_BASE_HI, SQ_BASE_LO,
                    SQ_HEAD, SQ_TAIL, STATUS, STATUS_RELEASE_BUSY, STATUS_RESET_SWEEP_BUSY, Block,
                    ring_register)
from .isa import (OP_BASEMUL, OP_HLOAD, OP_HSTORE, OP_INTT, OP_KEYLOAD,
                  OP_KEYSTORE, OP_KLOAD, OP_KSTORE, OP_NTT, OP_PADD, OP_PMUL,
                  OP_PSUB, Descriptor, program_bytes, words_to_bytes)
from .memory import AmbiguousTest

DEFAULT_BASE = 0x1000_0000
SWEEP_TIMEOUT = 2000

# Testbench registers, above the block's 4 KiB map. They steer the host
# memory model and the testbench's own checks and never reach the block.
TB_PROFILE = 0x10000
TB_HOLD = 0x10004
TB_PORT = 0x10008
TB_PAIR_ADDRESS = 0x1000C
TB_PAIR_DATA = 0x10010
TB_RELEASE = 0x10014
TB_WATCH_LOW_LO = 0x10020
TB_WATCH_LOW_HI = 0x10024
TB_WATCH_HIGH_LO = 0x10028
TB_WATCH_HIGH_HI = 0x1002C
TB_WATCH_ADD = 0x10030
TB_WATCH_ARM = 0x10034
TB_PARK = 0x10038
TB_UNPARK = 0x1003C
TB_DELAY = 0x10040
TB_MEET = 0x10044
TB_PARK_ON = 1 << 8
TB_DELAY_ON = 1 << 31
TB_MEET_SEEN = 1 << 31
TB_PORT_FROZEN = 1 << 0
TB_HOLD_READS = 1 << 24
TB_HOLD_WRITES = 1 << 25
TB_PAIR_ARMED = 1 << 31
TB_WATCH_ARMED = 1 << 8
# Word placed after the last instruction of a program, to catch a fetch
# that runs past the program length.
PAD_INSTRUCTION = 0xFF


@dataclass
class Job:
    descriptor: Descriptor
    n: int
    q: int
    psi: int
    program: list

    @property
    def buffers(self):
        return self.descriptor.buffers


def estimate_cycles(descriptor, program, lanes):
    """Rough job length in cycles, only for time-outs and the watchdog."""
    n = 1 << descriptor.log2n
    total = 1500
    for instruction in program:
        op = instruction.opcode
        if op in (OP_NTT, OP_INTT):
            total += (descriptor.layers + 1) * (n // (2 * lanes) + 40)
        elif op in (OP_PMUL, OP_PADD, OP_PSUB):
            total += n // lanes + 40
        elif op == OP_BASEMUL:
            total += 3 * n // lanes + 80
        elif op in (OP_HLOAD, OP_HSTORE, OP_KLOAD, OP_KSTORE):
            total += n // 2 + 400
        elif op in (OP_KEYLOAD, OP_KEYSTORE):
            total += n // 4 + 400
    return total


class Scenario:
    block_type = Block

    def __init__(self, name, seed, cores=1, lanes=2, base=DEFAULT_BASE):
        self.name = name
        self.seed = seed
        self.cores = cores
        self.lanes = lanes
        self.rng = np.random.default_rng(seed)
        self.block = self.block_type(cores=cores, lanes=lanes)
        self.memory = self.block.hostmem
        self.commands = []
        self.notes = []
        self.next_free = base
        self.submitted = [0] * 8
        self.queue_base = [None] * 8
        self.queue_size = [0] * 8
        self.pending_cycles = [0] * 8
        self.budget = 10000
        self.next_tag = int(self.rng.integers(1, 1 << 24)) << 8
        self.comment(f"test {name}, seed {seed}, cores {cores}, lanes {lanes}")
        self.check_identity()
        self.wait_reset_sweep()

    # Script commands

    def comment(self, text):
        self.commands.append(f"# {text}")

    def write(self, address, data):
        self.commands.append(f"W {address:03x} {data & 0xFFFFFFFF:08x}")
        self.budget += 200
        self.block.write(address, data)

    def read(self, address, mask=0xFFFFFFFF, expect=None):
        if expect is None and self.block.unknown_bits(address) & mask:
            raise AmbiguousTest(f"register {address:#x} depends on jobs that may not have "
                                "been fetched")
        value = self.block.read(address) & mask if expect is None else expect
        self.commands.append(f"R {address:03x} {value:08x} {mask:08x}")
        self.budget += 200
        return value

    def poll(self, address, expect, mask, timeout):
        self.commands.append(f"P {address:03x} {expect & mask:08x} {mask:08x} {timeout}")
        self.budget += timeout

    def idle(self, cycles):
        self.commands.append(f"D {cycles}")
        self.budget += cycles

    def wait_irq(self, timeout=None):
        timeout = timeout or self._timeout_all()
        self.commands.append(f"I {timeout}")
        self.budget += timeout
        self.block.settle()
        if not self.block.irq_status & self.block.irq_enable:
            raise ValueError("waiting for an interrupt that the model never raises")

    def reset(self, identity=True):
        """Reset the block; without identity the next access is the test's own."""
        self.comment("reset")
        self.commands.append("X")
        self.budget += 200
        self.block.reset()
        self.submitted = [0] * 8
        self.pending_cycles = [0] * 8
        if identity:
            self.check_identity()

    def check_identity(self):
        self.read(REG_ID)
        self.read(REG_CONFIG)

    def wait_reset_sweep(self):
        self.poll(REG_STATUS, 0, STATUS_RESET_SWEEP_BUSY, SWEEP_TIMEOUT)
        self.block.settle()

    def wait_release(self):
        self.poll(REG_STATUS, 0, STATUS_RELEASE_BUSY, SWEEP_TIMEOUT)
        self.block.settle()

    # Host memory

    def allocate(self, size, align=4096, skew=0):
        address = -(-self.next_free // align) * align + skew
        self.next_free = address + size
        return address

    def place_words(self, address, words):
        self.memory.place(address, words_to_bytes(words))

    def place_bytes(self, address, data):
        self.memory.place(address, data)

    def error_range(self, low, high, response=2):
        self.memory.add_error(low, high, response)

    def residues(self, n, q, pattern="random", rng=None):
        rng = rng or self.rng
        if pattern == "random":
            return rng.integers(0, q, n, dtype=np.uint64)
        if pattern == "zero":
            return np.zeros(n, dtype=np.uint64)
        if pattern == "max":
            return np.full(n, q - 1, dtype=np.uint64)
        if pattern == "extremes":
            return rng.choice(np.array([0, 1, q - 2, q - 1], dtype=np.uint64), n)
        raise ValueError(pattern)

    def random_words(self, count):
        return self.rng.integers(0, 1 << 32, count, dtype=np.uint64)

    # Jobs

    def prime(self, two_adicity, min_bits=12, max_bits=31):
        return arith.ntt_prime(self.rng, two_adicity, min_bits, max_bits)

    def job(self, log2n, program, q=None, layers=None, psi=None, scale=None, tag=None,
            buffers=None, buffer_bytes=None, buffer_skew=0, seed_addr=None, prog_addr=None,
            scale_r_power=2, rng=None, **fields):
        """Build a job: seeds and program go into host memory, buffers are allocated.

        The default f is 2^-L * R^2, which leaves INTT of a PMUL or BASEMUL
        result without Montgomery factor. Seed values are drawn from rng when
        given, so that two tests can share every public field and differ in
        their seeds.
        """
        n = 1 << log2n
        layers = log2n if layers is None else layers
        q = self.prime(layers + 1) if q is None else q
        order = 1 << (layers + 1)
        rng = rng or self.rng
        if psi is None and q >= 5 and q % 2 and (q - 1) % order == 0:
            psi = arith.root_of_unity(q, order, rng)
        filler = rng.integers(0, q, 128, dtype=np.uint64)
        if psi is None:
            table_a, table_b = filler[:64], filler[64:]
        else:
            table_a, table_b = arith.make_seeds(q, psi, layers, filler)
        if scale is None:
            scale = arith.scale_for_inverse(q, layers, scale_r_power) if q % 2 else 0

        if seed_addr is None:
            seed_addr = self.allocate(512, align=32)
            self.place_words(seed_addr, np.concatenate([table_a, table_b]))
        image = program_bytes(program, PAD_INSTRUCTION)
        if prog_addr is None:
            prog_addr = self.allocate(len(image), align=32)
        self.place_bytes(prog_addr, image)

        if buffers is None:
            size = buffer_bytes or 16 * n
            buffers = [self.allocate(size, skew=buffer_skew) for _ in range(3)]
        if tag is None:
            tag = self.next_tag
            self.next_tag += 1
        descriptor = Descriptor(job_tag=tag, log2n=log2n, layers=layers,
                                prog_len=len(program), prog_addr=prog_addr, q=q,
                                qinv=arith.q_negated_inverse(q) if q % 2 else 0,
                                scale=scale, seed_addr=seed_addr, buffers=list(buffers))
        for name, value in fields.items():
            setattr(descriptor, name, value)
        return Job(descriptor, n, q, psi, list(program))

    # Rings

    def setup_ring(self, ring, context, size=4, sq_base=None, cq_base=None, enable=True):
        if sq_base is None:
            sq_base = self.allocate(64 << size, align=4096)
        if cq_base is None:
            cq_base = self.allocate(32 << size, align=4096)
        self.comment(f"ring {ring}: context {context}, {1 << size} entries")
        self.write(ring_register(ring, SQ_BASE_LO), sq_base & 0xFFFFFFFF)
        self.write(ring_register(ring, SQ_BASE_HI), sq_base >> 32)
        self.write(ring_register(ring, CQ_BASE_LO), cq_base & 0xFFFFFFFF)
        self.write(ring_register(ring, CQ_BASE_HI), cq_base >> 32)
        self.write(ring_register(ring, SIZE), size)
        self.write(ring_register(ring, CONTEXT), context)
        self.queue_base[ring] = sq_base
        self.queue_size[ring] = size
        if enable:
            self.enable_ring(ring)

    def enable_ring(self, ring):
        self.write(ring_register(ring, CONTROL), 1)
        self.read(ring_register(ring, STATUS), 0x1F)
        self.submitted[ring] = 0

    def disable_ring(self, ring):
        self.write(ring_register(ring, CONTROL), 0)
        self.poll(ring_register(ring, STATUS), RING_IDLE, RING_ENABLED | RING_IDLE,
                  self._timeout(ring))
        self.block.settle()

    def submit(self, ring, jobs, fate=None, partial=False, maybe=False, past_error=0,
               error_first=False, cut_short=0):
        """Queue jobs and ring the doorbell.

        With fate "abort" or "reset" the jobs must still be running when the
        scenario aborts the ring or resets the block, so they are expected to
        write nothing to host memory but an ABORTED completion, or nothing.
        With partial as well, their host writes are expected as optional
        beats, each written whole with the model's data or not at all.

        With maybe, the ring is stopped (disabled or aborted) or the block
        reset so soon that each job may or may not be fetched first, and with
        fate "reset" may or may not end first. Their host writes and
        completions are optional, and the ring's SQ_HEAD and CQ_TAIL can only
        be waited for through wait_idle until it is enabled again.

        With past_error, that many KLOADs after an HLOAD that meets a bus
        error are known to issue before the error comes back, and their
        faults count. With error_first, the error response of a job's failing
        transfer is known to come back before any later instruction of the
        job can issue (for example because they wait for a long KLOAD ahead
        of the failing one). None of them runs, and the testbench fails a
        burst to one of their host ranges issued after that response. With
        cut_short, that many host transfers after the failing one are known
        to be issuing their bursts when its error response comes back. Their
        host writes are expected as optional beats, and the testbench keeps
        their host ranges and those of later instructions quiet as with
        error_first.
        """
        if self.block.rings[ring].uncertain:
            raise AmbiguousTest(f"ring {ring} takes no jobs until it is enabled again")
        entries = 1 << self.queue_size[ring]
        for job in jobs:
            entry = self.submitted[ring] % entries
            self.place_bytes(self.queue_base[ring] + 64 * entry, job.descriptor.encode())
            self.submitted[ring] += 1
            self.pending_cycles[ring] += estimate_cycles(job.descriptor, job.program, self.lanes)
            self.comment(f"ring {ring} entry {entry}: job {job.descriptor.job_tag:#x}, "
                         f"N {job.n}, L {job.descriptor.layers}, q {job.q}")
        self.block.fate[ring] = fate
        self.block.partial[ring] = partial
        self.block.maybe[ring] = maybe
        self.block.past_error[ring] = past_error
        self.block.error_first[ring] = error_first
        self.block.cut_short[ring] = cut_short
        self.write(ring_register(ring, SQ_TAIL), self.submitted[ring] & 0xFFFF)
        self.block.fate[ring] = None
        self.block.partial[ring] = False
        self.block.maybe[ring] = False
        self.block.past_error[ring] = 0
        self.block.error_first[ring] = False
        self.block.cut_short[ring] = 0

    def consume(self, ring, count):
        self.write(ring_register(ring, CQ_HEAD), count & 0xFFFF)

    def wait(self, ring, check_status=True):
        """Wait until the ring's completions stop, then check its pointers."""
        timeout = self._timeout(ring)
        self.block.settle()
        if self.block.rings[ring].uncertain:
            raise AmbiguousTest(f"ring {ring} has jobs that may not have been fetched")
        tail = self.block.read(ring_register(ring, CQ_TAIL))
        self.poll(ring_register(ring, CQ_TAIL), tail, 0xFFFF, timeout)
        self.block.waited_for(ring)
        self.pending_cycles[ring] = 0
        if check_status:
            self.read(ring_register(ring, SQ_TAIL), 0xFFFF)
            self.read(ring_register(ring, SQ_HEAD), 0xFFFF)
            self.poll(ring_register(ring, STATUS), self.block.read(ring_register(ring, STATUS)),
                      0x1F, 1000)

    def wait_idle(self, ring):
        """Wait until a stopped ring is disabled and idle, whatever it fetched."""
        self.block.settle()
        if self.block.rings[ring].enabled:
            raise AmbiguousTest(f"ring {ring} is still enabled")
        self.poll(ring_register(ring, STATUS), RING_IDLE,
                  RING_ENABLED | RING_IDLE | RING_ABORTING, self._timeout(ring))
        self.block.waited_for(ring)
        self.pending_cycles[ring] = 0
        self.read(ring_register(ring, SQ_TAIL), 0xFFFF)

    def release(self, context):
        self.write(REG_RELEASE, context)

    def hold(self, ring):
        """The script has seen a fetched job of the ring that has not completed."""
        self.block.rings[ring].held = True

    def abort(self, ring, control=CONTROL_ABORT):
        self.comment(f"abort ring {ring}")
        self.write(ring_register(ring, CONTROL), control)

    def poll_core(self, core, expect, mask, timeout=None):
        """Wait for a CORE_STATE value that the untimed model cannot give."""
        self.poll(REG_CORE_STATE + 4 * core, expect, mask, timeout or self._timeout_all())

    # Testbench controls

    def tb_write(self, address, data):
        self.commands.append(f"W {address:05x} {data & 0xFFFFFFFF:08x}")

    def memory_profile(self, profile):
        """Traffic profile of the host memory model from here on."""
        self.tb_write(TB_PROFILE, profile)

    def hold_port(self, total=16, reads=0, writes=0, hold_reads=False, hold_writes=False,
                  timeout=20000, wait=True):
        """Hold bursts until enough are outstanding, then freeze the port.

        The first reads read bursts and writes write bursts outstanding are
        held, and with hold_reads or hold_writes every burst of that kind,
        until total bursts are outstanding. Frozen, the host memory starts
        no read beat or write response and takes no AW, W or AR, so the
        bursts stay outstanding until release_port. The testbench logs
        them, and every register write made while the port is frozen logs
        them again. Without wait, the script goes on at once and calls
        wait_frozen later, for bursts that its own next accesses start.
        """
        self.comment(f"hold the manager port until {total} bursts are outstanding "
                     f"(at least {reads} reads, {writes} writes)")
        self.tb_write(TB_HOLD, total | reads << 8 | writes << 16
                      | (TB_HOLD_READS if hold_reads else 0)
                      | (TB_HOLD_WRITES if hold_writes else 0))
        if wait:
            self.wait_frozen(timeout)

    def wait_frozen(self, timeout=20000):
        self.commands.append(f"P {TB_PORT:05x} {TB_PORT_FROZEN:08x} {TB_PORT_FROZEN:08x} {timeout}")
        self.commands.append(f"R {TB_PORT:05x} {TB_PORT_FROZEN:08x} {TB_PORT_FROZEN:08x}")
        self.budget += timeout

    def release_port(self, spread=0):
        """Unfreeze the port; held responses come back within spread cycles, in random order."""
        self.comment("release the manager port")
        self.tb_write(TB_RELEASE, spread)

    def watch(self, ring):
        """Tell the testbench every host beat of the ring's jobs that are being cut short."""
        for job in self.block.in_flight:
            if job.ring != ring or not job.fate:
                continue
            beats = sorted(job.accesses.reads | job.accesses.writes)
            ranges = []
            for beat in beats:
                if ranges and ranges[-1][1] + 1 == beat:
                    ranges[-1][1] = beat + 31
                else:
                    ranges.append([beat, beat + 31])
            self.comment(f"ring {ring}: {len(ranges)} host ranges of the job cut short")
            for low, high in ranges:
                self.tb_write(TB_WATCH_LOW_LO, low)
                self.tb_write(TB_WATCH_LOW_HI, low >> 32)
                self.tb_write(TB_WATCH_HIGH_LO, high)
                self.tb_write(TB_WATCH_HIGH_HI, high >> 32)
                self.tb_write(TB_WATCH_ADD, ring)

    def park_completions(self, ring, on=True):
        """Completion writes of the ring get their response only through unpark_completion."""
        self.comment(f"ring {ring}: completion responses {'parked' if on else 'answered'}")
        self.tb_write(TB_PARK, ring | (TB_PARK_ON if on else 0))
        self.block.park(ring, on)

    def unpark_completion(self, ring):
        """Let the response of the oldest parked completion of the ring go, OKAY."""
        state = self.block.rings[ring]
        slot = state.cq_tail % state.entries()
        self.tb_write(TB_UNPARK, ring | slot << 16)
        self.block.unpark(ring)

    def wait_entry(self, ring, count, timeout=None):
        """Host software polls completion entry count until its phase bit turns new."""
        state = self.block.rings[ring]
        if (self.block.written(ring) - count) & 0xFFFF == 0 or \
                (self.block.written(ring) - count) & 0xFFFF >= 0x8000:
            raise ValueError(f"ring {ring} never writes completion {count}")
        timeout = timeout or self._timeout(ring)
        phase = 1 if ((count >> state.size) & 1) == 0 else 0
        address = state.cq_base + 32 * (count % state.entries()) + 4
        self.commands.append(f"M {address:016x} {phase << 31:08x} {1 << 31:08x} {timeout}")
        self.budget += timeout

    def delay_range(self, low, high, cycles):
        """Bursts touching low to high are answered exactly cycles after their AR or last beat.

        The first range added that a burst touches sets its latency.
        """
        self.tb_write(TB_WATCH_LOW_LO, low)
        self.tb_write(TB_WATCH_LOW_HI, low >> 32)
        self.tb_write(TB_WATCH_HIGH_LO, high)
        self.tb_write(TB_WATCH_HIGH_HI, high >> 32)
        self.tb_write(TB_DELAY, TB_DELAY_ON | cycles)

    def clear_delays(self):
        self.tb_write(TB_DELAY, 0)

    def clear_meetings(self):
        """Forget the key faults and DMA faults seen meeting at a sequencer so far."""
        self.tb_write(TB_MEET, 0)

    def expect_meeting(self):
        """A key fault and a DMA fault have reached one sequencer in one cycle since the clear."""
        self.commands.append(f"R {TB_MEET:05x} {TB_MEET_SEEN:08x} {TB_MEET_SEEN:08x}")

    def arm_watch(self, ring):
        """From here on the ring's watched job may not start a burst or store a byte.

        Its remaining write beats must carry no strobe, and the ring's next
        completion may not be written while one of its bursts is outstanding.
        """
        self.tb_write(TB_WATCH_ARM, TB_WATCH_ARMED | ring)

    def write_with_read(self, address, data, read_address, mask=0xFFFFFFFF):
        """A register write and a read of another register, started in the same cycle."""
        if address & 0xFFC == read_address & 0xFFC:
            raise ValueError("a write and a read of one register together have no fixed outcome")
        value = self.block.read(read_address) & mask
        self.tb_write(TB_PAIR_ADDRESS, TB_PAIR_ARMED | read_address)
        self.write(address, data)
        self.commands.append(f"R {TB_PAIR_DATA:05x} {value:08x} {mask:08x}")
        return value

    def _timeout(self, ring):
        shared = sum(self.pending_cycles) // self.cores
        return 4 * max(self.pending_cycles[ring], shared) + 20000

    def _timeout_all(self):
        return 4 * sum(self.pending_cycles) // self.cores + 20000

    # Output

    def max_cycles(self):
        return self.budget + 20000

    def write_vectors(self, folder):
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "mem_init.hex"), "w") as out:
            for address in sorted(self.memory.initial):
                data = int.from_bytes(self.memory.initial[address], "little")
                out.write(f"{address:016x} {data:064x}\n")
        with open(os.path.join(folder, "regs.txt"), "w") as out:
            out.write("\n".join(self.commands) + "\n")
        with open(os.path.join(folder, "expect_writes.txt"), "w") as out:
            for address, data, mask in self.memory.writes:
                out.write(f"{address:016x} {int.from_bytes(data, 'little'):064x} "
                          f"{int.from_bytes(mask, 'little'):064x}\n")
        with open(os.path.join(folder, "optional_writes.txt"), "w") as out:
            for address, data, mask in self.memory.optional_writes:
                out.write(f"{address:016x} {int.from_bytes(data, 'little'):064x} "
                          f"{int.from_bytes(mask, 'little'):064x}\n")
        with open(os.path.join(folder, "errors.txt"), "w") as out:
            for low, high, response in self.memory.errors:
                out.write(f"{low:016x} {high:016x} {response}\n")
        with open(os.path.join(folder, "quiet.txt"), "w") as out:
            for failing_low, failing_high, low, high in self.block.quiet:
                out.write(f"{failing_low:016x} {failing_high:016x} {low:016x} {high:016x}\n")
        with open(os.path.join(folder, "meta.txt"), "w") as out:
            out.write(f"cores {self.cores}\nlanes {self.lanes}\n"
                      f"max_cycles {self.max_cycles()}\nseed {self.seed}\n")
        with open(os.path.join(folder, "model_log.txt"), "w") as out:
            out.write("\n".join(self.notes + self.block.log) + "\n")

    def summary(self):
        jobs = len(self.block.completions)
        return (f"{self.name}: {jobs} jobs, {len(self.memory.writes)} write beats, "
                f"max_cycles {self.max_cycles()}")

