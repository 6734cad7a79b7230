"""KEYLOAD and KEYSTORE at host addresses that are 32- but not 64-byte aligned are ILLEGAL."""

from apy_model.isa import HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD, KSTORE

SEED = 124
CORES = 1
LANES = 2


def build(scenario):
    q = scenario.prime(11)
    scenario.setup_ring(0, context=27, size=3)
    jobs = []

    # N = 1,024: the refused KEYLOAD would cross a 4 KiB boundary
    n = 1024
    program = [
        HLOAD(0, 0, 0),
        KEYLOAD(0, 0, 0),
        HSTORE(0, 1, 0),
        KEYLOAD(64, 0, 0xFE0),
        KLOAD(1, 64),
        HSTORE(1, 1, 4 * n),
        KEYSTORE(0, 2, 0),
    ]
    job = scenario.job(10, program, q=q)
    scenario.place_words(job.buffers[0], scenario.residues(2 * n, q))
    jobs.append(job)

    # N = 64: buffer 2 sits 32 bytes off a 64-byte boundary, so offset 0x20
    # is legal (and crosses 4 KiB) while offset 0x40 is not
    n = 64
    page = scenario.allocate(3 * 4096)
    buffers = [page, page + 0x1000, page + 0x2F60]
    program = [
        KEYLOAD(100, 0, 0),
        KEYSTORE(100, 2, 0x20),
        KLOAD(0, 100),
        HSTORE(0, 1, 0),
        KEYSTORE(100, 2, 0x40),
        HSTORE(0, 1, 4 * n),
        KSTORE(0, 104),
    ]
    job = scenario.job(6, program, q=q, buffers=buffers)
    scenario.place_words(page, scenario.residues(n, q))
    jobs.append(job)

    # Buffer 0 itself off 64 bytes, the refused KEYLOAD again across 4 KiB
    page = scenario.allocate(3 * 4096)
    buffers = [page + 0xFA0, page + 0x1800, page + 0x2000]
    program = [
        HLOAD(0, 1, 0),
        KEYLOAD(104, 0, 0),
        KLOAD(1, 104),
        HSTORE(0, 2, 0),
    ]
    job = scenario.job(6, program, q=q, buffers=buffers)
    scenario.place_words(buffers[0], scenario.residues(n, q))
    scenario.place_words(buffers[1], scenario.residues(n, q))
    jobs.append(job)
    scenario.submit(0, jobs)
    scenario.wait(0)

    # Lines 64 to 127 were never written except 100 to 103
    check = scenario.job(10, [KEYSTORE(64, 0, 0)], q=q)
    scenario.submit(0, [check])
    scenario.wait(0)
