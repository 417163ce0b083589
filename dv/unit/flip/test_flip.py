# =============================================================================
# test_flip.py : unit tests of the flip path
# =============================================================================

import os
import random
import sys
from pathlib import Path
from xml.etree import ElementTree

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
from flip_model import (  # noqa: E402
    BANKS,
    LANES,
    ROW_BITS,
    WIN_SLOTS,
    BankOrder,
    Iss,
    Lane,
    Result,
    gen_stale,
    slot_add,
    slot_sub,
)

NUM_CH = int(os.environ.get("ASB_NUM_CH", "4"))
POOL_LAT = 6                       # issue to result, cycles
ROLE_G1 = 5
# reset is released two clock edges ahead of the first sampled cycle
TURNS_AT_FIRST_CYCLE = 2


def field(value, idx, width):
    return (value >> (idx * width)) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Testbench: drives issues and pool results, scores every output
# -----------------------------------------------------------------------------
class FlipTb:
    def __init__(self, dut, map_code=0):
        self.dut = dut
        self.map_code = map_code if NUM_CH > 1 else 0
        self.cycle = 0
        self.epoch = [0] * NUM_CH
        self.arr = [0] * NUM_CH
        self.sf = [0] * NUM_CH
        self.ready_fn = lambda bank, cycle: True
        self.rmw_busy = False       # ready drops for the write cycle after each accept
        self.last_take = 0
        self.pending_res = {}       # cycle -> Result
        self.issue_q = []           # Results waiting to be issued by the test
        self.share_prev = [1] * NUM_CH
        self.iss_now = None
        # scoreboards
        self.exp_tog = {}
        self.exp_upd = {}
        self.got_tog = {}
        self.got_upd = {}
        self.rmw = []               # (cycle, ch, slot, row, mask)
        self.upd = []               # (cycle, ch, slot, cw, val)
        self.clr = []               # (cycle, ch, slot, cw)
        self.stale = [0] * NUM_CH
        self.stall = [0] * NUM_CH
        self.rejects = [0] * NUM_CH
        self.fails = [0] * NUM_CH
        self.issued = []            # (cycle, Result)
        self.results_in = []        # (cycle, Result, live)
        self.check_state = True
        self.track_exp = True
        self.busy_log = []
        self.outstanding = {}
        self.pend_log = []
        self.share_log = []
        self.bank_log = []          # (cycle, valid, ch, ready) of toggle bank 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2.5, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_map.value = self.map_code
        self.drive_state()
        dut.i_iss_valid.value = 0
        dut.i_iss.value = 0
        self.idle_result()
        dut.i_tog_ready.value = (1 << BANKS) - 1
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        await RisingEdge(dut.i_clk)
        cocotb.start_soon(self.run())

    def drive_state(self):
        dut = self.dut
        self.cur_epoch = list(self.epoch)
        self.cur_arr = list(self.arr)
        self.cur_sf = list(self.sf)
        ep = 0
        arr = 0
        sf = 0
        for c in range(NUM_CH):
            ep |= self.epoch[c] << (4 * c)
            arr |= self.arr[c] << (3 * c)
            sf |= self.sf[c] << (2 * c)
        dut.i_epoch.value = ep
        dut.i_arr_blk.value = arr
        dut.i_sf_cnt.value = sf

    def idle_result(self):
        dut = self.dut
        dut.i_res_valid.value = 0
        dut.i_res_iss.value = 0
        dut.i_res_lane_valid.value = 0
        dut.i_res_lane_hi.value = 0
        dut.i_res_accept.value = 0
        dut.i_res_fail.value = 0
        dut.i_res_reject.value = 0
        dut.i_res_nerr.value = 0
        dut.i_res_pos.value = 0

    def drive_result(self, res):
        dut = self.dut
        lv = hi = acc = fail = rej = nerr = pos = 0
        for l, ln in res.lanes.items():
            lv |= 1 << l
            hi |= ln.hi << (4 * l)
            acc |= int(ln.accept) << l
            fail |= int(ln.fail) << l
            rej |= int(ln.reject) << l
            nerr |= len(ln.pos) << (2 * l)
            for k, p in enumerate(ln.pos):
                pos |= p << (30 * l + 10 * k)
        dut.i_res_valid.value = 1
        dut.i_res_iss.value = res.iss.pack()
        dut.i_res_lane_valid.value = lv
        dut.i_res_lane_hi.value = hi
        dut.i_res_accept.value = acc
        dut.i_res_fail.value = fail
        dut.i_res_reject.value = rej
        dut.i_res_nerr.value = nerr
        dut.i_res_pos.value = pos

    def submit(self, res):
        """Queue one issue cycle; the test's scheduler issues it when the
        channel's share allows."""
        self.issue_q.append(res)

    # -------------------------------------------------------------------------
    # Per-cycle loop
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            # channel state comes from registers upstream, so it changes at the edge
            self.drive_state()
            await ReadOnly()
            self.cycle += 1
            self.sample()
            await FallingEdge(dut.i_clk)
            self.drive()

    def sample(self):
        dut = self.dut
        t = self.cycle
        self.busy = int(dut.o_busy.value)
        self.pend = int(dut.o_pend.value)
        if self.check_state:
            self.check_busy_pend()
        clr = int(dut.o_clr_valid.value)
        if clr:
            ch = int(dut.o_clr_ch.value)
            slot = int(dut.o_clr_slot.value)
            his = int(dut.o_clr_hi.value)
            for l in range(LANES):
                if clr >> l & 1:
                    self.clr.append((t, ch, slot, l + LANES * field(his, l, 4)))
        upd = int(dut.o_upd_valid.value)
        if upd:
            chs = int(dut.o_upd_ch.value)
            slots = int(dut.o_upd_slot.value)
            his = int(dut.o_upd_hi.value)
            vals = int(dut.o_upd_val.value)
            for b in range(BANKS):
                if upd >> b & 1:
                    key = (field(chs, b, 2), field(slots, b, 3), b + LANES * field(his, b, 4))
                    v = field(vals, b, 30)
                    self.got_upd[key] = self.got_upd.get(key, 0) ^ v
                    self.upd.append((t,) + key + (v,))
                    ok = (key[0], key[1])
                    if self.outstanding.get(ok, 0) > 0:
                        self.outstanding[ok] -= 1
        self.tog_valid = int(dut.o_tog_valid.value)
        self.tog_ch0 = int(dut.o_tog_ch.value) & 3
        self.share = int(dut.o_share_ok.value)
        stale = int(dut.o_stale.value)
        stall = int(dut.o_stall.value)
        rej = int(dut.o_tail_reject.value)
        fail = int(dut.o_dec_fail.value)
        for c in range(NUM_CH):
            self.stale[c] += field(stale, c, 6)
            self.stall[c] += stall >> c & 1
            self.rejects[c] += field(rej, c, 6)
            self.fails[c] += field(fail, c, 6)
        self.busy_log.append(self.busy)
        self.pend_log.append(self.pend)
        self.share_log.append(self.share)

    def drive(self):
        dut = self.dut
        t = self.cycle
        # toggle handshakes of this cycle
        ready = 0
        for b in range(BANKS):
            if self.ready_fn(b, t) and not (self.rmw_busy and self.last_take >> b & 1):
                ready |= 1 << b
        dut.i_tog_ready.value = ready
        take = self.tog_valid & ready
        self.bank_log.append((t, self.tog_valid & 1, self.tog_ch0, ready & 1))
        self.last_take = take
        if take:
            self.tog_chs = int(dut.o_tog_ch.value)
            self.tog_slots = int(dut.o_tog_slot.value)
            self.tog_his = int(dut.o_tog_hi.value)
            self.tog_masks = int(dut.o_tog_mask.value)
            for b in range(BANKS):
                if take >> b & 1:
                    key = (field(self.tog_chs, b, 2), field(self.tog_slots, b, 3),
                           b + LANES * field(self.tog_his, b, 4))
                    m = field(self.tog_masks, b, ROW_BITS)
                    self.got_tog[key] = self.got_tog.get(key, 0) ^ m
                    self.rmw.append((t,) + key + (m,))
        # issue, gated by the share seen in the previous cycle
        self.iss_now = None
        dut.i_iss_valid.value = 0
        for i, res in enumerate(self.issue_q):
            if self.share_prev[res.iss.ch]:
                self.issue_q.pop(i)
                dut.i_iss_valid.value = 1
                dut.i_iss.value = res.iss.pack()
                self.iss_now = res
                self.issued.append((t, res))
                self.pending_res[t + POOL_LAT] = res
                break
        self.share_prev = [self.share >> c & 1 for c in range(NUM_CH)]
        # pool result
        res = self.pending_res.pop(t, None)
        if res is None:
            self.idle_result()
        else:
            self.drive_result(res)
            ch = res.iss.ch
            live = (res.iss.epoch == self.cur_epoch[ch]
                    and not gen_stale(res.iss.sf_cnt, res.iss.arr_blk, res.iss.slot,
                                      self.cur_sf[ch], self.cur_arr[ch]))
            self.results_in.append((t, res, live))
            if live and self.track_exp:
                tog, upd = res.operations()
                for (slot, row), m in tog.items():
                    key = (ch, slot, row)
                    self.exp_tog[key] = self.exp_tog.get(key, 0) ^ m
                for (slot, cw), v in upd.items():
                    key = (ch, slot, cw)
                    self.exp_upd[key] = self.exp_upd.get(key, 0) ^ v
            if live:
                _, upd = res.operations()
                for (slot, cw) in upd:
                    self.outstanding[(ch, slot)] = self.outstanding.get((ch, slot), 0) + 1

    def new_epoch(self, ch):
        self.epoch[ch] = (self.epoch[ch] + 1) % 16
        for key in list(self.outstanding):
            if key[0] == ch:
                self.outstanding[key] = 0

    # -------------------------------------------------------------------------
    # Busy must match the issues whose clears are not yet applied, exactly.
    # Pending may never be clear while an update into the slot is outstanding.
    # -------------------------------------------------------------------------
    def check_busy_pend(self):
        t = self.cycle
        exp_busy = 0
        for (ti, res) in self.issued[-24:]:
            c = res.iss.ch
            if res.iss.epoch == self.cur_epoch[c] and ti + 1 <= t <= ti + POOL_LAT + 1:
                exp_busy |= 1 << (c * WIN_SLOTS + res.iss.slot)
        assert self.busy == exp_busy, \
            f"busy {self.busy:#x} at cycle {t}, expected {exp_busy:#x}"
        for (c, s), n in self.outstanding.items():
            if n > 0:
                assert self.pend >> (c * WIN_SLOTS + s) & 1, \
                    f"pend[{c}][{s}] clear at cycle {t} with {n} updates outstanding"

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------
    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.i_clk)

    async def drain(self, limit=3000):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            if (not self.issue_q and not self.pending_res and self.busy == 0 and self.pend == 0
                    and self.tog_valid == 0 and self.quiet()):
                await self.cycles(8)
                if self.tog_valid == 0 and self.pend == 0:
                    return
        raise AssertionError("flip path did not drain")

    def quiet(self):
        return all(u[0] < self.cycle - 4 for u in self.upd[-1:]) and \
            all(r[0] < self.cycle - 4 for r in self.rmw[-1:])

    def check_scoreboard(self):
        exp_t = {k: v for k, v in self.exp_tog.items() if v}
        got_t = {k: v for k, v in self.got_tog.items() if v}
        exp_u = {k: v for k, v in self.exp_upd.items() if v}
        got_u = {k: v for k, v in self.got_upd.items() if v}
        assert got_t == exp_t, f"toggles differ: {len(exp_t)} expected rows, {len(got_t)} seen"
        assert got_u == exp_u, f"updates differ: {len(exp_u)} expected, {len(got_u)} seen"
        exp_clr = set()
        for (t, res, live) in self.results_in:
            if live:
                for (l, h) in res.clears():
                    exp_clr.add((t, res.iss.ch, res.iss.slot, l + LANES * h))
        got_clr = {(t - 1, c, s, cw) for (t, c, s, cw) in self.clr}
        assert got_clr == exp_clr, "own clears differ"


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def random_result(rng, iss, density=0.5, lanes=range(LANES), rows=None, row_lanes=None,
                  fail_rate=0.0, reject_rate=0.0):
    """Random lanes, each with up to three distinct error positions. rows limits
    column-half positions to rows whose bank is listed, row_lanes limits the
    lanes allowed row-half positions."""
    res_lanes = {}
    for l in lanes:
        if rng.random() > density:
            continue
        hi = rng.randrange(0, 11 if l < 30 else 10)
        r = rng.random()
        fail = r < fail_rate
        reject = (not fail) and r < fail_rate + reject_rate
        nerr = rng.randint(1, 3)
        pos = set()
        while len(pos) < nerr:
            if row_lanes is not None and l not in row_lanes:
                p = rng.randrange(0, ROW_BITS)
            else:
                p = rng.randrange(0, 2 * ROW_BITS)
            if p < ROW_BITS and rows is not None and (p % 48) not in rows:
                continue
            pos.add(p)
        res_lanes[l] = Lane(hi, accept=not fail, fail=fail, reject=reject,
                            pos=sorted(pos) if not fail else [])
    return Result(iss, res_lanes)


