#!/usr/bin/env python3
"""Checks of the RNS model against Python integers and a whole hybrid key switch.

Runs under pytest, alone, or from test_model.py (make model-test).
"""

import os
import sys
import tempfile
import time

import numpy as np

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, MODEL_DIR)

from apy_model import AmbiguousTest, arith  # noqa: E402
from apy_model.block import CONTEXT, CONTROL, STATUS, ring_register  # noqa: E402
from apy_model.isa import STATUS_ABORTED, STATUS_BUS_ERROR, STATUS_DESC_ERROR, \
    STATUS_OK, bytes_to_words  # noqa: E402
from apy_model.rns import (OP_BCONV, OP_KSIP, OP_LINCOMB, STATUS_TABLE_ERROR, Group,  # noqa: E402
                           RnsCompletion, RnsDescriptor, negated_inverse, reduce)
from apy_model.rns_scenario import RnsScenario  # noqa: E402

import gen_vectors  # noqa: E402

R = 1 << 32
TOP_WORD = R - 1


def spec_result(total, p):
    """The specification's result of one exact sum, scalar Python integers only."""
    p_neg_inv = (-pow(p, -1, R)) % R
    m = (total % R) * p_neg_inv % R
    t = (total + m * p) // R
    for multiple in (32, 16, 8, 4, 2, 1):
        if t >= multiple * p:
            t -= multiple * p
    return t % R


def scenario(name="check", seed=1, macs=16):
    s = RnsScenario(name, seed, macs=macs)
    s.setup_ring(0, size=4)
    return s


def run(s, *jobs, ring=0):
    s.submit(ring, list(jobs))
    s.wait(ring)
    return [record for _, record in s.block.completions[-len(jobs):]]


def limb(s, group, poly, index, n):
    return [int(v) for v in bytes_to_words(s.memory.read(group.limb(poly, index), 4 * n))]


# Arithmetic

def test_reduce_matches_formula_for_any_words():
    rng = np.random.default_rng(3)
    for p in (3, 5, 257, 12289, (1 << 31) - 1, 2147483629, 1000000007):
        for _ in range(200):
            terms = int(rng.integers(1, 17))
            a = rng.integers(0, R, terms, dtype=np.uint64)
            b = rng.integers(0, R, terms, dtype=np.uint64)
            total = sum(int(x) * int(y) for x, y in zip(a, b))
            assert total < 1 << 68
            assert reduce(total, p, negated_inverse(p)) == spec_result(total, p)
        for a, b in ((TOP_WORD, TOP_WORD), (0, TOP_WORD), (p - 1, TOP_WORD), (TOP_WORD, p - 1)):
            total = 16 * a * b
            assert reduce(total, p, negated_inverse(p)) == spec_result(total, p)


def test_reduce_is_montgomery_product_below_p():
    rng = np.random.default_rng(4)
    for p in (3, 7681, 2147483629, (1 << 31) - 1):
        r_inverse = pow(R, -1, p)
        for _ in range(300):
            terms = int(rng.integers(1, 33))
            a = [int(v) for v in rng.integers(0, R, terms, dtype=np.uint64)]
            b = [int(v) for v in rng.integers(0, p, terms, dtype=np.uint64)]
            total = sum(x * y for x, y in zip(a, b))
            assert reduce(total, p, negated_inverse(p)) == total * r_inverse % p


def test_r5_full_range_key_words():
    """KSIP, p = 3, D = 1, digit and key words 2^32 - 1, and full-range keys on large moduli."""
    for p, digits in ((3, 1), (3, 16), (5, 16), (2147483629, 16), (2147483647, 3)):
        s = scenario(seed=p % 1000 + digits)
        n = 64
        words = [TOP_WORD] * (n - 4) + [0, 1, p, p - 1]
        d = [[np.array(words, dtype=np.uint64)] for _ in range(digits)]
        keys = [[[np.array(words[::-1], dtype=np.uint64)] for _ in range(digits)]
                for _ in range(2)]
        job = s.ksip(n, [p], digits, d=d, keys=keys)
        (record,) = run(s, job)
        assert record.status == STATUS_OK
        out0 = limb(s, job.groups[2], 0, 0, n)
        for c in range(n):
            total = digits * words[c] * words[n - 1 - c]
            assert out0[c] == spec_result(total, p)
        if p == 3 and digits == 1:
            # The lane's six subtractions stop at t < 64p, so the result is not reduced
            assert out0[4] == spec_result(TOP_WORD * TOP_WORD, 3) == 0xFFFFFF42


