#!/usr/bin/env python3
"""Checks of the Mask model against published Trivium vectors, Python integers and the engine's model.

Runs under pytest or alone: python3 dv/model/test_msk_model.py
"""

import os
import sys
import tempfile
import time

import numpy as np

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, MODEL_DIR)

from apy_model import AmbiguousTest, Scenario, arith  # noqa: E402
from apy_model import isa as engine_isa  # noqa: E402
from apy_model.block import CONTROL, STATUS, ring_register  # noqa: E402
from apy_model.isa import (STATUS_ABORTED, STATUS_BUS_ERROR, STATUS_DESC_ERROR,  # noqa: E402
                           STATUS_ILLEGAL, STATUS_OK, Completion)
from apy_model.msk import (HLOAD, HSTORE, INTT, NTT, PADD, PMUL, PSUB, RAW, REFRESH,  # noqa: E402
                           UNMASK, MaskUnit, MaskedDescriptor, MaskedInstruction,
                           pmul_masked, refresh_masked)
from apy_model.msk_scenario import (REG_RESEED_INTERVAL, MaskedScenario)  # noqa: E402
from apy_model.msk_trivium import Trivium, key_from_entropy, reduce_masks  # noqa: E402

import gen_vectors  # noqa: E402

R = 1 << 32
Q_DILITHIUM = 8380417
Q_MERSENNE = (1 << 31) - 1


# Trivium

# First 16 bytes of stream[0..63] from the eSTREAM test vectors of Trivium
# with an 80-bit key and an 80-bit IV (Set 1 vectors 0 and 9, Set 2 vector 0,
# Set 6 vector 0), as (key, IV, stream) in that list's hexadecimal.
ESTREAM_VECTORS = [
    ("80000000000000000000", "00000000000000000000", "38EB86FF730D7A9CAF8DF13A4420540D"),
    ("00400000000000000000", "00000000000000000000", "61208D286BC1DC431171EDA5CAF79D95"),
    ("00000000000000000000", "00000000000000000000", "FBE0BF265859051B517A2E4E239FC97F"),
    ("0053A6F94C9FF24598EB", "0D74DB42A91077DE45AC", "F4CD954A717F26A7D6930830C4E7CF08"),
]


def estream_bits(text):
    """K1..K80 (or IV1..IV80) of an eSTREAM key string.

    The eSTREAM files list key bytes so that K1 is the most significant bit
    of the last byte and K80 the least significant bit of the first one:
    K(8m + i + 1) is bit 7 - i of byte 9 - m. Their stream bytes hold
    z(8j + 1) in the least significant bit of byte j.
    """
    data = bytes.fromhex(text)
    return [(data[9 - m] >> (7 - i)) & 1 for m in range(10) for i in range(8)]


def entropy_words(key_bits, iv_bits):
    """The five entropy words that key one stream with these bits."""
    value = sum(bit << j for j, bit in enumerate(key_bits))
    value |= sum(bit << (80 + j) for j, bit in enumerate(iv_bits))
    return [(value >> (32 * w)) & 0xFFFFFFFF for w in range(5)]


class BitTrivium:
    """Trivium one step at a time, straight from the cipher's equations."""

    def __init__(self, key_bits, iv_bits):
        s = [0] * 289
        for j in range(1, 81):
            s[j] = key_bits[j - 1]
            s[93 + j] = iv_bits[j - 1]
        s[286] = s[287] = s[288] = 1
        self.s = s
        for _ in range(1152):
            self.step()

    def step(self):
        s = self.s
        t1 = s[66] ^ s[93]
        t2 = s[162] ^ s[177]
        t3 = s[243] ^ s[288]
        z = t1 ^ t2 ^ t3
        t1 ^= (s[91] & s[92]) ^ s[171]
        t2 ^= (s[175] & s[176]) ^ s[264]
        t3 ^= (s[286] & s[287]) ^ s[69]
        self.s = [0, t3] + s[1:93] + [t1] + s[94:177] + [t2] + s[178:288]
        return z

    def word(self):
        return sum(self.step() << k for k in range(64))


def test_trivium_estream_vectors():
    for key, iv, stream in ESTREAM_VECTORS:
        words = entropy_words(estream_bits(key), estream_bits(iv))
        generator = Trivium(*key_from_entropy(words))
        data = b"".join(generator.next_word().to_bytes(8, "little") for _ in range(2))
        assert data.hex().upper() == stream, key


def test_trivium_words_match_single_steps():
    rng = np.random.default_rng(11)
    for _ in range(3):
        key = [int(bit) for bit in rng.integers(0, 2, 80)]
        iv = [int(bit) for bit in rng.integers(0, 2, 80)]
        fast = Trivium(key, iv)
        slow = BitTrivium(key, iv)
        for _ in range(5):
            assert fast.next_word() == slow.word()


def test_entropy_words_give_key_and_iv_bits():
    words = [0x00000001, 0x80000000, 0x0000FFFF, 0x00010000, 0x80000000]
    key, iv = key_from_entropy(words)
    assert key[0] == 1 and sum(key) == 1 + 1 + 16
    assert key[63] == 1 and key[64:80] == [1] * 16
    assert iv[32] == 1 and iv[79] == 1 and sum(iv) == 2


# Mask reduction

def test_reduction_matches_exact_integers():
    rng = np.random.default_rng(12)
    words = [0, 1, (1 << 32) - 1, 1 << 32, (1 << 63), (1 << 64) - 1, (1 << 64) - (1 << 32)]
    words += [int(w) for w in rng.integers(0, 1 << 63, 2000, dtype=np.uint64) * 2 + 1]
    for q in (3, 17, 3329, Q_DILITHIUM, Q_MERSENNE, int(arith.ntt_prime(rng, 13))):
        got = reduce_masks(np.array(words, dtype=np.uint64), q)
        expect = [(w * q) >> 64 for w in words]
        assert [int(v) for v in got] == expect
        assert int(got.max()) < q


# Scalar reference of masked jobs, coefficient by coefficient

