"""Apiary-RNS register model and test builder, on top of the engine's rings and scenario."""

import os
from dataclasses import dataclass

import numpy as np

from . import arith, rns
from .block import (CONTEXT, CQ_BASE_HI, CQ_BASE_LO, REG_CONFIG, REG_ERROR,
                    REG_ID, REG_RELEASE, REG_STATUS, RING_BASE, RING_STRIDE, RINGS,
                    SIZE, SQ_BASE_HI, SQ_BASE_LO, SQ_TAIL, Block, ring_register)
from .memory import AmbiguousTest
from .rns import (OP_BCONV, OP_KSIP, OP_LINCOMB, Group, RnsCompletion, RnsCore,
                  RnsDescriptor, encode_table, negated_inverse, to_montgomery)
from .scenario import Scenario

RNS_ID_VALUE = 0x41505253
VERSION = 0x10
# Contexts do not exist. Every ring keeps this one inside the model, so the
# engine's rule that ENABLE needs a context always passes, and CONTEXT reads zero.
HIDDEN_CONTEXT = 1


class RnsBlock(Block):
    descriptor_type = RnsDescriptor
    completion_type = RnsCompletion

    def __init__(self, cores=1, lanes=16):
        self.macs = lanes
        super().__init__(cores=1, lanes=lanes)
        self.core = RnsCore(self.hostmem)

    def reset(self):
        super().reset()
        self.reset_sweep = False
        for ring in self.rings:
            ring.context = HIDDEN_CONTEXT

    def read(self, address):
        address &= 0xFFC
        if address == REG_ID:
            return RNS_ID_VALUE
        if address == REG_CONFIG:
            return self.macs | RINGS << 16 | VERSION << 24
        if address in (REG_STATUS, REG_ERROR, REG_RELEASE):
            return 0
        if RING_BASE <= address < RING_BASE + RING_STRIDE * RINGS and \
                (address - RING_BASE) % RING_STRIDE == CONTEXT:
            return 0
        return super().read(address)

    def _write_ring(self, ring_index, offset, data):
        super()._write_ring(ring_index, offset, data)
        self.rings[ring_index].context = HIDDEN_CONTEXT

    def _fetch_and_run(self, ring_index):
        self.core.ring = ring_index
        self.core.fate = self.fate[ring_index] or ("maybe" if self.maybe[ring_index] else None)
        super()._fetch_and_run(ring_index)
        self.core.fate = None

    def _release(self, context):
        self.log.append(f"release {context}: ignored")

    def _check_order(self, job):
        """Refuse jobs whose host-memory outcome depends on timing.

        Jobs are ordered in host memory only by FENCE, which holds a job's
        data reads until every earlier write has its response. A table is
        read early even then, and a read and a later job's write to one beat
        have no fixed order.
        """
        if job.valid:
            job.fence = self.core.traffic.fence
            job.table = self.core.traffic.table
        for other in self.in_flight:
            if not (job.valid and other.valid) or job.fate == other.fate == "reset":
                continue
            earlier = other.accesses
            later = job.accesses
            if earlier.writes & job.table:
                raise AmbiguousTest("a table that an earlier job may still write")
            if not job.fence and earlier.writes & (later.reads | later.writes):
                raise AmbiguousTest("a job without FENCE meets an earlier job's writes")
            if earlier.reads & later.writes:
                raise AmbiguousTest("a job writes what an earlier job may still read")
        self.in_flight.append(job)


@dataclass
class RnsJob:
    descriptor: RnsDescriptor
    moduli: list

    @property
    def n(self):
        return self.descriptor.n

    @property
    def groups(self):
        return self.descriptor.groups


