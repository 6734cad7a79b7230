"""Descriptors refused with DESC_ERROR, then valid jobs at the limits of q and L."""

from apy_model.isa import HLOAD, HSTORE, INTT, NTT, PADD, PMUL, PSUB

SEED = 109
CORES = 1
LANES = 2


def pointwise_program(n):
    return [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, 4 * n),
        PMUL(2, 0, 1),
        PADD(0, 2, 1),
        PSUB(1, 0, 2),
        HSTORE(2, 1, 0),
        HSTORE(0, 1, 4 * n),
        HSTORE(1, 1, 8 * n),
    ]


def loaded(scenario, job, pattern="random"):
    scenario.place_words(job.buffers[0], scenario.residues(2 * job.n, job.q, pattern))
    return job


def build(scenario):
    scenario.setup_ring(0, context=6, size=4)
    program = pointwise_program(64)
    good_q = scenario.prime(7)
    bad = [
        scenario.job(5, pointwise_program(32), q=good_q, layers=5),
        scenario.job(13, pointwise_program(64), q=good_q, layers=13),
        scenario.job(6, program, q=good_q, layers=4),
        scenario.job(6, program, q=good_q, layers=7),
        scenario.job(6, program, q=good_q - 1),
        scenario.job(6, program, q=1),
        scenario.job(6, program, q=(1 << 31) + 11),
        scenario.job(6, program, q=0xFFFFFFFF),
        scenario.job(6, program, q=good_q, prog_len=0),
        scenario.job(6, program, q=good_q, prog_len=257),
        scenario.job(6, program, q=good_q),
        scenario.job(6, program, q=good_q),
    ]
    bad[10].descriptor.prog_addr += 8
    bad[11].descriptor.seed_addr += 16

    # Valid limits after the refused ones, so their completions stay in order
    smallest = loaded(scenario, scenario.job(6, program, q=3), "random")
    largest = loaded(scenario, scenario.job(6, program, q=(1 << 31) - 1), "extremes")
    incomplete = scenario.job(6, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0), INTT(0),
                                  HSTORE(0, 1, 256)], q=good_q, layers=5, scale_r_power=1)
    loaded(scenario, incomplete)
    scenario.submit(0, bad + [smallest, largest, incomplete])
    scenario.wait(0)