class ScalarReference:
    """Streams, keyings and pointwise instructions of the specification, in Python integers."""

    def __init__(self, lanes, words):
        self.lanes = lanes
        self.words = list(words)
        self.position = 0
        self.streams = None
        self.jobs = 0

    def start(self):
        if self.streams is None:
            count = 10 * self.lanes
            words = self.words[self.position:self.position + count]
            assert len(words) == count, "the model used fewer entropy words than the rules need"
            self.position += count
            self.streams = [BitTrivium(*key_from_entropy(words[5 * s:5 * s + 5]))
                            for s in range(2 * self.lanes)]
        self.jobs += 1

    def end(self, ok, interval):
        if not ok or self.jobs >= max(interval, 1):
            self.streams = None
            self.jobs = 0

    def mask(self, stream, q):
        return (self.streams[stream].word() * q) >> 64

    def run(self, program, loads, q, stop=None):
        """Shares after the program's pointwise instructions; loads maps slot to its shares."""
        slots = {slot: [list(map(int, share)) for share in value] for slot, value in loads.items()}
        inverse = pow(R, -1, q)
        for instruction in program[:stop]:
            op = instruction.opcode
            if op in (0x10, 0x11):
                continue
            a = slots.get(instruction.a)
            b = slots.get(instruction.b)
            n = len(a[0])
            d = [[0] * n, [0] * n]
            for i in range(n):
                lane = (i >> 1) % self.lanes
                if op == 0x03:
                    r = self.mask(2 * lane, q)
                    r_prime = self.mask(2 * lane + 1, q)
                    b0 = (b[0][i] + r_prime) % q
                    b1 = (b[1][i] - r_prime) % q
                    d[0][i] = (a[0][i] * b0 * inverse + (a[0][i] * b1 * inverse + r)) % q
                    d[1][i] = (a[1][i] * b1 * inverse + (a[1][i] * b0 * inverse - r)) % q
                elif op == 0x07:
                    r = self.mask(2 * lane, q)
                    d[0][i] = (a[0][i] + r) % q
                    d[1][i] = (a[1][i] - r) % q
                elif op == 0x08:
                    d[0][i] = (a[0][i] + a[1][i]) % q
                elif op in (0x04, 0x05):
                    sign = 1 if op == 0x04 else -1
                    d[0][i] = (a[0][i] + sign * b[0][i]) % q
                    d[1][i] = (a[1][i] + sign * b[1][i]) % q
            slots[instruction.d] = d
        return slots


def read_shares(s, job, buffer, offset=0):
    n = job.n
    base = job.buffers[buffer] + offset
    share0 = engine_isa.bytes_to_words(s.memory.read(base, 4 * n))
    share1 = engine_isa.bytes_to_words(s.memory.read(base + job.descriptor.share_offset, 4 * n))
    return [list(map(int, share0)), list(map(int, share1))]


def pointwise_program():
    return [HLOAD(0, 0), HLOAD(1, 1), PMUL(2, 0, 1), REFRESH(2, 2), PMUL(0, 0, 0),
            PSUB(1, 1, 1), UNMASK(1, 2), PADD(1, 1, 0), HSTORE(2, 2, 0), HSTORE(0, 2, 256),
            HSTORE(1, 2, 512)]


def test_masks_follow_lanes_keyings_and_moduli():
    """Jobs on alternating moduli under shared keys, a job stopped ILLEGAL, and a reseed."""
    for lanes, interval in ((2, 3), (4, 2), (1, 4)):
        s = MaskedScenario("order", 20 + lanes, lanes=lanes)
        s.setup_ring(0)
        s.reseed_interval(interval)
        plan = []
        moduli = [7681, Q_MERSENNE, 3, Q_DILITHIUM, 12289, 7681]
        for number, q in enumerate(moduli):
            program = pointwise_program()
            if number == 3:
                # Started, then refused at its PSUB: the keys drop after it
                program[5] = PSUB(1, 1, 3)
            job = s.masked_job(6, program, q=q)
            loads = {0: s.place_secret(job, 0, 0, s.residues(64, q)),
                     1: s.place_secret(job, 1, 0, s.residues(64, q))}
            s.submit(0, [job])
            plan.append((job, program, loads, number != 3))
        s.wait(0)

        reference = ScalarReference(lanes, s.block.epochs[-1])
        for job, program, loads, ok in plan:
            reference.start()
            expect = reference.run(program, loads, job.q, None if ok else 5)
            reference.end(ok, interval)
            if not ok:
                continue
            for slot, offset in ((2, 0), (0, 256), (1, 512)):
                assert read_shares(s, job, 2, offset) == expect[slot], (lanes, job.q, slot)
        assert reference.position == len(s.block.epochs[-1])


# Share sums against the engine's model

def engine_result(program, q, log2n, inputs, psi, scale):
    """Host words the engine's model stores for the unmasked program, buffer 2."""
    s = Scenario("engine", 1)
    s.setup_ring(0, 1)
    job = s.job(log2n, program, q=q, psi=psi, scale=scale)
    for buffer, value in inputs.items():
        s.place_words(job.buffers[buffer], value)
    s.submit(0, [job])
    s.wait(0)
    n = 1 << log2n
    return {offset: engine_isa.bytes_to_words(s.memory.read(job.buffers[2] + offset, 4 * n))
            for offset in (0, 4 * n, 8 * n)}


def masked_run(program, q, log2n, secrets, psi, scale, lanes=2, seed=5, public=()):
    s = MaskedScenario("masked", seed, lanes=lanes)
    s.setup_ring(0)
    job = s.masked_job(log2n, program, q=q, psi=psi, scale=scale)
    for buffer, value in secrets.items():
        if buffer in public:
            s.place_shares(job, buffer, 0, [value])
        else:
            s.place_secret(job, buffer, 0, value)
    s.submit(0, [job])
    s.wait(0)
    n = 1 << log2n
    sums = {}
    for offset in (0, 4 * n, 8 * n):
        shares = read_shares(s, job, 2, offset)
        sums[offset] = (np.array(shares[0], dtype=np.uint64)
                        + np.array(shares[1], dtype=np.uint64)) % np.uint64(q)
    return sums, s


