"""Programs shared by several tests."""

import numpy as np

from .isa import (BASEMUL, HLOAD, HSTORE, INTT, KEYLOAD, KEYSTORE, KLOAD, KSTORE,
                  NTT, PADD, PMUL, PSUB)

KYBER_Q = 3329
KYBER_ROOT = 17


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


def negacyclic_product(a, b, q):
    """Product mod X^N + 1 by Kronecker substitution, for cross-checks of a test's model run."""
    n = len(a)
    digits = (2 * int(q).bit_length() + n.bit_length() + 4) // 4

    def pack(values):
        return int("".join(f"{int(x):0{digits}x}" for x in reversed(values)), 16)

    text = f"{pack(a) * pack(b):0{2 * n * digits}x}"
    full = [int(text[len(text) - (i + 1) * digits:len(text) - i * digits], 16)
            for i in range(2 * n)]
    return np.array([(full[i] - full[i + n]) % q for i in range(n)], dtype=np.uint64)


def basemul_job(scenario, log2n, **options):
    """Two incomplete transforms, BASEMUL and INTT. Returns the job and both inputs."""
    n = 1 << log2n
    words = 4 * n
    program = [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        NTT(0),
        NTT(1),
        HSTORE(0, 1, 0),
        BASEMUL(2, 0, 1),
        HSTORE(2, 1, words),
        INTT(2),
        HSTORE(2, 1, 2 * words),
    ]
    job = scenario.job(log2n, program, layers=log2n - 1, **options)
    a = scenario.residues(n, job.q)
    b = scenario.residues(n, job.q)
    scenario.place_words(job.buffers[0], a)
    scenario.place_words(job.buffers[0] + words, b)
    return job, a, b


def check_products(scenario, cases):
    """The last store of each basemul_job must be the plain product."""
    for job, a, b in cases:
        n = job.n
        address = job.buffers[1] + 8 * n
        result = np.frombuffer(scenario.memory.read(address, 4 * n), dtype="<u4")
        if not np.array_equal(result.astype(np.uint64), negacyclic_product(a, b, job.q)):
            raise AssertionError(f"BASEMUL path differs from the product at N = {n}")


# Two instructions back to back after three loads and a KEYLOAD, then every
# slot stored. The first three pairs are independent, later ones share a
# slot or a buffer. Each entry takes N and the job's key line.
INSTRUCTION_PAIRS = {
    "ntt_ntt": lambda n, line: [NTT(0), NTT(1)],
    "ntt_pmul": lambda n, line: [NTT(0), PMUL(2, 1, 1)],
    "intt_intt": lambda n, line: [INTT(0), INTT(1)],
    "ntt_intt": lambda n, line: [NTT(0), INTT(2)],
    "ntt_hload": lambda n, line: [NTT(0), HLOAD(1, 0, 12 * n)],
    "ntt_hstore": lambda n, line: [NTT(0), HSTORE(1, 2, 0)],
    "ntt_kload": lambda n, line: [NTT(0), KLOAD(2, line)],
    "ntt_then_pmul_raw": lambda n, line: [NTT(0), PMUL(2, 0, 1)],
    "hstore_then_ntt_war": lambda n, line: [HSTORE(0, 2, 0), NTT(0)],
    "ntt_then_hload_waw": lambda n, line: [NTT(0), HLOAD(0, 0, 12 * n)],
    "pmul_then_ntt": lambda n, line: [PMUL(2, 0, 1), NTT(0)],
    "basemul_ntt": lambda n, line: [BASEMUL(2, 0, 1), NTT(0)],
    "ntt_basemul": lambda n, line: [NTT(0), BASEMUL(2, 1, 1)],
}


