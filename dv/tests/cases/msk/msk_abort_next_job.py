"""Abort in a job's loads or stores with the next job, in job slot 0, waiting behind it."""

from apy_model import msk_programs

SEED = 745
LANES = 2

# Cycles from the running job's first data read: in its loads and first
# store, then in its last store and while that waits for its responses
DELAYS = (0, 70, 140, 210, 280, 350, 600, 640, 680, 720, 800, 900, 1000)


def build(scenario):
    msk_programs.abort_next_job_script(scenario, DELAYS, (1, 3))
