# =============================================================================
# txmodel.py : transmit line model and line decoder from the specification
# =============================================================================
"""Reference model of the Assabet-FEC transmit line format.

Everything here follows the Assabet-FEC Specification (sections 2, 3, 6 and
7): framing, scrambling, staircase encoding by polynomial long division, the
row group interleaver, the extended Hamming code, the Gray mapper and the
fill of slots without a superframe. The
decoder functions take the line apart again for the structural checks.
"""

import numpy as np

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
SYMS = 160
LINE_BITS = 1280
HAM_WORDS = 10
HAM_K = 119
HAM_N = 128
ROW_INFO = 480
ROW_BITS = 510
ROW_PAR = 30
BLK_ROWS = 510
SF_ROWS = 3570
SF_TICKS = 1530
GRP_ROWS = 7
GRP_TICKS = 3
OH_ROWS = 4

MARKER = 0x3B5F9C06A1E472D8
BCH_GEN = 0x50A91113

# channel of each calendar slot, by map code
MAPS = {
    0: (0, 0, 0, 0),
    1: (0, 1, 0, 1),
    2: (0, 1, 0, 2),
    3: (0, 1, 2, 3),
}

LEVEL = {(0, 0): 96, (0, 1): 32, (1, 1): -32, (1, 0): -96}


def map_channels(map_code):
    return sorted(set(MAPS[map_code]))


def first_slot(map_code, ch):
    return MAPS[map_code].index(ch)


# -----------------------------------------------------------------------------
# Inner code
# -----------------------------------------------------------------------------
H_COLS = [v for v in range(1, 256) if bin(v).count("1") >= 2][:HAM_K]
H_INFO = np.array([[(h >> i) & 1 for i in range(8)] for h in H_COLS], dtype=np.int64)


def ham_encode(info):
    """info (..., 119) -> words (..., 128): info, 8 parity, overall parity."""
    info = np.asarray(info, dtype=np.int64)
    par = (info @ H_INFO) & 1
    overall = (info.sum(-1) + par.sum(-1)) & 1
    return np.concatenate([info, par, overall[..., None]], axis=-1).astype(np.uint8)


def ham_check(words):
    """True where the word has zero syndrome and even overall parity."""
    w = np.asarray(words, dtype=np.int64)
    syn = ((w[..., :HAM_K] @ H_INFO) + w[..., HAM_K:HAM_K + 8]) & 1
    return (syn.sum(-1) == 0) & ((w.sum(-1) & 1) == 0)


# -----------------------------------------------------------------------------
# Scrambler
# -----------------------------------------------------------------------------
def _scrambler_table():
    rows = np.arange(SF_ROWS, dtype=np.int64)
    s = (0x55 << 24) | ((rows & 0xFFF) << 12) | 0xA5C
    out = np.zeros((SF_ROWS, ROW_INFO), dtype=np.uint8)
    for k in range(ROW_INFO):
        b = ((s >> 30) ^ (s >> 27)) & 1
        out[:, k] = b
        s = ((s << 1) | b) & 0x7FFFFFFF
    return out


SCRAMBLER = _scrambler_table()

# -----------------------------------------------------------------------------
# Overhead
# -----------------------------------------------------------------------------
OH_COLS = np.array([k for k in range(ROW_INFO) if k % 30 in (0, 1)])
DATA_COLS_OH = np.array([k for k in range(ROW_INFO) if k % 30 not in (0, 1)])
DATA_COLS = np.arange(ROW_INFO)


def descriptor_bits(map_code, ch):
    f = [map_code & 1, (map_code >> 1) & 1, ch & 1, (ch >> 1) & 1]
    f += [1 - x for x in f]
    return [f[d % 8] for d in range(64)]


def row_bytes(sf_row):
    return 56 if sf_row < OH_ROWS else 60


def data_cols(sf_row):
    return DATA_COLS_OH if sf_row < OH_ROWS else DATA_COLS


