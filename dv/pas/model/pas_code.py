# =============================================================================
# pas_code.py : CCDM shaping code with exact integers
# =============================================================================

from math import comb


def binom(p, j):
    if j < 0 or j > p:
        return 0
    return comb(p, j)


def weight_of(block):
    return bin(block).count("1")


def _check_weight(n, w):
    if n < 1 or not 0 <= w <= n:
        raise ValueError(f"weight {w} outside 0..{n}")


# -----------------------------------------------------------------------------
# Input bits per block
# -----------------------------------------------------------------------------
def k_of(n, w):
    _check_weight(n, w)
    return comb(n, w).bit_length() - 1


def bits_per_block(n, w, bypass):
    return n if bypass else k_of(n, w)


# -----------------------------------------------------------------------------
# Unranking and ranking
# -----------------------------------------------------------------------------
def unrank(index, n, w):
    _check_weight(n, w)
    if not 0 <= index < comb(n, w):
        raise ValueError(f"index {index} outside 0..C({n}, {w}) - 1")

    block = 0
    remaining = w
    for p in range(n - 1, -1, -1):
        coefficient = binom(p, remaining)
        if index >= coefficient:
            block |= 1 << p
            index -= coefficient
            remaining -= 1
    assert index == 0 and remaining == 0
    return block


def rank(block, n, w):
    _check_weight(n, w)
    if not 0 <= block < 1 << n:
        raise ValueError(f"block wider than {n} bits")
    if weight_of(block) != w:
        raise ValueError(f"block of weight {weight_of(block)}, not {w}")

    total = 0
    remaining = w
    for p in range(n - 1, -1, -1):
        if block >> p & 1:
            total += binom(p, remaining)
            remaining -= 1
    return total


# -----------------------------------------------------------------------------
# Matcher and dematcher
# -----------------------------------------------------------------------------
def match(index, n, w, bypass):
    k = bits_per_block(n, w, bypass)
    if not 0 <= index < 1 << k:
        raise ValueError(f"index wider than {k} bits")
    return index if bypass else unrank(index, n, w)


def dematch(block, n, w, k, bypass):
    """Returns (bits, invalid, out_of_range) of one received block."""
    if not 0 <= block < 1 << n:
        raise ValueError(f"block wider than {n} bits")
    if bypass:
        return block & ((1 << k) - 1), False, False

    _check_weight(n, w)
    if weight_of(block) != w:
        return 0, True, False
    value = rank(block, n, w)
    if value >= 1 << k:
        return 0, False, True
    return value, False, False
