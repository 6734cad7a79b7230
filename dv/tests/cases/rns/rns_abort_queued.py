"""Abort of a ring whose fetched jobs wait behind another ring's long job, and of jobs just queued."""

from apy_model.block import SQ_HEAD, ring_register

SEED = 525
N = 4096
RUNNING = 1
ABORTED = 2


def build(scenario):
    moduli = scenario.moduli(12)
    scenario.memory_profile(2)
    for queued_only in (False, True):
        scenario.setup_ring(RUNNING, size=2)
        scenario.setup_ring(ABORTED, size=2)
        # About 20,000 cycles of BCONV on the other ring, so the queued jobs cannot end first
        scenario.submit(RUNNING, [scenario.bconv(N, moduli[:4], moduli[4:])])
        queued = [scenario.lincomb(256, moduli[:2]), scenario.ksip(256, moduli[:2], 2),
                  scenario.bconv(256, moduli[:2], moduli[2:6])]
        if queued_only:
            scenario.submit(ABORTED, queued, fate="abort", partial=True, maybe=True)
            scenario.abort(ABORTED)
            scenario.wait_idle(ABORTED)
        else:
            scenario.submit(ABORTED, queued, fate="abort", partial=True)
            scenario.poll(ring_register(ABORTED, SQ_HEAD), 3, 0xFFFF, 5000)
            scenario.abort(ABORTED)
            scenario.wait(ABORTED)
        scenario.wait(RUNNING)
        scenario.disable_ring(RUNNING)

    # The aborted ring runs again
    scenario.setup_ring(ABORTED, size=2)
    scenario.submit(ABORTED, [scenario.lincomb(256, moduli[:3])])
    scenario.wait(ABORTED)
