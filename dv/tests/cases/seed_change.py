"""Seeds rewritten in host memory between two jobs: each job transforms with its own seeds."""

import numpy as np

from apy_model import arith, programs
from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE

SEED = 123
CORES = 1
LANES = 2

LOG2N = 8
N = 1 << LOG2N
# A 128-point store moves exactly the 512 bytes of both seed tables.
WRITER_LOG2N = 7
WRITER_N = 1 << WRITER_LOG2N
KEY_LINE = 300


def seed_image(scenario, q, psi):
    filler = scenario.rng.integers(0, q, 128, dtype=np.uint64)
    table_a, table_b = arith.make_seeds(q, psi, LOG2N, filler)
    return np.concatenate([table_a, table_b])


def writer_job(scenario, q, program, image, seed_addr):
    source = scenario.allocate(16 * WRITER_N)
    spare = scenario.allocate(16 * WRITER_N)
    scenario.place_words(source, image)
    return scenario.job(WRITER_LOG2N, program, q=q, buffers=[source, seed_addr, spare])


def transform_job(scenario, q, psi, seed_addr, values):
    job = scenario.job(LOG2N, programs.transform_program(N), q=q, psi=psi, seed_addr=seed_addr,
                       scale_r_power=1)
    scenario.place_words(job.buffers[0], values)
    return job


def run(scenario, job):
    scenario.submit(0, [job])
    scenario.wait(0)


def build(scenario):
    q = scenario.prime(LOG2N + 1, 16, 31)
    first = arith.root_of_unity(q, 2 * N, scenario.rng)
    roots = [first, pow(first, 3, q), pow(first, 5, q)]
    seed_addr = scenario.allocate(512, align=64)
    scenario.place_words(seed_addr, seed_image(scenario, q, roots[0]))
    values = scenario.residues(N, q)
    scenario.setup_ring(0, context=26, size=3)
    transforms = []

    # First seeds, as placed
    transforms.append(transform_job(scenario, q, roots[0], seed_addr, values))
    run(scenario, transforms[-1])

    # A job stores the second seeds over the first ones
    program = [HLOAD(0, 0, 0), HSTORE(0, 1, 0)]
    run(scenario, writer_job(scenario, q, program, seed_image(scenario, q, roots[1]), seed_addr))
    transforms.append(transform_job(scenario, q, roots[1], seed_addr, values))
    run(scenario, transforms[-1])

    # Third seeds through key memory and KEYSTORE
    program = [KEYLOAD(KEY_LINE, 0, 0), KEYSTORE(KEY_LINE, 1, 0)]
    run(scenario, writer_job(scenario, q, program, seed_image(scenario, q, roots[2]), seed_addr))
    transforms.append(transform_job(scenario, q, roots[2], seed_addr, values))
    run(scenario, transforms[-1])

    # Each forward transform must be the true one for its own root
    for root, job in zip(roots, transforms):
        expect = arith.ntt(values, arith.zeta_direct(q, root, LOG2N), q, LOG2N)
        got = np.frombuffer(scenario.memory.read(job.buffers[1], 4 * N), dtype="<u4")
        if not np.array_equal(got.astype(np.uint64), expect):
            raise AssertionError("a transform did not use its own seeds")
