#!/usr/bin/env python3
"""Checks of the reference model against galois and against first principles.

Runs under pytest or alone: python3 dv/model/test_model.py
"""

import os
import struct
import sys
import tempfile
import time

import galois
import numpy as np

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, MODEL_DIR)

from apy_model import AmbiguousTest, Block, OperandError, Scenario, arith  # noqa: E402
from apy_model.core import illegal_reason, stop_status  # noqa: E402
from apy_model.isa import (BASEMUL, HLOAD, HSTORE, KEYLOAD, KEYSTORE, KLOAD,  # noqa: E402
                           KSTORE, NTT, PADD, RAW, Completion, Descriptor,
                           Instruction)
from apy_model.block import JobRecord  # noqa: E402
from apy_model.memory import Accesses, KeyMemory  # noqa: E402

import gen_vectors  # noqa: E402
import test_rns_model  # noqa: E402

Q_MAX = arith.largest_ntt_prime(13)
# (q, log2 N) with 2N dividing q - 1, so the transform is complete
COMPLETE_CASES = [
    (7681, 6),
    (7681, 8),
    (12289, 8),
    (12289, 10),
    (8380417, 10),
    (8380417, 12),
    (Q_MAX, 6),
    (Q_MAX, 12),
]
# galois's own transform is slow at N = 4,096, so it sees that size once
GALOIS_CASES = [case for case in COMPLETE_CASES if case != (8380417, 12)]
KYBER_Q = 3329


def field(q):
    # The pure-Python back end avoids a JIT compile per modulus.
    return galois.GF(q, verify=False, compile="python-calculate")


def galois_root(q, n):
    """psi with psi^2 equal to the root galois.ntt uses for size n."""
    gf = field(q)
    unit = gf(np.eye(1, n, 1, dtype=np.int64)[0])
    omega = galois.ntt(unit)[1:2]
    psi = np.sqrt(omega)
    assert psi ** 2 == omega
    return int(psi[0])


def negacyclic_reference(a, b, q):
    """Schoolbook product mod X^N + 1, without the model's code."""
    n = len(a)
    a = np.asarray(a, dtype=np.uint64)
    b = np.asarray(b, dtype=np.uint64)
    total = np.zeros(2 * n, dtype=np.uint64)
    for i in range(n):
        total[i:i + n] = (total[i:i + n] + (a[i] * b) % np.uint64(q)) % np.uint64(q)
    return (total[:n] + np.uint64(q) - total[n:]) % np.uint64(q)


def random_residues(rng, n, q):
    x = rng.integers(0, q, n, dtype=np.uint64)
    x[:2] = [0, q - 1]
    return x


# Arithmetic

def test_mont_matches_redc_and_definition():
    rng = np.random.default_rng(1)
    for q in (3, 5, 3329, 7681, 8380417, Q_MAX, (1 << 31) - 1):
        x = random_residues(rng, 2000, q)
        y = random_residues(rng, 2000, q)[::-1].copy()
        expect = np.array([int(a) * int(b) * pow(1 << 32, -1, q) % q for a, b in zip(x, y)],
                          dtype=np.uint64)
        assert np.array_equal(arith.mont(x, y, q), expect)
        assert np.array_equal(arith.mont_redc(x, y, q), expect)
        assert (arith.mont(x, y, q) < q).all()


def test_operands_outside_range_are_refused():
    try:
        arith.padd([7681], [0], 7681)
    except OperandError:
        return
    raise AssertionError("operand q accepted")


def test_seed_rule_gives_table():
    rng = np.random.default_rng(2)
    for q in (8380417, Q_MAX):
        for layers in range(5, 13):
            psi = arith.root_of_unity(q, 1 << (layers + 1), rng)
            filler = rng.integers(0, q, 128, dtype=np.uint64)
            table_a, table_b = arith.make_seeds(q, psi, layers, filler)
            zeta = arith.zeta_from_seeds(table_a, table_b, q, layers)
            assert np.array_equal(zeta, arith.zeta_direct(q, psi, layers)), (q, layers)


