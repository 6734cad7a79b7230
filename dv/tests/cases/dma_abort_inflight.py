"""Abort with sixteen bursts outstanding while other rings' jobs run on both cores."""

from apy_model import programs
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, NTT

SEED = 411
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
WORDS = 4 * N
LINES = N // 16
ABORTED = 2
OTHER = 5
PENDING = (6, 7)
KEY_LINE = 1024


def store_job(scenario, q):
    """Large HLOAD, HSTORE and KEYSTORE traffic, then transforms, all of it long."""
    program = [
        HLOAD(0, 0, 0),
        HSTORE(0, 1, 0),
        KEYSTORE(KEY_LINE, 2, 0),
        HLOAD(1, 0, WORDS),
        HSTORE(0, 1, WORDS),
        KEYSTORE(KEY_LINE, 2, WORDS),
        HSTORE(1, 1, 2 * WORDS),
        KEYSTORE(KEY_LINE, 2, 2 * WORDS),
        NTT(0),
        NTT(1),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
    return job


def busy_job(scenario, q):
    """The other core's job, loads and stores interleaved, checked in full."""
    program = [
        HLOAD(0, 0, 0),
        HSTORE(0, 1, 0),
        HLOAD(1, 0, WORDS),
        HSTORE(1, 1, WORDS),
        NTT(0),
        HSTORE(0, 2, 0),
        HLOAD(2, 0, 2 * WORDS),
        HSTORE(2, 2, WORDS),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
    return job


def round_of_abort(scenario, q, delay, hold, spread):
    """Ring ABORTED runs on one core, OTHER on the other, two jobs wait as pending."""
    scenario.setup_ring(ABORTED, context=61, size=2)
    for ring, context in zip((OTHER,) + PENDING, (62, 63, 64)):
        scenario.setup_ring(ring, context=context, size=2)

    scenario.submit(ABORTED, [store_job(scenario, q)], fate="abort", partial=True)
    scenario.idle(300)
    scenario.submit(OTHER, [busy_job(scenario, q)])
    scenario.idle(300)
    for ring in PENDING:
        scenario.submit(ring, [programs.transform_job(scenario, 10, q=q)])
    scenario.poll_core(0, 0x11, 0x11)
    scenario.poll_core(1, 0x11, 0x11)

    scenario.watch(ABORTED)
    if delay:
        scenario.idle(delay)
    scenario.hold_port(**hold)
    scenario.abort(ABORTED)
    scenario.idle(300)
    scenario.arm_watch(ABORTED)
    scenario.release_port(spread)
    for ring in (ABORTED, OTHER) + PENDING:
        scenario.wait(ring)
    for ring in (OTHER,) + PENDING:
        scenario.disable_ring(ring)


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)

    # Ring ABORTED's context owns the key lines its jobs store
    scenario.setup_ring(ABORTED, context=61, size=2)
    keys = scenario.job(LOG2N, [KEYLOAD(KEY_LINE, 0, 0)], q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(N, q))
    scenario.submit(ABORTED, [keys])
    scenario.wait(ABORTED)
    scenario.disable_ring(ABORTED)

    # Sixteen bursts of any kind, mostly writes later on, then with read data held too
    round_of_abort(scenario, q, 0, dict(total=16, hold_writes=True), spread=400)
    round_of_abort(scenario, q, 1500, dict(total=16, writes=14, hold_writes=True), spread=800)
    round_of_abort(scenario, q, 3000, dict(total=16, reads=2, writes=12), spread=200)

    # The ring runs a clean job afterwards, and its key lines are intact
    scenario.setup_ring(ABORTED, context=61, size=2)
    job = scenario.job(LOG2N, [KEYSTORE(KEY_LINE, 1, 0), HLOAD(0, 0, 0), HSTORE(0, 2, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    scenario.submit(ABORTED, [job])
    scenario.wait(ABORTED)
