"""A load from a buffer after a store to it sees the stored data, also after KEYSTORE."""

from apy_model.isa import HLOAD, HSTORE, KEYSTORE, KSTORE, NTT, PADD, PMUL

SEED = 122
CORES = 1
LANES = 2


def order_program(n, line):
    words = 4 * n
    half = words // 2
    return [
        HLOAD(0, 0, 0),
        NTT(0),
        # Store, reload at the same offset, store the copy elsewhere
        HSTORE(0, 0, words),
        HLOAD(1, 0, words),
        HSTORE(1, 1, 0),
        # A second store over the back half of the first one
        PADD(2, 1, 1),
        HSTORE(2, 0, words + half),
        HLOAD(0, 0, words),
        HSTORE(0, 1, words),
        # Key lines out through buffer 2 and straight back
        PMUL(2, 0, 1),
        KSTORE(2, line),
        KEYSTORE(line, 2, 0),
        HLOAD(1, 2, 0),
        HSTORE(1, 1, 2 * words),
    ]


def order_job(scenario, log2n, line, skew):
    n = 1 << log2n
    job = scenario.job(log2n, order_program(n, line), buffer_bytes=16 * n, buffer_skew=skew)

    # Stale values where the stores land, so a load that overtakes a store shows up
    scenario.place_words(job.buffers[0], scenario.residues(2 * n, job.q))
    scenario.place_words(job.buffers[2], scenario.residues(n, job.q))
    return job


def build(scenario):
    scenario.setup_ring(0, context=25, size=2)
    scenario.submit(0, [order_job(scenario, 8, 64, 0),
                        order_job(scenario, 10, 128, 0x7C0)])
    scenario.wait(0)
