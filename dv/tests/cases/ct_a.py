"""Constant-time pair, variant a: public fields as in ct_b, other coefficient, seed and key data."""

from apy_model import programs

# Both variants share the seed, so the testbench's timing profile matches too.
SEED = 130
CORES = 1
LANES = 2


def build(scenario):
    scenario.setup_ring(0, context=29, size=2)
    scenario.submit(0, programs.constant_time_jobs(scenario, 0))
    scenario.wait(0)
