# =============================================================================
# framing.py : superframe overhead, client bit placement and packets
# =============================================================================

import numpy as np

from . import scrambler
from .params import (BEAT_BYTES, BLK_ROWS, CALENDAR, FRAME_MARKER, OH_ROWS,
                     ROW_INFO, SF_BLOCKS)

MARKER_BITS = np.array([(FRAME_MARKER >> j) & 1 for j in range(64)], dtype=np.uint8)

# overhead bit j of word 0 (marker) and word 1 (descriptor): row j / 16,
# column 30 (j % 16) + word
_J = np.arange(64)
OH_ROW = _J // 16
OH_COL_MARKER = 30 * (_J % 16)
OH_COL_DESC = OH_COL_MARKER + 1

# client positions of each block of a superframe, (510, 480) bool
CLIENT_MASK = np.ones((SF_BLOCKS, BLK_ROWS, ROW_INFO), dtype=bool)
CLIENT_MASK[0, OH_ROW, OH_COL_MARKER] = False
CLIENT_MASK[0, OH_ROW, OH_COL_DESC] = False
CLIENT_MASK.setflags(write=False)
assert CLIENT_MASK[0, :OH_ROWS].sum() == OH_ROWS * ROW_INFO - 128


def row_client_bytes(sf_row):
    """Client bytes carried by superframe row sf_row (60, or 56 in an overhead row)."""
    return 56 if sf_row < OH_ROWS else 60


def descriptor_bits(chmap, ch):
    fields = [chmap & 1, (chmap >> 1) & 1, ch & 1, (ch >> 1) & 1]
    fields += [1 - f for f in fields]
    return np.array([fields[d % 8] for d in range(64)], dtype=np.uint8)


def descriptor_decode(bits):
    """Votes of the 16 copies of each descriptor field.

    Returns (valid, map, channel). A tie makes the descriptor invalid.
    """
    bits = np.asarray(bits, dtype=np.int64)
    values = []
    for f in range(4):
        ones = int(bits[f::8].sum()) + int((1 - bits[f + 4::8]).sum())
        if ones >= 9:
            values.append(1)
        elif ones <= 7:
            values.append(0)
        else:
            return False, None, None
    return True, values[0] | (values[1] << 1), values[2] | (values[3] << 1)


def descriptor_matches(bits, chmap):
    """Valid descriptor naming the configured map and a channel of it."""
    valid, dmap, dch = descriptor_decode(bits)
    if not valid or dmap != chmap or dch not in CALENDAR[chmap]:
        return None
    return dch


def insert_overhead(info_rows, chmap, ch):
    """Write marker and descriptor into rows 0..3 of block 0 (in place)."""
    info_rows[OH_ROW, OH_COL_MARKER] = MARKER_BITS
    info_rows[OH_ROW, OH_COL_DESC] = descriptor_bits(chmap, ch)


def bytes_to_bits(data):
    return np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")


def bits_to_bytes(bits):
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


def block_packet(block_bits, blk):
    """Client bytes of a read-out block (510, 510) at block index blk of its superframe."""
    info = np.asarray(block_bits, dtype=np.uint8)[:, :ROW_INFO]
    rows = slice(blk * BLK_ROWS, (blk + 1) * BLK_ROWS)
    clear = info ^ scrambler.table()[rows]
    return bits_to_bytes(clear[CLIENT_MASK[blk]])


def packet_beats(packet):
    """Split a packet into beats: list of (bytes, keep) with keep a byte count."""
    beats = []
    for start in range(0, len(packet), BEAT_BYTES):
        chunk = packet[start:start + BEAT_BYTES]
        beats.append((chunk, len(chunk)))
    return beats
