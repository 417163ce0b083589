# =============================================================================
# line.py : symbol bus, Gray mapping and row-group interleaver
# =============================================================================

import numpy as np

from .params import (GRP_ROWS, GRP_TICKS, HAM_K, HAM_N, HAM_WORDS, LINE_BITS,
                     ROW_BITS, ROW_INFO, ROW_PAR, SYMS)

# Gray labels per axis: (label 0, label 1) -> sample
LEVEL = np.array([[96, 32], [-96, -32]], dtype=np.int64)     # LEVEL[l0, l1]

# Long lines are mapped and demapped in slices of this many cycles, because the
# int64 intermediates of a 300-block line take several GB at once.
CHUNK_CYCLES = 4096

# ---------------------------------------------------------------------------
# Interleaver: info bit j of word w = 10 c + l sits at group position 30 j + w
# ---------------------------------------------------------------------------
_WORDS_PER_GROUP = GRP_TICKS * HAM_WORDS
_p = GRP_TICKS * HAM_WORDS * np.arange(HAM_K)[None, :] + np.arange(_WORDS_PER_GROUP)[:, None]
_info_limit = GRP_ROWS * ROW_INFO
_row = np.where(_p < _info_limit, _p // ROW_INFO, (_p - _info_limit) // ROW_PAR)
_col = np.where(_p < _info_limit, _p % ROW_INFO, ROW_INFO + (_p - _info_limit) % ROW_PAR)
# flat index into a group of 7 rows x 510 bits, for [word w, info bit j]
GROUP_INDEX = (_row * ROW_BITS + _col).astype(np.int64)
assert np.unique(GROUP_INDEX).size == GRP_ROWS * ROW_BITS


def interleave(groups):
    """Row groups (n, 7, 510) to word information bits (n, 3, 10, 119)."""
    groups = np.asarray(groups)
    n = groups.shape[0]
    flat = groups.reshape(n, GRP_ROWS * ROW_BITS)
    return flat[:, GROUP_INDEX].reshape(n, GRP_TICKS, HAM_WORDS, HAM_K)


def deinterleave(info):
    """Word information bits (n, 3, 10, 119) to row groups (n, 7, 510)."""
    info = np.asarray(info)
    n = info.shape[0]
    flat = np.zeros((n, GRP_ROWS * ROW_BITS), dtype=info.dtype)
    flat[:, GROUP_INDEX] = info.reshape(n, _WORDS_PER_GROUP, HAM_K)
    return flat.reshape(n, GRP_ROWS, ROW_BITS)


# ---------------------------------------------------------------------------
# Symbols: line bit b is field b % 8 of symbol b / 8; fields XI0 XI1 XQ0 XQ1
# YI0 YI1 YQ0 YQ1; samples are held as (..., 160, 4) in the order XI XQ YI YQ
# ---------------------------------------------------------------------------
def map_bits(bits):
    """Line bits (..., 1280) to samples (..., 160, 4) int8."""
    bits = np.asarray(bits)
    if bits.ndim == 2 and bits.shape[0] > CHUNK_CYCLES:
        out = np.empty((bits.shape[0], SYMS, 4), dtype=np.int8)
        for a in range(0, bits.shape[0], CHUNK_CYCLES):
            out[a:a + CHUNK_CYCLES] = map_bits(bits[a:a + CHUNK_CYCLES])
        return out
    b = bits.astype(np.int64).reshape(bits.shape[:-1] + (SYMS, 4, 2))
    return LEVEL[b[..., 0], b[..., 1]].astype(np.int8)


def hard_bits(samples):
    """Nearest-level labels of samples (..., 160, 4), as line bits (..., 1280)."""
    v = np.asarray(samples, dtype=np.int64)
    l0 = (v < 0).astype(np.uint8)
    l1 = (np.abs(v) < 64).astype(np.uint8)
    return np.stack([l0, l1], axis=-1).reshape(v.shape[:-2] + (LINE_BITS,))


def pack_cycles(samples):
    """Samples (n, 160, 4) to the integers driven on a 5120-bit symbol bus."""
    raw = np.ascontiguousarray(np.asarray(samples, dtype=np.int8)).view(np.uint8)
    raw = raw.reshape(raw.shape[0], -1)
    return [int.from_bytes(row.tobytes(), "little") for row in raw]


def unpack_cycle(value):
    """A 5120-bit symbol bus value to samples (160, 4) int8."""
    raw = int(value).to_bytes(SYMS * 4, "little")
    return np.frombuffer(raw, dtype=np.int8).reshape(SYMS, 4).copy()


def words_to_line(words):
    """Hamming words (..., 10, 128) to line bits (..., 1280)."""
    words = np.asarray(words)
    return words.reshape(words.shape[:-2] + (HAM_WORDS * HAM_N,))


def line_to_words(line):
    line = np.asarray(line)
    return line.reshape(line.shape[:-1] + (HAM_WORDS, HAM_N))