# Transforms against galois

def model_zeta(q, psi, layers):
    table_a, table_b = arith.make_seeds(q, psi, layers)
    return arith.zeta_from_seeds(table_a, table_b, q, layers)


def test_ntt_matches_galois():
    rng = np.random.default_rng(3)
    for q, log2n in GALOIS_CASES:
        n = 1 << log2n
        psi = galois_root(q, n)
        gf = field(q)
        x = random_residues(rng, n, q)
        twisted = gf(x.astype(np.int64)) * gf(psi) ** np.arange(n)
        expect = np.asarray(galois.ntt(twisted), dtype=np.uint64)
        got = arith.ntt(x, model_zeta(q, psi, log2n), q, log2n)
        order = arith.bit_reverse(np.arange(n), log2n)
        assert np.array_equal(got[order], expect), (q, n)


def test_incomplete_ntt_matches_galois():
    # Pair p holds a mod (X^2 - gamma_p), gamma_p = zeta^(2 brv(p) + 1) for a
    # primitive N-th root zeta, which is two twisted transforms of size N/2.
    rng = np.random.default_rng(4)
    for q, log2n in ((KYBER_Q, 8), (7681, 6), (Q_MAX, 10)):
        n = 1 << log2n
        layers = log2n - 1
        half = n // 2
        psi = galois_root(q, half)
        gf = field(q)
        x = random_residues(rng, n, q)
        got = arith.ntt(x, model_zeta(q, psi, layers), q, layers)
        order = arith.bit_reverse(np.arange(half), layers)
        twist = gf(psi) ** np.arange(half)
        for parity in (0, 1):
            expect = np.asarray(galois.ntt(gf(x[parity::2].astype(np.int64)) * twist),
                                dtype=np.uint64)
            assert np.array_equal(got[parity::2][order], expect), (q, n, parity)


def test_intt_inverts_ntt():
    rng = np.random.default_rng(5)
    for q, log2n in COMPLETE_CASES:
        n = 1 << log2n
        psi = arith.root_of_unity(q, 2 * n, rng)
        zeta = model_zeta(q, psi, log2n)
        x = random_residues(rng, n, q)
        forward = arith.ntt(x, zeta, q, log2n)
        # f in Montgomery form of N^-1, that is N^-1 * R
        f = arith.scale_for_inverse(q, log2n, 1)
        assert np.array_equal(arith.intt(forward, zeta, q, log2n, f), x), (q, n)
        # N^-1 * R^2 leaves one factor R, which suits a PMUL result
        f2 = arith.scale_for_inverse(q, log2n, 2)
        expect = (x * np.uint64(arith.R % q)) % np.uint64(q)
        assert np.array_equal(arith.intt(forward, zeta, q, log2n, f2), expect), (q, n)


def test_pmul_of_transforms_is_negacyclic_product():
    rng = np.random.default_rng(6)
    for q, log2n in COMPLETE_CASES[:6] + [COMPLETE_CASES[6]]:
        n = 1 << log2n
        psi = arith.root_of_unity(q, 2 * n, rng)
        zeta = model_zeta(q, psi, log2n)
        a = random_residues(rng, n, q)
        b = random_residues(rng, n, q)
        product = arith.pmul(arith.ntt(a, zeta, q, log2n), arith.ntt(b, zeta, q, log2n), q)
        got = arith.intt(product, zeta, q, log2n, arith.scale_for_inverse(q, log2n, 2))
        assert np.array_equal(got, negacyclic_reference(a, b, q)), (q, n)

    # Once through galois's polynomial arithmetic too
    q, log2n = 7681, 6
    n = 1 << log2n
    gf = field(q)
    psi = arith.root_of_unity(q, 2 * n, rng)
    zeta = model_zeta(q, psi, log2n)
    a = random_residues(rng, n, q)
    b = random_residues(rng, n, q)
    product = arith.pmul(arith.ntt(a, zeta, q, log2n), arith.ntt(b, zeta, q, log2n), q)
    got = arith.intt(product, zeta, q, log2n, arith.scale_for_inverse(q, log2n, 2))
    modulus = galois.Poly.Degrees([n, 0], field=gf)
    reference = (galois.Poly(gf(a[::-1].astype(np.int64))) *
                 galois.Poly(gf(b[::-1].astype(np.int64)))) % modulus
    expect = np.zeros(n, dtype=np.uint64)
    coefficients = np.asarray(reference.coeffs, dtype=np.uint64)[::-1]
    expect[:coefficients.size] = coefficients
    assert np.array_equal(got, expect)


