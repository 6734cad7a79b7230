"""Apiary-Mask register model and test builder, on top of the engine's rings and scenario."""

import os

import numpy as np

from .block import (CONTEXT, REG_CONFIG, REG_ERROR, REG_ID, REG_RELEASE, REG_STATUS, RING_BASE,
                    RING_STRIDE, RINGS, Block)
from .isa import OP_HLOAD, OP_HSTORE, STATUS_BUS_ERROR, STATUS_DESC_ERROR, STATUS_OK, Completion
from .memory import AmbiguousTest
from .msk import MaskedCore, MaskedDescriptor, MaskedOutcome, MaskUnit
from .scenario import (TB_WATCH_HIGH_HI, TB_WATCH_HIGH_LO, TB_WATCH_LOW_HI, TB_WATCH_LOW_LO,
                       Job, Scenario)

MSK_ID_VALUE = 0x41504D4B
VERSION = 0x01
REG_RESEED_INTERVAL = 0x01C
STATUS_KEYED = 1 << 0
STATUS_KEY_WAIT = 1 << 1
STATUS_KEYING = 1 << 2
HIDDEN_CONTEXT = 1

# Testbench registers of the entropy source
TB_ENTROPY_GAP = 0x10048
TB_ENTROPY_LIMIT = 0x1004C
TB_CYCLES_MARK = 0x10050
TB_READ_MARK = 0x10054
TB_ENTROPY_OFFER = 0x10058
TB_READ_SEEN = 1 << 31
UNLIMITED = 0xFFFFFFFF


