"""Host memory image and tagged key memory."""

import numpy as np

from .isa import BEAT_BYTES, KEY_LINES

ADDRESS_MASK = (1 << 64) - 1
FULL_BEAT_MASK = b"\xff" * BEAT_BYTES


class AmbiguousTest(Exception):
    """The specification leaves the outcome of this test free."""


class Accesses:
    """Beats one job read and wrote, to find jobs that may race."""

    def __init__(self):
        self.reads = set()
        self.writes = set()

    def conflicts(self, other):
        return bool(self.writes & (other.reads | other.writes) or self.reads & other.writes)


class HostMemory:
    """Sparse byte-addressed memory in 32-byte beats.

    The initial image is what the testbench loads. Every write by the block
    is logged as an expected write beat with its compare mask. Host software
    cannot write memory once a test runs, so placing data where the block has
    already written is refused.
    """

    def __init__(self):
        self.beats = {}
        self.initial = {}
        self.placed = {}
        self.written_epoch = {}
        self.epoch = 0
        self.errors = []
        self.writes = []
        self.optional_writes = []
        self.tracker = None
        # Beats a job cut short by abort or reset may or may not have written
        self.optional = False
        self.cut_beats = set()
        self.unknown = set()

    def track(self, accesses):
        """Record the beats of later reads and writes in accesses (None stops)."""
        self.tracker = accesses

    def cut(self, active):
        """Writes from now on may or may not reach memory (a job ended by abort or reset).

        They go to the optional list, and once the job is over their beats
        hold either the old or the new data, so no later read may use them.
        """
        self.optional = active
        if not active:
            self.unknown |= self.cut_beats
            self.cut_beats = set()

    # Test set-up

    def place(self, address, data):
        data = bytes(data)
        for beat, start, chunk in self._split(address, len(data)):
            if beat in self.written_epoch:
                raise AmbiguousTest(f"initial data at {beat:#x} after the block wrote it")
            size = chunk.stop - chunk.start
            image = bytearray(self.initial.get(beat, bytes(BEAT_BYTES)))
            placed = self.placed.get(beat, 0)
            for byte in range(start, start + size):
                value = data[chunk.start + byte - start]
                if placed >> byte & 1 and image[byte] != value:
                    raise ValueError(f"conflicting initial data at {beat + byte:#x}")
                image[byte] = value
                placed |= 1 << byte
            self.placed[beat] = placed
            self.initial[beat] = image
            self.beats[beat] = bytearray(image)

    def add_error(self, low, high, response):
        if response not in (2, 3):
            raise ValueError("error response must be 2 or 3")
        self.errors.append((low, high, response))

    # Block side

    def error_at(self, address, length):
        for low, high, response in self.errors:
            if address <= high and address + length - 1 >= low:
                return response
        return 0

    def read(self, address, length):
        out = bytearray(length)
        for beat, start, chunk in self._split(address, length):
            if self.tracker is not None:
                self.tracker.reads.add(beat)
            epoch = self.written_epoch.get(beat)
            if epoch is not None and epoch != self.epoch:
                raise AmbiguousTest(f"read of {beat:#x}, written before a reset")
            if beat in self.unknown:
                raise AmbiguousTest(f"read of {beat:#x}, which a job cut short may have written")
            data = self.beats.get(beat, bytes(BEAT_BYTES))
            out[chunk] = data[start:start + (chunk.stop - chunk.start)]
        return bytes(out)

    def write(self, address, data, mask=FULL_BEAT_MASK, error_allowed=False, unspecified=()):
        """Log the write beats and return the first error response met, or 0.

        A beat that meets an error range is still expected on the bus, but
        memory keeps its old contents. The beats numbered in unspecified
        carry data that the specification leaves open: they are expected
        with an empty compare mask, and no later read may use them.
        """
        data = bytes(data)
        if address % BEAT_BYTES or len(data) % BEAT_BYTES:
            raise ValueError("block writes are whole beats")
        unspecified = set(unspecified)
        first_error = 0
        for index in range(0, len(data), BEAT_BYTES):
            beat = (address + index) & ADDRESS_MASK
            chunk = data[index:index + BEAT_BYTES]
            open_data = index // BEAT_BYTES in unspecified
            beat_mask = bytes(BEAT_BYTES) if open_data else bytes(mask)
            if self.tracker is not None:
                self.tracker.writes.add(beat)
            response = self.error_at(beat, BEAT_BYTES)
            if self.optional:
                if response:
                    raise AmbiguousTest(f"write of a job cut short to an error range at {beat:#x}")
                self.optional_writes.append((beat, chunk, beat_mask))
                self.cut_beats.add(beat)
                self.beats[beat] = bytearray(chunk)
                self.written_epoch[beat] = self.epoch
                continue
            self.writes.append((beat, chunk, beat_mask))
            if response:
                if not error_allowed:
                    raise AmbiguousTest(f"write to an error range at {beat:#x}")
                first_error = first_error or response
                continue
            if open_data:
                self.unknown.add(beat)
            else:
                self.unknown.discard(beat)
            self.beats[beat] = bytearray(chunk)
            self.written_epoch[beat] = self.epoch
        return first_error

    def reset(self):
        self.epoch += 1

    @staticmethod
    def _split(address, length):
        position = 0
        while position < length:
            current = (address + position) & ADDRESS_MASK
            beat = current - current % BEAT_BYTES
            start = current - beat
            size = min(BEAT_BYTES - start, length - position)
            yield beat, start, slice(position, position + size)
            position += size