def estimate_cycles(d, macs, latency):
    """Rough job length in cycles, only for time-outs."""
    if d.error():
        return 500
    n = d.n
    if d.op == OP_BCONV:
        reads, writes, lane = d.terms, d.limbs, d.terms * (d.limbs + 1)
    elif d.op == OP_KSIP:
        reads, writes, lane = 3 * d.terms * d.limbs, 2 * d.limbs, 2 * d.terms * d.limbs
    else:
        reads, writes, lane = d.terms * d.limbs, d.limbs, d.terms * d.limbs
    beats = (reads + writes) * n // 8
    units = reads * n // 64
    return 1500 + 2 * beats + lane * n // max(macs, 1) + units * latency // 8


class RnsScenario(Scenario):
    block_type = RnsBlock

    def __init__(self, name, seed, macs=16, read_latency=None):
        self.macs = macs
        self.read_latency = read_latency
        self.host_options = []
        super().__init__(name, seed, cores=1, lanes=macs)
        self.commands[0] = f"# test {name}, seed {seed}, MACS {macs}"

    # Rings

    def setup_ring(self, ring, size=4, sq_base=None, cq_base=None, enable=True):
        if sq_base is None:
            sq_base = self.allocate(64 << size, align=4096)
        if cq_base is None:
            cq_base = self.allocate(32 << size, align=4096)
        self.comment(f"ring {ring}: {1 << size} entries")
        self.write(ring_register(ring, SQ_BASE_LO), sq_base & 0xFFFFFFFF)
        self.write(ring_register(ring, SQ_BASE_HI), sq_base >> 32)
        self.write(ring_register(ring, CQ_BASE_LO), cq_base & 0xFFFFFFFF)
        self.write(ring_register(ring, CQ_BASE_HI), cq_base >> 32)
        self.write(ring_register(ring, SIZE), size)
        self.queue_base[ring] = sq_base
        self.queue_size[ring] = size
        if enable:
            self.enable_ring(ring)

    def submit(self, ring, jobs, fate=None, partial=False, maybe=False):
        """Queue jobs and ring the doorbell; fate, partial and maybe as in the engine's scenario."""
        if self.block.rings[ring].uncertain:
            raise AmbiguousTest(f"ring {ring} takes no jobs until it is enabled again")
        entries = 1 << self.queue_size[ring]
        latency = self.read_latency[1] if self.read_latency else 60
        for job in jobs:
            entry = self.submitted[ring] % entries
            self.place_bytes(self.queue_base[ring] + 64 * entry, job.descriptor.encode())
            self.submitted[ring] += 1
            self.pending_cycles[ring] += estimate_cycles(job.descriptor, self.macs, latency)
            self.comment(f"ring {ring} entry {entry}: job {job.descriptor.job_tag:#x}, "
                         f"{job.descriptor}")
        self.block.fate[ring] = fate
        self.block.partial[ring] = partial
        self.block.maybe[ring] = maybe
        self.write(ring_register(ring, SQ_TAIL), self.submitted[ring] & 0xFFFF)
        self.block.fate[ring] = None
        self.block.partial[ring] = False
        self.block.maybe[ring] = False

    def data_timing(self, read_at_first_beat=True, write_at_last=True):
        """Host memory takes a read burst's data at its first beat and shows a write's at WLAST."""
        self.host_options = (["read_data_at_first_beat"] if read_at_first_beat else []) + \
            (["write_data_at_last"] if write_at_last else [])

    # Moduli and data

    def moduli(self, count, min_bits=28, max_bits=31, two_adicity=17, exclude=()):
        """Distinct NTT-friendly primes, none of them in exclude."""
        chosen = []
        while len(chosen) < count:
            p = arith.ntt_prime(self.rng, two_adicity, min_bits, max_bits)
            if p not in chosen and p not in exclude:
                chosen.append(p)
        return chosen

    def words(self, count, below=1 << 32):
        return self.rng.integers(0, below, count, dtype=np.uint64)

    def region(self, n, polys, limbs, limb_stride=None, poly_stride=None, skew=0):
        """Host memory for polys polynomials of limbs limbs of N words each."""
        limb_stride = 4 * n if limb_stride is None else limb_stride
        poly_stride = limbs * limb_stride if poly_stride is None else poly_stride
        size = (polys - 1) * poly_stride + (limbs - 1) * limb_stride + 4 * n
        return Group(self.allocate(size, align=4096, skew=skew), limb_stride, poly_stride)

    def place_limb(self, group, poly, limb, words):
        self.place_words(group.limb(poly, limb), words)

    def place_table(self, words, address=None):
        if address is None:
            address = self.allocate(4 * len(words), align=256)
        self.place_words(address, words)
        return address

    def _filler(self):
        while True:
            yield int(self.rng.integers(0, 1 << 32))

    def _descriptor(self, op, n, terms, limbs, table_addr, groups, fence, tag, fields):
        if tag is None:
            tag = self.next_tag
            self.next_tag += 1
        descriptor = RnsDescriptor(job_tag=tag, op=op, tiles=n // rns.TILE_WORDS, terms=terms,
                                   limbs=limbs, fence=int(fence), table_addr=table_addr,
                                   groups=groups)
        for name, value in fields.items():
            setattr(descriptor, name, value)
        return descriptor

    # Jobs

    def bconv_table(self, sources, targets):
        """Table words of the fast base conversion from sources to targets."""
        product = 1
        for q in sources:
            product *= q
        records = []
        for q in sources:
            q_hat = product // q
            records.append([q, negated_inverse(q), to_montgomery(pow(q_hat, -1, q), q), None])
        records += [[p, negated_inverse(p), None, None] for p in targets]
        matrix = [[to_montgomery(product // q % p, p) for q in sources] for p in targets]
        return encode_table(OP_BCONV, len(sources), len(targets), records, matrix,
                            self._filler())

    def bconv(self, n, sources, targets, x=None, table=None, table_addr=None, source=None,
              output=None, fence=False, tag=None, place=True, **fields):
        """BCONV job; x defaults to random residues of each source modulus."""
        terms, limbs = len(sources), len(targets)
        if table_addr is None:
            table_addr = self.place_table(table or self.bconv_table(sources, targets))
        source = source or self.region(n, 1, terms)
        output = output or self.region(n, 1, limbs)
        if place:
            for i, q in enumerate(sources):
                self.place_limb(source, 0, i, self.words(n, q) if x is None else x[i])
        groups = [source, Group(), output]
        descriptor = self._descriptor(OP_BCONV, n, terms, limbs, table_addr, groups, fence, tag,
                                      fields)
        return RnsJob(descriptor, list(sources) + list(targets))

    def ksip_table(self, moduli):
        records = [[p, negated_inverse(p), None, None] for p in moduli]
        return encode_table(OP_KSIP, 0, len(moduli), records, filler=self._filler())

    def ksip(self, n, moduli, digits, d=None, keys=None, table=None, table_addr=None,
             digit_group=None, key_group=None, output=None, fence=False, tag=None, place=True,
             **fields):
        """KSIP job; d[j][m] and keys[c][j][m] (c = 0 for b, 1 for a) default to random residues."""
        limbs = len(moduli)
        if table_addr is None:
            table_addr = self.place_table(table or self.ksip_table(moduli))
        digit_group = digit_group or self.region(n, digits, limbs)
        key_group = key_group or self.region(n, 2 * digits, limbs)
        output = output or self.region(n, 2, limbs)
        for j in range(digits if place else 0):
            for m, p in enumerate(moduli):
                self.place_limb(digit_group, j, m, self.words(n, p) if d is None else d[j][m])
                for c in range(2):
                    words = self.words(n, p) if keys is None else keys[c][j][m]
                    self.place_limb(key_group, 2 * j + c, m, words)
        groups = [digit_group, key_group, output]
        descriptor = self._descriptor(OP_KSIP, n, digits, limbs, table_addr, groups, fence, tag,
                                      fields)
        return RnsJob(descriptor, list(moduli))

    def lincomb_table(self, moduli, u, v=None):
        """u and v are the plain multipliers; the table holds them in Montgomery form."""
        records = []
        for m, p in enumerate(moduli):
            records.append([p, negated_inverse(p), to_montgomery(u[m], p),
                            None if v is None else to_montgomery(v[m], p)])
        return encode_table(OP_LINCOMB, 1 if v is None else 2, len(moduli), records,
                            filler=self._filler())

    def lincomb(self, n, moduli, operands=2, a=None, b=None, u=None, v=None, table=None,
                table_addr=None, source=None, output=None, fence=False, tag=None,
                place=True, **fields):
        """LINCOMB job; a, b, u and v default to random residues of each modulus."""
        limbs = len(moduli)
        if table_addr is None:
            if table is None:
                u = u or [int(self.rng.integers(0, p)) for p in moduli]
                if operands == 2:
                    v = v or [int(self.rng.integers(0, p)) for p in moduli]
                table = self.lincomb_table(moduli, u, v if operands == 2 else None)
            table_addr = self.place_table(table)
        source = source or self.region(n, operands, limbs)
        output = output or self.region(n, 1, limbs)
        if place:
            for m, p in enumerate(moduli):
                self.place_limb(source, 0, m, self.words(n, p) if a is None else a[m])
                if operands == 2:
                    self.place_limb(source, 1, m, self.words(n, p) if b is None else b[m])
        groups = [source, Group(), output]
        descriptor = self._descriptor(OP_LINCOMB, n, operands, limbs, table_addr, groups,
                                      fence, tag, fields)
        return RnsJob(descriptor, list(moduli))

    # Output

    def write_vectors(self, folder):
        super().write_vectors(folder)
        with open(os.path.join(folder, "stops.txt"), "w") as out:
            for stop in self.block.core.stops:
                out.write(f"job {stop.cause} {stop.ring} {len(stop.beats)} {len(stop.errors)}\n")
                out.writelines(f"beat {beat:016x}\n" for beat in stop.beats)
                out.writelines(f"error {address:016x}\n" for address in stop.errors)
        with open(os.path.join(folder, "host_options.txt"), "w") as out:
            out.writelines(f"{option}\n" for option in self.host_options)
        with open(os.path.join(folder, "meta.txt"), "w") as out:
            out.write(f"macs {self.macs}\nmax_cycles {self.max_cycles()}\nseed {self.seed}\n")
            if self.read_latency:
                out.write(f"read_latency_min {self.read_latency[0]}\n"
                          f"read_latency_max {self.read_latency[1]}\n")



def constant_time_jobs(scenario, variant):
    """One job of each operation for the constant-time pair.

    Sizes, addresses, moduli and tables come from the test seed alone. Data
    and key words come from a second generator keyed by variant, uniform in
    one variant and drawn from the extremes (0, 1, p - 1, p, 2^31, 2^32 - 1)
    in the other, so two tests with one seed differ in secret words alone.
    """
    secret = np.random.default_rng([scenario.seed, variant])
    n = 256

    def words(p):
        if variant == 0:
            return secret.integers(0, 1 << 32, n, dtype=np.uint64)
        extremes = np.array([0, 1, p - 1, p, 1 << 31, (1 << 32) - 1], dtype=np.uint64)
        return secret.choice(extremes, n)

    moduli = scenario.moduli(10)
    sources, targets = moduli[:4], moduli[4:]
    bconv = scenario.bconv(n, sources, targets, x=[words(q) for q in sources])

    ksip_moduli = moduli[:3]
    digits = [[words(p) for p in ksip_moduli] for _ in range(3)]
    keys = [[[words(p) for p in ksip_moduli] for _ in range(3)] for _ in range(2)]
    ksip = scenario.ksip(n, ksip_moduli, 3, d=digits, keys=keys)

    two = scenario.lincomb(n, moduli[:4], a=[words(p) for p in moduli[:4]],
                           b=[words(p) for p in moduli[:4]])
    one = scenario.lincomb(n, moduli[4:6], operands=1, a=[words(p) for p in moduli[4:6]])
    return [bconv, ksip, two, one]