def test_basemul_is_negacyclic_product():
    rng = np.random.default_rng(7)
    cases = [(KYBER_Q, 8, 17), (7681, 6, None), (Q_MAX, 12, None)]
    for q, log2n, psi in cases:
        n = 1 << log2n
        layers = log2n - 1
        if psi is None:
            psi = arith.root_of_unity(q, n, rng)
        zeta = model_zeta(q, psi, layers)
        a = random_residues(rng, n, q)
        b = random_residues(rng, n, q)
        product = arith.basemul(arith.ntt(a, zeta, q, layers), arith.ntt(b, zeta, q, layers),
                                zeta, q, layers)
        got = arith.intt(product, zeta, q, layers, arith.scale_for_inverse(q, layers, 2))
        assert np.array_equal(got, negacyclic_reference(a, b, q)), (q, n)


# Encodings

def test_encodings_match_package_layout():
    instruction = Instruction(0x12, d=1, a=2, b=3, buffer=2, line=0xABC, offset=0x89ABCDEF,
                              ignored=0x5)
    word = instruction.encode()
    assert word == 0x89ABCDEF_5ABCB912
    assert Instruction.decode(word) == instruction

    descriptor = Descriptor(job_tag=0x11223344, log2n=10, layers=9, prog_len=256,
                            prog_addr=0x1_0000_0020, q=12289, qinv=arith.q_negated_inverse(12289),
                            scale=5, seed_addr=0x2_0000_0040, buffers=[1, 2, 3])
    raw = descriptor.encode()
    words = struct.unpack("<16I", raw)
    assert words[1] == 10 | 9 << 8 | 256 << 16
    assert words[3] == 1 and words[9] == 2
    assert Descriptor.decode(raw) == descriptor
    assert (12289 * descriptor.qinv) % (1 << 32) == (1 << 32) - 1

    record = Completion(job_tag=7, status=1, index=200, core=5, phase=1, fault_count=9,
                        fault_line=0xFED, fault_line_valid=1, cycles=1234)
    words = struct.unpack("<8I", record.encode())
    assert words == (7, 1 | 200 << 8 | 5 << 16 | 1 << 31, 9, 0xFED | 1 << 31, 1234, 0, 0, 0)
    mask = struct.unpack("<8I", record.mask())
    assert mask[4] == 0 and mask[1] == 0xFFFFFFFF


def test_descriptor_checks():
    good = Descriptor(job_tag=1, log2n=6, layers=6, prog_len=1, prog_addr=0x40, q=7681,
                      qinv=0, scale=0, seed_addr=0x60)
    assert good.error() is None
    changes = [
        dict(log2n=5, layers=5), dict(log2n=13, layers=13), dict(layers=4), dict(layers=7),
        dict(q=7680), dict(q=1), dict(q=1 << 31 | 1), dict(prog_len=0), dict(prog_len=257),
        dict(prog_addr=0x48), dict(seed_addr=0x70),
    ]
    for change in changes:
        bad = Descriptor(**{**good.__dict__, **change})
        assert bad.error() is not None, change
    for change in (dict(layers=5), dict(q=3), dict(q=(1 << 31) - 1), dict(prog_len=256),
                   dict(log2n=12, layers=11)):
        assert Descriptor(**{**good.__dict__, **change}).error() is None, change


