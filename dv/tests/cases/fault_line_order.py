"""First faulting line when key responses and notices arrive out of program order."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

# Seed 118 selects the slow host-memory profile, whose read bursts return out of order
SEED = 118
CORES = 2
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16


def key_job(scenario, program, q):
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=1, size=2)
    scenario.setup_ring(1, context=2, size=4)
    scenario.setup_ring(2, context=3, size=4)

    # Context 1 owns lines 0 to 127
    owner = key_job(scenario, [KEYLOAD(0, 0, 0), KEYLOAD(LINES, 0, 0)], q)
    scenario.submit(0, [owner])
    scenario.wait(0)

    # Contexts 2 and 3 write lines of context 1 from both cores at once. Host bursts return
    # out of order and the banks are shared, so the acknowledgements of one command come back
    # in any line order.
    for offset in (0, LINES // 2, LINES // 4, 3 * LINES // 4):
        scenario.submit(1, [key_job(scenario, [KEYLOAD(offset, 0, 0)], q)])
        scenario.submit(2, [key_job(scenario, [KEYLOAD(LINES - offset, 0, 0),
                                               KLOAD(0, offset // 2)], q)])
        scenario.wait(1)
        scenario.wait(2)

    # Context 2 meets foreign and free lines. Key reads run side by side, so a later
    # instruction often reports its faults first.
    free = 4 * LINES
    intruder = [
        key_job(scenario, [KEYSTORE(free, 1, 0), KLOAD(0, 3 * LINES)], q),
        key_job(scenario, [KLOAD(0, 3 * LINES), KEYSTORE(free, 1, 0)], q),
        key_job(scenario, [KEYSTORE(free + LINES, 1, 0), KEYSTORE(free + 2 * LINES, 2, 0)], q),
        key_job(scenario, [KEYSTORE(free + 3 * LINES, 1, 0), KEYSTORE(LINES, 2, 0), KLOAD(1, 0),
                           HSTORE(1, 1, 4 * N)], q),
        key_job(scenario, [HLOAD(0, 0, 0), KSTORE(0, 0), KLOAD(1, 2 * LINES)], q),
    ]

    # Context 3 reads free lines on the other core at the same time. Each ring has one job
    # out at a time, so its completions keep their order.
    neighbour = [
        [KLOAD(0, 2 * LINES), KEYSTORE(3 * LINES, 1, 0), KLOAD(1, 0)],
        [KEYSTORE(free, 1, 0), KLOAD(0, free + LINES)],
    ]
    for index, job in enumerate(intruder):
        scenario.submit(1, [job])
        scenario.submit(2, [key_job(scenario, neighbour[index % len(neighbour)], q)])
        scenario.wait(1)
        scenario.wait(2)
