"""After an HLOAD's error response, a HSTORE waiting behind a KLOAD never issues."""

from apy_model import programs

SEED = 531
CORES = 1
LANES = 2


def build(scenario):
    programs.error_behind_kload(scenario, "hstore")