def test_illegal_rules():
    descriptor = Descriptor(job_tag=1, log2n=6, layers=6, prog_len=1, prog_addr=0, q=7681,
                            qinv=0, scale=0, seed_addr=0, buffers=[0x1000, 0x2010, 0x3020])
    incomplete = Descriptor(**{**descriptor.__dict__, "layers": 5})
    none_written = [False] * 3
    all_written = [True] * 3
    refused = [
        (RAW(0x07), all_written, descriptor),
        (RAW(0x16), all_written, descriptor),
        (NTT(3), all_written, descriptor),
        (PADD(0, 3, 1), all_written, descriptor),
        (HLOAD(0, 3), all_written, descriptor),
        (HSTORE(3, 0), all_written, descriptor),
        (KLOAD(0, 4093), all_written, descriptor),
        (KEYSTORE(4093, 0), all_written, descriptor),
        (HLOAD(0, 0, 8), all_written, descriptor),
        (HLOAD(0, 1, 0), all_written, descriptor),
        (KEYLOAD(0, 0, 32), all_written, descriptor),
        (KEYLOAD(0, 2, 0), all_written, descriptor),
        (BASEMUL(2, 0, 1), all_written, descriptor),
        (BASEMUL(0, 0, 1), all_written, incomplete),
        (BASEMUL(1, 0, 1), all_written, incomplete),
        (NTT(0), none_written, descriptor),
        (HSTORE(1, 0), [True, False, True], descriptor),
        (KSTORE(2, 0), [True, True, False], descriptor),
    ]
    for instruction, written, job in refused:
        assert illegal_reason(instruction, job, written), instruction
    accepted = [
        (KLOAD(0, 4092), none_written, descriptor),
        (HLOAD(0, 1, 0x10), none_written, descriptor),
        (KEYLOAD(0, 2, 0x20), none_written, descriptor),
        (BASEMUL(2, 0, 1), all_written, incomplete),
        (NTT(0, a=3, b=3, buffer=3), all_written, descriptor),
        (KLOAD(0, 0, buffer=3, a=3), none_written, descriptor),
        (HLOAD(0, 0, 0, a=3, b=3), none_written, descriptor),
    ]
    for instruction, written, job in accepted:
        assert illegal_reason(instruction, job, written) is None, instruction


def test_key_memory_tags():
    memory = KeyMemory()
    data = np.arange(16, dtype=np.uint64)
    assert memory.read(5, 1)[1]
    assert not memory.write(5, data, 1)
    words, fault = memory.read(5, 1)
    assert not fault and np.array_equal(words, data)
    words, fault = memory.read(5, 2)
    assert fault and not words.any()
    assert memory.write(5, data + 1, 2)
    assert np.array_equal(memory.read(5, 1)[0], data)
    memory.release(1)
    assert memory.read(5, 1)[1] and memory.tags[5] == 0 and not memory.data[5].any()
    assert not memory.write(5, data, 2)


def test_ring_flow_control_and_release():
    block = Block()
    block.settle()
    base = 0x1000
    block.write(0x100, base)
    block.write(0x108, base + 0x1000)
    block.write(0x110, 1)
    block.write(0x114, 3)
    block.write(0x118, 1)
    assert block.read(0x11C) == 0x3
    block.write(0x110, 2)
    assert block.read(0x11C) & 0x8 and block.read(0x110) == 1
    block.write(0x018, 3)
    assert block.read(0x00C) == 1 and block.read(0x018) == 0
    block.write(0x00C, 1)
    block.write(0x018, 4)
    assert block.read(0x00C) == 0 and block.read(0x018) == 4
    block.write(0x018, 5)
    assert block.read(0x00C) == 1
    block.reset()
    block.write(0x018, 6)
    assert block.read(0x00C) == 1 and block.read(0x008) == 1


def test_first_fault_line_is_lowest_of_earliest_instruction():
    scenario = Scenario("fault_line", 1)
    scenario.setup_ring(0, context=1, size=2)
    job = scenario.job(6, [KLOAD(0, 4), KLOAD(1, 0), KSTORE(1, 8)], q=7681)
    scenario.block.keymem.tags[:12] = 1
    scenario.block.keymem.tags[[6, 5, 9, 1]] = 3
    scenario.submit(0, [job])
    record = scenario.block.completions[-1][1]
    assert (record.fault_count, record.fault_line, record.fault_line_valid) == (4, 5, 1)
    mask = struct.unpack("<8I", record.mask())
    assert mask[3] == 0xFFFFFFFF and mask[4] == 0


