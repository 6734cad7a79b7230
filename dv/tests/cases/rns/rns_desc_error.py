"""DESC_ERROR for each descriptor rule, each followed by a good job of the same kind."""

from apy_model.rns import Group

SEED = 519
N = 64


def build(scenario):
    scenario.setup_ring(0, size=6)
    moduli = scenario.moduli(6)
    odd = 0x1000_0080
    cases = [
        scenario.lincomb(N, moduli[:2], op=0),
        scenario.lincomb(N, moduli[:2], op=4),
        scenario.lincomb(N, moduli[:2], op=15),
        scenario.lincomb(N, moduli[:2], tiles=0),
        scenario.lincomb(N, moduli[:2], tiles=1025),
        scenario.lincomb(N, moduli[:2], tiles=2047),
        scenario.lincomb(N, moduli[:2], terms=0),
        scenario.lincomb(N, moduli[:2], terms=3),
        scenario.lincomb(N, moduli[:2], limbs=0),
        scenario.lincomb(N, moduli[:2], limbs=65),
        scenario.bconv(N, moduli[:2], moduli[2:], terms=33),
        scenario.bconv(N, moduli[:2], moduli[2:], terms=63),
        scenario.bconv(N, moduli[:2], moduli[2:], limbs=0),
        scenario.bconv(N, moduli[:2], moduli[2:], limbs=127),
        scenario.ksip(N, moduli[:2], 1, terms=17),
        scenario.ksip(N, moduli[:2], 1, terms=0),
        scenario.ksip(N, moduli[:2], 1, limbs=65),
        scenario.lincomb(N, moduli[:2], table_addr=odd),
        scenario.lincomb(N, moduli[:2], table_addr=0x1_0000_0000_0010),
        scenario.bconv(N, moduli[:2], moduli[2:], source=Group(odd, 4 * N), place=False),
        scenario.bconv(N, moduli[:2], moduli[2:], source=scenario.region(N, 1, 2, limb_stride=0x140)),
        scenario.bconv(N, moduli[:2], moduli[2:], output=Group(odd, 4 * N)),
        scenario.bconv(N, moduli[:2], moduli[2:], output=scenario.region(N, 1, 4, limb_stride=0x108)),
        scenario.lincomb(N, moduli[:2], operands=2,
                         source=scenario.region(N, 2, 2, poly_stride=0x2_0040)),
        scenario.ksip(N, moduli[:2], 2, digit_group=scenario.region(N, 2, 2, poly_stride=0x880)),
        scenario.ksip(N, moduli[:2], 2, key_group=scenario.region(N, 4, 2, limb_stride=0x180)),
        scenario.ksip(N, moduli[:2], 2, key_group=scenario.region(N, 4, 2, poly_stride=0x480)),
        scenario.ksip(N, moduli[:2], 2, output=scenario.region(N, 2, 2, poly_stride=0x410)),
        scenario.ksip(N, moduli[:2], 1, output=Group(odd, 4 * N, 8 * N)),
    ]
    good = [scenario.lincomb(N, moduli[:2]), scenario.bconv(N, moduli[:2], moduli[2:]),
            scenario.ksip(N, moduli[:2], 2)]
    jobs = []
    for index, job in enumerate(cases):
        jobs.append(job)
        if index % 4 == 3:
            jobs.append(good.pop(0) if good else scenario.lincomb(N, moduli[:3]))
    jobs += good
    for start in range(0, len(jobs), 16):
        scenario.submit(0, jobs[start:start + 16])
        scenario.wait(0)
