"""FENCE: a job reads what the job before it wrote, on one ring and across two rings."""

from apy_model.block import SQ_HEAD, ring_register
from apy_model.rns import Group

SEED = 514
N = 256


def chain(scenario, moduli):
    """A LINCOMB, then a fenced LINCOMB over its output, then a fenced BCONV over that."""
    first = scenario.lincomb(N, moduli)
    second = scenario.lincomb(N, moduli, operands=1, source=first.groups[2], place=False,
                              fence=True)
    out = second.groups[2]
    third = scenario.bconv(N, moduli, scenario.moduli(3, exclude=moduli),
                           source=Group(out.base, out.limb_stride), place=False, fence=True)
    return first, second, third


def build(scenario):
    for ring in (0, 1):
        scenario.setup_ring(ring, size=2)
    moduli = scenario.moduli(3)

    # One ring
    scenario.submit(0, list(chain(scenario, moduli)))
    scenario.wait(0)

    # Writer on ring 0, fenced readers on ring 1 rung once the writer is fetched
    first, second, third = chain(scenario, moduli)
    scenario.submit(0, [first])
    scenario.poll(ring_register(0, SQ_HEAD), 4, 0xFFFF, 2000)
    scenario.submit(1, [second, third])
    scenario.wait(0)
    scenario.wait(1)