class KeyMemory:
    """4,096 lines of sixteen 32-bit words, each with an owner context."""

    WORDS_PER_LINE = 16

    def __init__(self):
        self.data = np.zeros((KEY_LINES, self.WORDS_PER_LINE), dtype=np.uint64)
        self.tags = np.zeros(KEY_LINES, dtype=np.int64)
        # Lines a failed KEYLOAD may or may not have written, with its context
        self.unknown = {}
        # Lines written with data that the specification leaves open
        self.unspecified = set()

    def reset(self):
        self.data[:] = 0
        self.tags[:] = 0
        self.unknown = {}
        self.unspecified = set()

    def spoil(self, first, count, context):
        """A KEYLOAD that met a bus error leaves these lines free or owned by context.

        Only a release of the context (or a reset) makes them known again.
        """
        for line in range(first, first + count):
            if self.tags[line] not in (0, context):
                raise AmbiguousTest(f"failed KEYLOAD over line {line} of another context")
            self.unknown[line] = context

    def _check_known(self, line):
        if line in self.unknown:
            raise AmbiguousTest(f"key line {line} used after a failed KEYLOAD")

    def read(self, line, context):
        if self.unknown.get(line, context) != context:
            # Free or owned by the failed KEYLOAD's context: foreign either way
            return np.zeros(self.WORDS_PER_LINE, dtype=np.uint64), True
        self._check_known(line)
        if self.tags[line] != context:
            return np.zeros(self.WORDS_PER_LINE, dtype=np.uint64), True
        return self.data[line].copy(), False

    def unspecified_for(self, line, context):
        """True when a read of the line by context returns data left open."""
        return line in self.unspecified and self.tags[line] == context

    def write(self, line, words, context, unspecified=False):
        self._check_known(line)
        if self.tags[line] not in (0, context):
            return True
        self.data[line] = np.asarray(words, dtype=np.uint64)
        self.tags[line] = context
        if unspecified:
            self.unspecified.add(line)
        else:
            self.unspecified.discard(line)
        return False

    def release(self, context):
        for line in [line for line, owner in self.unknown.items() if owner == context]:
            self.tags[line] = context
            del self.unknown[line]
        owned = self.tags == context
        self.data[owned] = 0
        self.tags[owned] = 0
        self.unspecified = {line for line in self.unspecified if self.tags[line] != 0}
