"""Programs shared by several tests."""

import numpy as np

from .isa import (BASEMUL, HLOAD, HSTORE, INTT, KEYLOAD, KEYSTORE, KLOAD, KSTORE,
                  NTT, PADD, PMUL, PSUB)


def mixed_program(n, key_in, key_out):
    """Every data-path and transfer instruction once or twice, three transforms.

    Buffer 0 holds the input polynomial at 0 and the key at 4N. Buffer 1
    receives NTT(a), the product and a sum, buffer 2 the stored key lines.
    """
    words = 4 * n
    return [
        HLOAD(0, 0, 0),
        KEYLOAD(key_in, 0, words),
        KLOAD(1, key_in),
        NTT(0),
        NTT(1),
        PMUL(2, 0, 1),
        HSTORE(0, 1, 0),
        INTT(2),
        HSTORE(2, 1, words),
        PADD(0, 0, 1),
        PSUB(1, 0, 2),
        HSTORE(0, 1, 2 * words),
        KSTORE(1, key_out),
        KEYSTORE(key_out, 2, 0),
    ]


def mixed_job(scenario, log2n, q=None, key_in=None, key_out=None, input_pattern="random",
              **job_options):
    n = 1 << log2n
    lines = n // 16
    if key_in is None:
        key_in = int(scenario.rng.integers(0, 4096 - 2 * lines + 1))
    if key_out is None:
        key_out = key_in + lines
    job = scenario.job(log2n, mixed_program(n, key_in, key_out), q=q, **job_options)
    scenario.place_words(job.buffers[0], scenario.residues(n, job.q, input_pattern))
    scenario.place_words(job.buffers[0] + 4 * n, scenario.residues(n, job.q, input_pattern))
    return job


def transform_program(n):
    """Load, forward, store, inverse, store."""
    return [
        HLOAD(0, 0, 0),
        NTT(0),
        HSTORE(0, 1, 0),
        INTT(0),
        HSTORE(0, 1, 4 * n),
    ]


def transform_job(scenario, log2n, pattern="random", **job_options):
    n = 1 << log2n
    job_options.setdefault("scale_r_power", 1)
    job = scenario.job(log2n, transform_program(n), **job_options)
    scenario.place_words(job.buffers[0], scenario.residues(n, job.q, pattern))
    return job


def constant_time_jobs(scenario, variant):
    """Jobs of the constant-time pair, public fields from the test seed only.

    Coefficients, key data and seeds come from a second generator keyed by
    variant, so two tests with the same seed differ in secret data alone.
    """
    secret = np.random.default_rng([scenario.seed, variant])
    log2n = 8
    n = 1 << log2n
    words = 4 * n
    q = scenario.prime(log2n + 1, 24, 31)
    key_in, key_out, free_line = 512, 528, 2000
    pattern = ("random", "extremes")[variant]

    program = mixed_program(n, key_in, key_out) + [KLOAD(2, free_line), HSTORE(2, 2, words)]
    complete = scenario.job(log2n, program, q=q, rng=secret)
    scenario.place_words(complete.buffers[0], scenario.residues(2 * n, q, pattern, secret))

    program = [
        HLOAD(0, 0, 0),
        KLOAD(1, key_in),
        NTT(0),
        NTT(1),
        BASEMUL(2, 0, 1),
        HSTORE(2, 1, 0),
        INTT(2),
        HSTORE(2, 1, words),
        KSTORE(2, key_out),
        KEYSTORE(key_out, 2, 0),
    ]
    incomplete = scenario.job(log2n, program, q=q, layers=log2n - 1, rng=secret)
    scenario.place_words(incomplete.buffers[0], scenario.residues(n, q, pattern, secret))
    return [complete, incomplete]
