# =============================================================================
# test_frm_rx.py : unit tests of the frame aligner against the Python model
# =============================================================================

from __future__ import annotations

import os
import random
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from asb_paths import build_dir, build_lock, check_results, coverage_args, read_results, rtl_dir
from frm_rx_model import (
    LATENCY, MAP_1X400, MAP_1X200_2X100, MAP_2X200, MAP_4X100, MAP_NAMES, SF_TICKS, SLOT_OWNER, SYMS,
    FrmRxModel, Overlay, channels, digest_rotated, first_slot, gen_aligned_block, line_cycle, llr_to_int,
    overhead_bits, sf_period, weight,
)

HERE = Path(__file__).resolve().parent
BUILD = build_dir("frm_rx")
COVERAGE = coverage_args()
SEED = 20261220
CLK_PS = 2500
TB_DELAY = 3                       # two input and one output register in the testbench
BLOCK = 256                        # aligned cycles generated at once
DIGEST_BATCH = 512                 # output digests compared at once
_CLOCK: dict = {}


# -----------------------------------------------------------------------------
# Transmit-side schedule of superframe starts
# -----------------------------------------------------------------------------
@dataclass
class Mod:
    """Change to one superframe start of one channel."""
    absent: bool = False
    flips: int = 0
    map_: int | None = None
    ch: int | None = None
    desc_flips: list[int] = field(default_factory=list)


class Stream:
    def __init__(self, rng: np.random.Generator, map_: int, tx_phase: int, starts: dict[int, int]):
        self.rng = rng
        self.map_ = map_
        self.tx_phase = tx_phase
        self.starts = dict(starts)
        self.mods: dict[tuple[int, int], Mod] = {}
        self.extra: dict[int, Overlay] = {}
        self.default_flips = 0
        for c, n in self.starts.items():
            if weight(map_, c) < 4:
                assert self.tx_slot(n) == first_slot(map_, c), "superframe start outside the first slot"

    @staticmethod
    def aligned_start(map_: int, ch: int, tx_phase: int, lo: int, hi: int, rng: np.random.Generator) -> int:
        """Random superframe start in [lo, hi) that lies in the channel's first slot."""
        while True:
            n = int(rng.integers(lo, hi))
            if weight(map_, ch) == 4 or (n + tx_phase) % 4 == first_slot(map_, ch):
                return n

    def tx_slot(self, n: int) -> int:
        return (n + self.tx_phase) % 4

    def tx_owner(self, n: int) -> int:
        return SLOT_OWNER[self.map_][self.tx_slot(n)]

    def period(self, ch: int) -> int:
        return sf_period(self.map_, ch)

    def marker_cycle(self, ch: int, j: int) -> int:
        return self.starts[ch] + j * self.period(ch)

    def marker_index(self, ch: int, n: int) -> int | None:
        if ch not in self.starts or n < self.starts[ch]:
            return None
        j, rem = divmod(n - self.starts[ch], self.period(ch))
        return j if rem == 0 else None

    def tx_sf_pos(self, ch: int, n: int) -> int:
        d = n - self.starts[ch]
        rounds, rem = divmod(d, 4)
        s0 = self.tx_slot(self.starts[ch])
        own = rounds * weight(self.map_, ch)
        own += sum(1 for k in range(rem) if SLOT_OWNER[self.map_][(s0 + k) % 4] == ch)
        return own % SF_TICKS

    def overlays(self, n: int) -> list[Overlay]:
        result = []
        ch = self.tx_owner(n)
        j = self.marker_index(ch, n)
        if j is not None:
            mod = self.mods.get((ch, j), Mod(flips=self.default_flips))
            if not mod.absent:
                bits = overhead_bits(
                    self.rng,
                    self.map_ if mod.map_ is None else mod.map_,
                    ch if mod.ch is None else mod.ch,
                    mod.flips,
                    mod.desc_flips,
                )
                result.append(Overlay(0, bits))
        if n in self.extra:
            result.append(self.extra[n])
        return result


# -----------------------------------------------------------------------------
# Bench: drives the testbench, runs the model, compares every output cycle
# -----------------------------------------------------------------------------
@dataclass
class Event:
    out_index: int
    kind: str
    ch: int
    epoch: int


