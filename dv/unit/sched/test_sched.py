# =============================================================================
# test_sched.py : unit tests of the iteration scheduler
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parent))
from sched_model import (  # noqa: E402
    LANES,
    ROWS,
    SLOT_OWNER,
    WIN_SLOTS,
    ChanIn,
    Scheduler,
    weight,
)

NUM_CH = int(os.environ.get("ASB_NUM_CH", "4"))
SCHED_EN = NUM_CH > 1
ROW_MASK = (1 << ROWS) - 1
LAT = 9                            # issue to own clear visible, cycles


def field(value, idx, width):
    return (value >> (idx * width)) & ((1 << width) - 1)


# -----------------------------------------------------------------------------
# Environment: channel timing, nonzero flags and a flip path stand-in
# -----------------------------------------------------------------------------
class Channel:
    def __init__(self, block_ticks):
        self.block_ticks = block_ticks
        self.ticks = block_ticks
        self.arr = 0
        self.sf = 0
        self.epoch = 0
        self.nblk = 7
        self.nz = [0] * WIN_SLOTS
        self.busy = [0] * WIN_SLOTS
        self.pend = [0] * WIN_SLOTS
        self.evt = 0


class SchedTb:
    def __init__(self, dut, map_code, rng, block_ticks=218, fix_rate=0.8, cross_rate=0.3,
                 share_fn=None):
        self.dut = dut
        self.map_code = map_code if SCHED_EN else 0
        self.rng = rng
        self.fix_rate = fix_rate
        self.cross_rate = cross_rate
        self.share_fn = share_fn or (lambda c, t: True)
        self.chans = [Channel(block_ticks) for _ in range(NUM_CH)]
        self.model = Scheduler(NUM_CH, SCHED_EN)
        self.cycle = 0
        self.line_cal = 0
        self.events = {}             # cycle -> list of callables
        self.pred = None             # issue predicted for this cycle
        self.pred_stats = None
        self.issues = []
        self.stats = {k: [0] * NUM_CH for k in ("used", "lent", "borrowed", "abandon", "hist_valid")}
        self.hist = [[] for _ in range(NUM_CH)]
        self.mismatch = []
        self.nz_dirty = True
        self.hold_events = False
        self.refill_fn = None
        self.pend_hold = None
        self.g1_open = [False] * NUM_CH
        self.g1_starts = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.i_clk, 2.5, unit="ns").start())
        dut.i_rst_n.value = 0
        dut.i_map.value = self.map_code
        self.drive_inputs()
        for _ in range(4):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        ins = [self.chan_in(c) for c in range(NUM_CH)]
        self.pred, self.pred_stats = self.model.step(self.map_code, ins, None)
        cocotb.start_soon(self.run())

    def at(self, cycle, fn):
        self.events.setdefault(cycle, []).append(fn)

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------
    def chan_in(self, c):
        ch = self.chans[c]
        busy = sum(1 << s for s in range(WIN_SLOTS) if ch.busy[s])
        pend = sum(1 << s for s in range(WIN_SLOTS) if ch.pend[s])
        if self.pend_hold and self.pend_hold(c, ch):
            pend |= 1 << ((ch.arr - 6) % WIN_SLOTS)
        return ChanIn(ch.evt, ch.arr, ch.sf, ch.epoch, ch.nblk,
                      list(ch.nz), busy, pend, bool(self.share_fn(c, self.cycle)))

    def drive_inputs(self):
        dut = self.dut
        evt = arr = sf = ep = nblk = busy = pend = share = 0
        for c, ch in enumerate(self.chans):
            x = self.chan_in(c)
            evt |= ch.evt << c
            arr |= ch.arr << (3 * c)
            sf |= ch.sf << (2 * c)
            ep |= ch.epoch << (4 * c)
            nblk |= ch.nblk << (3 * c)
            busy |= x.busy << (7 * c)
            pend |= x.pend << (7 * c)
            share |= int(x.share_ok) << c
        dut.i_evt.value = evt
        dut.i_arr_blk.value = arr
        dut.i_sf_cnt.value = sf
        dut.i_epoch.value = ep
        dut.i_nblk.value = nblk
        dut.i_busy.value = busy
        dut.i_pend.value = pend
        dut.i_share_ok.value = share
        if self.nz_dirty:
            nz = 0
            for c, ch in enumerate(self.chans):
                for s in range(WIN_SLOTS):
                    nz |= ch.nz[s] << (ROWS * (WIN_SLOTS * c + s))
            dut.i_nz.value = nz
            self.nz_dirty = False

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            iss = self.sample()
            await FallingEdge(dut.i_clk)
            self.advance(iss)
            self.drive_inputs()
            ins = [self.chan_in(c) for c in range(NUM_CH)]
            fwd = (iss["ch"], iss["slot"]) if iss else None
            self.pred, self.pred_stats = self.model.step(self.map_code, ins, fwd)

    def sample(self):
        dut = self.dut
        iss = None
        if int(dut.o_iss_valid.value):
            v = int(dut.o_iss.value)
            lv = int(dut.o_iss_lane_valid.value)
            lh = int(dut.o_iss_lane_hi.value)
            iss = dict(ch=v >> 15 & 3, slot=v >> 12 & 7, role=v >> 9 & 7, epoch=v >> 5 & 15,
                       sf_cnt=v >> 3 & 3, arr_blk=v & 7, lane_valid=lv,
                       lane_hi=[field(lh, l, 4) if lv >> l & 1 else 0 for l in range(LANES)])
            self.issues.append((self.cycle, iss))
            c = iss["ch"]
            if iss["role"] == 5 and not self.g1_open[c]:
                self.g1_starts.append((self.cycle, self.chans[c].ticks))
            self.g1_open[c] = iss["role"] == 5
        if self.pred is not None or iss is not None:
            p = self.pred
            if p is not None:
                p = dict(p)
                p["lane_hi"] = [h if p["lane_valid"] >> l & 1 else 0
                                for l, h in enumerate(p["lane_hi"])]
            if p != iss:
                self.mismatch.append((self.cycle, p, iss))
        stats = {}
        for k, sig in (("used", dut.o_used), ("lent", dut.o_lent),
                       ("borrowed", dut.o_borrowed), ("abandon", dut.o_abandon),
                       ("hist_valid", dut.o_hist_valid)):
            v = int(sig.value)
            stats[k] = [v >> c & 1 for c in range(NUM_CH)]
            for c in range(NUM_CH):
                self.stats[k][c] += stats[k][c]
        if self.pred_stats is not None:
            for k in ("used", "lent", "borrowed"):
                if stats[k] != self.pred_stats[k]:
                    self.mismatch.append((self.cycle, k, stats[k], self.pred_stats[k]))
        for c, prog in enumerate(self.model.progs):
            for k, mv in (("abandon", prog.out_abandon), ("hist_valid", prog.out_hist_valid)):
                if stats[k][c] != mv:
                    self.mismatch.append((self.cycle, k, c, stats[k][c], mv))
            if stats["hist_valid"][c]:
                h = field(int(dut.o_hist_slots.value), c, 10)
                self.hist[c].append(h)
                if h != prog.out_hist:
                    self.mismatch.append((self.cycle, "hist", c, h, prog.out_hist))
        if iss is not None and iss["role"] in (4, 5):
            sz = field(int(dut.o_snap_zero.value), iss["ch"], ROWS)
            if sz != self.model.progs[iss["ch"]].snap_zero:
                self.mismatch.append((self.cycle, "snap_zero", iss["ch"]))
        return iss

    def advance(self, iss):
        """Environment state for the next cycle."""
        t = self.cycle
        for fn in self.events.pop(t, []):
            fn()
        # The flip path registers the issue now on the bus, so its busy flag
        # shows one cycle later and the issue rule must cover that cycle.
        if iss is not None:
            ch = self.chans[iss["ch"]]
            s = iss["slot"]
            self.at(t + 1, lambda ch=ch, s=s, e=iss["epoch"]: self.mark_busy(ch, s, e))
            cws = [l + LANES * iss["lane_hi"][l] for l in range(LANES) if iss["lane_valid"] >> l & 1]
            self.at(t + LAT, lambda c=iss["ch"], s=s, cws=cws, e=iss["epoch"]: self.decoded(c, s, cws, e))
        # channel ticks and block events
        owner = SLOT_OWNER[self.map_code][self.line_cal] if SCHED_EN else 0
        self.line_cal = (self.line_cal + 1) % 4
        for c, ch in enumerate(self.chans):
            ch.evt = 0
            if c == owner and not self.hold_events:
                ch.ticks -= 1
                if ch.ticks <= 0:
                    ch.evt = 1
                    self.g1_open[c] = False
                    ch.ticks = ch.block_ticks
                    ch.arr = (ch.arr + 1) % 7
                    if ch.arr == 0:
                        ch.sf = (ch.sf + 1) % 4
                    ch.nblk = min(7, ch.nblk + 1)
                    ch.nz[ch.arr] = 0
                    if self.refill_fn:
                        self.refill_fn(c, ch)
                    self.nz_dirty = True

    def mark_busy(self, ch, s, epoch):
        if epoch == ch.epoch:
            ch.busy[s] += 1

    def decoded(self, c, s, cws, epoch):
        ch = self.chans[c]
        if epoch != ch.epoch:
            return
        ch.busy[s] -= 1
        for cw in cws:
            if self.rng.random() < self.fix_rate:
                ch.nz[s] &= ~(1 << cw)
                self.nz_dirty = True
            if self.rng.random() < self.cross_rate:
                tgt = (s + self.rng.choice([1, -1])) % WIN_SLOTS
                ch.pend[tgt] += 1
                d = self.rng.randint(1, 12)
                self.at(self.cycle + d, lambda ch=ch, tgt=tgt, e=epoch:
                        self.landed(ch, tgt, e))

    def landed(self, ch, tgt, epoch):
        if epoch != ch.epoch:
            return
        ch.pend[tgt] -= 1
        ch.nz[tgt] ^= 1 << self.rng.randrange(ROWS)
        self.nz_dirty = True

    def new_epoch(self, c):
        ch = self.chans[c]
        ch.epoch = (ch.epoch + 1) % 16
        ch.busy = [0] * WIN_SLOTS
        ch.pend = [0] * WIN_SLOTS
        ch.nblk = 0
        ch.nz = [0] * WIN_SLOTS
        self.nz_dirty = True

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.i_clk)

    def check(self):
        assert not self.mismatch, f"{len(self.mismatch)} mismatches, first {self.mismatch[:3]}"