def compare_with_engine(masked, engine, q, log2n, lanes=2, seed=5, public=()):
    rng = np.random.default_rng(seed)
    psi = arith.root_of_unity(q, 2 << log2n, rng)
    scale = arith.scale_for_inverse(q, log2n, 2)
    n = 1 << log2n
    inputs = {buffer: rng.integers(0, q, n, dtype=np.uint64) for buffer in (0, 1)}
    inputs[0][:2] = [0, q - 1]
    expect = engine_result(engine, q, log2n, inputs, psi, scale)
    got, _ = masked_run(masked, q, log2n, inputs, psi, scale, lanes, seed, public)
    for offset in expect:
        assert np.array_equal(got[offset], expect[offset]), (q, log2n, offset)


def test_every_operation_sums_to_the_engine_result():
    e = engine_isa
    n64 = 64
    cases = [
        # (masked program, engine program)
        ([HLOAD(0, 0), NTT(0), HSTORE(0, 2)], [e.HLOAD(0, 0), e.NTT(0), e.HSTORE(0, 2)]),
        ([HLOAD(0, 0), INTT(0), HSTORE(0, 2)], [e.HLOAD(0, 0), e.INTT(0), e.HSTORE(0, 2)]),
        ([HLOAD(0, 0), HLOAD(1, 1), PMUL(2, 0, 1), PADD(0, 0, 1), PSUB(1, 0, 1),
          HSTORE(2, 2), HSTORE(0, 2, 4 * n64), HSTORE(1, 2, 8 * n64)],
         [e.HLOAD(0, 0), e.HLOAD(1, 1), e.PMUL(2, 0, 1), e.PADD(0, 0, 1), e.PSUB(1, 0, 1),
          e.HSTORE(2, 2), e.HSTORE(0, 2, 4 * n64), e.HSTORE(1, 2, 8 * n64)]),
        # PMUL a, a, PADD d, a, a and PSUB d, a, a
        ([HLOAD(0, 0), PMUL(2, 0, 0), PADD(1, 0, 0), PSUB(0, 0, 0), HSTORE(2, 2),
          HSTORE(1, 2, 4 * n64), HSTORE(0, 2, 8 * n64)],
         [e.HLOAD(0, 0), e.PMUL(2, 0, 0), e.PADD(1, 0, 0), e.PSUB(0, 0, 0), e.HSTORE(2, 2),
          e.HSTORE(1, 2, 4 * n64), e.HSTORE(0, 2, 8 * n64)]),
        # REFRESH and UNMASK leave the value
        ([HLOAD(0, 0), REFRESH(1, 0), REFRESH(1, 1), UNMASK(2, 1), HSTORE(2, 2),
          HSTORE(1, 2, 4 * n64), HSTORE(0, 2, 8 * n64)],
         [e.HLOAD(0, 0), e.HLOAD(1, 0), e.HLOAD(2, 0), e.HSTORE(2, 2), e.HSTORE(1, 2, 4 * n64),
          e.HSTORE(0, 2, 8 * n64)]),
    ]
    for q, log2n in ((7681, 6), (Q_DILITHIUM, 6), (arith.largest_ntt_prime(7), 6)):
        for masked, engine in cases:
            for lanes in (1, 2, 4):
                compare_with_engine(masked, engine, q, log2n, lanes)


def unmasked_run(program, job, memory_words):
    """Host words a program stores when run on unmasked values with the engine's functions."""
    d = job.descriptor
    n, q = job.n, job.q
    seeds = memory_words(d.seed_addr, 128)
    zeta = arith.zeta_from_seeds(seeds[:64], seeds[64:], q, d.layers)
    slots = [None] * 3
    stored = {}
    for instruction in program:
        op = instruction.opcode
        a = slots[instruction.a]
        b = slots[instruction.b]
        if op == 0x01:
            slots[instruction.d] = arith.ntt(slots[instruction.d], zeta, q, d.layers)
        elif op == 0x02:
            slots[instruction.d] = arith.intt(slots[instruction.d], zeta, q, d.layers, d.scale)
        elif op == 0x03:
            slots[instruction.d] = arith.pmul(a, b, q)
        elif op == 0x04:
            slots[instruction.d] = arith.padd(a, b, q)
        elif op == 0x05:
            slots[instruction.d] = arith.psub(a, b, q)
        elif op in (0x07, 0x08):
            slots[instruction.d] = a.copy()
        elif op == 0x10:
            base = d.buffers[instruction.buffer] + instruction.offset
            value = memory_words(base, n)
            if instruction.shares == 2:
                value = arith.add_mod(value, memory_words(base + d.share_offset, n), q)
            slots[instruction.d] = value
        elif op == 0x11:
            stored[d.buffers[instruction.buffer] + instruction.offset] = slots[instruction.a]
    return stored


def test_random_programs_sum_to_unmasked_runs():
    from apy_model import msk_programs
    for lanes in (1, 2, 4):
        s = MaskedScenario("random", 50 + lanes, lanes=lanes)
        s.setup_ring(0, size=5)
        s.reseed_interval(3)
        jobs = [msk_programs.random_job(s, int(s.rng.integers(6, 9)), int(s.rng.integers(6, 24)))
                for _ in range(12)]

        def initial_words(address, count):
            data = bytearray()
            for beat in range(address - address % 32, address + 4 * count, 32):
                data += s.memory.initial.get(beat, bytes(32))
            start = address % 32
            return engine_isa.bytes_to_words(bytes(data[start:start + 4 * count]))

        expected = [unmasked_run(job.program, job, initial_words) for job in jobs]
        s.submit(0, jobs)
        s.wait(0)
        for job, stores in zip(jobs, expected):
            for address, value in stores.items():
                share0 = engine_isa.bytes_to_words(s.memory.read(address, 4 * job.n))
                share1 = engine_isa.bytes_to_words(
                    s.memory.read(address + job.descriptor.share_offset, 4 * job.n))
                total = arith.add_mod(share0, share1, job.q)
                assert np.array_equal(total, value), (lanes, hex(address))


