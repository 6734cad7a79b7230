"""Two faulting key instructions: the earlier one's lowest line counts, whichever fault lands first."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

# Seed 614 picks the host-memory profile with long, varied latencies, so a
# KEYSTORE's write responses, and with them its notice, come late
SEED = 614
CORES = 1
LANES = 2

LOG2N = 10
N = 1 << LOG2N
LINES = N // 16
WORDS = 4 * N

OWNER = 82
OTHER = 83
OWNED_LINES = 1024

# Four-line holes that the other context owns, in the owner's lines
HOLES = (4, 8, 12, 20, 500, 600, 700, 800, 900)


def first_instruction(kind, line):
    return {
        "kload": KLOAD(0, line),
        "keystore": KEYSTORE(line, 1, 0),
        "keyload": KEYLOAD(line, 0, 0),
        "kstore": KSTORE(1, line),
    }[kind]


def second_instruction(kind, line):
    return {
        "kload": KLOAD(2, line),
        "keystore": KEYSTORE(line, 1, WORDS),
        "keyload": KEYLOAD(line, 0, WORDS),
        "kstore": KSTORE(1, line),
    }[kind]


# First instruction and the line range it starts at, then the second. The
# first range holds only a high hole, the second only a low one.
PAIRS = (
    ("kload", 900 - 30, "keystore", 0),
    ("keystore", 800 - 2, "kload", 0),
    ("keyload", 700 - 50, "kstore", 0),
    ("kstore", 600 - 60, "keyload", 0),
    ("keyload", 500 - 10, "kload", 8),
    ("keystore", 900 - 60, "kstore", 4),
    ("kload", 800 - 63, "keyload", 12),
)


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(0, context=OWNER, size=4)
    scenario.setup_ring(1, context=OTHER, size=2)
    hole_job = scenario.job(6, [KEYLOAD(hole, 0, 0) for hole in HOLES], q=q)
    scenario.place_words(hole_job.buffers[0], scenario.residues(64, q))
    scenario.submit(1, [hole_job])
    scenario.wait(1)
    keys = scenario.job(LOG2N, [KEYLOAD(line, 0, 0) for line in range(0, OWNED_LINES, LINES)],
                        q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(N, q))
    scenario.submit(0, [keys])
    scenario.wait(0)

    for first, first_line, second, second_line in PAIRS:
        program = [HLOAD(1, 0, 2 * WORDS), first_instruction(first, first_line),
                   second_instruction(second, second_line), HSTORE(1, 2, 0)]
        if "kload" in (first, second):
            program.append(HSTORE(0 if first == "kload" else 2, 2, WORDS))
        job = scenario.job(LOG2N, program, q=q)
        scenario.place_words(job.buffers[0], scenario.residues(3 * N, q))
        scenario.submit(0, [job])
        scenario.wait(0)
