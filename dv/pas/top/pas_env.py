# =============================================================================
# pas_env.py : testbench components for asb_pas_top
# =============================================================================

import collections
import logging
import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

import asb_paths
import pas_model as model
from pas_code import weight_of

CLK_PS     = 2500
PCLK_PS    = 4100
N          = 128
GROUP_BITS = 640
LANES      = GROUP_BITS // N
BEAT_BYTES = GROUP_BITS // 8
FIFO_DEPTH = 2 * N + 64
KEEP_ALL   = (1 << BEAT_BYTES) - 1

# -----------------------------------------------------------------------------
# Register map
# -----------------------------------------------------------------------------
ID, VERSION, BUILD, STATUS    = 0x000, 0x004, 0x008, 0x00C
INT_RAW, INT_ENABLE           = 0x010, 0x014
INT_STATUS, SNAPSHOT          = 0x018, 0x01C
TX_CTRL, TX_CFG, TX_K         = 0x020, 0x024, 0x028
RX_CTRL, RX_CFG, RX_K         = 0x030, 0x034, 0x038

ID_VALUE      = 0x41534250
VERSION_VALUE = 0x00000001
BUILD_VALUE   = N | (LANES << 8) | (FIFO_DEPTH << 16)
CFG_RESET     = (32 << 8) | (1 << 16)

CTRL_ENABLE, CTRL_SOFT_RESET = 0x1, 0x2

COUNTERS = {
    "TX_FRAMES":  0x100,
    "TX_GROUPS":  0x104,
    "TX_LEN_ERR": 0x108,
    "RX_FRAMES":  0x110,
    "RX_GROUPS":  0x114,
    "RX_LEN_ERR": 0x118,
    "RX_INVALID": 0x11C,
    "RX_RANGE":   0x120,
    "RX_FLAGGED": 0x124,
}

EVENTS = {
    "TX_LEN_ERR":    0,
    "TX_RESET_DONE": 1,
    "RX_LEN_ERR":    8,
    "RX_RESET_DONE": 9,
    "RX_INVALID":    10,
    "RX_RANGE":      11,
    "RX_FLAGGED":    12,
}
EVENT_MASK = sum(1 << b for b in EVENTS.values())

# ASB_PAS_TRACE=1 logs every handshake
TRACE = os.environ.get("ASB_PAS_TRACE") == "1"
# cycles of each test, raised by ASB_PAS_WATCHDOG_SCALE for slow hosts
WATCHDOG_SCALE = float(os.environ.get("ASB_PAS_WATCHDOG_SCALE", "1"))


def cfg_value(w=32, m=1, bypass=False):
    return int(bool(bypass)) | (w << 8) | (m << 16)


def event_bits(*names):
    return sum(1 << EVENTS[n] for n in names)


