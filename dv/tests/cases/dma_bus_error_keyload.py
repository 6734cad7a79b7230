"""SLVERR and DECERR on KEYLOAD reads: BUS_ERROR, and the lines stay foreign to others.

Which lines of a failed KEYLOAD were written is left open, so the test only
looks at them through what is defined: another context reads zeros with a
fault, and once the context is released the lines are free again.
"""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KLOAD, NTT

SEED = 413
CORES = 1
LANES = 2

LOG2N = 10
N = 1 << LOG2N
WORDS = 4 * N
LINES = N // 16
RING = 3
FIRST_CONTEXT = 51
SECOND_CONTEXT = 52
SLVERR = 2
DECERR = 3


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(RING, context=FIRST_CONTEXT, size=3)

    # SLVERR on a beat of the fifth burst; the store to the same buffer never runs
    first = scenario.job(LOG2N, [HLOAD(0, 0, 0), KEYLOAD(100, 1, 0), HSTORE(0, 1, 2 * WORDS)],
                         q=q)
    scenario.place_words(first.buffers[0], scenario.residues(N, q))
    scenario.place_words(first.buffers[1], scenario.residues(N, q))
    bad = first.buffers[1] + 4 * 512 + 9 * 32
    scenario.error_range(bad, bad + 31, SLVERR)

    # DECERR on the first beat; the KLOAD behind it never runs
    second = scenario.job(LOG2N, [KEYLOAD(100 + LINES, 0, 0), KLOAD(0, 100 + LINES),
                                  HSTORE(0, 1, 0)], q=q)
    scenario.place_words(second.buffers[0], scenario.residues(N, q))
    scenario.error_range(second.buffers[0], second.buffers[0] + 31, DECERR)
    scenario.submit(RING, [first, second])
    scenario.wait(RING)

    # Another context reads both ranges as zeros with a fault on every line
    scenario.disable_ring(RING)
    scenario.setup_ring(RING, context=SECOND_CONTEXT, size=3)
    reader = scenario.job(LOG2N, [KLOAD(0, 100), KLOAD(1, 100 + LINES), HSTORE(0, 1, 0),
                                  HSTORE(1, 1, WORDS)], q=q)
    scenario.submit(RING, [reader])
    scenario.wait(RING)

    # Released, the lines take the second context's keys
    scenario.release(FIRST_CONTEXT)
    scenario.wait_release()
    scenario.read(0x00C)
    writer = scenario.job(LOG2N, [KEYLOAD(100, 0, 0), KEYLOAD(100 + LINES, 0, WORDS),
                                  KLOAD(0, 100), KLOAD(1, 100 + LINES), NTT(1),
                                  HSTORE(0, 1, 0), HSTORE(1, 1, WORDS)], q=q)
    scenario.place_words(writer.buffers[0], scenario.residues(2 * N, q))
    scenario.submit(RING, [writer])
    scenario.wait(RING)
