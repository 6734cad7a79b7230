"""Register fields, refused configuration writes and pointer clearing on enable."""

from apy_model.block import (CONTEXT, CONTROL, CQ_BASE_HI, CQ_BASE_LO, CQ_HEAD,
                             CQ_TAIL, REG_CONFIG, REG_CORE_STATE, REG_ERROR, REG_ID,
                             REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_RELEASE, REG_STATUS,
                             SIZE, SQ_BASE_HI, SQ_BASE_LO, SQ_HEAD, SQ_TAIL, STATUS,
                             ring_register)
from apy_model.isa import HLOAD, HSTORE, NTT

SEED = 118
CORES = 1
LANES = 2


def build(scenario):
    ring = 3

    def reg(offset):
        return ring_register(ring, offset)

    # Reset values and read-only registers
    for address in (REG_STATUS, REG_ERROR, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_RELEASE,
                    REG_CORE_STATE):
        scenario.read(address)
    for offset in (SQ_BASE_LO, SQ_BASE_HI, CQ_BASE_LO, CQ_BASE_HI, SIZE, CONTEXT, CONTROL,
                   STATUS, SQ_TAIL, SQ_HEAD, CQ_TAIL, CQ_HEAD):
        scenario.read(reg(offset))
    scenario.write(REG_ID, 0)
    scenario.write(REG_CONFIG, 0)
    scenario.read(REG_ID)
    scenario.read(REG_CONFIG)

    # Field widths
    scenario.write(reg(SQ_BASE_LO), 0x1234567F)
    scenario.write(reg(SQ_BASE_HI), 0xDEADBEEF)
    scenario.write(reg(CQ_BASE_LO), 0x8765437F)
    scenario.write(reg(CQ_BASE_HI), 0x00000001)
    scenario.write(reg(SIZE), 0xFFFFFFF5)
    scenario.write(reg(CONTEXT), 0x1FF)
    scenario.write(REG_IRQ_ENABLE, 0xFFFFFFFF)
    for offset in (SQ_BASE_LO, SQ_BASE_HI, CQ_BASE_LO, CQ_BASE_HI, SIZE, CONTEXT):
        scenario.read(reg(offset))
    scenario.read(REG_IRQ_ENABLE)
    scenario.write(REG_IRQ_ENABLE, 0)

    # Unmapped addresses
    for address in (0x01C, 0x0FC, reg(0x30), reg(0x3C), 0x2FC, 0xFFC):
        scenario.write(address, 0xFFFFFFFF)
        scenario.read(address)

    # Enable refused for SIZE outside 1 to 12 and for context 0
    for size, context in ((13, 5), (0, 5), (15, 5), (2, 0)):
        scenario.write(reg(SIZE), size)
        scenario.write(reg(CONTEXT), context)
        scenario.write(reg(CONTROL), 1)
        scenario.read(reg(STATUS))
        scenario.read(reg(CONTROL))
        scenario.write(reg(STATUS), 0x8)
        scenario.read(reg(STATUS))

    # A proper ring, then configuration writes while it is enabled
    scenario.setup_ring(ring, context=13, size=2)
    scenario.read(reg(CONTROL))
    for offset, value in ((SIZE, 5), (CONTEXT, 14), (SQ_BASE_LO, 0), (CQ_BASE_HI, 7)):
        scenario.write(reg(offset), value)
        scenario.read(reg(offset))
        scenario.read(reg(STATUS))
        scenario.write(reg(STATUS), 0x8)

    # One job, then disable and enable again, which clears the pointers
    q = scenario.prime(7)
    job = scenario.job(6, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(64, q))
    scenario.submit(ring, [job, job])
    scenario.wait(ring)

    # Setting ENABLE again on the enabled ring changes nothing
    scenario.write(reg(CONTROL), 1)
    for offset in (STATUS, SQ_TAIL, SQ_HEAD, CQ_TAIL, CQ_HEAD):
        scenario.read(reg(offset))

    # Read-only registers and fields ignore writes
    for offset in (SQ_HEAD, CQ_TAIL):
        scenario.write(reg(offset), 0xFFFF)
        scenario.read(reg(offset))
    scenario.write(reg(STATUS), 0x17)
    scenario.read(reg(STATUS))
    scenario.write(REG_STATUS, 0xFFFFFFFF)
    scenario.read(REG_STATUS)

    # Core 0 is idle, cores past CORES read zero
    scenario.read(REG_CORE_STATE, 0x11)
    for core in range(1, 16):
        scenario.write(REG_CORE_STATE + 4 * core, 0xFFFFFFFF)
        scenario.read(REG_CORE_STATE + 4 * core)

    scenario.consume(ring, 1)
    scenario.disable_ring(ring)
    for offset in (SQ_TAIL, SQ_HEAD, CQ_TAIL, CQ_HEAD, CONTROL):
        scenario.read(reg(offset))
    scenario.enable_ring(ring)
    for offset in (SQ_TAIL, SQ_HEAD, CQ_TAIL, CQ_HEAD):
        scenario.read(reg(offset))
    scenario.disable_ring(ring)
