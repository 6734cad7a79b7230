"""First faulting line of a KLOAD or KEYSTORE whose lower faults may arrive after higher ones."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE, NTT

# Seed 615 picks the host-memory profile with long stalls, which holds the
# DMA's key reads for a KEYSTORE in several bursts at once
SEED = 615
CORES = 2
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

OWNER = 80
OTHER = 81
OWNED_LINES = 1024
OTHER_LINES = (2048, 2560)

# Instruction, first line, and the first line of each four-line hole that
# another context owns inside it. Lines from OWNED_LINES on are free.
PATTERNS = (
    (KLOAD, 0, (2, 6)),
    (KLOAD, 64, (64 + 15, 64 + 19)),
    (KLOAD, 128, (128 + 16, 128 + 40)),
    (KLOAD, 192, (192 + 60,)),
    (KLOAD, 320, (320 + 7, 320 + 11, 320 + 30)),
    (KLOAD, OWNED_LINES - 40, (OWNED_LINES - 33,)),
    (KEYSTORE, 384, (384 + 4, 384 + 8)),
    (KEYSTORE, 448, (448 + 12, 448 + 16, 448 + 50)),
    (KEYSTORE, 512, (512 + 31, 512 + 32)),
    (KEYSTORE, OWNED_LINES - 20, ()),
)


def holes():
    return sorted({hole for _, _, found in PATTERNS for hole in found})


def owner_job(scenario, op, line, q):
    """A transform beside the faulting key instruction keeps the core's scratchpad busy."""
    key = KLOAD(0, line) if op is KLOAD else KEYSTORE(line, 1, 0)
    program = [HLOAD(1, 0, 0), NTT(1), key, NTT(1), HSTORE(1, 2, 0)]
    if op is KLOAD:
        program.append(HSTORE(0, 2, WORDS))
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def traffic_job(scenario, q):
    """Key reads and writes of the other context over every bank while the owner's job runs."""
    program = [HLOAD(0, 0, 0)]
    for index in range(6):
        program.append(KSTORE(0, OTHER_LINES[index % 2]))
        program.append(KLOAD(1, OTHER_LINES[1 - index % 2]))
        program.append(KEYSTORE(OTHER_LINES[index % 2], 1, (index % 3) * WORDS))
    program.append(HSTORE(1, 2, 0))
    job = scenario.job(LOG2N, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=OWNER, size=4)
    scenario.setup_ring(1, context=OTHER, size=4)

    # The other context takes the holes first, so the owner's loads skip them
    hole_job = scenario.job(6, [KEYLOAD(hole, 0, 0) for hole in holes()], q=q)
    scenario.place_words(hole_job.buffers[0], scenario.residues(64, q))
    scenario.submit(1, [hole_job])
    scenario.wait(1)
    keys = scenario.job(LOG2N, [KEYLOAD(line, 0, 0) for line in range(0, OWNED_LINES, LINES)],
                        q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(N, q))
    scenario.submit(0, [keys])
    scenario.wait(0)

    for op, line, _ in PATTERNS:
        scenario.submit(1, [traffic_job(scenario, q)])
        scenario.submit(0, [owner_job(scenario, op, line, q)])
        scenario.wait(0)
        scenario.wait(1)
