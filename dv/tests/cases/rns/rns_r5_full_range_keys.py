"""Design-review case R5: KSIP with key words anywhere in 32 bits, on small and large moduli."""

import numpy as np

SEED = 513
N = 64
TOP = (1 << 32) - 1


def build(scenario):
    scenario.setup_ring(0, size=3)
    jobs = []
    for moduli, digits in (([3], 1), ([3, 5, 7, 17], 16), (scenario.moduli(3), 16),
                           ([2147483647, 3, 2147483629], 4)):
        d = [[scenario.words(N) for _ in moduli] for _ in range(digits)]
        keys = [[[scenario.words(N) for _ in moduli] for _ in range(digits)] for _ in range(2)]
        # Every product at its largest in the first coefficients
        for j in range(digits):
            for m in range(len(moduli)):
                d[j][m][:8] = TOP
                keys[0][j][m][:8] = TOP
                keys[1][j][m][:4] = TOP
                keys[1][j][m][4:8] = np.uint64(moduli[m])
        jobs.append(scenario.ksip(N, moduli, digits, d=d, keys=keys))
    scenario.submit(0, jobs)
    scenario.wait(0)