class MaskedBlock(Block):
    """The engine's rings and dispatch with one masked core and its mask unit.

    Entropy words come from entropy(), one call a word, and are recorded per
    reset in epochs. A keying takes its words when a job first needs the
    keys, which gives the same words as a block that keys at once.
    """

    descriptor_type = MaskedDescriptor

    def __init__(self, cores=1, lanes=2, entropy=None):
        self.source = entropy or np.random.default_rng(0).integers
        self.epochs = []
        # Words of each reset period that jobs not cut by reset have used
        self.confirmed = []
        # Jobs of each reset period that may or may not have started, each of
        # which may take a keying more than the model's run
        self.open_starts = []
        # Flags of each entry of quiet, in the same order
        self.quiet_flags = []
        self.unit = MaskUnit(lanes, self._entropy_word)
        super().__init__(cores=1, lanes=lanes)
        self.core = MaskedCore(self.hostmem, self.unit)
        self.waiting = [False] * RINGS
        self.after_error = [False] * RINGS
        self.completion_type = self._completion
        # Per reset period with masks left to timing: what the keys were when
        # that began, and the jobs since then
        self.windows = {}

    def _entropy_word(self):
        word = int(self.source(0, 1 << 32))
        self.epochs[-1].append(word)
        return word

    def reset(self):
        super().reset()
        self.reset_sweep = False
        self.reseed_interval = 1
        for ring in self.rings:
            ring.context = HIDDEN_CONTEXT
        self.unit.reset()
        self.epochs.append([])
        self.confirmed.append(0)
        self.open_starts.append(0)

    # Registers

    def read(self, address):
        address &= 0xFFC
        if address == REG_ID:
            return MSK_ID_VALUE
        if address == REG_CONFIG:
            return self.lanes | RINGS << 16 | VERSION << 24
        if address == REG_STATUS:
            # Settled: the keying that follows every job has its words
            return STATUS_KEYED
        if address in (REG_ERROR, REG_RELEASE):
            return 0
        if address == REG_RESEED_INTERVAL:
            return self.reseed_interval
        if RING_BASE <= address < RING_BASE + RING_STRIDE * RINGS and \
                (address - RING_BASE) % RING_STRIDE == CONTEXT:
            return 0
        return super().read(address)

    def write(self, address, data):
        if address & 0xFFC == REG_RESEED_INTERVAL:
            self.reseed_interval = data & 0xFF
            if self.unit.free:
                window = self.windows[len(self.epochs) - 1]
                window["interval"] = max(window["interval"], self.reseed_interval, 1)
        super().write(address, data)

    def _write_ring(self, ring_index, offset, data):
        super()._write_ring(ring_index, offset, data)
        self.rings[ring_index].context = HIDDEN_CONTEXT

    def _release(self, context):
        self.log.append(f"release {context}: ignored")

    def _abort(self, ring_index):
        # An invalid descriptor completes DESC_ERROR whether the abort meets it or not
        self.in_flight = [job for job in self.in_flight if job.ring != ring_index or job.valid]
        super()._abort(ring_index)

    # Jobs

    def free_masks(self):
        """Masks from here to the next reset are left to timing."""
        if self.unit.free:
            return
        self.unit.free = True
        self.windows[len(self.epochs) - 1] = {
            "words": self.confirmed[-1],
            "keyed": self.unit.keyed,
            "jobs_on_keys": self.unit.jobs if self.unit.keyed else 0,
            "interval": max(self.reseed_interval, 1),
            "started": 0,
            "failed": 0,
            "fetched": 0,
        }

    def confirmed_words(self, epoch):
        """Words that finished jobs must have used in a reset period, at least.

        With masks left to timing the order of jobs, and so the number of
        keyings, is open. A keying serves at most the largest interval of
        jobs and ends after a job that did not end OK, so the jobs known to
        have started give a lower bound. Aborted jobs may not have started
        and count in neither.
        """
        window = self.windows.get(epoch)
        if window is None:
            return self.confirmed[epoch]
        interval = window["interval"]
        keyed = 1 if window["keyed"] else 0
        carry = max(0, interval - window["jobs_on_keys"]) if keyed else 0
        remaining = max(0, window["started"] - carry)
        keyings = max(-(-remaining // interval), window["failed"] - keyed)
        return window["words"] + keyings * self.unit.words_per_keying()

    def spare_keyings(self, epoch):
        """Keyings beyond the model's order that another order of the jobs may use."""
        window = self.windows.get(epoch)
        open_starts = self.open_starts[epoch]
        return open_starts if window is None else window["fetched"] + 1 + open_starts

    def _completion(self, tag, status, **fields):
        record = Completion(tag, status, **fields)
        last = self.core.last
        if last.index_open:
            record.index_known = False
        if status != STATUS_DESC_ERROR and not last.issued and not last.issue_unknown:
            # Nothing issued, so the count of cycles is zero
            record.cycles_known = True
        return record

    def _fetch_and_run(self, ring_index):
        fate = self.fate[ring_index]
        self.core.fate = fate
        self.core.waiting = self.waiting[ring_index]
        self.core.after_error = self.after_error[ring_index]
        self.core.last = MaskedOutcome()
        self.core.prefetch = set()
        listed = len(self.quiet)
        super()._fetch_and_run(ring_index)
        outcome = self.core.last
        if len(self.quiet) - listed != len(outcome.quiet_flags):
            raise ValueError("quiet ranges and their flags differ in number")
        self.quiet_flags += outcome.quiet_flags
        for entry, flags in outcome.drained_quiet:
            self.quiet.append(entry)
            self.quiet_flags.append(flags)
        if self.unit.free:
            self._count_free_job(outcome, fate, self.maybe[ring_index])
        elif fate != "reset" and not self.maybe[ring_index]:
            self.confirmed[-1] = len(self.epochs[-1])
        if outcome.issue_unknown:
            self.unit.unknown = True
            self.open_starts[-1] += 1
        if not outcome.issued or fate == "reset":
            return
        ended_ok = outcome.status == STATUS_OK and fate != "abort"
        if not ended_ok or self.unit.jobs >= max(self.reseed_interval, 1):
            self.log.append(f"    keys dropped after {self.unit.jobs} jobs"
                            + ("" if ended_ok else ", job not OK"))
            self.unit.drop()

    def _check_fate(self, fate, outcome, host_writes, partial=False):
        """A job that an abort meets while it drains after a bus error ends ABORTED too."""
        if self.core.after_error:
            if fate != "abort" or outcome.status != STATUS_BUS_ERROR or host_writes:
                raise AmbiguousTest("an abort after a bus error meets a job that wrote host "
                                    "memory for sure or did not fail")
            return
        super()._check_fate(fate, outcome, host_writes, partial)

    def _count_free_job(self, outcome, fate, maybe):
        window = self.windows[len(self.epochs) - 1]
        window["fetched"] += 1
        if not outcome.issued or outcome.issue_unknown or fate or maybe:
            return
        window["started"] += 1
        if outcome.status != STATUS_OK:
            window["failed"] += 1

    def _check_order(self, job):
        """Refuse jobs whose order or data the block's timing decides.

        A job's program and seeds are read ahead, while the job before it
        runs. Jobs of two rings queued together start in an order that
        depends on timing, and that order decides which masks each takes
        and, above an interval of 1, when the keys drop.
        """
        job.masks = self.core.last.masks
        if job.valid:
            for other in self.in_flight:
                if not other.valid or other.fate == "reset":
                    continue
                if other.accesses.writes & self.core.prefetch:
                    raise AmbiguousTest("a program or seed that an earlier job may still write")
                if other.ring != job.ring and not self.unit.free and (
                        other.masks or job.masks or self.reseed_interval > 1):
                    raise AmbiguousTest("jobs of two rings may start in either order, which "
                                        "moves the masks")
        self.in_flight.append(job)


def estimate_cycles(descriptor, program, lanes):
    """Rough job length in cycles, only for time-outs and the watchdog."""
    n = 1 << descriptor.log2n
    total = 2000
    for instruction in program:
        if instruction.opcode in (0x01, 0x02):
            total += (descriptor.layers + 1) * (n // (2 * lanes) + 60)
        elif instruction.opcode in (OP_HLOAD, OP_HSTORE):
            total += n + 600
        else:
            total += n // lanes + 80
    return total


class MaskedScenario(Scenario):
    block_type = MaskedBlock

    def __init__(self, name, seed, lanes=2):
        self.entropy_rng = np.random.default_rng([seed, 0x454E54])
        super().__init__(name, seed, cores=1, lanes=lanes)
        self.block.source = self.entropy_rng.integers
        self.commands[0] = f"# test {name}, seed {seed}, lanes {lanes}"
        self.figures = []
        self.throughputs = []
        self.latency_range = None
        self.entropy_limits = {}

    def wait_reset_sweep(self):
        # No sweep: STATUS holds the keying bits instead
        self.block.settle()

    # Rings and registers

    def setup_ring(self, ring, size=4, sq_base=None, cq_base=None, enable=True):
        super().setup_ring(ring, 0, size, sq_base, cq_base, enable)

    def reseed_interval(self, value):
        self.write(REG_RESEED_INTERVAL, value)

    def submit(self, ring, jobs, fate=None, partial=False, maybe=False, waiting=False,
               after_error=False):
        """Queue jobs as the engine's scenario does.

        With waiting, the jobs are aborted before their first issue, while
        they wait for keys or behind the running job (fate must be "abort").
        With after_error, the abort arrives after each job's bus error has
        been answered and before the job has drained, so it ends ABORTED,
        its writes are optional (partial must be set) and the ranges of its
        later instructions stay quiet after the error. Invalid descriptors
        never start, so they may be queued with maybe whatever the keys.
        """
        if after_error and (fate != "abort" or not partial):
            raise ValueError("after_error needs fate abort with partial writes")
        valid = any(job.descriptor.error() is None for job in jobs)
        if maybe and fate != "reset" and valid and not self.block.unit.free:
            raise AmbiguousTest("a job that may not be fetched leaves the keys unknown")
        if waiting and fate != "abort":
            raise ValueError("only an abort meets a job waiting for keys")
        extra = [estimate_cycles(job.descriptor, job.program, self.lanes) for job in jobs]
        if self.latency_range:
            # One burst at a time at the longest read latency
            extra = [cycles + self.latency_range[1] * (8 + sum(
                (1 << job.descriptor.log2n) * 4 * max(1, instruction.shares) // 512
                for instruction in job.program if instruction.opcode in (OP_HLOAD, OP_HSTORE)))
                for cycles, job in zip(extra, jobs)]
        self.block.waiting[ring] = waiting
        self.block.after_error[ring] = after_error
        super().submit(ring, jobs, fate=fate, partial=partial, maybe=maybe)
        self.block.waiting[ring] = False
        self.block.after_error[ring] = False
        self.pending_cycles[ring] += sum(extra)

    # Jobs and data

    def masked_job(self, log2n, program, share_offset=None, buffer_bytes=None, **fields):
        """A job as the engine's scenario builds it, with SHARE_OFFSET.

        Buffers default to 32N bytes with share 1 at 16N, so offsets up to
        12N bytes leave both shares inside.
        """
        n = 1 << log2n
        share_offset = 16 * n if share_offset is None else share_offset
        job = self.job(log2n, program, buffer_bytes=buffer_bytes or 32 * n, **fields)
        engine = job.descriptor
        descriptor = MaskedDescriptor(**{name: getattr(engine, name)
                                         for name in engine.__dataclass_fields__})
        descriptor.share_offset = share_offset
        return Job(descriptor, job.n, job.q, job.psi, job.program)

    def split(self, secret, q, rng=None):
        """Two shares of secret: share 0 uniform mod q."""
        rng = rng or self.rng
        secret = np.asarray(secret, dtype=np.uint64)
        share0 = rng.integers(0, q, secret.size, dtype=np.uint64)
        share1 = (secret + np.uint64(q) - share0) % np.uint64(q)
        return share0, share1

    def place_shares(self, job, buffer, offset, shares):
        """Share 0 at base + offset and share 1, if given, SHARE_OFFSET above it."""
        base = job.buffers[buffer] + offset
        self.place_words(base, shares[0])
        if len(shares) > 1 and shares[1] is not None:
            self.place_words(base + job.descriptor.share_offset, shares[1])

    def place_secret(self, job, buffer, offset, secret, rng=None):
        shares = self.split(secret, job.q, rng)
        self.place_shares(job, buffer, offset, shares)
        return shares

    # Entropy source

    def entropy_variant(self, variant):
        """Draw the entropy words from a generator keyed by the seed and variant.

        Call it before the first job. The source's timing still follows the
        seed alone, so two tests of one seed then differ in their words only.
        """
        if any(self.block.epochs):
            raise ValueError("entropy words were drawn before the variant was set")
        self.entropy_rng = np.random.default_rng([self.seed, 0x454E54, variant])
        self.block.source = self.entropy_rng.integers

    def entropy_gap(self, fixed, spread=0):
        """After each accepted word the source stays idle fixed cycles plus up to spread more."""
        self.tb_write(TB_ENTROPY_GAP, fixed | spread << 16)

    def free_masks(self):
        """Masks from here to the next reset are left to timing, as with rings side by side.

        Every output that depends on such a mask is checked by range and
        share sum, and all else bit for bit.
        """
        self.comment("masks left to timing until the next reset")
        self.block.free_masks()

    def entropy_offer(self, percent):
        """The entropy source offers a word in percent of the cycles where it may, 70 unless set."""
        self.tb_write(TB_ENTROPY_OFFER, percent)

    def limit_entropy(self, words=None):
        """From now on the source offers words only while fewer than words were taken since reset.

        The block may have taken words ahead, so a limit set in mid-test
        can only hold back a keying whose words lie beyond what the source
        offered so far. None lifts the limit.
        """
        if self.block.unit.free and words is not None:
            raise AmbiguousTest("an entropy limit while the number of keyings is left to timing")
        self.comment("entropy source without limit" if words is None
                     else f"entropy source limited to {words} words since reset")
        self.tb_write(TB_ENTROPY_LIMIT, UNLIMITED if words is None else words)

    def limit_entropy_from_reset(self, words):
        """The limit of limit_entropy, in force from the start of the current reset period."""
        if self.block.unit.free:
            raise AmbiguousTest("an entropy limit while the number of keyings is left to timing")
        self.comment(f"entropy source limited to {words} words from the last reset")
        self.entropy_limits[len(self.block.epochs) - 1] = words

    def read_latency(self, low, high):
        """Every read burst of the test answers low to high cycles after its AR, at random."""
        self.latency_range = (low, high)

    def answer_read(self, low, high, cycles):
        """Read bursts touching low to high show their first beat cycles after their AR.

        A delay range counts to the cycle before the first beat, so it is
        set one cycle shorter.
        """
        if cycles < 1:
            raise ValueError("a read is answered one cycle after its AR at the earliest")
        self.delay_range(low, high, cycles - 1)

    def steady_memory(self, latency=24):
        """Host memory that takes every transfer at once and answers each burst after latency cycles.

        Two runs of one job then see the same memory timing, so their cycle
        counts must agree.
        """
        self.comment(f"host memory answers every burst after {latency} cycles")
        self.memory_profile(0)
        self.delay_range(0, (1 << 64) - 1, latency)

    def mark_read(self, low, high):
        """The testbench notes the first AR handshake to low..high from here on."""
        self.tb_write(TB_WATCH_LOW_LO, low)
        self.tb_write(TB_WATCH_LOW_HI, low >> 32)
        self.tb_write(TB_WATCH_HIGH_LO, high)
        self.tb_write(TB_WATCH_HIGH_HI, high >> 32)
        self.tb_write(TB_READ_MARK, 1)

    def wait_marked_read(self, timeout=20000):
        """Wait for the read that mark_read named; the next command follows within a cycle."""
        self.poll(TB_READ_MARK, TB_READ_SEEN, TB_READ_SEEN, timeout)

    def poll_status(self, expect, mask, timeout=20000):
        self.poll(REG_STATUS, expect, mask, timeout)

    def mark_cycles(self, job, group):
        """The testbench checks that every job marked with one group reports the same cycle count.

        The mark names the tag's low 24 bits, so tags of one test must differ there.
        """
        self.tb_write(TB_CYCLES_MARK, (job.descriptor.job_tag & 0xFFFFFF) << 8 | group)

    def figure(self, name, base, extended, work, target):
        """A figure from two jobs' cycle counts: work / (cycles of extended - cycles of base).

        extended is base with the measured instructions added, so the
        difference is their cost inside one job, and work is their cycles at
        full rate. The figure is a percentage, to meet target.
        """
        self.figures.append((name, base.descriptor.job_tag, extended.descriptor.job_tag, work,
                             target))

    def throughput(self, name, low, high, beats):
        """A figure without target: write beats a cycle of the bursts to low to high.

        The bursts must hold beats write beats, and the figure counts the
        cycles from their first AW to their last B in the simulator's trace.
        """
        self.throughputs.append((name, low, high, beats))

    # Output

    def write_vectors(self, folder):
        super().write_vectors(folder)
        # The engine's four words and the flags of each range
        with open(os.path.join(folder, "quiet.txt"), "w") as out:
            for (failing_low, failing_high, low, high), flags in zip(self.block.quiet,
                                                                    self.block.quiet_flags):
                out.write(f"{failing_low:016x} {failing_high:016x} {low:016x} {high:016x} "
                          f"{flags:x}\n")
        with open(os.path.join(folder, "meta.txt"), "w") as out:
            out.write(f"lanes {self.lanes}\nmax_cycles {self.max_cycles()}\nseed {self.seed}\n")
            if self.latency_range:
                out.write(f"read_latency_min {self.latency_range[0]}\n"
                          f"read_latency_max {self.latency_range[1]}\n")
        with open(os.path.join(folder, "shares.txt"), "w") as out:
            for share0, share1, size in sorted(self.block.core.pairs):
                out.write(f"{share0:016x} {share1:016x} {size}\n")
        with open(os.path.join(folder, "sums.txt"), "w") as out:
            for share0, share1, q, sums in self.block.core.sums:
                words = "".join(f"{int(word):08x}" for word in reversed(sums))
                if share1 is None:
                    out.write(f"R {share0:016x} {q}\n")
                else:
                    out.write(f"S {share0:016x} {share1:016x} {q} {words}\n")
        with open(os.path.join(folder, "figures.txt"), "w") as out:
            for name, base, extended, work, target in self.figures:
                out.write(f"{name} {base:08x} {extended:08x} {work} {target}\n")
            for name, low, high, beats in self.throughputs:
                out.write(f"throughput {name} {low:016x} {high:016x} {beats}\n")
        # Each reset starts a new list; words past those used let the block read ahead
        per_keying = self.block.unit.words_per_keying()
        with open(os.path.join(folder, "entropy.txt"), "w") as out:
            for epoch, words in enumerate(self.block.epochs):
                out.write(f"U {epoch} {self.block.confirmed_words(epoch)}\n")
                if epoch in self.entropy_limits:
                    out.write(f"L {epoch} {self.entropy_limits[epoch]}\n")
                spare = (2 + self.block.spare_keyings(epoch)) * per_keying
                extra = [int(w) for w in self.entropy_rng.integers(0, 1 << 32, spare)]
                for word in list(words) + extra:
                    out.write(f"E {epoch} {word:08x}\n")

