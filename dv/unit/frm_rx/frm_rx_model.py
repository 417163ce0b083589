# =============================================================================
# frm_rx_model.py : reference model of the frame aligner and its line stream
# =============================================================================

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

# -----------------------------------------------------------------------------
# Line and frame constants
# -----------------------------------------------------------------------------
SYMS = 160
BITS_PER_SYM = 8
LINE_BITS = SYMS * BITS_PER_SYM
SF_TICKS = 1530
MARKER = 0x3B5F9C06A1E472D8
OH_SYMS = 24
NEXT_BITS = (OH_SYMS - 1) * BITS_PER_SYM
LATENCY = 6                        # input cycle to the output of the aligned cycle it completes
STATE_STAGE = 3                    # clocks from an input to the lock-stage edge

MARKER_BITS = np.array([(MARKER >> j) & 1 for j in range(64)], dtype=np.uint8)

MAP_1X400, MAP_2X200, MAP_1X200_2X100, MAP_4X100 = range(4)
MAP_NAMES = {0: "1x400G", 1: "2x200G", 2: "1x200G+2x100G", 3: "4x100G"}
SLOT_OWNER = {
    MAP_1X400: (0, 0, 0, 0),
    MAP_2X200: (0, 1, 0, 1),
    MAP_1X200_2X100: (0, 1, 0, 2),
    MAP_4X100: (0, 1, 2, 3),
}

HUNT, PRESYNC, LOCKED = 0, 1, 2


def weight(map_: int, ch: int) -> int:
    return SLOT_OWNER[map_].count(ch)


def first_slot(map_: int, ch: int) -> int:
    return SLOT_OWNER[map_].index(ch)


def channels(map_: int) -> list[int]:
    return sorted(set(SLOT_OWNER[map_]))


def sf_period(map_: int, ch: int) -> int:
    """Line cycles between two superframe starts of a channel."""
    return SF_TICKS * 4 // weight(map_, ch)


# -----------------------------------------------------------------------------
# Stimulus: seeded aligned cycles with overlays, delayed by a symbol offset.
# The testbench builds the same stream in hardware.
# -----------------------------------------------------------------------------
_K_CYCLE = np.uint64(0x9E3779B97F4A7C15)
_K_SYM = np.uint64(0xD1B54A32D192ED03)
_M1 = np.uint64(0xBF58476D1CE4E5B9)
_M2 = np.uint64(0x94D049BB133111EB)
_SYM_IDX = np.arange(SYMS, dtype=np.uint64)
_SHIFT5 = np.arange(0, 40, 5, dtype=np.uint64)
_SYM_SALT = _SYM_IDX << np.uint64(40)
_SYM_KEY = _SYM_IDX * _K_SYM
_POW5 = np.array([1 << (5 * k) for k in range(8)], dtype=np.int64)


def mix64(z: np.ndarray) -> np.ndarray:
    z = (z ^ (z >> np.uint64(30))) * _M1
    z = (z ^ (z >> np.uint64(27))) * _M2
    return z ^ (z >> np.uint64(31))


@dataclass
class Overlay:
    pos: int                       # first aligned symbol
    bits: np.ndarray               # 192 hard decisions, bit 8 s + k at symbol pos + s


def gen_aligned_block(seed: int, first: int, count: int,
                      overlays: dict[int, list[Overlay]]) -> np.ndarray:
    """LLRs of aligned cycles first to first + count - 1: [count, 160, 8]."""
    cycles = (np.arange(first, first + count, dtype=np.uint64) & np.uint64(0xFFFFFFFF))
    base = np.uint64(seed) + cycles * _K_CYCLE
    h = mix64(base[:, None] + _SYM_KEY[None, :])
    raw = ((h[:, :, None] >> _SHIFT5) & np.uint64(31)).astype(np.int16)
    llr = np.where(raw == 16, 0, np.where(raw > 16, raw - 32, raw))
    for n, ovls in overlays.items():
        i = n - first
        for ovl in ovls:
            m = min(OH_SYMS, SYMS - ovl.pos)
            mag = raw[i, ovl.pos:ovl.pos + m] & 15
            mag = np.where(mag == 0, 1, mag)
            hard = ovl.bits[:m * BITS_PER_SYM].reshape(m, BITS_PER_SYM)
            llr[i, ovl.pos:ovl.pos + m] = np.where(hard != 0, -mag, mag)
    return llr


def line_cycle(prev_aligned: np.ndarray, cur_aligned: np.ndarray, offset: int) -> np.ndarray:
    """Line cycle carrying aligned symbols from `offset` on: [160, 8]."""
    if offset == 0:
        return cur_aligned
    return np.concatenate([prev_aligned[SYMS - offset:], cur_aligned[:SYMS - offset]])


