# =============================================================================
# test_tx.py : asb_tx unit tests against the transmit line model
# =============================================================================

import logging
import math
import os
import random
from collections import deque

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamSource

import txmodel as tm

NUM_CH = int(os.environ.get("TX_NUM_CH", "4"))
BEAT = 160
START_BOUND = 80          # line cycles from activation to the first superframe
START_WAIT = 255          # cycles a channel waits for its start level
WORD_ROW_BITS = 17        # 16 information bits and one parity bit of each row
# The descriptor repeats one symbol eight times. All other symbols carry
# scrambled row bits or fill, so eight more equal symbols would have a chance
# of about 2^-64 at each place of the line.
RUN_BOUND = 16
# A wait for accepted symbols fails once it has run for the cycles that the
# count takes at the ready rate, times ACCEPT_MARGIN, plus ACCEPT_SLACK. The
# margin covers the spread of random back-pressure and the slack the start of
# the line, so that a line that stops fails within the bound instead of
# running until the wall clock ends the simulation.
ACCEPT_MARGIN = 1.25
ACCEPT_SLACK = 256
ACCEPT_POLL = 64


def weight(map_code, ch):
    return tm.MAPS[map_code].count(ch)


# -----------------------------------------------------------------------------
# Client source
# -----------------------------------------------------------------------------
class BeatSource(AxiStreamSource):
    """AxiStreamSource for single-beat frames, each driven as whole bus values
    rather than byte by byte."""

    def send_beat(self, data, keep, dest):
        self.queue.put_nowait((data, keep, dest))
        self.idle_event.clear()
        self.active_event.set()
        self.queue_occupancy_frames += 1

    def clear(self):
        while not self.queue.empty():
            self.queue.get_nowait()
        self.queue_occupancy_frames = 0
        self.idle_event.set()
        self.active_event.clear()

    async def _run(self):
        bus = self.bus
        edge = RisingEdge(self.clock)
        self.active = False
        valid = 0
        while True:
            await edge
            if not valid or bus.tready.value:
                if not self.queue.empty() and not self.pause:
                    data, keep, dest = self.queue.get_nowait()
                    self.queue_occupancy_frames -= 1
                    self.dequeue_event.set()
                    bus.tdata.value = data
                    bus.tkeep.value = keep
                    bus.tdest.value = dest
                    bus.tlast.value = 1
                    bus.tvalid.value = valid = 1
                    self.active = True
                else:
                    if valid:
                        bus.tvalid.value = valid = 0
                    self.active = False
                    if self.queue.empty():
                        self.idle_event.set()
                        self.active_event.clear()
                        await self.active_event.wait()


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------
class TxEnv:
    """Client pacing by the space sideband, line capture, event counters."""

    def __init__(self, dut, map_code, seed, nulls=0.0, ready_p=1.0, zero_data=False):
        self.dut = dut
        self.map_code = map_code
        self.seed = seed
        self.nulls = nulls
        self.ready_p = ready_p
        self.zero_data = zero_data
        self.rng = random.Random(seed)
        # per-channel generators, so a channel's bytes never depend on timing
        self.data_rng = [random.Random(seed * 16 + ch) for ch in range(4)]
        self.source = BeatSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                 dut.rst_n, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)
        self.tx_rst = 0
        self.traffic = [weight(map_code, ch) > 0 and ch < NUM_CH for ch in range(4)]
        self.hold = False
        self.segments = [[bytearray()] for _ in range(4)]
        self.pending = deque()
        self.outstanding = [0] * 4
        self.out = []
        self.out_cycle = []
        self.cycle = 0
        self.first_valid = None
        self.gaps = 0
        self.underrun = [0] * 4
        self.discard = [0] * 4
        self.discard_expect = [0] * 4
        self.accept_log = []
        self.stall_hol = 0
        self.ctrl = deque()
        self.rr = 0
        self.space_hist = deque(maxlen=64)
        self.held = None
        self.ready = 0

    def live(self, ch):
        return ch < NUM_CH and weight(self.map_code, ch) > 0 and not (self.tx_rst >> ch) & 1

    async def start(self):
        dut = self.dut
        self.tasks = [cocotb.start_soon(Clock(dut.clk, 2500, unit="ps").start())]
        dut.rst_n.value = 0
        dut.map.value = self.map_code
        dut.tx_rst.value = 0
        dut.sym_ready.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        self.tasks += [cocotb.start_soon(self._drive()), cocotb.start_soon(self._monitor())]

    def stop(self):
        for t in self.tasks:
            t.cancel()
        self.source.clear()
        self.source.assert_reset(True)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def make_beat(self, ch):
        rng = self.data_rng[ch]
        data = bytes(BEAT) if self.zero_data else rng.randbytes(BEAT)
        keep = (1 << BEAT) - 1
        payload = data
        # the line takes 140 bytes a cycle, so null bytes stay rare on average
        if self.nulls and rng.random() < self.nulls:
            nnull = rng.choice([1, 2, 3, 7, 12, rng.randrange(16), rng.randrange(16)])
            if rng.random() < 0.05:
                nnull = rng.choice([80, 159, 160])
            nulls = set(rng.sample(range(BEAT), nnull))
            buf = bytearray(data)
            for i in nulls:
                buf[i] = 0xEE
                keep &= ~(1 << i)
            data = bytes(buf)
            payload = bytes(b for i, b in enumerate(data) if i not in nulls)
        return int.from_bytes(data, "little"), keep, payload

    def queue_beat(self, ch):
        data, keep, payload = self.make_beat(ch)
        self.source.send_beat(data, keep, ch)
        self.pending.append((ch, payload))
        self.outstanding[ch] += 1

    def _pace(self, space):
        """Send to the channel with the most free beats not yet spoken for."""
        if self.hold or self.source.count() >= 2:
            return
        best, best_credit = None, 0
        for i in range(4):
            ch = (self.rr + i) % 4
            if self.traffic[ch] and self.live(ch):
                credit = ((space >> (4 * ch)) & 15) - self.outstanding[ch]
                if credit > best_credit:
                    best, best_credit = ch, credit
        if best is not None:
            self.queue_beat(best)
            self.rr = best + 1

    async def _drive(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            ready = 1 if self.rng.random() < self.ready_p else 0
            if ready != self.ready:
                dut.sym_ready.value = ready
                self.ready = ready
            while self.ctrl and self.ctrl[0][0] <= self.cycle:
                _, fn = self.ctrl.popleft()
                fn()

    def at(self, cycle, fn):
        """Apply fn just after the rising edge that starts the given cycle."""
        self.ctrl.append((cycle, fn))
        self.ctrl = deque(sorted(self.ctrl, key=lambda x: x[0]))

    def set_tx_rst(self, value):
        self.tx_rst = value
        self.dut.tx_rst.value = value

    # -------------------------------------------------------------------------
    # Capture
    # -------------------------------------------------------------------------
    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            mon = dut.mon.value.to_unsigned()
            sv, sr = mon & 1, (mon >> 1) & 1
            tv, tr = (mon >> 2) & 1, (mon >> 3) & 1
            dest = (mon >> 4) & 3
            under, disc = (mon >> 6) & 15, (mon >> 10) & 15
            space = (mon >> 14) & 0xFFFF

            if self.held is not None:
                assert sv and dut.sym.value.to_unsigned() == self.held, "symbols changed before they were taken"
                self.held = None
            if sv:
                if self.first_valid is None:
                    self.first_valid = self.cycle
                if sr:
                    self.out.append(dut.sym.value.to_unsigned())
                    self.out_cycle.append(self.cycle)
                else:
                    self.held = dut.sym.value.to_unsigned()
            elif self.first_valid is not None:
                self.gaps += 1

            for ch in range(4):
                self.underrun[ch] += (under >> ch) & 1
                self.discard[ch] += (disc >> ch) & 1
            if under and os.environ.get("TX_DEBUG"):
                hist = " ".join(f"{h:04x}" for h in list(self.space_hist)[-40:])
                dut._log.info(f"underrun {under:x} in cycle {self.cycle}, space before: {hist}")

            self.space_hist.append(space)
            for ch in range(4):
                if not self.live(ch):
                    assert (space >> (4 * ch)) & 15 == 0, f"space shown for inactive channel {ch}"
            # a beat is taken from the first cycle after the core reset on
            if tv:
                room = ((space >> (4 * dest)) & 15) > 0
                assert tr == int(room or not self.live(dest)), \
                    "tready does not follow the space of TDEST"
                if not tr:
                    self.stall_hol += 1

            # credits count the beat of this handshake until the space shows it
            self._pace(space)

            if tv and tr:
                ch, payload = self.pending.popleft()
                assert ch == dest, "beats left the source out of order"
                self.outstanding[ch] -= 1
                self.accept_log.append((self.cycle, ch, self.live(ch)))
                if self.live(ch):
                    self.segments[ch][-1] += payload
                else:
                    self.discard_expect[ch] += 1

    async def run(self, cycles):
        await ClockCycles(self.dut.clk, cycles)

    async def run_accepted(self, n):
        assert self.ready_p > 0, "no symbol can be accepted with the line ready held low"
        bound = math.ceil(n / self.ready_p * ACCEPT_MARGIN) + ACCEPT_SLACK
        start = self.cycle
        while len(self.out) < n:
            spent = self.cycle - start
            assert spent < bound, \
                (f"{len(self.out)} of {n} symbols accepted after {spent} cycles, past the bound "
                 f"of {bound} for a ready rate of {self.ready_p}")
            await ClockCycles(self.dut.clk, min(ACCEPT_POLL, bound - spent))
        self.dut._log.info(f"{n} symbols accepted in {self.cycle - start} cycles, bound {bound}")

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def samples(self):
        return np.stack([tm.sym_from_int(v) for v in self.out])

    def fill(self, n):
        """Fill samples of line cycles 0 to n-1, from the model."""
        if getattr(self, "_fill", None) is None or len(self._fill) < n:
            self._fill = tm.fill_cycles(n + 1024)
        return self._fill[:n]

    def channel_cycles(self, samples, ch, cal0=0):
        slots = tm.MAPS[self.map_code]
        idx = [n for n in range(len(samples)) if slots[(cal0 + n) % 4] == ch]
        return samples[idx], idx

    def check_channel(self, samples, ch, stream=None, skip=0, first_tick=0, log=True):
        """Bit-exact check of one channel against the model from its start.

        Returns the channel cycles, the start tick and the plan.
        """
        cyc_all, idx = self.channel_cycles(samples, ch)
        cyc_all = cyc_all[first_tick:]
        # every cycle before the start is fill, so the start is the first other one
        fill = self.fill(len(samples))[idx[first_tick:]]
        nz = [t for t in range(len(cyc_all)) if not np.array_equal(cyc_all[t], fill[t])]
        assert nz, f"channel {ch} never started"
        start = nz[0]
        line_idx = idx[first_tick + start]
        assert line_idx % 4 == tm.first_slot(self.map_code, ch), \
            f"channel {ch} started in slot {line_idx % 4}"
        cyc = cyc_all[start:]
        ngrp = len(cyc) // 3
        cyc = cyc[:ngrp * 3]
        rows = tm.decode_channel(cyc)
        tm.check_staircase(rows)
        tm.check_overhead(rows, self.map_code, ch)
        for t in range(0, len(cyc), tm.SF_TICKS):
            tm.check_marker_symbols(cyc[t], self.map_code, ch)
        if stream is None:
            stream = self.segments[ch][-1]
        plan, used = tm.match_plan(rows, stream)
        model, used_m = tm.ChannelModel(self.map_code, ch).cycles(stream, plan)
        assert used_m == used
        diff = np.nonzero((model != cyc).any(axis=(1, 2)))[0]
        assert len(diff) == 0, f"channel {ch}: {len(diff)} cycles differ from the model, first at tick {diff[0]}"
        first_data = plan.index(True) if True in plan else len(plan)
        zero_rows = plan[first_data:].count(False)
        if log:
            self.dut._log.info(
                f"ch{ch}: start tick {start} (line {line_idx}), {len(cyc)} cycles, {len(rows)} rows, "
                f"{len(rows) // tm.BLK_ROWS} blocks, {used} bytes, idle rows {first_data}, zero rows {zero_rows}")
        return cyc_all, start, plan, zero_rows

    def check_common(self):
        for ch in range(4):
            assert self.discard[ch] == self.discard_expect[ch] * (ch < NUM_CH), \
                f"discard count ch{ch}: {self.discard[ch]} pulses for {self.discard_expect[ch]} beats"


async def init(dut, map_code, seed, **kw):
    env = TxEnv(dut, map_code, seed, **kw)
    await env.start()
    return env


def check_map_run(env, min_ticks):
    s = env.samples()
    for ch in tm.map_channels(env.map_code):
        if ch >= NUM_CH:
            continue
        cyc, start, plan, zero_rows = env.check_channel(s, ch)
        assert len(cyc) - start >= min_ticks, f"ch{ch} ran only {len(cyc) - start} ticks"
        assert zero_rows == 0, f"ch{ch}: {zero_rows} zero rows under paced traffic"
        assert env.underrun[ch] == 0, f"ch{ch}: underrun pulses under paced traffic"
        assert start <= START_BOUND
        assert plan[0], f"ch{ch}: first row without client data"
    env.check_common()
    if env.ready_p == 1.0:
        assert env.gaps == 0, f"{env.gaps} cycles without valid symbols at full rate"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def map_1x400g(dut):
    """1x400G over a superframe and a half, line rate sustained."""
    env = await init(dut, 0, seed=11)
    for k in range(12):
        env.at(300 + 100 * k, lambda ch=1 + k % 3: env.queue_beat(ch))
    await env.run_accepted(tm.SF_TICKS + 700)
    check_map_run(env, tm.SF_TICKS + 600)


@cocotb.test(skip=NUM_CH == 1)
async def map_2x200g_discard(dut):
    """2x200G across a superframe, with beats to the absent channels."""
    env = await init(dut, 1, seed=12, ready_p=0.9)
    for k in range(40):
        ch = 2 + (k % 2)
        env.at(100 + 80 * k, lambda ch=ch: env.queue_beat(ch))
    await env.run_accepted(2 * tm.SF_TICKS + 200)
    check_map_run(env, tm.SF_TICKS + 50)
    assert sum(env.discard_expect[2:]) == 40


@cocotb.test(skip=NUM_CH == 1)
async def map_1x200g_2x100g_nulls(dut):
    """1x200G+2x100G with null bytes, across a superframe of the 100G channels."""
    env = await init(dut, 2, seed=13, nulls=0.3)
    await env.run_accepted(4 * tm.SF_TICKS + 160)
    check_map_run(env, tm.SF_TICKS + 10)


@cocotb.test(skip=NUM_CH == 1)
async def map_4x100g_backpressure(dut):
    """4x100G with random output back-pressure and null bytes."""
    env = await init(dut, 3, seed=14, nulls=0.1, ready_p=0.75)
    await env.run_accepted(4 * tm.SF_TICKS + 160)
    check_map_run(env, tm.SF_TICKS + 10)


@cocotb.test()
async def underrun(dut):
    """A client that stops: whole rows are zero filled and counted."""
    map_code = 1 if NUM_CH > 1 else 0
    ch = 1 if NUM_CH > 1 else 0
    env = await init(dut, map_code, seed=15)
    env.at(600, lambda: env.traffic.__setitem__(ch, False))
    env.at(700, lambda: env.traffic.__setitem__(ch, True))
    env.at(1100, lambda: env.traffic.__setitem__(ch, False))
    env.at(1300, lambda: env.traffic.__setitem__(ch, True))
    await env.run(2000)
    s = env.samples()
    for c in tm.map_channels(map_code):
        _, _, plan, zero_rows = env.check_channel(s, c)
        if c != ch:
            assert zero_rows == 0 and env.underrun[c] == 0
        else:
            lanes = 3 if ch == 0 else 2
            dut._log.info(f"ch{ch}: {zero_rows} zero rows, {env.underrun[ch]} underrun pulses")
            assert plan[0] and zero_rows > 0
            assert -(-zero_rows // lanes) <= env.underrun[ch] <= zero_rows
    env.check_common()


def longest_run(samples):
    """Longest run of equal symbols in line order, a symbol being equal when
    XI, XQ, YI and YQ all equal those of the symbol before."""
    flat = np.ascontiguousarray(samples, dtype=np.int8).reshape(-1, 4).view(np.int32).ravel()
    if len(flat) == 0:
        return 0
    edges = np.concatenate(([0], np.flatnonzero(np.diff(flat)) + 1, [len(flat)]))
    return int(np.diff(edges).max())


@cocotb.test()
async def idle_client_line(dut):
    """1x400G with an idle client and with a client sending zero bytes, from
    the end of the core reset: the line, fill and superframes alike, has no
    long run of one symbol, the fill and the superframes match the model, and
    both lines from the superframe start match each other."""
    lines = {}
    for zero_data in (False, True):
        env = await init(dut, 0, seed=18, zero_data=zero_data)
        if not zero_data:
            env.traffic = [False] * 4
        await env.run_accepted(2 * tm.SF_TICKS)
        env.stop()
        s = env.samples()
        stream = bytes(env.segments[0][-1])
        cyc, start, plan, _ = env.check_channel(s, 0, stream=stream)
        framed = cyc[start:start + (len(cyc) - start) // 3 * 3]
        assert len(framed) >= tm.SF_TICKS, f"only {len(framed)} cycles after the superframe start"
        model, _ = tm.ChannelModel(0, 0).cycles(stream, plan)
        run = longest_run(s)
        name = "zero bytes" if zero_data else "idle"
        dut._log.info(f"{name}: {len(s)} line cycles from the reset, longest run {run} symbols; "
                      f"{start} fill cycles before the superframe (run {longest_run(s[:start])}), "
                      f"{len(framed)} framed cycles (run {longest_run(framed)}, model {longest_run(model)}), "
                      f"{env.underrun[0]} underrun pulses")
        assert env.first_valid is not None and len(s) >= start + tm.SF_TICKS
        assert run <= RUN_BOUND, f"{name}: run of {run} equal symbols from the reset"
        # rows zero filled before the first client byte pulse no underrun
        assert env.underrun[0] == 0
        if zero_data:
            assert stream and not any(stream) and all(plan) and start <= START_BOUND
        else:
            assert not stream and not any(plan) and start <= START_WAIT + START_BOUND
        lines[zero_data] = framed
        env.check_common()
    n = min(len(lines[False]), len(lines[True]))
    assert np.array_equal(lines[False][:n], lines[True][:n]), "zero fill and zero bytes give different lines"


def interleaver_positions():
    """Row and column of information bit j of word w of a row group, written
    out from the Specification section 3.3."""
    p = 30 * np.arange(tm.HAM_K)[None, :] + np.arange(tm.GRP_TICKS * tm.HAM_WORDS)[:, None]
    info = p < tm.GRP_ROWS * tm.ROW_INFO
    q = p - tm.GRP_ROWS * tm.ROW_INFO
    row = np.where(info, p // tm.ROW_INFO, q // tm.ROW_PAR)
    col = np.where(info, p % tm.ROW_INFO, tm.ROW_INFO + q % tm.ROW_PAR)
    return row, col


@cocotb.test()
async def interleaver_spread(dut):
    """Every Hamming word of a row group takes bits of all seven rows of its
    group, and the line places the rows' bits in the words the same way."""
    row, col = interleaver_positions()
    assert np.array_equal(row, tm.ILV_ROW) and np.array_equal(col, tm.ILV_COL), "model tables differ from 3.3"
    cells = tm.ILV_ROW * tm.ROW_BITS + tm.ILV_COL
    assert len(np.unique(cells)) == tm.GRP_ROWS * tm.ROW_BITS, "positions are not a permutation of the group"
    per_row = np.stack([(tm.ILV_ROW == r).sum(axis=1) for r in range(tm.GRP_ROWS)], axis=1)
    parity = np.stack([((tm.ILV_ROW == r) & (tm.ILV_COL >= tm.ROW_INFO)).sum(axis=1)
                       for r in range(tm.GRP_ROWS)], axis=1)
    dut._log.info(f"bits of one word in one row: {per_row.min()} to {per_row.max()}, "
                  f"parity bits {parity.min()} to {parity.max()}")
    assert per_row.min() >= 1, "a word misses a row of its group"
    assert per_row.max() <= WORD_ROW_BITS and (per_row == WORD_ROW_BITS).all()
    assert (parity == 1).all()

    # the line against the rows of the model, placed by the formula above
    env = await init(dut, 0, seed=19)
    await env.run_accepted(START_BOUND + 3 * 120)
    s = env.samples()
    cyc, start, plan, _ = env.check_channel(s, 0)
    ngrp = (len(cyc) - start) // 3
    assert ngrp >= 100
    bits, _ = tm.demap(cyc[start:start + 3 * ngrp])
    words = bits.reshape(ngrp, tm.GRP_TICKS * tm.HAM_WORDS, tm.HAM_N)[:, :, :tm.HAM_K]
    info, _ = tm.frame_rows(bytes(env.segments[0][-1]), plan[:tm.GRP_ROWS * ngrp], 0, 0)
    rows = tm.Staircase().encode(info).reshape(ngrp, tm.GRP_ROWS, tm.ROW_BITS)
    wrong = int((words != rows[:, row, col]).sum())
    assert wrong == 0, f"{wrong} word bits differ from their row positions"
    env.check_common()


async def reset_runs(dut, map_code, ch, seed, reset_at=900):
    """Two runs from core reset with the same client data, the second with a
    soft reset of one channel while a beat for it is held at the ingress, and
    a beat for it in the first cycle after the reset ends."""
    runs = []
    state = {}
    for with_reset in (False, True):
        env = await init(dut, map_code, seed=seed, nulls=0.05)

        async def control():
            phase = 0
            while True:
                await FallingEdge(dut.clk)
                c = env.cycle
                tv = int(dut.s_axis_tvalid.value)
                if phase == 0 and c >= reset_at:
                    # hold a beat for the channel while its buffer is full,
                    # stopping the line until it is
                    if ((dut.space.value.to_unsigned() >> (4 * ch)) & 15) == 0 and env.outstanding[ch] == 0:
                        env.traffic[ch] = False
                        env.queue_beat(ch)
                        phase = 1
                    elif c >= reset_at + 8:
                        env.ready_p = 0.0
                elif phase == 1:
                    if tv and not int(dut.s_axis_tready.value) and int(dut.s_axis_tdest.value) == ch:
                        state["pending"] = c
                        env.at(c + 1, lambda: env.set_tx_rst(1 << ch))
                        env.at(c + 1, lambda: setattr(env, "ready_p", 1.0))
                        phase = 2
                    elif env.outstanding[ch] == 0:
                        env.traffic[ch] = True
                        phase = 0
                elif phase == 2 and c >= state["pending"] + 60:
                    env.hold = True
                    phase = 3
                elif phase == 3 and env.source.idle() and not tv:
                    # the beat goes on the bus as the reset ends
                    env.segments[ch].append(bytearray())
                    env.queue_beat(ch)
                    state["release"] = c + 1
                    env.at(c + 1, lambda: env.set_tx_rst(0))
                    env.at(c + 2, lambda: setattr(env, "hold", False))
                    env.at(c + 2, lambda: env.traffic.__setitem__(ch, True))
                    phase = 4

        if with_reset:
            ctl = cocotb.start_soon(control())
        await env.run(reset_at + 1400)
        if with_reset:
            ctl.cancel()
        env.stop()
        env.check_common()
        runs.append(env)

    a, b = runs
    assert "release" in state, "the reset sequence did not complete"
    rel, pend = state["release"], state["pending"]
    discarded = [c for (c, d, lv) in b.accept_log if d == ch and not lv]
    assert discarded and discarded[0] == pend + 1, "the held beat was not taken when the reset began"
    after = [c for (c, d, lv) in b.accept_log if d == ch and c >= rel]
    assert after and after[0] == rel, f"first beat after the reset taken in cycle {after[:1]}, reset ended {rel}"
    dut._log.info(f"beat held from cycle {pend}, discarded in {discarded[0]}, reset ends in {rel}")
    assert b.gaps == 0, "the line stopped during the reset"

    sa, sb = a.samples(), b.samples()
    n = min(len(sa), len(sb))
    for c in tm.map_channels(map_code):
        if c == ch:
            continue
        ca, _ = a.channel_cycles(sa[:n], c)
        cb, _ = b.channel_cycles(sb[:n], c)
        assert np.array_equal(ca, cb), f"channel {c} changed by the reset of channel {ch}"
        b.check_channel(sb, c)
        assert b.underrun[c] == 0

    # before the reset the channel matches the run without it, then it sends
    # fill until its new superframe
    ca, _ = a.channel_cycles(sa[:n], ch)
    cb, idx = b.channel_cycles(sb, ch)
    k = max(t for t, i in enumerate(idx) if b.out_cycle[i] <= pend - 8)
    assert np.array_equal(ca[:k], cb[:k]), "channel differs before its reset"
    first = max(t for t, i in enumerate(idx) if b.out_cycle[i] <= pend + 16)
    _, start, plan, zero_rows = b.check_channel(sb, ch, stream=b.segments[ch][-1], first_tick=first)
    assert np.array_equal(cb[first:first + start], b.fill(len(sb))[idx[first:first + start]])
    assert b.out_cycle[idx[first + start]] > rel
    assert plan[0] and zero_rows == 0 and b.underrun[ch] == 0


@cocotb.test(skip=NUM_CH == 1)
async def soft_reset_4x100g(dut):
    """Soft reset of one 100G channel under traffic, the others unchanged."""
    await reset_runs(dut, 3, 2, seed=16, reset_at=800)


@cocotb.test()
async def soft_reset_1x400g(dut):
    """Soft reset of the 400G channel under traffic and its restart at line rate."""
    await reset_runs(dut, 0, 0, seed=17, reset_at=700)


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def test_tx_4ch():
    import run_tx
    assert run_tx.build_and_run(4) == 0


def test_tx_1ch():
    import run_tx
    assert run_tx.build_and_run(1) == 0
