"""Keys loaded per ring, then 16 jobs on them across eight rings and 2 cores."""

from apy_model import programs

SEED = 261
CORES = 2
LANES = 2


def build(scenario):
    programs.resident_key_jobs(scenario, jobs_per_ring=2, log2n=8)
