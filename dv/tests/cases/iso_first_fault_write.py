"""First faulting line of KEYLOAD and KSTORE writes dropped on foreign lines, acknowledged out of order."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

# Seed 627 picks the host-memory profile with stalls, under which the bursts
# of a KEYLOAD come back out of order and a higher line's write is dropped
# before a lower one's
SEED = 627
CORES = 2
LANES = 2

LOG2N = 12
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

WRITER = 84
OTHER = 85

# Write ranges of the writer and the four-line holes the other context owns in
# them. A KEYLOAD burst carries eight lines, so the holes sit on both sides of
# burst boundaries, and the lowest sits late in the range.
PATTERNS = (
    (KEYLOAD, 0, (4, 8)),
    (KEYLOAD, 256, (256 + 200, 256 + 16, 256 + 17, 256 + 250)),
    (KSTORE, 512, (512 + 7, 512 + 8, 512 + 100)),
    (KSTORE, 768, (768 + 252,)),
    (KEYLOAD, 1024, (1024 + 63, 1024 + 64, 1024 + 128)),
    (KSTORE, 1280, (1280, 1280 + 120)),
)


def writer_job(scenario, op, line, q):
    key = KEYLOAD(line, 0, 0) if op is KEYLOAD else KSTORE(0, line)
    program = [HLOAD(0, 0, WORDS), HLOAD(1, 0, 2 * WORDS), key, KLOAD(2, line),
               HSTORE(2, 1, 0), HSTORE(1, 1, WORDS)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
    return job


def traffic_job(scenario, q):
    program = [HLOAD(0, 0, 0), KSTORE(0, 3072), KLOAD(1, 3072), KEYSTORE(3072, 1, 0),
               KLOAD(2, 3072), HSTORE(2, 1, WORDS)]
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    scenario.setup_ring(0, context=WRITER, size=3)
    scenario.setup_ring(1, context=OTHER, size=3)
    holes = sorted({hole for _, _, found in PATTERNS for hole in found})
    hole_job = scenario.job(6, [KEYLOAD(hole, 0, 0) for hole in holes], q=q)
    scenario.place_words(hole_job.buffers[0], scenario.residues(64, q))
    scenario.submit(1, [hole_job])
    scenario.wait(1)

    for op, line, _ in PATTERNS:
        scenario.submit(1, [traffic_job(scenario, q)])
        scenario.submit(0, [writer_job(scenario, op, line, q)])
        scenario.wait(0)
        scenario.wait(1)
