"""Masked programs shared by several Mask tests."""

import numpy as np

from .block import CQ_TAIL, REG_IRQ_ENABLE, REG_IRQ_STATUS, SQ_HEAD, ring_register
from .msk import HLOAD, HSTORE, INTT, NTT, PADD, PMUL, PSUB, REFRESH, UNMASK


def every_operation_program(n):
    """Every instruction at least once; buffer 0 holds a at 0 and b at 4N, buffer 1 gets results."""
    words = 4 * n
    return [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        NTT(0),
        NTT(1),
        PMUL(2, 0, 1),
        HSTORE(2, 1, 0),
        INTT(2),
        HSTORE(2, 1, words),
        PADD(2, 0, 1),
        PSUB(0, 2, 1),
        HSTORE(0, 1, 2 * words),
        REFRESH(1, 1),
        UNMASK(2, 1),
        HSTORE(2, 1, 3 * words),
        HSTORE(1, 2, 0, shares=1),
        HLOAD(0, 0, 2 * words, shares=1),
        PADD(1, 1, 0),
        HSTORE(1, 2, words),
    ]


def every_operation_job(scenario, log2n, q=None, pattern="random", **options):
    """Buffers hold 8N bytes of share 0 and as much of share 1 above SHARE_OFFSET = 16N."""
    n = 1 << log2n
    job = scenario.masked_job(log2n, every_operation_program(n), q=q, **options)
    for offset in (0, 4 * n):
        scenario.place_secret(job, 0, offset, scenario.residues(n, job.q, pattern))
    scenario.place_shares(job, 0, 8 * n, [scenario.residues(n, job.q, pattern)])
    return job


def transform_job(scenario, log2n, q=None, secret=None, shares=None, **options):
    """HLOAD, NTT and HSTORE of one masked polynomial, shares = 2 both ways."""
    n = 1 << log2n
    job = scenario.masked_job(log2n, [HLOAD(0, 0), NTT(0), HSTORE(0, 1)], q=q, **options)
    if shares is None:
        secret = scenario.residues(n, job.q) if secret is None else secret
        scenario.place_secret(job, 0, 0, secret)
    else:
        scenario.place_shares(job, 0, 0, shares)
    return job


