"""Random jobs of every operation and size on four rings at once, on disjoint memory."""

SEED = 527
RINGS = (0, 3, 4, 7)
JOBS_PER_RING = 4


def random_job(scenario):
    rng = scenario.rng
    op = int(rng.integers(0, 3))
    n = 64 * int(rng.choice([1, 2, 3, 4, 5, 8]))
    if op == 0:
        terms, limbs = int(rng.integers(1, 9)), int(rng.integers(1, 9))
        moduli = scenario.moduli(terms + limbs, 20, 31)
        return scenario.bconv(n, moduli[:terms], moduli[terms:])
    if op == 1:
        digits, limbs = int(rng.integers(1, 5)), int(rng.integers(1, 5))
        return scenario.ksip(n, scenario.moduli(limbs, 3, 31, two_adicity=1), digits)
    limbs = int(rng.integers(1, 7))
    return scenario.lincomb(n, scenario.moduli(limbs, 3, 31, two_adicity=1),
                            operands=int(rng.integers(1, 3)))


def build(scenario):
    scenario.memory_profile(3)
    for ring in RINGS:
        scenario.setup_ring(ring, size=3)
    for ring in RINGS:
        scenario.submit(ring, [random_job(scenario) for _ in range(JOBS_PER_RING)])
    for ring in RINGS:
        scenario.wait(ring)
