"""Design-review case 6: one ring never consumes completions while another runs on every core."""

from apy_model.block import CQ_TAIL, SQ_HEAD, ring_register
from apy_model.isa import HLOAD, HSTORE, INTT, NTT

SEED = 270
CORES = 4
LANES = 4

STALLED = 1
BUSY = 2


def build(scenario):
    q = scenario.prime(11, 20, 31)
    scenario.setup_ring(STALLED, context=81, size=1)
    scenario.setup_ring(BUSY, context=82, size=4)

    # Two long jobs fill the stalled ring's two completion entries
    long_program = [HLOAD(0, 0, 0), NTT(0), INTT(0), NTT(0), HSTORE(0, 1, 0)]
    stalled = []
    for _ in range(2):
        job = scenario.job(10, long_program, q=q, tag=0x0DD60001, scale_r_power=1)
        scenario.place_words(job.buffers[0], scenario.residues(1024, q))
        stalled.append(job)
    scenario.submit(STALLED, stalled)
    scenario.poll(ring_register(STALLED, SQ_HEAD), 2, 0xFFFF, 5000)

    # The same two descriptors again, which must wait for free entries
    scenario.submit(STALLED, stalled)

    # Twelve short jobs of the other ring land behind them and all complete
    busy = []
    for _ in range(12):
        job = scenario.job(8, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q, tag=0x0DD60002)
        scenario.place_words(job.buffers[0], scenario.residues(256, q))
        busy.append(job)
    scenario.submit(BUSY, busy)
    scenario.wait(BUSY)
    scenario.wait(STALLED)
    scenario.idle(2000)
    scenario.read(ring_register(STALLED, SQ_HEAD))
    scenario.read(ring_register(STALLED, CQ_TAIL))

    # Consuming both entries lets the waiting pair through
    scenario.consume(STALLED, 2)
    scenario.wait(STALLED)
