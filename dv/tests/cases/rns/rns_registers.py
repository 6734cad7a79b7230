"""Registers of the block without contexts or cores, and a ring enabled without CONTEXT."""

from apy_model.block import (CONTEXT, CONTROL, REG_CORE_STATE, REG_ERROR, REG_IRQ_ENABLE,
                             REG_IRQ_STATUS, REG_RELEASE, REG_STATUS, STATUS, ring_register)

SEED = 528


def build(scenario):
    for address in (REG_STATUS, REG_ERROR, REG_RELEASE, REG_CORE_STATE, REG_CORE_STATE + 28):
        scenario.read(address)
    scenario.write(REG_RELEASE, 0x5A)
    scenario.write(REG_ERROR, 0xFFFF_FFFF)
    scenario.read(REG_RELEASE)
    scenario.read(REG_ERROR)

    # CONTEXT takes writes while the ring is disabled and reads zero
    scenario.write(ring_register(6, CONTEXT), 0x77)
    scenario.read(ring_register(6, CONTEXT))
    scenario.setup_ring(6, size=12)
    scenario.write(ring_register(6, CONTEXT), 0x12)
    scenario.read(ring_register(6, STATUS))
    scenario.write(ring_register(6, STATUS), 0x8)
    scenario.read(ring_register(6, STATUS))
    scenario.write(REG_IRQ_ENABLE, 1 << 6)
    scenario.submit(6, [scenario.lincomb(64, scenario.moduli(2))])
    scenario.wait_irq()
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_STATUS, 1 << 6)
    scenario.wait(6)
    scenario.write(ring_register(6, CONTROL), 0)
    scenario.read(ring_register(6, STATUS))
