"""Mixed program at N = 256: transfers, three transforms and pointwise operations."""

from apy_model import programs

SEED = 102
CORES = 1
LANES = 2


def build(scenario):
    scenario.setup_ring(0, context=1, size=2)
    # Buffers above 4 GiB and off a 4 KiB boundary, so bursts must split
    scenario.next_free = 0x1_2000_0000
    job = programs.mixed_job(scenario, 8, buffer_skew=0x7C0)
    scenario.submit(0, [job])
    scenario.wait(0)