class Bench:
    def __init__(self, dut, *, map_: int, thr: int = 4, lock: int = 2, unlock: int = 3,
                 offset: int = 0, seed: int | None = None, gap: float = 0.1, single: bool = False):
        self.dut = dut
        self.rng = np.random.default_rng(seed if seed is not None else random.getrandbits(32))
        self.single = single
        self.num_ch = 1 if single else 4
        self.map_ = MAP_1X400 if single else map_
        self.cfg_map = map_
        self.thr = thr
        self.lock = lock
        self.unlock = unlock
        self.offset = offset
        self.gap = gap
        self.seed = int(self.rng.integers(0, 2**63))
        self.model = FrmRxModel(self.num_ch, map_, thr, lock, unlock)
        self.stream: Stream | None = None
        self.n = 0
        self.out_index = 0
        self.prev_aligned = np.zeros((SYMS, 8), dtype=np.int16)
        self.rx_rst = 0
        self.rst_sched: dict[int, int] = {}
        self.offset_sched: dict[int, int] = {}
        self.events: list[Event] = []
        self.outputs: list[tuple] = []
        self.aligned_check = True
        self.tx_checks = True
        self.full_checks = 0
        self.live_checks = 0
        self.burst = 0
        self.force_valid = 0
        self.block: np.ndarray | None = None
        self.block_first = 0
        self.block_overlays: dict[int, list[Overlay]] = {}
        self.deferred: list[tuple] = []
        self._written: dict[str, int] = {}
        self._status = dut.o_status._handle

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------
    def _write(self, name: str, value: int) -> None:
        if self._written.get(name) != value:
            getattr(self.dut, name).value = value
            self._written[name] = value

    async def start(self, settle: int = 3) -> None:
        # the clock task ends with the test that started it
        if "clock" not in _CLOCK or _CLOCK["clock"].done():
            _CLOCK["clock"] = cocotb.start_soon(Clock(self.dut.i_clk, CLK_PS, unit="ps").start())
        self._written.clear()
        self._write("i_rst_n", 0)
        self._write("i_tb_valid", 0)
        # a build gets its gated clock only after the reset has passed the
        # testbench register, so that it never leaves reset from a random state
        for _ in range(TB_DELAY):
            await RisingEdge(self.dut.i_clk)
        self._write("i_tb_single", int(self.single))
        self._write("i_tb_seed", self.seed)
        self._write("i_tb_offset", self.offset)
        self._write("i_ovl0_en", 0)
        self._write("i_ovl1_en", 0)
        self._write("i_map", self.cfg_map)
        self._write("i_rx_rst", 0)
        self._write("i_sync_thr", self.thr)
        self._write("i_lock_cnt", self.lock)
        self._write("i_unlock_cnt", self.unlock)
        # long enough to pass the testbench registers on both sides
        for i in range(TB_DELAY + 3):
            await RisingEdge(self.dut.i_clk)
            # outputs of a build in reset: no valid cycle, no lock, no pulse
            if i >= TB_DELAY + 1:
                status = int(self._status.get_signal_val_binstr(), 2)
                assert status & ((1 << 64) - 1) & ~((1 << 21) - 2) == 0, f"output during reset: {status & 0x1FFFFFFFF:#x}"
        self._write("i_rst_n", 1)
        await self.idle(settle)

    def set_stream(self, stream: Stream) -> None:
        self.stream = stream

    # -------------------------------------------------------------------------
    # One clock
    # -------------------------------------------------------------------------
    def _valid_now(self) -> bool:
        if self.force_valid > 0:
            self.force_valid -= 1
            return True
        if self.burst > 0:
            self.burst -= 1
            return False
        if self.gap > 0 and self.rng.random() < 0.01:
            self.burst = int(self.rng.integers(2, 20))
        return self.rng.random() >= self.gap

    def _aligned(self, n: int) -> tuple[np.ndarray, list[Overlay]]:
        """Aligned cycle n, generated in blocks."""
        if self.block is None or not self.block_first <= n < self.block_first + len(self.block):
            count = BLOCK
            ovls = {m: self.stream.overlays(m) for m in range(n, n + count)} if self.stream else {}
            self.block_overlays = {m: o for m, o in ovls.items() if o}
            self.block = gen_aligned_block(self.seed, n, count, self.block_overlays)
            self.block_first = n
        return self.block[n - self.block_first], self.block_overlays.get(n, [])

    async def step(self, allow_valid: bool = True) -> None:
        valid = allow_valid and self._valid_now()
        line = None
        if valid:
            n = self.n
            if n in self.rst_sched:
                self.rx_rst = self.rst_sched.pop(n)
            if n in self.offset_sched:
                self.offset = self.offset_sched.pop(n)
                self._write("i_tb_offset", self.offset)
                self.aligned_check = False
            cur, overlays = self._aligned(n)
            line = line_cycle(self.prev_aligned, cur, self.offset)
            self.prev_aligned = cur
            self.n += 1
            for i in range(2):
                if i < len(overlays):
                    self._write(f"i_ovl{i}_en", 1)
                    self._write(f"i_ovl{i}_pos", overlays[i].pos)
                    self._write(f"i_ovl{i}_bits", int.from_bytes(
                        np.packbits(overlays[i].bits, bitorder="little").tobytes(), "little"))
                else:
                    self._write(f"i_ovl{i}_en", 0)
        self._write("i_tb_valid", int(valid))
        self._write("i_rx_rst", self.rx_rst)

        await RisingEdge(self.dut.i_clk)

        status = int(self._status.get_signal_val_binstr(), 2)
        u = self.model.clock_no
        self.model.clock(valid, line, self.rx_rst)
        self._check(u, status, self.model.expected.pop(u - TB_DELAY, None))

    async def idle(self, clocks: int) -> None:
        for _ in range(clocks):
            await self.step(allow_valid=False)

    async def run_to(self, n_end: int) -> None:
        """Run until aligned cycle n_end - 1 has been sent."""
        # the stream may have changed since the last run
        self.block = None
        while self.n < n_end:
            await self.step()

    async def drain(self) -> None:
        await self.idle(LATENCY + TB_DELAY + 1)
        self._check_digests()

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def _check(self, u: int, status: int, exp) -> None:
        got_valid = status & 1
        tag = (status >> 1) & 0xFFFFF
        got = dict(
            epoch=tag & 0xF,
            sf_pos=(tag >> 4) & 0x7FF,
            slot=(tag >> 15) & 3,
            ch=(tag >> 17) & 3,
            live=(tag >> 19) & 1,
            lof=(status >> 21) & 0xF,
            lock=(status >> 25) & 0xF,
            locked=(status >> 29) & 0xF,
            digest=status >> 64,
        )
        where = f"clock {u}, output {self.out_index}"
        if exp is None:
            assert got_valid == 0 and got["locked"] == 0, f"{where}: output before the first input"
            return
        assert got_valid == int(exp.valid), f"{where}: o_valid {got_valid}, expected {int(exp.valid)}"
        assert got["locked"] == exp.locked, f"{where}: o_locked {got['locked']:04b}, expected {exp.locked:04b}"
        if not exp.valid:
            return
        for name in ("live", "ch", "slot", "sf_pos", "epoch", "lof", "lock"):
            assert got[name] == getattr(exp, name), (
                f"{where}: {name} {got[name]}, expected {getattr(exp, name)} (model {exp})")
        # digests are compared in batches, the whole bus on a sample of cycles
        # and on every superframe start
        self.deferred.append((where, got["digest"], exp.prev, exp.cur, exp.rot))
        if len(self.deferred) >= DIGEST_BATCH:
            self._check_digests()
        if (exp.live and exp.sf_pos == 0) or self.rng.random() < 0.01:
            got_llr = self.dut.out_llr_r.value.to_unsigned()
            assert got_llr == llr_to_int(exp.llr()), f"{where}: o_llr differs (rotation {exp.rot})"
            self.full_checks += 1

        if exp.lock:
            self.events.append(Event(self.out_index, "lock", exp.ch, exp.epoch))
            self.aligned_check = True
        if exp.lof:
            self.events.append(Event(self.out_index, "lof", exp.ch, exp.epoch))

        # checks from the transmit schedule, independent of the model state
        n = self.out_index - 1
        if exp.live and self.aligned_check and self.tx_checks and self.stream is not None:
            assert exp.rot == self.offset, f"{where}: live cycle rotated by {exp.rot}, line offset {self.offset}"
            assert got["ch"] == self.stream.tx_owner(n), f"{where}: live cycle of channel {got['ch']} is not its own"
            if self.map_ != MAP_1X400:
                assert got["slot"] == self.stream.tx_slot(n), f"{where}: calendar phase differs"
            assert got["sf_pos"] == self.stream.tx_sf_pos(got["ch"], n), (
                f"{where}: sf_pos {got['sf_pos']}, transmitter at {self.stream.tx_sf_pos(got['ch'], n)}")
            self.live_checks += 1

        self.outputs.append((self.out_index, got["live"], got["ch"], got["slot"], got["sf_pos"], got["epoch"]))
        self.out_index += 1

    def _check_digests(self) -> None:
        if not self.deferred:
            return
        pairs = np.stack([np.concatenate([d[2], d[3]]) for d in self.deferred])
        rots = np.array([d[4] for d in self.deferred])
        expected = digest_rotated(pairs, rots)
        for (where, got, _, _, rot), exp in zip(self.deferred, expected):
            assert got == int(exp), f"{where}: o_llr digest differs (rotation {rot})"
        self.deferred = []

    # -------------------------------------------------------------------------
    # Queries for the scenario checks
    # -------------------------------------------------------------------------
    def locks(self, ch: int) -> list[Event]:
        return [e for e in self.events if e.kind == "lock" and e.ch == ch]

    def lofs(self, ch: int) -> list[Event]:
        return [e for e in self.events if e.kind == "lof" and e.ch == ch]

    def out_of(self, n: int) -> int:
        """Output index of aligned cycle n."""
        return n + 1

    def report(self, name: str) -> None:
        self.dut._log.info(
            f"{name}: {MAP_NAMES[self.map_]}, {self.n} aligned cycles, {self.model.clock_no} clocks, "
            f"{len(self.events)} lock events, {self.live_checks} live checks, {self.full_checks} full compares")