def test_parked_completions_and_early_consumption():
    scenario = Scenario("parked", 1)
    scenario.setup_ring(0, context=1, size=1)
    scenario.park_completions(0)
    job = scenario.job(6, [HLOAD(0, 0, 0), HSTORE(0, 1, 0)], q=7681)
    scenario.submit(0, [job, job])
    scenario.submit(0, [job, job])
    block = scenario.block
    assert block.read(0x124) == 2 and block.read(0x128) == 0 and block.written(0) == 2
    assert not block.irq_status and not block.read(0x11C) & 0x2

    # CQ_HEAD ahead of CQ_TAIL frees exactly one entry
    scenario.consume(0, 1)
    assert block.read(0x124) == 3 and block.read(0x128) == 0 and block.written(0) == 3
    scenario.unpark_completion(0)
    assert block.read(0x128) == 1 and block.irq_status == 1
    phases = [record.phase for _, record in block.completions]
    assert phases == [1, 1, 0]
    try:
        scenario.park_completions(0, on=False)
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("parking ended with responses still parked")


def test_kload_issued_past_a_store_error_counts():
    scenario = Scenario("past_error", 1)
    scenario.setup_ring(0, context=1, size=2)
    job = scenario.job(6, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), KLOAD(1, 40)], q=7681)
    scenario.error_range(job.buffers[1], job.buffers[1] + 255, 2)
    try:
        scenario.submit(0, [job])
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("a KLOAD after a bus error must be refused without past_error")
    scenario = Scenario("past_error", 1)
    scenario.setup_ring(0, context=1, size=2)
    job = scenario.job(6, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), KLOAD(1, 40)], q=7681)
    scenario.error_range(job.buffers[1], job.buffers[1] + 255, 2)
    scenario.submit(0, [job], past_error=1)
    record = scenario.block.completions[-1][1]
    assert (record.status, record.index) == (3, 1)
    assert (record.fault_count, record.fault_line, record.fault_line_valid) == (4, 40, 1)


def test_bus_error_outranks_illegal():
    scenario = Scenario("outrank", 1)
    scenario.setup_ring(0, context=1, size=2)
    store = scenario.job(6, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), RAW(0x00)], q=7681)
    scenario.error_range(store.buffers[1] + 224, store.buffers[1] + 255, 2)
    seed = scenario.job(6, [RAW(0x00), HLOAD(0, 0, 0)], q=7681)
    scenario.error_range(seed.descriptor.seed_addr, seed.descriptor.seed_addr + 31, 3)
    # The index of the first stop reason met, the bus error ahead of the refusal
    between = scenario.job(6, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), HSTORE(0, 2, 0), RAW(0x00)],
                           q=7681)
    scenario.error_range(between.buffers[1], between.buffers[1] + 31, 2)
    scenario.submit(0, [store, seed])
    records = [record for _, record in scenario.block.completions]
    assert [(record.status, record.index) for record in records] == [(3, 1), (3, 0)]
    try:
        scenario.submit(0, [between])
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("a store between a bus error and a refusal accepted")
    assert stop_status(None, 4) == (1, 4) and stop_status(2, 1) == (3, 2)


def test_error_first_keeps_later_instructions_quiet():
    scenario = Scenario("error_first", 1)
    scenario.setup_ring(0, context=1, size=2)
    for line in range(4):
        scenario.block.keymem.write(line, np.arange(16), 1)
    job = scenario.job(6, [KLOAD(1, 0), HLOAD(0, 0, 0), HSTORE(1, 1, 0), KSTORE(1, 8)],
                       q=7681)
    scenario.error_range(job.buffers[0], job.buffers[0] + 31, 2)
    scenario.submit(0, [job], error_first=True)
    record = scenario.block.completions[-1][1]
    assert (record.status, record.index, record.fault_count) == (3, 1, 0)
    assert scenario.memory.writes[-1][0] != job.buffers[1]
    assert scenario.block.keymem.tags[8] == 0
    assert scenario.block.quiet == [(job.buffers[0], job.buffers[0] + 255, job.buffers[1],
                                     job.buffers[1] + 255)]


