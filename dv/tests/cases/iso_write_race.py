"""Free lines written by one context while another context reads them, at several offsets."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 603
CORES = 2
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

WRITER = 41
READER = 42

# Cycles from one doorbell to the other; negative rings the reader's first
OFFSETS = (-300, -120, -40, 0, 40, 120, 300, 600)


def writer_job(scenario, base, q):
    """Two line ranges taken over, one from the host and one from a slot."""
    program = [
        HLOAD(0, 0, 0),
        KEYLOAD(base, 0, WORDS),
        KSTORE(0, base + LINES),
        KEYLOAD(base + LINES // 2, 0, 2 * WORDS),
    ]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
    return job


def reader_job(scenario, base, q):
    """Reads of every line the writer takes, all faulting in either order."""
    program = [
        KLOAD(0, base),
        KEYSTORE(base + LINES, 1, 0),
        KLOAD(1, base + LINES // 2),
        KEYSTORE(base, 1, WORDS),
        KLOAD(2, base + LINES),
        HSTORE(0, 2, 0),
        HSTORE(1, 2, WORDS),
        HSTORE(2, 2, 2 * WORDS),
    ]
    return scenario.job(LOG2N, program, q=q)


def check_job(scenario, base, q):
    """The writer sees its own lines back."""
    program = [KLOAD(0, base), KLOAD(1, base + LINES), HSTORE(0, 1, 0), HSTORE(1, 1, WORDS),
               KEYSTORE(base + LINES // 2, 1, 2 * WORDS)]
    return scenario.job(LOG2N, program, q=q)


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=WRITER, size=5)
    scenario.setup_ring(1, context=READER, size=4)

    for round_index, offset in enumerate(OFFSETS):
        base = 2 * LINES * round_index
        scenario.comment(f"round {round_index}: lines {base} to {base + 2 * LINES - 1}, "
                         f"reader {offset:+d} cycles from the writer")
        first, second = (1, 0) if offset < 0 else (0, 1)
        jobs = {0: writer_job(scenario, base, q), 1: reader_job(scenario, base, q)}
        scenario.submit(first, [jobs[first]])
        scenario.idle(abs(offset))
        scenario.submit(second, [jobs[second]])
        scenario.wait(0)
        scenario.wait(1)
        scenario.submit(0, [check_job(scenario, base, q)])
        scenario.wait(0)