def test_public_load_and_store_of_share_zero():
    q = 7681
    rng = np.random.default_rng(3)
    psi = arith.root_of_unity(q, 128, rng)
    scale = arith.scale_for_inverse(q, 6, 2)
    x = rng.integers(0, q, 64, dtype=np.uint64)
    s = MaskedScenario("public", 3)
    s.setup_ring(0)
    job = s.masked_job(6, [HLOAD(0, 0, shares=1), NTT(0), HSTORE(0, 1, shares=1),
                           HSTORE(0, 2, shares=2)], q=q, psi=psi, scale=scale)
    s.place_shares(job, 0, 0, [x])
    s.submit(0, [job])
    s.wait(0)
    expect = arith.ntt(x, arith.zeta_direct(q, psi, 6), q, 6)
    assert read_shares(s, job, 2)[1] == [0] * 64
    assert read_shares(s, job, 2)[0] == list(map(int, expect))
    written = {address for address, _, _ in s.memory.writes}
    # Share 1 of the shares = 1 store is not written
    assert job.buffers[1] + job.descriptor.share_offset not in written
    assert job.buffers[1] in written


def test_dilithium_sequence_sums_to_the_engine_result():
    """NTT of y, c * s1 with c public, y + c * s1 and INTT, at N = 256."""
    e = engine_isa
    masked = [HLOAD(0, 0), HLOAD(1, 1, shares=1), HLOAD(2, 0, 4096), NTT(0), NTT(1), NTT(2),
              PMUL(1, 1, 2), PADD(0, 0, 1), INTT(0), HSTORE(0, 2)]
    engine = [e.HLOAD(0, 0), e.HLOAD(1, 1), e.HLOAD(2, 0, 4096), e.NTT(0), e.NTT(1),
              e.NTT(2), e.PMUL(1, 1, 2), e.PADD(0, 0, 1), e.INTT(0), e.HSTORE(0, 2)]
    q = Q_DILITHIUM
    rng = np.random.default_rng(8)
    psi = arith.root_of_unity(q, 512, rng)
    scale = arith.scale_for_inverse(q, 8, 1)
    y = rng.integers(0, q, 256, dtype=np.uint64)
    c = rng.integers(0, q, 256, dtype=np.uint64)
    s1 = rng.integers(0, q, 256, dtype=np.uint64)
    buffer0 = np.concatenate([y, np.zeros(1024 - 256, dtype=np.uint64), s1])
    s = Scenario("engine", 1)
    s.setup_ring(0, 1)
    job = s.job(8, engine, q=q, psi=psi, scale=scale, buffer_bytes=64 * 256)
    s.place_words(job.buffers[0], buffer0)
    s.place_words(job.buffers[1], c)
    s.submit(0, [job])
    s.wait(0)
    expect = engine_isa.bytes_to_words(s.memory.read(job.buffers[2], 1024))

    m = MaskedScenario("masked", 8)
    m.setup_ring(0)
    mjob = m.masked_job(8, masked, q=q, psi=psi, scale=scale, share_offset=8192,
                        buffer_bytes=64 * 256)
    m.place_secret(mjob, 0, 0, y)
    m.place_secret(mjob, 0, 4096, s1)
    m.place_shares(mjob, 1, 0, [c])
    m.submit(0, [mjob])
    m.wait(0)
    shares = read_shares(m, mjob, 2)
    total = (np.array(shares[0], dtype=np.uint64) + np.array(shares[1], dtype=np.uint64)) % q
    assert np.array_equal(total, expect)


# Distribution

# Chi-square bound at 16 degrees of freedom for p = 0.001 (q = 17, so 17
# residues). Seeds are fixed, so the check gives the same answer every run.
CHI_SQUARE_16 = 39.25


def chi_square_uniform(samples, q):
    counts = np.bincount(samples, minlength=q)
    expected = len(samples) / q
    return float(((counts - expected) ** 2 / expected).sum())


def chi_square_two(first, second, q):
    """Chi-square of the 2 x q table of two sample sets (q - 1 degrees of freedom)."""
    table = np.array([np.bincount(first, minlength=q), np.bincount(second, minlength=q)],
                     dtype=float)
    expected = table.sum(axis=1, keepdims=True) * table.sum(axis=0, keepdims=True) / table.sum()
    return float(((table - expected) ** 2 / expected).sum())


def test_masked_outputs_are_uniform_and_independent_of_the_secret():
    q = 17
    n = 64
    runs = 300
    rng = np.random.default_rng(31)
    public = np.full(n, 5, dtype=np.uint64)
    outputs = {}
    for secret_value in (0, 9):
        secret = np.full(n, secret_value, dtype=np.uint64)
        collected = {"pmul0": [], "pmul1": [], "square0": [], "refresh0": [], "refresh1": []}
        unit = MaskUnit(2, lambda: int(rng.integers(0, 1 << 32)))
        for _ in range(runs):
            unit.drop()
            unit.start_job()
            # The input sharing itself is fixed, so only the masks vary
            share0 = np.full(n, 3, dtype=np.uint64)
            share1 = (secret + np.uint64(q) - share0) % np.uint64(q)
            r, r_prime = unit.pointwise(n, q, True)
            d = pmul_masked((share0, share1), (public, np.zeros(n, dtype=np.uint64)), r,
                            r_prime, q)
            collected["pmul0"].append(d[0])
            collected["pmul1"].append(d[1])
            r, r_prime = unit.pointwise(n, q, True)
            collected["square0"].append(pmul_masked((share0, share1), (share0, share1), r,
                                                    r_prime, q)[0])
            r, _ = unit.pointwise(n, q, False)
            d = refresh_masked((share0, share1), r, q)
            collected["refresh0"].append(d[0])
            collected["refresh1"].append(d[1])
        outputs[secret_value] = {name: np.concatenate(values).astype(np.int64)
                                 for name, values in collected.items()}
        for name, samples in outputs[secret_value].items():
            statistic = chi_square_uniform(samples, q)
            assert statistic < CHI_SQUARE_16, (secret_value, name, statistic)
    for name in outputs[0]:
        statistic = chi_square_two(outputs[0][name], outputs[9][name], q)
        assert statistic < CHI_SQUARE_16, (name, statistic)


# Keying rules

