"""A bus error and an illegal instruction in one job: BUS_ERROR with the failing instruction's index."""

from apy_model import msk_programs
from apy_model.msk import HLOAD, HSTORE, NTT, PADD, RAW

SEED = 748
LANES = 2
LOG2N = 8
N = 1 << LOG2N
Q = 8380417

# Instructions after the failing store: the illegal one may be refused
# before the store's error response comes back
TAILS = ([RAW(0x00)], [RAW(0x06)], [NTT(2)], [PADD(1, 0, 0), RAW(0x00)])


def good(scenario):
    return msk_programs.every_operation_job(scenario, LOG2N, q=Q)


def build(scenario):
    scenario.memory_profile(0)
    scenario.setup_ring(0, size=6)
    scenario.reseed_interval(3)
    jobs = [good(scenario)]

    # One write burst of the store answered with an error, in share 0 or 1
    for share, response in ((0, 2), (1, 3), (0, 3), (1, 2)):
        for tail in TAILS:
            job = scenario.masked_job(LOG2N, [HLOAD(0, 0), HSTORE(0, 1)] + tail, q=Q)
            scenario.place_secret(job, 0, 0, scenario.residues(N, Q))
            burst = job.buffers[1] + share * job.descriptor.share_offset + 512 * share
            scenario.error_range(burst, burst + 511, response)
            jobs += [job, good(scenario)]

    # A data read error ahead of an illegal instruction
    job = scenario.masked_job(LOG2N, [HLOAD(0, 0), RAW(0x00)], q=Q)
    scenario.place_secret(job, 0, 0, scenario.residues(N, Q))
    scenario.error_range(job.buffers[0] + 32, job.buffers[0] + 63, 2)
    jobs += [job, good(scenario)]

    scenario.submit(0, jobs)
    scenario.wait(0)