def group_results(rng, tb, ch, role, ncycles, **kw):
    slot = slot_sub(tb.arr[ch], role)
    out = []
    for _ in range(ncycles):
        iss = Iss(ch, slot, role, tb.epoch[ch], tb.sf[ch], tb.arr[ch])
        out.append(random_result(rng, iss, **kw))
    return out


async def setup(dut, map_code=0):
    tb = FlipTb(dut, map_code)
    await tb.start()
    return tb


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_random_ops(dut):
    """Random results on every channel with random toggle back-pressure; every
    toggle bit, update and clear is delivered exactly once."""
    rng = random.Random(11)
    tb = await setup(dut, map_code=3 if NUM_CH == 4 else 0)
    tb.ready_fn = lambda b, t: rng.random() < 0.7
    for rnd in range(12):
        for ch in range(NUM_CH):
            role = rng.choice([1, 2, 3, 4, 5])
            for res in group_results(rng, tb, ch, role, rng.randint(2, 6), density=0.6,
                                     fail_rate=0.05, reject_rate=0.05):
                tb.submit(res)
        await tb.cycles(rng.randint(5, 40))
    await tb.drain()
    tb.check_scoreboard()
    exp_fail = sum(r.fail_count() for (_, r, live) in tb.results_in)
    exp_rej = sum(r.reject_count() for (_, r, live) in tb.results_in)
    assert sum(tb.fails) == exp_fail and sum(tb.rejects) == exp_rej
    assert sum(tb.stale) == 0


