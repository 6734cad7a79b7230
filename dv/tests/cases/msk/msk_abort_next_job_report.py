"""Abort every 10 cycles through a job's loads and stores with the next job, in job slot 0, waiting behind it."""

from apy_model import msk_programs

SEED = 749
LANES = 2

# Cycles from the running job's first data read: 0 to 350 in its loads and
# first store, 600 to 1,000 in its last store
DELAYS = tuple(range(0, 351, 10)) + tuple(range(600, 1001, 10))


def build(scenario):
    msk_programs.abort_next_job_script(scenario, DELAYS, (1, 3))
