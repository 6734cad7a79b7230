"""A key fault and a DMA fault or bus error of one job reaching the sequencer in the same cycle.

Each round runs HLOAD s0, answered after a fixed HOLD cycles, then a DMA
instruction, then a KLOAD into s0 of lines the other context owns. The KLOAD
waits for the HLOAD (both write s0), so its fault arrives at a fixed time,
while the DMA instruction's response comes one cycle later in each round and
moves its notice across that cycle. The testbench counts the cycles in which
both reach the sequencer, and each sweep must show at least one.

In the first sweep the DMA instruction is an HSTORE of s2, which a KLOAD of
the job's own lines fills, and it meets SLVERR. Its write response comes
back well after the KLOAD into s0 has issued, so the KLOAD's
faults count in every round and the completion is BUS_ERROR at the HSTORE.
In the second it is a KEYSTORE of other-context lines above the KLOAD's: the
first faulting line is the KEYSTORE's, the earlier instruction, though the
KLOAD's lines are lower.

An HLOAD's bus error and a KLOAD's fault did not meet in a sweep like these:
both land in the scratchpad through the mover, which takes their words in
turns, and their notices came an odd number of cycles apart. A key
instruction ahead of the DMA instruction cannot meet it either, because
issue is in order and the DMA's notice comes back later than the key port's.
"""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD

SEED = 160
CORES = 1
LANES = 2

LOG2N = 6
N = 1 << LOG2N
OWNER = 51
OTHER = 52
RING = 0
OTHER_RING = 1
HIGH_LINE = 200
LOW_LINE = 100
HOLD = 40

OWN_LINE = 300

# Program, whose HLOAD reads buffer 2, the buffer answered late, the buffer
# in error, KLOADs issued past the bus error, delays swept
SWEEPS = (
    ([HLOAD(0, 2, 0), KLOAD(2, OWN_LINE), HSTORE(2, 1, 0), KLOAD(0, HIGH_LINE)], 1, 1, 1,
     range(4, 24)),
    ([HLOAD(0, 2, 0), KEYSTORE(HIGH_LINE, 1, 0), KLOAD(0, LOW_LINE)], 1, None, 0,
     range(26, 46)),
)


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.memory_profile(0)
    scenario.setup_ring(OTHER_RING, context=OTHER, size=2)
    scenario.setup_ring(RING, context=OWNER, size=7)

    # The other context owns both line ranges, the job's own context a third
    keys = scenario.job(LOG2N, [KEYLOAD(HIGH_LINE, 0, 0), KEYLOAD(LOW_LINE, 0, 0)], q=q)
    scenario.place_words(keys.buffers[0], scenario.residues(N, q))
    scenario.submit(OTHER_RING, [keys])
    scenario.wait(OTHER_RING)
    own = scenario.job(LOG2N, [KEYLOAD(OWN_LINE, 0, 0)], q=q)
    scenario.place_words(own.buffers[0], scenario.residues(N, q))
    scenario.submit(RING, [own])
    scenario.wait(RING)

    for program, late, failing, past_error, delays in SWEEPS:
        scenario.clear_meetings()
        for delay in delays:
            job = scenario.job(LOG2N, program, q=q)
            scenario.place_words(job.buffers[2], scenario.residues(N, q))
            if failing is not None:
                low = job.buffers[failing]
                scenario.error_range(low, low + 4 * N - 1, 2)
            scenario.clear_delays()
            scenario.delay_range(job.buffers[2], job.buffers[2] + 4 * N - 1, HOLD)
            low = job.buffers[late]
            scenario.delay_range(low, low + 4 * N - 1, delay)
            scenario.submit(RING, [job], past_error=past_error)
            scenario.wait(RING)
        scenario.expect_meeting()
    scenario.clear_delays()
