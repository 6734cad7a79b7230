"""Keys loaded per ring, then 64 jobs on them across eight rings and 8 cores."""

from apy_model import programs

SEED = 263
CORES = 8
LANES = 4


def build(scenario):
    programs.resident_key_jobs(scenario, jobs_per_ring=8, log2n=10)