class BenchError(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Beats and frames seen at the ports
# -----------------------------------------------------------------------------
@dataclass
class Seen:
    cycle: int          # edge of the handshake
    shown: int          # first edge that sampled the beat with TVALID high
    tdata: int
    tlast: bool
    tuser: int = 0
    tkeep: int = KEEP_ALL


@dataclass
class Packet:
    """A packet queued on an input, released once its gate is set."""
    beats: list
    gate: Event = None
    label: str = ""
    accepted: list = field(default_factory=list)   # handshake edges
    waited: int = 0                                 # cycles held by the gate
    complete: bool = True                           # every beat is in beats

    @property
    def ready(self):
        return self.gate is None or self.gate.is_set()


@dataclass
class Expected:
    """An expected output frame; beats None for a frame the test checks itself."""
    beats: list
    label: str = ""
    config: model.PasConfig = None
    data: bytes = None
    seen: list = field(default_factory=list)


def read_int(handle):
    return int(handle._handle.get_signal_val_binstr(), 2)


def read_bit(handle):
    return handle._handle.get_signal_val_long()


# -----------------------------------------------------------------------------
# Input streams
# -----------------------------------------------------------------------------
class Source:
    """Packets presented one beat a cycle, with optional idle cycles."""

    def __init__(self, name, fields, valid_port, rng):
        self.name = name
        self.fields = fields            # beat attribute -> port handle
        self.valid_port = valid_port
        self.rng = rng
        self.packets = collections.deque()
        self.current = None             # packet being sent
        self.index = 0                  # next beat of it
        self.valid = False
        self.gap = 0.0                  # chance of an idle cycle before a beat
        self.stalled_by_gate = 0        # cycles a packet waited for its gate
        self.accepted = []              # handshake edges
        self.frame_starts = []          # edges of the first beat of each packet
        self.done_count = 0             # packets sent to their TLAST
        self.waiters = {}               # packet number -> Event set at its first beat
        self.hold = False               # present nothing new
        self.stop_at = None             # hold once this many beats were accepted
        self.stall_run = 0              # cycles the presented beat has waited
        self.longest_stall = 0

    def push(self, packet):
        self.packets.append(packet)

    async def started(self, number):
        """Waits for the first beat of packet number, counted from 0."""
        if len(self.frame_starts) > number:
            return
        waiter = self.waiters.setdefault(number, Event())
        await waiter.wait()

    def idle(self):
        return self.current is None and not self.packets and not self.valid

    def cut(self):
        """Drops the packet in flight and lowers TVALID."""
        self.current = None
        self.index = 0
        if self.valid:
            self.valid_port.value = 0
        self.valid = False

    def next_beat(self):
        if self.current is None:
            if not self.packets:
                return None
            if not self.packets[0].ready:
                self.stalled_by_gate += 1
                self.packets[0].waited += 1
                return None
            self.current = self.packets.popleft()
            self.index = 0
        if self.index == len(self.current.beats):
            return None
        return self.current.beats[self.index]

    def drive(self, beat):
        for attr, handle in self.fields.items():
            handle.value = getattr(beat, attr)

    def step(self, cycle, tready):
        """Handshake at this edge, then the beat for the next one."""
        done = None
        was = self.valid
        if self.valid and not tready:
            self.stall_run += 1
            self.longest_stall = max(self.longest_stall, self.stall_run)
        else:
            self.stall_run = 0
        if self.valid and tready:
            if TRACE:
                beat = self.current.beats[self.index]
                logging.getLogger("cocotb.pas").info(
                    f"{self.name} {self.current.label} beat {self.index} at {cycle}: last {int(beat.tlast)} "
                    f"user {getattr(beat, 'tuser', 0)}")
            self.accepted.append(cycle)
            if self.index == 0:
                self.frame_starts.append(cycle)
                waiter = self.waiters.pop(len(self.frame_starts) - 1, None)
                if waiter is not None:
                    waiter.set()
            self.current.accepted.append(cycle)
            self.index += 1
            if self.index == len(self.current.beats) and self.current.complete:
                done = self.current
                self.done_count += 1
                self.current = None
            self.valid = False
            if self.stop_at is not None and len(self.accepted) >= self.stop_at:
                self.hold = True
                self.stop_at = None
        if not self.valid and not self.hold:
            if self.gap and self.rng.random() < self.gap:
                if was:
                    self.valid_port.value = 0
                return done
            beat = self.next_beat()
            if beat is not None:
                self.drive(beat)
                self.valid = True
        if self.valid != was:
            self.valid_port.value = int(self.valid)
        return done


# -----------------------------------------------------------------------------
# Output streams
# -----------------------------------------------------------------------------
class Sink:
    """Takes beats under a TREADY pattern and checks them in order."""

    def __init__(self, name, bench, fields, ready_port, rng, compare):
        self.name = name
        self.bench = bench
        self.fields = fields
        self.ready_port = ready_port
        self.rng = rng
        self.compare = compare
        self.ready = True
        self.ready_chance = 1.0
        self.hold_low = 0               # cycles left with TREADY low
        self.hold_at = None             # (beats, cycles): hold once that many beats were taken
        self.expected = collections.deque()
        self.frame = []
        self.frames = []                # (Expected, beats) closed so far
        self.beats = 0
        self.pending_since = None       # first edge the current beat was seen valid
        self.on_beat = None

    def expect(self, frame):
        self.expected.append(frame)

    def flush(self):
        self.expected.clear()
        self.frame = []
        self.pending_since = None

    def idle(self):
        return not self.expected and not self.frame

    def step(self, cycle, tvalid):
        seen = None
        if tvalid:
            if self.pending_since is None:
                self.pending_since = cycle
            if self.ready:
                values = {attr: read_int(h) for attr, h in self.fields.items()}
                seen = Seen(cycle, self.pending_since, values["tdata"], bool(values["tlast"]),
                            values.get("tuser", 0), values.get("tkeep", KEEP_ALL))
                self.pending_since = None
                self.take(seen)
        if self.hold_low > 0:
            self.hold_low -= 1
            ready = False
        elif self.ready_chance >= 1.0:
            ready = True
        else:
            ready = self.rng.random() < self.ready_chance
        if ready != self.ready:
            self.ready = ready
            self.ready_port.value = int(ready)
        return seen

    def take(self, seen):
        if self.hold_at is not None and self.beats + 1 >= self.hold_at[0]:
            self.hold_low = self.hold_at[1]
            self.hold_at = None
        if TRACE:
            self.bench.log.info(f"{self.name} beat at {seen.cycle}: last {int(seen.tlast)} user {seen.tuser} "
                                f"keep {seen.tkeep:#x}")
        self.beats += 1
        position = len(self.frame)
        self.frame.append(seen)
        if not self.expected:
            self.bench.fail(f"{self.name}: beat {position} at cycle {seen.cycle} with no frame expected")
        frame = self.expected[0]
        if frame.beats is not None:
            if position >= len(frame.beats):
                self.bench.fail(f"{self.name} {frame.label}: beat {position} at cycle {seen.cycle}, "
                                f"frame of {len(frame.beats)} beats expected")
            self.compare(self, frame, position, seen)
        if self.on_beat is not None:
            self.on_beat(seen)
        if seen.tlast:
            if frame.beats is not None and len(self.frame) != len(frame.beats):
                self.bench.fail(f"{self.name} {frame.label}: TLAST on beat {position} at cycle "
                                f"{seen.cycle}, frame of {len(frame.beats)} beats expected")
            frame.seen = self.frame
            self.frames.append(self.expected.popleft())
            self.frame = []


def compare_line(sink, frame, position, seen):
    want = frame.beats[position]
    config = frame.config
    if config is not None and not config.bypass:
        blocks = model.unpack_blocks(config, seen.tdata)
        weights = [weight_of(b) for b in blocks]
        if any(wt != config.w for wt in weights):
            sink.bench.fail(f"{sink.name} {frame.label}: beat {position} at cycle {seen.cycle} "
                            f"has block weights {weights}, w = {config.w}")
    if seen.tdata != want.tdata or seen.tlast != want.tlast or seen.tuser != want.tuser:
        sink.bench.fail(f"{sink.name} {frame.label}: beat {position} at cycle {seen.cycle}: "
                        f"TLAST {int(seen.tlast)} TUSER {seen.tuser} TDATA {seen.tdata:#x}, "
                        f"model TLAST {int(want.tlast)} TUSER {want.tuser} TDATA {want.tdata:#x}")


def compare_client(sink, frame, position, seen):
    want = frame.beats[position]
    if seen.tdata != want.tdata or seen.tkeep != want.tkeep or seen.tlast != want.tlast \
            or seen.tuser != want.tuser:
        diff = seen.tdata ^ want.tdata
        sink.bench.fail(f"{sink.name} {frame.label}: beat {position} at cycle {seen.cycle}: "
                        f"TLAST {int(seen.tlast)} TUSER {seen.tuser} TKEEP {seen.tkeep:#x}, model "
                        f"TLAST {int(want.tlast)} TUSER {want.tuser} TKEEP {want.tkeep:#x}, "
                        f"TDATA differs in bits {diff:#x}")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed=None, limit=200_000):
        self.dut = dut
        self.seed = int(os.environ.get("ASB_SEED", "1")) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = logging.getLogger("cocotb.pas")
        self.limit = int(limit * WATCHDOG_SCALE)
        self.cycle = 0
        self.errors = []
        self.loop = False               # transmit line beats go on to the receive input
        self.irq_trace = []             # (edge, level) at each change
        self.irq = None
        self.tx_tready_high = []        # edges with the transmit client TREADY high
        self.rx_tready_high = []
        self.watch_tready = False
        self.in_reset = False
        self.reset_cycles = 0
        self.reset_until = None
        self.reset_done = Event()
        self.on_reset_end = []          # called at the edge that ends a core reset
        self.loop_gates = collections.deque()
        self.expected_counts = collections.Counter()

        d = dut
        self.tx_client = Source("tx client", {"tdata": d.i_tx_client_tdata, "tkeep": d.i_tx_client_tkeep,
                                              "tlast": d.i_tx_client_tlast}, d.i_tx_client_tvalid, self.rng)
        self.rx_line = Source("rx line", {"tdata": d.i_rx_line_tdata, "tuser": d.i_rx_line_tuser,
                                          "tlast": d.i_rx_line_tlast}, d.i_rx_line_tvalid, self.rng)
        self.tx_line = Sink("tx line", self, {"tdata": d.o_tx_line_tdata, "tlast": d.o_tx_line_tlast,
                                              "tuser": d.o_tx_line_tuser}, d.i_tx_line_tready,
                            self.rng, compare_line)
        self.rx_client = Sink("rx client", self, {"tdata": d.o_rx_client_tdata, "tlast": d.o_rx_client_tlast,
                                                  "tuser": d.o_rx_client_tuser, "tkeep": d.o_rx_client_tkeep},
                              d.i_rx_client_tready, self.rng, compare_client)
        self.loop_packet = None
        self.loop_packets = []

        self._idle_inputs()
        bus = ApbBus(dut, signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                                   "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"},
                     optional_signals={"penable": "i_penable", "pstrb": "i_pstrb",
                                       "pprot": "i_pprot", "pslverr": "o_pslverr"})
        self.apb = ApbMaster(bus, dut.i_pclk, seednum=self.seed)
        self.apb.return_int = True
        self.apb.log.setLevel(logging.WARNING)
        cocotb.start_soon(Clock(dut.i_clk, CLK_PS, unit="ps").start(start_high=False))
        cocotb.start_soon(Clock(dut.i_pclk, PCLK_PS, unit="ps").start(start_high=False))
        self._engine = cocotb.start_soon(self._run())

    def _idle_inputs(self):
        d = self.dut
        d.i_rst_n.value = 0
        d.i_presetn.value = 0
        for name in ("i_tx_client_tvalid", "i_tx_client_tdata", "i_tx_client_tkeep", "i_tx_client_tlast",
                     "i_rx_line_tvalid", "i_rx_line_tdata", "i_rx_line_tuser", "i_rx_line_tlast",
                     "i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot"):
            getattr(d, name).value = 0
        d.i_tx_line_tready.value = 1
        d.i_rx_client_tready.value = 1

    def record(self, test, text):
        """Logs a measured figure and keeps it in the build folder."""
        line = f"{test} (seed {self.seed}): {text}"
        self.log.info(line)
        path = asb_paths.build_dir("pas_top") / "results.txt"
        path.parent.mkdir(parents=True, exist_ok=True)
        with path.open("a") as handle:
            handle.write(line + "\n")

    def fail(self, text):
        self.errors.append(text)
        self.log.error(text)
        raise BenchError(text)

    # -------------------------------------------------------------------------
    # Cycle engine
    # -------------------------------------------------------------------------
    # One process serves every stream, because a Python wake-up per stream and
    # cycle would cost more than the simulator. Outputs read after the edge
    # are those the edge sampled.
    async def _run(self):
        d = self.dut
        edge = RisingEdge(d.i_clk)
        tx_ready, rx_ready = d.o_tx_client_tready, d.o_rx_line_tready
        tx_valid_out, rx_valid_out = d.o_tx_line_tvalid, d.o_rx_client_tvalid
        irq, rst = d.o_irq, d.i_rst_n
        while True:
            await edge
            self.cycle += 1
            cycle = self.cycle
            if cycle > self.limit:
                self.fail(f"watchdog: {cycle} core cycles")
            if self.reset_cycles:
                if not self.in_reset:
                    self._enter_reset()
                    self.in_reset = True
                    continue
                self.reset_cycles -= 1
                if self.reset_cycles == 0 and self.reset_until is not None and not self.reset_until():
                    self.reset_cycles = 1
                elif self.reset_cycles == 0:
                    d.i_rst_n.value = 1
                continue
            if self.in_reset:
                self.in_reset = False
                self.reset_done.set()
                for hook in self.on_reset_end:
                    hook()
                self.on_reset_end = []
            if not read_bit(rst):
                continue

            level = read_bit(irq)
            if level != self.irq:
                self.irq = level
                self.irq_trace.append((cycle, level))

            # inputs
            tready = read_bit(tx_ready)
            if self.watch_tready and tready:
                self.tx_tready_high.append(cycle)
            self.tx_client.step(cycle, tready)

            rready = read_bit(rx_ready)
            if self.watch_tready and rready:
                self.rx_tready_high.append(cycle)
            self.rx_line.step(cycle, rready)

            # outputs
            seen = self.tx_line.step(cycle, read_bit(tx_valid_out))
            if seen is not None and self.loop:
                self._loop_beat(seen)
            self.rx_client.step(cycle, read_bit(rx_valid_out))

    def _loop_beat(self, seen):
        beat = model.LineBeat(seen.tdata, seen.tlast, 0)
        if self.loop_packet is None:
            self.loop_packet = Packet([], label="loop", complete=False)
            gate = self.loop_gates.popleft() if self.loop_gates else None
            self.loop_packet.gate = gate
            self.rx_line.push(self.loop_packet)
            self.loop_packets.append(self.loop_packet)
        self.loop_packet.beats.append(beat)
        if seen.tlast:
            self.loop_packet.complete = True
            self.loop_packet = None

    # -------------------------------------------------------------------------
    # Resets and clocks
    # -------------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_clk)

    async def pclk_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.i_pclk)

    async def start(self, reset_cycles=8):
        """Both resets from time zero, released at their own edges."""
        await self.cycles(reset_cycles)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        await RisingEdge(self.dut.i_pclk)
        await FallingEdge(self.dut.i_pclk)
        self.dut.i_presetn.value = 1
        await self.pclk_cycles(2)

    async def core_reset(self, cycles, until=None):
        """Core reset alone, for the given number of core edges.

        The engine drives it, so that every input TVALID drops in the same
        cycle and the sources present a beat in the first cycle after the
        reset ends. Packets in flight are cut and expected frames dropped.
        """
        self.reset_done.clear()
        self.reset_until = until
        self.reset_cycles = cycles
        await self.reset_done.wait()

    def _enter_reset(self):
        d = self.dut
        d.i_rst_n.value = 0
        for source in (self.tx_client, self.rx_line):
            source.cut()
            source.packets.clear()
        self.loop_packet = None
        self.loop_gates.clear()
        for sink in (self.tx_line, self.rx_client):
            sink.flush()
        self.irq = None

    async def apb_reset(self, cycles, abandon=()):
        """APB reset alone: the master is stopped and its access abandoned."""
        d = self.dut
        await RisingEdge(d.i_pclk)
        d.i_presetn.value = 0
        for task in abandon:
            task.cancel()
        self.apb._run_coroutine_obj.kill()
        self.apb.clear()
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb"):
            getattr(d, name).value = 0
        await self.pclk_cycles(cycles)
        d.i_presetn.value = 1
        await RisingEdge(d.i_pclk)
        self.apb._idle.set()
        self.apb._restart()

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def read(self, addr, err=False):
        return await self.apb.read(addr, error_expected=err)

    async def write(self, addr, value, strb=-1, err=False):
        await self.apb.write(addr, value, strb=strb, error_expected=err)

    async def counters(self):
        await self.write(SNAPSHOT, 1)
        return {name: await self.read(addr) for name, addr in COUNTERS.items()}

    async def configure(self, path, config, enable=True):
        base = TX_CTRL if path == "tx" else RX_CTRL
        await self.write(base + 4, cfg_value(config.w, config.m, config.bypass))
        if enable is not None:
            await self.write(base, CTRL_ENABLE if enable else 0)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            await RisingEdge(self.dut.i_clk)
            if self.cycle - start > limit:
                self.fail(f"{what}: not seen within {limit} cycles")

    async def wait_raw(self, bits, limit=5_000):
        """INT_RAW once the given bits are set, failing after limit cycles."""
        start = self.cycle
        while True:
            raw = await self.read(INT_RAW)
            if raw & bits == bits:
                return raw
            if self.cycle - start > limit:
                self.fail(f"INT_RAW {raw:#x}, waited {limit} cycles for bits {bits:#x}")

    async def wait_status(self, mask, value, limit=20_000):
        start = self.cycle
        while True:
            status = await self.read(STATUS)
            if status & mask == value:
                return status
            if self.cycle - start > limit:
                self.fail(f"STATUS {status:#x}, waited {limit} cycles for bits {mask:#x} = {value:#x}")

    async def apb_raw(self, addr, value=0, write=False, strb=0xF, setup_now=False, limit=200):
        """One APB access driven on the pins, returning (PRDATA, PSLVERR).

        The access can meet a reset, whose outcome is not known beforehand, so
        it does not go through the master, which fails on an unexpected PSLVERR.
        """
        d = self.dut
        if not setup_now:
            await RisingEdge(d.i_pclk)
        d.i_psel.value = 1
        d.i_penable.value = 0
        d.i_pwrite.value = int(write)
        d.i_paddr.value = addr
        d.i_pwdata.value = value if write else 0
        d.i_pstrb.value = strb if write else 0
        await RisingEdge(d.i_pclk)
        d.i_penable.value = 1
        for _ in range(limit):
            await FallingEdge(d.i_pclk)
            if read_bit(d.o_pready):
                break
        else:
            self.fail(f"APB access to {addr:#05x}: no PREADY within {limit} APB cycles")
        data, error = read_int(d.o_prdata), read_bit(d.o_pslverr)
        await RisingEdge(d.i_pclk)
        for name in ("i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb"):
            getattr(d, name).value = 0
        return data, error

    # -------------------------------------------------------------------------
    # Traffic
    # -------------------------------------------------------------------------
    def tx_packet(self, config, data=None, nbytes=None, label="", gate=None, expect=True, loop_gate=None):
        """Queues a client packet and the model's amplitude frame for it.

        data holds the packet bytes (random, B long, by default). nbytes other
        than B makes a short or long packet.
        """
        if data is None:
            count = config.frame_bytes if nbytes is None else nbytes
            data = self.rng.getrandbits(8 * count).to_bytes(count, "little")
        beats = model.packet_beats(data, GROUP_BITS)
        packet = Packet(beats, gate, label)
        self.tx_client.push(packet)
        frame = model.tx_frame(config, beats)
        if expect:
            self.tx_line.expect(Expected(frame.beats, label, config, data))
            self.expected_counts.update(frame.counters)
        if self.loop:
            self.loop_gates.append(loop_gate)
        return packet, frame

    def rx_packet(self, config, beats, label="", gate=None, expect=True):
        packet = Packet(beats, gate, label)
        self.rx_line.push(packet)
        frame = model.rx_frame(config, beats)
        if expect:
            self.rx_client.expect(Expected(frame.beats, label, config, frame.data))
            self.expected_counts.update(frame.counters)
        return packet, frame

    def expect_rx(self, config, line_beats, label=""):
        frame = model.rx_frame(config, line_beats)
        self.rx_client.expect(Expected(frame.beats, label, config, frame.data))
        self.expected_counts.update(frame.counters)
        return frame

    def random_line_beats(self, config, count, last=True):
        """Amplitude beats of valid blocks from random client bits."""
        beats = []
        for position in range(count):
            indices = [self.rng.getrandbits(config.k) for _ in range(LANES)]
            blocks = model.match_group(config, indices)
            beats.append(model.LineBeat(model.pack_blocks(config, blocks), last and position == count - 1, 0))
        return beats

    async def drain(self, limit=None, what="traffic"):
        """Waits until every queued packet has gone and every expected frame has left."""
        start = self.cycle
        limit = limit or self.limit
        while not (self.tx_client.idle() and self.rx_line.idle() and self.tx_line.idle()
                   and self.rx_client.idle() and self.loop_packet is None):
            await RisingEdge(self.dut.i_clk)
            if self.cycle - start > limit:
                self.fail(f"{what}: not drained after {limit} cycles, tx line {len(self.tx_line.expected)} "
                          f"and rx client {len(self.rx_client.expected)} frames outstanding")

    async def check_counters(self, what=""):
        counts = await self.counters()
        want = {name: self.expected_counts.get(name, 0) & 0xFFFFFFFF for name in COUNTERS}
        if counts != want:
            diff = {n: (counts[n], want[n]) for n in COUNTERS if counts[n] != want[n]}
            self.fail(f"counters {what}: read, model {diff}")
        return counts

    def check_round_trip(self):
        """Every receive frame carries exactly the client bits of its transmit frame."""
        sent = [f for f in self.tx_line.frames if f.data is not None]
        got = [f for f in self.rx_client.frames]
        for position, (tx, rx) in enumerate(zip(sent, got)):
            config = tx.config
            bits = int.from_bytes(tx.data, "little") & model.mask(config.frame_bits)
            data = bytes(b for s in rx.seen for b in s.tdata.to_bytes(BEAT_BYTES, "little")[:bin(s.tkeep).count("1")])
            if int.from_bytes(data, "little") != bits:
                self.fail(f"round trip frame {position} ({tx.label}): client bits differ")