def digest_rotated(pairs: np.ndarray, rots: np.ndarray) -> np.ndarray:
    """Digests of many output cycles: pairs [n, 320, 8], rotations [n]."""
    idx = rots[:, None] + np.arange(SYMS)[None, :]
    out = np.take_along_axis(pairs, idx[:, :, None], axis=1)
    sym = ((out.astype(np.int64) & 31) @ _POW5).astype(np.uint64)
    return np.bitwise_xor.reduce(mix64(sym | _SYM_SALT[None, :]), axis=1)


def hard_int(line: np.ndarray) -> int:
    """Hard decisions of a line cycle as an integer, line bit b at bit b."""
    return int.from_bytes(np.packbits(line.reshape(-1) < 0, bitorder="little").tobytes(), "little")


def llr_to_int(llr: np.ndarray) -> int:
    """LLR bus packed as on the port: LLR b in bits 5 b + 4 to 5 b."""
    flat = (llr.reshape(-1).astype(np.int64) & 31).astype(np.uint64)
    value = 0
    words = (flat.reshape(-1, 8) << _SHIFT5[None, :]).sum(axis=1, dtype=np.uint64)
    for s in range(SYMS - 1, -1, -1):
        value = (value << 40) | int(words[s])
    return value


def overhead_bits(rng: np.random.Generator, map_: int, ch: int,
                  marker_flips: int = 0, desc_flips: list[int] | None = None) -> np.ndarray:
    """Aligned symbols 0 to 23 of a superframe start: marker, filler, descriptor."""
    bits = np.zeros(192, dtype=np.uint8)
    bits[:64] = MARKER_BITS
    if marker_flips:
        bits[rng.choice(64, size=marker_flips, replace=False)] ^= 1
    bits[64:128] = rng.integers(0, 2, size=64, dtype=np.uint8)
    fields = [map_ & 1, (map_ >> 1) & 1, ch & 1, (ch >> 1) & 1]
    for d in range(64):
        f = d % 8
        bits[128 + d] = fields[f] if f < 4 else 1 - fields[f - 4]
    for d in desc_flips or []:
        bits[128 + d] ^= 1
    return bits


# -----------------------------------------------------------------------------
# Aligner model
# -----------------------------------------------------------------------------
@dataclass
class Expect:
    valid: bool
    locked: int
    live: int = 0
    ch: int = 0
    slot: int = 0
    sf_pos: int = 0
    epoch: int = 0
    lof: int = 0
    lock: int = 0
    rot: int = 0
    prev: np.ndarray | None = field(default=None, repr=False)     # the two line cycles of this output
    cur: np.ndarray | None = field(default=None, repr=False)

    def llr(self) -> np.ndarray:
        return np.concatenate([self.prev, self.cur])[self.rot:self.rot + SYMS]


@dataclass
class _Pending:
    prev: np.ndarray
    cur: np.ndarray
    window: int                                # hard decisions, previous cycle then current


_M64 = (1 << 64) - 1
_LANE = 0x0101010101010101


