"""KSIP with out0 over the unit's own last a key tile, whose reads are answered 300 cycles after their AR.

The host memory takes a read burst's data when it sends the first beat and
shows a write's data at WLAST, so a write of out0 issued before the a tile's
read is answered would come back as the key.
"""

from apy_model.rns import Group

SEED = 543
N = 128
LATE = 300


def build(scenario):
    scenario.memory_profile(0)
    scenario.data_timing()
    scenario.setup_ring(0, size=2)
    jobs = []
    for digits in (2, 3, 4):
        moduli = scenario.moduli(1)
        keys = scenario.region(N, 2 * digits, 1)
        last_a = keys.limb(2 * digits - 1, 0)
        out1 = scenario.allocate(4 * N)
        output = Group(last_a, 4 * N, out1 - last_a)
        scenario.delay_range(last_a, last_a + 4 * N - 1, LATE)
        jobs.append(scenario.ksip(N, moduli, digits, key_group=keys, output=output))
    scenario.submit(0, jobs)
    scenario.wait(0)
    scenario.clear_delays()