def random_starts(bench: Bench, rng: np.random.Generator, tx_phase: int, lo: int, hi: int | None = None) -> dict[int, int]:
    starts = {}
    for c in channels(bench.map_):
        top = hi if hi is not None else lo + sf_period(bench.map_, c)
        starts[c] = Stream.aligned_start(bench.map_, c, tx_phase, lo, top, rng)
    return starts


# -----------------------------------------------------------------------------
# Tests of the four-channel build
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_offsets(dut):
    """Acquisition at every symbol offset, maps in turn, with immediate lock."""
    rng = np.random.default_rng(11)
    offsets = [int(x) for x in rng.permutation(SYMS)]
    for i, offset in enumerate(offsets):
        map_ = i % 4
        thr = int(rng.integers(0, 8))
        bench = Bench(dut, map_=map_, thr=thr, lock=1, unlock=3, offset=offset,
                      seed=int(rng.integers(0, 2**32)), gap=0.2)
        await bench.start()
        tx_phase = int(rng.integers(0, 4))
        stream = Stream(bench.rng, map_, tx_phase, random_starts(bench, rng, tx_phase, 4, 24))
        stream.default_flips = min(thr, int(rng.integers(0, 5)))
        bench.set_stream(stream)
        await bench.run_to(140)
        await bench.drain()
        for c, n0 in stream.starts.items():
            locks = bench.locks(c)
            assert locks and locks[0].out_index == bench.out_of(n0), f"offset {offset}: channel {c} lock {locks}"
        assert bench.live_checks > 50
        bench.report(f"offset {offset}")


