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
    SLOT_OWNER,
    TOG_LEAD,
    UPD_LEAD,
    WIN_SLOTS,
    Iss,
    Lane,
    Result,
    bank_key_order,
    gen_stale,
    slot_add,
    slot_sub,
    toggle_due,
    update_due,
)

NUM_CH = int(os.environ.get("ASB_NUM_CH", "4"))
POOL_LAT = 6                       # issue to result, cycles
ADM_LAT = 3                        # result to clear, admission decision and late rejection
ROLE_G1 = 5
BLK_TICKS = 218


def field(value, idx, width):
    return (value >> (idx * width)) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Testbench: drives issues and pool results, models the channel time and the
# per-channel toggle engines, scores every output
# -----------------------------------------------------------------------------
class FlipTb:
    def __init__(self, dut, map_code=0):
        self.dut = dut
        self.map_code = map_code if NUM_CH > 1 else 0
        self.owners = SLOT_OWNER[self.map_code] if NUM_CH > 1 else [0] * 4
        self.cycle = 0
        self.reset_cycle = 0
        self.epoch = [0] * NUM_CH
        self.arr = [0] * NUM_CH
        self.sf = [0] * NUM_CH
        self.evt = [BLK_TICKS] * NUM_CH
        self.ticking = [False] * NUM_CH
        self.events = [[] for _ in range(NUM_CH)]      # (shown cycle, new arriving slot)
        self.ready_fn = lambda ch, bank, cycle: True
        self.rmw_busy = False       # ready drops for the write cycle after each accept
        self.last_take = 0
        self.clear_logs()

    def clear_logs(self):
        self.pending_res = {}       # cycle -> Result
        self.issue_q = []           # Results waiting to be issued by the test
        self.schedule = {}          # cycle after reset -> Result, issued exactly then
        self.share_prev = [1] * NUM_CH
        self.share = (1 << NUM_CH) - 1
        self.busy = 0
        self.pend = 0
        self.tog_valid = 0
        self.iss_now = None
        self.got_tog = {}
        self.got_upd = {}
        self.rmw = []               # (cycle, ch, slot, row, mask)
        self.upd = []               # (cycle, ch, slot, cw, val)
        self.clr = []               # (cycle, ch, slot, cw)
        self.stale = [0] * NUM_CH
        self.flush_exp = [0] * NUM_CH  # operations discarded by epoch changes, from the model
        self.flush_at = [0] * NUM_CH
        self.stall = [0] * NUM_CH
        self.rejects = [0] * NUM_CH
        self.fails = [0] * NUM_CH
        self.late = [0] * NUM_CH
        self.late_log = []          # (result cycle, ch, codewords)
        self.rejected = set()       # result cycles of records rejected by admission
        self.issued = []            # (cycle, Result)
        self.results_in = []        # (cycle, Result, live)
        self.check_state = True
        self.busy_log = []
        self.outstanding = {}
        self.pend_log = []
        self.share_log = []
        self.idle_log = []
        self.bank_log = []          # (cycle, valid, ready) per channel of toggle bank 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2.5, unit="ns").start())
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_map.value = self.map_code
        self.drive_state()
        dut.i_iss_valid.value = 0
        dut.i_iss.value = 0
        self.idle_result()
        dut.i_tog_ready.value = (1 << (NUM_CH * BANKS)) - 1
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.reset_cycle = self.cycle + 1
        await RisingEdge(dut.i_clk)

    async def restart(self):
        """Resets the unit and the logs for a second run of the same test."""
        self.paused = True
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        self.dut.i_iss_valid.value = 0
        self.idle_result()
        self.clear_logs()
        self.last_take = 0
        for _ in range(4):
            await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.reset_cycle = self.cycle + 1
        self.paused = False

    def drive_state(self):
        dut = self.dut
        # the unit's busy counts restart one edge after it sees a new epoch
        self.prev_epoch = list(getattr(self, "cur_epoch", self.epoch))
        self.cur_epoch = list(self.epoch)
        self.cur_arr = list(self.arr)
        self.cur_sf = list(self.sf)
        ep = arr = sf = ev = 0
        for c in range(NUM_CH):
            ep |= self.epoch[c] << (4 * c)
            arr |= self.arr[c] << (3 * c)
            sf |= self.sf[c] << (2 * c)
            ev |= self.evt[c] << (8 * c)
        dut.i_epoch.value = ep
        dut.i_arr_blk.value = arr
        dut.i_sf_cnt.value = sf
        dut.i_evt_ticks.value = ev

    def tick(self):
        """Channel ticks in their own calendar slots; the tick that ends the
        arriving block is a block event."""
        for c in range(NUM_CH):
            if not self.ticking[c] or self.owners[self.cycle % 4] != c:
                continue
            if self.evt[c] == 1:
                self.block_event(c)
            else:
                self.evt[c] -= 1

    def block_event(self, c):
        if self.arr[c] == WIN_SLOTS - 1:
            self.sf[c] = (self.sf[c] + 1) % 4
        self.arr[c] = slot_add(self.arr[c], 1)
        self.evt[c] = BLK_TICKS
        self.events[c].append((self.cycle + 1, self.arr[c]))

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

    def submit_at(self, rel_cycle, res):
        """Issue one issue cycle exactly rel_cycle cycles after the reset."""
        self.schedule[rel_cycle] = res

    # -------------------------------------------------------------------------
    # Per-cycle loop
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        self.paused = False
        while True:
            await RisingEdge(dut.i_clk)
            # channel state comes from registers upstream, so it changes at the edge
            self.drive_state()
            await ReadOnly()
            self.cycle += 1
            if self.paused:
                continue
            self.sample()
            await FallingEdge(dut.i_clk)
            if self.paused:
                continue
            self.drive()
            self.tick()

    def sample(self):
        dut = self.dut
        t = self.cycle
        self.busy = int(dut.o_busy.value)
        self.pend = int(dut.o_pend.value)
        lr = int(dut.o_late_reject.value)
        for c in range(NUM_CH):
            n = field(lr, c, 6)
            if n:
                src = [r for (tr, r, live) in self.results_in
                       if tr == t - ADM_LAT and r.iss.ch == c]
                assert len(src) == 1, f"late rejection at cycle {t} names no result"
                self.late[c] += n
                self.rejected.add(t - ADM_LAT)
                self.late_log.append((t - ADM_LAT, c, n))
                assert n == len(src[0].clears()), \
                    f"late rejection counts {n} codewords, the record has {len(src[0].clears())}"
                _, upd = src[0].operations()
                for (slot, cw) in upd:
                    if self.outstanding.get((c, slot), 0) > 0:
                        self.outstanding[(c, slot)] -= 1
        self.flush_count(t)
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
            slots = int(dut.o_upd_slot.value)
            his = int(dut.o_upd_hi.value)
            vals = int(dut.o_upd_val.value)
            for i in range(NUM_CH * BANKS):
                if upd >> i & 1:
                    c, b = divmod(i, BANKS)
                    key = (c, field(slots, i, 3), b + LANES * field(his, i, 4))
                    v = field(vals, i, 30)
                    self.got_upd[key] = self.got_upd.get(key, 0) ^ v
                    self.upd.append((t,) + key + (v,))
                    ok = (key[0], key[1])
                    if self.outstanding.get(ok, 0) > 0:
                        self.outstanding[ok] -= 1
        self.tog_valid = int(dut.o_tog_valid.value)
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
        self.idle_log.append((t, int(dut.o_idle.value)))

    def drive(self):
        dut = self.dut
        t = self.cycle
        # toggle handshakes of this cycle, one engine per channel and bank,
        # timed from the reset so that a restarted run sees the same pattern
        ready = 0
        for i in range(NUM_CH * BANKS):
            c, b = divmod(i, BANKS)
            if self.ready_fn(c, b, t - self.reset_cycle) and not (self.rmw_busy and self.last_take >> i & 1):
                ready |= 1 << i
        dut.i_tog_ready.value = ready
        take = self.tog_valid & ready
        self.bank_log.append((t, [(self.tog_valid >> (c * BANKS) & 1, ready >> (c * BANKS) & 1)
                                  for c in range(NUM_CH)]))
        self.last_take = take
        if take:
            slots = int(dut.o_tog_slot.value)
            his = int(dut.o_tog_hi.value)
            masks = int(dut.o_tog_mask.value)
            for i in range(NUM_CH * BANKS):
                if take >> i & 1:
                    c, b = divmod(i, BANKS)
                    key = (c, field(slots, i, 3), b + LANES * field(his, i, 4))
                    m = field(masks, i, ROW_BITS)
                    self.got_tog[key] = self.got_tog.get(key, 0) ^ m
                    self.rmw.append((t,) + key + (m,))
        # issue: a scheduled issue first, else the queue, gated by the share
        # seen in the previous cycle
        self.iss_now = None
        dut.i_iss_valid.value = 0
        res = self.schedule.pop(t - self.reset_cycle, None)
        if res is not None and not self.share_prev[res.iss.ch]:
            # a full share defers the issue by a cycle, as the scheduler would
            self.schedule[t + 1 - self.reset_cycle] = res
            res = None
        if res is None:
            for i, cand in enumerate(self.issue_q):
                if self.share_prev[cand.iss.ch]:
                    res = self.issue_q.pop(i)
                    break
        if res is not None:
            dut.i_iss_valid.value = 1
            dut.i_iss.value = res.iss.pack()
            self.iss_now = res
            self.issued.append((t, res))
            self.pending_res[t + POOL_LAT] = res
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
            if live:
                _, upd = res.operations()
                for (slot, cw) in upd:
                    self.outstanding[(ch, slot)] = self.outstanding.get((ch, slot), 0) + 1

    def flush_count(self, t):
        """Operations that an epoch change seen in cycle t discards: each live
        result still before its decision counts one, and each toggle and update
        of an admitted result counts one unless it has landed."""
        for c in range(NUM_CH):
            old = self.prev_epoch[c]
            if self.cur_epoch[c] == old:
                continue
            n = 0
            for (tr, res, live) in self.results_in:
                if not live or res.iss.ch != c or res.iss.epoch != old:
                    continue
                if tr >= t - 2:
                    n += 1
                elif tr not in self.rejected:
                    tog, upd = res.operations()
                    n += len(tog) + len(upd)
            n -= sum(1 for r in self.rmw if r[1] == c and self.flush_at[c] <= r[0] < t)
            n -= sum(1 for u in self.upd if u[1] == c and self.flush_at[c] <= u[0] < t)
            self.flush_exp[c] += n
            self.flush_at[c] = t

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
        for (ti, res) in self.issued[-32:]:
            c = res.iss.ch
            if res.iss.epoch == self.prev_epoch[c] and ti + 1 <= t <= ti + POOL_LAT + ADM_LAT:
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

    async def drain(self, limit=4000):
        for _ in range(limit):
            await RisingEdge(self.dut.i_clk)
            if (not self.issue_q and not self.schedule and not self.pending_res
                    and self.busy == 0 and self.pend == 0 and self.tog_valid == 0 and self.quiet()):
                await self.cycles(8)
                if self.tog_valid == 0 and self.pend == 0:
                    return
        raise AssertionError("flip path did not drain")

    def quiet(self):
        return all(u[0] < self.cycle - 4 for u in self.upd[-1:]) and \
            all(r[0] < self.cycle - 4 for r in self.rmw[-1:])

    def admitted(self):
        """Live results that the admission did not reject."""
        return [(t, r) for (t, r, live) in self.results_in if live and t not in self.rejected]

    def check_scoreboard(self):
        exp_t = {}
        exp_u = {}
        for (t, res) in self.admitted():
            ch = res.iss.ch
            tog, upd = res.operations()
            for (slot, row), m in tog.items():
                exp_t[(ch, slot, row)] = exp_t.get((ch, slot, row), 0) ^ m
            for (slot, cw), v in upd.items():
                exp_u[(ch, slot, cw)] = exp_u.get((ch, slot, cw), 0) ^ v
        exp_t = {k: v for k, v in exp_t.items() if v}
        exp_u = {k: v for k, v in exp_u.items() if v}
        got_t = {k: v for k, v in self.got_tog.items() if v}
        got_u = {k: v for k, v in self.got_upd.items() if v}
        assert got_t == exp_t, f"toggles differ: {len(exp_t)} expected rows, {len(got_t)} seen"
        assert got_u == exp_u, f"updates differ: {len(exp_u)} expected, {len(got_u)} seen"
        exp_clr = set()
        for (t, res) in self.admitted():
            for (l, h) in res.clears():
                exp_clr.add((t, res.iss.ch, res.iss.slot, l + LANES * h))
        got_clr = {(t - ADM_LAT, c, s, cw) for (t, c, s, cw) in self.clr}
        assert got_clr == exp_clr, "own clears differ"
        self.check_deadlines()

    def check_deadlines(self):
        """Every toggle and update that landed, landed before the block event
        that uses its target."""
        issue_of = {id(r): ti for (ti, r) in self.issued}
        src = {}
        for (t, res) in self.admitted():
            tog, upd = res.operations()
            ti = issue_of[id(res)]
            for (slot, row) in tog:
                src.setdefault(("t", res.iss.ch, slot, row), []).append(ti)
            for (slot, cw) in upd:
                src.setdefault(("u", res.iss.ch, slot, cw), []).append(ti)
        for (kind, log, lead, due) in (("t", self.rmw, TOG_LEAD, toggle_due),
                                       ("u", self.upd, UPD_LEAD, update_due)):
            for (t, c, slot, idx, _) in log:
                issues = [ti for ti in src.get((kind, c, slot, idx), []) if ti < t]
                assert issues, f"{kind} {c}/{slot}/{idx} at cycle {t} has no admitted source"
                ti = min(issues)
                for (e, new_arr) in self.events[c]:
                    if e > ti and due(slot, new_arr):
                        assert t <= e - lead, \
                            (f"{'toggle' if kind == 't' else 'update'} of channel {c} into slot "
                             f"{slot}, index {idx}, landed at cycle {t}, after its deadline "
                             f"{e - lead} (event shown at {e})")
                        break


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
def readout_ready(c, b, t):
    """The channel's own readout and clears take two bank cycles in eight,
    four in any sixteen."""
    return (t + 7 * b + 3 * c) % 8 >= 2


