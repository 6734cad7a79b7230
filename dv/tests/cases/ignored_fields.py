"""Unused instruction fields and bits 31:28 filled with ones and noise."""

from apy_model.isa import (BASEMUL, HLOAD, HSTORE, INTT, KEYLOAD, KEYSTORE, KLOAD,
                           KSTORE, NTT, PADD, PMUL, PSUB)

SEED = 110
CORES = 1
LANES = 2


def build(scenario):
    log2n = 8
    n = 1 << log2n
    words = 4 * n
    scenario.setup_ring(0, context=7, size=2)
    program = [
        HLOAD(0, 0, 0, a=3, b=3, line=0xFFF, ignored=0xF),
        KEYLOAD(32, 0, words, d=3, a=3, b=3, ignored=0xA),
        KLOAD(1, 32, a=3, b=3, buffer=3, offset=0xFFFFFFFF, ignored=0x5),
        NTT(0, a=3, b=3, buffer=3, line=0xABC, offset=0x12345678, ignored=0xF),
        NTT(1, a=2, b=1, buffer=2, line=0x001, offset=0x00000004, ignored=0x1),
        PMUL(2, 0, 1, buffer=3, line=0x555, offset=0xDEADBEEF, ignored=0x3),
        INTT(2, a=3, b=3, buffer=3, line=0xFFF, offset=0xFFFFFFFF, ignored=0xF),
        HSTORE(2, 1, 0, d=3, b=3, line=0xFFF, ignored=0xF),
        PADD(0, 0, 1, buffer=3, line=0x800, offset=0x1F, ignored=0x8),
        PSUB(1, 0, 2, buffer=3, line=0x7FF, offset=0x3, ignored=0x7),
        HSTORE(0, 1, words, d=3, b=3, line=0x123),
        KSTORE(1, 64, d=3, b=3, buffer=3, offset=0xFFFFFFE1, ignored=0xC),
        KEYSTORE(64, 2, 0, d=3, a=3, b=3, ignored=0xF),
    ]
    job = scenario.job(log2n, program)
    scenario.place_words(job.buffers[0], scenario.residues(2 * n, job.q))

    incomplete = [
        HLOAD(0, 0, 0, a=3, b=3, ignored=0xF),
        HLOAD(1, 0, words, a=3, b=3, line=0xFFF),
        NTT(0, a=3, b=3, buffer=3, line=0xFFF, offset=0xFFFFFFFF),
        NTT(1, a=3, b=3, buffer=3),
        BASEMUL(2, 0, 1, buffer=3, line=0xFFF, offset=0xFFFFFFFF, ignored=0xF),
        HSTORE(2, 1, 0, d=3, b=3, line=0xFFF, ignored=0xF),
    ]
    second = scenario.job(log2n, incomplete, layers=log2n - 1)
    scenario.place_words(second.buffers[0], scenario.residues(2 * n, second.q))
    scenario.submit(0, [job, second])
    scenario.wait(0)