# -----------------------------------------------------------------------------
# Framer
# -----------------------------------------------------------------------------
def frame_rows(stream, plan, map_code, ch, first_row=0):
    """Information rows (n, 480) after overhead and scrambling.

    plan[n] tells whether row n (counted from the restart) takes client
    bytes or is zero filled. Returns the rows and the bytes consumed.
    """
    desc = descriptor_bits(map_code, ch)
    rows = np.zeros((len(plan), ROW_INFO), dtype=np.uint8)
    pos = 0
    for n, has_data in enumerate(plan):
        r = (first_row + n) % SF_ROWS
        size = row_bytes(r)
        if has_data:
            chunk = np.frombuffer(bytes(stream[pos:pos + size]), dtype=np.uint8)
            assert len(chunk) == size, "stream too short for plan"
            bits = np.unpackbits(chunk, bitorder="little")
            pos += size
        else:
            bits = np.zeros(size * 8, dtype=np.uint8)
        cols = data_cols(r)
        rows[n, cols] = bits ^ SCRAMBLER[r, cols]
        if r < OH_ROWS:
            for m in range(16):
                j = 16 * r + m
                rows[n, 30 * m] = (MARKER >> j) & 1
                rows[n, 30 * m + 1] = desc[j]
    return rows, pos


# -----------------------------------------------------------------------------
# Staircase code
# -----------------------------------------------------------------------------
_G_LOW = BCH_GEN & ((1 << ROW_PAR) - 1)
_REM_MASK = (1 << ROW_PAR) - 1


def poly_rem(bits):
    """Remainder of sum bits[:, i] x^(n-1-i) divided by g(x), shape (k, 30),
    column e holding the coefficient of x^e (shift register division)."""
    bits = np.asarray(bits, dtype=np.uint32)
    reg = np.zeros(bits.shape[0], dtype=np.uint32)
    g = np.uint32(_G_LOW)
    for i in range(bits.shape[1]):
        top = reg >> np.uint32(ROW_PAR - 1)
        reg = ((reg << np.uint32(1)) & np.uint32(_REM_MASK)) | bits[:, i]
        reg ^= top * g
    return ((reg[:, None] >> np.arange(ROW_PAR, dtype=np.uint32)) & 1).astype(np.uint8)


class Staircase:
    """Staircase encoder of one channel chain, from a zero predecessor."""

    def __init__(self):
        self.prev = np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)
        self.cur = []

    def encode(self, info_rows):
        out = np.zeros((len(info_rows), ROW_BITS), dtype=np.uint8)
        done = 0
        while done < len(info_rows):
            base = len(self.cur)
            take = min(BLK_ROWS - base, len(info_rows) - done)
            info = np.asarray(info_rows[done:done + take], dtype=np.uint8)
            cw = np.concatenate([self.prev[:, base:base + take].T, info], axis=1)
            # x^30 m(x) mod g: append 30 zero coefficients before dividing
            rem = poly_rem(np.concatenate([cw, np.zeros((take, ROW_PAR), dtype=np.uint8)], axis=1))
            rows = np.concatenate([info, rem[:, ::-1]], axis=1)
            out[done:done + take] = rows
            self.cur.extend(rows)
            done += take
            if len(self.cur) == BLK_ROWS:
                self.prev = np.array(self.cur, dtype=np.uint8)
                self.cur = []
        return out


def staircase_check(blocks_prev, block):
    """Remainders of the 510 codewords [column of B(j-1) | row of B(j)]."""
    cw = np.concatenate([np.asarray(blocks_prev).T, np.asarray(block)], axis=1)
    return poly_rem(cw)


# -----------------------------------------------------------------------------
# Interleaver
# -----------------------------------------------------------------------------
def _ilv_index():
    r = np.zeros((GRP_TICKS * HAM_WORDS, HAM_K), dtype=np.int64)
    c = np.zeros_like(r)
    for w in range(GRP_TICKS * HAM_WORDS):
        for j in range(HAM_K):
            p = 30 * j + w
            if p < GRP_ROWS * ROW_INFO:
                r[w, j], c[w, j] = p // ROW_INFO, p % ROW_INFO
            else:
                q = p - GRP_ROWS * ROW_INFO
                r[w, j], c[w, j] = q // ROW_PAR, ROW_INFO + q % ROW_PAR
    return r, c