@cocotb.test()
async def test_random_ops(dut):
    """Random results on every channel with random toggle back-pressure; every
    toggle bit, update and clear is delivered exactly once, and a record
    rejected by the landing deadline leaves nothing behind."""
    await random_ops(dut)


async def random_ops(dut):
    rng = random.Random(int(os.environ.get("ASB_FLIP_SEED", "11")))
    tb = await setup(dut, map_code=3 if NUM_CH == 4 else 0)
    tb.ready_fn = lambda c, b, t: rng.random() < 0.7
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
    dut._log.info(f"late rejections per channel {tb.late} (codewords)")
    return tb


@cocotb.test()
async def test_random_no_late(dut):
    """The random load of test_random_ops with no block event near: no record
    is rejected by the landing deadline."""
    tb = await random_ops(dut)
    assert sum(tb.late) == 0, f"late rejections {tb.late} with no block event near"


@cocotb.test()
async def test_cv_wait(dut):
    """Back-to-back records of the slowest channel, each with a column key of
    six lanes in toggle bank 5, while that bank's engine accepts one request in
    eight cycles. The lane-mask entries hold the channel's column vectors, so
    later records wait for a vector, and with no block event near every record
    is admitted and lands. Every flip is in the column half, so no update is
    made into the next group and its pending flag stays clear."""
    map_code = 3 if NUM_CH == 4 else 0
    ch = 1 if NUM_CH == 4 else 0
    records = 12 if NUM_CH == 4 else 40
    tb = await setup(dut, map_code=map_code)
    tb.ready_fn = lambda c, b, t: b != 5 or t % 8 == 0
    slot = slot_sub(tb.arr[ch], 2)
    for k in range(records):
        hi = k % 10
        row = k % 10
        lanes = {l: Lane(hi, pos=[LANES * row + 5]) for l in range(6)}
        tb.submit(Result(Iss(ch, slot, 2, tb.epoch[ch], tb.sf[ch], tb.arr[ch]), lanes))
    await tb.drain()
    tb.check_scoreboard()
    assert sum(tb.late) == 0, f"late rejections {tb.late} with no block event near"
    above = 1 << (ch * WIN_SLOTS + slot_add(slot, 1))
    flagged = [t for t, pend in enumerate(tb.pend_log) if pend & above]
    assert not flagged, f"pending flag of the next group set in {len(flagged)} cycles"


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
    assert sum(tb.late) == 0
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
    """Toggle ready held low on channel 0's engines of banks 0 to 23: that
    channel's share runs full and its issue stops, channel 1 keeps flowing.
    Needs two channels."""
    if NUM_CH == 1:
        return
    rng = random.Random(5)
    tb = await setup(dut, map_code=1)
    low = set(range(24))
    hold = [True]
    tb.ready_fn = lambda c, b, t: not (hold[0] and c == 0 and b in low)
    for _ in range(30):
        for res in group_results(rng, tb, 0, 3, 1, density=0.8, rows=low, row_lanes=low,
                                 lanes=range(24)):
            tb.submit(res)
    for _ in range(30):
        for res in group_results(rng, tb, 1, 3, 1, density=0.8):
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
    """An epoch change flushes the channel's partition at once: nothing of the
    old epoch lands after it, old results still in the pool are discarded and
    counted, the new epoch is exact, and the channel reads idle."""
    rng = random.Random(7)
    tb = await setup(dut, map_code=0)
    ch = 0
    hold = [True]
    tb.ready_fn = lambda c, b, t: not hold[0]
    tb.arr[ch] = 0
    for res in group_results(rng, tb, ch, 4, 8, density=0.7):          # slot 3
        tb.submit(res)
    await tb.cycles(20)
    for res in group_results(rng, tb, ch, 4, 3, density=0.7):
        tb.submit(res)
    await tb.cycles(3)
    # change the epoch with old toggles queued and old results in the pool
    tb.new_epoch(ch)
    await tb.cycles(2)
    change = tb.cycle
    idle_at = [t for (t, v) in tb.idle_log if t >= change and v & 1]
    new = group_results(rng, tb, ch, 1, 6, density=0.7)                # slot 6
    for res in new:
        tb.submit(res)
    hold[0] = False
    await tb.drain()
    # nothing of the old epoch's slots lands after the change
    old_slots = {2, 3, 4}
    late = [r for r in tb.rmw if r[0] > change + 1 and r[2] in old_slots]
    late += [u for u in tb.upd if u[0] > change + 1 and u[2] in old_slots]
    assert not late, f"{len(late)} old-epoch operations landed after the change"
    old_res = sum(1 for (_, r, live) in tb.results_in if r.iss.ch == ch and not live)
    dut._log.info(f"discarded: {old_res} old results, {tb.flush_exp[ch]} by the flush")
    assert tb.flush_exp[ch] > 0
    assert tb.stale[ch] == old_res + tb.flush_exp[ch], \
        f"o_stale counts {tb.stale[ch]}, the model {old_res} + {tb.flush_exp[ch]}"
    assert idle_at and idle_at[0] <= change + 2, "the channel did not read idle after the flush"
    # the new epoch's operations are all delivered
    new_tog = {}
    new_upd = {}
    for (t, res) in tb.admitted():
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
    assert tb.idle_log[-1][1] & 1, "the channel is not idle after the drain"


