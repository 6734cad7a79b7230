"""Design-review case 8: back-to-back jobs on new moduli on one core, each pending while the one before loads."""

from apy_model.isa import HLOAD, HSTORE, NTT, PMUL

SEED = 281
CORES = 1
LANES = 4


def build(scenario):
    scenario.setup_ring(0, context=81, size=3)

    # The first job loads three polynomials before its first transform. Each
    # later job arrives while the one before it loads, and needs little data
    # of its own before its transform, so a late seed fetch would show.
    first = scenario.job(12, [HLOAD(0, 0, 0), HLOAD(1, 0, 16384), HLOAD(2, 1, 0), NTT(0),
                              NTT(1), PMUL(2, 0, 1), HSTORE(2, 2, 0)])
    scenario.place_words(first.buffers[0], scenario.residues(8192, first.q))
    scenario.place_words(first.buffers[1], scenario.residues(4096, first.q))
    jobs = [first]
    moduli = {first.q}
    for log2n in (6, 12, 6, 8):
        n = 1 << log2n
        q = scenario.prime(log2n + 1)
        while q in moduli:
            q = scenario.prime(log2n + 1)
        moduli.add(q)
        job = scenario.job(log2n, [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)], q=q)
        scenario.place_words(job.buffers[0], scenario.residues(n, q))
        jobs.append(job)
    scenario.submit(0, jobs)
    scenario.wait(0)