@cocotb.test()
async def test_1x400_superframes(dut):
    """1x400G: lock after SYNC.LOCK markers and hold it over six superframes."""
    rng = np.random.default_rng(21)
    bench = Bench(dut, map_=MAP_1X400, thr=4, lock=2, unlock=3, offset=int(rng.integers(0, SYMS)), seed=21)
    await bench.start()
    stream = Stream(bench.rng, MAP_1X400, 1, {0: 37})
    stream.default_flips = 2
    stream.mods[(0, 1)] = Mod(flips=4)                  # at the threshold, completes the lock
    stream.mods[(0, 3)] = Mod(flips=5)                  # one miss while locked
    stream.mods[(0, 4)] = Mod(flips=4)
    bench.set_stream(stream)
    await bench.run_to(stream.marker_cycle(0, 7) + 20)
    await bench.drain()

    assert [e.out_index for e in bench.locks(0)] == [bench.out_of(stream.marker_cycle(0, 1))]
    assert bench.lofs(0) == []
    # superframe starts alternate between slots 0 and 2
    slots = [o[3] for o in bench.outputs if o[1] and o[4] == 0]
    assert len(slots) >= 6 and all(slots[i] != slots[i + 1] for i in range(len(slots) - 1)), slots
    assert set(slots) == {0, 2}
    bench.report("1x400G superframes")


