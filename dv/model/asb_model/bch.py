# =============================================================================
# bch.py : BCH(1020,990) encoder, syndromes and t=3 decoder
# =============================================================================

import functools

import numpy as np

from . import gf
from .params import BCH_GEN, BCH_K, BCH_N, GF_ORDER, ROW_BITS

N_PAR = BCH_N - BCH_K


def generator():
    """g(x) = m1(x) m3(x) m5(x), bit k the coefficient of x^k."""
    return gf.poly_mul_gf2(gf.poly_mul_gf2(gf.minimal_poly(1), gf.minimal_poly(3)),
                           gf.minimal_poly(5))


assert generator() == BCH_GEN, "generator differs from the specification"

# ---------------------------------------------------------------------------
# Per-bit contributions
# ---------------------------------------------------------------------------
_EXPONENT = BCH_N - 1 - np.arange(BCH_N)

# remainder of x^(1019 - i) mod g(x) for every information bit, bit m the
# coefficient of x^m; parity bit t (column 990 + t) is the coefficient of x^(29 - t)
REMAINDER = np.array([gf.poly_mod_gf2(1 << (BCH_N - 1 - i), BCH_GEN) for i in range(BCH_K)],
                     dtype=np.int64)
PARITY_MATRIX = ((REMAINDER[:, None] >> (N_PAR - 1 - np.arange(N_PAR))[None, :]) & 1
                 ).astype(np.uint8)

# position syndromes P(i) = {S5, S3, S1} of a single one at bit index i
POS_S1 = gf.alpha_pow(_EXPONENT)
POS_S3 = gf.alpha_pow(3 * _EXPONENT)
POS_S5 = gf.alpha_pow(5 * _EXPONENT)
POS_SYN = (POS_S5 << 20) | (POS_S3 << 10) | POS_S1


