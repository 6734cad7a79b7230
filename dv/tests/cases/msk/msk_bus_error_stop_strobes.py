"""A later store's write bursts already on the bus when a load or store of the job fails."""

from apy_model.msk import HLOAD, HSTORE, REFRESH

SEED = 794
LANES = 2
LOG2N = 10
BURST_BYTES = 512

# Write beats are taken half the time and addresses run ahead of them, so the
# later store's AWs are taken while its beats still wait.
# Failing instruction, failing share and burst, and the cycles to its answer
# (from the AR of a read, from the last beat of a write)
CASES = (
    ("load", 0, 0, 100),
    ("load", 0, 0, 250),
    ("load", 1, 2, 150),
    ("load", 1, 2, 400),
    ("store", 0, 0, 30),
    ("store", 0, 0, 200),
    ("store", 0, 6, 120),
    ("store", 1, 7, 60),
    ("store", 1, 7, 300),
)


def good(scenario):
    job = scenario.masked_job(8, [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=8380417)
    scenario.place_secret(job, 0, 0, scenario.residues(256, job.q))
    return job


def failing_load(scenario, n):
    job = scenario.masked_job(LOG2N, [HLOAD(2, 2), HLOAD(0, 0), HSTORE(2, 1)], q=8380417)
    scenario.place_secret(job, 2, 0, scenario.residues(n, job.q))
    scenario.place_secret(job, 0, 0, scenario.residues(n, job.q))
    return job, 0


def failing_store(scenario, n):
    # A later store of s1 and a later load of s2 from a part of buffer 0 not read yet
    program = [HLOAD(0, 0, 0), HLOAD(1, 0, 4 * n), HSTORE(0, 1), HSTORE(1, 2),
               HLOAD(2, 0, 8 * n)]
    job = scenario.masked_job(LOG2N, program, q=8380417)
    for offset in (0, 4 * n, 8 * n):
        scenario.place_secret(job, 0, offset, scenario.residues(n, job.q))
    return job, 1


def build(scenario):
    n = 1 << LOG2N
    scenario.memory_profile(2)
    scenario.read_latency(12, 40)
    scenario.setup_ring(0, size=5)
    for kind, share, burst, answer in CASES:
        job, buffer = (failing_load if kind == "load" else failing_store)(scenario, n)
        failing = job.buffers[buffer] + share * job.descriptor.share_offset + BURST_BYTES * burst
        scenario.error_range(failing, failing + 31, 2 + burst % 2)
        if kind == "load":
            scenario.answer_read(failing, failing + 31, answer)
        else:
            scenario.delay_range(failing, failing + 31, answer)
        scenario.submit(0, [job, good(scenario)])
        scenario.wait(0)