@cocotb.test()
async def test_generation_discard(dut):
    """Toggles of a tail decode still queued when a block event recycles their
    block slot are discarded and counted, never applied. The event is forced
    without the channel time that admission counts on."""
    rng = random.Random(9)
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    hold = [True]
    tb.ready_fn = lambda c, b, t: not hold[0]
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
    assert max(lat) <= 5, f"update landing {lat} cycles after the result"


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


async def sizing_case(dut, rmw, ready_fn):
    rng = random.Random(13)
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 4
    tb.evt[ch] = BLK_TICKS
    tb.ticking[ch] = True
    tb.rmw_busy = rmw
    tb.ready_fn = ready_fn
    sizing_load(rng, tb, ch, slot_sub(tb.arr[ch], 1))
    await tb.drain()
    tb.check_scoreboard()
    flips = sum(len(ln.pos) for (_, r, _) in tb.results_in for ln in r.lanes.values())
    first = tb.issued[0][0]
    last = tb.issued[-1][0]
    done_upd = max(u[0] for u in tb.upd)
    done_tog = max(r[0] for r in tb.rmw)
    dut._log.info(f"{flips} flips, issues {first}..{last}, updates landed by +{done_upd - last}, "
                  f"toggles by +{done_tog - last} cycles after the last issue, "
                  f"late rejections {tb.late[ch]}")
    assert tb.late[ch] == 0, f"{tb.late[ch]} codewords rejected at the sizing load"
    assert last - first <= 14, "the share stalled the decode"
    return done_upd - first, done_tog - first