def random_nz(rng, density):
    v = 0
    for cw in range(ROWS):
        if rng.random() < density:
            v |= 1 << cw
    return v


def fill_random(tb, rng, density):
    for ch in tb.chans:
        for s in range(WIN_SLOTS):
            ch.nz[s] = random_nz(rng, density)
    tb.nz_dirty = True


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
async def program_run(dut, map_code, seed, ncycles):
    rng = random.Random(seed)
    tb = SchedTb(dut, map_code, rng, block_ticks=120,
                 share_fn=lambda c, t: ((t // 37 + c) % 5) != 0)
    fill_random(tb, rng, 0.05)
    tb.refill_fn = lambda c, ch: ch.nz.__setitem__((ch.arr - 1) % 7, random_nz(rng, 0.08))
    await tb.start()
    await tb.cycles(ncycles)
    tb.check()
    return tb


@cocotb.test()
async def test_program_4x100(dut):
    """Programs against the model in 4x100G: issue order, lanes, the issue
    rule, skips, lending and statistics, cycle by cycle."""
    tb = await program_run(dut, 3, 1, 2500)
    assert len(tb.issues) > (300 if SCHED_EN else 150)
    if SCHED_EN:
        assert sum(tb.stats["borrowed"]) > 0


@cocotb.test(skip=not SCHED_EN)
async def test_program_mixed(dut):
    """The same in 1x200G+2x100G, with share drops and nonzero flags that
    change under the program."""
    tb = await program_run(dut, 2, 2, 2500)
    assert sum(tb.stats["lent"]) == sum(tb.stats["borrowed"])


@cocotb.test()
async def test_program_1x400(dut):
    """The single-channel calendar: every cycle belongs to channel 0."""
    tb = await program_run(dut, 0, 3, 2000)
    assert sum(tb.stats["borrowed"]) == 0


@cocotb.test()
async def test_late_tail_abandon(dut):
    """A program too long for its block: tail decodes start however close the
    block event is, and the unfinished program is abandoned and counted."""
    rng = random.Random(4)
    tb = SchedTb(dut, 0, rng, block_ticks=90, fix_rate=0.0, cross_rate=0.0)
    for ch in tb.chans:
        for s in range(WIN_SLOTS):
            ch.nz[s] = ROW_MASK
    tb.refill_fn = lambda c, ch: [ch.nz.__setitem__(s, ROW_MASK) for s in range(WIN_SLOTS)]
    # a crossing update pending into FROZEN holds the tail decode back until 30 ticks remain
    tb.pend_hold = lambda c, ch: ch.ticks > 30
    await tb.start()
    await tb.cycles(90 * 3 + 20)
    tb.check()
    assert sum(tb.stats["abandon"]) > 0
    # G1 starts in the last 40 ticks before an event, which the withdrawn
    # start deadline refused
    late = [t for t, ticks in tb.g1_starts if ticks < 40]
    assert late, f"no tail decode started near an event: {tb.g1_starts}"


@cocotb.test(skip=not SCHED_EN)
async def test_lend_idle(dut):
    """Idle channels lend their cycles; only channels with work borrow."""
    rng = random.Random(6)
    tb = SchedTb(dut, 3, rng, block_ticks=200, fix_rate=0.0, cross_rate=0.0)
    for s in range(WIN_SLOTS):
        tb.chans[0].nz[s] = ROW_MASK
        tb.chans[1].nz[s] = random_nz(rng, 0.3)
    tb.refill_fn = lambda c, ch: ch.nz.__setitem__((ch.arr - 1) % 7, ROW_MASK if c == 0 else 0)
    await tb.start()
    await tb.cycles(1500)
    tb.check()
    assert tb.stats["used"][2] == 0 and tb.stats["used"][3] == 0
    assert tb.stats["lent"][2] > 0 and tb.stats["lent"][3] > 0
    assert tb.stats["borrowed"][0] > 0


@cocotb.test()
async def test_epoch_restart(dut):
    """An epoch change restarts the channel's program with nothing carried."""
    rng = random.Random(8)
    tb = SchedTb(dut, 3 if SCHED_EN else 0, rng, block_ticks=150)
    fill_random(tb, rng, 0.1)
    await tb.start()
    await tb.cycles(300)
    tb.new_epoch(0)
    await tb.cycles(200)
    tb.chans[0].nblk = 7
    for s in range(WIN_SLOTS):
        tb.chans[0].nz[s] = random_nz(rng, 0.1)
    tb.nz_dirty = True
    await tb.cycles(300)
    tb.check()


def one_cycle_flags(rng):
    """Flags that a decode issues in exactly one cycle: one codeword in each
    of a random set of lanes."""
    v = 0
    for lane in rng.sample(range(LANES), rng.randint(1, LANES)):
        v |= 1 << (lane + LANES * rng.randrange((ROWS - 1 - lane) // LANES + 1))
    return v


@cocotb.test()
async def test_own_issue_busy(dut):
    """Single-cycle decodes with clean groups between them, so that the next
    start is often adjacent to the group whose issue is still on the bus. The
    issue rule counts that issue as busy before the flip path shows it."""
    rng = random.Random(12)
    tb = SchedTb(dut, 0, rng, block_ticks=120, fix_rate=1.0, cross_rate=0.0)

    def refill(c, ch):
        for role in range(1, 6):
            slot = (ch.arr - role) % WIN_SLOTS
            ch.nz[slot] = one_cycle_flags(rng) if rng.random() < 0.5 else 0

    for c, ch in enumerate(tb.chans):
        refill(c, ch)
    tb.refill_fn = refill
    await tb.start()
    await tb.cycles(8000)
    tb.check()
    held = tb.model.progs[0].fwd_held
    dut._log.info("starts held by the own issue on the bus: %d", held)
    assert held >= 20, f"only {held} starts were held by the own issue on the bus"


async def fairness(dut, map_code):
    """All channels saturated: each channel's issue cycles within 3% of its
    weight share over eight block times."""
    rng = random.Random(10 + map_code)
    tb = SchedTb(dut, map_code, rng, block_ticks=218, fix_rate=0.0, cross_rate=0.2)
    for ch in tb.chans:
        for s in range(WIN_SLOTS):
            ch.nz[s] = ROW_MASK
    tb.refill_fn = lambda c, ch: [ch.nz.__setitem__(s, ROW_MASK) for s in range(WIN_SLOTS)]
    await tb.start()
    span = 8 * 218 * 4
    await tb.cycles(200)
    base = list(tb.stats["used"])
    await tb.cycles(span)
    used = [tb.stats["used"][c] - base[c] for c in range(NUM_CH)]
    total = sum(used)
    for c in range(NUM_CH):
        w = weight(map_code, c)
        if w == 0:
            continue
        share = used[c] / total
        assert abs(share - w / 4) <= 0.03 * (w / 4), \
            f"map {map_code} channel {c}: {share:.4f} of the cycles, weight {w}"
    tb.check()


@cocotb.test(skip=not SCHED_EN)
async def test_fairness_4x100(dut):
    """Weight shares held in 4x100G with every channel saturated."""
    await fairness(dut, 3)


@cocotb.test(skip=not SCHED_EN)
async def test_fairness_mixed(dut):
    """Weight shares held in 1x200G+2x100G with every channel saturated."""
    await fairness(dut, 2)


@cocotb.test(skip=not SCHED_EN)
async def test_fairness_2x200(dut):
    """Weight shares held in 2x200G with every channel saturated."""
    await fairness(dut, 1)


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("num_ch, sched_en", [(4, 1), (1, 0)])
def test_sched(num_ch, sched_en):
    from cocotb_tools.runner import get_runner

    import asb_paths

    rtl = asb_paths.rtl_dir()
    sources = [
        rtl / "asb_pkg.sv",
        rtl / "asb_sched_prog.sv",
        rtl / "asb_sched.sv",
    ] + asb_paths.bind_sources("asb_sched")
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    build_dir = asb_paths.build_dir("sched") / f"ch{num_ch}"
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="asb_sched",
        parameters={"NUM_CH": num_ch, "SCHED_EN": sched_en},
        build_args=["--assert", "-Wno-fatal", "-O2", "--x-assign", "unique",
                    "--x-initial", "unique", "-j", "4"] + asb_paths.coverage_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    xml = build_dir / "results.xml"
    runner.test(
        hdl_toplevel="asb_sched",
        test_module="test_sched",
        test_dir=build_dir,
        build_dir=build_dir,
        results_xml=str(xml),
        extra_env={"ASB_NUM_CH": str(num_ch)},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7",
                  f"+verilator+coverage+file+{build_dir / 'coverage_sched.dat'}"],
    )
    asb_paths.check_results(xml, f"scheduler NUM_CH={num_ch}")