ILV_ROW, ILV_COL = _ilv_index()


def interleave(rows7):
    """Seven rows (7, 510) -> information of three cycles (3, 10, 119)."""
    return np.asarray(rows7)[ILV_ROW, ILV_COL].reshape(GRP_TICKS, HAM_WORDS, HAM_K)


def deinterleave(info3):
    """Information of three cycles (3, 10, 119) -> seven rows (7, 510)."""
    rows = np.zeros((GRP_ROWS, ROW_BITS), dtype=np.uint8)
    rows[ILV_ROW, ILV_COL] = np.asarray(info3).reshape(GRP_TICKS * HAM_WORDS, HAM_K)
    return rows


# -----------------------------------------------------------------------------
# Mapper
# -----------------------------------------------------------------------------
def map_bits(line):
    """Line bits (n, 1280) -> samples (n, 160, 4) int8, axes XI, XQ, YI, YQ."""
    b = np.asarray(line, dtype=np.uint8).reshape(-1, SYMS, 4, 2)
    b0, b1 = b[..., 0], b[..., 1]
    out = np.where(b0 == 0, np.where(b1 == 0, 96, 32), np.where(b1 == 0, -96, -32))
    return out.astype(np.int8)


def demap(samples):
    """Samples (n, 160, 4) -> line bits (n, 1280) and a validity flag per cycle."""
    s = np.asarray(samples, dtype=np.int16)
    valid = np.isin(s, (96, 32, -32, -96)).all(axis=(1, 2))
    b0 = (s < 0).astype(np.uint8)
    b1 = (np.abs(s) == 32).astype(np.uint8)
    return np.stack([b0, b1], axis=-1).reshape(-1, LINE_BITS), valid


# -----------------------------------------------------------------------------
# Fill of the slots of a channel without a superframe
# -----------------------------------------------------------------------------
INFO_BITS = HAM_WORDS * HAM_K
FILL_INIT = (0x55 << 24) | (0xFFF << 12) | 0xA5C


def fill_bits(n):
    """Fill information (n, 1190) of line cycles 0 to n-1 counted from the
    core reset: the scrambler generator from FILL_INIT, 1,190 outputs a
    cycle. With u[0] = s[30] down to u[30] = s[0], output k is u[31 + k] and
    u[m + 31] = u[m] ^ u[m + 3]."""
    total = n * INFO_BITS
    u = np.zeros(total + 31 + 28, dtype=np.uint8)
    for i in range(31):
        u[30 - i] = (FILL_INIT >> i) & 1
    for a in range(0, total, 28):
        u[31 + a:59 + a] = u[a:a + 28] ^ u[a + 3:a + 31]
    return u[31:31 + total].reshape(n, INFO_BITS)


def fill_cycles(n):
    """Samples (n, 160, 4) of fill in line cycles 0 to n-1."""
    words = fill_bits(n).reshape(n, HAM_WORDS, HAM_K)
    return map_bits(ham_encode(words).reshape(n, LINE_BITS))


def sym_from_int(value):
    """5120-bit bus value -> samples (160, 4), symbol s in bits 32s+31:32s."""
    return np.frombuffer(value.to_bytes(SYMS * 4, "little"), dtype=np.int8).reshape(SYMS, 4)


# -----------------------------------------------------------------------------
# Channel model
# -----------------------------------------------------------------------------
class ChannelModel:
    """Line cycles of one channel from a restart."""

    def __init__(self, map_code, ch):
        self.map_code = map_code
        self.ch = ch
        self.stair = Staircase()

    def cycles(self, stream, plan):
        """Samples (3 len(plan) / 7, 160, 4) for whole row groups of the plan."""
        assert len(plan) % GRP_ROWS == 0
        info, used = frame_rows(stream, plan, self.map_code, self.ch)
        rows = self.stair.encode(info)
        groups = rows.reshape(-1, GRP_ROWS, ROW_BITS)
        words = np.concatenate([interleave(g) for g in groups]) if len(groups) else np.zeros((0, HAM_WORDS, HAM_K))
        line = ham_encode(words).reshape(-1, LINE_BITS)
        return map_bits(line), used


