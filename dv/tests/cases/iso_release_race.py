"""Release sweeps meeting KLOAD and KEYSTORE of two other contexts, at several start offsets."""

from apy_model.block import CONTEXT, CONTROL, REG_ERROR, ring_register
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

# Seed 602 picks the host-memory profile with long, varied latencies
SEED = 602
CORES = 2
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

RELEASED = 30
READERS = (31, 32)
SPARE = 99

# The released context owns lines 0 to 63, four in every bank, and each
# reader owns the 64 lines above the last one
RELEASED_LINE = 0
OWN_LINE = (LINES, 2 * LINES)
NEIGHBOUR_LINE = LINES // 2

# Cycles between the readers' doorbells and the release command
DELAYS = (0, 120, 240, 360, 520, 700, 900)


def loader(scenario, q):
    job = scenario.job(LOG2N, [KEYLOAD(RELEASED_LINE, 0, 0), KLOAD(0, RELEASED_LINE),
                               HSTORE(0, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def owner(scenario, reader, q):
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), KSTORE(0, OWN_LINE[reader])], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def reader_job(scenario, reader, q):
    """Key reads over the released lines, across into the reader's own and on its own.

    Every read of a released line faults whether it meets the line before or
    after the sweep step, so the stores are the same at every offset.
    """
    own = OWN_LINE[reader]
    program = [
        KLOAD(0, RELEASED_LINE),
        KEYSTORE(RELEASED_LINE, 1, 0),
        KLOAD(1, own),
        KLOAD(2, NEIGHBOUR_LINE if reader == 0 else own - LINES // 2),
        KEYSTORE(NEIGHBOUR_LINE, 1, WORDS),
        KLOAD(0, own - 3),
        KEYSTORE(own, 1, 2 * WORDS),
        KLOAD(1, RELEASED_LINE + 5),
        HSTORE(0, 2, 0),
        HSTORE(1, 2, WORDS),
        HSTORE(2, 2, 2 * WORDS),
    ]
    return scenario.job(LOG2N, program, q=q)


def bind(scenario, ring, context):
    """Rebind a disabled, idle ring without enabling it."""
    scenario.write(ring_register(ring, CONTROL), 0)
    scenario.write(ring_register(ring, CONTEXT), context)


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=READERS[0], size=3)
    scenario.setup_ring(1, context=READERS[1], size=3)
    for reader in (0, 1):
        scenario.submit(reader, [owner(scenario, reader, q)])
    scenario.wait(0)
    scenario.wait(1)

    for round_index, delay in enumerate(DELAYS):
        scenario.comment(f"round {round_index}: release {delay} cycles after the doorbells")

        # The released context owns its lines again
        scenario.setup_ring(2, context=RELEASED, size=2)
        scenario.submit(2, [loader(scenario, q)])
        scenario.wait(2)
        scenario.disable_ring(2)
        bind(scenario, 2, SPARE)

        # Readers run while the sweep walks the banks
        for reader in (0, 1):
            scenario.submit(reader, [reader_job(scenario, reader, q)])
        scenario.idle(delay)
        scenario.release(RELEASED)

        # A refused command in the sweep must not change the context it clears
        if round_index % 2:
            scenario.release(READERS[round_index % 2])
        scenario.wait_release()
        scenario.wait(0)
        scenario.wait(1)
        scenario.read(REG_ERROR)
        scenario.write(REG_ERROR, 1)

        # The released lines are free: a new job of that context reads zeros
        scenario.setup_ring(2, context=RELEASED, size=2)
        check = scenario.job(LOG2N, [KLOAD(0, RELEASED_LINE), HSTORE(0, 1, 0),
                                     KEYSTORE(RELEASED_LINE + 3, 1, WORDS)], q=q)
        scenario.submit(2, [check])
        scenario.wait(2)
        scenario.disable_ring(2)
