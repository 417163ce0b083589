# =============================================================================
# gf.py : GF(2^10) arithmetic on NumPy arrays
# =============================================================================

import numpy as np

from .params import GF_M, GF_ORDER, GF_POLY

# exp and log tables
EXP = np.zeros(2 * GF_ORDER + 2, dtype=np.int64)
LOG = np.full(1 << GF_M, -1, dtype=np.int64)

_value = 1
for _e in range(GF_ORDER):
    EXP[_e] = _value
    LOG[_value] = _e
    _value <<= 1
    if _value & (1 << GF_M):
        _value ^= GF_POLY
EXP[GF_ORDER:2 * GF_ORDER] = EXP[:GF_ORDER]
assert _value == 1, "x^10 + x^3 + 1 must be primitive"


def mul(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    zero = (a == 0) | (b == 0)
    product = EXP[(LOG[np.where(zero, 1, a)] + LOG[np.where(zero, 1, b)]) % GF_ORDER]
    return np.where(zero, 0, product)


def inv(a):
    a = np.asarray(a, dtype=np.int64)
    if np.any(a == 0):
        raise ZeroDivisionError("inverse of zero in GF(2^10)")
    return EXP[(GF_ORDER - LOG[a]) % GF_ORDER]


def div(a, b):
    return mul(a, inv(b))


def power(a, n):
    """a^n for n >= 0, with 0^0 = 1."""
    a = np.asarray(a, dtype=np.int64)
    zero = a == 0
    result = EXP[(LOG[np.where(zero, 1, a)] * n) % GF_ORDER]
    if n == 0:
        return np.ones_like(result)
    return np.where(zero, 0, result)


def alpha_pow(e):
    return EXP[np.mod(np.asarray(e, dtype=np.int64), GF_ORDER)]


def poly_mul_gf2(a, b):
    """Product of two GF(2) polynomials held as integers."""
    result = 0
    while b:
        if b & 1:
            result ^= a
        a <<= 1
        b >>= 1
    return result


def poly_mod_gf2(a, m):
    deg_m = m.bit_length() - 1
    while a.bit_length() - 1 >= deg_m:
        a ^= m << (a.bit_length() - 1 - deg_m)
    return a


def minimal_poly(k):
    """Minimal polynomial over GF(2) of alpha^k, as an integer."""
    conj = []
    e = k % GF_ORDER
    while e not in conj:
        conj.append(e)
        e = (2 * e) % GF_ORDER
    # product of (x + alpha^e) with GF(2^10) coefficients, lowest first
    coeffs = [1]
    for e in conj:
        root = int(EXP[e])
        nxt = [0] * (len(coeffs) + 1)
        for i, c in enumerate(coeffs):
            nxt[i + 1] ^= c
            nxt[i] ^= int(mul(c, root))
        coeffs = nxt
    assert all(c in (0, 1) for c in coeffs)
    return sum(c << i for i, c in enumerate(coeffs))