def keying_scenario(interval, lanes=2, seed=40):
    s = MaskedScenario("keys", seed, lanes=lanes)
    s.setup_ring(0)
    s.reseed_interval(interval)
    return s


def refresh_job(s, q=7681, program=None):
    job = s.masked_job(6, program or [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1)], q=q)
    s.place_secret(job, 0, 0, s.residues(64, q))
    return job


def test_keying_example_of_the_specification():
    """Interval 2: A and B on keying 0, C aborted in its PMUL on keying 1, D on keying 2."""
    for lanes in (1, 2, 4):
        s = keying_scenario(2, lanes)
        a, b = refresh_job(s), refresh_job(s)
        s.submit(0, [a, b])
        s.wait(0)
        assert s.block.unit.keyings == 1 and len(s.block.epochs[-1]) == 10 * lanes
        c = refresh_job(s, program=[HLOAD(0, 0), HLOAD(1, 0), PMUL(2, 0, 1), HSTORE(2, 1)])
        s.submit(0, [c], fate="abort", partial=True)
        s.abort(0)
        s.wait_idle(0)
        assert s.block.unit.keyings == 2 and not s.block.unit.keyed
        s.setup_ring(0)
        d = refresh_job(s)
        s.submit(0, [d])
        s.wait(0)
        assert s.block.unit.keyings == 3 and len(s.block.epochs[-1]) == 30 * lanes
        records = [record for _, record in s.block.completions]
        assert [record.status for record in records] == [STATUS_OK, STATUS_OK, STATUS_ABORTED,
                                                         STATUS_OK]


def test_jobs_that_never_start_keep_the_keys():
    s = keying_scenario(3)
    first = refresh_job(s)
    bad_descriptor = refresh_job(s)
    bad_descriptor.descriptor.layers = 5
    illegal_first = refresh_job(s, program=[PMUL(2, 0, 1)])
    fetch_error = refresh_job(s)
    s.error_range(fetch_error.descriptor.prog_addr, fetch_error.descriptor.prog_addr + 31)
    last = refresh_job(s)
    s.submit(0, [first, bad_descriptor, illegal_first, fetch_error, last])
    s.wait(0)
    records = [record for _, record in s.block.completions]
    assert [record.status for record in records] == [STATUS_OK, STATUS_DESC_ERROR,
                                                     STATUS_ILLEGAL, STATUS_BUS_ERROR, STATUS_OK]
    # Neither counted nor dropping: two jobs on keying 0, which stays
    assert s.block.unit.keyings == 1 and s.block.unit.jobs == 2 and s.block.unit.keyed
    for record in records[2:4]:
        assert record.cycles_known and record.cycles == 0
    assert not records[0].cycles_known


def test_abort_while_waiting_for_keys_keeps_them():
    s = keying_scenario(1)
    s.submit(0, [refresh_job(s)])
    s.wait(0)
    waiting = refresh_job(s)
    s.submit(0, [waiting], fate="abort", waiting=True)
    s.abort(0)
    s.wait_idle(0)
    s.setup_ring(0)
    s.submit(0, [refresh_job(s)])
    s.wait(0)
    records = [record for _, record in s.block.completions]
    assert [record.status for record in records] == [STATUS_OK, STATUS_ABORTED, STATUS_OK]
    assert records[1].cycles_known and records[1].cycles == 0
    assert s.block.unit.keyings == 2


def test_interval_zero_acts_as_one_and_reset_discards():
    s = keying_scenario(0)
    s.submit(0, [refresh_job(s), refresh_job(s)])
    s.wait(0)
    assert s.block.unit.keyings == 2
    s.reset()
    assert s.block.read(REG_RESEED_INTERVAL) == 1 and len(s.block.epochs) == 2
    s.setup_ring(0)
    s.submit(0, [refresh_job(s)])
    s.wait(0)
    assert len(s.block.epochs[-1]) == 20


def test_reset_and_abort_fates():
    s = keying_scenario(4)
    s.submit(0, [refresh_job(s)])
    s.wait(0)
    cut = refresh_job(s)
    s.submit(0, [cut], fate="reset", partial=True)
    s.reset()
    assert not s.block.unit.keyed and s.block.epochs[-1] == []
    with_data = keying_scenario(4)
    job = refresh_job(with_data)
    with_data.submit(0, [job], fate="abort", partial=True)
    with_data.abort(0)
    with_data.wait_idle(0)
    assert with_data.memory.optional_writes and not with_data.memory.writes[:-1]


# Descriptor, instructions and errors

def test_descriptor_rules():
    good = dict(job_tag=1, log2n=8, layers=8, prog_len=4, prog_addr=0x1000, q=7681, qinv=0,
                scale=0, seed_addr=0x2000)
    assert MaskedDescriptor(**good).error() is None
    for change in (dict(log2n=5, layers=5), dict(log2n=13, layers=13), dict(layers=7),
                   dict(q=7680), dict(q=1), dict(q=1 << 31), dict(prog_len=0),
                   dict(prog_len=257), dict(prog_addr=0x1010), dict(seed_addr=0x2008)):
        assert MaskedDescriptor(**{**good, **change}).error() is not None, change
    for change in (dict(q=3), dict(q=Q_MERSENNE), dict(prog_len=256), dict(log2n=6, layers=6),
                   dict(log2n=12, layers=12)):
        assert MaskedDescriptor(**{**good, **change}).error() is None, change
    descriptor = MaskedDescriptor(**good)
    descriptor.share_offset = 0x12345
    assert MaskedDescriptor.decode(descriptor.encode()).share_offset == 0x12345


def test_instruction_layout():
    word = HLOAD(2, 1, 0x40, shares=2, ignored=0x3FFF).encode()
    assert word & 0xFF == 0x10 and (word >> 8) & 3 == 2 and (word >> 14) & 3 == 1
    assert (word >> 16) & 3 == 2 and (word >> 18) & 0x3FFF == 0x3FFF and word >> 32 == 0x40
    assert MaskedInstruction.decode(word) == HLOAD(2, 1, 0x40, shares=2, ignored=0x3FFF)
    assert RAW(0x0000_0010_0000_0003).opcode == 0x03


