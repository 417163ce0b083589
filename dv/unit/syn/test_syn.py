# =============================================================================
# test_syn.py : arrival, syndrome store and window memory unit test
# =============================================================================
"""Unit test of asb_syn and asb_blk_mem against a model of the specification.

The model follows the Assabet-FEC Specification sections 3.3, 3.4, 3.6, 5.1
and 5.2 and the latencies given in the unit documents. It never reads the
design's internal state: expected values come from the rows it assembles
itself and from the operations it drives.
"""

import os
import random
import shlex
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import deque
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
INFO_BITS = 1190
HAM_K = 119
WORDS = 10
ROW = 510
ROW_INFO = 480
GRP_ROWS = 7
GRP_BITS = GRP_ROWS * ROW
BLK_ROWS = 510
SF_TICKS = 1530
SLOTS = 7
BANKS = 48
SYN_W = 30
CH_W = 2
SLOT_W = 3
HI_W = 4
EPOCH_W = 4
DELIVER_FROM = 9

# latencies in cycles from the input cycle of a tick (unit documents); the
# harness registers every input once more
IN_REG = 1
LAT_ARR = 3 + IN_REG
LAT_STORE = 5 + IN_REG
LAT_RD = 6 + IN_REG

ROW_MASK = (1 << ROW) - 1


def bank_entries(b):
    return (BLK_ROWS - b + BANKS - 1) // BANKS


# -----------------------------------------------------------------------------
# GF(2^10) on x^10 + x^3 + 1 and position syndromes
# -----------------------------------------------------------------------------
def _exp_table():
    exp = [0] * 1023
    x = 1
    for i in range(1023):
        exp[i] = x
        x <<= 1
        if x & 0x400:
            x ^= 0x409
    return exp


EXP = _exp_table()


def pos_syndrome(i):
    e = (1019 - i) % 1023
    return (EXP[(5 * e) % 1023] << 20) | (EXP[(3 * e) % 1023] << 10) | EXP[e]


POS = np.array([pos_syndrome(i) for i in range(1020)], dtype=np.int64)
POS_BITS = ((POS[:, None] >> np.arange(SYN_W)) & 1).astype(np.int64)
WEIGHTS = (1 << np.arange(SYN_W)).astype(np.int64)