@cocotb.test()
async def test_2x200_hysteresis(dut):
    """2x200G: lock and unlock hysteresis, loss of frame and re-lock of one channel."""
    rng = np.random.default_rng(31)
    bench = Bench(dut, map_=MAP_2X200, thr=3, lock=2, unlock=3, offset=int(rng.integers(0, SYMS)), seed=31)
    await bench.start()
    tx_phase = 2
    starts = {0: Stream.aligned_start(MAP_2X200, 0, tx_phase, 30, 400, rng),
              1: Stream.aligned_start(MAP_2X200, 1, tx_phase, 600, 2000, rng)}
    stream = Stream(bench.rng, MAP_2X200, tx_phase, starts)
    stream.default_flips = 1
    m = stream.mods
    m[(0, 1)] = Mod(flips=4)                            # PRESYNC miss: back to HUNT
    m[(0, 4)] = Mod(ch=1)                               # names the other channel: one miss
    m[(0, 6)] = Mod(absent=True)                        # two misses in a row are tolerated
    m[(0, 7)] = Mod(flips=9)
    m[(0, 8)] = Mod(desc_flips=[0, 8, 16, 24, 36, 44, 52, 60])   # tied map field: third miss
    bench.set_stream(stream)
    await bench.run_to(stream.marker_cycle(0, 11) + 10)
    await bench.drain()

    mk = stream.marker_cycle
    locks0 = bench.locks(0)
    lofs0 = bench.lofs(0)
    assert [e.out_index for e in locks0] == [bench.out_of(mk(0, 3)), bench.out_of(mk(0, 10))], locks0
    assert [e.out_index for e in lofs0] == [bench.out_of(mk(0, 8))], lofs0
    # epoch advances at the lock, at loss of frame and at the re-lock
    assert locks0[0].epoch == 1 and lofs0[0].epoch == 2 and locks0[1].epoch == 3
    locks1 = bench.locks(1)
    assert [e.out_index for e in locks1] == [bench.out_of(mk(1, 1))] and bench.lofs(1) == []
    bench.report("2x200G hysteresis")


@cocotb.test()
async def test_1x200_2x100_soft_reset(dut):
    """1x200G+2x100G: receive soft reset of one channel while the others stay locked."""
    rng = np.random.default_rng(41)
    bench = Bench(dut, map_=MAP_1X200_2X100, thr=4, lock=2, unlock=3,
                  offset=int(rng.integers(0, SYMS)), seed=41)
    await bench.start()
    tx_phase = 3
    stream = Stream(bench.rng, MAP_1X200_2X100, tx_phase, random_starts(bench, rng, tx_phase, 20))
    stream.default_flips = 3
    # a descriptor naming channel 3, absent from this map, is a miss
    stream.mods[(2, 2)] = Mod(ch=3)
    bench.set_stream(stream)
    locked_by = max(stream.marker_cycle(c, 1) for c in stream.starts)
    await bench.run_to(locked_by + 50)

    reset_at = bench.n + 500
    release_at = reset_at + 3000
    bench.rst_sched[reset_at] = 0b0010
    bench.rst_sched[release_at] = 0
    await bench.run_to(release_at + 2 * stream.period(1) + 10)
    await bench.drain()

    for c in (0, 2):
        assert len(bench.locks(c)) == 1 and bench.lofs(c) == [], (c, bench.events)
    locks1 = bench.locks(1)
    assert len(locks1) == 2 and bench.lofs(1) == []
    # the epoch advances at the reset and again at the re-lock
    assert locks1[1].epoch == (locks1[0].epoch + 2) % 16
    relock = [j for j in range(40) if stream.marker_cycle(1, j) >= release_at][1]
    assert locks1[1].out_index == bench.out_of(stream.marker_cycle(1, relock))
    # no live cycle of channel 1 between the reset and its re-lock
    lo, hi = bench.out_of(reset_at) + 2, locks1[1].out_index
    assert not any(o[1] and o[2] == 1 for o in bench.outputs[lo:hi])
    bench.report("1x200G+2x100G soft reset")


