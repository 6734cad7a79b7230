"""Cores busy with 64 short jobs at N = 256 on resident keys, 16 cores."""

from apy_model import programs

SEED = 435
CORES = 16
LANES = 4


def build(scenario):
    scenario.memory_profile(3)
    programs.resident_key_jobs(scenario, jobs_per_ring=8, log2n=8)