@cocotb.test()
async def test_sizing_drain(dut):
    """The sizing load: the first decode of the newest group at the acceptance
    BER, about 600 flips in 11 issue cycles, with readout taking one toggle
    bank cycle in ten. Nothing is rejected and every operation lands early."""
    upd, tog = await sizing_case(dut, False, lambda c, b, t: (t + 7 * b) % 10 != 0)
    assert upd <= 40 and tog <= 40 + 11


@cocotb.test()
async def test_sizing_drain_rmw(dut):
    """The sizing load against a two-cycle read-modify-write, with readout
    taking one toggle bank cycle in ten."""
    upd, tog = await sizing_case(dut, True, lambda c, b, t: (t + 7 * b) % 10 != 0)
    assert upd <= 40 and tog <= 40 + 11


@cocotb.test()
async def test_sizing_drain_bound(dut):
    """The sizing load against the slowest toggle engine that the memory
    guarantees: a two-cycle read-modify-write and the channel's readout and
    clears taking four cycles in sixteen. Nothing is rejected, and every
    operation lands before its deadline."""
    await sizing_case(dut, True, readout_ready)


@cocotb.test()
async def test_drain_bound(dut):
    """A tail decode issued behind two records of eleven column keys in toggle
    bank 0, weight 4, with about 45 ticks left before the block event. Its
    toggle cannot land before the readout, so the record is rejected whole and
    counted; every operation that lands, lands before its deadline."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    tb.evt[ch] = 56
    tb.ticking[ch] = True
    tb.rmw_busy = True
    tb.ready_fn = readout_ready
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
    t_res = [t for (t, r, _) in tb.results_in if r.iss.slot == tail_slot][0]
    dut._log.info(f"tail decode issued at {t_iss} with {tb.evt[ch]} ticks shown after the "
                  f"event at {tb.events[ch]}; rejected records {tb.late_log}")
    assert t_res in tb.rejected, "the tail record was admitted although it could not land"
    assert tb.late[ch] == 1, f"late rejections count {tb.late[ch]} codewords, expected 1"
    assert len(tb.events[ch]) == 1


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
    toggle entries in bank 0. Returns the G1 records admitted and rejected."""
    ch = 0
    ahead_slot = slot_sub(tb.arr[ch], 2)
    tail_slot = slot_sub(tb.arr[ch], ROLE_G1)
    mark = len(tb.results_in)
    evt = tb.evt[ch]
    for h in range(ahead):
        tb.submit(bank0_result(Iss(ch, ahead_slot, 2, 0, tb.sf[ch], tb.arr[ch]), h % 11))
    for h in range(11):
        tb.submit(bank0_result(Iss(ch, tail_slot, ROLE_G1, 0, tb.sf[ch], tb.arr[ch]), h))
    await tb.drain()
    tail = [t for (t, r, _) in tb.results_in[mark:] if r.iss.slot == tail_slot]
    rejected = [t for t in tail if t in tb.rejected]
    tb.dut._log.info(f"{ahead} G4 issue cycles ahead, {evt} ticks left at the start: "
                     f"{len(tail) - len(rejected)} G1 records admitted, {len(rejected)} rejected")
    return len(tail) - len(rejected), len(rejected)


