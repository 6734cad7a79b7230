"""A job whose program fails while its own seed read is slow, behind a long job and one that failed."""

from apy_model.msk import HLOAD, HSTORE, NTT, PADD

SEED = 822
LANES = 2
LOG2N = 10

# Whether the job two ahead fails, whether the last job is rung during the
# long job's loads (else with the other two), the cycles from the AR of the
# long job's last read burst to that doorbell, the cycles from the seed AR
# to its first beat, and the failing program beat (in beat 1 the loads and
# store of beat 0 may issue first)
ROUNDS = (
    (True, True, 0, 3000, 0),
    (True, True, 230, 600, 0),
    (True, True, 300, 3000, 0),
    (True, False, 0, 12000, 0),
    (False, True, 0, 3000, 0),
    (False, False, 0, 12000, 0),
    (True, True, 0, 3000, 1),
)

# Cycles from the AR of the failing program beat to its answer, and from
# each AR of the long job's loads to its first beat
PROGRAM_ANSWER = 20
LOAD_ANSWER = 120
LOG2N_LONG = 12


def failing_job(scenario):
    """An HLOAD whose first share-0 beat comes back SLVERR; the store waits for it and never issues."""
    job = scenario.masked_job(8, [HLOAD(0, 0), HSTORE(0, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    scenario.error_range(job.buffers[0], job.buffers[0] + 31, 2)
    scenario.answer_read(job.buffers[0], job.buffers[0] + 511, 30)
    return job


def long_job(scenario):
    """Two-share loads at N = 4,096 on slow memory, a sum and its store, and two more loads last."""
    n = 1 << LOG2N_LONG
    words = 4 * n
    program = [HLOAD(0, 0, 0), HLOAD(1, 1, 0), PADD(2, 0, 1), HSTORE(2, 2, 0),
               HLOAD(0, 0, words), HLOAD(1, 1, words)]
    job = scenario.masked_job(LOG2N_LONG, program, q=8380417)
    for buffer in range(2):
        for offset in (0, words):
            scenario.place_secret(job, buffer, offset, scenario.residues(n, job.q))
        scenario.answer_read(job.buffers[buffer], job.buffers[buffer] + 32 * n - 1, LOAD_ANSWER)
    return job


def last_burst(job):
    """The last read burst of the long job, in share 1 of its last load."""
    high = job.buffers[1] + 8 * job.n + job.descriptor.share_offset - 1
    return high - 511, high


def program_error_job(scenario, seed_answer, beat):
    """The second program beat opens a 4 KiB page, so each beat is a burst of its own."""
    n = 1 << LOG2N
    program = [HLOAD(0, 0), HLOAD(1, 1), PADD(2, 0, 1), HSTORE(2, 2),
               NTT(2), HSTORE(2, 2, 4 * n)]
    page = scenario.allocate(8192, align=4096)
    job = scenario.masked_job(LOG2N, program, q=8380417, prog_addr=page + 4096 - 32)
    scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
    scenario.place_secret(job, 1, 0, scenario.residues(n, job.q))
    failing = job.descriptor.prog_addr + 32 * beat
    scenario.error_range(failing, failing + 31, 2)
    scenario.answer_read(failing, failing + 31, PROGRAM_ANSWER)
    seeds = job.descriptor.seed_addr
    scenario.answer_read(seeds, seeds + 511, seed_answer)
    return job


def good_job(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), HSTORE(0, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def build(scenario):
    # No job takes masks, because whether the failing job started is open
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=5)
    scenario.reseed_interval(4)

    # Jobs take job slots 0 and 1 in turn from reset, so the first and last
    # job of a round share one
    for fails, during_loads, delay, seed_answer, beat in ROUNDS:
        first = failing_job(scenario) if fails else good_job(scenario)
        long = long_job(scenario)
        last = program_error_job(scenario, seed_answer, beat)
        if during_loads:
            scenario.mark_read(*last_burst(long))
            scenario.submit(0, [first, long])
            scenario.wait_marked_read()
            scenario.idle(delay)
            scenario.submit(0, [last])
        else:
            scenario.submit(0, [first, long, last])
        scenario.wait(0)