@dataclass
class FrmRxModel:
    num_ch: int
    map_: int
    thr: int
    lock_cnt: int
    unlock_cnt: int
    state: list = field(default_factory=list)
    count: list = field(default_factory=list)
    mk_pos: list = field(default_factory=list)
    sf_pos: list = field(default_factory=list)
    epoch: list = field(default_factory=list)

    def __post_init__(self) -> None:
        if self.num_ch == 1:
            self.map_ = MAP_1X400
        n = self.num_ch
        self.state = [HUNT] * n
        self.count = [0] * n
        self.mk_pos = [0] * n
        self.sf_pos = [0] * n
        self.epoch = [0] * n
        self.rot = 0
        self.slot = 0
        self.prev_line = np.zeros((SYMS, BITS_PER_SYM), dtype=np.int16)
        self.prev_hard = 0
        self.pending: dict[int, _Pending] = {}
        self.rst_hist: dict[int, int] = {}
        self.expected: dict[int, Expect] = {}
        self.clock_no = 0
        self._present = [weight(self.map_, c) > 0 and c < self.num_ch for c in range(4)]

    # counts of 0 act as 1
    @property
    def lock_eff(self) -> int:
        return max(1, self.lock_cnt)

    @property
    def unlock_eff(self) -> int:
        return max(1, self.unlock_cnt)

    # -------------------------------------------------------------------------
    # Candidate at one offset: marker within SYNC.THR, and a descriptor whose
    # four fields each win 9 or more of their 16 votes and name the configured
    # map and one of its channels. Returns the named channel or None.
    # -------------------------------------------------------------------------
    def _candidate(self, window: int, offset: int) -> int | None:
        bits = window >> (offset * BITS_PER_SYM)
        if ((bits & _M64) ^ MARKER).bit_count() > self.thr:
            return None
        desc = (bits >> 128) & _M64
        value = 0
        for f in range(4):
            # field f is direct in bit 8m+f and inverted in bit 8m+f+4
            votes = (desc & (_LANE << f)).bit_count() + 8 - (desc & (_LANE << (f + 4))).bit_count()
            if votes == 8:
                return None
            value |= int(votes >= 9) << f
        desc_map, desc_ch = value & 3, value >> 2
        if desc_map != self.map_ or not self._present[desc_ch]:
            return None
        return desc_ch

    # -------------------------------------------------------------------------
    # One clock: inputs of this clock, then the lock-stage edge
    # -------------------------------------------------------------------------
    def clock(self, valid: bool, line: np.ndarray | None, rx_rst: int, hard: int | None = None) -> None:
        u = self.clock_no
        self.rst_hist[u] = rx_rst
        if valid:
            assert line is not None
            cur_hard = hard_int(line) if hard is None else hard
            window = self.prev_hard | ((cur_hard & ((1 << NEXT_BITS) - 1)) << LINE_BITS)
            self.pending[u] = _Pending(self.prev_line, line, window)
            self.prev_line = line
            self.prev_hard = cur_hard
        item = self.pending.pop(u - STATE_STAGE, None)
        # the lock stage sees the receive soft reset through one register
        rst_q = self.rst_hist.get(u - 1, 0)
        rst_d = self.rst_hist.get(u - 2, 0)
        self.rst_hist.pop(u - 3, None)
        self.expected[u + LATENCY - STATE_STAGE] = self._edge(item, rst_q, rst_d)
        self.clock_no += 1

    def _edge(self, item: _Pending | None, rst_q: int, rst_d: int) -> Expect:
        n = self.num_ch
        in_rst = [(rst_q >> c) & 1 == 1 for c in range(n)]

        # a channel in receive soft reset is in HUNT
        for c in range(n):
            if in_rst[c]:
                self.state[c] = HUNT
                self.count[c] = 0
                if not (rst_d >> c) & 1:
                    self.epoch[c] = (self.epoch[c] + 1) % 16

        if item is None:
            return Expect(valid=False, locked=self._locked())

        # search every offset while all channels hunt, lowest offset first;
        # a candidate of a channel in receive soft reset is passed over
        hold = any(s != HUNT for s in self.state)
        take = False
        if not hold:
            for off in range(SYMS):
                ch = self._candidate(item.window, off)
                if ch is not None and not in_rst[ch]:
                    take = True
                    break

        if take:
            rot = off
            slot = first_slot(self.map_, ch)
        else:
            rot = self.rot
            slot = self.slot
        owner = SLOT_OWNER[self.map_][slot]

        # held rotation: symbol 0 of the channel's own cycle, in its first slot
        held_ok = False
        if hold:
            held_ok = self._candidate(item.window, rot) == owner and (
                self.map_ == MAP_1X400 or slot == first_slot(self.map_, owner))
        match = (take or (hold and held_ok)) and not in_rst[owner]

        # lock machine of the owner
        c = owner
        pos = self.sf_pos[c]
        mk = self.mk_pos[c]
        restart = False
        lof = False
        if self.state[c] == HUNT:
            if match:
                mk = 0
                if self.lock_eff == 1:
                    restart = True
                else:
                    self.state[c] = PRESYNC
                    self.count[c] = 1
        elif self.state[c] == PRESYNC:
            if mk == 0:
                if not match:
                    self.state[c] = HUNT
                    self.count[c] = 0
                elif self.count[c] + 1 >= self.lock_eff:
                    restart = True
                else:
                    self.count[c] += 1
        else:
            if mk == 0:
                if match:
                    self.count[c] = 0
                elif self.count[c] + 1 >= self.unlock_eff:
                    self.state[c] = HUNT
                    self.count[c] = 0
                    self.epoch[c] = (self.epoch[c] + 1) % 16
                    lof = True
                else:
                    self.count[c] += 1
        if restart:
            self.state[c] = LOCKED
            self.count[c] = 0
            self.epoch[c] = (self.epoch[c] + 1) % 16
            pos = 0
        self.sf_pos[c] = (pos + 1) % SF_TICKS
        self.mk_pos[c] = (mk + 1) % SF_TICKS

        self.rot = rot
        self.slot = (slot + 1) % 4

        return Expect(
            valid=True,
            locked=self._locked(),
            live=int(self.state[c] == LOCKED),
            ch=c,
            slot=slot,
            sf_pos=pos,
            epoch=self.epoch[c],
            lof=int(lof) << c,
            lock=int(restart) << c,
            rot=rot,
            prev=item.prev,
            cur=item.cur,
        )

    def _locked(self) -> int:
        return sum(1 << c for c in range(self.num_ch) if self.state[c] == LOCKED)
