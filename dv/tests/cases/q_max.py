"""Largest modulus below 2^31 that serves N = 4,096, with inputs 0 and q - 1."""

from apy_model import arith, programs

SEED = 105
CORES = 1
LANES = 2


def build(scenario):
    q = arith.largest_ntt_prime(13)
    scenario.setup_ring(0, context=2, size=3)
    jobs = [programs.mixed_job(scenario, 6, q=q, input_pattern=pattern)
            for pattern in ("zero", "max", "extremes")]
    jobs.append(programs.mixed_job(scenario, 10, q=q, input_pattern="extremes"))
    scenario.submit(0, jobs)
    scenario.wait(0)