@cocotb.test()
async def test_drain_worst(dut):
    """The worst case of the drain bound at weight 4: a whole G1 decode of
    eleven issue cycles, each with twelve toggle entries in bank 0, first on
    an empty flip path and then behind 16 G4 issue cycles of the same kind. It
    needs more than a block time, so the records that cannot land before the
    readout are rejected whole and counted, and every operation that lands,
    lands before its deadline."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    tb.evt[ch] = BLK_TICKS
    tb.ticking[ch] = True
    tb.rmw_busy = True
    tb.ready_fn = readout_ready
    alone = await drain_case(tb, 0)
    behind = await drain_case(tb, 16)
    tb.check_scoreboard()
    assert alone[1] > 0 and behind[1] > 0, "a whole tail decode was admitted"
    assert alone[0] > 0, "no tail record was admitted on an empty flip path"
    assert sum(n for (_, _, n) in tb.late_log) == tb.late[ch] == 11 * len(tb.late_log)


@cocotb.test()
async def test_drain_settled(dut):
    """Two records of twelve toggle entries in bank 0 drain through an engine
    that accepts every cycle, much faster than the guaranteed rate that their
    horizons were charged. A tail decode into bank 0, decided 20 cycles of
    deadline before the event once both records have merged and left the
    queue, can land in time and is admitted, and it lands before its
    deadline."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    tb.evt[ch] = 96
    tb.ticking[ch] = True
    fill_slot = slot_sub(tb.arr[ch], 1)
    for k in range(2):
        tb.submit_at(10 + k, bank0_result(Iss(ch, fill_slot, 1, 0, 0, tb.arr[ch]), k))
    tail_slot = slot_sub(tb.arr[ch], ROLE_G1)
    tail = Result(Iss(ch, tail_slot, ROLE_G1, 0, 0, tb.arr[ch]), {1: Lane(0, pos=[96])})
    tb.submit_at(60, tail)
    await tb.drain()
    while not tb.events[ch]:
        await tb.cycles(1)
    tb.check_scoreboard()
    t_res = [t for (t, r, _) in tb.results_in if r is tail][0]
    fill_done = max(r[0] for r in tb.rmw if r[2] == slot_sub(fill_slot, 1))
    dut._log.info(f"fill toggles accepted by {fill_done - tb.reset_cycle}, tail result at "
                  f"{t_res - tb.reset_cycle}, events {tb.events[ch]}, rejected {tb.late_log}")
    assert fill_done < t_res, "the fill records had not drained when the tail arrived"
    assert t_res not in tb.rejected, "the tail record was rejected although it can land in time"
    assert tb.late[ch] == 0
    assert len(tb.events[ch]) == 1


