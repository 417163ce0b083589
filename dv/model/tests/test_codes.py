# =============================================================================
# test_codes.py : component codes against the specification and galois
# =============================================================================

import pathlib
import re

import numpy as np

from asb_model import bch, gf, hamming, params, scrambler

REPO = pathlib.Path(__file__).resolve().parents[3]


# constants
def test_package_constants_match():
    text = (REPO / "rtl" / "asb_pkg.sv").read_text()

    def value(name):
        m = re.search(rf"localparam\s+[^=]*\b{name}\s*=\s*([^;]+);", text)
        assert m, name
        v = m.group(1).strip().replace("_", "")
        m2 = re.match(r"\d*'h([0-9A-Fa-f]+)", v)
        return int(m2.group(1), 16) if m2 else v

    assert value("BCH_GEN") == params.BCH_GEN
    assert value("GF_POLY") == params.GF_POLY
    assert value("FRAME_MARKER") == params.FRAME_MARKER
    assert value("SCR_INIT_HI") == params.SCR_INIT_HI
    assert value("SCR_INIT_LO") == params.SCR_INIT_LO


# GF(2^10)
def test_field_tables():
    a = np.arange(1, 1024)
    assert np.all(gf.mul(a, gf.inv(a)) == 1)
    assert gf.EXP[3] == 8 and gf.EXP[10] == 0b1001


def test_generator_is_product_of_minimal_polynomials():
    assert bch.generator() == 0x50A91113


def test_field_polynomial_is_primitive(galois_bch):
    galois, _ = galois_bch
    degrees = [d for d in range(11) if (0x409 >> d) & 1]
    assert galois.Poly.Degrees(degrees).is_primitive()


def test_generator_matches_galois(galois_bch):
    _, code = galois_bch
    assert int(code.generator_poly) == 0x50A91113 == params.BCH_GEN
    assert code.d >= 7


# BCH
def word_with_syndrome(syn):
    """A 1020-bit word with the given packed syndrome, built on the parity bits."""
    basis = np.array([int(v) for v in bch.POS_SYN[bch.BCH_K:]], dtype=np.int64)
    rows = [(int(v), 1 << t) for t, v in enumerate(basis)]
    # Gaussian elimination over GF(2) of the 30 parity syndromes
    pivots = {}
    for value, combo in rows:
        for bit in sorted(pivots, reverse=True):
            if (value >> bit) & 1:
                value ^= pivots[bit][0]
                combo ^= pivots[bit][1]
        if value:
            pivots[value.bit_length() - 1] = (value, combo)
    assert len(pivots) == 30
    target, combo = int(syn), 0
    for bit in sorted(pivots, reverse=True):
        if (target >> bit) & 1:
            target ^= pivots[bit][0]
            combo ^= pivots[bit][1]
    assert target == 0
    word = np.zeros(params.BCH_N, dtype=np.uint8)
    word[bch.BCH_K:] = (combo >> np.arange(30)) & 1
    assert bch.syndrome(word[None])[0] == syn
    return word


def test_encode_matches_galois(galois_bch):
    galois, code = galois_bch
    rng = np.random.default_rng(1)
    info = rng.integers(0, 2, (8, 990)).astype(np.uint8)
    ours = bch.encode(info)
    theirs = np.array(code.encode(galois.GF2(info)))
    assert np.array_equal(ours, theirs)
    assert np.all(bch.syndrome(ours) == 0)


def test_position_syndromes():
    for i in (0, 509, 510, 1019):
        e = 1019 - i
        assert bch.POS_SYN[i] & 0x3FF == gf.EXP[e % 1023]
        assert (bch.POS_SYN[i] >> 10) & 0x3FF == gf.EXP[(3 * e) % 1023]
        assert (bch.POS_SYN[i] >> 20) & 0x3FF == gf.EXP[(5 * e) % 1023]


def test_decode_zero_to_three_errors_against_galois(galois_bch):
    galois, code = galois_bch
    rng = np.random.default_rng(2)
    n = 64
    info = rng.integers(0, 2, (n, 990)).astype(np.uint8)
    cw = bch.encode(info)
    rx = cw.copy()
    counts = np.arange(n) % 4
    errors = []
    for r in range(n):
        # the ends of the code and of both halves are hit on purpose
        pool = [0, 509, 510, 1019] if r % 8 == 7 else range(1020)
        where = np.sort(rng.choice(pool, counts[r], replace=False))
        rx[r, where] ^= 1
        errors.append(where)
    status, positions = bch.decode(bch.syndrome(rx))
    assert np.all((status == 0) == (counts == 0))
    assert np.all(status[counts > 0] == 1)
    for r in range(n):
        assert positions[r][positions[r] >= 0].tolist() == errors[r].tolist()
    theirs, nerr = code.decode(galois.GF2(rx), output="codeword", return_errors=True)
    theirs = np.array(theirs)
    assert np.array_equal(np.array(nerr), counts)
    assert np.array_equal(theirs, cw)
    for r in range(n):
        assert np.flatnonzero(theirs[r] != rx[r]).tolist() == errors[r].tolist()


