# =============================================================================
# test_pas_code.py : shaping code against brute-force enumeration
# =============================================================================

import itertools
import pathlib
import random
import re
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from pas_code import (bits_per_block, dematch, k_of, match, rank,  # noqa: E402
                      unrank, weight_of)

REPO = pathlib.Path(__file__).resolve().parents[3]


def blocks_of_weight(n, w):
    """Every block of weight w, in increasing value."""
    values = []
    for ones in itertools.combinations(range(n), w):
        values.append(sum(1 << p for p in ones))
    return sorted(values)


# -----------------------------------------------------------------------------
# Enumeration
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("n", [2, 4, 6, 8, 10, 12])
def test_unrank_matches_enumeration(n):
    for w in range(0, n + 1):
        for index, block in enumerate(blocks_of_weight(n, w)):
            assert unrank(index, n, w) == block
            assert rank(block, n, w) == index


def test_index_zero_is_lowest_block():
    for n in (2, 16, 64, 128):
        for w in range(1, n // 2 + 1):
            assert unrank(0, n, w) == (1 << w) - 1


def test_unrank_rejects_large_index():
    with pytest.raises(ValueError):
        unrank(6, 4, 2)
    with pytest.raises(ValueError):
        unrank(-1, 4, 2)


# -----------------------------------------------------------------------------
# k table
# -----------------------------------------------------------------------------
def test_k_table_document():
    text = (REPO / "doc" / "pas" / "k_table.rst").read_text()
    rows = re.findall(r"^\s*(\d+)\s+(\d+)\s+[\d.]+\s+[\d.]+\s+[\d.]+\s*$", text, re.M)
    assert len(rows) == 64
    for w, k in rows:
        assert k_of(128, int(w)) == int(k)


def test_bits_per_block():
    assert bits_per_block(128, 32, False) == 100
    assert bits_per_block(128, 32, True) == 128
    assert bits_per_block(16, 8, False) == 13


# -----------------------------------------------------------------------------
# Matcher and dematcher
# -----------------------------------------------------------------------------
def test_round_trip_random():
    rng = random.Random(7)
    for n in (16, 128):
        for w in range(1, n // 2 + 1):
            k = k_of(n, w)
            for index in [0, (1 << k) - 1] + [rng.getrandbits(k) for _ in range(20)]:
                block = match(index, n, w, False)
                assert weight_of(block) == w
                assert dematch(block, n, w, k, False) == (index, False, False)


def test_bypass_passes_bits():
    rng = random.Random(3)
    for _ in range(50):
        value = rng.getrandbits(128)
        assert match(value, 128, 5, True) == value
        assert dematch(value, 128, 5, 128, True) == (value, False, False)


def test_dematch_checks_exhaustive_n16():
    for w in range(1, 9):
        k = k_of(16, w)
        for block in range(1 << 16):
            bits, invalid, out_of_range = dematch(block, 16, w, k, False)
            if weight_of(block) != w:
                assert (bits, invalid, out_of_range) == (0, True, False)
            elif rank(block, 16, w) >= 1 << k:
                assert (bits, invalid, out_of_range) == (0, False, True)
            else:
                assert (bits, invalid, out_of_range) == (rank(block, 16, w), False, False)


def test_match_rejects_wide_index():
    with pytest.raises(ValueError):
        match(1 << k_of(16, 4), 16, 4, False)
