"""Modular arithmetic, twiddle seeds and transforms of the reference model."""

import numpy as np

R_BITS = 32
R = 1 << R_BITS
WORD_MASK = R - 1
SEED_ENTRIES = 64


class OperandError(ValueError):
    """An arithmetic input lies outside [0, q), where results are unspecified."""


def as_residues(values, q):
    array = np.asarray(values, dtype=np.uint64)
    if array.size and int(array.max()) >= q:
        raise OperandError(f"operand {int(array.max())} not below q = {q}")
    return array


def r_inverse(q):
    return pow(R, -1, q)


def q_negated_inverse(q):
    return (-pow(q, -1, R)) % R


def to_mont(value, q):
    return (int(value) * R) % q


def mont(x, y, q):
    """x * y * R^-1 mod q, elementwise, canonical in [0, q)."""
    x = np.asarray(x, dtype=np.uint64)
    y = np.asarray(y, dtype=np.uint64)
    modulus = np.uint64(q)
    return ((x * y) % modulus) * np.uint64(r_inverse(q)) % modulus


def mont_redc(x, y, q, q_neg_inv=None):
    """Montgomery product computed the way the lane does it, for cross-checks.

    T = x * y, m = (T mod R) * q' mod R, t = (T + m * q) / R, then one
    masked subtraction of q.
    """
    if q_neg_inv is None:
        q_neg_inv = q_negated_inverse(q)
    x = np.atleast_1d(np.asarray(x, dtype=np.uint64))
    y = np.atleast_1d(np.asarray(y, dtype=np.uint64))
    low = np.uint64(WORD_MASK)
    product = x * y
    with np.errstate(over="ignore"):
        m = ((product & low) * np.uint64(q_neg_inv)) & low
    t = (product + m * np.uint64(q)) >> np.uint64(R_BITS)
    return np.where(t >= q, t - np.uint64(q), t)


def add_mod(x, y, q):
    return (np.asarray(x, dtype=np.uint64) + np.asarray(y, dtype=np.uint64)) % np.uint64(q)


def sub_mod(x, y, q):
    modulus = np.uint64(q)
    return (np.asarray(x, dtype=np.uint64) + modulus - np.asarray(y, dtype=np.uint64)) % modulus


def bit_reverse(values, bits):
    values = np.asarray(values, dtype=np.int64)
    result = np.zeros_like(values)
    for bit in range(bits):
        result |= ((values >> bit) & 1) << (bits - 1 - bit)
    return result


# Primes and roots

def is_prime(n):
    if n < 2:
        return False
    small = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)
    for p in small:
        if n % p == 0:
            return n == p
    d = n - 1
    s = 0
    while d % 2 == 0:
        d //= 2
        s += 1
    # These bases decide every n below 3.3e24.
    for a in small:
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = pow(x, 2, n)
            if x == n - 1:
                break
        else:
            return False
    return True


def ntt_prime(rng, two_adicity, min_bits=12, max_bits=31):
    """Random prime q < 2^max_bits with 2^two_adicity dividing q - 1."""
    low_bits = max(min_bits, two_adicity + 2)
    if low_bits > max_bits:
        raise ValueError("no room for such a prime")
    while True:
        bits = int(rng.integers(low_bits, max_bits + 1))
        lo = (1 << (bits - 1)) >> two_adicity
        hi = ((1 << bits) - 1) >> two_adicity
        k = int(rng.integers(max(lo, 1), hi + 1))
        q = (k << two_adicity) + 1
        if q < (1 << max_bits) and is_prime(q):
            return q


def largest_ntt_prime(two_adicity, bits=31):
    k = ((1 << bits) - 2) >> two_adicity
    while k > 0:
        q = (k << two_adicity) + 1
        if is_prime(q):
            return q
        k -= 1
    raise ValueError("no prime found")


