# =============================================================================
# pas_tests.py : top-level tests of asb_pas_top
# =============================================================================

import collections
import os
from math import comb

import cocotb
from cocotb.triggers import Event

import pas_model as model
from pas_code import k_of, rank, unrank
from pas_env import (BUILD, BUILD_VALUE, CFG_RESET, COUNTERS, CTRL_ENABLE, CTRL_SOFT_RESET,
                     EVENT_MASK, FIFO_DEPTH, ID, ID_VALUE, INT_ENABLE, INT_RAW, INT_STATUS, LANES,
                     N, RX_CFG, RX_CTRL, RX_K, SNAPSHOT, STATUS, TX_CFG, TX_CTRL, TX_K, VERSION,
                     VERSION_VALUE, Bench, Expected, Packet, cfg_value, event_bits)

LONG = bool(os.environ.get("ASB_LONG"))
SHAPED = list(range(1, N // 2 + 1))


def config(w=32, m=1, bypass=False):
    return model.PasConfig(n=N, group_bits=N * LANES, w=w, m=m, bypass=bypass)


def label(cfg, number=None):
    mode = "bypass" if cfg.bypass else f"w {cfg.w}"
    head = f"frame {number} " if number is not None else ""
    return f"{head}({mode}, m {cfg.m})"


def every_mode():
    return [config(w=w) for w in SHAPED] + [config(bypass=True)]


async def started(bench, enable=True):
    await bench.start()
    if enable:
        await bench.write(TX_CTRL, CTRL_ENABLE)
        await bench.write(RX_CTRL, CTRL_ENABLE)
    return bench


# -----------------------------------------------------------------------------
# Frame plans
# -----------------------------------------------------------------------------
# Each frame is held at its input until its settings are written, and each
# write waits for the first beat of the frame before, so that every setting
# lands while the previous frame runs.
class Plan:
    def __init__(self, bench, loop=True):
        self.bench = bench
        self.loop = loop
        self.paths = {"tx": [], "rx": []}       # (config, gate, packet) per frame
        self.mid_frame = {"tx": 0, "rx": 0}
        self.writes = {"tx": 0, "rx": 0}
        bench.loop = loop

    def add(self, cfg, nbytes=None, data=None):
        """A client packet into the transmit path, looped into the receive path."""
        number = len(self.paths["tx"])
        tx_gate = Event()
        rx_gate = Event() if self.loop else None
        packet, frame = self.bench.tx_packet(cfg, data=data, nbytes=nbytes, label=label(cfg, number),
                                             gate=tx_gate, loop_gate=rx_gate)
        self.paths["tx"].append((cfg, tx_gate, packet))
        if self.loop:
            looped = [model.LineBeat(b.tdata, b.tlast, 0) for b in frame.beats]
            self.bench.expect_rx(cfg, looped, label(cfg, len(self.paths["rx"])))
            self.paths["rx"].append((cfg, rx_gate, None))
        return frame

    def add_rx(self, cfg, beats):
        """Amplitude beats into the receive path alone."""
        number = len(self.paths["rx"])
        gate = Event()
        packet, frame = self.bench.rx_packet(cfg, beats, label=label(cfg, number), gate=gate)
        self.paths["rx"].append((cfg, gate, packet))
        return frame

    async def _writer(self, path):
        bench = self.bench
        source = bench.tx_client if path == "tx" else bench.rx_line
        base = TX_CFG if path == "tx" else RX_CFG
        written = None
        for number, (cfg, gate, _) in enumerate(self.paths[path]):
            value = cfg_value(cfg.w, cfg.m, cfg.bypass)
            if value != written and number > 0:
                await source.started(self.first[path] + number - 1)
            if value != written:
                await bench.write(base, value)
                written = value
                self.writes[path] += 1
                if number > 0 and not self.closed(path, number - 1):
                    self.mid_frame[path] += 1
            gate.set()

    def closed(self, path, number):
        source = self.bench.tx_client if path == "tx" else self.bench.rx_line
        return source.done_count > self.done[path] + number

    async def run(self, drain=True):
        sources = {"tx": self.bench.tx_client, "rx": self.bench.rx_line}
        self.first = {p: len(s.frame_starts) for p, s in sources.items()}
        self.done = {p: s.done_count for p, s in sources.items()}
        tasks = [cocotb.start_soon(self._writer(path)) for path in ("tx", "rx") if self.paths[path]]
        for task in tasks:
            await task
        if drain:
            await self.bench.drain()
            if self.loop:
                self.bench.check_round_trip()


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
@cocotb.test()
async def registers(dut):
    bench = await started(Bench(dut, limit=60_000), enable=False)
    k32 = k_of(N, 32)
    problems = []

    # every mismatch is listed, so that one fault hides no other
    def check(ok, text):
        if not ok:
            problems.append(text)
            bench.log.error(text)

    # reset values
    want = {ID: ID_VALUE, VERSION: VERSION_VALUE, BUILD: BUILD_VALUE, STATUS: 0, INT_RAW: 0,
            INT_ENABLE: 0, INT_STATUS: 0, SNAPSHOT: 0, TX_CTRL: 0, TX_CFG: CFG_RESET, TX_K: k32,
            RX_CTRL: 0, RX_CFG: CFG_RESET, RX_K: k32}
    want.update({addr: 0 for addr in COUNTERS.values()})
    for addr, value in want.items():
        got = await bench.read(addr)
        check(got == value, f"reset value of {addr:#05x}: read {got:#x}, expected {value:#x}")

    # read-only registers ignore writes
    for addr in (ID, VERSION, BUILD, STATUS, INT_STATUS, TX_K, RX_K, COUNTERS["TX_FRAMES"]):
        before = await bench.read(addr)
        await bench.write(addr, ~before & 0xFFFFFFFF)
        got = await bench.read(addr)
        check(got == before, f"write to RO {addr:#05x} changed it from {before:#x} to {got:#x}")

    # reserved bits and byte strobes
    for base in (TX_CFG, RX_CFG):
        await bench.write(base, cfg_value(5, 7) | 0xF00080FE)
        got = await bench.read(base)
        check(got == cfg_value(5, 7), f"{base:#05x} reserved bits: read {got:#x}")
        await bench.write(base, cfg_value(9, 0xABC, True), strb=0b0010)
        got = await bench.read(base)
        check(got == cfg_value(9, 7), f"{base:#05x} strobe of byte 1: read {got:#x}")
        # W of 0 in an unstrobed byte is not part of the written value
        await bench.write(base, cfg_value(0, 0x123) | 1, strb=0b1101)
        got = await bench.read(base)
        check(got == cfg_value(9, 0x123, True), f"{base:#05x} strobes 0b1101: read {got:#x}")
    for base in (TX_CTRL, RX_CTRL):
        await bench.write(base, 0xFFFFFFFC | CTRL_ENABLE)
        got = await bench.read(base)
        check(got == CTRL_ENABLE, f"{base:#05x} reserved bits: read {got:#x}")
        await bench.write(base, 0)

    # W outside 1 to N / 2 and FRAME_GROUPS 0 are refused
    for base in (TX_CFG, RX_CFG):
        await bench.write(base, cfg_value(12, 40))
        refused = [cfg_value(0, 40), cfg_value(N // 2 + 1, 40), cfg_value(127, 40), cfg_value(12, 0),
                   cfg_value(0, 40, True), cfg_value(N // 2 + 1, 40, True), cfg_value(12, 0, True)]
        for value in refused:
            await bench.write(base, value, err=True)
            got = await bench.read(base)
            check(got == cfg_value(12, 40), f"refused write {value:#x} to {base:#05x} changed it to {got:#x}")
        await bench.write(base, cfg_value(0, 40) & ~0xFF00 | (0x80 << 8), strb=0b0010, err=True)
        check(await bench.read(base) == cfg_value(12, 40), f"{base:#05x}: refused W of byte 1 changed it")
        await bench.write(base, 0, strb=0b0100, err=True)
        check(await bench.read(base) == cfg_value(12, 40), f"{base:#05x}: refused FRAME_GROUPS changed it")
        k_want = k_of(N, 12)
        k_got = await bench.read(base + 4)
        check(k_got == k_want, f"K after refused writes: read {k_got}, expected {k_want}")

    # unmapped addresses
    for addr in (0x02C, 0x03C, 0x040, 0x0FC, 0x10C, 0x128, 0x200, 0xFFC, 0x7F0):
        got = await bench.read(addr, err=True)
        check(got == 0, f"unmapped {addr:#05x} read {got:#x}")
        await bench.write(addr, 0xFFFFFFFF, err=True)
    for base, value in ((TX_CFG, cfg_value(12, 40)), (RX_CFG, cfg_value(12, 40)), (INT_ENABLE, 0),
                        (TX_CTRL, 0), (RX_CTRL, 0)):
        got = await bench.read(base)
        check(got == value, f"{base:#05x} after unmapped writes: {got:#x}")

    # an event: a short transmit packet
    cfg = config(w=3, m=2)
    await bench.configure("tx", cfg)
    bench.tx_packet(cfg, nbytes=5, label="short")
    await bench.drain()
    raw = await bench.read(INT_RAW)
    check(raw == event_bits("TX_LEN_ERR"), f"INT_RAW {raw:#x} after a short packet")
    check(await bench.read(INT_STATUS) == 0, "INT_STATUS set with INT_ENABLE clear")
    check(bench.irq == 0, "o_irq high with INT_ENABLE clear")

    # INT_ENABLE, INT_STATUS and o_irq
    await bench.write(INT_ENABLE, 0xFFFFFFFF)
    got = await bench.read(INT_ENABLE)
    check(got == EVENT_MASK, f"INT_ENABLE reads {got:#x}, event bits {EVENT_MASK:#x}")
    check(await bench.read(INT_STATUS) == event_bits("TX_LEN_ERR"), "INT_STATUS without TX_LEN_ERR once enabled")
    await bench.cycles(3)
    check(bench.irq == 1, "o_irq low with an enabled event")
    await bench.write(INT_ENABLE, event_bits("RX_LEN_ERR"))
    await bench.cycles(3)
    check(bench.irq == 0, "o_irq high once its event was disabled")
    await bench.write(INT_ENABLE, event_bits("TX_LEN_ERR"))
    await bench.cycles(3)
    check(bench.irq == 1, "o_irq low once its event was enabled again")

    # W1C: zeros and other bits change nothing, a one clears
    await bench.write(INT_RAW, ~event_bits("TX_LEN_ERR") & 0xFFFFFFFF)
    check(await bench.read(INT_RAW) == event_bits("TX_LEN_ERR"), "W1C of the other bits cleared TX_LEN_ERR")
    await bench.write(INT_RAW, event_bits("TX_LEN_ERR"), strb=0b0010)
    check(await bench.read(INT_RAW) == event_bits("TX_LEN_ERR"), "W1C applied to an unstrobed byte")
    await bench.write(INT_RAW, event_bits("TX_LEN_ERR"))
    check(await bench.read(INT_RAW) == 0, "W1C left TX_LEN_ERR set")
    check(await bench.read(INT_STATUS) == 0, "INT_STATUS set after W1C")
    await bench.cycles(3)
    check(bench.irq == 0, "o_irq high after W1C")
    rises = [c for c, level in bench.irq_trace if level]
    check(len(rises) == 2, f"o_irq rose {len(rises)} times, expected 2")

    # SNAPSHOT captures every counter, and reads return the capture
    counts = await bench.counters()
    check(counts["TX_FRAMES"] == 1 and counts["TX_GROUPS"] == 2 and counts["TX_LEN_ERR"] == 1,
          f"counters after a short packet: {counts}")
    bench.tx_packet(cfg, label="whole")
    await bench.drain()
    check(await bench.read(COUNTERS["TX_FRAMES"]) == 1, "counter read changed without SNAPSHOT")
    await bench.write(SNAPSHOT, 0)
    check(await bench.read(COUNTERS["TX_FRAMES"]) == 1, "SNAPSHOT with bit 0 clear captured")
    await bench.write(SNAPSHOT, 1, strb=0b0010)
    check(await bench.read(COUNTERS["TX_FRAMES"]) == 1, "SNAPSHOT without byte 0 captured")
    await bench.check_counters("after two frames")
    assert not problems, f"{len(problems)} register checks failed: {problems}"


@cocotb.test()
async def k_every_weight(dut):
    bench = await started(Bench(dut, limit=80_000), enable=False)
    for base in (TX_CFG, RX_CFG):
        for w in SHAPED:
            await bench.write(base, cfg_value(w, 3))
            got = await bench.read(base + 4)
            assert got == k_of(N, w), f"{base + 4:#05x} at w {w}: read {got}, expected {k_of(N, w)}"
        await bench.write(base, cfg_value(17, 3, True))
        got = await bench.read(base + 4)
        assert got == N, f"{base + 4:#05x} in bypass: read {got}, expected {N}"


# -----------------------------------------------------------------------------
# Round trip
# -----------------------------------------------------------------------------
@cocotb.test()
async def round_trip_every_weight(dut):
    """One or two frames at every weight and in bypass, transmit looped into receive."""
    bench = await started(Bench(dut, limit=120_000))
    plan = Plan(bench)
    for number, cfg in enumerate(every_mode()):
        plan.add(model.PasConfig(w=cfg.w, m=1 + number % 2, bypass=cfg.bypass))
    await plan.run()
    await bench.check_counters("after every weight")


@cocotb.test()
async def round_trip_long(dut):
    """Frames of random length at every weight and in bypass, with random gaps and TREADY."""
    bench = await started(Bench(dut, limit=3_000_000))
    bench.tx_client.gap = 0.2
    bench.rx_client.ready_chance = 0.8
    plan = Plan(bench)
    for repeat in range(3):
        for cfg in every_mode():
            plan.add(model.PasConfig(w=cfg.w, m=bench.rng.randint(1, 60), bypass=cfg.bypass))
    await plan.run()
    await bench.check_counters("after the long round trip")


# -----------------------------------------------------------------------------
# Settings changed in mid-frame
# -----------------------------------------------------------------------------
@cocotb.test()
async def config_mid_frame(dut):
    """Back-to-back frames whose settings are written while the frame before runs."""
    bench = await started(Bench(dut, limit=150_000))
    plan = Plan(bench)
    sequence = [config(w=10, m=70), config(bypass=True, m=64), config(w=64, m=90), config(w=1, m=120),
                config(bypass=True, w=5, m=80), config(w=33, m=66), config(w=33, m=100),
                config(w=2, m=75), config(bypass=True, m=61), config(w=47, m=64)]
    for cfg in sequence:
        plan.add(cfg)
    await plan.run()
    for path in ("tx", "rx"):
        assert plan.mid_frame[path] == plan.writes[path] - 1, \
            f"{path}: {plan.mid_frame[path]} of {plan.writes[path] - 1} writes landed in mid-frame"

    # ENABLE cleared in mid-frame: the frame completes and no further frame starts
    cfg = config(w=20, m=200)
    await bench.write(TX_CFG, cfg_value(cfg.w, cfg.m))
    await bench.write(RX_CFG, cfg_value(cfg.w, cfg.m))
    first, frame = bench.tx_packet(cfg, label="disabled in mid-frame")
    bench.expect_rx(cfg, [model.LineBeat(b.tdata, b.tlast, 0) for b in frame.beats])
    second, frame = bench.tx_packet(cfg, label="after enable")
    bench.expect_rx(cfg, [model.LineBeat(b.tdata, b.tlast, 0) for b in frame.beats])
    await bench.tx_client.started(len(bench.tx_client.frame_starts))
    await bench.write(TX_CTRL, 0)
    assert len(first.accepted) < len(first.beats), "frame ended before ENABLE was cleared"
    await bench.cycles(cfg.m + 600)
    assert len(first.accepted) == len(first.beats), "frame stopped when ENABLE was cleared"
    assert not second.accepted, "a frame started with ENABLE clear"
    assert len(bench.tx_line.frames) == len(sequence) + 1, "frame with ENABLE cleared did not leave"
    await bench.write(TX_CTRL, CTRL_ENABLE)
    await bench.drain()
    bench.check_round_trip()
    await bench.check_counters("after the settings changes")


@cocotb.test()
async def random_traffic(dut):
    """Random settings, gaps and TREADY on every stream, looped."""
    bench = await started(Bench(dut, limit=150_000))
    bench.tx_client.gap = 0.3
    bench.tx_line.ready_chance = 0.7
    bench.rx_client.ready_chance = 0.6
    plan = Plan(bench)
    for _ in range(40):
        bypass = bench.rng.random() < 0.2
        plan.add(config(w=bench.rng.randint(1, N // 2), m=bench.rng.choice([1, 2, 3, 7, 20, 45]),
                        bypass=bypass))
    await plan.run()
    await bench.check_counters("after random traffic")


# -----------------------------------------------------------------------------
# Backpressure
# -----------------------------------------------------------------------------
async def backpressure(dut, w=None, bypass=False):
    bench = await started(Bench(dut, limit=250_000))
    depth = (await bench.read(BUILD)) >> 16 & 0xFFF
    assert depth == FIFO_DEPTH, f"BUILD gives a FIFO depth of {depth}"
    # past the FIFO, the matcher pipeline and two beats of intake at w = 1
    large = 2 * depth + 80
    sizes = [1, 2, large]

    def cfg_of(m):
        return config(w=w or 32, m=m, bypass=bypass)

    # random TREADY on both outputs
    bench.tx_line.ready_chance = 0.5
    bench.rx_client.ready_chance = 0.5
    plan = Plan(bench)
    for m in sizes + [1, 1, 2, 2]:
        plan.add(cfg_of(m))
    await plan.run()

    # TREADY held low for twice the FIFO depth on each output in turn, from
    # its first beat, with enough groups queued to fill the FIFO
    bench.tx_line.ready_chance = bench.rx_client.ready_chance = 1.0
    for sink in (bench.tx_line, bench.rx_client):
        for m in sizes:
            plan = Plan(bench)
            for _ in range(-(-2 * depth // m) if m < large else 1):
                plan.add(cfg_of(m))
            sink.hold_at = (sink.beats + 1, 2 * depth)
            source = bench.tx_client if sink is bench.tx_line else bench.rx_line
            source.longest_stall = 0
            await plan.run()
            assert sink.hold_at is None and sink.hold_low == 0
            assert source.longest_stall > depth // 2, \
                f"m {m}: {source.name} waited at most {source.longest_stall} cycles while {sink.name} was held"
    await bench.check_counters("after backpressure")


@cocotb.test()
async def backpressure_w1(dut):
    await backpressure(dut, w=1)


@cocotb.test()
async def backpressure_w64(dut):
    await backpressure(dut, w=64)


@cocotb.test()
async def backpressure_bypass(dut):
    await backpressure(dut, bypass=True)


# -----------------------------------------------------------------------------
# Length errors and block errors
# -----------------------------------------------------------------------------
@cocotb.test()
async def tx_length_errors(dut):
    """Short and long client packets, each counted, flagged and closed with m beats."""
    bench = await started(Bench(dut, limit=100_000))
    await bench.write(INT_ENABLE, event_bits("TX_LEN_ERR"))
    plan = Plan(bench)
    cases = []
    for cfg in (config(w=7, m=3), config(w=64, m=5), config(bypass=True, m=4), config(w=1, m=9)):
        full = cfg.frame_bytes
        cases += [(cfg, None), (cfg, 1), (cfg, full - 1), (cfg, max(1, full - 80)), (cfg, None),
                  (cfg, full + 1), (cfg, full + 80), (cfg, full + 200), (cfg, None)]
    errors = 0
    for cfg, nbytes in cases:
        plan.add(cfg, nbytes=nbytes)
        errors += nbytes is not None and nbytes != cfg.frame_bytes
    await plan.run()
    counts = await bench.check_counters("after length errors")
    assert counts["TX_LEN_ERR"] == errors, f"TX_LEN_ERR {counts['TX_LEN_ERR']}, {errors} bad packets sent"
    raw = await bench.read(INT_RAW)
    assert raw == event_bits("TX_LEN_ERR"), f"INT_RAW {raw:#x}"
    assert bench.irq == 1, "o_irq low with TX_LEN_ERR enabled and raised"
    users = [f.seen[-1].tuser for f in bench.tx_line.frames]
    assert sum(users) == errors, f"TUSER on {sum(users)} TLAST beats, {errors} bad packets"


def bad_weight_block(bench, cfg):
    """A block whose weight differs from w."""
    choice = bench.rng.randrange(4)
    if choice == 0:
        return 0
    if choice == 1:
        return (1 << N) - 1
    weight = cfg.w + (1 if choice == 2 else -1)
    positions = bench.rng.sample(range(N), weight)
    return sum(1 << p for p in positions)


def out_of_range_block(bench, cfg):
    """A block of weight w whose rank is at least 2^k, None where C(N, w) is 2^k."""
    if comb(N, cfg.w) == 1 << cfg.k:
        return None
    value = bench.rng.randrange(1 << cfg.k, comb(N, cfg.w))
    block = unrank(value, N, cfg.w)
    assert rank(block, N, cfg.w) == value
    return block


@cocotb.test()
async def rx_block_errors(dut):
    """Weight errors, out-of-range ranks and flagged beats, in shaped mode and bypass."""
    bench = await started(Bench(dut, limit=100_000))
    await bench.write(INT_ENABLE, event_bits("RX_INVALID", "RX_RANGE", "RX_FLAGGED"))
    plan = Plan(bench, loop=False)
    for cfg in (config(w=3, m=6), config(w=64, m=4), config(w=32, m=5), config(w=1, m=7),
                config(bypass=True, m=5)):
        for kind in ("clean", "invalid", "range", "flagged", "mixed"):
            beats = bench.random_line_beats(cfg, cfg.m)
            for position, beat in enumerate(beats):
                blocks = model.unpack_blocks(cfg, beat.tdata)
                for lane in range(LANES):
                    pick = kind if kind != "mixed" else bench.rng.choice(["clean", "invalid", "range"])
                    if bench.rng.random() < 0.4 and not cfg.bypass:
                        if pick == "invalid":
                            blocks[lane] = bad_weight_block(bench, cfg)
                        elif pick == "range":
                            blocks[lane] = out_of_range_block(bench, cfg) or blocks[lane]
                beat.tdata = model.pack_blocks(cfg, blocks)
                if kind in ("flagged", "mixed") and bench.rng.random() < 0.5:
                    beat.tuser = 1
            if cfg.bypass:
                beats = [model.LineBeat(bench.rng.getrandbits(N * LANES), b.tlast, b.tuser) for b in beats]
            plan.add_rx(cfg, beats)
    await plan.run()
    counts = await bench.check_counters("after block errors")
    assert counts["RX_INVALID"] and counts["RX_RANGE"] and counts["RX_FLAGGED"], counts
    raw = await bench.read(INT_RAW)
    want = event_bits("RX_INVALID", "RX_RANGE", "RX_FLAGGED")
    assert raw == want, f"INT_RAW {raw:#x}, expected {want:#x}"
    assert bench.irq == 1


@cocotb.test()
async def rx_length_errors(dut):
    """Short and long amplitude packets; dropped beats are not flagged."""
    bench = await started(Bench(dut, limit=100_000))
    plan = Plan(bench, loop=False)
    errors = 0
    for cfg in (config(w=9, m=6), config(w=60, m=1), config(bypass=True, m=3), config(w=2, m=12)):
        for beats_sent in (cfg.m, max(1, cfg.m - 1), 1, cfg.m + 1, cfg.m + 4, cfg.m):
            beats = bench.random_line_beats(cfg, beats_sent)
            if beats_sent > cfg.m:
                beats[-1].tuser = 1
            plan.add_rx(cfg, beats)
            errors += beats_sent != cfg.m
    await plan.run()
    counts = await bench.check_counters("after length errors")
    assert counts["RX_LEN_ERR"] == errors, f"RX_LEN_ERR {counts['RX_LEN_ERR']}, {errors} bad packets sent"
    raw = await bench.read(INT_RAW)
    assert raw == event_bits("RX_LEN_ERR"), f"INT_RAW {raw:#x}: a dropped beat raised RX_FLAGGED"


# -----------------------------------------------------------------------------
# Soft reset
# -----------------------------------------------------------------------------
def issued_groups(path, cfg, beats, seen):
    """Groups issued before the soft reset, the one count whose model frame matches."""
    found = []
    for issued in range(1, cfg.m + 1):
        if path == "tx":
            frame = model.tx_frame(cfg, beats, complete=False, issued=issued)
            same = [(b.tdata, b.tlast, b.tuser) for b in frame.beats] \
                == [(s.tdata, s.tlast, s.tuser) for s in seen]
        else:
            if issued > min(len(beats), cfg.m):
                break
            frame = model.rx_frame(cfg, beats, complete=False, issued=issued)
            same = [(b.tdata, b.tkeep, b.tlast, b.tuser) for b in frame.beats] \
                == [(s.tdata, s.tkeep, s.tlast, s.tuser) for s in seen]
        if same:
            found.append((issued, frame))
    return found


async def soft_reset(dut, path):
    """Soft reset on a stalled beat in mid-frame, cleared after the path is
    cleared and, in the second round, before it is."""
    bench = await started(Bench(dut, limit=100_000))
    tx = path == "tx"
    source = bench.tx_client if tx else bench.rx_line
    sink = bench.tx_line if tx else bench.rx_client
    ctrl = TX_CTRL if tx else RX_CTRL
    status_bit = 0x1 if tx else 0x2
    done_event = "TX_RESET_DONE" if tx else "RX_RESET_DONE"
    ready = bench.tx_tready_high if tx else bench.rx_tready_high
    await bench.write(INT_ENABLE, event_bits(done_event))
    bench.watch_tready = True

    # a clean frame first
    plan = Plan(bench, loop=False)
    before = config(w=20, m=3)
    plan.add(before) if tx else plan.add_rx(before, bench.random_line_beats(before, before.m))
    await plan.run()

    for early_clear in (False, True):
        # the frame to cut: its input stops after a few beats and its output stalls
        cfg = config(w=20 if tx else 50, m=60 if tx else 40)
        await bench.write(ctrl + 4, cfg_value(cfg.w, cfg.m))
        if tx:
            data = bench.rng.getrandbits(8 * cfg.frame_bytes).to_bytes(cfg.frame_bytes, "little")
            beats = model.packet_beats(data)
        else:
            beats = bench.random_line_beats(cfg, cfg.m)
        packet = Packet(beats, label="cut")
        source.stop_at = len(source.accepted) + (10 if tx else 12)
        source.push(packet)
        sink.expect(Expected(None, "cut", cfg))
        frames_before = len(sink.frames)
        base = sink.beats
        await bench.wait_for(lambda: sink.beats >= base + 3, 5_000, f"{path} output of the frame to cut")
        sink.hold_low = 10 ** 9
        await bench.cycles(40)
        assert sink.pending_since is not None, f"{path}: no beat stalled at the output"
        assert source.hold and not source.valid
        accepted = len(packet.accepted)
        assert 0 < accepted < len(beats)

        # soft reset, with the first beat of the next packet presented at once
        await bench.write(ctrl, CTRL_ENABLE | CTRL_SOFT_RESET)
        set_at = bench.cycle
        source.cut()
        after = config(bypass=True, m=4) if tx else config(w=7, m=3)
        if tx:
            bench.tx_packet(after, label="after the soft reset")
        else:
            bench.rx_packet(after, bench.random_line_beats(after, after.m), label="after the soft reset")
        source.hold = False
        await bench.write(ctrl + 4, cfg_value(after.w, after.m, after.bypass))
        await bench.cycles(20)
        assert len(sink.frames) == frames_before, f"{path}: the cut frame closed while its output was held"
        if early_clear:
            clear_from = bench.cycle
            await bench.write(ctrl, CTRL_ENABLE)
            sink.hold_low = 0
        else:
            sink.hold_low = 0
            await bench.wait_status(status_bit, status_bit)
        raw = await bench.wait_raw(event_bits(done_event))
        assert raw == event_bits(done_event), f"INT_RAW {raw:#x} after the soft reset"
        assert bench.irq == 1, "o_irq low after RESET_DONE"
        assert len(sink.frames) > frames_before, f"{path}: the cut frame did not close"
        if not early_clear:
            await bench.cycles(30)
            clear_from = bench.cycle
            await bench.write(ctrl, CTRL_ENABLE)
        early = [c for c in ready if set_at <= c <= clear_from]
        assert not early, f"{path}: input TREADY high at cycles {early[:5]} with SOFT_RESET set"
        await bench.wait_status(status_bit, 0)
        await bench.drain()
        await bench.write(INT_RAW, event_bits(done_event))

        # the cut frame against the model, for the number of groups issued
        seen = sink.frames[frames_before].seen
        found = issued_groups(path, cfg, beats[:accepted], seen)
        assert found, f"{path}: the cut frame ({len(seen)} beats) matches the model for no count of groups issued"
        issued, frame = found[0]
        bench.log.info(f"{path} soft reset: {accepted} beats accepted, {issued} groups issued before the fill")
        bench.expected_counts.update(frame.counters)
        await bench.check_counters(f"after the {path} soft reset")

    await soft_reset_in_drain(bench, path)


async def soft_reset_in_drain(bench, path):
    """Soft reset while the tail of a long packet is being dropped: the drain
    is cleared with the path, so the next packet starts a frame of its own."""
    tx = path == "tx"
    source = bench.tx_client if tx else bench.rx_line
    ctrl = TX_CTRL if tx else RX_CTRL
    status_bit = 0x1 if tx else 0x2
    done_event = "TX_RESET_DONE" if tx else "RX_RESET_DONE"
    cfg = config(w=20, m=4) if tx else config(w=44, m=3)
    await bench.write(ctrl + 4, cfg_value(cfg.w, cfg.m))
    if tx:
        beats = model.packet_beats(bench.rng.getrandbits(8 * (cfg.frame_bytes + 240)).to_bytes(
            cfg.frame_bytes + 240, "little"))
        kept = -(-cfg.frame_bytes // 80) + 1
    else:
        beats = bench.random_line_beats(cfg, cfg.m + 3)
        kept = cfg.m + 1
    packet = Packet(beats, label="long, cut in its drain")
    source.stop_at = len(source.accepted) + kept
    source.push(packet)
    frame = (model.tx_frame if tx else model.rx_frame)(cfg, beats[:kept], complete=False)
    if tx:
        bench.tx_line.expect(Expected(frame.beats, packet.label, cfg))
    else:
        bench.rx_client.expect(Expected(frame.beats, packet.label, cfg, frame.data))
    bench.expected_counts.update(frame.counters)
    await bench.wait_for(lambda: source.hold and not source.valid, 5_000, f"{path} drain of the long packet")
    await bench.write(ctrl, CTRL_ENABLE | CTRL_SOFT_RESET)
    source.cut()
    await bench.wait_status(status_bit, status_bit)
    await bench.write(ctrl, CTRL_ENABLE)
    await bench.wait_status(status_bit, 0)
    if tx:
        bench.tx_packet(cfg, label="after the drain was cleared")
    else:
        bench.rx_packet(cfg, bench.random_line_beats(cfg, cfg.m), label="after the drain was cleared")
    source.hold = False
    await bench.drain()
    raw = await bench.read(INT_RAW)
    want = event_bits(done_event, "TX_LEN_ERR" if tx else "RX_LEN_ERR")
    assert raw == want, f"INT_RAW {raw:#x} after a soft reset in the drain, expected {want:#x}"
    await bench.write(INT_RAW, raw)
    await bench.check_counters(f"after the {path} soft reset in a drain")


@cocotb.test()
async def tx_soft_reset(dut):
    await soft_reset(dut, "tx")


@cocotb.test()
async def rx_soft_reset(dut):
    await soft_reset(dut, "rx")


# -----------------------------------------------------------------------------
# Transmit length errors cut by a soft reset
# -----------------------------------------------------------------------------
# Settings whose frame fits one client beat, so that every packet is either
# accepted whole or not at all, with B below 80 bytes where a long one-beat
# packet is possible.
ONE_BEAT = [config(w=1, m=13), config(w=2, m=8), config(w=3, m=7), config(w=8, m=2),
            config(w=32, m=1), config(w=64, m=1)]

# A client beat refused for four transmit latencies means that the FIFO and
# its credits are full.
STALL_CYCLES = 4 * (2 * N + 7)


def one_beat_packet(bench, cfg, nbytes, number):
    data = bench.rng.getrandbits(8 * nbytes).to_bytes(nbytes, "little")
    beats = model.packet_beats(data)
    assert len(beats) == 1
    return Packet(beats, label=f"packet {number} ({nbytes} of {cfg.frame_bytes} bytes)")


def issued_frame(cfg, beats, seen):
    """Groups issued and model frame of a whole packet's output, most issued first."""
    got = [(s.tdata, s.tlast, s.tuser) for s in seen]
    for issued in range(cfg.m, 0, -1):
        frame = model.tx_frame(cfg, beats, issued=issued)
        if [(b.tdata, b.tlast, b.tuser) for b in frame.beats] == got:
            return issued, frame
    return None, None


async def cut_round(bench, cfg, sizes, hold=False, ready_chance=1.0, settle=0):
    """Packets of the given sizes, cut by a soft reset once the intake has
    stopped behind the held output or after settle cycles. Returns the
    problems found."""
    source, sink = bench.tx_client, bench.tx_line
    problems = []
    expected = collections.Counter()
    start = await bench.counters()
    await bench.write(TX_CFG, cfg_value(cfg.w, cfg.m, cfg.bypass))
    if hold:
        sink.hold_low = 10 ** 9
    else:
        sink.ready_chance = ready_chance
    frames_before = len(sink.frames)
    packets = []
    for number, nbytes in enumerate(sizes):
        packet = one_beat_packet(bench, cfg, nbytes, number)
        source.push(packet)
        sink.expect(Expected(None, packet.label, cfg))
        packets.append(packet)
    if hold:
        def stopped():
            if source.stall_run >= STALL_CYCLES:
                return True
            quiet = bench.cycle - (source.accepted[-1] if source.accepted else 0)
            return not source.packets and not source.valid and quiet >= STALL_CYCLES
        await bench.wait_for(stopped, 20_000, "intake stopped behind the held output")
    else:
        await bench.cycles(settle)

    # Clear the event before the snapshot, so that every error counted after
    # the snapshot must raise it again.
    await bench.write(INT_RAW, event_bits("TX_LEN_ERR"))
    before = await bench.counters()

    # Soft reset with the output released. A beat already presented stays
    # presented, as the stream rules require, and is taken as a new packet
    # once the path is cleared and the bit is clear.
    await bench.write(TX_CTRL, CTRL_ENABLE | CTRL_SOFT_RESET)
    source.hold = True
    source.packets.clear()
    pending = source.current if source.valid else None
    sink.hold_low = 0
    sink.ready_chance = 1.0
    await bench.wait_status(0x1, 0x1)

    # frames that left against the model, in packet order
    accepted = [p for p in packets if p.accepted]
    left = sink.frames[frames_before:]
    wrong = sum(len(model.packet_bytes(p.beats)) != cfg.frame_bytes for p in accepted)
    if sink.frame:
        problems.append(f"{len(sink.frame)} beats of an unfinished frame after the path was cleared")
    if len(left) > len(accepted):
        problems.append(f"{len(left)} frames left for {len(accepted)} packets accepted")
    for position, (frame, packet) in enumerate(zip(left, accepted)):
        issued, want = issued_frame(cfg, packet.beats, frame.seen)
        if issued is None:
            problems.append(f"{packet.label}: output of {len(frame.seen)} beats matches the model for no "
                            f"count of groups issued")
        elif issued < cfg.m and position != len(left) - 1:
            problems.append(f"{packet.label}: filled after {issued} groups, but frames followed it")
        else:
            expected.update(want.counters)

    # packets dropped before their first group
    dropped = accepted[len(left):]
    for packet in dropped:
        expected.update(model.tx_frame(cfg, packet.beats, issued=0).counters)
    sink.flush()
    bench.log.info(f"cut round {label(cfg)}: {len(accepted)} packets accepted ({wrong} of wrong length), "
                   f"{len(left)} frames left, {len(dropped)} dropped, TX_LEN_ERR {before['TX_LEN_ERR']} "
                   f"before the soft reset")

    # Events with the path cleared, before the presented beat is taken. Every
    # error due after the snapshot must have raised TX_LEN_ERR again.
    raw = await bench.read(INT_RAW)
    late = start["TX_LEN_ERR"] + expected["TX_LEN_ERR"] - before["TX_LEN_ERR"]
    if not raw & event_bits("TX_RESET_DONE"):
        problems.append(f"INT_RAW {raw:#x} without TX_RESET_DONE")
    if late > 0 and not raw & event_bits("TX_LEN_ERR"):
        problems.append(f"INT_RAW {raw:#x} with the path cleared: no TX_LEN_ERR event for the {late} "
                        f"length errors due after it was cleared")
    if raw & event_bits("TX_LEN_ERR"):
        await bench.cycles(3)
        if bench.irq != 1:
            problems.append("o_irq low with TX_LEN_ERR enabled and raised")

    # the presented beat starts the first frame after the soft reset
    if pending is not None:
        frame = model.tx_frame(cfg, pending.beats)
        sink.expect(Expected(frame.beats, pending.label + ", after the soft reset", cfg))
        expected.update(frame.counters)
    await bench.write(TX_CTRL, CTRL_ENABLE)
    await bench.wait_status(0x1, 0x0)
    await bench.drain()
    source.hold = False

    # counts of the round
    bench.expected_counts.update(expected)
    counts = await bench.counters()
    got = {name: (counts[name] - start[name]) & 0xFFFFFFFF for name in COUNTERS}
    want = {name: expected.get(name, 0) for name in COUNTERS}
    if got != want:
        diff = {n: (got[n], want[n]) for n in COUNTERS if got[n] != want[n]}
        problems.append(f"counts of the round (read, expected) {diff} after {len(accepted)} packets accepted "
                        f"before the soft reset, {wrong} of wrong length, {len(left)} frames issued from them "
                        f"and {int(pending is not None)} packet taken after it")
    raw = await bench.read(INT_RAW)
    await bench.write(INT_RAW, raw)
    return problems


async def len_err_cut(dut, nbytes):
    bench = await started(Bench(dut, limit=200_000))
    await bench.write(INT_ENABLE, event_bits("TX_LEN_ERR"))
    cfg = config(w=1, m=13)
    assert cfg.frame_bytes == 57
    problems = await cut_round(bench, cfg, [nbytes] * 60, hold=True)

    # the path runs on after the soft reset
    bench.tx_packet(cfg, nbytes=nbytes, label="wrong length after the soft reset")
    bench.tx_packet(cfg, label="whole after the soft reset")
    await bench.drain()
    counts = await bench.counters()
    want = {name: bench.expected_counts.get(name, 0) & 0xFFFFFFFF for name in COUNTERS}
    if counts != want:
        problems.append(f"counters after two more packets {counts}, expected {want}")
    assert not problems, "; ".join(problems)


@cocotb.test()
async def tx_len_err_cut_short(dut):
    await len_err_cut(dut, 20)


@cocotb.test()
async def tx_len_err_cut_long(dut):
    await len_err_cut(dut, 70)


@cocotb.test()
async def tx_len_err_cut_mixed(dut):
    """Right and wrong lengths at random settings, cut at random points."""
    bench = await started(Bench(dut, limit=400_000))
    await bench.write(INT_ENABLE, event_bits("TX_LEN_ERR"))
    problems = []
    for number in range(10):
        cfg = bench.rng.choice(ONE_BEAT)
        hold = number % 3 == 0
        count = FIFO_DEPTH // cfg.m + bench.rng.randint(2, 12) if hold else bench.rng.randint(4, 60)
        sizes = []
        for _ in range(count):
            pick = bench.rng.random()
            if pick < 0.4:
                sizes.append(cfg.frame_bytes)
            elif pick < 0.7 or cfg.frame_bytes == 80:
                sizes.append(bench.rng.randint(1, cfg.frame_bytes - 1))
            else:
                sizes.append(bench.rng.randint(cfg.frame_bytes + 1, 80))
        found = await cut_round(bench, cfg, sizes, hold=hold, ready_chance=bench.rng.uniform(0.2, 1.0),
                                settle=bench.rng.randint(0, 1500))
        problems += [f"round {number} ({label(cfg)}): {text}" for text in found]

    cfg = config(w=3, m=7)
    await bench.write(TX_CFG, cfg_value(cfg.w, cfg.m))
    bench.tx_packet(cfg, label="whole after the last soft reset")
    await bench.drain()
    counts = await bench.counters()
    want = {name: bench.expected_counts.get(name, 0) & 0xFFFFFFFF for name in COUNTERS}
    if counts != want:
        problems.append(f"counters at the end {counts}, expected {want}")
    assert not problems, f"{len(problems)} problems: " + "; ".join(problems)


# -----------------------------------------------------------------------------
# Core and APB resets
# -----------------------------------------------------------------------------
@cocotb.test()
async def core_reset(dut):
    """Core reset alone in mid-traffic, for several cycles and for one."""
    bench = await started(Bench(dut, limit=100_000))
    for length in (6, 1):
        cfg = config(w=40, m=30)
        await bench.configure("tx", cfg)
        await bench.configure("rx", cfg)
        await bench.write(INT_ENABLE, event_bits("TX_LEN_ERR"))
        tx_base, rx_base = bench.tx_line.beats, bench.rx_client.beats
        for _ in range(4):
            bench.tx_packet(cfg)
            bench.rx_packet(cfg, bench.random_line_beats(cfg, cfg.m))
        await bench.wait_for(lambda: bench.tx_line.beats > tx_base and bench.rx_client.beats > rx_base, 5_000,
                             "traffic before the core reset")
        await bench.cycles(bench.rng.randint(5, 60))

        # an APB write meets the reset, new packets start in the first cycle after it
        fresh = config()
        bench.on_reset_end.append(lambda: bench.expected_counts.clear())
        bench.on_reset_end.append(lambda: bench.tx_packet(fresh, label="first after reset"))
        bench.on_reset_end.append(
            lambda: bench.rx_packet(fresh, bench.random_line_beats(fresh, fresh.m), label="first after reset"))
        # the long reset meets an APB write and lasts until the write ends
        met_error = None
        if length > 1:
            access = cocotb.start_soon(bench.apb_raw(INT_ENABLE, event_bits("RX_LEN_ERR"), write=True))
            await bench.pclk_cycles(2)
            await bench.core_reset(length, until=access.done)
            _, met_error = await access
        else:
            await bench.core_reset(length)
        first_cycle = bench.cycle
        assert bench.tx_client.valid and bench.rx_line.valid, "no beat presented in the first cycle after the reset"
        _, error = await bench.apb_raw(TX_CTRL, CTRL_ENABLE, write=True, setup_now=True)
        assert not error, "access set up after the core reset ended with PSLVERR"
        for sink in (bench.tx_line, bench.rx_client):
            assert sink.ready, f"{sink.name}: TREADY low in the first cycle after the reset"
        await bench.write(RX_CTRL, CTRL_ENABLE)
        await bench.drain()
        assert bench.tx_client.frame_starts[-1] > first_cycle

        # registers back at reset, the access that met the reset applied at most once
        for addr, value in ((TX_CFG, CFG_RESET), (RX_CFG, CFG_RESET), (STATUS, 0), (INT_RAW, 0)):
            got = await bench.read(addr)
            assert got == value, f"{addr:#05x} after the core reset: {got:#x}, expected {value:#x}"
        enabled = await bench.read(INT_ENABLE)
        allowed = {0, event_bits("RX_LEN_ERR")} if met_error == 0 else {0}
        assert enabled in allowed, f"INT_ENABLE {enabled:#x} after a write that met the reset " \
                                   f"({'PSLVERR' if met_error else 'OKAY'})"
        await bench.check_counters(f"after a core reset of {length} cycles")


@cocotb.test()
async def apb_reset(dut):
    """APB reset alone at each phase of an access, with traffic running."""
    bench = await started(Bench(dut, limit=150_000))
    cfg = config(w=25, m=20)
    await bench.configure("tx", cfg)
    await bench.configure("rx", cfg)
    bench.loop = True
    for _ in range(80):
        _, frame = bench.tx_packet(cfg)
        bench.expect_rx(cfg, [model.LineBeat(b.tdata, b.tlast, 0) for b in frame.beats])

    current = 0
    for phase in range(5):
        value = bench.rng.getrandbits(13) & 0x1F03
        access = cocotb.start_soon(bench.apb_raw(INT_ENABLE, value, write=True))
        await bench.pclk_cycles(phase)
        await bench.apb_reset(1 + phase % 3, abandon=[access])
        running = not bench.tx_client.idle()
        data, error = await bench.apb_raw(INT_ENABLE, setup_now=True)
        assert running, f"phase {phase}: traffic ended before the APB reset did"
        assert not error, f"phase {phase}: access set up after the APB reset ended with PSLVERR"
        assert data in (current, value), \
            f"phase {phase}: INT_ENABLE {data:#x}, either {current:#x} or the abandoned {value:#x}"
        current = data
        got = await bench.read(TX_CFG)
        assert got == cfg_value(cfg.w, cfg.m), f"TX_CFG {got:#x} after an APB reset"
        await bench.cycles(bench.rng.randint(20, 200))
    assert bench.tx_line.frames, "no traffic while the APB was reset"
    await bench.drain()
    bench.check_round_trip()
    await bench.check_counters("after APB resets")


# -----------------------------------------------------------------------------
# Throughput and latency
# -----------------------------------------------------------------------------
def rx_timing(frames, inputs, latency):
    """Beats of receive frames that leave at other cycles than expected.

    A client beat leaves latency cycles after the input beat of the last
    group it holds bits of, or one cycle after the client beat before it
    where that is later (a TLAST beat after a full beat of the same group,
    and the beats held up behind it). inputs are the handshake edges of the
    frames' input beats, in order.
    """
    late = []
    position = 0
    previous = None
    for frame in frames:
        cfg = frame.config
        group_bits = cfg.group_client_bits
        edges = inputs[position:position + cfg.m]
        position += cfg.m
        for number, seen in enumerate(frame.seen):
            group = (min(group_bits * cfg.m, 640 * (number + 1)) - 1) // group_bits
            due = edges[group] + latency
            if previous is not None:
                due = max(due, previous + 1)
            if seen.shown != due:
                late.append((frame.label, number, seen.shown, due))
            previous = seen.shown
    return late


async def throughput_latency_run(dut, name, latency_modes, modes, frames_each):
    bench = await started(Bench(dut, limit=400_000 if LONG else 150_000))
    report = []

    # latency, each frame on an idle path
    tx_latency, rx_latency = {}, {}
    for cfg in latency_modes:
        cfg = model.PasConfig(w=cfg.w, m=4, bypass=cfg.bypass)
        plan = Plan(bench)
        plan.add(cfg)
        await plan.run()
        tx_frame = bench.tx_line.frames[-1]
        rx_frame = bench.rx_client.frames[-1]
        tx_latency[label(cfg)] = tx_frame.seen[0].shown - bench.tx_client.frame_starts[-1]
        inputs = bench.rx_line.accepted[-cfg.m:]
        latency = rx_frame.seen[0].shown - inputs[(min(cfg.group_client_bits * cfg.m, 640) - 1)
                                                  // cfg.group_client_bits]
        rx_latency[label(cfg)] = latency
        late = rx_timing([rx_frame], inputs, latency)
        assert not late, f"{label(cfg)}: receive beats (frame, beat, cycle, due) {late[:4]}"
    tx_values = set(tx_latency.values())
    rx_values = set(rx_latency.values())
    report.append(f"transmit latency {sorted(tx_values)} cycles, receive latency {sorted(rx_values)} cycles")
    bench.log.info(report[-1])
    assert len(tx_values) == 1, f"transmit latency differs between settings: {tx_latency}"
    assert len(rx_values) == 1, f"receive latency differs between settings: {rx_latency}"

    # throughput: back-to-back frames, every setting, TREADY held
    plan = Plan(bench)
    for cfg in modes:
        for _ in range(frames_each):
            # at least 60 input beats, so that the next setting is written in time
            m = max(60, -(-60 * 640 // (LANES * cfg.k)))
            plan.add(model.PasConfig(w=cfg.w, m=m, bypass=cfg.bypass))
    first_frame = len(bench.tx_line.frames)
    first_rx = len(bench.rx_client.frames)
    first_loop = len(bench.loop_packets)
    await plan.run()
    waits = [p.waited for _, _, p in plan.paths["tx"][1:]] + [p.waited for p in bench.loop_packets[first_loop + 1:]]
    assert not any(waits), f"testbench: settings written too late for back-to-back frames, waits {waits}"
    out = [s.cycle for f in bench.tx_line.frames[first_frame:] for s in f.seen]
    gaps = [(a, b) for a, b in zip(out, out[1:]) if b != a + 1]
    assert not gaps, f"transmit output bubbles between cycles {gaps[:5]} ({len(gaps)} in all)"
    starts = bench.rx_line.accepted[-len(out):]
    gaps = [(a, b) for a, b in zip(starts, starts[1:]) if b != a + 1]
    assert not gaps, f"receive input stalled between cycles {gaps[:5]} ({len(gaps)} in all)"
    report.append(f"{len(out)} groups in {out[-1] - out[0] + 1} cycles over {len(plan.paths['tx'])} frames")
    bench.log.info(report[-1])
    bench.record(name, "; ".join(report))
    late = rx_timing(bench.rx_client.frames[first_rx:], starts, rx_values.pop())
    assert not late, f"receive beats off the constant latency (frame, beat, cycle, due): {late[:4]}, " \
                     f"{len(late)} in all"


@cocotb.test()
async def throughput_latency(dut):
    # latency at a few settings and throughput at every one; the long run
    # measures latency at every setting and runs each three times
    some = [config(w=w) for w in (1, 2, 3, 31, 32, 45, 63, 64)] + [config(bypass=True)]
    await throughput_latency_run(dut, "throughput_latency", some, every_mode(), 1)


@cocotb.test()
async def throughput_latency_long(dut):
    await throughput_latency_run(dut, "throughput_latency_long", every_mode(), every_mode(), 3)
