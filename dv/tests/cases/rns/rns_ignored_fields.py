"""Reserved descriptor bits, fields an operation does not use and 64-bit addresses that wrap."""

from apy_model.rns import Group

SEED = 529
N = 128


def build(scenario):
    scenario.setup_ring(0, size=2)
    moduli = scenario.moduli(6)
    junk = Group(0x1234_5678_9ABC_DEF1, 0x11, 0x33)
    bconv = scenario.bconv(N, moduli[:2], moduli[2:], reserved=7)
    bconv.descriptor.groups[1] = junk
    bconv.descriptor.groups[0].poly_stride = 0x55
    bconv.descriptor.groups[2].poly_stride = 0x77
    lincomb = scenario.lincomb(N, moduli[:3], operands=1, reserved=5)
    lincomb.descriptor.groups[1] = junk
    lincomb.descriptor.groups[2].poly_stride = 0x1_0001

    # Group bases just below 2^64 with strides that carry the limbs past it
    source = Group((1 << 64) - 0x1000, 0xF000_1000)
    output = Group((1 << 64) - 0x2000, 0x8000_0000)
    wrapped = scenario.bconv(N, moduli[:2], moduli[2:4], source=source, output=output)
    scenario.submit(0, [bconv, lincomb, wrapped])
    scenario.wait(0)
