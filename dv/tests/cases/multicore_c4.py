"""Keys loaded per ring, then 32 jobs on them across eight rings and 4 cores."""

from apy_model import programs

SEED = 262
CORES = 4
LANES = 4


def build(scenario):
    programs.resident_key_jobs(scenario, jobs_per_ring=4, log2n=8)