ILLEGAL_CASES = [
    # (program, index)
    ([HLOAD(0, 0), RAW(0x06)], 1),
    ([HLOAD(0, 0), RAW(0x12)], 1),
    ([HLOAD(0, 0), RAW(0x13)], 1),
    ([HLOAD(0, 0), RAW(0x14)], 1),
    ([HLOAD(0, 0), RAW(0x15)], 1),
    ([HLOAD(0, 0), RAW(0x00)], 1),
    ([HLOAD(0, 0), RAW(0xFF)], 1),
    ([HLOAD(3, 0)], 0),
    ([HLOAD(0, 3)], 0),
    ([HLOAD(0, 0), NTT(3)], 1),
    ([HLOAD(0, 0), PMUL(1, 0, 3)], 1),
    ([HLOAD(0, 0), PADD(3, 0, 0)], 1),
    ([HLOAD(0, 0), REFRESH(1, 3)], 1),
    ([HLOAD(0, 0), UNMASK(3, 0)], 1),
    ([HLOAD(0, 0), HSTORE(3, 1)], 1),
    ([HLOAD(0, 0, shares=0)], 0),
    ([HLOAD(0, 0, shares=3)], 0),
    ([HLOAD(0, 0), HSTORE(0, 1, shares=0)], 1),
    ([HLOAD(0, 0, offset=16)], 0),
    ([HLOAD(0, 0), HSTORE(0, 1, offset=4)], 1),
    ([HLOAD(0, 0), PSUB(1, 0, 2)], 1),
    ([NTT(0)], 0),
    ([HLOAD(0, 0), INTT(1)], 1),
    ([HLOAD(0, 0), REFRESH(1, 2)], 1),
    ([HLOAD(0, 0), UNMASK(1, 1)], 1),
    ([HLOAD(0, 0), HSTORE(1, 1)], 1),
]


def test_illegal_cases():
    for program, index in ILLEGAL_CASES:
        s = MaskedScenario("illegal", 2)
        s.setup_ring(0)
        job = refresh_job(s, program=program)
        s.submit(0, [job])
        s.wait(0)
        record = s.block.completions[-1][1]
        assert (record.status, record.index) == (STATUS_ILLEGAL, index), program
        assert s.block.unit.keyings == (1 if index else 0)
    # A share 1 address out of line is refused only with shares = 2
    for shares, status in ((2, STATUS_ILLEGAL), (1, STATUS_OK)):
        s = MaskedScenario("share offset", 2)
        s.setup_ring(0)
        job = s.masked_job(6, [HLOAD(0, 0, shares=shares), HSTORE(0, 1, shares=1)],
                           share_offset=1040)
        s.place_shares(job, 0, 0, [s.residues(64, job.q), s.residues(64, job.q)])
        s.submit(0, [job])
        s.wait(0)
        assert s.block.completions[-1][1].status == status


def test_bus_errors():
    # Data read in share 1: started, so the keys drop
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), REFRESH(1, 0), HLOAD(2, 1), HSTORE(2, 2)])
    s.place_secret(job, 1, 0, s.residues(64, job.q))
    share1 = job.buffers[1] + job.descriptor.share_offset
    s.error_range(share1 + 64, share1 + 95, 3)
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    assert (record.status, record.index) == (STATUS_BUS_ERROR, 2) and not s.block.unit.keyed
    # Data write in share 0: both shares are still sent
    s = keying_scenario(4)
    job = refresh_job(s)
    s.error_range(job.buffers[1], job.buffers[1] + 31)
    s.submit(0, [job])
    s.wait(0)
    beats = {address for address, _, _ in s.memory.writes}
    share1 = job.buffers[1] + job.descriptor.share_offset
    assert job.buffers[1] in beats and share1 in beats and share1 + 224 in beats
    assert s.block.completions[-1][1].status == STATUS_BUS_ERROR
    # Seeds, with a transform first: the transform is ILLEGAL at 0, and the
    # bus error is reported over it. Nothing issued, so the keys stay.
    s = keying_scenario(4)
    job = refresh_job(s, program=[NTT(0), HSTORE(0, 1)])
    s.error_range(job.descriptor.seed_addr + 480, job.descriptor.seed_addr + 511)
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    assert (record.status, record.index) == (STATUS_BUS_ERROR, 0)
    assert s.block.unit.keyings == 0 and not s.block.core.last.issue_unknown
    # Data write in share 0, then illegal instructions: BUS_ERROR with the
    # store's index, whichever the block met first
    for tail in ([RAW(0x00)], [RAW(0x06)], [PADD(1, 0, 0), RAW(0x00)], [NTT(2)]):
        s = keying_scenario(4)
        job = refresh_job(s, program=[HLOAD(0, 0), HSTORE(0, 1)] + tail)
        s.error_range(job.buffers[1] + 64, job.buffers[1] + 95, 2)
        s.submit(0, [job])
        s.wait(0)
        record = s.block.completions[-1][1]
        assert (record.status, record.index) == (STATUS_BUS_ERROR, 1), tail
        assert s.block.unit.keyings == 1 and not s.block.unit.keyed
    # A data read error ahead of an illegal instruction
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), RAW(0x00)])
    s.error_range(job.buffers[0] + 32, job.buffers[0] + 63, 3)
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    assert (record.status, record.index) == (STATUS_BUS_ERROR, 0)
    # A store that may issue behind the failing one writes optional beats,
    # and its ranges stay quiet once the error has come back
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), HSTORE(0, 1), HSTORE(0, 2), RAW(0x00)])
    s.error_range(job.buffers[1] + 64, job.buffers[1] + 95, 2)
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    assert (record.status, record.index) == (STATUS_BUS_ERROR, 1)
    optional = {address for address, _, _ in s.memory.optional_writes}
    share1 = job.buffers[2] + job.descriptor.share_offset
    assert {job.buffers[2], share1, share1 + 224} <= optional
    assert not optional & {address for address, _, _ in s.memory.writes}
    failing = (job.buffers[1], job.buffers[1] + 255)
    assert {(*failing, job.buffers[2], job.buffers[2] + 255),
            (*failing, share1, share1 + 255)} == set(s.block.quiet)
    # A second load that may issue beside a failing one may fail as well:
    # the index is left open, and the store behind it is kept quiet after
    # either error, with its strobes checked, though the second may never come
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), HLOAD(1, 1), HSTORE(1, 2)])
    s.error_range(job.buffers[0], job.buffers[0] + 31, 2)
    s.error_range(job.buffers[1], job.buffers[1] + 31, 2)
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    assert record.status == STATUS_BUS_ERROR and not record.index_known
    share1 = job.buffers[2] + job.descriptor.share_offset
    stores = {(job.buffers[2], job.buffers[2] + 255), (share1, share1 + 255)}
    lists = {}
    for (failing_low, _, low, high), flags in zip(s.block.quiet, s.block.quiet_flags):
        lists.setdefault((failing_low, flags), set()).add((low, high))
    second = job.buffers[1] + job.descriptor.share_offset
    assert lists.pop((job.buffers[1], 3)) == stores
    assert lists.pop((job.buffers[0], 1)) == stores | {(job.buffers[1], job.buffers[1] + 255),
                                                       (second, second + 255)}
    assert not lists and len(s.memory.writes) == 1 and not s.memory.optional_writes
    # A program error leaves the strobes of the instructions before it open
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), HSTORE(0, 1)] * 2 + [HSTORE(0, 2)])
    s.error_range(job.descriptor.prog_addr + 32, job.descriptor.prog_addr + 63, 3)
    s.submit(0, [job])
    s.wait(0)
    assert s.block.completions[-1][1].status == STATUS_BUS_ERROR
    assert s.block.quiet and set(s.block.quiet_flags) == {0}
    # Seeds, with a load first: the job may or may not have issued, so later
    # masks are refused
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), REFRESH(1, 0), NTT(1), HSTORE(1, 1)])
    s.error_range(job.descriptor.seed_addr, job.descriptor.seed_addr + 31)
    s.submit(0, [job])
    s.wait(0)
    assert s.block.completions[-1][1].status == STATUS_BUS_ERROR
    try:
        s.submit(0, [refresh_job(s)])
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("masks after an unknown keying were accepted")


