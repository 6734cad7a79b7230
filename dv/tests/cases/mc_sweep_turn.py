"""A release sweep over half the key memory while two cores read the same banks without a break."""

from apy_model.block import CONTEXT, REG_STATUS, STATUS_RELEASE_BUSY, ring_register
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 610
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

RELEASED = 71
READERS = (72, 73)
SPARE = 74

# The sweep clears rows 0 to 127 of every bank and passes the rest. The
# specification's bound is 512 cycles a bank; the poll adds its own accesses.
SWEEP_POLL = 700


def reader_job(scenario, reader, q):
    own = (8 + 4 * reader) * LINES
    program = [HLOAD(0, 0, 0), KSTORE(0, own)]
    for index in range(10):
        program.append(KLOAD(index % 3, (index * LINES) % (8 * LINES)))
        program.append(KLOAD(index % 3, own + (index % 4) * LINES // 2))
    program += [HSTORE(0, 1, 0), HSTORE(1, 1, WORDS), HSTORE(2, 1, 2 * WORDS)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)

    # The released context owns lines 0 to 2047
    scenario.setup_ring(2, context=RELEASED, size=2)
    keys = scenario.job(LOG2N, [KEYLOAD(k * LINES, 0, 0) for k in range(8)], q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(N, q))
    scenario.submit(2, [keys])
    scenario.wait(2)
    scenario.disable_ring(2)
    scenario.write(ring_register(2, CONTEXT), SPARE)

    for reader in (0, 1):
        scenario.setup_ring(reader, context=READERS[reader], size=2)
        scenario.submit(reader, [reader_job(scenario, reader, q)])
    scenario.idle(1500)
    scenario.release(RELEASED)
    scenario.poll(REG_STATUS, 0, STATUS_RELEASE_BUSY, SWEEP_POLL)
    scenario.block.settle()
    scenario.wait(0)
    scenario.wait(1)

    # Nothing of the released context is left
    scenario.setup_ring(2, context=RELEASED, size=2)
    check = scenario.job(LOG2N, [KLOAD(0, 7 * LINES), HSTORE(0, 1, 0),
                                 KEYSTORE(0, 1, WORDS)], q=q)
    scenario.submit(2, [check])
    scenario.wait(2)