# Operations against Python integers

def test_bconv_is_fast_base_conversion():
    for seed, n, terms, limbs in ((10, 64, 1, 3), (11, 128, 4, 8), (12, 64, 8, 5),
                                  (13, 64, 32, 6)):
        s = scenario(seed=seed)
        moduli = s.moduli(terms + limbs, 29, 31)
        sources, targets = moduli[:terms], moduli[terms:]
        product = 1
        for q in sources:
            product *= q
        x = [int(v) for v in s.rng.integers(0, 1 << 62, n, dtype=np.uint64)]
        x = [v * (1 + v) % product for v in x[:-2]] + [0, product - 1]
        residues = [np.array([v % q for v in x], dtype=np.uint64) for q in sources]
        job = s.bconv(n, sources, targets, x=residues)
        (record,) = run(s, job)
        assert record.status == STATUS_OK
        outputs = [limb(s, job.groups[2], 0, j, n) for j in range(limbs)]
        for c in range(n):
            lifted = sum((x[c] % q) * pow(product // q, -1, q) % q * (product // q)
                         for q in sources)
            e = (lifted - x[c]) // product
            assert (lifted - x[c]) % product == 0 and 0 <= e < terms
            for j, p in enumerate(targets):
                assert outputs[j][c] == lifted % p


def test_ksip_is_inner_product_per_limb():
    s = scenario(seed=20)
    n, digits = 128, 3
    moduli = s.moduli(5, 20, 31)
    d = [[s.words(n) for p in moduli] for _ in range(digits)]
    keys = [[[s.words(n, p) for p in moduli] for _ in range(digits)] for _ in range(2)]
    job = s.ksip(n, moduli, digits, d=d, keys=keys)
    (record,) = run(s, job)
    assert record.status == STATUS_OK
    for m, p in enumerate(moduli):
        r_inverse = pow(R, -1, p)
        for c_out, out in enumerate(("out0", "out1")):
            got = limb(s, job.groups[2], c_out, m, n)
            for c in range(n):
                expect = sum(int(d[j][m][c]) * int(keys[c_out][j][m][c])
                             for j in range(digits)) * r_inverse % p
                assert got[c] == expect, (out, m, c)


def test_lincomb_is_linear_combination():
    for operands in (1, 2):
        s = scenario(seed=30 + operands)
        n = 64
        moduli = s.moduli(4, 3, 31) + [3, (1 << 31) - 1]
        u = [int(s.rng.integers(0, p)) for p in moduli]
        v = [int(s.rng.integers(0, p)) for p in moduli]
        a = [s.words(n) for _ in moduli]
        b = [s.words(n) for _ in moduli]
        job = s.lincomb(n, moduli, operands=operands, a=a, b=b, u=u, v=v)
        (record,) = run(s, job)
        assert record.status == STATUS_OK
        for m, p in enumerate(moduli):
            got = limb(s, job.groups[2], 0, m, n)
            for c in range(n):
                expect = int(a[m][c]) * u[m] + (int(b[m][c]) * v[m] if operands == 2 else 0)
                assert got[c] == expect % p


def test_units_issue_writes_in_order():
    s = scenario(seed=40)
    n = 128
    moduli = s.moduli(3)
    job = s.ksip(n, moduli, 2)
    writes_before = len(s.memory.writes)
    run(s, job)
    addresses = [address for address, _, _ in s.memory.writes[writes_before:-1]]
    out = job.groups[2]
    expect = []
    for m in range(3):
        for t in range(2):
            for poly in (0, 1):
                expect += [out.tile(poly, m, t) + 32 * k for k in range(8)]
    assert addresses == expect


# Checks and errors

def descriptor_cases():
    good = dict(job_tag=1, op=OP_LINCOMB, tiles=1, terms=2, limbs=1, table_addr=0x1000,
                groups=[Group(0x2000, 0x100, 0x400), Group(), Group(0x3000, 0x100, 0)])
    yield "good", good, None
    yield "op 0", dict(good, op=0), "OP"
    yield "op 4", dict(good, op=4), "OP"
    yield "op 15", dict(good, op=15), "OP"
    yield "tiles 0", dict(good, tiles=0), "TILES"
    yield "tiles 1025", dict(good, tiles=1025), "TILES"
    yield "tiles 1024", dict(good, tiles=1024), None
    yield "operands 3", dict(good, terms=3), "TERMS"
    yield "operands 0", dict(good, terms=0), "TERMS"
    yield "limbs 65", dict(good, limbs=65), "LIMBS"
    yield "bconv S 33", dict(good, op=OP_BCONV, terms=33), "TERMS"
    yield "bconv S 32 T 64", dict(good, op=OP_BCONV, terms=32, limbs=64), None
    yield "ksip D 17", dict(good, op=OP_KSIP, terms=17, groups=[Group(0x2000, 0x100, 0x400)] * 3), \
        "TERMS"
    yield "table", dict(good, table_addr=0x1080), "table"
    yield "base", dict(good, groups=[Group(0x2020, 0x100, 0x400), Group(), Group(0x3000, 0x100)]), \
        "group 0 base"
    yield "out stride", dict(good, groups=[Group(0x2000, 0x100, 0x400), Group(),
                                           Group(0x3000, 0x140)]), "group 2 limb stride"
    yield "poly stride used", dict(good, groups=[Group(0x2000, 0x100, 0x410), Group(),
                                                 Group(0x3000, 0x100)]), "group 0 polynomial"
    yield "poly stride unused", dict(good, terms=1, groups=[Group(0x2000, 0x100, 0x410),
                                                            Group(7, 9, 11), Group(0x3000, 0)]), None
    yield "key group", dict(good, op=OP_KSIP, terms=1, groups=[Group(0x2000, 0, 0), Group(0, 0, 8),
                                                             Group(0, 0, 0)]), "group 1 polynomial"
    yield "reserved", dict(good, reserved=7), None


def test_descriptor_rules():
    for name, fields, reason in descriptor_cases():
        descriptor = RnsDescriptor(**fields)
        assert RnsDescriptor.decode(descriptor.encode()) == descriptor, name
        error = descriptor.error()
        if reason is None:
            assert error is None, (name, error)
        else:
            assert error and error.startswith(reason), (name, error)


def table_jobs(s):
    """Jobs whose tables each break one rule, then their good twins, with the rule broken."""
    n = 64
    moduli = s.moduli(3)
    cases = []
    bad_moduli = ((4, "even"), (1, "below 3"), (1 << 31, "2^31"), ((1 << 31) + 1, "2^31 odd"))
    for value, name in bad_moduli:
        table = s.lincomb_table(moduli, [1, 2, 3], [4, 5, 6])
        table[4] = value
        table[5] = negated_inverse(value) if value % 2 else 0
        cases.append((name, s.lincomb(n, moduli, table=table)))
    table = s.ksip_table(moduli)
    table[9] ^= 2
    cases.append(("p'", s.ksip(n, moduli, 1, table=table)))
    table = s.lincomb_table(moduli, [1, 2, 3], [4, 5, 6])
    table[6] = moduli[1]
    cases.append(("u' at p", s.lincomb(n, moduli, table=table)))
    table = s.lincomb_table(moduli, [1, 2, 3], [4, 5, 6])
    table[3] = TOP_WORD
    cases.append(("v' with two operands", s.lincomb(n, moduli, table=table)))
    table = s.bconv_table(moduli[:2], moduli[2:])
    table[2] = moduli[0]
    cases.append(("c'", s.bconv(n, moduli[:2], moduli[2:], table=table)))
    table = s.bconv_table(moduli[:2], moduli[2:])
    table[8 * 2 + 1] = moduli[2] + 1
    cases.append(("w'", s.bconv(n, moduli[:2], moduli[2:], table=table)))
    return cases


def test_table_rules():
    s = scenario(seed=50)
    for name, job in table_jobs(s):
        (record,) = run(s, job)
        assert record.status == STATUS_TABLE_ERROR, name
    # Reserved words and v' with one operand are ignored
    moduli = s.moduli(3)
    table = s.lincomb_table(moduli, [1, 2, 3])
    table[3] = table[7] = table[11] = TOP_WORD
    table[12:16] = [0, 0, 0, 0]
    (record,) = run(s, s.lincomb(64, moduli, operands=1, table=table))
    assert record.status == STATUS_OK


def test_desc_error_writes_only_its_record():
    s = scenario(seed=60)
    job = s.lincomb(64, s.moduli(2), tiles=0)
    writes = len(s.memory.writes)
    (record,) = run(s, job)
    assert record.status == STATUS_DESC_ERROR and len(s.memory.writes) == writes + 1
    words = np.frombuffer(record.mask(), dtype="<u4")
    assert all(words == TOP_WORD)


def test_bus_errors():
    s = scenario(seed=70)
    n = 128
    moduli = s.moduli(3)

    # Table: nothing written
    job = s.lincomb(n, moduli)
    s.error_range(job.descriptor.table_addr, job.descriptor.table_addr + 31, 2)
    writes = len(s.memory.writes)
    (record,) = run(s, job)
    assert record.status == STATUS_BUS_ERROR and len(s.memory.writes) == writes + 1

    # Read of unit 3 (limb 1, tile 1): writes of units 0 to 2 optional
    job = s.lincomb(n, moduli)
    tile = job.groups[0].tile(1, 1, 1)
    s.error_range(tile, tile + 255, 3)
    writes, optional = len(s.memory.writes), len(s.memory.optional_writes)
    (record,) = run(s, job)
    assert record.status == STATUS_BUS_ERROR
    assert len(s.memory.writes) == writes + 1
    assert len(s.memory.optional_writes) == optional + 3 * 8

    # Write of unit 2: units 0 to 2 expected, the rest optional
    job = s.lincomb(n, moduli)
    tile = job.groups[2].tile(0, 1, 0)
    s.error_range(tile, tile + 255, 2)
    writes, optional = len(s.memory.writes), len(s.memory.optional_writes)
    (record,) = run(s, job)
    assert record.status == STATUS_BUS_ERROR
    assert len(s.memory.writes) == writes + 3 * 8 + 1
    assert len(s.memory.optional_writes) == optional + 3 * 8

    # A write error before a later unit's read error has no fixed outcome
    job = s.lincomb(n, moduli)
    for tile in (job.groups[2].tile(0, 0, 0), job.groups[0].tile(0, 2, 1)):
        s.error_range(tile, tile + 255, 2)
    try:
        run(s, job)
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("write error racing a read error accepted")


def test_ordering_needs_fence():
    s = scenario(seed=80)
    s.setup_ring(1, size=2)
    n = 64
    moduli = s.moduli(2)
    first = s.lincomb(n, moduli)
    s.submit(0, [first])

    # Without FENCE a reader of the first job's output is refused
    reader = s.lincomb(n, moduli, source=Group(first.groups[2].base, 4 * n, 4 * n * 2),
                       operands=1, place=False)
    try:
        s.submit(1, [reader])
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("unfenced read of an earlier job's writes accepted")


def test_fence_orders_reads_after_writes():
    s = scenario(seed=81)
    n = 64
    moduli = s.moduli(2)
    first = s.lincomb(n, moduli, operands=1, u=[1, 1])
    a = [limb(s, first.groups[0], 0, m, n) for m in range(2)]
    second = s.lincomb(n, moduli, operands=1, u=[3, 5], source=first.groups[2], place=False,
                       fence=True)
    s.submit(0, [first, second])
    s.wait(0)
    for m, (p, factor) in enumerate(zip(moduli, (3, 5))):
        got = limb(s, second.groups[2], 0, m, n)
        assert got == [v * factor % p for v in a[m]]


def test_table_written_by_earlier_job_is_refused():
    s = scenario(seed=82)
    n = 64
    moduli = s.moduli(2)
    first = s.lincomb(n, moduli)
    s.submit(0, [first])
    second = s.lincomb(n, moduli, table_addr=first.groups[2].base, fence=True)
    try:
        s.submit(0, [second])
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("a table that an earlier job writes accepted")


def test_registers_without_contexts():
    s = RnsScenario("regs", 1, macs=32)
    block = s.block
    assert block.read(0x000) == 0x41505253
    assert block.read(0x004) == 32 | 8 << 16 | 0 << 24 | 1 << 28
    for address in (0x008, 0x00C, 0x018, 0x300, 0x304):
        assert block.read(address) == 0
    block.write(0x018, 5)
    assert block.read(0x018) == 0
    block.write(ring_register(2, 0x10), 3)
    block.write(ring_register(2, CONTEXT), 77)
    assert block.read(ring_register(2, CONTEXT)) == 0
    block.write(ring_register(2, CONTROL), 1)
    assert block.read(ring_register(2, STATUS)) & 1
    block.write(ring_register(2, CONTEXT), 1)
    assert block.read(ring_register(2, STATUS)) & 8


def test_abort_and_reset_fates():
    s = scenario(seed=90)
    n = 256
    moduli = s.moduli(6)
    job = s.bconv(n, moduli[:2], moduli[2:])
    writes = len(s.memory.writes)
    s.submit(0, [job], fate="abort", partial=True)
    s.abort(0)
    s.wait(0)
    assert s.block.completions[-1][1].status == STATUS_ABORTED
    assert len(s.memory.writes) == writes + 1
    assert len(s.memory.optional_writes) == 4 * n // 8


def test_completion_record_layout():
    record = RnsCompletion(0x12345678, STATUS_TABLE_ERROR, phase=1)
    words = np.frombuffer(record.encode(), dtype="<u4")
    assert list(words) == [0x12345678, 0x80000005, 0, 0, 0, 0, 0, 0]
    masks = np.frombuffer(record.mask(), dtype="<u4")
    assert list(masks) == [TOP_WORD] * 4 + [0] + [TOP_WORD] * 3


# Hybrid key switch

def negacyclic_product(a, b, p):
    n = len(a)
    out = [0] * n
    for i, x in enumerate(a):
        if x:
            for j, y in enumerate(b):
                if i + j < n:
                    out[i + j] += x * y
                else:
                    out[i + j - n] -= x * y
    return [v % p for v in out]


class Transform:
    def __init__(self, p, n, rng):
        self.p = p
        self.layers = n.bit_length() - 1
        psi = arith.root_of_unity(p, 2 * n, rng)
        self.zeta = arith.zeta_direct(p, psi, self.layers)
        self.scale = arith.scale_for_inverse(p, self.layers, 1)

    def forward(self, x):
        return arith.ntt(np.array(x, dtype=np.uint64) % np.uint64(self.p), self.zeta, self.p,
                         self.layers)

    def inverse(self, x):
        return [int(v) for v in arith.intt(x, self.zeta, self.p, self.layers, self.scale)]


def small(rng, n, bound):
    return [int(v) for v in rng.integers(-bound, bound + 1, n)]


def centered(value, modulus):
    value %= modulus
    return value - modulus if value > modulus // 2 else value


def crt(residues, moduli):
    total, product = 0, 1
    for p in moduli:
        product *= p
    for r, p in zip(residues, moduli):
        part = product // p
        total += r * part * pow(part, -1, p)
    return total % product


def test_hybrid_key_switch():
    """CKKS-style key switch from s to s' with dnum = 2 digits of two primes and two special primes.

    ModUp by BCONV, the inner product by KSIP in the transform domain, ModDown
    by BCONV and LINCOMB with u = P^-1 and v = -P^-1; the transforms come from
    the engine's model. The switched ciphertext must decrypt under s' to the
    message within a small error.
    """
    n, dnum, alpha = 64, 2, 2
    s = scenario(seed=100)
    rng = s.rng
    q_primes = s.moduli(dnum * alpha, 29, 30, two_adicity=8)
    p_primes = s.moduli(2, 31, 31, two_adicity=8, exclude=q_primes)
    everything = q_primes + p_primes
    big_q = int(np.prod([int(q) for q in q_primes], dtype=object))
    big_p = int(np.prod([int(p) for p in p_primes], dtype=object))
    digits = [q_primes[alpha * j:alpha * j + alpha] for j in range(dnum)]
    transforms = {p: Transform(p, n, rng) for p in everything}

    # Keys, message and ciphertext under s_old
    s_old = small(rng, n, 1)
    s_new = small(rng, n, 1)
    message = [int(v) for v in rng.integers(-(1 << 40), 1 << 40, n)]
    c1 = {q: [int(v) for v in rng.integers(0, q, n)] for q in q_primes}
    error = small(rng, n, 4)
    c0 = {q: [(m + e - v) % q for m, e, v in zip(message, error,
                                                 negacyclic_product(c1[q], s_old, q))]
          for q in q_primes}
    key_b, key_a = [], []
    for digit in digits:
        q_digit = int(np.prod([int(q) for q in digit], dtype=object))
        g = (big_q // q_digit) * pow(big_q // q_digit, -1, q_digit)
        a = {r: [int(v) for v in rng.integers(0, r, n)] for r in everything}
        e = small(rng, n, 4)
        b = {r: [(x - y + big_p * g * z) % r for x, y, z in
                 zip(e, negacyclic_product(a[r], s_new, r), s_old)] for r in everything}
        key_a.append(a)
        key_b.append(b)

    # ModUp of each digit of c1 by BCONV
    lifted = []
    for digit in digits:
        others = [r for r in everything if r not in digit]
        job = s.bconv(n, digit, others, x=[np.array(c1[q], dtype=np.uint64) for q in digit])
        (record,) = run(s, job)
        assert record.status == STATUS_OK
        values = {q: c1[q] for q in digit}
        for j, r in enumerate(others):
            values[r] = limb(s, job.groups[2], 0, j, n)
        lifted.append(values)

    # Inner product with the key-switching key by KSIP, keys in Montgomery form
    d = [[transforms[r].forward(lifted[j][r]) for r in everything] for j in range(dnum)]
    keys = [[[transforms[r].forward(key[j][r]) * np.uint64(R % r) % np.uint64(r)
              for r in everything] for j in range(dnum)] for key in (key_b, key_a)]
    job = s.ksip(n, everything, dnum, d=d, keys=keys)
    (record,) = run(s, job)
    assert record.status == STATUS_OK
    products = [{r: transforms[r].inverse(np.array(limb(s, job.groups[2], c, m, n),
                                                   dtype=np.uint64))
                 for m, r in enumerate(everything)} for c in (0, 1)]

    # ModDown of each product: BCONV of its P part to Q, then (x - conv) * P^-1 by LINCOMB
    switched = []
    for product in products:
        source = s.region(n, 2, len(q_primes))
        conv_out = Group(source.base + source.poly_stride, source.limb_stride, source.poly_stride)
        job = s.bconv(n, p_primes, q_primes, x=[np.array(product[p], dtype=np.uint64)
                                                 for p in p_primes], output=conv_out)
        (record,) = run(s, job)
        assert record.status == STATUS_OK
        for m, q in enumerate(q_primes):
            s.place_limb(source, 0, m, product[q])
        u = [pow(big_p, -1, q) for q in q_primes]
        v = [q - x for q, x in zip(q_primes, u)]
        job = s.lincomb(n, q_primes, operands=2, u=u, v=v, source=source, place=False)
        (record,) = run(s, job)
        assert record.status == STATUS_OK
        switched.append({q: limb(s, job.groups[2], 0, m, n) for m, q in enumerate(q_primes)})

    # Decrypt under s_new
    worst = 0
    decrypted = {q: [(x + y + z) % q for x, y, z in
                     zip(c0[q], switched[0][q], negacyclic_product(switched[1][q], s_new, q))]
                 for q in q_primes}
    for c in range(n):
        value = centered(crt([decrypted[q][c] for q in q_primes], q_primes), big_q)
        worst = max(worst, abs(value - message[c]))
    assert worst < 1 << 16, worst


# Vectors

def check_rns_vector_folder(folder):
    for line in open(os.path.join(folder, "mem_init.hex")):
        address, data = line.split()
        assert len(address) == 16 and len(data) == 64 and int(address, 16) % 32 == 0
    for name in ("expect_writes.txt", "optional_writes.txt"):
        for line in open(os.path.join(folder, name)):
            address, data, mask = line.split()
            assert len(address) == 16 and len(data) == 64 and len(mask) == 64
            assert int(address, 16) % 32 == 0
    shapes = {"W": 2, "R": 3, "P": 4, "I": 1, "D": 1, "X": 0}
    for line in open(os.path.join(folder, "regs.txt")):
        fields = line.split()
        if not fields or fields[0] == "#":
            continue
        assert len(fields) == shapes[fields[0]] + 1, line
        for text in fields[1:]:
            int(text, 16)
    meta = dict(line.split() for line in open(os.path.join(folder, "meta.txt")))
    assert {"macs", "max_cycles", "seed"} <= set(meta)
    assert set(meta) - {"macs", "max_cycles", "seed"} in (set(), {"read_latency_min",
                                                                   "read_latency_max"})
    assert int(meta["macs"]) in (8, 16, 32)
    for line in open(os.path.join(folder, "errors.txt")):
        low, high, response = line.split()
        assert int(low, 16) <= int(high, 16) and response in ("2", "3")


def test_every_rns_case_builds():
    with tempfile.TemporaryDirectory() as folder:
        names = gen_vectors.case_files(gen_vectors.RNS_CASES_DIR)
        assert names and all(name.startswith("rns_") for name in names)
        for name in names:
            built = gen_vectors.build_case(gen_vectors.RNS_CASES_DIR, name, "rns")
            built.write_vectors(os.path.join(folder, name))
            check_rns_vector_folder(os.path.join(folder, name))


def main():
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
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