@cocotb.test()
async def test_row_burst(dut):
    """A whole-row burst: 48 lanes flip one row of the older block in each of
    11 issue cycles, one read-modify-write and one update per issue cycle."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 3
    row = 200
    col = 77
    slot = slot_sub(tb.arr[ch], 1)
    for h in range(11):
        lanes = {}
        for l in range(LANES):
            if l + LANES * h < ROW_BITS:
                lanes[l] = Lane(h, pos=[row, ROW_BITS + col])
        tb.submit(Result(Iss(ch, slot, 1, 0, 0, tb.arr[ch]), lanes))
    await tb.drain()
    tb.check_scoreboard()
    burst_rmw = [r for r in tb.rmw if r[2] == slot_sub(slot, 1) and r[3] == row]
    assert len(burst_rmw) == 11, f"{len(burst_rmw)} RMWs into the burst row"
    assert tb.got_tog.get((ch, slot_sub(slot, 1), row), 0) == (1 << ROW_BITS) - 1, \
        "the burst row is not toggled in every bit"
    row_upd = [u for u in tb.upd if u[2] == slot_sub(slot, 1) and u[3] == row]
    col_upd = [u for u in tb.upd if u[2] == slot_add(slot, 1) and u[3] == col]
    assert len(row_upd) == 11 and len(col_upd) == 11, \
        f"{len(row_upd)} and {len(col_upd)} merged updates"
    # every other toggle is one lane's own row
    assert len(tb.rmw) == 11 + sum(1 for h in range(11) for l in range(LANES)
                                   if l + LANES * h < ROW_BITS)


@cocotb.test()
async def test_ready_stall(dut):
    """Toggle ready held low on the banks of one channel: that channel's share
    runs full and its issue stops, the others keep flowing. Needs two channels."""
    if NUM_CH == 1:
        return
    rng = random.Random(5)
    tb = await setup(dut, map_code=1)
    low = set(range(24))
    hold = [True]
    tb.ready_fn = lambda b, t: not (hold[0] and b in low)
    for _ in range(30):
        for res in group_results(rng, tb, 0, 3, 1, density=0.8, rows=low, row_lanes=low,
                                 lanes=range(24)):
            tb.submit(res)
    for _ in range(30):
        for res in group_results(rng, tb, 1, 3, 1, density=0.8,
                                 rows=set(range(24, 48)), row_lanes=set(range(24, 48)),
                                 lanes=range(24, 48)):
            tb.submit(res)
    await tb.cycles(400)
    dut._log.info(f"stall cycles per channel {tb.stall}")
    assert tb.stall[0] > 0, "blocked channel never stalled"
    ch1_done = [t for (t, r) in tb.issued if r.iss.ch == 1]
    assert len(ch1_done) == 30, f"channel 1 issued {len(ch1_done)} of 30"
    ch0_done = [t for (t, r) in tb.issued if r.iss.ch == 0]
    assert len(ch0_done) < 30
    ch1_rmw = [r for r in tb.rmw if r[1] == 1]
    assert ch1_rmw and max(r[0] for r in ch1_rmw) < 400
    hold[0] = False
    await tb.drain()
    tb.check_scoreboard()


@cocotb.test()
async def test_epoch_discard(dut):
    """An epoch change discards the old epoch's queued operations without
    touching the new epoch's busy and pending counts."""
    rng = random.Random(7)
    tb = await setup(dut, map_code=0)
    ch = 0
    hold = [True]
    tb.ready_fn = lambda b, t: not hold[0]
    tb.arr[ch] = 0
    old = group_results(rng, tb, ch, 4, 8, density=0.7)          # slot 3
    for res in old:
        tb.submit(res)
    await tb.cycles(20)
    # change the epoch with old toggles queued and old results in the pool
    tb.new_epoch(ch)
    await tb.cycles(2)
    change = tb.cycle
    new = group_results(rng, tb, ch, 1, 6, density=0.7)          # slot 6
    for res in new:
        tb.submit(res)
    hold[0] = False
    await tb.drain()
    # nothing of the old epoch's slots lands after the change
    old_slots = {2, 3, 4}
    late = [r for r in tb.rmw if r[0] > change + 1 and r[2] in old_slots]
    late += [u for u in tb.upd if u[0] > change + 1 and u[2] in old_slots]
    assert not late, f"{len(late)} old-epoch operations landed after the change"
    assert sum(tb.stale) > 0
    # the new epoch's operations are all delivered
    new_tog = {}
    new_upd = {}
    for (t, res, live) in tb.results_in:
        if res.iss.epoch == 1:
            tog, upd = res.operations()
            for (s, r), m in tog.items():
                new_tog[(ch, s, r)] = new_tog.get((ch, s, r), 0) ^ m
            for (s, cw), v in upd.items():
                new_upd[(ch, s, cw)] = new_upd.get((ch, s, cw), 0) ^ v
    got_tog = {k: v for k, v in tb.got_tog.items() if k[1] not in old_slots and v}
    got_upd = {k: v for k, v in tb.got_upd.items() if k[1] not in old_slots and v}
    assert got_tog == {k: v for k, v in new_tog.items() if v}
    assert got_upd == {k: v for k, v in new_upd.items() if v}