def root_of_unity(q, order, rng):
    """Random primitive root of unity of the given power-of-two order."""
    if (q - 1) % order:
        raise ValueError(f"{order} does not divide q - 1 for q = {q}")
    while True:
        x = int(rng.integers(2, q - 1))
        root = pow(x, (q - 1) // order, q)
        if pow(root, order // 2, q) == q - 1:
            return root


# Twiddle seeds

def seed_split(layers):
    high = layers // 2
    return layers - high, high


def make_seeds(q, psi, layers, filler=None):
    """Seed tables A and B in Montgomery form for root psi.

    Entries the job never uses take the values of filler, or zero.
    """
    low, high = seed_split(layers)
    table_a = np.zeros(SEED_ENTRIES, dtype=np.uint64)
    table_b = np.zeros(SEED_ENTRIES, dtype=np.uint64)
    if filler is not None:
        table_a[:] = filler[:SEED_ENTRIES]
        table_b[:] = filler[SEED_ENTRIES:2 * SEED_ENTRIES]
    for x in range(1 << low):
        exponent = (1 << high) * int(bit_reverse(x, low))
        table_a[x] = to_mont(pow(psi, exponent, q), q)
    for y in range(1 << high):
        table_b[y] = to_mont(pow(psi, int(bit_reverse(y, high)), q), q)
    return table_a, table_b


def zeta_from_seeds(table_a, table_b, q, layers):
    """zeta[k] = mont(A[k mod 2^l], B[k >> l]) for k below 2^L."""
    low, _ = seed_split(layers)
    k = np.arange(1 << layers)
    table_a = np.asarray(table_a, dtype=np.uint64)
    table_b = np.asarray(table_b, dtype=np.uint64)
    return mont(table_a[k & ((1 << low) - 1)], table_b[k >> low], q)


def seeds_in_range(table_a, table_b, q, layers):
    """True when every seed entry that the table of 2^L twiddles uses lies below q."""
    low, high = seed_split(layers)
    used = np.concatenate([np.asarray(table_a[:1 << low]), np.asarray(table_b[:1 << high])])
    return int(used.max()) < q


def zeta_direct(q, psi, layers):
    """psi^brv(k) * R mod q, straight from the definition."""
    k = np.arange(1 << layers)
    exponents = bit_reverse(k, layers)
    return np.array([to_mont(pow(psi, int(e), q), q) for e in exponents], dtype=np.uint64)


# Transforms

def ntt(x, zeta, q, layers):
    """Forward transform in place order: natural in, bit-reversed out."""
    x = as_residues(x, q).copy()
    n = x.size
    for layer in range(layers):
        groups = 1 << layer
        stride = n // (2 * groups)
        view = x.reshape(groups, 2, stride)
        u = view[:, 0, :].copy()
        v = mont(zeta[groups:2 * groups, None], view[:, 1, :], q)
        view[:, 0, :] = add_mod(u, v, q)
        view[:, 1, :] = sub_mod(u, v, q)
    return x


def intt(x, zeta, q, layers, scale):
    """Inverse transform: bit-reversed in, natural out, then times f."""
    x = as_residues(x, q).copy()
    n = x.size
    modulus = np.uint64(q)
    for layer in reversed(range(layers)):
        groups = 1 << layer
        stride = n // (2 * groups)
        twiddles = (modulus - zeta[2 * groups - 1:groups - 1:-1]) % modulus
        view = x.reshape(groups, 2, stride)
        u = view[:, 0, :].copy()
        v = view[:, 1, :].copy()
        view[:, 0, :] = add_mod(u, v, q)
        view[:, 1, :] = mont(sub_mod(u, v, q), twiddles[:, None], q)
    return mont(x, np.uint64(scale), q)


def pmul(a, b, q):
    return mont(as_residues(a, q), as_residues(b, q), q)


def padd(a, b, q):
    return add_mod(as_residues(a, q), as_residues(b, q), q)


def psub(a, b, q):
    return sub_mod(as_residues(a, q), as_residues(b, q), q)


def basemul(a, b, zeta, q, layers):
    a = as_residues(a, q)
    b = as_residues(b, q)
    n = a.size
    pair = np.arange(n // 2)
    z = zeta[(1 << (layers - 1)) + (pair >> 1)]
    z = np.where(pair & 1, (np.uint64(q) - z) % np.uint64(q), z)
    a0, a1 = a[0::2], a[1::2]
    b0, b1 = b[0::2], b[1::2]
    d = np.empty(n, dtype=np.uint64)
    d[0::2] = add_mod(mont(a0, b0, q), mont(mont(a1, b1, q), z, q), q)
    d[1::2] = add_mod(mont(a0, b1, q), mont(a1, b0, q), q)
    return d


def scale_for_inverse(q, layers, extra_r_power=1):
    """f = 2^-L * R^extra mod q.

    With extra = 1, INTT undoes NTT. With extra = 2 it also removes the R^-1
    of one PMUL or BASEMUL.
    """
    return (pow(1 << layers, -1, q) * pow(R, extra_r_power, q)) % q
