"""Slot and buffer fields of 3 in every instruction that uses them, each ILLEGAL after earlier work finishes."""

from apy_model.isa import (BASEMUL, HLOAD, HSTORE, INTT, KEYLOAD, KEYSTORE, KLOAD,
                           KSTORE, NTT, PADD, PMUL, PSUB)

SEED = 119
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N
WORDS = 4 * N


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    load = HLOAD(0, 0, 0)
    load_b = HLOAD(1, 0, WORDS)
    store = HSTORE(0, 1, 0)
    late_store = HSTORE(0, 1, 2 * WORDS)
    programs = [
        [load, store, INTT(3), late_store],
        [load, load_b, PSUB(3, 0, 1), late_store],
        [load, load_b, PSUB(2, 0, 3), late_store],
        [load, load_b, PADD(3, 0, 1), late_store],
        [load, load_b, PMUL(2, 3, 1), late_store],
        [load, store, KLOAD(3, 64), late_store],
        [load, store, KSTORE(3, 64), late_store],
        [load, store, KEYLOAD(64, 3, 0), late_store],
        [load, store, KEYSTORE(64, 3, 0), late_store],
        [load, store, NTT(0), INTT(0), HSTORE(0, 3, 0), late_store],
    ]
    scenario.setup_ring(0, context=12, size=5)
    jobs = []
    for program in programs:
        job = scenario.job(LOG2N, program, q=q)
        scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
        jobs.append(job)

    # BASEMUL with a slot field of 3, after an incomplete transform
    for fields in ((3, 0, 1), (2, 3, 1), (2, 0, 3)):
        program = [load, load_b, NTT(0), NTT(1), BASEMUL(*fields), late_store]
        job = scenario.job(LOG2N, program, q=q, layers=LOG2N - 1)
        scenario.place_words(job.buffers[0], scenario.residues(2 * N, q))
        jobs.append(job)

    for job in jobs:
        scenario.submit(0, [job])
        scenario.wait(0)