def test_decode_beyond_t_agrees_with_galois(galois_bch):
    # four to seven errors: both decoders fail or both find the same word
    galois, code = galois_bch
    rng = np.random.default_rng(3)
    n = 120
    info = rng.integers(0, 2, (n, 990)).astype(np.uint8)
    cw = bch.encode(info)
    rx = cw.copy()
    for r in range(n):
        rx[r, rng.choice(1020, 4 + r % 4, replace=False)] ^= 1
    status, positions = bch.decode(bch.syndrome(rx))
    dec, nerr = code.decode(galois.GF2(rx), output="codeword", return_errors=True)
    dec = np.array(dec)
    nerr = np.array(nerr)
    for r in range(n):
        if status[r] == 1:
            fixed = rx[r].copy()
            fixed[positions[r][positions[r] >= 0]] ^= 1
            assert nerr[r] >= 1 and np.array_equal(fixed, dec[r])
            assert np.all(bch.syndrome(fixed[None]) == 0)
        else:
            assert status[r] == -1 and nerr[r] == -1
    assert np.any(status == 1) and np.any(status == -1)


def test_shortened_positions_rejected_like_galois(galois_bch):
    # three errors of a full-length word, one at exponent 1020 to 1022,
    # which the shortened code does not have
    galois, code = galois_bch
    rng = np.random.default_rng(4)
    words = []
    for e in (1020, 1021, 1022):
        for extra in (0, 1, 2):
            syn = (int(gf.EXP[(5 * e) % 1023]) << 20) | (int(gf.EXP[(3 * e) % 1023]) << 10) \
                | int(gf.EXP[e % 1023])
            for i in rng.choice(1020, extra, replace=False):
                syn ^= int(bch.POS_SYN[i])
            words.append(word_with_syndrome(syn))
    rx = np.array(words)
    status, _ = bch.decode(bch.syndrome(rx))
    _, nerr = code.decode(galois.GF2(rx), return_errors=True)
    assert np.all(status == -1)
    assert np.all(np.array(nerr) == -1)


def test_inconsistent_single_error_rejected_like_galois(galois_bch):
    # S3 = S1^3 with S5 != S1^5 is no word within distance 3
    galois, code = galois_bch
    syns = []
    for s1 in (5, 77, 1000):
        s3 = int(gf.power(s1, 3))
        s5 = int(gf.power(s1, 5)) ^ (1 << (s1 % 10))
        syns.append((s5 << 20) | (s3 << 10) | s1)
    # S1 = 0: three errors whose locators sum to zero, or no word
    syns.append((0x155 << 20) | (0x2AA << 10))
    syns.append(0x3C5 << 20)
    status, positions = bch.decode(np.array(syns))
    words = np.array([word_with_syndrome(s) for s in syns])
    theirs, nerr = code.decode(galois.GF2(words), output="codeword", return_errors=True)
    theirs = np.array(theirs)
    nerr = np.array(nerr)
    assert np.all(status[:3] == -1)
    assert np.all(nerr[:3] == -1)
    for r in range(3, len(syns)):
        assert (status[r] == 1) == (nerr[r] >= 0)
        if status[r] == 1:
            fixed = words[r].copy()
            fixed[positions[r][positions[r] >= 0]] ^= 1
            assert np.array_equal(fixed, theirs[r])


def test_decode_random_syndromes_against_search():
    # an independent search over every error set of weight three or less
    rng = np.random.default_rng(5)
    syns = rng.integers(1, 1 << 30, 12)
    e = rng.choice(1020, 3, replace=False)
    syns = np.append(syns, int(bch.POS_SYN[e[0]] ^ bch.POS_SYN[e[1]] ^ bch.POS_SYN[e[2]]))
    status, positions = bch.decode(syns)
    for syn, st, pos in zip(syns, status, positions):
        want_status, want_pos = bch.decode_exhaustive(int(syn))
        assert st == want_status
        assert tuple(pos[pos >= 0].tolist()) == want_pos


# Hamming
def test_hamming_columns():
    assert list(hamming.COLUMNS[:12]) == [3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17]
    assert hamming.COLUMNS[118] == 126
    assert list(hamming.COLUMNS[119:127]) == [1 << i for i in range(8)]
    assert len(set(hamming.COLUMNS[:127].tolist())) == 127


def test_hamming_secded():
    rng = np.random.default_rng(4)
    info = rng.integers(0, 2, (1000, 119)).astype(np.uint8)
    words = hamming.encode(info)
    syn, par = hamming.syndrome(words)
    assert np.all(syn == 0) and np.all(par == 0)
    one = words.copy()
    pos = rng.integers(0, 128, 1000)
    one[np.arange(1000), pos] ^= 1
    dec, fail = hamming.secded(one)
    assert not fail.any() and np.array_equal(dec, words)
    two = one.copy()
    pos2 = (pos + 1 + rng.integers(0, 127, 1000)) % 128
    two[np.arange(1000), pos2] ^= 1
    _, fail = hamming.secded(two)
    assert fail.all()


def test_hamming_table_rows():
    # zero syndrome with odd parity inverts bit 127; a non-column odd syndrome fails
    w = np.zeros((1, 128), dtype=np.uint8)
    w[0, 127] = 1
    dec, fail = hamming.secded(w)
    assert not fail[0] and not dec.any()
    pos, fail = hamming.secded_position(np.array([0xFF]), np.array([1]))
    assert fail[0] and pos[0] == -1
    pos, fail = hamming.secded_position(np.array([3]), np.array([0]))
    assert fail[0]


# scrambler
def test_scrambler_table_matches_serial():
    table = scrambler.table()
    for r in (0, 1, 509, 3569):
        assert np.array_equal(table[r], scrambler.sequence(r))
    assert scrambler.row_state(0x123) == (0x55 << 24) | (0x123 << 12) | 0xA5C
