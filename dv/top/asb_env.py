# =============================================================================
# asb_env.py : top-level testbench components for asb_top
# =============================================================================

import collections
import logging
import os
import time
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, First, RisingEdge
from cocotb.utils import get_sim_time
from cocotb_bus.bus import Bus
from cocotbext.axi import AxiStreamFrame, AxiStreamSink, AxiStreamSource

import asb_paths
from asb_model import line
from asb_model.params import BEAT_BYTES, CALENDAR
from asb_regs import Registers
from inv.asb_invariants import Invariants

# internal invariant checkers, on unless ASB_INV=0
INVARIANTS = os.environ.get("ASB_INV", "1") != "0"
# ASB_PROFILE=1 times the testbench components and logs their shares
PROFILE = os.environ.get("ASB_PROFILE")
TIMES = collections.defaultdict(float)

CLK_PS = 2500
PCLK_PS = 7300
ROOT = Path(__file__).resolve().parents[2]
RESULTS = asb_paths.build_dir("top") / "results.txt"


def env_int(name, default):
    return int(os.environ.get(name, default))


def target_blocks():
    """Blocks per channel of the zero-drop target: ASB_TOP_BLOCKS, 300 with ASB_LONG."""
    if os.environ.get("ASB_TOP_BLOCKS"):
        return env_int("ASB_TOP_BLOCKS", 12)
    return 300 if os.environ.get("ASB_LONG") else 12


def target_make():
    """The make target that measured a figure."""
    return os.environ.get("ASB_MAKE_TARGET") or ("make test-long" if os.environ.get("ASB_LONG") else "make test")


def record_result(test, text):
    """Print a measured figure and append it to build/top/results.txt."""
    line_text = f"{test}: {text}"
    logging.getLogger("cocotb.results").info(line_text)
    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    with RESULTS.open("a") as f:
        f.write(line_text + "\n")


# ---------------------------------------------------------------------------
# Streams
# ---------------------------------------------------------------------------
class PortBus(Bus):
    """A stream bus whose signals carry i_/o_ names."""

    _signals = ["tdata"]
    _optional_signals = ["tvalid", "tready", "tlast", "tkeep", "tid", "tdest", "tuser"]

    def __init__(self, dut, signals):
        first = {"tdata": signals.pop("tdata")}
        super().__init__(dut, None, first, optional_signals=signals)


def rx_stream_bus(dut):
    return PortBus(dut, {"tdata": "o_rx_tdata", "tvalid": "o_rx_tvalid",
                         "tready": "i_rx_tready", "tkeep": "o_rx_tkeep",
                         "tlast": "o_rx_tlast", "tdest": "o_rx_tdest",
                         "tuser": "o_rx_tuser"})


def tx_stream_bus(dut):
    return PortBus(dut, {"tdata": "i_tx_tdata", "tvalid": "i_tx_tvalid",
                         "tready": "o_tx_tready", "tkeep": "i_tx_tkeep",
                         "tlast": "i_tx_tlast", "tdest": "i_tx_tdest"})


def sim_cycle():
    return int(get_sim_time("ps")) // CLK_PS


def read_int(handle):
    """Value of a signal from its bit string, without a typed value on the way."""
    try:
        return int(handle._handle.get_signal_val_binstr(), 2)
    except ValueError:
        return handle.value.to_unsigned()


@dataclass
class Beat:
    cycle: int
    dest: int
    data: bytes
    keep: int
    last: bool
    user: bool


@dataclass
class Packet:
    ch: int
    data: bytes
    tuser: bool
    beats: list = field(default_factory=list)
    errors: list = field(default_factory=list)

    @property
    def first_cycle(self):
        return self.beats[0].cycle

    @property
    def last_cycle(self):
        return self.beats[-1].cycle


class DemuxSink(AxiStreamSink):
    """AxiStreamSink that keeps one open packet per TDEST.

    Beats of different channels interleave on the receive stream, so packets
    are assembled per channel. Every beat is kept with its cycle for the
    latency checks.
    """

    def __init__(self, bus, clock, *args, **kwargs):
        self.beats = []
        self.open = collections.defaultdict(list)
        self.packets = collections.defaultdict(list)
        self.protocol_errors = []
        self.paused = False               # TREADY was ever held low
        super().__init__(bus, clock, *args, **kwargs)
        self.log.setLevel(logging.WARNING)

    def packet_count(self, ch):
        return len(self.packets[ch])

    def clear_packets(self):
        self.beats = []
        self.open.clear()
        self.packets.clear()

    async def _run(self):
        clock_edge_event = RisingEdge(self.clock)
        while True:
            pause_sample = bool(self.pause)
            await clock_edge_event
            tready_sample = read_int(self.bus.tready)
            tvalid_sample = read_int(self.bus.tvalid)
            if tready_sample and tvalid_sample:
                if PROFILE:
                    t0 = time.thread_time()
                    self._beat()
                    TIMES["sink beats"] += time.thread_time() - t0
                else:
                    self._beat()
            paused = self.full() or pause_sample
            self.paused |= paused
            self.bus.tready.value = int(not paused)

    def _beat(self):
        keep = read_int(self.bus.tkeep)
        dest = read_int(self.bus.tdest)
        last = bool(read_int(self.bus.tlast))
        user = bool(read_int(self.bus.tuser))
        raw = read_int(self.bus.tdata).to_bytes(BEAT_BYTES, "little")
        nkeep = bin(keep).count("1")
        beat = Beat(sim_cycle(), dest, raw[:nkeep], keep, last, user)
        if keep != (1 << nkeep) - 1:
            self.protocol_errors.append(f"cycle {beat.cycle}: TKEEP {keep:#x} not contiguous")
        if not last and nkeep != BEAT_BYTES:
            self.protocol_errors.append(f"cycle {beat.cycle}: partial beat without TLAST")
        self.beats.append(beat)
        beats = self.open[dest]
        beats.append(beat)
        if last:
            data = b"".join(b.data for b in beats)
            pkt = Packet(dest, data, beat.user, list(beats))
            if beat.user is False and any(b.user for b in beats):
                pkt.errors.append("TUSER set on a beat of a packet that ends without it")
            self.packets[dest].append(pkt)
            self.open[dest] = []


