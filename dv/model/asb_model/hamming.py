# =============================================================================
# hamming.py : extended Hamming (128,119) code and SEC-DED
# =============================================================================

import numpy as np

from .bch import byte_table, xor_sum
from .params import HAM_K, HAM_N

HAM_R = 8


def _columns():
    values = [v for v in range(1, 256) if bin(v).count("1") >= 2][:HAM_K]
    cols = np.zeros(HAM_N, dtype=np.int64)
    cols[:HAM_K] = values
    cols[HAM_K:HAM_K + HAM_R] = 1 << np.arange(HAM_R)
    return cols


# h(t) for bits 0..126; bit 127 (overall parity) has no column
COLUMNS = _columns()
COLUMN_BITS = ((COLUMNS[:, None] >> np.arange(HAM_R)[None, :]) & 1).astype(np.int32)

# byte tables of the syndrome and of the overall parity
_SYNDROME_TABLE = byte_table(COLUMNS)
_PARITY_TABLE = byte_table(np.ones(HAM_N, dtype=np.int64))
_UNIT_SHIFT = np.arange(HAM_R)

# syndrome value to the bit it locates, -1 where no column matches
LOCATE = np.full(256, -1, dtype=np.int64)
for _t in range(HAM_N - 1):
    LOCATE[COLUMNS[_t]] = _t


def encode(info):
    """Words (..., 128) from information bits (..., 119)."""
    info = np.asarray(info, dtype=np.uint8)
    syn = xor_sum(info, _SYNDROME_TABLE)
    parity = ((syn[..., None] >> _UNIT_SHIFT) & 1).astype(np.uint8)
    word = np.concatenate([info, parity], axis=-1)
    overall = xor_sum(word, _PARITY_TABLE)[..., None].astype(np.uint8)
    return np.concatenate([word, overall], axis=-1)


def syndrome(words):
    """Hamming syndrome (8-bit value) and overall parity of words (..., 128)."""
    words = np.asarray(words, dtype=np.uint8)
    return xor_sum(words, _SYNDROME_TABLE), xor_sum(words, _PARITY_TABLE)


def secded_position(syn, parity):
    """Bit to invert (-1 for none) and failure flag, per the SEC-DED table."""
    syn = np.asarray(syn, dtype=np.int64)
    parity = np.asarray(parity, dtype=np.int64)
    position = np.where(syn == 0, np.where(parity == 1, HAM_N - 1, -1), LOCATE[syn])
    fail = (syn != 0) & ((parity == 0) | (LOCATE[syn] < 0))
    position = np.where(fail, -1, position)
    return position, fail


def secded(words):
    """SEC-DED decode of words (..., 128): (decoded words, failure flags)."""
    words = np.asarray(words, dtype=np.uint8)
    syn, parity = syndrome(words)
    position, fail = secded_position(syn, parity)
    out = words.copy()
    flat = out.reshape(-1, HAM_N)
    pos = position.reshape(-1)
    sel = pos >= 0
    flat[np.nonzero(sel)[0], pos[sel]] ^= 1
    return out, fail
