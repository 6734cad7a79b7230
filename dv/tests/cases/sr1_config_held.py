"""Second-review case 1: configuration writes and a release refused while a fetched job is held."""

from apy_model.block import (CONTEXT, CONTROL, REG_CORE_STATE, REG_ERROR, REG_RELEASE,
                             SIZE, SQ_BASE_LO, STATUS, ring_register)
from apy_model.isa import HLOAD, HSTORE, INTT, NTT

SEED = 271
CORES = 1
LANES = 2

RUNNING = 0
HELD = 1
RUNNING_CONTEXT = 91
HELD_CONTEXT = 92


def build(scenario):
    q = scenario.prime(11, 20, 31)
    scenario.setup_ring(RUNNING, context=RUNNING_CONTEXT, size=2)
    scenario.setup_ring(HELD, context=HELD_CONTEXT, size=2)

    def reg(offset):
        return ring_register(HELD, offset)

    # A long job runs on the only core, the other ring's job waits as pending
    program = [HLOAD(0, 0, 0), NTT(0), INTT(0), NTT(0), INTT(0), HSTORE(0, 1, 0)]
    running = scenario.job(10, program, q=q, scale_r_power=1)
    scenario.place_words(running.buffers[0], scenario.residues(1024, q))
    scenario.submit(RUNNING, [running])
    scenario.poll_core(0, 0x01, 0x0F)
    held = scenario.job(6, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q)
    scenario.place_words(held.buffers[0], scenario.residues(64, q))
    scenario.submit(HELD, [held])
    scenario.poll_core(0, 0x30, 0xF0)
    scenario.hold(HELD)
    scenario.read(REG_CORE_STATE, expect=0x1 | 0x10 | HELD << 5 | RUNNING_CONTEXT << 8
                  | HELD_CONTEXT << 16)

    # Disabled but not idle: every configuration write and enable is refused
    scenario.write(reg(CONTROL), 0)
    scenario.read(reg(STATUS))
    for offset, value in ((CONTEXT, 93), (SIZE, 3), (SQ_BASE_LO, 0x4000), (CONTROL, 1)):
        scenario.write(reg(offset), value)
        scenario.read(reg(STATUS))
        scenario.read(reg(offset))
        scenario.write(reg(STATUS), 0x8)

    # Releasing the held job's context is refused too
    scenario.release(HELD_CONTEXT)
    scenario.read(REG_ERROR)
    scenario.write(REG_ERROR, 1)
    scenario.read(REG_RELEASE)

    # Once the held job's completion is written the ring takes a new context
    scenario.wait(RUNNING)
    scenario.wait(HELD)
    scenario.write(reg(CONTEXT), 93)
    scenario.read(reg(CONTEXT))
    scenario.read(reg(STATUS))
    scenario.release(HELD_CONTEXT)
    scenario.wait_release()
    scenario.read(REG_ERROR)
    scenario.read(REG_RELEASE)