def test_abort_while_draining_after_a_bus_error():
    """ABORTED, every write optional, later ranges still quiet, and the keys drop."""
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), HSTORE(0, 1), HLOAD(1, 2), HSTORE(0, 2, 512)])
    s.place_secret(job, 2, 0, s.residues(64, job.q))
    s.error_range(job.buffers[2] + 32, job.buffers[2] + 63, 2)
    s.submit(0, [job], fate="abort", partial=True, after_error=True)
    s.abort(0)
    s.wait_idle(0)
    record = s.block.completions[-1][1]
    assert record.status == STATUS_ABORTED and not record.index_known
    # The later store shares the failing load's buffer, so it waits and never issues
    assert len(s.memory.writes) == 1 and len(s.memory.optional_writes) == 16
    later = job.buffers[2] + 512
    assert {(low, flags) for (_, _, low, _), flags in zip(s.block.quiet, s.block.quiet_flags)} \
        == {(later, 1), (later + job.descriptor.share_offset, 1)}
    assert not s.block.unit.keyed
    # Without a bus error the promise cannot hold
    s = keying_scenario(4)
    try:
        s.submit(0, [refresh_job(s)], fate="abort", partial=True, after_error=True)
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("an abort after an error that never comes was accepted")


def test_a_failing_store_that_may_issue_lists_its_error_beats():
    """Behind a failing load, a store that may issue and fails is optional, error beats too."""
    s = keying_scenario(4)
    job = refresh_job(s, program=[HLOAD(0, 0), HLOAD(1, 0, 256), HSTORE(0, 1), HSTORE(1, 2)])
    s.place_secret(job, 0, 256, s.residues(64, job.q))
    s.error_range(job.buffers[0] + 256, job.buffers[0] + 287, 2)
    s.error_range(job.buffers[1] + 32, job.buffers[1] + 63, 3)
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    assert record.status == STATUS_BUS_ERROR and not record.index_known
    optional = {address for address, _, _ in s.memory.optional_writes}
    assert job.buffers[1] + 32 in optional and len(optional) == 16
    assert s.memory.beats.get(job.buffers[1] + 32) is None


def test_registers():
    s = MaskedScenario("registers", 1, lanes=4)
    block = s.block
    assert block.read(0x000) == 0x41504D4B
    assert block.read(0x004) == 4 | 8 << 16 | 1 << 24
    block.write(REG_RESEED_INTERVAL, 0x1FF)
    assert block.read(REG_RESEED_INTERVAL) == 0xFF
    block.write(ring_register(0, 0x14), 7)
    assert block.read(ring_register(0, 0x14)) == 0
    block.write(ring_register(0, 0x10), 2)
    block.write(ring_register(0, CONTROL), 1)
    assert block.read(ring_register(0, STATUS)) & 1
    assert block.read(0x018) == 0 and block.read(0x00C) == 0 and block.read(0x300) == 0


def test_completion_record_layout():
    s = keying_scenario(1)
    job = refresh_job(s)
    job.descriptor.q = 4
    s.submit(0, [job])
    s.wait(0)
    record = s.block.completions[-1][1]
    words = np.frombuffer(record.encode(), dtype="<u4")
    assert words[1] == STATUS_DESC_ERROR | 1 << 31 and not words[2:].any()
    assert isinstance(record, Completion) and record.cycles_known


def test_rings_side_by_side_only_without_masks_at_interval_one():
    s = keying_scenario(1)
    s.setup_ring(3)
    plain = [HLOAD(0, 0), NTT(0), HSTORE(0, 1)]
    s.submit(0, [refresh_job(s, program=plain)])
    s.submit(3, [refresh_job(s, program=plain)])
    s.wait(0)
    s.wait(3)
    for interval, program in ((1, None), (2, plain)):
        s.reseed_interval(interval)
        s.submit(0, [refresh_job(s, program=program)])
        try:
            s.submit(3, [refresh_job(s, program=plain)])
        except AmbiguousTest:
            s.block.waited_for(0)
            continue
        raise AssertionError(f"rings side by side at interval {interval} were accepted")


