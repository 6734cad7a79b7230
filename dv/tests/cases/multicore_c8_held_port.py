"""A job on every core while the host port is held and released, under three traffic profiles.

The testbench's port controls are written on the same clock edges as host
memory answers bursts, so this run also shows that both simulators take them
on the same cycle.
"""

from apy_model import programs

SEED = 265
CORES = 8
LANES = 4

RINGS = 8
LOG2N = 12
ROUNDS = (
    (1, dict(total=16, reads=8)),
    (2, dict(total=12, writes=4, hold_writes=True)),
    (3, dict(total=16, hold_reads=True)),
)


def build(scenario):
    q = scenario.prime(LOG2N + 1, 20, 31)
    for ring in range(RINGS):
        scenario.setup_ring(ring, context=120 + ring, size=3)

    for profile, hold in ROUNDS:
        scenario.memory_profile(profile)
        for ring in range(RINGS):
            scenario.submit(ring, [programs.transform_job(scenario, LOG2N, q=q)])
        for core in range(CORES):
            scenario.poll_core(core, 0x1, 0x1)
        scenario.hold_port(**hold)
        scenario.release_port(spread=200)
        for ring in range(RINGS):
            scenario.wait(ring)
