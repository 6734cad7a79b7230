"""Incomplete transforms and BASEMUL, Kyber's q = 3329 at N = 256 and random q."""

import numpy as np

from apy_model.isa import BASEMUL, HLOAD, HSTORE, INTT, NTT

SEED = 106
CORES = 1
LANES = 2

KYBER_Q = 3329
KYBER_ROOT = 17


def negacyclic_product(a, b, q):
    n = len(a)
    full = np.zeros(2 * n, dtype=object)
    for i in range(n):
        full[i:i + n] += int(a[i]) * b.astype(object)
    return np.array([(full[i] - full[i + n]) % q for i in range(n)], dtype=np.uint64)


def basemul_job(scenario, log2n, **options):
    n = 1 << log2n
    words = 4 * n
    program = [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        NTT(0),
        NTT(1),
        HSTORE(0, 1, 0),
        BASEMUL(2, 0, 1),
        HSTORE(2, 1, words),
        INTT(2),
        HSTORE(2, 1, 2 * words),
    ]
    job = scenario.job(log2n, program, layers=log2n - 1, **options)
    a = scenario.residues(n, job.q)
    b = scenario.residues(n, job.q)
    scenario.place_words(job.buffers[0], a)
    scenario.place_words(job.buffers[0] + words, b)
    return job, a, b


def build(scenario):
    scenario.setup_ring(0, context=3, size=2)
    cases = [basemul_job(scenario, 8, q=KYBER_Q, psi=KYBER_ROOT),
             basemul_job(scenario, 6),
             basemul_job(scenario, 10)]
    scenario.submit(0, [job for job, _, _ in cases])
    scenario.wait(0)

    # The last store must be the plain product, as a cross-check of the model
    for job, a, b in cases:
        n = job.n
        address = job.buffers[1] + 8 * n
        result = np.frombuffer(scenario.memory.read(address, 4 * n), dtype="<u4")
        if not np.array_equal(result.astype(np.uint64), negacyclic_product(a, b, job.q)):
            raise AssertionError(f"BASEMUL path differs from the product at N = {n}")