@cocotb.test()
async def test_4x100_zero_counts(dut):
    """4x100G: counts of 0 act as 1, loss of frame at the first miss, re-lock at the next marker."""
    rng = np.random.default_rng(51)
    bench = Bench(dut, map_=MAP_4X100, thr=2, lock=0, unlock=0, offset=int(rng.integers(0, SYMS)), seed=51)
    await bench.start()
    tx_phase = 0
    stream = Stream(bench.rng, MAP_4X100, tx_phase, random_starts(bench, rng, tx_phase, 10))
    stream.default_flips = 2
    stream.mods[(2, 1)] = Mod(flips=3)
    stream.mods[(3, 2)] = Mod(map_=MAP_2X200)
    bench.set_stream(stream)
    await bench.run_to(max(stream.marker_cycle(c, 3) for c in stream.starts) + 10)
    await bench.drain()

    mk = stream.marker_cycle
    for c in (0, 1):
        assert [e.out_index for e in bench.locks(c)] == [bench.out_of(mk(c, 0))]
    assert [e.out_index for e in bench.locks(2)] == [bench.out_of(mk(2, 0)), bench.out_of(mk(2, 2))]
    assert [e.out_index for e in bench.lofs(2)] == [bench.out_of(mk(2, 1))]
    assert [e.out_index for e in bench.locks(3)] == [bench.out_of(mk(3, 0)), bench.out_of(mk(3, 3))]
    assert [e.out_index for e in bench.lofs(3)] == [bench.out_of(mk(3, 2))]
    bench.report("4x100G zero counts")


@cocotb.test()
async def test_false_markers(dut):
    """Near-miss markers, bad descriptors, wrong phase and the lowest-offset rule."""
    offset = 100
    bench = Bench(dut, map_=MAP_2X200, thr=4, lock=1, unlock=3, offset=offset, seed=61, gap=0.05)
    await bench.start()
    tx_phase = 1
    stream = Stream(bench.rng, MAP_2X200, tx_phase, {})
    bench.set_stream(stream)

    def plant(n: int, pos: int, ch: int, map_: int = MAP_2X200, **kw) -> None:
        stream.extra[n] = Overlay(pos, overhead_bits(bench.rng, map_, ch, **kw))

    # search mode: nothing below may be taken
    plant(20, 0, 0, marker_flips=5)                    # one mismatch over the threshold
    plant(30, 37, 1, marker_flips=5)
    plant(40, 0, 1, desc_flips=[2, 10, 18, 26, 38, 46, 54, 62])    # tied channel field
    plant(50, 0, 0, map_=MAP_4X100)                    # names another map
    plant(60, 90, 1, map_=MAP_1X400)
    plant(65, 3, 2)                                    # channel 2 is absent from 2x200G
    bench.rst_sched[70] = 0b10                         # channel 1 in soft reset is skipped
    plant(75, 0, 1)
    bench.rst_sched[90] = 0
    await bench.run_to(100)
    await bench.drain()
    assert bench.events == [], bench.events

    # two candidates in one window, the lower offset wins: aligned symbol 100
    # of cycle n - 1 lies at line offset 40 of line cycle n, the marker of
    # cycle n at offset 100
    n = 120 + (first_slot(MAP_2X200, 1) - (120 + tx_phase)) % 4
    plant(n - 1, 100, 0, marker_flips=4)
    stream.starts = {1: n}
    bench.tx_checks = False
    await bench.run_to(n + 8)
    await bench.drain()
    i0 = bench.out_of(n)
    assert [(e.kind, e.ch, e.out_index) for e in bench.events] == [("lock", 0, i0)]
    assert bench.model.rot == 40 and bench.model.slot == (bench.out_index - i0) % 4

    # held mode at rotation 40: place overheads relative to the aligner's own
    # symbol 0 of output cycle i, whose slot is (i - i0) mod 4
    def plant_out(i: int, sym: int, ch: int, **kw) -> None:
        a, p = divmod(160 * (i - 1) + 40 + sym - offset, 160)
        assert p <= 136 and a > bench.n
        plant(a, p, ch, **kw)

    i3 = bench.out_index + 30
    i3 += (3 - (i3 - i0)) % 4
    plant_out(i3, 0, 1)                                # slot 3 is the second slot of channel 1
    plant_out(i3 + 2, 5, 1)                            # slot 1, but not at symbol 0
    plant_out(i3 + 6, 0, 2)                            # names a channel absent from the map
    plant_out(i3 + 10, 0, 0)                           # slot 1 belongs to channel 1
    plant_out(i3 + 14, 0, 1)                           # the real thing
    await bench.run_to(i3 + 30)
    await bench.drain()
    assert [(e.kind, e.ch, e.out_index) for e in bench.events] == [("lock", 0, i0), ("lock", 1, i3 + 14)]
    bench.report("false markers")