class TxSymbolMonitor:
    """Records o_tx_sym on every accepted transmit cycle while enabled.

    The clocked process runs only while the monitor is enabled, so that a
    run without transmit checks pays nothing for it.
    """

    def __init__(self, dut, enabled=True):
        self.dut = dut
        self.cycles = []
        self.values = []
        self._task = None
        self._enabled = False
        self.enabled = enabled

    @property
    def enabled(self):
        return self._enabled

    @enabled.setter
    def enabled(self, on):
        self._enabled = bool(on)
        if self._enabled and (self._task is None or self._task.done()):
            self._task = cocotb.start_soon(self._run())

    async def _run(self):
        edge = RisingEdge(self.dut.i_clk)
        while True:
            await edge
            if not self._enabled:
                return
            if not self.dut.i_rst_n.value:
                continue
            if self.dut.o_tx_valid.value and self.dut.i_tx_ready.value:
                self.cycles.append(sim_cycle())
                self.values.append(self.dut.o_tx_sym.value.to_unsigned())

    def samples(self):
        if not self.values:
            return np.zeros((0, 160, 4), dtype=np.int8)
        return np.stack([line.unpack_cycle(v) for v in self.values])


class IdleSource(AxiStreamSource):
    """AxiStreamSource whose clocked process starts with the first frame.

    The stock source samples its handshake on every clock edge from the
    start, which costs a Python call per cycle of runs that send nothing.
    """

    _armed = False

    def _handle_reset(self, state):
        if state or self._armed:
            super()._handle_reset(state)

    def _arm(self):
        if not self._armed:
            self._armed = True
            if not self._reset_state:
                self._handle_reset(False)

    async def send(self, frame):
        await super().send(frame)
        self._arm()

    def send_nowait(self, frame):
        super().send_nowait(frame)
        self._arm()


class RxDriver:
    """Drives i_rx_valid and i_rx_sym from a queue of packed cycles.

    Every driven valid cycle is recorded with its core cycle, so that the
    model sees exactly the cycles the design received.
    """

    def __init__(self, dut):
        self.dut = dut
        self.queue = collections.deque()
        self.sent = []                    # packed values of valid cycles
        self.sent_cycles = []
        self.invalid = 0
        self.hold_invalid = False
        self._kick = Event()
        dut.i_rx_valid.value = 0
        dut.i_rx_sym.value = 0
        self._task = cocotb.start_soon(self._run())

    def load(self, packed, valid=None):
        """Queue packed cycles; valid is an optional per-clock pattern with
        False for an idle clock inserted before the next cycle."""
        if valid is None:
            self.queue.extend(packed)
            self._kick.set()
            return
        it = iter(packed)
        for v in valid:
            if v:
                try:
                    self.queue.append(next(it))
                except StopIteration:
                    break
            else:
                self.queue.append(None)
        self.queue.extend(it)
        self._kick.set()

    def pending(self):
        return len(self.queue)

    def clear(self):
        """Drop queued cycles and the record of sent ones."""
        self.queue.clear()
        self.sent = []
        self.sent_cycles = []

    async def _run(self):
        edge = RisingEdge(self.dut.i_clk)
        while True:
            if not self.queue:
                await self._idle()
            await edge
            t0 = time.thread_time()
            item = self.queue.popleft() if (self.queue and not self.hold_invalid) else None
            if item is None:
                self.dut.i_rx_valid.value = 0
                self.invalid += 1
            else:
                self.dut.i_rx_valid.value = 1
                self.dut.i_rx_sym.value = item
                self.sent.append(item)
                self.sent_cycles.append(sim_cycle())
            if PROFILE:
                TIMES["line driver"] += time.thread_time() - t0

    async def _idle(self):
        """Sleep while nothing is queued and the input stays idle.

        A test may drive i_rx_valid high itself, expecting the driver to take
        it low again at the next edge, so a rise of the input wakes it too.
        """
        self._kick.clear()
        if self.dut.i_rx_valid.value:
            return
        await First(self._kick.wait(), RisingEdge(self.dut.i_rx_valid))

    def sent_samples(self, start=0):
        return np.stack([line.unpack_cycle(v) for v in self.sent[start:]])