async def program_case(dut, tail_ticks=40, lead=20):
    """4x100G with the four block events within 18 ticks of each other. About
    60 ticks before the events every channel decodes a newest group at the
    acceptance BER and three smaller groups, and 20 ticks later a tail decode
    of G1 and G2, against the slowest toggle engine that the memory
    guarantees. Every operation of an admitted record lands before its
    deadline. Returns the late rejections per channel."""
    rng = random.Random(1)
    tb = await setup(dut, map_code=3)
    chans = list(range(NUM_CH))
    tb.rmw_busy = True
    tb.ready_fn = readout_ready
    for c in chans:
        tb.arr[c] = 6
        tb.evt[c] = 150 - 6 * c
        tb.ticking[c] = True
    spread = 6 * (NUM_CH - 1)

    # newest group and the second pass
    while min(tb.evt) > tail_ticks + lead + spread:
        await tb.cycles(1)
    for c in chans:
        sizing_load(rng, tb, c, slot_sub(tb.arr[c], 2))
    for c in chans:
        for role in (2, 4, 3):
            for res in group_results(rng, tb, c, role, 4, density=0.3):
                tb.submit(res)

    # tail decodes
    while min(tb.evt) > tail_ticks + spread:
        await tb.cycles(1)
    for c in chans:
        for res in group_results(rng, tb, c, ROLE_G1, 6, density=0.15):
            tb.submit(res)
        for res in group_results(rng, tb, c, 4, 3, density=0.15):
            tb.submit(res)

    await tb.drain()
    while not all(tb.events):
        await tb.cycles(1)
    tb.check_scoreboard()
    dut._log.info(f"late rejections per channel {tb.late} (codewords) in {len(tb.late_log)} records")
    return tb.late


@cocotb.test()
async def test_program_4x100g(dut):
    """The program load of program_case: every admitted record lands in time."""
    if NUM_CH == 1:
        return
    await program_case(dut)


@cocotb.test()
async def test_program_4x100g_no_late(dut):
    """The same load, run with every record forced in, landed every operation
    before its deadline, so the admission must reject nothing."""
    if NUM_CH == 1:
        return
    late = await program_case(dut)
    assert sum(late) == 0, f"late rejections {late} of records that can land"


# -----------------------------------------------------------------------------
# Bounds over all banks
# -----------------------------------------------------------------------------
CROWD_BANK = 13


def crowd_result(iss, cols, rows, hi=2):
    """Column keys at rows 13 + 48 h for h in cols and row keys at codewords
    13 + 48 h for h in rows, all in bank 13 and one position a lane."""
    lanes = {}
    for k, h in enumerate(cols):
        lanes.setdefault(k, []).append(CROWD_BANK + LANES * h)
    for k, h in enumerate(rows):
        lanes.setdefault(k, []).append(ROW_BITS + CROWD_BANK + LANES * h)
    return Result(iss, {l: Lane(hi, pos=pos) for l, pos in lanes.items()})


