"""Reset in mid-job with bursts in flight, a register access in the first cycle after it, then new jobs."""

from apy_model.block import REG_IRQ_ENABLE, REG_STATUS, SQ_BASE_LO, ring_register

SEED = 526
N = 2048


def build(scenario):
    moduli = scenario.moduli(12)
    scenario.memory_profile(1)
    for delay, hold in ((3000, False), (800, True)):
        scenario.setup_ring(0, size=2)
        scenario.setup_ring(3, size=2)
        scenario.submit(0, [scenario.bconv(N, moduli[:4], moduli[4:])], fate="reset",
                        partial=True)
        scenario.submit(3, [scenario.ksip(N, moduli[:2], 2)], fate="reset", partial=True,
                        maybe=True)
        scenario.idle(delay)
        if hold:
            scenario.hold_port(total=6, reads=2, writes=1)
        scenario.reset(identity=False)
        if hold:
            scenario.write_with_read(ring_register(0, SQ_BASE_LO), scenario.allocate(4096),
                                     REG_STATUS)
        else:
            scenario.write_with_read(REG_IRQ_ENABLE, 0xFF, ring_register(3, SQ_BASE_LO))
        scenario.check_identity()

        # New jobs on the reset block
        scenario.setup_ring(0, size=2)
        scenario.submit(0, [scenario.lincomb(256, moduli[:3]), scenario.ksip(256, moduli[:2], 2)])
        scenario.wait(0)
        scenario.disable_ring(0)