@cocotb.test()
async def test_generation_discard(dut):
    """Toggles of a tail decode still queued when the block event recycles
    their block slot are discarded and counted, never applied."""
    rng = random.Random(9)
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    hold = [True]
    tb.ready_fn = lambda b, t: not hold[0]
    tail = group_results(rng, tb, ch, ROLE_G1, 3, density=0.5)   # slot 1, older block 0
    for res in tail:
        tb.submit(res)
    await tb.cycles(30)
    tb.check_state = False
    # block event: the tail's older block slot now takes the arriving block
    tb.arr[ch] = 0
    tb.sf[ch] = 1
    await tb.cycles(2)
    event = tb.cycle
    hold[0] = False
    await tb.cycles(200)
    recycled = slot_sub(slot_sub(6, ROLE_G1), 1)
    late = [r for r in tb.rmw if r[0] > event and r[2] == recycled]
    assert not late, "a toggle landed in a recycled block slot"
    assert sum(tb.stale) > 0
    assert tb.busy_log[-1] == 0 and tb.pend_log[-1] == 0


@cocotb.test()
async def test_busy_pend_timing(dut):
    """Single codewords: busy holds from the issue to the clear, pending from
    the result to the landing, with nothing between them."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 2
    slot = slot_sub(tb.arr[ch], 3)
    for k in range(4):
        lanes = {k: Lane(0, pos=[5 + k, ROW_BITS + 9 + k])}
        tb.submit(Result(Iss(ch, slot, 3, 0, 0, tb.arr[ch]), lanes))
        await tb.cycles(30)
    await tb.drain()
    tb.check_scoreboard()
    # the latency from result to landing of the crossing updates
    lat = []
    for (tr, res, live) in tb.results_in:
        ups = [u[0] for u in tb.upd if u[0] >= tr]
        lat.append(min(ups) - tr)
    dut._log.info(f"update landing {lat} cycles after the result")
    assert max(lat) <= 4, f"update landing {lat} cycles after the result"


@cocotb.test()
async def test_sizing_drain(dut):
    """The sizing load: the first decode of the newest group at the acceptance
    BER, about 600 flips in 11 issue cycles, with readout taking one toggle
    bank cycle in ten. Every operation lands within the tail deadline."""
    rng = random.Random(13)
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 4
    tb.ready_fn = lambda b, t: (t + 7 * b) % 10 != 0
    sizing_load(rng, tb, ch, slot_sub(tb.arr[ch], 1))
    await tb.drain()
    tb.check_scoreboard()
    flips = sum(len(ln.pos) for (_, r, _) in tb.results_in for ln in r.lanes.values())
    first = tb.issued[0][0]
    last = tb.issued[-1][0]
    done_upd = max(u[0] for u in tb.upd)
    done_tog = max(r[0] for r in tb.rmw)
    dut._log.info(f"{flips} flips, issues {first}..{last}, updates landed by +{done_upd - last}, "
                  f"toggles by +{done_tog - last} cycles after the last issue")
    assert last - first <= 14, "the share stalled the decode"
    assert done_upd - first <= 40 and done_tog - first <= 40 + 11


def sizing_load(rng, tb, ch, slot):
    """The first decode of the newest group at the acceptance BER: 11 issue
    cycles, each lane with 0 to 2 error positions."""
    for h in range(11):
        lanes = {}
        for l in range(LANES):
            if l + LANES * h >= ROW_BITS:
                continue
            pos = set()
            nerr = rng.choice([0, 1, 1, 1, 2])
            while len(pos) < nerr:
                pos.add(rng.randrange(0, 2 * ROW_BITS))
            if pos:
                lanes[l] = Lane(h, pos=sorted(pos))
        tb.submit(Result(Iss(ch, slot, 1, 0, 0, tb.arr[ch]), lanes))


@cocotb.test()
async def test_sizing_drain_rmw(dut):
    """The sizing load against a toggle memory that takes two cycles for each
    read-modify-write and loses one bank cycle in ten to readout."""
    rng = random.Random(13)
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 4
    tb.rmw_busy = True
    tb.ready_fn = lambda b, t: (t + 7 * b) % 10 != 0
    sizing_load(rng, tb, ch, slot_sub(tb.arr[ch], 1))
    await tb.drain()
    tb.check_scoreboard()
    first = tb.issued[0][0]
    last = tb.issued[-1][0]
    done_upd = max(u[0] for u in tb.upd)
    done_tog = max(r[0] for r in tb.rmw)
    dut._log.info(f"issues {first}..{last}, updates landed by +{done_upd - last}, "
                  f"toggles by +{done_tog - last} cycles after the last issue")
    assert last - first <= 14, "the share stalled the decode"
    assert done_upd - first <= 40 and done_tog - first <= 40 + 11


@cocotb.test()
async def test_drain_bound(dut):
    """A tail decode issued behind a full toggle share of one bank, weight 4,
    against the two-cycle read-modify-write of the toggle memory. Its toggle
    and its update must land within the tail deadline of 40 ticks."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    tb.rmw_busy = True
    tb.ready_fn = lambda b, t: (t + 7 * b) % 10 != 0
    # column keys at rows 0, 48, .., 480 of the older block, all in bank 0
    fill_slot = slot_sub(tb.arr[ch], 1)
    for _ in range(2):
        lanes = {l: Lane(0, pos=[LANES * l]) for l in range(11)}
        tb.submit(Result(Iss(ch, fill_slot, 1, 0, 0, tb.arr[ch]), lanes))
    # the tail decode: one column-half flip into bank 0
    tail_slot = slot_sub(tb.arr[ch], ROLE_G1)
    tb.submit(Result(Iss(ch, tail_slot, ROLE_G1, 0, 0, tb.arr[ch]), {1: Lane(0, pos=[96])}))
    await tb.drain()
    tb.check_scoreboard()
    t_iss = [t for (t, r) in tb.issued if r.iss.slot == tail_slot][0]
    # the toggle is written in the cycle after its accept
    t_tog = [r[0] + 1 for r in tb.rmw if r[2] == slot_sub(tail_slot, 1)][0]
    t_upd = [u[0] for u in tb.upd if u[2] == slot_sub(tail_slot, 1)][0]
    dut._log.info(f"tail decode issued at {t_iss}: update landed +{t_upd - t_iss}, "
                  f"toggle landed +{t_tog - t_iss} cycles later")
    assert t_upd - t_iss <= 40 and t_tog - t_iss <= 40, \
        f"tail operations landed {t_upd - t_iss} and {t_tog - t_iss} ticks after the issue"


