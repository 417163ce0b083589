# =============================================================================
# scrambler.py : per-row scrambler sequences
# =============================================================================

import functools

import numpy as np

from .params import ROW_INFO, SCR_INIT_HI, SCR_INIT_LO, SF_ROWS


def row_state(row):
    return (SCR_INIT_HI << 24) | ((row & 0xFFF) << 12) | SCR_INIT_LO


@functools.lru_cache(maxsize=1)
def table():
    """Scrambler bits (3570, 480) of every superframe row."""
    state = np.array([row_state(r) for r in range(SF_ROWS)], dtype=np.int64)
    out = np.zeros((SF_ROWS, ROW_INFO), dtype=np.uint8)
    for k in range(ROW_INFO):
        bit = ((state >> 30) ^ (state >> 27)) & 1
        out[:, k] = bit
        state = ((state << 1) & 0x7FFFFFFF) | bit
    out.setflags(write=False)
    return out


def sequence(row):
    """Reference bit-serial generator for one row, for self-tests."""
    s = row_state(row)
    bits = []
    for _ in range(ROW_INFO):
        bit = ((s >> 30) ^ (s >> 27)) & 1
        bits.append(bit)
        s = ((s << 1) & 0x7FFFFFFF) | bit
    return np.array(bits, dtype=np.uint8)
