"""The response codes the other bus-error tests leave out, on each read and write kind.

HLOAD and program beats answer DECERR, seeds SLVERR, a descriptor beat SLVERR
and a completion write DECERR.
"""

from apy_model import programs
from apy_model.block import REG_IRQ_STATUS, RINGS, SQ_HEAD, STATUS, ring_register
from apy_model.isa import HLOAD, HSTORE, INTT, NTT, PADD

SEED = 414
CORES = 1
LANES = 2

LOG2N = 8
N = 1 << LOG2N
WORDS = 4 * N
JOB_RING = 1
RING = 6
SLVERR = 2
DECERR = 3


def small_job(scenario, q):
    job = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), PADD(1, 0, 0), HSTORE(1, 1, 0)], q=q)
    scenario.place_words(job.buffers[0], scenario.residues(N, q))
    return job


def build(scenario):
    q = scenario.prime(LOG2N + 1)
    scenario.setup_ring(JOB_RING, context=71, size=3)

    # HLOAD, DECERR on its first beat
    hload = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q)
    scenario.place_words(hload.buffers[0], scenario.residues(N, q))
    scenario.error_range(hload.buffers[0], hload.buffers[0] + 31, DECERR)

    # Seeds, SLVERR on the first beat of table A
    seed = scenario.job(LOG2N, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q)
    scenario.place_words(seed.buffers[0], scenario.residues(N, q))
    scenario.error_range(seed.descriptor.seed_addr, seed.descriptor.seed_addr + 31, SLVERR)

    # Program, DECERR on its first beat
    program = [HLOAD(0, 0, 0), NTT(0), INTT(0), PADD(1, 0, 0), HSTORE(1, 1, 0)]
    fetch = scenario.job(LOG2N, program, q=q)
    scenario.place_words(fetch.buffers[0], scenario.residues(N, q))
    prog = fetch.descriptor.prog_addr
    scenario.error_range(prog, prog + 31, DECERR)

    clean = programs.transform_job(scenario, LOG2N, q=q)
    scenario.submit(JOB_RING, [hload, seed, fetch, clean])
    scenario.wait(JOB_RING)

    completion_bit = 1 << RING
    error_bit = 1 << (RINGS + RING)

    # Descriptor, SLVERR on the first beat of entry 2
    scenario.comment("descriptor read error")
    scenario.setup_ring(RING, context=72, size=2)
    entry = scenario.queue_base[RING] + 2 * 64
    scenario.error_range(entry, entry + 31, SLVERR)
    scenario.submit(RING, [small_job(scenario, q) for _ in range(3)])
    scenario.wait(RING)
    scenario.read(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.read(ring_register(RING, SQ_HEAD))
    scenario.write(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.disable_ring(RING)

    # Completion, DECERR on entry 0; the job's own stores are intact
    scenario.comment("completion write error")
    scenario.setup_ring(RING, context=72, size=2)
    cq_base = scenario.block.rings[RING].cq_base
    scenario.error_range(cq_base, cq_base + 31, DECERR)
    scenario.submit(RING, [small_job(scenario, q)])
    scenario.wait(RING)
    scenario.read(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.read(ring_register(RING, STATUS))
    scenario.submit(RING, [small_job(scenario, q)])
    scenario.idle(2000)
    scenario.read(ring_register(RING, SQ_HEAD))
    scenario.write(REG_IRQ_STATUS, completion_bit | error_bit)
    scenario.disable_ring(RING)