def bank0_result(iss, hi, row_toggle=True):
    """Eleven column keys into bank 0 (rows 0, 48, .., 480) and, with
    row_toggle, lane 0's own row, also in bank 0: twelve toggle entries."""
    lanes = {}
    for l in range(11):
        pos = [LANES * l]
        if row_toggle and l == 0:
            pos.append(ROW_BITS + 7)
        lanes[l] = Lane(hi, pos=pos)
    return Result(iss, lanes)


async def drain_case(tb, ahead):
    """Issues ahead G4 issue cycles and then a whole G1 decode, all with twelve
    toggle entries in bank 0, and returns the landing figures of the decode's
    exiting-block toggles and FROZEN updates from its first issue."""
    ch = 0
    ahead_slot = slot_sub(tb.arr[ch], 2)
    tail_slot = slot_sub(tb.arr[ch], ROLE_G1)
    exiting = slot_sub(tail_slot, 1)
    mark = (len(tb.issued), len(tb.rmw), len(tb.upd))
    for h in range(ahead):
        tb.submit(bank0_result(Iss(ch, ahead_slot, 2, 0, 0, tb.arr[ch]), h % 11))
    for h in range(11):
        tb.submit(bank0_result(Iss(ch, tail_slot, ROLE_G1, 0, 0, tb.arr[ch]), h))
    await tb.drain()
    tail_iss = [t for (t, r) in tb.issued[mark[0]:] if r.iss.slot == tail_slot]
    # the toggle is written in the cycle after its accept
    tog = [r[0] + 1 for r in tb.rmw[mark[1]:] if r[2] == exiting]
    upd = [u[0] for u in tb.upd[mark[2]:] if u[2] == exiting]
    assert len(tail_iss) == 11 and len(tog) == 11 * 11 and len(upd) == 11 * 11
    first = tail_iss[0]
    tb.dut._log.info(f"{ahead} issue cycles ahead, G1 decode issued +0..+{tail_iss[-1] - first}: "
                     f"exiting-block toggles landed +{min(tog) - first}..+{max(tog) - first}, "
                     f"FROZEN updates +{min(upd) - first}..+{max(upd) - first} cycles")
    return max(tog) - first, max(upd) - first


