"""Moduli just below 2^31 with data words 0, p - 1 and 2^32 - 1, in every operation."""

import numpy as np

SEED = 507
N = 256
# The largest primes below 2^31
MODULI = [2147483647, 2147483629, 2147483587, 2147483579, 2147483563, 2147483549]


def extremes(scenario, p, count=N):
    return scenario.rng.choice(np.array([0, p - 1, (1 << 32) - 1], dtype=np.uint64), count)


def build(scenario):
    scenario.setup_ring(0, size=2)
    sources, targets = MODULI[:2], MODULI[2:]
    x = [extremes(scenario, q) for q in sources]
    bconv = scenario.bconv(N, sources, targets, x=x)

    d = [[extremes(scenario, p) for p in MODULI] for _ in range(3)]
    keys = [[[extremes(scenario, p) % np.uint64(p) for p in MODULI] for _ in range(3)]
            for _ in range(2)]
    ksip = scenario.ksip(N, MODULI, 3, d=d, keys=keys)

    u = [p - 1 for p in MODULI]
    v = [p - 2 for p in MODULI]
    a = [extremes(scenario, p) for p in MODULI]
    b = [extremes(scenario, p) for p in MODULI]
    lincomb = scenario.lincomb(N, MODULI, a=a, b=b, u=u, v=v)
    scenario.submit(0, [bconv, ksip, lincomb])
    scenario.wait(0)
