# =============================================================================
# chain.py : receive chain from symbols to expected client packets
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import framing, line, receive
from .params import (BEAT_BYTES, BLK_ROWS, CALENDAR, GRP_ROWS, GRP_TICKS, HAM_K,
                     HAM_WORDS, LINE_BITS, OH_BITS, OH_ROWS, PACKET_BITS, PASSES, ROW_BITS,
                     ROW_INFO, SCALE_RESET, SF_BLOCKS, SF_TICKS, SLOTS, SYMS, SYNC_LOCK_RESET,
                     SYNC_THR_RESET, SYNC_UNLOCK_RESET, first_slot)
from .staircase import StaircaseDecoder

_POPCOUNT = np.array([bin(v).count("1") for v in range(256)], dtype=np.int64)
_MARKER_BYTES = np.packbits(framing.MARKER_BITS, bitorder="little").astype(np.int64)


@dataclass
class RxConfig:
    chmap: int = 0
    scale_x: int = SCALE_RESET
    scale_y: int = SCALE_RESET
    sync_thr: int = SYNC_THR_RESET
    sync_lock: int = SYNC_LOCK_RESET
    sync_unlock: int = SYNC_UNLOCK_RESET
    chase: bool = True
    passes: int = PASSES
    unlimited: bool = False

    @property
    def lock_count(self):
        return max(1, self.sync_lock)

    @property
    def unlock_count(self):
        return max(1, self.sync_unlock)


@dataclass
class ExpectedPacket:
    ch: int
    data: bytes
    tuser: bool
    segment: int                 # lock segment of the channel, from 0
    index: int                   # block index from the restart
    sf: int                      # superframe, counted from the first marker found
    blk: int                     # block index in the superframe
    optional: bool = False       # may be absent or cut (end of a segment)
    errors: int = -1             # residual bit errors against a known transmit block
    toggles: int = 0             # bits the outer decoder changed in the block


@dataclass
class LockEvent:
    tick: int                    # own tick of the channel from alignment
    kind: str                    # "presync", "lock", "lof", "hunt"


@dataclass
class ChannelResult:
    ch: int
    packets: list = field(default_factory=list)
    events: list = field(default_factory=list)
    segments: list = field(default_factory=list)     # (restart tick, end tick or None)
    stats: dict = field(default_factory=dict)
    # every block read out, delivered or not: (segment, index, CORR bits per row)
    readouts: list = field(default_factory=list)


# ---------------------------------------------------------------------------
# Row emission schedule of one superframe (only for timing estimates)
# ---------------------------------------------------------------------------
def emission_schedule():
    """Rows emitted at each tick sf_pos, for a steady chain (list of lists).

    Rows of the last row groups of a superframe spill into ticks 0 and 1 of
    the next one; those are listed under their tick, at the front.
    """
    available = []
    pending = []
    sched = [[] for _ in range(SF_TICKS + 2)]
    for tick in range(SF_TICKS + 2):
        if tick < SF_TICKS and tick % GRP_TICKS == GRP_TICKS - 1:
            g = tick // GRP_TICKS
            pending.extend(range(GRP_ROWS * g, GRP_ROWS * g + GRP_ROWS))
        out = []
        while pending and len(out) < 3:
            r = pending[0]
            if out and r // BLK_ROWS != out[0] // BLK_ROWS:
                break
            out.append(pending.pop(0))
        sched[tick] = out
        available.append(out)
    return sched