def int_to_bits(value, width):
    raw = np.frombuffer(value.to_bytes((width + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:width]


def bits_to_int(bits):
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def row_syndrome(bits):
    return int(np.bitwise_xor.reduce(POS[ROW:][bits.astype(bool)])) if bits.any() else 0


def group_syndromes(prev_blk, cur_blk):
    """Syndromes of G(j) = [B(j-1) transposed | B(j)] by definition."""
    bits = prev_blk.T.astype(np.int64) @ POS_BITS[:ROW] + cur_blk.astype(np.int64) @ POS_BITS[ROW:]
    return ((bits & 1) @ WEIGHTS).astype(np.int64)


# -----------------------------------------------------------------------------
# Row group interleaver (Specification 3.3)
# -----------------------------------------------------------------------------
def _interleaver():
    dst, src = [], []
    for c in range(3):
        d, s = [], []
        for l in range(WORDS):
            for j in range(HAM_K):
                d.append(30 * j + 10 * c + l)
                s.append(HAM_K * l + j)
        dst.append(np.array(d))
        src.append(np.array(s))
    rows = []
    for p in range(GRP_ROWS):
        rows.append(np.concatenate([np.arange(ROW_INFO * p, ROW_INFO * p + ROW_INFO),
                                    np.arange(3360 + 30 * p, 3360 + 30 * p + 30)]))
    return dst, src, rows


ILV_DST, ILV_SRC, GRP_ROW_POS = _interleaver()


def emission_events():
    """Superframe positions of the ticks that emit row 509 of each block."""
    pend = deque()
    events = []
    for t in range(SF_TICKS + 3):
        if t % 3 == 2:
            pend.extend(7 * (t // 3) + q for q in range(GRP_ROWS))
        taken = []
        while pend and len(taken) < 3:
            if taken and pend[0] // BLK_ROWS != taken[0] // BLK_ROWS:
                break
            taken.append(pend.popleft())
        if taken and taken[-1] % BLK_ROWS == BLK_ROWS - 1:
            events.append(t)
    return events


EVENTS = emission_events()


def ends_block(taken):
    return bool(taken) and taken[-1][0] % BLK_ROWS == BLK_ROWS - 1


def ticks_to_event(sf_pos, restart):
    if restart:
        return EVENTS[0]
    # block 6 completes at position 1 of the next superframe
    return min(e + k * SF_TICKS - sf_pos for e in EVENTS for k in (-1, 0, 1) if e + k * SF_TICKS > sf_pos)


# -----------------------------------------------------------------------------
# Channel model
# -----------------------------------------------------------------------------
class Channel:
    """Arrival state of one channel as the specification defines it."""

    def __init__(self, ch):
        self.ch = ch
        self.buf = np.zeros(GRP_BITS, dtype=np.uint8)
        self.queue = deque()
        self.chain = False
        self.chain_epoch = None
        self.drain = False
        self.next_pos = 0
        self.held = None
        self.narr = 0
        self.arr = 0
        self.sf_cnt = 0
        self.uncorr = False
        self.evt_ticks = 0
        self.blocks = {}
        self.store = np.zeros((SLOTS, ROW), dtype=np.int64)
        self.acc = np.zeros(ROW, dtype=np.int64)
        self.ledger = np.zeros((SLOTS, ROW), dtype=np.int64)
        self.cleared = np.zeros((SLOTS, ROW), dtype=bool)
        self.mem = {}
        self.tog = {}


class Bench:
    """Drives the harness, keeps the model and compares every cycle."""

    def __init__(self, dut, num_ch, seed):
        self.dut = dut
        self.num_ch = num_ch
        self.rng = random.Random(seed)
        self.chs = [Channel(c) for c in range(num_ch)]
        self.cycle = 0
        self.expect_arr = {}
        self.expect_rd = {}
        self.expect_state = {}
        self.effects = {}
        self.expect_srd = {}
        self.srd_req = {}
        self.ops_at = {}
        self.zero_at = {}
        self.sweeps = deque()
        self.rx_rst = 0
        self.tog_req = [None] * (num_ch * BANKS)
        self.tog_last = [None] * (num_ch * BANKS)
        self.tog_from = [0] * (num_ch * BANKS)
        self.tog_taken = [None] * (num_ch * BANKS)
        self.tog_stream = [0] * (num_ch * BANKS)
        self.tog_access = {}
        self.tog_fields = {"valid": 0, "slot": 0, "hi": 0, "mask": 0}
        self.driven = {}
        self.recent_slots = deque()
        self.stats = {"ticks": 0, "rows": 0, "rd_rows": 0, "rd_checked": 0, "tog_rmw": 0, "tog_nonzero": 0,
                      "events": 0, "uncorr0": 0, "uncorr1": 0, "srd": 0, "defchk": 0, "nz": 0,
                      "drain_rows": 0, "deliver_rows": 0, "clr": 0, "upd": 0, "same_cw": 0, "tog_serial": 0,
                      "upd_shared_bank": 0, "tog_back_to_back": 0, "tog_gap_max": 0,
                      "tog_beside_other": 0}
        self.errors = 0
        self.protect = {}
        self.delivery = {}
        self.rst_at = {}

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------
    def fail(self, msg):
        self.errors += 1
        self.dut._log.error("cycle %d: %s", self.cycle, msg)
        assert self.errors < 20, "too many mismatches"

    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def read_int(self, name):
        value = getattr(self.dut, name).value
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    @staticmethod
    def lanes(value_str, width, count):
        """Split an MSB-first value string into lane integers, None where unknown."""
        out = []
        total = width * count
        for k in range(count):
            s = value_str[total - width * (k + 1):total - width * k]
            out.append(int(s, 2) if set(s) <= {"0", "1"} else None)
        return out

    def at(self, table, cycle):
        return table.setdefault(cycle, [])

    # -------------------------------------------------------------------------
    # Tick processing
    # -------------------------------------------------------------------------
    def tick(self, ch, live, sf_pos, epoch, info, nzany):
        m = self.chs[ch]
        n = self.cycle
        self.stats["ticks"] += 1
        bits = int_to_bits(info, INFO_BITS)

        # position of this tick on the schedule the channel had before it
        old_pos = m.next_pos
        m.next_pos = (sf_pos + 1) % SF_TICKS

        restart = live and sf_pos == 0 and (not m.chain or epoch != m.chain_epoch)
        cont = not restart and m.chain and live and epoch == m.chain_epoch
        if restart:
            # the block in delivery finishes on its own schedule and rows
            if m.drain or (m.chain and m.narr >= DELIVER_FROM):
                m.held = {"queue": m.queue, "pos": old_pos, "slot": m.arr, "uncorr": m.uncorr,
                          "epoch": m.chain_epoch}
                self.stats["drain_restart"] = self.stats.get("drain_restart", 0) + 1
            m.chain = True
            m.chain_epoch = epoch
            m.queue = deque()
            m.narr = 0
            m.arr = 0
            m.sf_cnt = 0
            m.drain = False
            m.blocks = {}
        elif not cont and m.chain:
            m.chain = False
            m.drain = m.narr >= DELIVER_FROM
        live_tick = restart or cont
        drain_tick = not live_tick and m.drain
        held, held_rows = self.held_rows(m)

        # assembly and completion
        c = sf_pos % 3
        m.buf[ILV_DST[c]] = bits[ILV_SRC[c]]
        if c == 2:
            g = sf_pos // 3
            for q in range(GRP_ROWS):
                m.queue.append((7 * g + q, m.buf[GRP_ROW_POS[q]].copy()))

        # oldest complete rows, at most three, one block
        taken = []
        while m.queue and len(taken) < 3:
            if taken and m.queue[0][0] // BLK_ROWS != taken[0][0] // BLK_ROWS:
                break
            taken.append(m.queue.popleft())
        if held_rows:
            if taken:
                self.fail(f"ch {ch}: rows of the new chain meet the last rows of the block in delivery")
            self.held_tick(held, ch, n, held_rows)
            if ends_block(taken):
                self.fail(f"ch {ch}: the new chain ends a block while another drains")
            taken = []
        ends = ends_block(taken)

        deliver = drain_tick or (live_tick and m.narr >= DELIVER_FROM)
        slot = m.arr
        tag = (slot, int(deliver), int(m.uncorr), m.chain_epoch if m.chain_epoch is not None else 0)
        rows = []
        if live_tick or drain_tick:
            for superframe_row, row_bits in taken:
                assert superframe_row // BLK_ROWS == slot, "model block index"
                rows.append((superframe_row % BLK_ROWS, row_bits))

        arr = {"ch": ch, "slot": slot, "rows": rows, "wr": live_tick, "rd": live_tick or drain_tick,
               "tag": tag, "data": [bits_to_int(b) for _, b in rows]}
        if not held_rows:
            self.at(self.expect_arr, n + LAT_ARR).append(arr)
            self.record_accesses(ch, n + LAT_ARR, rows, arr["rd"], arr["wr"])

        # readout of the exiting block, then the new rows
        rd = {"ch": ch, "rows": [], "tag": tag}
        for (row, _), data in zip(rows, arr["data"]):
            key = (slot, row)
            rd["rows"].append((row, m.mem.get(key), m.tog.get(key)))
            if drain_tick:
                self.stats["drain_rows"] += 1
            if deliver:
                self.stats["deliver_rows"] += 1
            if live_tick:
                m.mem[key] = data
                m.tog[key] = 0
        if not held_rows:
            self.at(self.expect_rd, n + LAT_RD).append(rd)
        self.stats["rows"] += len(rows)

        # arrival syndromes, applied when the store shows them
        effect = {"ch": ch, "wipe": restart, "fin": [], "acc_rows": [], "load": None}
        if live_tick:
            j = m.narr
            blk = m.blocks.setdefault(j, np.zeros((ROW, ROW), dtype=np.uint8))
            for row, row_bits in rows:
                blk[row] = row_bits
                effect["fin"].append((slot, row, row_syndrome(row_bits)))
                effect["acc_rows"].append((row, row_bits.astype(bool)))
            if ends:
                effect["load"] = ((slot + 1) % SLOTS, slot, j)
        self.at(self.effects, n + LAT_STORE).append(effect)

        # block event
        evt = live_tick and ends
        if evt:
            m.uncorr = bool(nzany[ch][(slot + 1) % SLOTS] or nzany[ch][(slot + 2) % SLOTS])
            self.stats["uncorr1" if m.uncorr else "uncorr0"] += 1
            m.narr += 1
            self.stats["events"] += 1
        if ends:
            if m.arr == SLOTS - 1 and (live_tick or drain_tick):
                m.sf_cnt = (m.sf_cnt + 1) % 4
            m.arr = (m.arr + 1) % SLOTS
            if drain_tick:
                m.drain = False
        m.evt_ticks = ticks_to_event(sf_pos, restart)

        state = {"ch": ch, "evt": evt, "arr_blk": m.arr, "sf_cnt": m.sf_cnt, "epoch": epoch,
                 "nblk": min(m.narr, 7) if live_tick else 0, "evt_ticks": m.evt_ticks,
                 "check_pos": live_tick or drain_tick}
        self.at(self.expect_state, n + LAT_STORE).append(state)

    def held_rows(self, m):
        """Rows of a block in delivery that a restart has overtaken, on the old schedule."""
        h = m.held
        if h is None:
            return None, []
        pos = h["pos"]
        h["pos"] = (pos + 1) % SF_TICKS
        if pos % 3 == 2:
            h["queue"].extend((7 * (pos // 3) + q, None) for q in range(GRP_ROWS))
        taken = []
        while h["queue"] and len(taken) < 3:
            if taken and h["queue"][0][0] // BLK_ROWS != taken[0][0] // BLK_ROWS:
                break
            taken.append(h["queue"].popleft())
        if ends_block(taken):
            m.held = None
        return h, taken

    def held_tick(self, h, ch, n, taken):
        """Readout of the overtaken block: rows read, nothing written."""
        m = self.chs[ch]
        slot = h["slot"]
        if taken[0][0] // BLK_ROWS != slot:
            self.fail(f"ch {ch}: model drain rows outside block {slot}")
        tag = (slot, 1, int(h["uncorr"]), h["epoch"])
        rows = [(r % BLK_ROWS, None) for r, _ in taken]
        self.at(self.expect_arr, n + LAT_ARR).append(
            {"ch": ch, "slot": slot, "rows": rows, "wr": False, "rd": True, "tag": tag, "data": []})
        self.record_accesses(ch, n + LAT_ARR, rows, True, False)
        rd = {"ch": ch, "rows": [(row, m.mem.get((slot, row)), m.tog.get((slot, row))) for row, _ in rows],
              "tag": tag}
        self.at(self.expect_rd, n + LAT_RD).append(rd)
        self.stats["drain_rows"] += len(rows)
        self.stats["deliver_rows"] += len(rows)
        self.stats["held_rows"] = self.stats.get("held_rows", 0) + len(rows)
        self.stats["rows"] += len(rows)

    # -------------------------------------------------------------------------
    # Store model
    # -------------------------------------------------------------------------
    def apply_effect(self, e):
        m = self.chs[e["ch"]]
        if e["wipe"]:
            m.store[:] = 0
            m.acc[:] = 0
            m.ledger[:] = 0
            m.cleared[:] = False
            return
        for slot, row, syn in e["fin"]:
            m.store[slot, row] ^= syn
        for row, mask in e["acc_rows"]:
            m.acc[mask] ^= POS[row]
        if e["load"] is not None:
            frozen, fin, j = e["load"]
            self.check_definition(m, fin, j)
            m.store[frozen] = m.acc
            m.acc[:] = 0
            m.ledger[frozen] = 0
            m.cleared[frozen] = False

    def check_definition(self, m, slot, j):
        """The settled group G(j) equals its definition, less the operations driven into it."""
        cur = m.blocks.get(j)
        prev = m.blocks.get(j - 1, np.zeros((ROW, ROW), dtype=np.uint8))
        if cur is None:
            return
        want = group_syndromes(prev, cur) ^ m.ledger[slot]
        keep = ~m.cleared[slot]
        bad = np.nonzero((m.store[slot] != want) & keep)[0]
        if len(bad):
            self.fail(f"model G({j}) of ch {m.ch} differs from its definition at {bad[:5]}")
        self.stats["defchk"] += 1
        m.blocks.pop(j - 1, None)

    def apply_ops(self, ops):
        """Own clears and crossing updates of one cycle: clear, then XOR.

        Arrival additions of the same edge are XORed after this, and a load or
        a wipe of the same edge replaces the result.
        """
        for ch, slot, cw, clr, _ in ops:
            if clr:
                self.chs[ch].store[slot, cw] = 0
                self.chs[ch].cleared[slot, cw] = True
        for ch, slot, cw, _, upd in ops:
            if upd is not None:
                self.chs[ch].store[slot, cw] ^= upd
                self.chs[ch].ledger[slot, cw] ^= upd

    # -------------------------------------------------------------------------
    # Comparisons
    # -------------------------------------------------------------------------
    def check_arr(self):
        exp = self.expect_arr.pop(self.cycle, [])
        tick = self.read_int("o_arr_tick")
        if not exp:
            if tick:
                self.fail("unexpected arrival tick")
            return
        e = exp[0]
        if not tick:
            self.fail("missing arrival tick")
            return
        if self.read_int("o_arr_ch") != e["ch"]:
            self.fail(f"arrival channel {self.read_int('o_arr_ch')} != {e['ch']}")
        nrows = len(e["rows"])
        valid = self.read_int("o_arr_row_valid")
        if valid != (1 << nrows) - 1:
            self.fail(f"ch {e['ch']} row valid {valid:03b}, expected {nrows} rows")
            return
        if nrows == 0:
            return
        wr = self.read_int("o_arr_wr")
        rd = self.read_int("o_arr_rd")
        if wr != (valid if e["wr"] else 0) or rd != (valid if e["rd"] else 0):
            self.fail(f"ch {e['ch']} write {wr:03b} read {rd:03b}")
        if self.read_int("o_arr_slot") != e["slot"]:
            self.fail(f"ch {e['ch']} slot {self.read_int('o_arr_slot')} != {e['slot']}")
        rows = self.read_int("o_arr_row")
        for k, (row, _) in enumerate(e["rows"]):
            got = (rows >> (9 * k)) & 0x1FF
            if got != row:
                self.fail(f"ch {e['ch']} lane {k} row {got} != {row}")
        tag = self.read_int("o_arr_tag")
        if self.decode_tag(tag) != e["tag"]:
            self.fail(f"ch {e['ch']} arrival tag {self.decode_tag(tag)} != {e['tag']}")
        if e["wr"]:
            data = self.lanes(str(self.dut.o_arr_data.value), ROW, 3)
            for k, want in enumerate(e["data"]):
                if data[k] != want:
                    self.fail(f"ch {e['ch']} row {e['rows'][k][0]} data differs from the interleaver")

    @staticmethod
    def decode_tag(tag):
        # rd_tag_t = {blk[2:0], deliver, uncorr, epoch[3:0]}
        return ((tag >> 6) & 7, (tag >> 5) & 1, (tag >> 4) & 1, tag & 0xF)

    def check_rd(self):
        exp = self.expect_rd.pop(self.cycle, [])
        tick = self.read_int("o_rd_tick")
        if bool(exp) != bool(tick):
            self.fail(f"readout tick {tick}, expected {len(exp)}")
            return
        if not exp:
            return
        e = exp[0]
        if self.read_int("o_rd_ch") != e["ch"]:
            self.fail("readout channel")
        nrows = len(e["rows"])
        valid = self.read_int("o_rd_valid")
        if valid != (1 << nrows) - 1:
            self.fail(f"ch {e['ch']} readout valid {valid:03b}, expected {nrows}")
            return
        if nrows == 0:
            return
        if self.decode_tag(self.read_int("o_rd_tag")) != e["tag"]:
            self.fail(f"ch {e['ch']} readout tag {self.decode_tag(self.read_int('o_rd_tag'))} != {e['tag']}")
        rows = self.read_int("o_rd_row")
        data = self.lanes(str(self.dut.o_rd_data.value), ROW, 3)
        tog = self.lanes(str(self.dut.o_rd_tog.value), ROW, 3)
        for k, (row, want_data, want_tog) in enumerate(e["rows"]):
            self.stats["rd_rows"] += 1
            if (rows >> (9 * k)) & 0x1FF != row:
                self.fail("readout row index")
            if want_data is not None:
                self.stats["rd_checked"] += 1
                if data[k] != want_data:
                    self.fail(f"ch {e['ch']} slot {e['tag'][0]} row {row} readout data differs")
            if want_tog is not None:
                if want_tog:
                    self.stats["tog_nonzero"] += 1
                if tog[k] != want_tog:
                    self.fail(f"ch {e['ch']} slot {e['tag'][0]} row {row} toggles differ")

    def check_delivery(self):
        """Delivered rows of a channel leave as whole blocks, row 0 to row 509 in
        order, so that no packet can hold rows of two blocks. Only a receive soft
        reset may end a block early."""
        if not self.read_int("o_rd_tick"):
            return
        valid = self.read_int("o_rd_valid")
        if not valid & 1:
            return
        ch = self.read_int("o_rd_ch")
        blk, deliver, _, _ = self.decode_tag(self.read_int("o_rd_tag"))
        rows = self.read_int("o_rd_row")
        nrows = bin(valid).count("1")
        first = rows & 0x1FF
        last = (rows >> (9 * (nrows - 1))) & 0x1FF
        open_block = self.delivery.get(ch)
        if open_block is not None and self.rst_at.get(ch, -1) > open_block["since"]:
            open_block = None
        if open_block is not None:
            if not deliver or blk != open_block["blk"] or first != open_block["next"]:
                self.fail(f"ch {ch}: rows {first}..{last} of block {blk} (deliver {deliver}) read while "
                          f"block {open_block['blk']} waits for its row {open_block['next']}")
                open_block = None
        elif deliver and first != 0:
            return
        if deliver and last != BLK_ROWS - 1:
            since = open_block["since"] if open_block else self.cycle
            self.delivery[ch] = {"blk": blk, "next": last + 1, "since": since}
        else:
            if open_block is not None:
                self.stats["whole_blocks"] = self.stats.get("whole_blocks", 0) + 1
            self.delivery.pop(ch, None)

    def check_state(self):
        evt = self.read_int("o_evt")
        exp = self.expect_state.pop(self.cycle, [])
        want_evt = 0
        for e in exp:
            if e["evt"]:
                want_evt |= 1 << e["ch"]
        if evt != want_evt:
            self.fail(f"block events {evt:b}, expected {want_evt:b}")
        for e in exp:
            ch = e["ch"]
            if ((self.read_int("o_epoch") >> (EPOCH_W * ch)) & 0xF) != e["epoch"]:
                self.fail(f"ch {ch} epoch")
            nblk = (self.read_int("o_nblk") >> (3 * ch)) & 7
            if self.zero_at.get(ch, self.cycle + 1) > self.cycle and nblk != e["nblk"]:
                self.fail(f"ch {ch} nblk {nblk} != {e['nblk']}")
            if e["check_pos"]:
                if ((self.read_int("o_arr_blk") >> (SLOT_W * ch)) & 7) != e["arr_blk"]:
                    self.fail(f"ch {ch} arriving block {(self.read_int('o_arr_blk') >> (SLOT_W * ch)) & 7} != {e['arr_blk']}")
                if ((self.read_int("o_sf_cnt") >> (2 * ch)) & 3) != e["sf_cnt"]:
                    self.fail(f"ch {ch} superframe count")
                if ((self.read_int("o_evt_ticks") >> (8 * ch)) & 0xFF) != e["evt_ticks"]:
                    got = (self.read_int("o_evt_ticks") >> (8 * ch)) & 0xFF
                    self.fail(f"ch {ch} ticks to event {got} != {e['evt_ticks']}")
        for ch, at in self.zero_at.items():
            if at <= self.cycle and (self.read_int("o_nblk") >> (3 * ch)) & 7:
                self.fail(f"ch {ch} nblk not cleared by the soft reset")

    def check_srd(self):
        e = self.expect_srd.pop(self.cycle, None)
        valid = self.read_int("o_srd_valid")
        if e is None:
            if valid:
                self.fail("unexpected store read")
            return
        if not valid:
            self.fail("missing store read")
            return
        if self.read_int("o_srd_ch") != e["ch"] or self.read_int("o_srd_slot") != e["slot"]:
            self.fail("store read tag")
        if self.read_int("o_srd_lane_valid") != e["lane_valid"]:
            self.fail("store read lane valid")
        syn = self.read_int("o_srd_syn")
        for lane, want in e["want"].items():
            got = (syn >> (SYN_W * lane)) & ((1 << SYN_W) - 1)
            self.stats["srd"] += 1
            if got != want:
                self.fail(f"store ch {e['ch']} slot {e['slot']} codeword {lane + BANKS * e['hi'][lane]}: {got:08x} != {want:08x}")

    def check_nz(self):
        value = self.read_int("o_nz")
        for ch, m in enumerate(self.chs):
            for slot in range(SLOTS):
                base = (ch * SLOTS + slot) * ROW
                got = int_to_bits((value >> base) & ROW_MASK, ROW).astype(bool)
                if not np.array_equal(got, m.store[slot] != 0):
                    bad = np.nonzero(got != (m.store[slot] != 0))[0]
                    self.fail(f"ch {ch} slot {slot} nonzero flags differ at {bad[:6]} (model {m.store[slot][bad[:6]]})")
        self.stats["nz"] += 1

    # -------------------------------------------------------------------------
    # Stimulus for the store
    # -------------------------------------------------------------------------
    def store_ops(self, ops_out):
        """Random own clears and crossing updates; returns the model operations."""
        ops = []
        rng = self.rng
        clr_valid = 0
        clr_hi = 0
        clr_ch = 0
        clr_slot = 0
        if rng.random() < 0.06 or self.sweeps:
            if self.sweeps and self.sweeps[0][0] == "clr":
                _, clr_ch, clr_slot, hi = self.sweeps.popleft()
                lanes = [b for b in range(BANKS) if hi < bank_entries(b)]
            else:
                clr_ch = rng.randrange(self.num_ch)
                clr_slot = rng.randrange(SLOTS)
                lanes = rng.sample(range(BANKS), rng.randint(1, 12))
                hi = None
            if not self.protected(clr_ch, clr_slot) or hi is not None:
                for b in lanes:
                    h = hi if hi is not None else rng.randrange(bank_entries(b))
                    clr_valid |= 1 << b
                    clr_hi |= h << (HI_W * b)
                    ops.append([clr_ch, clr_slot, b + BANKS * h, True, None])
                    self.stats["clr"] += 1
        upd_valid = upd_slot = upd_hi = upd_val = 0
        if rng.random() < 0.12:
            # now and then every channel updates one bank in the same cycle
            one_bank = rng.randrange(BANKS) if rng.random() < 0.3 else None
            for _ in range(rng.randint(1, 8)):
                b = one_bank if one_bank is not None else rng.randrange(BANKS)
                ch = rng.randrange(self.num_ch)
                k = ch * BANKS + b
                slot = rng.randrange(SLOTS)
                h = rng.randrange(bank_entries(b))
                if (upd_valid >> k) & 1 or self.protected(ch, slot):
                    continue
                same = [o for o in ops if o[2] == b + BANKS * h and o[0] == ch and o[1] == slot]
                val = rng.getrandbits(SYN_W)
                if same:
                    same[0][4] = val
                    self.stats["same_cw"] += 1
                else:
                    ops.append([ch, slot, b + BANKS * h, False, val])
                upd_valid |= 1 << k
                upd_slot |= slot << (SLOT_W * k)
                upd_hi |= h << (HI_W * k)
                upd_val |= val << (SYN_W * k)
                self.stats["upd"] += 1
                if any((upd_valid >> (c * BANKS + b)) & 1 for c in range(self.num_ch) if c != ch):
                    self.stats["upd_shared_bank"] += 1
        # a clear and an update on one codeword in one cycle
        if clr_valid and rng.random() < 0.3 and not self.protected(clr_ch, clr_slot):
            b = (clr_valid & -clr_valid).bit_length() - 1
            h = (clr_hi >> (HI_W * b)) & 0xF
            k = clr_ch * BANKS + b
            if not (upd_valid >> k) & 1:
                val = rng.getrandbits(SYN_W)
                for o in ops:
                    if o[3] and o[2] == b + BANKS * h:
                        o[4] = val
                upd_valid |= 1 << k
                upd_slot |= clr_slot << (SLOT_W * k)
                upd_hi |= h << (HI_W * k)
                upd_val |= val << (SYN_W * k)
                self.stats["same_cw"] += 1
        ops_out.update(clr_valid=clr_valid, clr_ch=clr_ch, clr_slot=clr_slot, clr_hi=clr_hi,
                       upd_valid=upd_valid, upd_slot=upd_slot, upd_hi=upd_hi, upd_val=upd_val)
        return ops
    def protected(self, ch, slot):
        return self.protect.get((ch, slot)) == self.chs[ch].narr

    def store_read(self):
        """Issue read of a random or swept slot; expected from the model as of now."""
        rng = self.rng
        if self.sweeps and self.sweeps[0][0] == "rd":
            _, ch, slot, hi = self.sweeps.popleft()
            lanes = [b for b in range(BANKS) if hi < bank_entries(b)]
            his = {b: hi for b in lanes}
        elif rng.random() < 0.25:
            ch = rng.randrange(self.num_ch)
            slot = rng.randrange(SLOTS)
            lanes = [b for b in range(BANKS) if rng.random() < 0.5]
            his = {b: rng.randrange(bank_entries(b)) for b in lanes}
        else:
            self.drive("i_iss_valid", 0)
            return
        lane_valid = 0
        lane_hi = 0
        for b in range(BANKS):
            h = his.get(b, rng.randrange(bank_entries(b)))
            lane_hi |= h << (HI_W * b)
            his[b] = h
        for b in lanes:
            lane_valid |= 1 << b
        self.srd_req[self.cycle + IN_REG] = {"ch": ch, "slot": slot, "lane_valid": lane_valid, "lanes": lanes,
                                             "hi": his}
        self.drive("i_iss_valid", 1)
        self.drive("i_iss_ch", ch)
        self.drive("i_iss_slot", slot)
        self.drive("i_iss_lane_valid", lane_valid)
        self.drive("i_iss_lane_hi", lane_hi)

    # -------------------------------------------------------------------------
    # Toggle read-modify-write stimulus
    # -------------------------------------------------------------------------
    def toggle_safe(self, ch, slot):
        m = self.chs[ch]
        if not m.chain:
            return False
        if slot == m.arr:
            return False
        if slot == (m.arr + 1) % SLOTS and m.evt_ticks <= 20:
            return False
        return all(not (c == ch and s == slot) for c, s in self.recent_slots)

    def toggles(self, ready):
        """The request driven last cycle is presented now and taken at this edge when ready."""
        rng = self.rng
        f = self.tog_fields
        n = self.cycle
        f["valid"] = 0
        for k in range(self.num_ch * BANKS):
            ch, b = divmod(k, BANKS)
            req = self.tog_req[k]
            if req is not None and (ready >> k) & 1:
                _, slot, h, mask = req
                m = self.chs[ch]
                key = (slot, b + BANKS * h)
                if key in m.tog:
                    m.tog[key] ^= mask
                self.stats["tog_rmw"] += 1
                if self.tog_last[k] == (slot, h):
                    self.stats["tog_serial"] += 1
                self.tog_last[k] = (slot, h)
                self.check_service(k, n)
                req = self.tog_req[k] = None
            if req is None:
                streaming = self.tog_stream[k] > 0
                if not streaming and rng.random() < 0.003:
                    # a run of requests presented back to back
                    self.tog_stream[k] = rng.randint(10, 60)
                    streaming = True
                if streaming or rng.random() < 0.02:
                    if self.tog_last[k] is not None and rng.random() < 0.4:
                        slot, h = self.tog_last[k]
                    else:
                        slot = rng.randrange(SLOTS)
                        h = rng.randrange(bank_entries(b))
                    if self.toggle_safe(ch, slot):
                        if rng.random() < 0.5:
                            mask = 0
                            for _ in range(rng.randint(1, 6)):
                                mask |= 1 << rng.randrange(ROW)
                        else:
                            mask = rng.getrandbits(ROW)
                        req = self.tog_req[k] = (ch, slot, h, mask)
                        self.tog_from[k] = n + IN_REG
                        if streaming:
                            self.tog_stream[k] -= 1
                        f["slot"] = (f["slot"] & ~(7 << (SLOT_W * k))) | (slot << (SLOT_W * k))
                        f["hi"] = (f["hi"] & ~(0xF << (HI_W * k))) | (h << (HI_W * k))
                        f["mask"] = (f["mask"] & ~(ROW_MASK << (ROW * k))) | (mask << (ROW * k))
                    elif streaming:
                        self.tog_stream[k] = 0
            if req is not None:
                f["valid"] |= 1 << k
        self.drive("i_tog_valid", f["valid"])
        self.drive("i_tog_slot", f["slot"])
        self.drive("i_tog_hi", f["hi"])
        self.drive("i_tog_mask", f["mask"])

    def own_accesses(self, k, first, last):
        """Cycles from first to last in which the channel's own readout or clears use the bank."""
        cycles = self.tog_access.get(k, ())
        return sum(1 for c in cycles if first <= c <= last)

    def check_service(self, k, taken):
        """Service guarantee of a toggle bank: a request presented from cycle p
        is taken by max(p, t0 + 2) + N, t0 being the previous take and N the
        cycles after t0 in which the channel's own readout or clears use the
        bank. Accesses of other channels never count."""
        ch, b = divmod(k, BANKS)
        presented = self.tog_from[k]
        before = self.tog_taken[k]
        if before is None:
            bound = presented + self.own_accesses(k, presented, taken - 1)
        else:
            bound = max(presented, before + 2) + self.own_accesses(k, before + 1, taken - 1)
        if taken > bound:
            self.fail(f"ch {ch} bank {b}: toggle request presented at {presented} taken at {taken}, "
                      f"bound {bound} (previous take {before})")
        if any(taken in self.tog_access.get(c * BANKS + b, ()) for c in range(self.num_ch) if c != ch):
            self.stats["tog_beside_other"] += 1
        if before is not None and presented <= before + 1:
            self.stats["tog_back_to_back"] += 1
            self.stats["tog_gap_max"] = max(self.stats["tog_gap_max"], taken - before)
        self.tog_taken[k] = taken

    def record_accesses(self, ch, arr_cycle, rows, rd, wr):
        """Readout reads reach the toggle banks one cycle after the arrival
        port, the clears one cycle later."""
        for row, _ in rows:
            k = ch * BANKS + row % BANKS
            cycles = self.tog_access.setdefault(k, [])
            if rd:
                cycles.append(arr_cycle + 1)
            if wr:
                cycles.append(arr_cycle + 2)

    def check_access_rate(self):
        """At most two own readout and clear cycles per bank in any ten cycles."""
        worst = {10: 0, 16: 0}
        for k, cycles in self.tog_access.items():
            cycles = sorted(cycles)
            for span in worst:
                j = 0
                for i, c in enumerate(cycles):
                    while cycles[j] < c - span + 1:
                        j += 1
                    worst[span] = max(worst[span], i - j + 1)
        self.stats["access_in_10"] = worst[10]
        self.stats["access_in_16"] = worst[16]
        if worst[10] > 2:
            self.fail(f"{worst[10]} readout and clear cycles of one channel in one bank within ten cycles")

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def step(self, tick_req, rx_rst):
        n = self.cycle

        # outputs of this cycle
        self.check_arr()
        self.check_rd()
        self.check_delivery()
        self.check_state()
        self.check_srd()
        ready = self.read_int("o_tog_ready")
        evt = self.read_int("o_evt")

        # state as the store showed it last cycle, then this cycle's effects
        self.apply_ops(self.ops_at.pop(n, []))
        for e in self.effects.pop(n, []):
            self.apply_effect(e)
        if n % 61 == 0:
            self.check_nz()
        req = self.srd_req.pop(n, None)
        if req is not None:
            m = self.chs[req["ch"]]
            req["want"] = {b: int(m.store[req["slot"], b + BANKS * req["hi"][b]]) for b in req["lanes"]}
            self.expect_srd[n + 1] = req

        # a tick driven now enters the design next cycle and samples the flags as they stand now
        nzany = [(m.store != 0).any(axis=1) for m in self.chs]

        # read back a newly settled group after each event, and clear around
        # one event in eight so that the uncorrectable flag is seen clear
        for ch in range(self.num_ch):
            if (evt >> ch) & 1:
                settled = (self.chs[ch].arr - 1) % SLOTS
                for h in range(11):
                    self.sweeps.append(("rd", ch, settled, h))
        for ch, m in enumerate(self.chs):
            if m.chain and m.evt_ticks == 60 and self.rng.random() < 0.4 and not self.sweeps:
                for d in (1, 2):
                    slot = (m.arr + d) % SLOTS
                    self.protect[(ch, slot)] = m.narr
                    for h in range(11):
                        self.sweeps.append(("clr", ch, slot, h))

        # inputs of this cycle
        self.store_read()
        ops_in = {}
        self.ops_at[n + IN_REG + 1] = self.store_ops(ops_in)
        for name, value in ops_in.items():
            self.drive("i_" + name, value)
        self.toggles(ready)

        if rx_rst != self.rx_rst:
            for ch in range(self.num_ch):
                if (rx_rst >> ch) & 1 and not (self.rx_rst >> ch) & 1:
                    m = self.chs[ch]
                    m.chain = False
                    m.drain = False
                    m.held = None
                    self.zero_at[ch] = n + IN_REG + 1
                    self.rst_at[ch] = n
            self.rx_rst = rx_rst
            self.drive("i_rx_rst", rx_rst)

        if tick_req is None:
            self.drive("i_valid", 0)
        else:
            ch, live, sf_pos, epoch = tick_req
            info = self.rng.getrandbits(INFO_BITS)
            self.recent_slots.append((ch, self.chs[ch].arr))
            self.tick(ch, live, sf_pos, epoch, info, nzany)
            self.recent_slots.append((ch, self.chs[ch].arr))
            self.drive("i_valid", 1)
            self.drive("i_tag_live", int(live))
            self.drive("i_tag_ch", ch)
            self.drive("i_tag_sf_pos", sf_pos)
            self.drive("i_tag_epoch", epoch)
            self.dut.i_info.value = info
            self.zero_at.pop(ch, None)
        while len(self.recent_slots) > 20:
            self.recent_slots.popleft()
        self.cycle += 1


# -----------------------------------------------------------------------------
# Channel scripts
# -----------------------------------------------------------------------------
class Script:
    """Tag sequence of one channel: idle, live chain, loss of frame, soft reset."""

    def __init__(self, steps, sf_pos, epoch):
        self.steps = deque(steps)
        self.sf_pos = sf_pos
        self.epoch = epoch
        self.live = False
        self.count = 0
        self.plan = deque()
        self.done = False

    def advance(self):
        """Per cycle: whether the channel may tick, and its soft reset."""
        if self.plan:
            return False, self.plan.popleft()
        return not self.done, False

    def next_tag(self):
        while self.count == 0:
            if not self.steps:
                self.done = True
                return None
            kind, count = self.steps.popleft()
            self.count = count
            if kind == "live":
                # lock at a new marker: the superframe restarts at position 0
                self.epoch = (self.epoch + 1) % 16
                self.sf_pos = 0
                self.live = True
            elif kind == "idle":
                if self.live:
                    self.epoch = (self.epoch + 1) % 16
                self.live = False
            elif kind == "rxrst":
                # quiet cycles around the reset so no tick of the channel is in S1 then
                if self.live:
                    self.epoch = (self.epoch + 1) % 16
                self.live = False
                self.epoch = (self.epoch + 1) % 16
                self.plan = deque([False] * 2 + [True] * count + [False] * 2)
                self.count = 0
                return None
        tag = (self.live, self.sf_pos, self.epoch)
        self.sf_pos = (self.sf_pos + 1) % SF_TICKS
        self.count -= 1
        return tag


async def run_bench(dut, num_ch, scripts, weights, cycles, seed):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = Bench(dut, num_ch, seed)
    for name in ("i_valid", "i_rx_rst", "i_iss_valid", "i_iss_ch", "i_iss_slot", "i_iss_lane_valid",
                 "i_iss_lane_hi", "i_clr_valid", "i_clr_ch", "i_clr_slot", "i_clr_hi", "i_upd_valid",
                 "i_upd_slot", "i_upd_hi", "i_upd_val", "i_tog_valid",
                 "i_tog_slot", "i_tog_hi", "i_tog_mask", "i_tag_live", "i_tag_ch", "i_tag_sf_pos",
                 "i_tag_epoch", "i_info", "i_mem_direct", "i_mem_tick", "i_mem_ch", "i_mem_slot",
                 "i_mem_row_valid", "i_mem_row", "i_mem_data", "i_mem_wr", "i_mem_rd", "i_mem_tag"):
        bench.drive(name, 0)
    dut.i_rst_n.value = 0
    for _ in range(4):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    rng = random.Random(seed + 1)
    for _ in range(cycles):
        await FallingEdge(dut.i_clk)
        rx_rst = 0
        ready = []
        for ch, s in enumerate(scripts):
            may, rst = s.advance()
            if may:
                ready.append(ch)
            if rst:
                rx_rst |= 1 << ch
        tick = None
        if ready and rng.random() < 0.9:
            ch = rng.choices(ready, weights=[weights[c] for c in ready])[0]
            tag = scripts[ch].next_tag()
            if tag is not None:
                tick = (ch, tag[0], tag[1], tag[2])
        bench.step(tick, rx_rst)
        if all(s.done for s in scripts) and not bench.expect_rd:
            break

    bench.check_access_rate()
    dut._log.info("coverage of the run: %s", bench.stats)
    assert bench.errors == 0, f"{bench.errors} mismatches"
    return bench


# -----------------------------------------------------------------------------
# Block memory arrival port, driven directly
# -----------------------------------------------------------------------------
# lanes valid, written and read in each step on one row triple
MEM_STEPS = (
    (0b111, 0b111, 0b000),      # rows written without a readout read
    (0b111, 0b000, 0b111),      # readout without an arrival write
    (0b001, 0b111, 0b111),      # read and write asked beyond the valid rows
    (0b000, 0b111, 0b111),      # a tick without rows
    (0b011, 0b001, 0b000),
    (0b111, 0b111, 0b111),
    (0b111, 0b000, 0b011),
)
LAT_MEM = 3 + IN_REG
MEM_SPACING = 2                 # keeps the reads of a tick off the writes of the one before


async def memory_port(dut, bench, num_ch):
    """Arrival operations straight into asb_blk_mem. Only the rows that are
    valid and read come out as valid, only rows that are valid and written are
    stored, and a written row reads back with its data and zero toggles."""
    rng = random.Random(bench.rng.random())
    bench.drive("i_valid", 0)
    bench.drive("i_tog_valid", 0)
    bench.drive("i_iss_valid", 0)
    bench.drive("i_clr_valid", 0)
    bench.drive("i_upd_valid", 0)
    for _ in range(8):
        await FallingEdge(dut.i_clk)
    bench.drive("i_mem_direct", 1)
    await FallingEdge(dut.i_clk)
    bench.cycle += 9

    ops = []
    for ch in range(num_ch):
        for slot, first in ((ch % SLOTS, 0), ((ch + 3) % SLOTS, 255), (SLOTS - 1 - ch, BLK_ROWS - 3)):
            for valid, wr, rd in MEM_STEPS:
                ops.append((ch, slot, first, valid, wr, rd))

    stored = {}
    expect = {}
    counts = {"ticks": 0, "rows_read": 0, "data_checked": 0, "writes": 0}
    cycle = 0
    while ops or expect:
        # readout of a tick driven LAT_MEM cycles ago
        e = expect.pop(cycle, None)
        tick = bench.read_int("o_rd_tick")
        if e is None:
            if tick:
                bench.fail("direct port: readout tick without an arrival tick")
        elif not tick:
            bench.fail(f"direct port: readout tick missing for {e['what']}")
        else:
            counts["ticks"] += 1
            valid = bench.read_int("o_rd_valid")
            if valid != e["valid"]:
                bench.fail(f"direct port: readout valid {valid:03b}, expected {e['valid']:03b} for {e['what']}")
            if bench.read_int("o_rd_ch") != e["ch"] or bench.read_int("o_rd_tag") != e["tag"]:
                bench.fail(f"direct port: readout channel or tag differs for {e['what']}")
            rows = bench.read_int("o_rd_row")
            data = bench.lanes(str(dut.o_rd_data.value), ROW, 3)
            tog = bench.lanes(str(dut.o_rd_tog.value), ROW, 3)
            for k, (row, want) in enumerate(e["rows"]):
                counts["rows_read"] += 1
                if (rows >> (9 * k)) & 0x1FF != row:
                    bench.fail(f"direct port: readout lane {k} row index for {e['what']}")
                if want is not None:
                    counts["data_checked"] += 1
                    if data[k] != want or tog[k] != 0:
                        bench.fail(f"direct port: lane {k} row {row} reads other data or toggles for {e['what']}")

        # next arrival tick
        if ops and cycle % MEM_SPACING == 0:
            ch, slot, first, valid, wr, rd = ops.pop(0)
            tag = rng.getrandbits(9)
            data = [rng.getrandbits(ROW) for _ in range(3)]
            what = f"ch {ch} slot {slot} rows {first}+ valid {valid:03b} write {wr:03b} read {rd:03b}"
            read = valid & rd
            expect[cycle + LAT_MEM] = {
                "ch": ch, "tag": tag, "valid": read, "what": what,
                "rows": [(first + k, stored.get((ch, slot, first + k))) for k in range(3) if (read >> k) & 1]}
            for k in range(3):
                if (valid & wr) >> k & 1:
                    stored[(ch, slot, first + k)] = data[k]
                    counts["writes"] += 1
            bench.drive("i_mem_tick", 1)
            bench.drive("i_mem_ch", ch)
            bench.drive("i_mem_slot", slot)
            bench.drive("i_mem_row_valid", valid)
            bench.drive("i_mem_row", sum((first + k) << (9 * k) for k in range(3)))
            bench.drive("i_mem_data", sum(d << (ROW * k) for k, d in enumerate(data)))
            bench.drive("i_mem_wr", wr)
            bench.drive("i_mem_rd", rd)
            bench.drive("i_mem_tag", tag)
        else:
            bench.drive("i_mem_tick", 0)
        await FallingEdge(dut.i_clk)
        cycle += 1
        bench.cycle += 1

    dut._log.info("direct block memory port: %s", counts)
    assert bench.errors == 0, f"{bench.errors} mismatches on the direct block memory port"
    assert counts["ticks"] == num_ch * 3 * len(MEM_STEPS)
    return counts


@cocotb.test()
async def test_arrival(dut):
    """Whole blocks on random channels, restarts, drains and soft resets."""
    num_ch = len(dut.o_evt)
    seed = int(os.environ.get("SYN_SEED", "7"))
    if num_ch == 1:
        # one channel through ten blocks, a loss of frame with a drain, a
        # restart that reads stale blocks, and B(0) and B(1) undelivered
        scripts = [Script([("idle", 40), ("live", 2300), ("idle", 260), ("live", 2120),
                           ("rxrst", 6), ("idle", 30)], sf_pos=1490, epoch=1)]
        weights = [1]
        cycles = 6000
    else:
        # channel 0 reaches delivery; the others restart, lose frame and
        # take a soft reset while channel 0 runs on
        scripts = [
            Script([("idle", 10), ("live", 2120)], sf_pos=1520, epoch=3),
            Script([("idle", 25), ("live", 500), ("idle", 40), ("live", 430)], sf_pos=1500, epoch=9),
            Script([("idle", 5), ("live", 460), ("rxrst", 8), ("idle", 20), ("live", 450)], sf_pos=1525, epoch=14),
            Script([("idle", 60), ("live", 700)], sf_pos=7, epoch=0),
        ]
        weights = [6, 2, 2, 2]
        cycles = 6500
    cycles = int(os.environ.get("SYN_CYCLES", cycles))
    bench = await run_bench(dut, num_ch, scripts, weights, cycles, seed)
    s = bench.stats
    assert s["events"] >= (9 if num_ch == 1 else 12), "too few block events"
    assert s["rd_checked"] > 0 and s["tog_nonzero"] > 0, "readout not exercised"
    assert s["uncorr0"] > 0 and s["uncorr1"] > 0, "uncorrectable flag not seen both ways"
    assert s["deliver_rows"] > 0, "no delivered rows"
    assert s["tog_back_to_back"] > 0, "no toggle requests presented back to back"
    if num_ch > 1:
        assert s["upd_shared_bank"] > 0, "no updates of two channels in one bank and cycle"
        assert s["tog_beside_other"] > 0, "no toggle taken while another channel read or cleared the bank"
    if num_ch == 1:
        assert s["drain_rows"] > 0, "no drain after loss of frame"
    counts = await memory_port(dut, bench, num_ch)
    assert counts["data_checked"] == num_ch * 3 * 9


@cocotb.test()
async def test_relock_drain(dut):
    """Loss of frame at a superframe start while a block is delivered, and a
    restart at the next tick of the channel, before row 509 of that block has
    been read. The block must finish with its own rows at its own tick, and
    the first block the new chain delivers must start afresh."""
    num_ch = len(dut.o_evt)
    seed = int(os.environ.get("SYN_SEED", "7"))
    # three superframes in delivery, a missed marker, then a lock on the next tick
    relock = [("idle", 4), ("live", 3 * SF_TICKS), ("idle", 1), ("live", 2 * SF_TICKS + 300)]
    if num_ch == 1:
        scripts = [Script(relock, sf_pos=0, epoch=2)]
        weights = [1]
        cycles = 9600
    else:
        # the other channels run their own chains, and take the cycles
        # between the ticks of channel 0 at random
        scripts = [
            Script(relock, sf_pos=0, epoch=2),
            Script([("idle", 30), ("live", 1700)], sf_pos=1400, epoch=5),
            Script([("idle", 50), ("live", 600), ("idle", 1), ("live", 900)], sf_pos=1529, epoch=11),
            Script([("idle", 70), ("live", 1200)], sf_pos=800, epoch=0),
        ]
        weights = [8, 1, 1, 1]
        cycles = 15000
    cycles = int(os.environ.get("SYN_CYCLES", cycles))
    bench = await run_bench(dut, num_ch, scripts, weights, cycles, seed)
    s = bench.stats
    assert scripts[0].done, "channel 0 did not reach the end of its script"
    assert s.get("drain_restart", 0) >= 1, "no restart met a block in delivery"
    assert s.get("held_rows", 0) >= 1, "no row of the block in delivery was due after the restart"
    assert s.get("whole_blocks", 0) >= 8, "too few whole blocks delivered"


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
SOURCES = [
    "asb_pkg.sv",
    "asb_syn_pkg.sv",
    "lib/asb_ram_sp.sv",
    "sim/fakeram7_256x256.sv",
    "sim/fakeram7_64x256.sv",
    "asb_syn_bank.sv",
    "asb_syn_store.sv",
    "asb_syn_calc.sv",
    "asb_syn_emit.sv",
    "asb_syn.sv",
    "asb_blk_mem_tog.sv",
    "asb_blk_mem.sv",
]
HERE = Path(__file__).resolve().parent


def _results(path):
    tests = failures = 0
    for case in ET.parse(path).getroot().iter("testcase"):
        tests += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failures += 1
    return tests, failures


def _run(num_ch, test="test_arrival"):
    """Build with a Verilator-compatible compiler and run one cocotb test.

    ASB_VERILATE names the compiler command (default verilator), and
    VERILATOR_ARGS adds options, such as --trace.
    """
    import cocotb_tools.config as cfg
    import find_libpython
    from asb_paths import build_dir, coverage_args, rtl_dir

    compiler = shlex.split(os.environ.get("ASB_VERILATE", "verilator"))
    tag = "_".join(Path(word).name for word in compiler)
    work = build_dir(f"syn/{tag}_ch{num_ch}" + ("" if test == "test_arrival" else f"_{test}"))
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    seed = int(os.environ.get("SYN_SEED", "7"))
    env = dict(os.environ)
    env.update({
        "COCOTB_TEST_MODULES": "test_syn",
        "COCOTB_TEST_FILTER": f"{test}$",
        "COCOTB_TOPLEVEL": "tb_syn",
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_RESULTS_FILE": str(work / "results.xml"),
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": ";".join([find_libpython.find_libpython(), cfg.pygpi_entry_point()]),
        "PYTHONPATH": os.pathsep.join([str(HERE)] + sys.path),
        "SYN_SEED": str(seed),
    })
    log_path = work / "run.log"
    with open(log_path, "w") as log:
        cmd = compiler + [
            "-cc", "--exe", "--vpi", "--public-flat-rw", "--assert", "-Mdir", str(work),
            "--top-module", "tb_syn", "--prefix", "Vtop", "-o", "tb_syn", "--unroll-count", "4",
            "--x-assign", "unique", "--x-initial", "unique", f"-GNUM_CH={num_ch}",
            "-LDFLAGS", f"-Wl,-rpath,{cfg.libs_dir} -L{cfg.libs_dir} -lcocotbvpi_verilator",
            str(cfg.share_dir / "lib" / "verilator" / "verilator.cpp"),
        ]
        cmd += coverage_args() + shlex.split(os.environ.get("VERILATOR_ARGS", ""))
        cmd += [str(rtl_dir() / f) for f in SOURCES] + [str(HERE / "tb_syn.sv"), str(HERE / "asb_blk_mem_tog_chk.sv")]
        subprocess.run(cmd, check=True, stdout=log, stderr=subprocess.STDOUT)
        subprocess.run(["make", "-j", str(min(4, len(os.sched_getaffinity(0)))), "-C", str(work), "-f", "Vtop.mk",
                        "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"],
                       check=True, stdout=log, stderr=subprocess.STDOUT)
        run = [str(work / "tb_syn"), "+verilator+rand+reset+2", f"+verilator+seed+{seed}",
               f"+verilator+coverage+file+{work / 'coverage_syn.dat'}"]
        proc = subprocess.run(run, cwd=work, env=env, stdout=log, stderr=subprocess.STDOUT)
    results = work / "results.xml"
    assert results.exists(), f"no results file, see {log_path}"
    tests, failures = _results(results)
    assert tests == 1 and failures == 0, f"{failures} of {tests} failed, see {log_path}"
    assert proc.returncode == 0, f"simulator exit code {proc.returncode}, see {log_path}"


def test_syn_ch1():
    _run(1)


def test_syn_ch4():
    _run(4)


def test_syn_relock_ch1():
    _run(1, "test_relock_drain")


def test_syn_relock_ch4():
    _run(4, "test_relock_drain")
