# =============================================================================
# transmit.py : framer, staircase encoder and line builder
# =============================================================================

import numpy as np

from . import bch, framing, hamming, line, scrambler
from .params import (BLK_ROWS, CALENDAR, GRP_ROWS, HAM_WORDS, LINE_BITS, ROW_BITS,
                     ROW_INFO, SF_BLOCKS, SF_GROUPS, SF_ROWS, SF_TICKS, SLOTS,
                     first_slot)


def staircase_encode(prev_block, info):
    """Encode a block: info (510, 480) with the previous block (510, 510)."""
    words = np.concatenate([np.asarray(prev_block, dtype=np.uint8).T,
                            np.asarray(info, dtype=np.uint8)], axis=1)
    return np.concatenate([info, bch.encode_parity(words)], axis=1).astype(np.uint8)


def superframe_cycles(rows):
    """Coded superframe rows (3570, 510) to channel cycles of line bits (1530, 1280)."""
    groups = np.asarray(rows, dtype=np.uint8).reshape(SF_GROUPS, GRP_ROWS, ROW_BITS)
    info = line.interleave(groups)                       # (510, 3, 10, 119)
    words = hamming.encode(info)                         # (510, 3, 10, 128)
    return words.reshape(SF_TICKS, LINE_BITS)


class ChannelTx:
    """One channel of the transmit path: framer, scrambler, staircase encoder."""

    def __init__(self, chmap, ch):
        self.chmap = chmap
        self.ch = ch
        self.prev = np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)
        self.fifo = bytearray()
        self.superframes = 0
        self.underruns = 0
        self.client_log = []                             # client bytes of every row built

    def push(self, data):
        self.fifo += bytes(data)

    def build_superframe(self, underrun=None):
        """Frame, scramble and encode one superframe.

        underrun, if given, is a boolean per row that forces a zero row; by
        default a row is zero-filled when the buffer holds too few bytes.
        Returns (rows (3570, 510), cycles (1530, 1280)).
        """
        info = np.zeros((SF_ROWS, ROW_INFO), dtype=np.uint8)
        scr = scrambler.table()
        for r in range(SF_ROWS):
            need = framing.row_client_bytes(r)
            zero = (len(self.fifo) < need) if underrun is None else bool(underrun[r])
            if zero:
                data = bytes(need)
                self.underruns += 1
            else:
                data = bytes(self.fifo[:need])
                del self.fifo[:need]
            self.client_log.append(data)
            blk, brow = divmod(r, BLK_ROWS)
            mask = framing.CLIENT_MASK[blk, brow] if blk == 0 else slice(None)
            info[r, mask] = framing.bytes_to_bits(data) ^ scr[r, mask]
        framing.insert_overhead(info, self.chmap, self.ch)

        rows = np.zeros((SF_ROWS, ROW_BITS), dtype=np.uint8)
        for b in range(SF_BLOCKS):
            sel = slice(b * BLK_ROWS, (b + 1) * BLK_ROWS)
            block = staircase_encode(self.prev, info[sel])
            rows[sel] = block
            self.prev = block
        self.superframes += 1
        return rows, superframe_cycles(rows)


class LineTx:
    """Transmit line of all channels of a map, built cycle by cycle."""

    def __init__(self, chmap, slot0=0):
        self.chmap = chmap
        self.calendar = CALENDAR[chmap]
        self.slot = slot0
        self.channels = {ch: ChannelTx(chmap, ch) for ch in sorted(set(self.calendar))}
        self._pending = {ch: [] for ch in self.channels}
        self._tick = {ch: 0 for ch in self.channels}
        self._started = {ch: False for ch in self.channels}
        self.rows = {ch: [] for ch in self.channels}     # coded superframes per channel

    def _next_cycle(self, ch):
        buf = self._pending[ch]
        if not buf:
            rows, cycles = self.channels[ch].build_superframe()
            self.rows[ch].append(rows)
            buf.extend(cycles)
        return buf.pop(0)

    def cycles(self, n):
        """Next n line cycles: (line bits (n, 1280), meta dict of arrays)."""
        bits = np.zeros((n, LINE_BITS), dtype=np.uint8)
        meta = {"ch": np.zeros(n, dtype=np.int64), "sf_pos": np.full(n, -1, dtype=np.int64),
                "sf": np.full(n, -1, dtype=np.int64), "slot": np.zeros(n, dtype=np.int64)}
        for t in range(n):
            ch = self.calendar[self.slot]
            meta["ch"][t] = ch
            meta["slot"][t] = self.slot
            # a channel of weight 1 or 2 starts its first superframe in its lowest slot
            if not self._started[ch] and self.slot == first_slot(self.chmap, ch):
                self._started[ch] = True
            if self._started[ch]:
                tick = self._tick[ch]
                bits[t] = self._next_cycle(ch)
                meta["sf_pos"][t] = tick % SF_TICKS
                meta["sf"][t] = tick // SF_TICKS
                self._tick[ch] += 1
            self.slot = (self.slot + 1) % SLOTS
        return bits, meta

    def symbols(self, n):
        bits, meta = self.cycles(n)
        return line.map_bits(bits), meta

    def transmitted_block(self, ch, index):
        """Coded block `index` (from the first superframe) of a channel, (510, 510)."""
        sf, blk = divmod(index, SF_BLOCKS)
        return self.rows[ch][sf][blk * BLK_ROWS:(blk + 1) * BLK_ROWS]

    def client_row_log(self, ch):
        return self.channels[ch].client_log


def random_client(rng, nbytes):
    return rng.integers(0, 256, nbytes, dtype=np.uint8).tobytes()


def _check():
    assert HAM_WORDS * 3 * 119 == GRP_ROWS * ROW_BITS
    assert SF_TICKS % (SLOTS // 2) == 0


_check()


SF_CLIENT_BYTES = (SF_ROWS * ROW_INFO - 128) // 8


def feed_random(line_tx, rng, superframes):
    """Queue random client bytes for a number of superframes on every channel."""
    for ch in sorted(line_tx.channels):
        line_tx.channels[ch].push(random_client(rng, superframes * SF_CLIENT_BYTES))