@cocotb.test()
async def test_bound_crowded(dut):
    """Pairs of records issued in consecutive cycles, each with eleven column
    and three row keys in bank 13, seven merge turns there. The second of each
    pair may wait for the bank's toggle and update shares. The bounds over all
    banks must cover the bank horizons in every cycle (a_gh_bound,
    a_uh_bound), and with no block event near every record lands."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 3
    slot = slot_sub(tb.arr[ch], 3)
    for pair in range(4):
        for k in range(2):
            iss = Iss(ch, slot, 3, 0, 0, tb.arr[ch])
            tb.submit_at(20 + 60 * pair + k, crowd_result(iss, range(11), [pair, 4 + k, 8]))
    await tb.drain()
    tb.check_scoreboard()
    pairs = [t for (t, r) in tb.issued]
    assert len(pairs) == 8 and all(b - a == 1 for a, b in zip(pairs[::2], pairs[1::2])), \
        f"records issued at {pairs}, not in consecutive pairs"
    assert sum(tb.late) == 0, f"late rejections {tb.late} with no block event near"


@cocotb.test()
async def test_bound_crowded_random(dut):
    """Bursts of records with random column and row keys in bank 13 and a few
    elsewhere, issued back to back on every channel of 4x100G (1x400G in the
    one-channel build) against toggle engines that accept at random. The
    small shares of weight 1 make most records wait or exceed a share. The
    bounds over all banks hold in every cycle, and every operation of an
    admitted record lands."""
    rng = random.Random(int(os.environ.get("ASB_FLIP_SEED", "11")) + 13)
    tb = await setup(dut, map_code=3 if NUM_CH == 4 else 0)
    tb.rmw_busy = True
    tb.ready_fn = lambda c, b, t: rng.random() < 0.6
    for c in range(NUM_CH):
        tb.arr[c] = 3
    for burst in range(10):
        for ch in range(NUM_CH):
            role = rng.choice([2, 3, 4])
            slot = slot_sub(tb.arr[ch], role)
            for _ in range(rng.randint(2, 4)):
                cols = rng.sample(range(11), rng.randint(0, 11))
                rows = rng.sample(range(10), rng.randint(0, 10))
                res = crowd_result(Iss(ch, slot, role, 0, 0, tb.arr[ch]), cols, rows, hi=rng.randrange(10))
                for l in range(20, 20 + rng.randint(0, 6)):
                    res.lanes[l] = Lane(rng.randrange(10), pos=[rng.randrange(2 * ROW_BITS)])
                tb.submit(res)
        await tb.cycles(rng.randint(10, 80))
    await tb.drain()
    tb.check_scoreboard()
    dut._log.info(f"late rejections per channel {tb.late} (codewords)")


@cocotb.test()
async def test_evt_assertion(dut):
    """A block event forced while G2 column updates into the G1 slot are still
    queued in syndrome bank 0 must fire the block-event assertion. The run is
    expected to stop there; the runner checks the message."""
    tb = await setup(dut, map_code=0)
    ch = 0
    tb.arr[ch] = 6
    tb.check_state = False
    tb.submit(bank0_result(Iss(ch, slot_sub(tb.arr[ch], 4), 4, 0, 0, tb.arr[ch]), 0,
                           row_toggle=False))
    while not tb.results_in:
        await tb.cycles(1)
    await tb.cycles(11)
    tb.block_event(ch)
    await tb.cycles(40)


# -----------------------------------------------------------------------------
# Per-channel ports and service
# -----------------------------------------------------------------------------
async def backlog_bank0(tb, chans, rows=4):
    """Fills the bank 0 toggle queues of chans while the bank's ready is held
    low for every channel, then releases it and drains. Returns the release
    cycle."""
    hold = [True]
    tb.rmw_busy = True
    tb.ready_fn = lambda c, b, t: b != 0 or not hold[0]
    for k in range(rows):
        for ch in chans:
            iss = Iss(ch, slot_sub(tb.arr[ch], 1 + ch), 1 + ch, 0, 0, tb.arr[ch])
            tb.submit(bank0_result(iss, k))
    await tb.cycles(300)
    release = tb.cycle + 1
    hold[0] = False
    await tb.drain()
    tb.check_scoreboard()
    return release


@cocotb.test()
async def test_port_channels(dut):
    """1x200G+2x100G with three channels backlogged in toggle bank 0, each on
    its own group slot: every port carries only its own channel's work, and
    after the release each channel's engine is loaded at its own rate, one
    accept every two cycles, whatever the others do."""
    assert NUM_CH == 4, "needs three channels"
    tb = await setup(dut, map_code=2)
    chans = [0, 1, 2]
    release = await backlog_bank0(tb, chans)
    for ch in chans:
        acc = [t for (t, c, _, cw, _) in tb.rmw if c == ch and cw % LANES == 0 and t >= release]
        gaps = [b - a for a, b in zip(acc, acc[1:4])]
        dut._log.info(f"channel {ch}: bank 0 accepts from {acc[0] - release} after the release, "
                      f"gaps {gaps}")
        assert acc[0] - release <= 1 and gaps == [2] * len(gaps), \
            f"channel {ch} bank 0 accepts {acc[:4]} after release {release}"


def quiet_load(tb, ch, rng, n=24):
    """A fixed schedule for channel ch: one issue every 32 / w cycles in its
    own calendar slots, G3 decodes with random flips."""
    slot = slot_sub(tb.arr[ch], 3)
    first = tb.owners.index(ch)
    step = 32 // tb.owners.count(ch)
    for k in range(n):
        iss = Iss(ch, slot, 3, 0, 0, tb.arr[ch])
        tb.submit_at(40 + first + step * k, random_result(rng, iss, density=0.6))


def landing_log(tb, ch):
    upd = sorted((t - tb.reset_cycle,) + u[1:] for u in tb.upd if u[1] == ch for t in [u[0]])
    tog = sorted((t - tb.reset_cycle,) + r[1:] for r in tb.rmw if r[1] == ch for t in [r[0]])
    clr = sorted((t - tb.reset_cycle,) + c[1:] for c in tb.clr if c[1] == ch for t in [c[0]])
    return upd, tog, clr


async def isolation_case(dut, map_code, quiet, busy):
    """Channel quiet runs a fixed schedule, once with channel busy idle and
    once with busy's backlog held at its maximum (its toggle engines never
    ready, its share full). Quiet's landing times must be identical."""
    tb = await setup(dut, map_code=map_code)
    tb.rmw_busy = True
    runs = []
    for loaded in (False, True):
        await tb.restart()
        rng = random.Random(21)
        quiet_load(tb, quiet, rng)
        tb.ready_fn = lambda c, b, t: readout_ready(c, b, t) and c != busy
        if loaded:
            rng_busy = random.Random(22)
            for _ in range(40):
                for res in group_results(rng_busy, tb, busy, 2, 1, density=0.9):
                    tb.submit(res)
        await tb.cycles(40 + 32 * 24 + 200)
        runs.append(landing_log(tb, quiet))
        if loaded:
            assert tb.stall[busy] > 0, "the loaded channel never filled its share"
            assert not any(r[1] == busy for r in tb.rmw), "the loaded channel's engine accepted"
        assert tb.late[quiet] == 0
    for name, a, b in zip(("updates", "toggles", "clears"), runs[0], runs[1]):
        assert a, f"no {name} of channel {quiet}"
        assert a == b, (f"channel {quiet} {name} differ with channel {busy} backlogged: "
                        f"{len(a)} and {len(b)}, first difference "
                        f"{next((x, y) for x, y in zip(a, b) if x != y) if len(a) == len(b) else '-'}")
    dut._log.info(f"channel {quiet}: {len(runs[0][0])} updates, {len(runs[0][1])} toggles and "
                  f"{len(runs[0][2])} clears at identical cycles with channel {busy} backlogged")


@cocotb.test()
async def test_isolation_200g(dut):
    """2x200G: channel 0's backlog at its maximum leaves channel 1's landing
    times unchanged, cycle for cycle."""
    assert NUM_CH == 4
    await isolation_case(dut, 1, quiet=1, busy=0)