# -----------------------------------------------------------------------------
# Line decoder
# -----------------------------------------------------------------------------
def decode_channel(samples):
    """Cycles of one channel from its superframe start -> rows (n, 510).

    Checks symbol levels and every Hamming word on the way.
    """
    bits, valid = demap(samples)
    assert valid.all(), "symbol off the 16QAM grid"
    words = bits.reshape(-1, HAM_WORDS, HAM_N)
    ok = ham_check(words)
    assert ok.all(), f"Hamming word invalid in cycle {int(np.argmin(ok.all(axis=1)))}"
    ngrp = len(words) // GRP_TICKS
    info = words[:ngrp * GRP_TICKS, :, :HAM_K].reshape(ngrp, GRP_TICKS, HAM_WORDS, HAM_K)
    if ngrp == 0:
        return np.zeros((0, ROW_BITS), dtype=np.uint8)
    return np.concatenate([deinterleave(g) for g in info])


def client_bytes(row, sf_row):
    """Client bytes of a superframe row after descrambling."""
    cols = data_cols(sf_row)
    bits = row[cols] ^ SCRAMBLER[sf_row, cols]
    return np.packbits(bits, bitorder="little").tobytes()


def match_plan(rows, stream):
    """Which rows carry the next stream bytes and which are zero filled.

    Returns (plan, bytes consumed). A row that is neither is an error.
    """
    plan = []
    pos = 0
    for n, row in enumerate(rows):
        r = n % SF_ROWS
        data = client_bytes(row, r)
        size = len(data)
        if pos + size <= len(stream) and data == bytes(stream[pos:pos + size]):
            plan.append(True)
            pos += size
        elif data == bytes(size):
            plan.append(False)
        else:
            raise AssertionError(f"row {n} carries neither the next client bytes nor zero fill")
    return plan, pos


def check_overhead(rows, map_code, ch, nrows_sf=SF_ROWS):
    """Marker and descriptor in rows 0 to 3 of every superframe present."""
    desc = descriptor_bits(map_code, ch)
    for base in range(0, len(rows) - OH_ROWS + 1, nrows_sf):
        for j in range(64):
            r, m = divmod(j, 16)
            assert rows[base + r, 30 * m] == (MARKER >> j) & 1, "marker bit"
            assert rows[base + r, 30 * m + 1] == desc[j], "descriptor bit"


def check_marker_symbols(samples, map_code, ch):
    """Marker in symbols 0..7 and descriptor in symbols 16..23, uncoded."""
    bits, _ = demap(samples[None])
    bits = bits[0]
    desc = descriptor_bits(map_code, ch)
    for j in range(64):
        assert bits[j] == (MARKER >> j) & 1, f"marker bit {j} at symbol {j // 8}"
        assert bits[128 + j] == desc[j], f"descriptor bit {j} at symbol {16 + j // 8}"


def check_staircase(rows):
    """Zero remainders for every codeword of every complete block pair,
    the first block against the zero block."""
    nblk = len(rows) // BLK_ROWS
    prev = np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)
    for b in range(nblk):
        blk = rows[b * BLK_ROWS:(b + 1) * BLK_ROWS]
        rem = staircase_check(prev, blk)
        assert not rem.any(), f"nonzero syndrome in block {b}"
        prev = blk
    # rows of an incomplete last block still check against their predecessor
    tail = rows[nblk * BLK_ROWS:]
    if len(tail):
        cw = np.concatenate([prev[:, :len(tail)].T, tail], axis=1)
        assert not poly_rem(cw).any(), "nonzero syndrome in the last block"
    return nblk