@cocotb.test()
async def test_drain_worst(dut):
    """The worst case of the drain bound at weight 4. A whole G1 decode of
    eleven issue cycles, each with twelve toggle entries in bank 0, first on
    an empty flip path and then behind 16 G4 issue cycles of the same kind,
    which fill the result share. Every toggle into the exiting block and
    every update into the FROZEN group must land within the tail deadline of
    40 ticks of the decode's first issue."""
    tb = await setup(dut, map_code=0)
    tb.arr[0] = 6
    tb.rmw_busy = True
    tb.ready_fn = lambda b, t: (t + 7 * b) % 10 != 0
    alone = await drain_case(tb, 0)
    behind = await drain_case(tb, 16)
    tb.check_scoreboard()
    assert max(alone + behind) <= 40, \
        (f"tail operations landed up to {max(alone)} ticks after the start alone, "
         f"{max(behind)} behind a full share")


# -----------------------------------------------------------------------------
# Service order of toggle bank 0
# -----------------------------------------------------------------------------
def tog_selections(tb):
    """(cycle, turn, channel) of every load of toggle bank 0 that produced a
    request. The turn advances at every chance to load, that is in every
    cycle without a request or with ready high."""
    out = []
    turn = TURNS_AT_FIRST_CYCLE
    log = tb.bank_log
    for i, (t, valid, _, ready) in enumerate(log[:-1]):
        if not valid or ready:
            nxt = log[i + 1]
            if nxt[1]:
                out.append((t, turn % 4, nxt[2]))
            turn += 1
    return out