def test_operands_above_q_leave_results_open():
    scenario = Scenario("above_q", 1)
    scenario.setup_ring(0, context=1, size=2)
    q = 7681
    job = scenario.job(6, [HLOAD(0, 0, 0), HSTORE(0, 1, 0), PADD(1, 0, 0), HSTORE(1, 1, 256),
                           KSTORE(1, 8), KEYSTORE(8, 2, 0), HLOAD(2, 0, 256), NTT(2),
                           HSTORE(2, 2, 256)], q=q)
    words = np.full(64, q, dtype=np.uint64)
    scenario.place_words(job.buffers[0], words)
    scenario.place_words(job.buffers[0] + 256, np.arange(64, dtype=np.uint64))
    scenario.submit(0, [job])
    record = scenario.block.completions[-1][1]
    assert (record.status, record.fault_count) == (0, 0)
    masks = {address: mask for address, _, mask in scenario.memory.writes}
    empty = bytes(32)
    assert masks[job.buffers[1]] != empty
    assert masks[job.buffers[1] + 256] == empty and masks[job.buffers[2]] == empty
    assert masks[job.buffers[2] + 256] != empty
    try:
        scenario.memory.read(job.buffers[1] + 256, 32)
    except AmbiguousTest:
        return
    raise AssertionError("a read of a beat with unspecified data accepted")


def ring_block():
    block = Block()
    block.settle()
    block.write(0x100, 0x1000)
    block.write(0x108, 0x2000)
    block.write(0x110, 2)
    block.write(0x114, 3)
    block.write(0x118, 1)
    return block


def test_enable_again_and_read_only_writes_change_nothing():
    block = ring_block()
    block.write(0x120, 2)
    block.write(0x12C, 1)
    status = block.read(0x11C)
    pointers = [block.read(0x120 + 4 * k) for k in range(4)]
    assert pointers == [2, 2, 2, 1]
    block.write(0x118, 1)
    assert block.read(0x11C) == status and not status & 0x8
    assert [block.read(0x120 + 4 * k) for k in range(4)] == pointers
    for address in (0x000, 0x004, 0x008, 0x124, 0x128, 0x300, 0x304, 0x33C):
        before = block.read(address)
        block.write(address, 0xFFFFFFFF)
        assert block.read(address) == before, hex(address)
    block.rings[0].error = True
    block.write(0x11C, 0x1F)
    assert block.read(0x11C) & 0x4


def test_ring_bus_errors():
    block = ring_block()
    block.hostmem.add_error(0x1000 + 64, 0x1000 + 127, 3)
    block.write(0x120, 3)
    # Entry 0 holds a zero descriptor, so it completes DESC_ERROR
    assert (block.read(0x124), block.read(0x128)) == (1, 1)
    assert block.read(0x11C) & 0x4 and block.read(0x010) == (1 | 1 << 8)
    block.write(0x120, 4)
    assert block.read(0x124) == 1

    block = ring_block()
    block.hostmem.add_error(0x2000 + 32, 0x2000 + 63, 2)
    block.write(0x120, 1)
    assert not block.read(0x11C) & 0x4 and block.read(0x010) == 1
    block.write(0x010, 1)
    block.write(0x120, 3)
    assert (block.read(0x124), block.read(0x128)) == (2, 2)
    # The failed record sets the error bit only
    assert block.read(0x11C) & 0x4 and block.read(0x010) == 1 << 8
    assert [address for address, _, _ in block.hostmem.writes] == [0x2000, 0x2020]
    assert 0x2020 not in block.hostmem.beats
    block.write(0x118, 0)
    block.write(0x118, 1)
    assert not block.read(0x11C) & 0x4