def pair_job(scenario, log2n, pair, q=None, key_line=64):
    """One pair of INSTRUCTION_PAIRS inside a job that loads and stores all three slots.

    Pairs with BASEMUL run under an incomplete transform.
    """
    n = 1 << log2n
    words = 4 * n
    layers = log2n - 1 if "basemul" in pair else log2n
    program = [
        HLOAD(0, 0, 0),
        HLOAD(1, 0, words),
        HLOAD(2, 0, 2 * words),
        KEYLOAD(key_line, 0, 3 * words),
        *INSTRUCTION_PAIRS[pair](n, key_line),
        HSTORE(0, 1, 0),
        HSTORE(1, 1, words),
        HSTORE(2, 1, 2 * words),
    ]
    job = scenario.job(log2n, program, q=q, layers=layers)
    scenario.place_words(job.buffers[0], scenario.residues(4 * n, job.q))
    return job


def pair_jobs(scenario, log2n, q=None):
    return [pair_job(scenario, log2n, pair, q=q) for pair in INSTRUCTION_PAIRS]


def random_program(rng, log2n, layers, key_base, length):
    """A legal program over every instruction, biased towards shared slots and buffers.

    Offsets are multiples of N / 2 words, so transfers of one buffer overlap
    partly or fully. Key ranges start at multiples of N / 32 lines inside a
    window of 4 N / 16 lines from key_base, so key accesses overlap as well.
    Half of the window is loaded first, the rest starts free, so some key
    accesses fault. The program ends by storing every written slot.
    """
    n = 1 << log2n
    lines = n // 16
    offsets = [2 * n * k for k in range(7)]
    line_starts = [key_base + (lines // 2) * k for k in range(7)]
    written = []
    program = [KEYLOAD(key_base, 0, 0), KEYLOAD(key_base + 2 * lines, 0, 8 * n)]

    def pick(values):
        return values[int(rng.integers(len(values)))]

    choices = ["NTT", "INTT", "PMUL", "PADD", "PSUB", "HLOAD", "HSTORE", "KLOAD", "KSTORE",
               "KEYLOAD", "KEYSTORE"]
    if layers < log2n:
        choices.append("BASEMUL")
    while len(program) < length + 2:
        kind = pick(choices) if written else pick(["HLOAD", "KLOAD"])
        d = int(rng.integers(3))
        if kind in ("NTT", "INTT"):
            if d not in written:
                continue
            instruction = NTT(d) if kind == "NTT" else INTT(d)
        elif kind in ("PMUL", "PADD", "PSUB"):
            instruction = {"PMUL": PMUL, "PADD": PADD, "PSUB": PSUB}[kind](
                d, pick(written), pick(written))
        elif kind == "BASEMUL":
            sources = [slot for slot in written if slot != d]
            if not sources:
                continue
            instruction = BASEMUL(d, pick(sources), pick(sources))
        elif kind == "HLOAD":
            instruction = HLOAD(d, int(rng.integers(3)), pick(offsets))
        elif kind == "HSTORE":
            instruction = HSTORE(pick(written), 1 + int(rng.integers(2)), pick(offsets))
        elif kind == "KLOAD":
            instruction = KLOAD(d, pick(line_starts))
        elif kind == "KSTORE":
            instruction = KSTORE(pick(written), pick(line_starts))
        elif kind == "KEYLOAD":
            instruction = KEYLOAD(pick(line_starts), int(rng.integers(3)), pick(offsets))
        else:
            instruction = KEYSTORE(pick(line_starts), 1 + int(rng.integers(2)), pick(offsets))
        program.append(instruction)
        if kind in ("NTT", "INTT", "PMUL", "PADD", "PSUB", "BASEMUL", "HLOAD", "KLOAD"):
            if d not in written:
                written.append(d)
    for k, slot in enumerate(sorted(written)):
        program.append(HSTORE(slot, 1 + k % 2, 8 * n * (k // 2)))
    return program


def random_job(scenario, log2n, q, key_base, length=32):
    """A random program of length instructions on buffers filled with residues.

    Buffer 0 is only read. Buffers 1 and 2 are read and written, and start
    with residues too, so every load sees values below q.
    """
    n = 1 << log2n
    layers = log2n - int(scenario.rng.integers(2))
    program = random_program(scenario.rng, log2n, layers, key_base, length)
    job = scenario.job(log2n, program, q=q, layers=layers)
    for buffer in job.buffers:
        scenario.place_words(buffer, scenario.residues(4 * n, q))
    return job


def resident_key_jobs(scenario, jobs_per_ring, log2n, rings=8):
    """Every ring loads its key, then runs jobs_per_ring jobs that use it.

    Jobs of one ring may run on several cores at once and finish in any
    order, which decides the completion entry each one lands in. They share
    their job tag, so every record of the ring reads the same apart from the
    core and cycle fields, and each job's own result shows in its buffer.
    """
    n = 1 << log2n
    lines = n // 16
    words = 4 * n
    contexts = [100 + ring for ring in range(rings)]
    for ring in range(rings):
        scenario.setup_ring(ring, context=contexts[ring], size=4)

    # Keys
    firsts = []
    for ring in range(rings):
        job = scenario.job(log2n, [KEYLOAD(ring * lines, 0, 0)], buffer_bytes=words)
        scenario.place_words(job.buffers[0], scenario.residues(n, job.q))
        firsts.append(job)
        scenario.submit(ring, [job])
    for ring in range(rings):
        scenario.wait(ring)
        scenario.consume(ring, 1)

    # Jobs on resident keys
    for ring in range(rings):
        first = firsts[ring]
        program = [KLOAD(1, ring * lines), HLOAD(0, 0, 0), NTT(0), PMUL(2, 0, 1), INTT(2),
                   HSTORE(2, 1, 0)]
        tag = 0x5A000000 | ring << 16
        jobs = []
        prog_addr = None
        for _ in range(jobs_per_ring):
            jobs.append(scenario.job(log2n, program, q=first.q, psi=first.psi, tag=tag,
                                     seed_addr=first.descriptor.seed_addr, prog_addr=prog_addr,
                                     buffer_bytes=words))
            prog_addr = jobs[0].descriptor.prog_addr
        for job in jobs:
            scenario.place_words(job.buffers[0], scenario.residues(n, job.q))
        scenario.submit(ring, jobs)
    for ring in range(rings):
        scenario.wait(ring)


def stream_jobs(scenario, count, log2n=6, q=None, tag=None, program=None):
    """Short jobs that share a program, seeds and job tag, each on its own buffers.

    The default program is HLOAD, NTT and HSTORE. Jobs of one ring that run
    on several cores finish in any order, so they share the tag and their
    records agree in every entry they may land in.
    """
    n = 1 << log2n
    program = program or [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0)]
    first = scenario.job(log2n, program, q=q, tag=tag, buffer_bytes=4 * n)
    jobs = [first]
    for _ in range(count - 1):
        jobs.append(scenario.job(log2n, program, q=first.q, psi=first.psi,
                                 tag=first.descriptor.job_tag,
                                 seed_addr=first.descriptor.seed_addr,
                                 prog_addr=first.descriptor.prog_addr, buffer_bytes=4 * n))
    for job in jobs:
        scenario.place_words(job.buffers[0], scenario.residues(n, job.q))
    return jobs


def error_behind_kload(scenario, later, ring=0, context=31):
    """A KLOAD of the ring's own key, an HLOAD whose first burst fails, then one more instruction.

    At N = 4,096 with reads answered two cycles after their AR, the HLOAD's
    error response comes back hundreds of cycles before the KLOAD ends, so
    the last instruction, which waits for the KLOAD's slot or for key
    memory, must never issue. later is "hstore", "kstore", "keystore" or
    "keyload". A KEYSTORE of the free lines by a later job shows that they
    stayed free.
    """
    log2n = 12
    n = 1 << log2n
    lines = n // 16
    owned, free = 0, 1024
    scenario.setup_ring(ring, context=context, size=3)
    start = scenario.next_free
    q = scenario.prime(log2n + 1)

    # Key lines of the context
    keys = scenario.job(log2n, [KEYLOAD(owned, 0, 0)], q=q, buffer_bytes=4 * n)
    scenario.place_words(keys.buffers[0], scenario.residues(n, q))
    scenario.submit(ring, [keys])
    scenario.wait(ring)

    last = {
        "hstore": HSTORE(1, 1, 0),
        "kstore": KSTORE(1, free),
        "keystore": KEYSTORE(owned, 1, 0),
        "keyload": KEYLOAD(free, 1, 0),
    }[later]
    job = scenario.job(log2n, [KLOAD(1, owned), HLOAD(0, 0, 0), last], q=q, psi=keys.psi,
                       buffer_bytes=4 * n)
    scenario.place_words(job.buffers[0], scenario.residues(n, q))
    scenario.place_words(job.buffers[1], scenario.random_words(n))
    scenario.error_range(job.buffers[0], job.buffers[0] + 31, 2)

    # The free lines read back as zeros, each a fault
    check = scenario.job(log2n, [KEYSTORE(free, 0, 0), KLOAD(0, owned), HSTORE(0, 1, 0)], q=q,
                         psi=keys.psi, buffer_bytes=4 * n)
    scenario.delay_range(start, scenario.next_free - 1, 2)
    scenario.submit(ring, [job], error_first=True)
    scenario.submit(ring, [check])
    scenario.wait(ring)


def operands_above_q(scenario, rings):
    """Jobs whose operands lie at or above q, then exact jobs on the same cores.

    Each ring's context loads key lines from host words of any 32-bit value.
    A job with q = 7,681 takes them through KLOAD and every pointwise and
    transform instruction, and another transforms host words of any value.
    Their stores are expected with any data. The exact jobs after them must
    not see any trace of those runs.
    """
    log2n = 8
    n = 1 << log2n
    lines = n // 16
    q = 7681
    extremes = np.array([0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, q, q + 1, 2 * q, q - 1, 0],
                        dtype=np.uint64)

    def any_words():
        words = scenario.random_words(n)
        words[:extremes.size] = extremes
        return words

    for ring in range(rings):
        scenario.setup_ring(ring, context=60 + ring, size=3)

    # Key lines of any value
    for ring in range(rings):
        job = scenario.job(log2n, [KEYLOAD(ring * lines, 0, 0)], buffer_bytes=4 * n)
        scenario.place_words(job.buffers[0], any_words())
        scenario.submit(ring, [job])
    for ring in range(rings):
        scenario.wait(ring)

    # Every arithmetic instruction on them
    for ring in range(rings):
        program = [KLOAD(0, ring * lines), HLOAD(1, 0, 0), PMUL(2, 0, 1), PADD(2, 2, 0),
                   PSUB(2, 2, 1), NTT(0), INTT(1), HSTORE(0, 1, 0), HSTORE(1, 1, 4 * n),
                   HSTORE(2, 1, 8 * n)]
        job = scenario.job(log2n, program, q=q)
        scenario.place_words(job.buffers[0], any_words())
        scenario.submit(ring, [job])
    for ring in range(rings):
        scenario.wait(ring)

    # Transforms of host words of any value
    for ring in range(rings):
        program = [HLOAD(0, 0, 0), NTT(0), HSTORE(0, 1, 0), HLOAD(1, 0, 4 * n), INTT(1),
                   HSTORE(1, 1, 4 * n)]
        job = scenario.job(log2n, program, q=q)
        scenario.place_words(job.buffers[0], any_words())
        scenario.place_words(job.buffers[0] + 4 * n, any_words())
        scenario.submit(ring, [job])
    for ring in range(rings):
        scenario.wait(ring)

    # Exact again, on the same modulus and on another
    for ring in range(rings):
        scenario.submit(ring, [mixed_job(scenario, log2n, q=q, key_in=(rings + 2 * ring) * lines)])
    for ring in range(rings):
        scenario.wait(ring)
    other = scenario.prime(log2n + 1)
    for ring in range(rings):
        scenario.submit(ring, [transform_job(scenario, log2n, q=other)])
    for ring in range(rings):
        scenario.wait(ring)


def error_window(scenario, error, later, alignments, ring=0, context=37):
    """Jobs whose next host transfer is issuing its bursts when the transfer ahead of it fails.

    error is "write" for SLVERR or DECERR on a B response of an HSTORE, or
    "read" for one on an R beat of an HLOAD (of a KEYLOAD when later is
    "hload", because the bursts of a load wait for the landing space of the
    load ahead). later is "hstore", "keystore", "hload" or "keyload". The
    later instruction waits for exactly what the failing one waits for, or
    for nothing, so the DMA splits it right behind the failing transfer.
    Each job takes one (delay, beat) of alignments: the bursts of the
    failing transfer are answered delay cycles after their AR or last beat,
    and the beat numbered beat of the transfer is in error. Steps of one
    cycle in the delay of a write, or of one beat in the beat of a read, move
    the error response one cycle along the later transfer's bursts, and
    none of them may be newly offered after it.
    """
    log2n = 10
    n = 1 << log2n
    lines = n // 16
    words = 4 * n
    owned, free = 0, lines
    scenario.memory_profile(0)
    scenario.setup_ring(ring, context=context, size=6)
    q = scenario.prime(log2n + 1)

    # Key lines of the context
    keys = scenario.job(log2n, [KEYLOAD(owned, 0, 0)], q=q, buffer_bytes=words)
    scenario.place_words(keys.buffers[0], scenario.residues(n, q))
    scenario.submit(ring, [keys])
    scenario.wait(ring)

    jobs = []
    for index, (delay, beat) in enumerate(alignments):
        line = free + index * lines
        programs = {
            ("write", "hstore"): [HLOAD(0, 2, 0), HLOAD(1, 2, words), HSTORE(0, 0, 0),
                                  HSTORE(1, 1, 0)],
            ("write", "hload"): [HLOAD(0, 2, 0), HLOAD(1, 2, words), HSTORE(0, 0, 0),
                                 HLOAD(1, 1, 0)],
            ("write", "keystore"): [HLOAD(0, 2, 0), KEYLOAD(owned, 2, words), HSTORE(0, 0, 0),
                                    KEYSTORE(owned, 1, 0)],
            ("write", "keyload"): [HLOAD(0, 2, 0), KEYLOAD(owned, 2, words), HSTORE(0, 0, 0),
                                   KEYLOAD(line, 1, 0)],
            ("read", "hstore"): [HLOAD(1, 2, 0), KEYLOAD(line, 0, 0), HSTORE(1, 1, 0)],
            ("read", "hload"): [KEYLOAD(line, 0, 0), HLOAD(1, 1, 0)],
            ("read", "keystore"): [HLOAD(0, 0, 0), KEYSTORE(owned, 1, 0)],
            ("read", "keyload"): [HLOAD(0, 0, 0), KEYLOAD(line, 1, 0)],
        }
        job = scenario.job(log2n, programs[error, later], q=q, psi=keys.psi,
                           buffer_bytes=2 * words)
        for buffer in job.buffers:
            scenario.place_words(buffer, scenario.residues(2 * n, q))
        failing = job.buffers[0] + 32 * beat
        scenario.error_range(failing, failing + 31, 2 + index % 2)
        scenario.delay_range(job.buffers[0], job.buffers[0] + words - 1, delay)
        scenario.delay_range(job.buffers[1], job.buffers[2] + 2 * words - 1, 2)
        jobs.append(job)
    scenario.submit(ring, jobs, cut_short=1)
    scenario.wait(ring)
