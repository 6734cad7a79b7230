"""Abort in a job's loads or stores with the next job, in job slot 1, waiting behind it."""

from apy_model import msk_programs

SEED = 746
LANES = 2

DELAYS = (0, 120, 240, 350, 600, 680, 800, 1000)


def build(scenario):
    msk_programs.abort_next_job_script(scenario, DELAYS, (0, 2))