def test_masks_left_to_timing_are_listed_by_share_sum():
    """Rings side by side: masked stores are listed by sum, public ones stay exact."""
    s = keying_scenario(3)
    s.free_masks()
    s.setup_ring(3)
    masked = [HLOAD(0, 0), REFRESH(1, 0), HSTORE(1, 1), UNMASK(2, 1), HSTORE(2, 2)]
    jobs = [refresh_job(s, program=masked) for _ in range(2)]
    loaded = refresh_job(s, program=[HLOAD(0, 1), PADD(1, 0, 0), HSTORE(1, 2),
                                     UNMASK(2, 0), HSTORE(2, 1, 256)])
    loaded.buffers[1] = jobs[0].buffers[1]
    s.submit(0, jobs[:1])
    s.submit(3, jobs[1:])
    s.wait(0)
    s.wait(3)
    s.submit(0, [loaded])
    s.wait(0)
    masks = {address: mask for address, _, mask in s.memory.writes}
    data = {address: np.frombuffer(chunk, dtype="<u4") for address, chunk, _ in s.memory.writes}
    sums = {share0: (share1, q, words) for share0, share1, q, words in s.block.core.sums}
    for job in jobs:
        offset = job.descriptor.share_offset
        for beat in range(8):
            share0 = job.buffers[1] + 32 * beat
            assert masks[share0] == bytes(32) and masks[share0 + offset] == bytes(32)
            share1, q, words = sums[share0]
            assert share1 == share0 + offset and q == 7681
            assert (((data[share0].astype(np.uint64) + data[share1]) % q) == words).all()
            assert masks[job.buffers[2] + 32 * beat] == bytes([255]) * 32
    # A masked load of those stores is still listed, its unmasked copy exact
    assert loaded.buffers[2] in sums and masks[loaded.buffers[1] + 256] == bytes([255]) * 32
    public = refresh_job(s, program=[HLOAD(0, 1, shares=1), HSTORE(0, 2)])
    public.buffers[1] = jobs[1].buffers[1]
    try:
        s.submit(0, [public])
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("a public load of one share left to timing was accepted")


def test_keyings_left_to_timing_give_a_lower_bound():
    """Interval 3, words at the start kept, aborted jobs counted in neither bound."""
    s = keying_scenario(3)
    s.submit(0, [refresh_job(s)])
    s.wait(0)
    s.free_masks()
    s.setup_ring(3)
    s.submit(3, [refresh_job(s)], fate="abort", partial=True)
    s.submit(0, [refresh_job(s) for _ in range(4)])
    s.abort(3)
    s.wait_idle(3)
    s.wait(0)
    # Two of the four fit beside the first job's keying, two need one more
    assert s.block.confirmed_words(0) == 20 + 20
    assert s.block.spare_keyings(0) == 6
    s.reset()
    assert s.block.confirmed_words(1) == 0 and not s.block.unit.free


def test_buffers_written_by_one_job_and_read_ahead_by_the_next_are_refused():
    s = keying_scenario(1)
    first = refresh_job(s)
    second = refresh_job(s)
    first.buffers[1] = second.descriptor.seed_addr
    s.submit(0, [first], fate="abort", partial=True)
    try:
        s.submit(0, [second])
    except AmbiguousTest:
        return
    raise AssertionError("a program written by the job before was accepted")


# Vectors

def check_msk_vector_folder(folder):
    for name in ("expect_writes.txt", "optional_writes.txt"):
        for line in open(os.path.join(folder, name)):
            address, data, mask = line.split()
            assert len(address) == 16 and len(data) == 64 and int(address, 16) % 32 == 0
    shapes = {"W": 2, "R": 3, "P": 4, "M": 4, "I": 1, "D": 1, "X": 0}
    resets = 0
    for line in open(os.path.join(folder, "regs.txt")):
        fields = line.split()
        if not fields or fields[0] == "#":
            continue
        assert len(fields) == shapes[fields[0]] + 1, line
        resets += fields[0] == "X"
    meta = dict(line.split() for line in open(os.path.join(folder, "meta.txt")))
    assert {"lanes", "max_cycles", "seed"} <= set(meta) and int(meta["lanes"]) in (1, 2, 4)
    assert set(meta) - {"lanes", "max_cycles", "seed"} in (set(), {"read_latency_min",
                                                                   "read_latency_max"})
    for line in open(os.path.join(folder, "quiet.txt")):
        fields = line.split()
        assert len(fields) == 5 and int(fields[4], 16) <= 3, line
        assert int(fields[0], 16) <= int(fields[1], 16) and int(fields[2], 16) <= int(fields[3], 16)
    for line in open(os.path.join(folder, "figures.txt")):
        fields = line.split()
        assert len(fields) == 5, line
        if fields[0] == "throughput":
            assert int(fields[2], 16) <= int(fields[3], 16) and int(fields[4]) > 0
        else:
            int(fields[1], 16), int(fields[2], 16), int(fields[3]), float(fields[4])
    epochs = set()
    for line in open(os.path.join(folder, "entropy.txt")):
        kind, epoch, value = line.split()
        assert kind in ("U", "E", "L")
        epochs.add(int(epoch))
        int(value, 16)
    assert epochs == set(range(resets + 1))


def test_every_msk_case_builds():
    with tempfile.TemporaryDirectory() as folder:
        names = gen_vectors.case_files(gen_vectors.MSK_CASES_DIR)
        assert names and all(name.startswith("msk_") for name in names)
        for name in names:
            built = gen_vectors.build_case(gen_vectors.MSK_CASES_DIR, name, "msk")
            built.write_vectors(os.path.join(folder, name))
            check_msk_vector_folder(os.path.join(folder, name))


def main():
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
    if len(sys.argv) > 1:
        tests = [(name, value) for name, value in tests if any(word in name
                                                               for word in sys.argv[1:])]
    failed = 0
    for name, function in tests:
        start = time.time()
        try:
            function()
        except Exception as error:  # report every failure, then go on
            failed += 1
            print(f"FAIL {name}: {type(error).__name__}: {error}")
        else:
            print(f"ok   {name} ({time.time() - start:.1f} s)")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