def random_program(rng, n, length, masks=True):
    """Legal masked program of about length instructions over three slots and two buffers in and out.

    Without masks it has no PMUL or REFRESH.
    """
    words = 4 * n
    program = [HLOAD(0, 0, 0), HLOAD(1, 0, words)]
    written = {0, 1}
    stores = 0
    while len(program) < length:
        choice = int(rng.integers(0, 10))
        d = int(rng.integers(0, 3))
        a, b = (int(slot) for slot in rng.choice(sorted(written), 2))
        if choice == 0:
            program.append(NTT(a))
            continue
        if choice == 1:
            program.append(INTT(a))
            continue
        if choice in (2, 3) and not masks:
            program.append(PADD(d, a, b))
        elif choice in (2, 3):
            program.append(PMUL(d, a, b))
        elif choice == 4:
            program.append(PADD(d, a, b))
        elif choice == 5:
            program.append(PSUB(d, a, b))
        elif choice == 6:
            program.append(REFRESH(d, a) if masks else PSUB(d, a, b))
        elif choice == 7:
            program.append(UNMASK(d, a))
        elif choice == 8:
            shares = int(rng.integers(1, 3))
            program.append(HLOAD(d, 0, words * int(rng.integers(0, 2)), shares=shares))
        else:
            program.append(HSTORE(a, 1 + stores % 2, words * (stores // 2)))
            stores += 1
            continue
        written.add(d)
    for slot in sorted(written):
        program.append(HSTORE(slot, 1 + stores % 2, words * (stores // 2)))
        stores += 1
    return program, stores


def random_program_job(scenario, log2n, length, q=None, masks=True, **options):
    """A random program's job with its buffers sized, before any data is placed."""
    n = 1 << log2n
    program, stores = random_program(scenario.rng, n, length, masks)
    size = max(32 * n, 4 * n * ((stores + 1) // 2) + 16 * n + 4 * n)
    share_offset = size // 2 - size // 2 % 32
    return scenario.masked_job(log2n, program, q=q, share_offset=share_offset,
                               buffer_bytes=2 * share_offset, **options)


def random_job(scenario, log2n, length, q=None, masks=True, **options):
    n = 1 << log2n
    job = random_program_job(scenario, log2n, length, q, masks, **options)
    for offset in (0, 4 * n):
        scenario.place_secret(job, 0, offset, scenario.residues(n, job.q))
    return job


def dilithium_program():
    """NTT of y, c * s1 with c public, y + c * s1 and INTT; buffer 0 holds y at 0 and s1 at 4N."""
    return [
        HLOAD(0, 0, 0),
        HLOAD(1, 1, 0, shares=1),
        HLOAD(2, 0, 1024),
        NTT(0),
        NTT(1),
        NTT(2),
        PMUL(1, 1, 2),
        PADD(0, 0, 1),
        INTT(0),
        HSTORE(0, 2, 0),
    ]


def secret_like(rng, n, q, bound):
    """Small coefficients in [-bound, bound] mod q, as a signing key's."""
    values = rng.integers(-bound, bound + 1, n)
    return np.asarray(values % q, dtype=np.uint64)


def constant_time_jobs(scenario, variant):
    """Jobs of the constant-time pair, with programs, moduli, twiddles and public data from the seed.

    Share data comes from a second generator keyed by variant, uniform
    sharings of random secrets for variant 0 and shares of 0, 1, q - 2 and
    q - 1 for the others, so two tests of one seed differ in share data only.
    """
    secret = np.random.default_rng([scenario.seed, variant])
    jobs = []
    sizes = ((8, 8380417), (6, scenario.prime(7, 12, 31)), (10, scenario.prime(11, 20, 31)))
    for log2n, q in sizes:
        n = 1 << log2n
        job = scenario.masked_job(log2n, every_operation_program(n), q=q)
        scenario.place_shares(job, 0, 8 * n, [scenario.residues(n, q)])
        jobs.append(job)
    jobs.append(random_program_job(scenario, 7, 16, q=scenario.prime(8, 20, 31)))

    for job in jobs:
        for offset in (0, 4 * job.n):
            if variant == 0:
                shares = scenario.split(scenario.residues(job.n, job.q, rng=secret), job.q, secret)
            else:
                shares = [scenario.residues(job.n, job.q, "extremes", secret) for _ in range(2)]
            scenario.place_shares(job, 0, offset, shares)
    return jobs


def constant_time_script(scenario, variant):
    """The whole script of one test of the constant-time pair.

    The keys drop after the second job and then after every job, so keyings
    run between jobs, and the completion interrupt rises and is cleared twice.
    """
    scenario.entropy_variant(variant)
    scenario.memory_profile(1)
    scenario.entropy_gap(2, 12)
    scenario.setup_ring(0, size=3)
    jobs = constant_time_jobs(scenario, variant)
    scenario.write(REG_IRQ_ENABLE, 1)
    for interval, batch in ((2, jobs[:2]), (1, jobs[2:])):
        scenario.reseed_interval(interval)
        scenario.submit(0, batch)
        scenario.wait(0)
        scenario.write(REG_IRQ_STATUS, 1)


def signing_program(n):
    """Masked NTT, PMUL and REFRESH with masked, public and share-0 stores; a at 0, b at 4N."""
    words = 4 * n
    return [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        NTT(0),
        NTT(1),
        PMUL(2, 0, 1),
        REFRESH(2, 2),
        HSTORE(2, 1, 0),
        INTT(2),
        HSTORE(2, 1, words),
        PMUL(1, 2, 1),
        PADD(0, 0, 1),
        HSTORE(0, 1, 2 * words),
        HSTORE(1, 2, 0, shares=1),
        UNMASK(2, 0),
        HSTORE(2, 2, words),
        HSTORE(2, 2, 2 * words, shares=1),
    ]


def signing_job(scenario, log2n, q=None, **options):
    n = 1 << log2n
    job = scenario.masked_job(log2n, signing_program(n), q=q, **options)
    for offset in (0, 4 * n):
        scenario.place_secret(job, 0, offset, scenario.residues(n, job.q))
    return job


def ring_round(scenario, rings, jobs_per_ring, log2n_range=(6, 10)):
    """Masked jobs of every ring queued at once, each on its own modulus, then waited for.

    The interrupt is enabled for the rings of the round and cleared once
    they are done.
    """
    rng = scenario.rng
    enable = sum(1 << ring for ring in rings)
    for ring in rings:
        scenario.setup_ring(ring, size=3)
    scenario.write(REG_IRQ_ENABLE, enable)
    for ring in rings:
        jobs = []
        for _ in range(jobs_per_ring):
            log2n = int(rng.integers(*log2n_range))
            if rng.integers(0, 3):
                jobs.append(signing_job(scenario, log2n))
            else:
                jobs.append(random_job(scenario, log2n, int(rng.integers(8, 20))))
        scenario.submit(ring, jobs)
    scenario.wait_irq()
    for ring in rings:
        scenario.wait(ring)
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_STATUS, enable)
    scenario.read(REG_IRQ_STATUS)
    scenario.write(REG_IRQ_ENABLE, 0)
    for ring in rings:
        scenario.disable_ring(ring)


def load_store_job(scenario, log2n, q, store_delay=0):
    """Two masked loads, a store, PMUL and a store; buffer 0 holds a at 0 and b at 4N.

    With store_delay, host memory answers the last store's bursts that many
    cycles after their last beat.
    """
    n = 1 << log2n
    program = [HLOAD(0, 0, 0), HLOAD(1, 0, 4 * n), HSTORE(0, 1, 0), PMUL(2, 0, 1),
               HSTORE(2, 1, 4 * n)]
    job = scenario.masked_job(log2n, program, q=q)
    for offset in (0, 4 * n):
        scenario.place_secret(job, 0, offset, scenario.residues(n, q))
    if store_delay:
        for share in range(2):
            low = job.buffers[1] + 4 * n + share * job.descriptor.share_offset
            scenario.delay_range(low, low + 4 * n - 1, store_delay)
    return job


STORE_DELAY = 400


def abort_next_job_script(scenario, delays, before_counts, ring=0, log2n=9, q=8380417):
    """Abort a running job in its loads or stores while the ring's next job waits behind it.

    Each round starts from reset, lets before jobs end OK (taken in turn from
    before_counts), then aborts the next job delay cycles after its first
    data read. The core numbers jobs 0 and 1 in turn from reset, so an odd
    count leaves the waiting job in job slot 0. RESEED_INTERVAL is 4 in
    every third round and 1 otherwise.

    Host memory answers at once, except that the write responses of each
    job's last store come 400 cycles late. Counted from the running job's
    first data read, its loads and first store then issue in cycles 0 to
    450, its PMUL runs until about 620, its last store issues until about
    780 and the job ends near 1,200.
    """
    n = 1 << log2n
    for index, delay in enumerate(delays):
        if index:
            scenario.reset()
        scenario.memory_profile(0)
        scenario.clear_delays()
        scenario.setup_ring(ring, size=3)
        scenario.reseed_interval(4 if index % 3 == 2 else 1)
        before = before_counts[index % len(before_counts)]
        if before:
            scenario.submit(ring, [load_store_job(scenario, log2n, q, STORE_DELAY)
                                   for _ in range(before)])
            scenario.wait(ring)

        running = load_store_job(scenario, log2n, q, STORE_DELAY)
        waiting = load_store_job(scenario, log2n, q, STORE_DELAY)
        scenario.mark_read(running.buffers[0], running.buffers[0] + 4 * n - 1)
        scenario.submit(ring, [running], fate="abort", partial=True)
        scenario.submit(ring, [waiting], fate="abort", waiting=True)
        scenario.watch(ring)
        scenario.wait_marked_read()
        scenario.idle(delay)
        scenario.abort(ring)
        scenario.idle(300)
        scenario.arm_watch(ring)
        scenario.wait_idle(ring)
        scenario.read(ring_register(ring, SQ_HEAD), 0xFFFF)
        scenario.read(ring_register(ring, CQ_TAIL), 0xFFFF)