@cocotb.test()
async def test_search_past_reset(dut):
    """A lower candidate of a channel in soft reset does not hide the marker
    of a searching channel in the same cycle."""
    offset = 100
    bench = Bench(dut, map_=MAP_2X200, thr=4, lock=1, unlock=3, offset=offset, seed=91, gap=0.05)
    await bench.start()
    tx_phase = 1
    stream = Stream(bench.rng, MAP_2X200, tx_phase, {})
    bench.set_stream(stream)
    bench.rst_sched[10] = 0b10
    await bench.run_to(40)

    # aligned symbol 100 of cycle n - 1 lies at line offset 40 of line cycle
    # n, below the marker of channel 0 at offset 100 of the same line cycle
    n = 60 + (first_slot(MAP_2X200, 0) - (60 + tx_phase)) % 4
    stream.extra[n - 1] = Overlay(100, overhead_bits(bench.rng, MAP_2X200, 1))
    stream.starts = {0: n}
    bench.tx_checks = False
    await bench.run_to(n + 8)
    await bench.drain()
    i0 = bench.out_of(n)
    assert [(e.kind, e.ch, e.out_index) for e in bench.events] == [("lock", 0, i0)], bench.events
    assert bench.model.rot == offset
    bench.report("search past a channel in soft reset")


@cocotb.test()
async def test_core_reset(dut):
    """Core reset in mid-traffic with every channel locked, a valid cycle in the first clock after it."""
    rng = np.random.default_rng(81)
    first = Bench(dut, map_=MAP_4X100, thr=3, lock=1, unlock=2, offset=int(rng.integers(0, SYMS)), seed=81)
    await first.start()
    tx_phase = 1
    stream = Stream(first.rng, MAP_4X100, tx_phase, random_starts(first, rng, tx_phase, 5, 60))
    first.set_stream(stream)
    await first.run_to(max(stream.starts.values()) + 40)
    first._check_digests()
    assert all(len(first.locks(c)) == 1 for c in stream.starts), first.events

    # the reset lands with the pipeline full and every channel locked
    second = Bench(dut, map_=MAP_2X200, thr=4, lock=2, unlock=3, offset=int(rng.integers(0, SYMS)), seed=82)
    second.force_valid = 2
    await second.start(settle=0)
    tx_phase = 3
    starts = {c: Stream.aligned_start(MAP_2X200, c, tx_phase, 1, 9, rng) for c in (0, 1)}
    stream = Stream(second.rng, MAP_2X200, tx_phase, starts)
    stream.default_flips = 2
    second.set_stream(stream)
    await second.run_to(max(stream.marker_cycle(c, 1) for c in starts) + 20)
    await second.drain()

    for c in (0, 1):
        locks = second.locks(c)
        assert [e.out_index for e in locks] == [second.out_of(stream.marker_cycle(c, 1))], locks
        assert locks[0].epoch == 1 and second.lofs(c) == []
    second.report("core reset")