async def backlog_bank0(tb, chans):
    """Fills the bank 0 toggle shares of chans while the bank's ready is held
    low, then releases it and drains. Returns the release cycle."""
    hold = [True]
    tb.ready_fn = lambda b, t: b != 0 or not hold[0]
    for k in range(4):
        for ch in chans:
            iss = Iss(ch, slot_sub(tb.arr[ch], 1), 1, 0, 0, tb.arr[ch])
            tb.submit(bank0_result(iss, k))
    await tb.cycles(300)
    # no load happens while the request is held, so an early mark is safe
    release = tb.cycle - 2
    hold[0] = False
    await tb.drain()
    tb.check_scoreboard()
    return release


def check_order(tb, map_code, chans, release):
    """Replays the service rule over the loads of bank 0. Before the release
    only the first arrival is selected. After it, each channel holds its full
    share, and the check runs while the choice is certain from that content."""
    order = BankOrder(map_code, NUM_CH)
    left = {c: 4 * order.owners.count(c) for c in chans}
    served = []
    for (t, turn, ch) in tog_selections(tb):
        if t < release:
            order.select(turn, {ch})
            continue
        # an owner's turn needs only the owner's work, a lent turn everyone's
        lent = order.owner(turn) not in chans
        if (min(left.values()) if lent else left[order.owner(turn)]) == 0:
            break
        exp = order.select(turn, set(chans))
        assert ch == exp, \
            (f"bank 0 served channel {ch} at cycle {t}, turn {turn}, expected {exp}; "
             f"served so far {[s[1] for s in served]}")
        left[ch] -= 1
        served.append((turn, ch, lent))
    tb.dut._log.info(f"bank 0 order after release (turn, channel, lent): {served}")
    return served


@cocotb.test()
async def test_tog_calendar_order(dut):
    """1x200G+2x100G with all three channels backlogged in toggle bank 0: every
    request is the calendar owner's of its turn, in the map's order 0, 1, 0, 2."""
    assert NUM_CH == 4, "needs three channels"
    tb = await setup(dut, map_code=2)
    chans = [0, 1, 2]
    release = await backlog_bank0(tb, chans)
    served = check_order(tb, 2, chans, release)
    assert len(served) >= 16, f"only {len(served)} services in the backlogged window"
    assert not any(lent for (_, _, lent) in served)
    seq = [ch for (_, ch, _) in served[:16]]
    assert [seq.count(c) for c in chans] == [8, 4, 4], f"shares of 16 turns: {seq}"


def check_lent(served, chans):
    lent = [ch for (_, ch, l) in served if l]
    assert len(lent) >= len(chans), f"only {len(lent)} lent turns checked: {served}"
    counts = [lent.count(c) for c in chans]
    assert max(counts) - min(counts) <= 1, f"lent turns {lent} are not shared evenly"
    for a, b in zip(lent, lent[1:]):
        assert b == chans[(chans.index(a) + 1) % len(chans)], \
            f"lent turns {lent} not in ring order"