@cocotb.test()
async def test_isolation_4x100g(dut):
    """4x100G: channel 2's backlog at its maximum leaves channel 1's landing
    times unchanged, cycle for cycle."""
    assert NUM_CH == 4
    await isolation_case(dut, 3, quiet=1, busy=2)


async def order_case(tb, chans):
    """Three records per channel with many update keys in syndrome bank 0.
    Each channel's port of bank 0 must apply them in the order the merge
    writes them, one a cycle while any is queued."""
    rng = random.Random(31)
    exp = {c: [] for c in chans}
    for k in range(3):
        for ch in chans:
            # three column and three row keys in bank 0 on lanes other than
            # 0, so that every merge turn writes two keys there
            slot = slot_sub(tb.arr[ch], 2)
            lanes = {}
            cols = rng.sample(range(11), 3)
            rows = rng.sample(range(10), 3)
            for j in range(3):
                lanes[1 + j] = Lane(rng.randrange(10), pos=[LANES * cols[j]])
                lanes[4 + j] = Lane(rng.randrange(10), pos=[ROW_BITS + LANES * rows[j]])
            res = Result(Iss(ch, slot, 2, 0, 0, tb.arr[ch]), lanes)
            exp[ch] += bank_key_order(res, 0)
            tb.submit(res)
    await tb.drain()
    tb.check_scoreboard()
    for ch in chans:
        got = [(u[0], (u[2], u[3])) for u in tb.upd if u[1] == ch and u[3] % LANES == 0]
        assert [k for (_, k) in got] == exp[ch], f"channel {ch} bank 0 order {got} expected {exp[ch]}"
        cyc = [t for (t, _) in got]
        assert cyc == list(range(cyc[0], cyc[0] + len(cyc))), \
            f"channel {ch} bank 0 applied at {cyc}, not one a cycle"
        tb.dut._log.info(f"channel {ch}: {len(cyc)} updates of bank 0 in order, one a cycle")


@cocotb.test()
async def test_upd_order(dut):
    """1x400G: the update port of syndrome bank 0 serves its queue in order,
    one update a cycle while work is queued."""
    tb = await setup(dut, map_code=0)
    await order_case(tb, [0])


@cocotb.test()
async def test_upd_order_200g(dut):
    """2x200G: each channel's update port of syndrome bank 0 serves its own
    queue in order, one a cycle, with both channels loaded."""
    assert NUM_CH == 4
    tb = await setup(dut, map_code=1)
    await order_case(tb, [0, 1])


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
        rtl / "asb_flip_adm_a.sv",
        rtl / "asb_flip_adm_d.sv",
        rtl / "asb_flip_adm.sv",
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
        # the stall, port and isolation tests need more than one channel
        multi = ["test_ready_stall", "test_port_channels", "test_isolation_200g",
                 "test_isolation_4x100g", "test_upd_order_200g"]
        main = ["test_random_ops", "test_row_burst", "test_cv_wait", "test_epoch_discard",
                "test_busy_pend_timing", "test_sizing_drain", "test_sizing_drain_rmw",
                "test_sizing_drain_bound", "test_upd_order"]
        if num_ch > 1:
            main += multi
        groups = (
            ("main", main, []),
            ("gen", ["test_generation_discard"], ["+asb_flip_stale_ok"]),
            ("drain", ["test_drain_bound", "test_drain_worst", "test_drain_settled"], []),
            ("bound", ["test_bound_crowded", "test_bound_crowded_random"], []),
            ("program", ["test_program_4x100g"], []),
            ("program_nolate", ["test_program_4x100g_no_late"], []),
            ("nolate", ["test_random_no_late"], []),
            ("evt", ["test_evt_assertion"], []),
        )
        for name, tests, plus in (g for g in groups if g[0] in select):
            xml = build_dir / f"results_{name}.xml"
            xml.unlink(missing_ok=True)
            log = build_dir / f"sim_{name}.log"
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
                    log_file=log if name == "evt" else None,
                    extra_env={"ASB_NUM_CH": str(num_ch)},
                    plusargs=["+verilator+rand+reset+2", "+verilator+seed+7",
                              f"+verilator+coverage+file+{build_dir / f'coverage_{name}.dat'}"] + plus,
                )
            except (SystemExit, RuntimeError):
                pass
            if name == "evt":
                # this run must stop on the assertion, so its log decides
                text = log.read_text() if log.is_file() else ""
                if "a_evt_frozen" not in text:
                    failures.append(f"block-event assertion did not fire, NUM_CH={num_ch}")
                continue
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


def test_flip_drain():
    failures = run_groups(("drain",))
    assert not failures, "; ".join(failures)


def test_flip_bound():
    failures = run_groups(("bound",))
    assert not failures, "; ".join(failures)


def test_flip_program():
    failures = run_groups(("program",))
    assert not failures, "; ".join(failures)


# Known to fail: the admission still rejects a record of this load that lands
# in time, because a record held by a full share or by the column vectors is
# timed from the largest horizon of all banks of its channel.
@pytest.mark.xfail(strict=True, reason="the shares' waits are timed from the largest bank horizon")
def test_flip_program_no_late():
    failures = run_groups(("program_nolate",))
    assert not failures, "; ".join(failures)


def test_flip_evt_assertion():
    failures = run_groups(("evt",))
    assert not failures, "; ".join(failures)


def test_flip_no_late():
    failures = run_groups(("nolate",))
    assert not failures, "; ".join(failures)