# ---------------------------------------------------------------------------
# Environment
# ---------------------------------------------------------------------------
class AsbEnv:
    def __init__(self, dut, seed=1, tx_monitor=False):
        self.dut = dut
        self.seed = seed
        self.log = logging.getLogger("cocotb.asb_env")
        # Reset is driven before the first clock edge, so that no assertion samples
        # the random initial state of the registers.
        self._idle_inputs()
        cocotb.start_soon(Clock(dut.i_clk, CLK_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(Clock(dut.i_pclk, PCLK_PS, unit="ps").start(start_high=False))
        self.rx = RxDriver(dut)
        self.sink = DemuxSink(rx_stream_bus(dut), dut.i_clk)
        self.source = IdleSource(tx_stream_bus(dut), dut.i_clk)
        self.source.log.setLevel(logging.WARNING)
        # reading the 5,120-bit symbol bus every cycle costs about a third of the run
        # time, so only the transmit tests record it
        self.tx_mon = TxSymbolMonitor(dut, tx_monitor)
        self.regs = Registers(dut, seed)
        self.build = {}
        self.wall_start = time.time()
        self.invariants = Invariants(dut).start() if INVARIANTS else None
        AsbEnv.last = self

    def _idle_inputs(self):
        d = self.dut
        d.i_rst_n.value = 0
        d.i_presetn.value = 0
        d.i_rx_valid.value = 0
        d.i_tx_tvalid.value = 0
        d.i_tx_tdata.value = 0
        d.i_tx_tkeep.value = 0
        d.i_tx_tlast.value = 0
        d.i_tx_tdest.value = 0
        d.i_tx_ready.value = 1
        d.i_rx_tready.value = 1
        d.i_psel.value = 0
        d.i_penable.value = 0
        d.i_pwrite.value = 0
        d.i_paddr.value = 0
        d.i_pwdata.value = 0
        d.i_pstrb.value = 0
        d.i_pprot.value = 0

    async def reset(self, cycles=20):
        """Core and APB reset together, then the build register is read."""
        self.dut.i_rst_n.value = 0
        self.dut.i_presetn.value = 0
        await ClockCycles(self.dut.i_clk, cycles)
        self.dut.i_rst_n.value = 1
        self.dut.i_presetn.value = 1
        await ClockCycles(self.dut.i_clk, 4)
        value = await self.regs.read("BUILD")
        self.build = {"chase": bool(value & 1), "sched": bool(value & 2),
                      "hist": bool(value & 4), "channels": (value >> 8) & 7,
                      "lanes": (value >> 16) & 0x3F}
        return self.build

    async def configure(self, chmap=0, scale=0x2020, sync=None, int_enable=0):
        """Map, scale and sync settings with every channel released."""
        from asb_regs import sync_value
        if chmap != 0:
            await self.regs.set_map(chmap)
        await self.regs.write("SCALE", scale)
        await self.regs.write("SYNC", sync if sync is not None else sync_value())
        await self.regs.write("INT_ENABLE", int_enable)
        await self.regs.write("RX_RST", 0)
        await self.regs.write("TX_RST", 0)

    def channels(self, chmap):
        return sorted(set(CALENDAR[chmap]))

    async def run_until(self, done, max_cycles, what="run", poll=200):
        """Advance until done() holds; fail past max_cycles (the watchdog)."""
        start = sim_cycle()
        last_log = time.time()
        last_cpu = time.process_time()
        last_cycle = start
        while not done():
            await ClockCycles(self.dut.i_clk, poll)
            now = sim_cycle()
            if now - start > max_cycles:
                counts = {ch: len(p) for ch, p in self.sink.packets.items()}
                raise TimeoutError(f"{what}: watchdog after {now - start} cycles, "
                                   f"packets received {counts}")
            if time.time() - last_log > 30:
                rate = (now - last_cycle) / max(1e-3, time.time() - last_log)
                cpu = (now - last_cycle) / max(1e-3, time.process_time() - last_cpu)
                counts = {ch: len(p) for ch, p in self.sink.packets.items()}
                self.log.info("%s: cycle %d, packets %s, %.0f cycles/s, %.0f cycles per CPU "
                              "second", what, now, counts, rate, cpu)
                last_log = time.time()
                last_cpu = time.process_time()
                last_cycle = now
                if PROFILE:
                    self.profile_report(now - start)

    def profile_report(self, cycles):
        """CPU seconds of the testbench components so far, and per cycle."""
        import asb_stim
        shares = dict(TIMES)
        shares.update({k + " (CPU)": v for k, v in asb_stim.CPU.items()})
        if self.invariants is not None and self.invariants.timing is not None:
            for k, v in self.invariants.timing.items():
                shares["invariants " + k] = v
        text = ", ".join(f"{k} {v:.2f}" for k, v in sorted(shares.items(), key=lambda x: -x[1]))
        self.log.info("profile: %d cycles, CPU %.1f s in the process, %.1f s in its main thread, "
                      "%s", cycles, time.process_time(), time.thread_time(), text)