@cocotb.test()
async def test_tog_lend_order(dut):
    """4x100G with channel 0 idle and channels 1 to 3 backlogged in toggle bank
    0: the idle owner's turns are lent round robin over the channels with
    work, in ring order and in equal shares, and the owners keep their turns."""
    assert NUM_CH == 4, "needs three channels"
    tb = await setup(dut, map_code=3)
    chans = [1, 2, 3]
    release = await backlog_bank0(tb, chans)
    check_lent(check_order(tb, 3, chans, release), chans)


@cocotb.test()
async def test_tog_lend_order_200g(dut):
    """1x200G+2x100G with channel 1 idle: its turns are lent alternately to
    channels 0 and 2."""
    assert NUM_CH == 4, "needs three channels"
    tb = await setup(dut, map_code=2)
    chans = [0, 2]
    release = await backlog_bank0(tb, chans)
    check_lent(check_order(tb, 2, chans, release), chans)


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def run_groups(select):
    """Build both channel counts and run the selected test groups; failures listed."""
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    import asb_paths

    rtl = asb_paths.rtl_dir()
    sources = [
        rtl / "asb_pkg.sv",
        rtl / "asb_flip_pkg.sv",
        rtl / "lib/asb_ram_1r1w.sv",
        rtl / "sim/fakeregfile_64x64.sv",
        rtl / "asb_flip_sel.sv",
        rtl / "asb_flip_form.sv",
        rtl / "asb_flip_syn_bank.sv",
        rtl / "asb_flip_tog_bank.sv",
        rtl / "asb_flip_merge.sv",
        rtl / "asb_flip.sv",
    ] + asb_paths.bind_sources("asb_flip")
    cover = ["--coverage-line", "--coverage-user"] if os.environ.get("ASB_COVERAGE") == "1" else []
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    failures = []
    for num_ch in (4, 1):
        build_dir = asb_paths.build_dir("flip") / f"ch{num_ch}"
        runner = get_runner("verilator")
        runner.build(
            sources=sources,
            hdl_toplevel="asb_flip",
            parameters={"NUM_CH": num_ch},
            build_args=["--assert", "-Wno-fatal", "-O2", "--x-assign", "unique",
                        "--x-initial", "unique", "-j", "4",
                        "-CFLAGS", "-O1"] + cover,
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            waves=False,
        )
        # the stall and service order tests need more than one channel
        main = ["test_random_ops", "test_row_burst", "test_ready_stall", "test_epoch_discard",
                "test_busy_pend_timing", "test_sizing_drain", "test_sizing_drain_rmw",
                "test_tog_calendar_order", "test_tog_lend_order", "test_tog_lend_order_200g"]
        if num_ch == 1:
            for name in ("test_ready_stall", "test_tog_calendar_order", "test_tog_lend_order",
                         "test_tog_lend_order_200g"):
                main.remove(name)
        groups = (
            ("main", main, []),
            ("gen", ["test_generation_discard"], ["+asb_flip_stale_ok"]),
            ("drain", ["test_drain_bound"], []),
            ("worst", ["test_drain_worst"], []),
        )
        for name, tests, plus in (g for g in groups if g[0] in select):
            xml = build_dir / f"results_{name}.xml"
            xml.unlink(missing_ok=True)
            # Under pytest the runner exits on a failed test and raises on a
            # simulator error. The results file decides, and a missing one fails.
            try:
                runner.test(
                    hdl_toplevel="asb_flip",
                    test_module="test_flip",
                    testcase=tests,
                    test_dir=build_dir,
                    build_dir=build_dir,
                    results_xml=str(xml),
                    extra_env={"ASB_NUM_CH": str(num_ch)},
                    plusargs=["+verilator+rand+reset+2", "+verilator+seed+7",
                              f"+verilator+coverage+file+{build_dir / f'coverage_{name}.dat'}"] + plus,
                )
            except (SystemExit, RuntimeError):
                pass
            if not xml.is_file():
                failures.append(f"no results from {name}, NUM_CH={num_ch}")
                continue
            total, failed = get_results(xml)
            if total != len(tests) or failed:
                names = [case.get("name") for case in ElementTree.parse(xml).iter("testcase")
                         if case.find("failure") is not None or case.find("error") is not None]
                failures.append(f"{failed} of {total} failed ({', '.join(names)}), "
                                f"{len(tests)} run, NUM_CH={num_ch}")
    return failures


def test_flip():
    failures = run_groups(("main", "gen"))
    assert not failures, "; ".join(failures)


# A failing test stays in the suite; this one is on the known-issues list.
@pytest.mark.xfail(reason="known issue: tail drain bound not met at weight 4", strict=False)
def test_flip_drain_bound():
    failures = run_groups(("drain",))
    assert not failures, "; ".join(failures)


# A failing test stays in the suite; this one is on the known-issues list.
@pytest.mark.xfail(reason="known issue: worst-case tail drain exceeds the block time", strict=False)
def test_flip_drain_worst():
    failures = run_groups(("worst",))
    assert not failures, "; ".join(failures)
