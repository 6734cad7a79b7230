"""Every ILLEGAL rule, each in its own job after instructions that must still finish."""

from apy_model.isa import (BASEMUL, HLOAD, HSTORE, INTT, KEYLOAD, KEYSTORE, KLOAD,
                           KSTORE, NTT, PADD, PMUL, RAW)

SEED = 111
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N
WORDS = 4 * N


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    load = HLOAD(0, 0, 0)
    store = HSTORE(0, 1, 0)
    late_store = HSTORE(0, 1, 2 * WORDS)
    programs = [
        # Opcodes outside the table
        [load, store, RAW(0x07), late_store],
        [RAW(0x00), late_store],
        [load, RAW(0x0000_0001_0000_1116), late_store],
        [load, RAW(0xFF), late_store],
        # Slot and buffer fields of 3
        [load, NTT(3), late_store],
        [load, HLOAD(1, 0, WORDS), PADD(2, 3, 1), late_store],
        [load, HLOAD(1, 0, WORDS), PMUL(0, 0, 3), late_store],
        [load, HLOAD(1, 0, WORDS), PMUL(3, 0, 1), late_store],
        [HLOAD(0, 3, 0), late_store],
        [load, HSTORE(3, 1, 0), late_store],
        [load, HSTORE(0, 3, 0), late_store],
        # Key ranges at the top of key memory
        [KEYLOAD(4092, 0, WORDS), KLOAD(0, 4092), HSTORE(0, 1, 0), KSTORE(0, 4093),
         late_store],
        [load, KEYLOAD(4093, 0, WORDS), late_store],
        [load, KLOAD(1, 4095), late_store],
        # Host address alignment
        [HLOAD(0, 0, 4), late_store],
        [load, store, KEYLOAD(0, 0, 32), late_store],
        [load, KEYSTORE(0, 1, 0x20), late_store],
        # BASEMUL rules
        [load, HLOAD(1, 0, WORDS), BASEMUL(2, 0, 1), late_store],
        # Slots read before any write of this job
        [load, PMUL(2, 0, 1), late_store],
        [NTT(0), late_store],
        [load, INTT(2), late_store],
        [load, KSTORE(1, 100), late_store],
        [load, store, HSTORE(2, 1, WORDS)],
    ]
    scenario.setup_ring(0, context=8, size=5)
    jobs = []
    for program in programs:
        job = scenario.job(LOG2N, program, q=q)
        scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
        jobs.append(job)

    # BASEMUL after an incomplete transform, with d equal to a source
    for destination in (0, 1):
        program = [load, HLOAD(1, 0, WORDS), NTT(0), NTT(1), BASEMUL(destination, 0, 1),
                   late_store]
        job = scenario.job(LOG2N, program, q=q, layers=LOG2N - 1)
        scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
        jobs.append(job)

    # Buffer bases off 32 bytes where the sum with the offset is aligned, and where not
    base = scenario.allocate(16 * N)
    buffers = [base + 0x10, base + 0x1000, base + 0x2000 + 0x20]
    scenario.place_words(buffers[0] + 0x10, scenario.residues(N, q))
    program = [HLOAD(0, 0, 0x10), HSTORE(0, 1, 0), HSTORE(0, 2, 0), KEYSTORE(0, 2, 0x120),
               HSTORE(0, 1, 0x10)]
    jobs.append(scenario.job(LOG2N, program, q=q, buffers=buffers))

    scenario.submit(0, jobs)
    scenario.wait(0)