# ---------------------------------------------------------------------------
# Byte tables: XOR of the per-bit values of every byte of a bit vector
# ---------------------------------------------------------------------------
def byte_table(values):
    """Table (ceil(n / 8), 256) of the XOR of values[8 b + k] over the set bits k."""
    values = np.asarray(values, dtype=np.int64)
    padded = np.zeros(-(-values.size // 8) * 8, dtype=np.int64)
    padded[:values.size] = values
    per_byte = padded.reshape(-1, 8)
    bits = (np.arange(256)[:, None] >> np.arange(8)[None, :]) & 1
    table = np.zeros((per_byte.shape[0], 256), dtype=np.int64)
    for k in range(8):
        table ^= np.where(bits[None, :, k] == 1, per_byte[:, k:k + 1], 0)
    return table


def xor_sum(bits, table):
    """XOR of the table values of the set bits of bits (..., n)."""
    bits = np.asarray(bits, dtype=np.uint8)
    packed = np.packbits(bits, axis=-1, bitorder="little")
    picked = table[np.arange(packed.shape[-1]), packed]
    return np.bitwise_xor.reduce(picked, axis=-1)


@functools.lru_cache(maxsize=None)
def _syndrome_table(first_index, width):
    return byte_table(POS_SYN[first_index:first_index + width])


_REMAINDER_TABLE = byte_table(REMAINDER)
_PARITY_SHIFT = N_PAR - 1 - np.arange(N_PAR)


# ---------------------------------------------------------------------------
# Encoder and syndromes
# ---------------------------------------------------------------------------
def encode_parity(info):
    """Parity bits (..., 30) of information bits (..., 990)."""
    rem = xor_sum(info, _REMAINDER_TABLE)
    return ((rem[..., None] >> _PARITY_SHIFT) & 1).astype(np.uint8)


def encode(info):
    info = np.asarray(info, dtype=np.uint8)
    return np.concatenate([info, encode_parity(info)], axis=-1)


def syndrome_bits(bits, first_index=0):
    """Packed syndromes {S5, S3, S1} of bits at indices first_index.. of codewords."""
    bits = np.asarray(bits, dtype=np.uint8)
    return xor_sum(bits, _syndrome_table(first_index, bits.shape[-1]))


def syndrome(codewords):
    return syndrome_bits(codewords, 0)


def group_syndromes(prev_block, block):
    """Syndromes of the 510 codewords of [prev transposed | block]; prev may be None."""
    syn = syndrome_bits(block, ROW_BITS)
    if prev_block is not None:
        syn = syn ^ syndrome_bits(np.asarray(prev_block).T, 0)
    return syn


def split(syn):
    syn = np.asarray(syn, dtype=np.int64)
    return syn & 0x3FF, (syn >> 10) & 0x3FF, (syn >> 20) & 0x3FF


# ---------------------------------------------------------------------------
# Decoder
# ---------------------------------------------------------------------------
# Chien search tables: -k e mod 1023 for the exponent e of every bit index
_EXP16 = gf.EXP.astype(np.uint16)
_NEG_KE = {k: ((-k * _EXPONENT) % GF_ORDER).astype(np.int32) for k in (1, 2, 3)}


def _half_trace_roots():
    # one root y of y^2 + y = c for every c, -1 where there is none
    table = np.full(1 << 10, -1, dtype=np.int64)
    y = np.arange(1 << 10)
    c = gf.mul(y, y) ^ y
    table[c[::-1]] = y[::-1]
    return table


_HALF_TRACE_ROOT = _half_trace_roots()


def decode(syn):
    """Bounded-distance t=3 decoding of packed syndromes.

    Returns (status, positions). status is 0 for a zero syndrome, 1 for an
    accepted decode and -1 for a failure. positions is an (n, 3) array of bit
    indices in increasing order, padded with -1.
    """
    syn = np.atleast_1d(np.asarray(syn, dtype=np.int64))
    n = syn.shape[0]
    status = np.zeros(n, dtype=np.int64)
    positions = np.full((n, 3), -1, dtype=np.int64)
    idx = np.flatnonzero(syn)
    if not idx.size:
        return status, positions
    s1, s3, s5 = split(syn[idx])

    # Peterson, binary t=3
    s1_sq = gf.mul(s1, s1)
    det = gf.mul(s1_sq, s1) ^ s3
    three = det != 0
    safe_det = np.where(three, det, 1)
    sigma2 = np.where(three, gf.div(gf.mul(s1_sq, s3) ^ s5, safe_det), 0)
    sigma3 = np.where(three, det ^ gf.mul(s1, sigma2), 0)
    sigma1 = s1
    # with det = 0 only one error fits, and then S5 must be S1^5
    single = (~three) & (s1 != 0) & (s5 == gf.power(s1, 5))
    degree = np.where(three, np.where(sigma3 != 0, 3, 2), np.where(single, 1, 0))
    live = degree > 0
    status[idx] = -1
    if not live.any():
        return status, positions
    idx = idx[live]
    sigma1, sigma2, sigma3 = sigma1[live], sigma2[live], sigma3[live]
    degree = degree[live]
    local_pos = np.full((idx.size, 3), -1, dtype=np.int64)
    accepted = np.zeros(idx.size, dtype=bool)

    # one error: X = S1
    one = degree == 1
    index = BCH_N - 1 - gf.LOG[np.where(one, sigma1, 1)]
    accepted |= one & (index >= 0)
    local_pos[one, 0] = index[one]

    # two errors: X = S1 y with y^2 + y = sigma2 / S1^2, roots y0 and y0 + 1
    two = (degree == 2) & (sigma1 != 0)
    if two.any():
        s1 = sigma1[two]
        y0 = _HALF_TRACE_ROOT[gf.div(sigma2[two], gf.mul(s1, s1))]
        solvable = y0 >= 0
        pair = np.stack([gf.mul(s1, np.where(solvable, y0, 0)),
                         gf.mul(s1, np.where(solvable, y0 ^ 1, 0))], axis=1)
        pair_index = np.sort(BCH_N - 1 - gf.LOG[np.where(pair == 0, 1, pair)], axis=1)
        ok = solvable & (pair != 0).all(axis=1) & (pair_index >= 0).all(axis=1)
        rows = np.flatnonzero(two)
        accepted[rows] = ok
        local_pos[rows, :2] = np.where(ok[:, None], pair_index, -1)

    # three errors: Chien search over the shortened positions, x = alpha^e
    three = degree == 3
    if three.any():
        rows = np.flatnonzero(three)
        value = np.ones((rows.size, BCH_N), dtype=np.uint16)
        for k, sigma in zip((1, 2, 3), (sigma1[rows], sigma2[rows], sigma3[rows])):
            log_sigma = gf.LOG[np.where(sigma == 0, 1, sigma)].astype(np.int32)
            term = _EXP16[log_sigma[:, None] + _NEG_KE[k][None, :]]
            term[sigma == 0] = 0
            value ^= term
        roots = value == 0
        ok = roots.sum(axis=1) == 3
        hit, cols = np.nonzero(roots & ok[:, None])
        slot = np.arange(hit.size) - np.searchsorted(hit, hit)
        local_pos[rows[hit], slot] = cols
        accepted[rows] = ok

    # the error pattern must reproduce the syndrome (bounded distance)
    check = np.bitwise_xor.reduce(np.where(local_pos >= 0, POS_SYN[local_pos], 0), axis=1)
    accepted &= check == syn[idx]
    status[idx] = np.where(accepted, 1, -1)
    positions[idx] = np.where(accepted[:, None], local_pos, -1)
    return status, positions


def decode_exhaustive(syn):
    """Bounded-distance decoding by search over every error set of weight 3 or less.

    Slow, for self-tests only.
    """
    syn = int(syn)
    if syn == 0:
        return 0, ()
    table = {int(v): i for i, v in enumerate(POS_SYN)}
    if syn in table:
        return 1, (table[syn],)
    for i in range(BCH_N):
        rest = syn ^ int(POS_SYN[i])
        if rest in table and table[rest] > i:
            return 1, (i, table[rest])
    pair = _pair_table()
    for k in range(BCH_N):
        rest = syn ^ int(POS_SYN[k])
        if rest in pair and k not in pair[rest]:
            return 1, tuple(sorted(pair[rest] + (k,)))
    return -1, ()


@functools.lru_cache(maxsize=1)
def _pair_table():
    i, j = np.triu_indices(BCH_N, 1)
    values = POS_SYN[i] ^ POS_SYN[j]
    return {int(v): (int(a), int(b)) for v, a, b in zip(values, i, j)}
