"""Design-review case R2: KSIP with D = 1, 3 and 16, strides above N words and unequal per group."""

from apy_model.rns import Group

SEED = 512
N = 128


def build(scenario):
    scenario.setup_ring(0, size=3)
    jobs = []
    for digits, limbs in ((1, 3), (3, 4), (16, 2)):
        moduli = scenario.moduli(limbs)
        # Limb and polynomial strides of each group, in bytes, all above 4N
        digit_group = scenario.region(N, digits, limbs, limb_stride=0x900,
                                      poly_stride=0x900 * limbs + 0x300)
        key_group = scenario.region(N, 2 * digits, limbs, limb_stride=0xD00,
                                    poly_stride=0x11_0000)
        output = scenario.region(N, 2, limbs, limb_stride=0x1_0200, poly_stride=0x4_0100)
        jobs.append(scenario.ksip(N, moduli, digits, digit_group=digit_group,
                                  key_group=key_group, output=output))
    # Key polynomials interleaved with the digits' limbs: digit and key group share a base
    moduli = scenario.moduli(2)
    shared = scenario.region(N, 7, 2, limb_stride=0x600, poly_stride=0xC00)
    digits = Group(shared.base, 0x600, 0x1800)
    keys = Group(shared.base + 0x200, 0x600, 0xC00)
    jobs.append(scenario.ksip(N, moduli, 3, digit_group=digits, key_group=keys))
    scenario.submit(0, jobs)
    scenario.wait(0)