def quiet_job(scenario, program):
    job = scenario.job(6, program, q=7681)
    scenario.place_words(job.buffers[0], np.arange(64, dtype=np.uint64))
    return job


def test_abort_ends_jobs_and_the_ring():
    scenario = Scenario("abort", 1)
    scenario.setup_ring(0, context=1, size=2)
    scenario.submit(0, [quiet_job(scenario, [HLOAD(0, 0, 0), NTT(0)])], fate="abort")
    assert scenario.block.read(0x11C) & 0x3 == 0x1
    scenario.abort(0)
    assert scenario.block.read(0x11C) & 0x1F == 0x2 and scenario.block.read(0x118) == 0
    address, data, mask = scenario.memory.writes[-1]
    words = struct.unpack("<8I", data)
    masks = struct.unpack("<8I", mask)
    assert words[1] & 0xFF == 4 and masks[1] & 0xFF00 == 0 and masks[1] & 0xFF == 0xFF
    assert scenario.block.read(0x010) == 1

    # ABORT to a disabled ring is ignored, with ENABLE it is left open
    scenario.write(0x118, 2)
    assert scenario.block.read(0x11C) == 0x2
    try:
        scenario.write(0x118, 3)
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("ABORT with ENABLE on a disabled ring accepted")

    # A job the model ran to its end cannot be aborted, nor can a job that stores
    scenario.setup_ring(1, context=2, size=2)
    scenario.submit(1, [quiet_job(scenario, [HLOAD(0, 0, 0)])])
    for action in (lambda: scenario.abort(1),
                   lambda: scenario.submit(1, [quiet_job(scenario, [HLOAD(0, 0, 0),
                                                                   HSTORE(0, 1, 0)])],
                                           fate="abort")):
        try:
            action()
        except AmbiguousTest:
            continue
        raise AssertionError("an abort the model cannot decide was accepted")


def test_reset_fate_writes_nothing():
    scenario = Scenario("reset", 1, cores=2)
    scenario.setup_ring(0, context=1, size=2)
    writes = len(scenario.memory.writes)
    jobs = [quiet_job(scenario, [HLOAD(0, 0, 0), KEYLOAD(0, 0, 0)]) for _ in range(2)]
    scenario.submit(0, jobs, fate="reset")
    assert len(scenario.memory.writes) == writes
    assert scenario.block.read(0x124) == 2 and scenario.block.read(0x128) == 0
    assert not scenario.block.read(0x11C) & 0x2
    scenario.reset()
    assert scenario.block.read(0x11C) == 0x2 and not scenario.block.keymem.tags.any()


def test_maybe_jobs_leave_the_pointers_open():
    scenario = Scenario("maybe", 1, cores=2)
    scenario.setup_ring(0, context=1, size=2)
    writes = len(scenario.memory.writes)
    optional = len(scenario.memory.optional_writes)
    jobs = [quiet_job(scenario, [HLOAD(0, 0, 0), HSTORE(0, 1, 0)]) for _ in range(2)]
    for job in jobs:
        job.descriptor.job_tag = 0x77
    scenario.submit(0, jobs, maybe=True)
    assert len(scenario.memory.writes) == writes
    assert len(scenario.memory.optional_writes) == optional + 2 * (8 + 1)
    for register in (0x124, 0x128, 0x010):
        try:
            scenario.read(register)
        except AmbiguousTest:
            continue
        raise AssertionError(f"register {register:#x} read as known")
    scenario.read(0x120)
    scenario.write(0x118, 0)
    scenario.wait_idle(0)
    scenario.write(0x010, 1)
    assert scenario.read(0x010) == 0
    scenario.setup_ring(0, context=1, size=2)
    assert scenario.read(0x124) == 0

    # A job that may not be fetched must not write key memory
    try:
        scenario.submit(0, [quiet_job(scenario, [HLOAD(0, 0, 0), KSTORE(0, 0)])], maybe=True)
    except AmbiguousTest as error:
        assert "key memory" in str(error)
    else:
        raise AssertionError("a key write of a job that may not be fetched accepted")


