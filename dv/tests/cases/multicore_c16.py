"""Keys loaded per ring, then 64 jobs on them across eight rings and 16 cores."""

from apy_model import programs

SEED = 264
CORES = 16
LANES = 4


def build(scenario):
    programs.resident_key_jobs(scenario, jobs_per_ring=8, log2n=8)
