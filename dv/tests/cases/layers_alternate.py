"""Layer count changing between jobs on one core that read the same seeds and q."""

import numpy as np

from apy_model import arith
from apy_model.isa import BASEMUL, HLOAD, HSTORE, INTT, NTT, PMUL

SEED = 125
CORES = 1
LANES = 2


def place_seeds(scenario, q, psi, layers):
    address = scenario.allocate(512, align=32)
    filler = scenario.rng.integers(0, q, 128, dtype=np.uint64)
    table_a, table_b = arith.make_seeds(q, psi, layers, filler)
    scenario.place_words(address, np.concatenate([table_a, table_b]))
    return address


def complete_job(scenario, log2n, q, seed_addr):
    n = 1 << log2n
    words = 4 * n
    program = [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        NTT(0),
        NTT(1),
        HSTORE(0, 1, 0),
        PMUL(2, 0, 1),
        INTT(2),
        HSTORE(2, 1, words),
    ]
    job = scenario.job(log2n, program, q=q, seed_addr=seed_addr)
    scenario.place_words(job.buffers[0], scenario.residues(2 * n, q))
    return job


def incomplete_job(scenario, log2n, q, seed_addr):
    n = 1 << log2n
    words = 4 * n
    program = [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        NTT(0),
        NTT(1),
        HSTORE(1, 1, 0),
        BASEMUL(2, 0, 1),
        INTT(2),
        HSTORE(2, 1, words),
    ]
    job = scenario.job(log2n, program, q=q, layers=log2n - 1, seed_addr=seed_addr)
    scenario.place_words(job.buffers[0], scenario.residues(2 * n, q))
    return job


def build(scenario):
    q = scenario.prime(13)
    scenario.setup_ring(0, context=28, size=3)

    # Seeds for L = 8 also give the proper table for L = 7
    psi = arith.root_of_unity(q, 512, scenario.rng)
    seed_addr = place_seeds(scenario, q, psi, 8)
    short = [complete_job(scenario, 8, q, seed_addr),
             incomplete_job(scenario, 8, q, seed_addr),
             complete_job(scenario, 8, q, seed_addr)]

    # Seeds for L = 12, which the L = 10 job reads with its own split
    psi = arith.root_of_unity(q, 8192, scenario.rng)
    seed_addr = place_seeds(scenario, q, psi, 12)
    long = [complete_job(scenario, 10, q, seed_addr),
            complete_job(scenario, 12, q, seed_addr)]
    scenario.submit(0, short + long)
    scenario.wait(0)

    # Where the seeds suit the layer count, the product is the plain one
    for job in short + long[1:]:
        n = job.n
        a = np.frombuffer(scenario.memory.read(job.buffers[0], 4 * n), dtype="<u4")
        b = np.frombuffer(scenario.memory.read(job.buffers[0] + 4 * n, 4 * n), dtype="<u4")
        got = np.frombuffer(scenario.memory.read(job.buffers[1] + 4 * n, 4 * n), dtype="<u4")
        if not np.array_equal(got, negacyclic_product(a, b, q)):
            raise AssertionError(f"product differs at N = {n}, L = {job.descriptor.layers}")


def negacyclic_product(a, b, q):
    n = len(a)
    modulus = np.uint64(q)
    a = a.astype(np.uint64)
    b = b.astype(np.uint64)
    total = np.zeros(2 * n, dtype=np.uint64)
    for i in range(n):
        total[i:i + n] = (total[i:i + n] + a[i] * b % modulus) % modulus
    return ((total[:n] + modulus - total[n:]) % modulus).astype(np.uint32)
