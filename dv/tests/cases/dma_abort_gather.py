"""Abort under a host memory that answers only once sixteen bursts are outstanding.

Every gather round returns write responses in reverse or random order and
read data interleaved across all IDs, so the aborted job's bursts finish
mixed with those of the jobs that go on.
"""

from apy_model import programs
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, NTT, PMUL

SEED = 417
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
WORDS = 4 * N
LINES = N // 16
ABORTED = 0
OTHERS = (1, 4, 7)
GATHER = 4


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    scenario.memory_profile(GATHER)
    scenario.setup_ring(ABORTED, context=91, size=2)
    for ring, context in zip(OTHERS, (92, 93, 94)):
        scenario.setup_ring(ring, context=context, size=2)

    # Keys of both contexts that use them
    for ring, line in ((ABORTED, 0), (OTHERS[0], LINES)):
        keys = scenario.job(LOG2N, [KEYLOAD(line, 0, 0)], q=q)
        scenario.place_words(keys.buffers[0], scenario.residues(N, q))
        scenario.submit(ring, [keys])
        scenario.wait(ring)

    # The aborted job stores slots and keys; the other core loads keys and stores
    program = [HLOAD(0, 0, 0), KEYSTORE(0, 1, 0), HSTORE(0, 2, 0), HLOAD(1, 0, WORDS),
               KEYSTORE(0, 1, WORDS), HSTORE(1, 2, WORDS), KEYSTORE(0, 1, 2 * WORDS),
               HSTORE(0, 2, 2 * WORDS), NTT(0), NTT(1)]
    aborted = scenario.job(LOG2N, program, q=q)
    scenario.place_words(aborted.buffers[0], scenario.residues(2 * N, q))
    scenario.submit(ABORTED, [aborted], fate="abort", partial=True)
    scenario.idle(300)

    program = [HLOAD(0, 0, 0), KEYSTORE(LINES, 1, 0), HSTORE(0, 2, 0), NTT(0),
               PMUL(2, 0, 0), HSTORE(2, 2, WORDS), KEYSTORE(LINES, 1, WORDS)]
    other = scenario.job(LOG2N, program, q=q)
    scenario.place_words(other.buffers[0], scenario.residues(N, q))
    scenario.submit(OTHERS[0], [other])
    scenario.idle(300)
    for ring in OTHERS[1:]:
        scenario.submit(ring, [programs.mixed_job(scenario, 8, q=q, key_in=1024 + 64 * ring)])
    scenario.poll_core(0, 0x11, 0x11)
    scenario.poll_core(1, 0x11, 0x11)

    scenario.watch(ABORTED)
    scenario.idle(1000)
    scenario.hold_port(total=16, writes=8, hold_writes=True)
    scenario.abort(ABORTED)
    scenario.idle(200)
    scenario.arm_watch(ABORTED)
    scenario.release_port(600)
    for ring in (ABORTED,) + OTHERS:
        scenario.wait(ring)