def test_held_ring_refuses_configuration_and_release():
    scenario = Scenario("held", 1)
    scenario.setup_ring(0, context=5, size=2)
    scenario.submit(0, [quiet_job(scenario, [HLOAD(0, 0, 0)])])
    scenario.hold(0)
    scenario.write(0x118, 0)
    assert scenario.block.read(0x11C) == 0
    scenario.write(0x114, 6)
    assert scenario.block.read(0x114) == 5 and scenario.block.read(0x11C) == 0x8
    scenario.write(0x11C, 0x8)
    scenario.write(0x118, 1)
    assert scenario.block.read(0x11C) == 0x8
    scenario.release(5)
    assert scenario.block.read(0x00C) == 1
    scenario.wait(0)
    scenario.write(0x114, 6)
    assert scenario.block.read(0x114) == 6


def test_ambiguous_tests_are_refused():
    block = Block(cores=2)
    block.settle()
    block._check_order(JobRecord(0, valid=True, signature=(1,)))
    block._check_order(JobRecord(0, valid=True, signature=(1,)))
    try:
        block._check_order(JobRecord(0, valid=True, signature=(2,)))
    except AmbiguousTest:
        pass
    else:
        raise AssertionError("two different jobs of one ring on two cores accepted")
    first, second = Accesses(), Accesses()
    first.writes.add(0x1000)
    second.reads.add(0x1000)
    block._check_order(JobRecord(1, valid=True, accesses=first))
    try:
        block._check_order(JobRecord(2, valid=True, accesses=second))
    except AmbiguousTest:
        return
    raise AssertionError("a read of another running job's store accepted")


def test_every_case_builds():
    with tempfile.TemporaryDirectory() as folder:
        names = gen_vectors.case_files(gen_vectors.CASES_DIR)
        assert names
        for name in names:
            scenario = gen_vectors.build_case(gen_vectors.CASES_DIR, name)
            scenario.write_vectors(os.path.join(folder, name))
            check_vector_folder(os.path.join(folder, name))


def check_vector_folder(folder):
    for line in open(os.path.join(folder, "mem_init.hex")):
        address, data = line.split()
        assert len(address) == 16 and len(data) == 64 and int(address, 16) % 32 == 0
    for line in open(os.path.join(folder, "expect_writes.txt")):
        address, data, mask = line.split()
        assert len(address) == 16 and len(data) == 64 and len(mask) == 64
        assert int(address, 16) % 32 == 0
    shapes = {"W": 2, "R": 3, "P": 4, "M": 4, "I": 1, "D": 1, "X": 0}
    for line in open(os.path.join(folder, "regs.txt")):
        fields = line.split()
        if not fields or fields[0] == "#":
            continue
        assert len(fields) == shapes[fields[0]] + 1, line
        for text in fields[1:]:
            int(text, 16)
    meta = dict(line.split() for line in open(os.path.join(folder, "meta.txt")))
    assert set(meta) == {"cores", "lanes", "max_cycles", "seed"}
    for line in open(os.path.join(folder, "errors.txt")):
        low, high, response = line.split()
        assert int(low, 16) <= int(high, 16) and response in ("2", "3")
    for line in open(os.path.join(folder, "quiet.txt")):
        failing_low, failing_high, low, high = (int(word, 16) for word in line.split())
        assert failing_low <= failing_high and low <= high
        assert high < failing_low or low > failing_high


def main():
    tests = [(name, value) for name, value in sorted(globals().items())
             if name.startswith("test_") and callable(value)]
    tests += [(name, value) for name, value in sorted(vars(test_rns_model).items())
              if name.startswith("test_") and callable(value)]
    passed = failed = 0
    for name, function in tests:
        start = time.time()
        try:
            function()
        except Exception as error:  # report every failure, then go on
            failed += 1
            print(f"FAIL {name}: {type(error).__name__}: {error}")
        else:
            passed += 1
            print(f"ok   {name} ({time.time() - start:.1f} s)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