# -----------------------------------------------------------------------------
# Test of the single-channel build
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_single_400g(dut):
    """NUM_CH = 1: map fixed to 1x400G, lock held, slip, loss of frame and re-lock."""
    bench = Bench(dut, map_=MAP_4X100, thr=4, lock=3, unlock=2, offset=152, seed=71, single=True)
    await bench.start()
    stream = Stream(bench.rng, MAP_1X400, 0, {0: 11})
    stream.default_flips = 3
    bench.set_stream(stream)
    mk = stream.marker_cycle
    # the line slips by 9 symbols after the fifth superframe start
    bench.offset_sched[mk(0, 5) + 100] = 143
    await bench.run_to(mk(0, 11) + 20)
    await bench.drain()

    locks = bench.locks(0)
    lofs = bench.lofs(0)
    assert [e.out_index for e in locks] == [bench.out_of(mk(0, 2)), bench.out_of(mk(0, 10))], locks
    assert [e.out_index for e in lofs] == [bench.out_of(mk(0, 7))], lofs
    assert [e.epoch for e in locks + lofs] == [1, 3, 2]
    assert bench.model.rot == 143
    bench.report("single 400G")


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def _sources() -> list[Path]:
    rtl = rtl_dir()
    return [
        rtl / "asb_pkg.sv",
        rtl / "asb_frm_rx_cmp.sv",
        rtl / "asb_frm_rx_lock.sv",
        rtl / "asb_frm_rx_rot.sv",
        rtl / "asb_frm_rx.sv",
        HERE / "tb_frm_rx.sv",
    ]


def _build() -> None:
    """Verilate with only the testbench ports public.

    The cocotb runner marks every signal public, which makes this model several
    times slower, so the build is run here. ASB_VERILATE names the compiler
    command (default verilator).
    """
    import shlex
    import subprocess

    import cocotb_tools.config

    main = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    libs = cocotb_tools.config.libs_dir
    BUILD.mkdir(parents=True, exist_ok=True)
    cmd = shlex.split(os.environ.get("ASB_VERILATE", "verilator")) + [
        "-cc", "--exe", "--vpi", "--assert", "-Mdir", str(BUILD),
        "--top-module", "tb_frm_rx", "--prefix", "Vtop", "-o", "tb_frm_rx",
        "--x-assign", "unique", "--x-initial", "unique", "-O3", "-Wno-fatal",
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
    ] + COVERAGE + [str(main), str(HERE / "tb_frm_rx.vlt")] + [str(p) for p in _sources()]
    with open(BUILD / "build.log", "w") as log:
        subprocess.run(cmd, check=True, stdout=log, stderr=subprocess.STDOUT)
        subprocess.run(["make", "-j", str(min(4, len(os.sched_getaffinity(0)))), "-C", str(BUILD), "-f", "Vtop.mk",
                        "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"],
                       check=True, stdout=log, stderr=subprocess.STDOUT)


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
def test_frm_rx() -> None:
    from cocotb_tools.runner import get_runner

    selected = [name for name in os.environ.get("FRM_RX_TESTCASE", "").split(",") if name]
    with build_lock(BUILD):
        _build()
        runner = get_runner("verilator")
        results = runner.test(
            hdl_toplevel="tb_frm_rx",
            hdl_toplevel_lang="verilog",
            test_module="test_frm_rx",
            build_dir=BUILD,
            test_dir=BUILD,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED % 1000}",
                      f"+verilator+coverage+file+{BUILD / 'coverage_frm_rx.dat'}"],
            seed=SEED,
            testcase=selected or None,
        )
    check_results(results, "frm_rx")
    # a run cut short by the simulator reports fewer tests than were selected
    passed, _, _ = read_results(results)
    expected = len(selected) or len([name for name in globals() if name.startswith("test_") and name != "test_frm_rx"])
    assert passed == expected, f"frm_rx: {passed} of {expected} cocotb tests passed"