def block_event_ticks():
    """sf_pos (possibly past 1529) of the tick after which each block event falls."""
    sched = emission_schedule()
    ticks = {}
    for tick, rows in enumerate(sched):
        for r in rows:
            if r % BLK_ROWS == BLK_ROWS - 1:
                ticks[r // BLK_ROWS] = tick
    return [ticks[b] for b in range(SF_BLOCKS)]


# Beat launch timing
# The offset runs from the input cycle of a beat's launching tick to the beat
# at the output. It is not a stage figure of the specification but the one
# value that reproduces its first-beat figures for every block index and rate.
BEAT_OFFSET_CYCLES = 33
BEAT_BITS          = 8 * BEAT_BYTES
PACKET_BEATS       = -(-PACKET_BITS // BEAT_BITS)


def beat_launch_ticks(superframes=5):
    """Launching tick of every beat of a steady chain, in ticks from the start
    of superframe 0: {(block number from 0, beat): tick}.

    A block is read out while the block seven places later arrives, at the
    ticks that emit the same rows. A beat is launched at the first tick at
    which its rows are read out, at most one per tick and in packet order.
    """
    sched = emission_schedule()
    written = {}
    queue = []
    launches = {}
    for tick in range(2 * SF_TICKS, superframes * SF_TICKS):
        pos = tick % SF_TICKS
        sf = tick // SF_TICKS
        rows = sched[pos] if pos >= 2 else sched[SF_TICKS + pos]
        if pos < 2:
            sf -= 1

        # readout of the exiting block
        for r in rows:
            blk, row = divmod(r, BLK_ROWS)
            k = SF_BLOCKS * (sf - 1) + blk
            overhead = OH_BITS // OH_ROWS * min(row + 1, OH_ROWS) if blk == 0 else 0
            written[k] = (ROW_INFO * (row + 1) - overhead, row)
            if row == 0:
                queue.append([k, 0])

        # launch of the head beat
        if not queue:
            continue
        k, beat = queue[0]
        bits, row = written[k]
        complete = PACKET_BEATS if row == BLK_ROWS - 1 else bits // BEAT_BITS
        if beat < complete:
            launches[(k, beat)] = tick
            queue[0][1] += 1
            if queue[0][1] == PACKET_BEATS:
                queue.pop(0)
    return launches


def packet_latency(weight):
    """First-beat and last-beat latency in cycles by block index, for a
    channel of the given weight on a line with no idle cycle."""
    launches = beat_launch_ticks()
    per = SLOTS // weight
    first = []
    last = []
    for blk in range(SF_BLOCKS):
        k = 2 * SF_BLOCKS + blk
        start = SF_TICKS * 2 + GRP_TICKS * ((BLK_ROWS * blk) // GRP_ROWS)
        first.append(per * (launches[(k, 0)] - start) + BEAT_OFFSET_CYCLES)
        last.append(per * (launches[(k, PACKET_BEATS - 1)] - start) + BEAT_OFFSET_CYCLES)
    return tuple(first), tuple(last)


# ---------------------------------------------------------------------------
# Frame alignment
# ---------------------------------------------------------------------------
def symbol_bytes(hard_line):
    """Line hard decisions (n, 1280) to one byte per symbol (n * 160,)."""
    h = np.asarray(hard_line, dtype=np.uint8).reshape(-1, SYMS, 8)
    return np.packbits(h, axis=-1, bitorder="little").reshape(-1).astype(np.int64)


def find_alignment(hard_line, cfg):
    """First marker match over all symbol offsets: (symbol position, channel) or None."""
    sym = symbol_bytes(hard_line)
    total = sym.size
    span = 24
    if total < span:
        return None
    errors = np.zeros(total - span + 1, dtype=np.int64)
    for i in range(8):
        errors += _POPCOUNT[sym[i:total - span + 1 + i] ^ _MARKER_BYTES[i]]
    for p in np.nonzero(errors <= cfg.sync_thr)[0]:
        desc = np.unpackbits(sym[p + 16:p + 24].astype(np.uint8), bitorder="little")
        ch = framing.descriptor_matches(desc, cfg.chmap)
        if ch is not None:
            return int(p), ch
    return None


# ---------------------------------------------------------------------------
# Lock machine of one channel over its own ticks
# ---------------------------------------------------------------------------
def lock_machine(match, cfg, start_tick=0, resets=()):
    """Run the lock machine over per-tick marker results.

    match[t] is True when own tick t carries a marker naming the channel.
    resets is a list of (first tick in reset, first tick after) intervals.
    Returns (events, segments); a segment is (restart tick, stop tick or None).
    """
    n = len(match)
    events = []
    segments = []
    state = "HUNT"
    count = 0
    misses = 0
    floor = start_tick                  # first tick not yet looked at
    check = None                        # next superframe start in PRESYNC and LOCKED
    pending = sorted(resets)

    while floor < n:
        if state == "HUNT":
            hits = np.nonzero(match[floor:])[0]
            nxt = floor + int(hits[0]) if hits.size else n
        else:
            nxt = check
        # a soft reset that starts before the next decision
        if pending and pending[0][0] <= nxt:
            a, b = pending.pop(0)
            if state == "LOCKED":
                segments[-1] = (segments[-1][0], a)
            events.append(LockEvent(a, "reset"))
            state = "HUNT"
            floor = max(b, a + 1)
            continue
        if nxt >= n:
            break
        t = nxt
        if state == "HUNT":
            count = 1
            if count >= cfg.lock_count:
                state, misses = "LOCKED", 0
                segments.append((t, None))
                events.append(LockEvent(t, "lock"))
            else:
                state = "PRESYNC"
                events.append(LockEvent(t, "presync"))
        elif state == "PRESYNC":
            if match[t]:
                count += 1
                if count >= cfg.lock_count:
                    state, misses = "LOCKED", 0
                    segments.append((t, None))
                    events.append(LockEvent(t, "lock"))
            else:
                state = "HUNT"
                events.append(LockEvent(t, "hunt"))
        else:
            if match[t]:
                misses = 0
            else:
                misses += 1
                if misses >= cfg.unlock_count:
                    state = "HUNT"
                    segments[-1] = (segments[-1][0], t)
                    events.append(LockEvent(t, "lof"))
        floor = t + 1
        check = t + SF_TICKS
    return events, segments


# ---------------------------------------------------------------------------
# Receive model
# ---------------------------------------------------------------------------
class RxModel:
    """Transaction-level model of the receive path of asb_top."""

    def __init__(self, cfg, max_packets=None):
        self.cfg = cfg
        self.max_packets = max_packets
        self.alignment = None
        self.results = {}

    def run(self, samples, resets=None, reference=None):
        """Model the receive path over the valid input cycles.

        samples: (n, 160, 4) int8 of the valid cycles in order.
        resets: {ch: [(first valid cycle in reset, first valid cycle out of reset)]}.
        reference: optional {ch: callable(superframe, block) -> transmit block
        (510, 510)}, superframes counted from the first marker found, to count
        residual errors.
        Returns {ch: ChannelResult}.
        """
        cfg = self.cfg
        samples = np.asarray(samples, dtype=np.int8)
        llr_all = receive.demap(samples, cfg.scale_x, cfg.scale_y)
        hard_all = receive.hard(llr_all)
        found = find_alignment(hard_all, cfg)
        self.results = {ch: ChannelResult(ch) for ch in sorted(set(CALENDAR[cfg.chmap]))}
        if found is None:
            return self.results
        pos, ch0 = found
        self.alignment = (pos, ch0)
        rot = pos % SYMS
        first = pos // SYMS
        n_aligned = (samples.shape[0] * SYMS - pos) // SYMS
        flat_llr = llr_all.reshape(-1, 8)[pos:pos + n_aligned * SYMS]
        llr = flat_llr.reshape(n_aligned, LINE_BITS)
        slot0 = first_slot(cfg.chmap, ch0)
        slots = (slot0 + np.arange(n_aligned)) % SLOTS
        owners = np.array(CALENDAR[cfg.chmap])[slots]

        for ch, result in self.results.items():
            own = np.nonzero(owners == ch)[0]
            hard = receive.hard(llr[own])
            match = self._match(hard, ch)
            ch_resets = []
            for a, b in (resets or {}).get(ch, []):
                # valid-cycle indices to own ticks of the aligned stream
                ta = int(np.searchsorted(own, a - first - (1 if rot else 0), side="left"))
                tb = int(np.searchsorted(own, b - first - (1 if rot else 0), side="left"))
                ch_resets.append((ta, tb))
            events, segments = lock_machine(match, cfg, 0, ch_resets)
            result.events = events
            result.segments = segments
            ref = (reference or {}).get(ch)
            for seg_no, (t0, t1) in enumerate(segments):
                self._segment(result, seg_no, llr[own], t0, t1, ref, events[0].tick,
                              end_kind=self._end_kind(events, t1))
        return self.results

    @staticmethod
    def _end_kind(events, t1):
        if t1 is None:
            return None
        for e in events:
            if e.tick == t1 and e.kind in ("lof", "reset"):
                return e.kind
        return None

    def _match(self, hard, ch):
        cfg = self.cfg
        errors = np.count_nonzero(hard[:, :64] != framing.MARKER_BITS[None, :], axis=1)
        match = np.zeros(hard.shape[0], dtype=bool)
        for t in np.nonzero(errors <= cfg.sync_thr)[0]:
            match[t] = framing.descriptor_matches(hard[t, 128:192], cfg.chmap) == ch
        return match

    def _segment(self, result, seg_no, llr_own, t0, t1, ref, first_marker, end_kind):
        cfg = self.cfg
        n_sf = (llr_own.shape[0] - t0) // SF_TICKS
        dec = StaircaseDecoder(passes=cfg.passes, unlimited=cfg.unlimited)
        sf_base = (t0 - first_marker) // SF_TICKS
        last_required = None
        n_optional = 0
        done = None
        if t1 is not None:
            # blocks whose event fell before the stop; B(k) is read out while
            # B(k + 7) arrives
            events = block_event_ticks()
            span = t1 - t0
            done = sum(1 for s in range(span // SF_TICKS + 1) for b in range(SF_BLOCKS)
                       if s * SF_TICKS + events[b] < span)
            if end_kind == "lof":
                # the block in delivery finishes; the next may start before the
                # loss of frame takes effect
                last_required, n_optional = done - 7, 1
            else:
                # a soft reset cuts the open packet; the egress may still hold the
                # previous one
                last_required, n_optional = done - 9, 2
            n_sf = min(n_sf, span // SF_TICKS + 1)
        prefec = 0
        seg_packets = 0
        for s in range(n_sf):
            if self.max_packets is not None and seg_packets >= self.max_packets:
                break
            ticks = slice(t0 + s * SF_TICKS, t0 + (s + 1) * SF_TICKS)
            words = llr_own[ticks].reshape(SF_TICKS, HAM_WORDS, LINE_BITS // HAM_WORDS)
            info, changed = receive.chase(words, enable=cfg.chase)
            prefec += int(changed.sum())
            groups = line.deinterleave(info.reshape(-1, GRP_TICKS, HAM_WORDS, HAM_K))
            rows = groups.reshape(-1, ROW_BITS)
            for b in range(SF_BLOCKS):
                # a stopped chain runs no program after an event it never reached
                evented = done is None or SF_BLOCKS * s + b < done
                exit_block = dec.push_block(rows[b * BLK_ROWS:(b + 1) * BLK_ROWS],
                                            program=evented)
                if exit_block is not None:
                    result.readouts.append((seg_no, exit_block.index,
                                            exit_block.corrected_rows()))
                if exit_block is None or not exit_block.deliver:
                    continue
                i = exit_block.index
                if last_required is not None and i > last_required + n_optional:
                    continue
                blk = i % SF_BLOCKS
                pkt = ExpectedPacket(
                    ch=result.ch,
                    data=framing.block_packet(exit_block.bits, blk),
                    tuser=exit_block.uncorrectable,
                    segment=seg_no,
                    index=i,
                    sf=sf_base + i // SF_BLOCKS,
                    blk=blk,
                    optional=last_required is not None and i > last_required,
                    toggles=exit_block.toggles,
                )
                if ref is not None:
                    tx = ref(sf_base + i // SF_BLOCKS, i % SF_BLOCKS)
                    if tx is not None:
                        pkt.errors = int(np.count_nonzero(exit_block.bits[:, :480] != tx[:, :480]))
                result.packets.append(pkt)
                seg_packets += 1
        stats = dict(dec.stats)
        stats.update(dec.cover)
        stats["prefec"] = prefec
        result.stats[seg_no] = stats


def expected_beats(packet):
    """Beats of an expected packet: list of (data bytes, keep count, last)."""
    beats = framing.packet_beats(packet.data)
    return [(d, k, i == len(beats) - 1) for i, (d, k) in enumerate(beats)]
