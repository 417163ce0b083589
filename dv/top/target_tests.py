# =============================================================================
# target_tests.py : top-level tests of the requirement targets
# =============================================================================

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import asb_stim as stim
from asb_env import AsbEnv, record_result, sim_cycle, target_blocks, target_make
from asb_model import channel, line, transmit
from asb_model.params import (MAP_NAMES, SF_BLOCKS, SF_TICKS, SLOTS, block_time_cycles,
                              channels, weight)
from asb_regs import COUNTER_BASE, COUNTER_STRIDE, COUNTERS, REGS, int_bit, sync_value
from asb_scoreboard import check_beats, compare_channel, required_packets
from top_tests import (FAST_SYNC, assert_no_loss, bring_up, decode_tx_line, dump_packets, expect,
                       infer_rows, run_and_check)

SEED = int(os.environ.get("ASB_SEED", "1"))
LONG = bool(os.environ.get("ASB_LONG"))

# -----------------------------------------------------------------------------
# Run lengths
# -----------------------------------------------------------------------------
SCENARIO_BLOCKS  = 100 if LONG else target_blocks()
SIZING_BLOCKS    = target_blocks()
FAIR_BLOCK_TIMES = 40
FAIR_WINDOW      = 8
FAIR_STEPS       = 2             # snapshots per block time
FAIR_WARMUP      = 6

# -----------------------------------------------------------------------------
# Registers of the landing guarantee
# -----------------------------------------------------------------------------
LATE_REJECT    = 0x2C            # counter offset
EVT_LATE       = 4               # interrupt event
STATUS_REFUSED = 1 << 8
STATUS_MAP_OK  = 1 << 9

ISOLATION_MAPS  = [1, 2, 3]
NEIGHBOUR       = 1
ISOLATION_SYNC  = (4, 1, 1)      # a single missed marker is a loss of frame
VARIANTS        = ["clean", "lof", "twice_threshold", "rx_reset", "row_burst"]
RESET_CYCLES    = 300
WIDE_MAP        = 2              # 1x200G+2x100G
WIDE_NEIGHBOUR  = 0              # its 200G channel
WIDE_VARIANTS   = VARIANTS + ["beyond"]
BEYOND_MAPS     = [1, 3]
BEYOND_VARIANTS = ["clean", "beyond"]


def line_cycles(chmap, blocks):
    return stim.cycles_for(chmap, stim.superframes_needed(blocks))


def watchdog_ns(cycles):
    """Simulated-time bound of a test: twice its line plus settling, in ns."""
    return 2.5 * (2 * cycles + 60_000)


def counter_address(ch, offset):
    return COUNTER_BASE + COUNTER_STRIDE * ch + offset


async def read_counters(env, chs, offsets, take=True):
    if take:
        await env.regs.snapshot()
    out = {}
    for ch in chs:
        out[ch] = {}
        for name, offset in offsets.items():
            out[ch][name] = await env.regs.read(counter_address(ch, offset))
    return out


LANDING_COUNTERS = {
    "LATE_REJECT": LATE_REJECT,
    "ABANDON": COUNTERS["ABANDON"],
    "TAIL_REJECT": COUNTERS["TAIL_REJECT"],
    "DEC_FAIL": COUNTERS["DEC_FAIL"],
    "UNCORR": COUNTERS["UNCORR"],
    "FLIP_STALL": COUNTERS["FLIP_STALL"],
    "EGR_DROP": COUNTERS["EGR_DROP"],
}


# ---------------------------------------------------------------------------
# Stimulus
# ---------------------------------------------------------------------------
def own_cycles(s, ch):
    return np.nonzero(s.meta["ch"] == ch)[0]


def row_group_cycles(s, ch, superframe, group):
    """Line cycles of row group `group` of a channel's superframe, in stimulus order."""
    own = own_cycles(s, ch)
    live = own[(s.meta["sf"][own] == superframe)]
    first = 3 * group
    sel = live[(s.meta["sf_pos"][live] >= first) & (s.meta["sf_pos"][live] < first + 3)]
    # the stimulus is shifted by start_cycle and rotation, both zero here
    assert s.start_cycle == 0 and s.rotation == 0
    return sel


def saturate_row_groups(s, ch, seed, superframes):
    """Saturate whole row groups of a channel: every symbol of their three cycles.

    Each hit row group puts seven whole rows at LLR magnitude 15 with about
    half of the bits wrong, so every column codeword of the next group gets
    about 3.5 errors and about half of them decode. That is the heaviest flip
    load one burst can make. One row group is hit in every second block of
    each listed superframe, away from the marker cycle.
    """
    hit = []
    for k, sf in enumerate(superframes):
        for blk in (1, 3, 5):
            group = (blk * 510 + 200 + 37 * k) // 7
            cycles = row_group_cycles(s, ch, sf, group)
            assert len(cycles) == 3, f"row group {group} of superframe {sf} not in the line"
            rng = np.random.default_rng(seed + len(hit))
            signs = rng.integers(0, 2, (3, 160, 4))
            s.samples[cycles] = np.where(signs > 0, 127, -128).astype(np.int8)
            hit.append((sf, group))
    return hit


def neighbour_line(base, variant, neighbour, seed):
    """The base line with the neighbour's cycles replaced for one variant."""
    s = stim.LineStimulus(base.chmap, base.samples.copy(), base.clean, base.meta, base.tx)
    own = own_cycles(base, neighbour)
    note = ""
    if variant == "lof":
        lost = own[SF_TICKS // 2:]
        rng = np.random.default_rng(seed + 1)
        s.samples[lost] = rng.integers(-128, 128, s.samples[lost].shape).astype(np.int8)
        note = f"noise from own cycle {SF_TICKS // 2}"
    elif variant == "twice_threshold":
        s.samples[own] = channel.awgn(base.clean[own], stim.SIGMA_TWICE_THRESHOLD, seed + 2)
        marks = own[base.meta["sf_pos"][own] == 0]
        s.samples = channel.keep_clean(s.samples, base.clean, marks, channel.marker_symbols())
        note = f"sigma {stim.SIGMA_TWICE_THRESHOLD}"
    elif variant == "row_burst":
        n_sf = int(base.meta["sf"][own].max())
        hit = saturate_row_groups(s, neighbour, seed + 3, range(1, n_sf))
        note = f"{len(hit)} saturated row groups"
    elif variant == "beyond":
        s.samples[own] = channel.awgn(base.clean[own], stim.SIGMA_SATURATE, seed + 4)
        marks = own[base.meta["sf_pos"][own] == 0]
        s.samples = channel.keep_clean(s.samples, base.clean, marks, channel.marker_symbols())
        note = f"sigma {stim.SIGMA_SATURATE}"
    s.packed = line.pack_cycles(s.samples)
    return s, note


# ---------------------------------------------------------------------------
# Checks
# ---------------------------------------------------------------------------
def beat_record(env, ch, start, packets):
    """(cycle from the first input cycle, data, TLAST, TUSER) of the channel's
    beats in its first `packets` packets."""
    out = []
    for pkt in env.sink.packets[ch][:packets]:
        out += [(b.cycle - start, b.data, b.last, b.user) for b in pkt.beats]
    return out


def first_difference(a, b):
    n = min(len(a), len(b))
    for k in range(n):
        if a[k] != b[k]:
            fields = [name for name, x, y in zip(("cycle", "data", "TLAST", "TUSER"), a[k], b[k])
                      if x != y]
            return k, fields
    return (n, ["beat count"]) if len(a) != len(b) else None


def exact_or_flagged(ch, received, expected):
    """Packets in order: equal to the model's, or delivered with TUSER set."""
    exact = flagged = 0
    errors = []
    if len(received) > len(expected):
        received = received[:len(expected)]
    for k, (pkt, exp) in enumerate(zip(received, expected)):
        if pkt.errors:
            errors.append(f"channel {ch} packet {k}: {pkt.errors[0]}")
        if any(b.user != pkt.tuser for b in pkt.beats):
            errors.append(f"channel {ch} packet {k}: TUSER not on every beat")
        if pkt.data == exp.data and pkt.tuser == exp.tuser:
            exact += 1
        elif pkt.tuser:
            flagged += 1
        else:
            diff = int.from_bytes(pkt.data, "little") ^ int.from_bytes(exp.data[:len(pkt.data)],
                                                                         "little")
            errors.append(f"channel {ch} packet {k} (block {exp.index}, cycles "
                          f"{pkt.first_cycle}-{pkt.last_cycle}): delivered without TUSER, "
                          f"{bin(diff).count('1')} bits differ from the model "
                          f"(model TUSER {int(exp.tuser)})")
    return exact, flagged, errors


async def interrupt_events(env, chs, events):
    status = await env.regs.read("INT_STATUS")
    return status, [f"ch{ch} event {e}" for ch in chs for e in events
                    if status & (1 << (8 * ch + e))]


# ---------------------------------------------------------------------------
# 1 Isolation
# ---------------------------------------------------------------------------
async def pulse_rx_reset(env, ch, after_valid):
    """Receive soft reset of one channel after `after_valid` valid input cycles."""
    while len(env.rx.sent) < after_valid:
        await ClockCycles(env.dut.i_clk, 16)
    start = sim_cycle()
    await env.regs.write("RX_RST", 1 << ch)
    await ClockCycles(env.dut.i_clk, RESET_CYCLES)
    await env.regs.write("RX_RST", 0)
    return start


ISOLATION_CYCLES = max(line_cycles(m, SCENARIO_BLOCKS) for m in ISOLATION_MAPS)


async def isolation_variant(env, s, chmap, neighbour, variant, note, reference, name):
    """One variant: the run checked against the model, the beats of the other
    channels, and a note that the neighbour's condition took hold."""
    blocks = SCENARIO_BLOCKS
    sync = ISOLATION_SYNC
    others = [ch for ch in channels(chmap) if ch != neighbour]
    check = channels(chmap) if variant == "clean" else others
    resetter = None
    if variant == "rx_reset":
        half = len(s.packed) // 2
        resetter = cocotb.start_soon(pulse_rx_reset(env, neighbour, half))
        note = f"{RESET_CYCLES} cycles from valid input cycle {half}"
    _, _, start = await run_and_check(env, s, chmap, blocks, sync=sync, check=check,
                                      results=reference, name=f"{name}_{variant}")
    if resetter is not None:
        await resetter
    await assert_no_loss(env, others)
    beats = {ch: beat_record(env, ch, start, blocks) for ch in others}

    # the neighbour condition took hold
    status = await env.regs.read("INT_STATUS")
    lof = bool(status & int_bit(neighbour, "LOF"))
    assert variant == "rx_reset" or lof == (variant == "lof"), (
        f"{variant}: INT_STATUS {status:#x}, neighbour loss of frame {int(lof)}")
    stalls = await read_counters(env, [neighbour], {"FLIP_STALL": COUNTERS["FLIP_STALL"],
                                                     "UNCORR": COUNTERS["UNCORR"]})
    if variant == "row_burst":
        assert stalls[neighbour]["FLIP_STALL"] > 0, (
            "row bursts did not fill the neighbour's flip-path share (FLIP_STALL 0)")
    if variant == "beyond":
        assert stalls[neighbour]["UNCORR"] > 0, "no uncorrectable block on the neighbour"
    note = (f"{note}, neighbour FLIP_STALL {stalls[neighbour]['FLIP_STALL']} "
            f"UNCORR {stalls[neighbour]['UNCORR']}").lstrip(", ")
    return beats, note


async def isolation_flow(dut, chmap, neighbour, variants, name):
    """Runs the variants of one neighbour from a core reset each and compares
    every other channel's beats with those of the clean run."""
    blocks = SCENARIO_BLOCKS
    sync = ISOLATION_SYNC
    others = [ch for ch in channels(chmap) if ch != neighbour]
    base = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 1200 + chmap,
                           sigma=stim.SIGMA_FULL_BUDGET, clean_markers=True)
    env = None
    reference = None
    runs = {}
    notes = {}
    failed = {}
    for variant in variants:
        s, note = neighbour_line(base, variant, neighbour, SEED + 1210 + chmap)
        if env is None:
            env = await bring_up(dut, chmap, sync=sync)
        else:
            env.rx.clear()
            await env.reset()
            await env.configure(chmap, sync=sync_value(*sync))
        env.sink.clear_packets()

        # the others' cycles are the same in every variant, so one model run serves
        if reference is None:
            reference, _ = expect(env, s, chmap, sync=sync, max_packets=blocks + 6)
        try:
            runs[variant], notes[variant] = await isolation_variant(
                env, s, chmap, neighbour, variant, note, reference, name)
        except (AssertionError, TimeoutError) as err:
            failed[variant] = str(err)
            env.log.error("%s %s: %s", name, variant, err)
            continue

        # each variant is logged as it ends, so that a stopped run still tells
        if variant != "clean" and "clean" in runs:
            same = [ch for ch in others
                    if first_difference(runs["clean"][ch], runs[variant][ch]) is None]
            env.log.info("%s %s: channels %s identical to the clean run, %s differ (%s)", name,
                         variant, same, [ch for ch in others if ch not in same],
                         notes[variant])

    assert "clean" in runs, f"clean run: {failed.get('clean')}"
    diffs = [f"{variant}: {text}" for variant, text in failed.items()]
    for variant in [v for v in variants[1:] if v in runs]:
        for ch in others:
            d = first_difference(runs["clean"][ch], runs[variant][ch])
            if d is not None:
                k, fields = d
                a = runs["clean"][ch][k] if k < len(runs["clean"][ch]) else None
                b = runs[variant][ch][k] if k < len(runs[variant][ch]) else None
                diffs.append(f"{variant}: channel {ch} beat {k} differs in {fields} "
                             f"(clean cycle {a and a[0]}, {variant} cycle {b and b[0]})")
    if diffs:
        record_result(f"{name}[{MAP_NAMES[chmap]}] failed", "; ".join(diffs[:6]))
    assert not diffs, "; ".join(diffs[:6])
    beats = sum(len(runs["clean"][ch]) for ch in others)
    record_result(f"{name}[{MAP_NAMES[chmap]}]",
                  f"{blocks} blocks and {beats} beats of channels {others} at sigma "
                  f"{stim.SIGMA_FULL_BUDGET} identical in data, TLAST, TUSER and cycle to the "
                  f"clean run for neighbour {neighbour} " +
                  "; ".join(f"{v} ({notes[v]})" for v in variants[1:]) +
                  f" ({target_make()})")


@cocotb.test(timeout_time=watchdog_ns(len(VARIANTS) * ISOLATION_CYCLES), timeout_unit="ns")
@cocotb.parametrize(chmap=ISOLATION_MAPS)
async def isolation(dut, chmap):
    """Neighbour clean, in loss of frame, at twice threshold BER, in receive soft
    reset and hit by saturated row groups; every other channel at the
    full-budget BER delivers the same beats in the same cycles."""
    await isolation_flow(dut, chmap, NEIGHBOUR, VARIANTS, "isolation")


@cocotb.test(timeout_time=watchdog_ns(len(WIDE_VARIANTS) * line_cycles(WIDE_MAP, SCENARIO_BLOCKS)),
             timeout_unit="ns")
@cocotb.parametrize(chmap=[WIDE_MAP])
async def isolation_200g(dut, chmap):
    """The same variants with the 200G channel of 1x200G+2x100G as the
    neighbour, and that channel far beyond threshold; both 100G channels
    deliver the same beats in the same cycles."""
    await isolation_flow(dut, chmap, WIDE_NEIGHBOUR, WIDE_VARIANTS, "isolation_200g")


@cocotb.test(timeout_time=watchdog_ns(len(BEYOND_VARIANTS) * ISOLATION_CYCLES),
             timeout_unit="ns")
@cocotb.parametrize(chmap=BEYOND_MAPS)
async def isolation_beyond(dut, chmap):
    """Neighbour far beyond threshold (sigma 24, markers clean); every other
    channel delivers the same beats in the same cycles as with it clean."""
    await isolation_flow(dut, chmap, NEIGHBOUR, BEYOND_VARIANTS, "isolation_beyond")


# ---------------------------------------------------------------------------
# Client driver
# ---------------------------------------------------------------------------
class TxClients:
    """Client beats of every channel on i_tx_*, one transfer per cycle.

    In every cycle the first channel of `order` whose client is active, holds
    a whole beat and shows space on o_tx_space is driven. A transfer is taken
    where TVALID and TREADY meet, TREADY being read once the new TDEST has
    settled. A channel in `forced` is driven without space, as a client that
    ignores the sideband would.
    """

    def __init__(self, dut, streams, order):
        self.dut = dut
        self.streams = streams
        self.order = list(order)
        self.position = {ch: 0 for ch in streams}
        self.active = {ch: True for ch in streams}
        self.beats = {ch: 0 for ch in streams}
        self.accepted = {ch: [] for ch in streams}
        self.forced = set()
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()
        self.dut.i_tx_tvalid.value = 0

    def _choose(self):
        space = int(self.dut.o_tx_space.value)
        for ch in self.order:
            room = (space >> (4 * ch)) & 0xF
            left = len(self.streams[ch]) - self.position[ch]
            if self.active[ch] and (room or ch in self.forced) and left >= 160:
                return ch
        return None

    async def _run(self):
        d = self.dut
        d.i_tx_tkeep.value = (1 << 160) - 1
        d.i_tx_tlast.value = 0
        while True:
            await FallingEdge(d.i_clk)
            ch = self._choose() if d.i_rst_n.value else None
            if ch is None:
                d.i_tx_tvalid.value = 0
                continue
            start = self.position[ch]
            d.i_tx_tvalid.value = 1
            d.i_tx_tdest.value = ch
            d.i_tx_tdata.value = int.from_bytes(self.streams[ch][start:start + 160], "little")
            await ReadOnly()
            if d.o_tx_tready.value:
                self.accepted[ch].append(sim_cycle())
                self.position[ch] += 160
                self.beats[ch] += 1


class Loopback:
    """Feeds every accepted transmit cycle back to the receive input.

    The loop adds no noise, so that any flag on the receive side comes from
    the transmit line itself.
    """

    def __init__(self, env):
        self.env = env
        self.sent = 0
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        env = self.env
        while True:
            await ClockCycles(env.dut.i_clk, 1)
            while self.sent < len(env.tx_mon.values):
                env.rx.load([env.tx_mon.values[self.sent]])
                self.sent += 1


def channel_line(samples, chmap, ch, superframes):
    """Whole superframes of one channel on a recorded transmit line.

    Returns (first marker cycle, stride, channel cycles as bits, symbols).
    """
    first, stride, cycles = decode_tx_line(samples, chmap, ch)
    n_sf = min(superframes, cycles.shape[0] // SF_TICKS)
    assert n_sf >= 1, f"channel {ch}: no whole superframe on o_tx_sym"
    symbols = samples[first::stride][:n_sf * SF_TICKS]
    return first, stride, cycles[:n_sf * SF_TICKS], symbols


def check_channel_line(samples, chmap, ch, stream, superframes):
    """Every whole superframe of a channel equals the model's with the rows that
    carry no client byte taken as underruns. Returns (symbols, zero rows per
    superframe, client bytes carried)."""
    first, stride, cycles, symbols = channel_line(samples, chmap, ch, superframes)
    n_sf = cycles.shape[0] // SF_TICKS
    underrun, errors, carried = infer_rows(cycles, stream, 0)
    assert not errors, f"channel {ch}: rows neither client bytes in order nor zero: {errors[:5]}"
    ctx = transmit.ChannelTx(chmap, ch)
    ctx.push(stream)
    for s in range(n_sf):
        _, expected = ctx.build_superframe(underrun=underrun[s])
        got = symbols[s * SF_TICKS:(s + 1) * SF_TICKS]
        bad = np.nonzero(np.any(line.map_bits(expected) != got, axis=(1, 2)))[0]
        assert bad.size == 0, (f"channel {ch} superframe {s}: {bad.size} cycles differ from "
                               f"the model, first at sf_pos {bad[0]}")
    return symbols, underrun.sum(axis=1), carried


# ---------------------------------------------------------------------------
# Isolation from a neighbour's transmit soft reset
# ---------------------------------------------------------------------------
TX_MAPS         = [1, 2, 3]
TX_NEIGHBOUR    = {1: 1, 2: 0, 3: 1}
TX_VARIANTS     = ["clean", "tx_reset"]
# both clocks start low at time 0 and meet again every 146 core and 50 APB cycles
COMMON_PERIOD_PS = 365_000
PHASE_PS         = 100


def tx_isolation_cycles(chmap, blocks):
    """Transmit cycles of a run: the blocks of the slowest channel and one
    superframe of it ahead of them."""
    return stim.cycles_for(chmap, -(-blocks // SF_BLOCKS) + 1)


async def phase_aligned_reset(env):
    """Core and APB reset from the same phase of both clocks.

    Register writes reach the core after a clock crossing, so a run started
    at another phase of the APB clock applies its configuration in other core
    cycles. Returns the core cycle of the start.
    """
    now = int(get_sim_time("ps"))
    await Timer((PHASE_PS - now) % COMMON_PERIOD_PS or COMMON_PERIOD_PS, "ps")
    begin = sim_cycle()
    env.tx_mon.values.clear()
    env.tx_mon.cycles.clear()
    await env.reset()
    return begin


async def tx_isolation_run(env, chmap, neighbour, streams, cycles, reset):
    """One run of the transmit line from a core reset, the neighbour's transmit
    path put in soft reset at mid-run when `reset` is set."""
    env.tx_mon.enabled = True
    begin = await phase_aligned_reset(env)
    await env.configure(chmap, sync=sync_value(*FAST_SYNC))
    order = [ch for ch in channels(chmap) if ch != neighbour] + [neighbour]
    clients = TxClients(env.dut, streams, order)
    started = sim_cycle() - begin

    reset_at = cycles // 2
    held = None
    await ClockCycles(env.dut.i_clk, max(1, begin + reset_at - sim_cycle()))
    if reset:
        clients.forced.add(neighbour)
        set_cycle = sim_cycle() - begin
        await env.regs.write("TX_RST", 1 << neighbour)
        await ClockCycles(env.dut.i_clk, RESET_CYCLES)
        await env.regs.write("TX_RST", 0)
        clients.forced.discard(neighbour)
        held = (set_cycle, sim_cycle() - begin)
    await env.run_until(lambda: len(env.tx_mon.values) >= cycles, 2 * cycles, what="tx line")
    counters = await read_counters(env, channels(chmap), {
        "TX_UNDERRUN": COUNTERS["TX_UNDERRUN"], "TX_DISCARD": COUNTERS["TX_DISCARD"]})
    clients.stop()
    env.tx_mon.enabled = False
    origin = env.tx_mon.cycles[0]
    return {
        "values": list(env.tx_mon.values[:cycles]),
        "cycles": [c - origin for c in env.tx_mon.cycles[:cycles]],
        "origin": origin - begin,
        "samples": env.tx_mon.samples()[:cycles],
        "accepted": {ch: [c - begin for c in clients.accepted[ch] if c < origin + cycles]
                     for ch in channels(chmap)},
        "sent": dict(clients.position),
        "counters": counters,
        "started": started,
        "held": held,
    }


@cocotb.test(timeout_time=watchdog_ns(2 * tx_isolation_cycles(3, SCENARIO_BLOCKS)),
             timeout_unit="ns")
@cocotb.parametrize(chmap=TX_MAPS)
async def isolation_tx_reset(dut, chmap):
    """Transmit soft reset of one channel under client traffic on every channel
    (the 200G channel in 1x200G+2x100G): every other channel's cycles on
    o_tx_sym and its client transfers are identical, cycle by cycle, to a run
    without the reset, and its line equals the model's."""
    blocks = SCENARIO_BLOCKS
    neighbour = TX_NEIGHBOUR[chmap]
    others = [ch for ch in channels(chmap) if ch != neighbour]
    cycles = tx_isolation_cycles(chmap, blocks)
    nbytes = (-(-blocks // SF_BLOCKS) + 3) * transmit.SF_CLIENT_BYTES
    rng = np.random.default_rng(SEED + 1700 + chmap)
    streams = {ch: transmit.random_client(rng, nbytes) for ch in channels(chmap)}
    env = AsbEnv(dut, SEED, tx_monitor=True)
    runs = {}
    for variant in TX_VARIANTS:
        runs[variant] = await tx_isolation_run(env, chmap, neighbour, streams, cycles,
                                               variant == "tx_reset")
    clean = runs["clean"]
    hit = runs["tx_reset"]

    problems = []
    for name in ("started", "origin"):
        if clean[name] != hit[name]:
            problems.append(f"runs start apart: {name} {clean[name]} and {hit[name]} cycles")
    for variant, run in runs.items():
        if len(run["values"]) < cycles or run["cycles"] != list(range(cycles)):
            problems.append(f"{variant}: {len(run['values'])} transmit cycles recorded, not "
                            f"one in every cycle from the reset")
    assert not problems, "; ".join(problems)

    # the others' cycles, by the calendar phase of their first marker
    owner = np.full(cycles, -1)
    compared = {}
    for ch in others:
        first, stride, _ = decode_tx_line(clean["samples"], chmap, ch)
        owner[first % stride::stride] = ch
        compared[ch] = (first, stride)
    mine = owner < 0
    differs = np.array([a != b for a, b in zip(clean["values"], hit["values"])])
    for ch in others:
        first, stride = compared[ch]
        own = np.nonzero(owner == ch)[0]
        bad = own[differs[own]]
        if bad.size:
            problems.append(f"channel {ch}: {bad.size} of its {own.size} cycles differ from the "
                            f"clean run, the first at transmit cycle {bad[0]}")
        ticks = int(np.count_nonzero(own >= first))
        if ticks < blocks * SF_TICKS / SF_BLOCKS:
            problems.append(f"channel {ch}: {ticks} cycles from its first marker, under "
                            f"{blocks} blocks")
        if clean["accepted"][ch] != hit["accepted"][ch]:
            k = next((i for i, (x, y) in enumerate(zip(clean["accepted"][ch],
                                                        hit["accepted"][ch])) if x != y),
                     min(len(clean["accepted"][ch]), len(hit["accepted"][ch])))
            problems.append(f"channel {ch}: client beat {k} taken in another cycle")
        for variant, run in runs.items():
            stream = streams[ch][:run["sent"][ch]]
            try:
                check_channel_line(run["samples"], chmap, ch, stream, cycles // SF_TICKS)
            except AssertionError as err:
                problems.append(f"{variant}: {err}")
            if run["counters"][ch]["TX_DISCARD"]:
                problems.append(f"{variant}: channel {ch} TX_DISCARD "
                                f"{run['counters'][ch]['TX_DISCARD']}")
        if clean["counters"][ch]["TX_UNDERRUN"] != hit["counters"][ch]["TX_UNDERRUN"]:
            problems.append(f"channel {ch}: TX_UNDERRUN {clean['counters'][ch]['TX_UNDERRUN']} "
                            f"clean and {hit['counters'][ch]['TX_UNDERRUN']} with the reset")

    # the reset took hold under traffic
    first_n, stride_n, _ = decode_tx_line(clean["samples"], chmap, neighbour)
    set_cycle, release = hit["held"]
    changed = np.nonzero(mine & differs)[0]
    if first_n >= set_cycle - clean["origin"]:
        problems.append(f"neighbour's first marker at transmit cycle {first_n}, after its reset")
    if not changed.size:
        problems.append("the neighbour's line is the same with its transmit path reset")
    discarded = hit["counters"][neighbour]["TX_DISCARD"]
    beats = sum(len(hit["accepted"][ch]) for ch in others)
    record_result(f"isolation_tx_reset[{MAP_NAMES[chmap]}]",
                  f"channel {neighbour} in transmit soft reset from cycle {set_cycle} to "
                  f"{release} of {cycles}, {changed.size} of its cycles changed from cycle "
                  f"{changed[0] if changed.size else '-'}, {discarded} beats discarded; "
                  f"channels {others}: {int(np.count_nonzero(~mine))} transmit cycles and "
                  f"{beats} client beats identical to the clean run "
                  f"({target_make()})")
    assert not problems, "; ".join(problems[:8])


# ---------------------------------------------------------------------------
# 2 Fairness
# ---------------------------------------------------------------------------
def fairness_cycles(chmap):
    slowest = max(block_time_cycles(chmap, ch) for ch in channels(chmap))
    return int((FAIR_WARMUP + FAIR_BLOCK_TIMES + FAIR_WINDOW) * slowest)


def window_deviation(chmap, snaps, taken, span):
    """Worst deviation of a channel's share of SLOT_USED from its weight share
    over the windows of span snapshot steps."""
    worst = 0.0
    worst_text = ""
    for w in range(len(snaps) - span):
        used = {ch: (snaps[w + span][ch]["SLOT_USED"] - snaps[w][ch]["SLOT_USED"]) & 0xFFFFFFFF
                for ch in channels(chmap)}
        total = sum(used.values())
        assert total > 0, f"window {w}: no pool cycle used"
        for ch in channels(chmap):
            target = weight(chmap, ch) / SLOTS
            deviation = abs(used[ch] / total - target) / target
            if deviation >= worst:
                worst = deviation
                worst_text = (f"window {w} (cycles {taken[w]}-{taken[w + span]}), ch{ch} "
                              f"{used[ch]} of {total} slots, share {used[ch] / total:.4f} "
                              f"against {target:.2f}")
    return worst, worst_text


@cocotb.test(timeout_time=watchdog_ns(fairness_cycles(3)), timeout_unit="ns")
@cocotb.parametrize(chmap=[1, 2, 3])
async def fairness(dut, chmap):
    """All channels saturated: SLOT_USED shares of every window of eight block
    times, sliding by half a block time over 40 block times, within 3% of the
    weight shares."""
    env = await bring_up(dut, chmap)
    slowest = max(block_time_cycles(chmap, ch) for ch in channels(chmap))
    superframes = int(np.ceil(fairness_cycles(chmap) / slowest / 7)) + 1
    s = stim.build_line(chmap, superframes, SEED + 1300 + chmap, sigma=stim.SIGMA_SATURATE,
                        clean_markers=True)
    env.rx.load(s.packed)

    # six block times make all five window groups decodable
    await ClockCycles(dut.i_clk, int(FAIR_WARMUP * slowest))
    status = await env.regs.read("STATUS")
    for ch in channels(chmap):
        assert (status >> ch) & 1, f"channel {ch} not locked, STATUS {status:#x}"

    # snapshots at fixed cycles, windows of eight block times
    step = slowest / FAIR_STEPS
    span = FAIR_WINDOW * FAIR_STEPS
    count = FAIR_BLOCK_TIMES * FAIR_STEPS + 1
    t0 = sim_cycle()
    snaps = []
    taken = []
    for i in range(count):
        due = t0 + int(round(i * step))
        assert sim_cycle() <= due, f"snapshot {i} late: cycle {sim_cycle()} for {due}"
        await ClockCycles(dut.i_clk, max(1, due - sim_cycle()))
        taken.append(sim_cycle())
        snaps.append(await env.regs.counters(channels(chmap), ["SLOT_USED"]))
    assert env.rx.pending() > 0, "line ended before the last snapshot"

    worst, worst_text = window_deviation(chmap, snaps, taken, span)
    # the same over eight block times of the fastest channel, reported only
    fastest = min(block_time_cycles(chmap, ch) for ch in channels(chmap))
    span_fast = max(1, int(round(FAIR_WINDOW * fastest / step)))
    worst_fast, fast_text = window_deviation(chmap, snaps, taken, span_fast)
    losses = await env.regs.counters(channels(chmap), ["ABANDON", "SLOT_LENT",
                                                        "SLOT_BORROWED"], take=False)
    record_result(f"fairness[{MAP_NAMES[chmap]}]",
                  f"{count - span} windows of 8 block times ({span * step:.0f} cycles) sliding "
                  f"by half a block time over {FAIR_BLOCK_TIMES} block times, worst deviation "
                  f"{100 * worst:.2f}% of the weight share at {worst_text} ({target_make()}); "
                  f"counters at the end {losses}")
    record_result(f"fairness[{MAP_NAMES[chmap]}] fastest channel",
                  f"{count - span_fast} windows of 8 block times of the fastest channel "
                  f"({span_fast * step:.0f} cycles), worst deviation {100 * worst_fast:.2f}% of "
                  f"the weight share at {fast_text} ({target_make()})")
    assert worst <= 0.03, f"share deviation {100 * worst:.2f}% above 3% ({worst_text})"


# ---------------------------------------------------------------------------
# 3 Landing guarantee
# ---------------------------------------------------------------------------
LANDING_MAPS = [0, 3]
LANDING_TARGET = {0: 0, 3: 1}


@cocotb.test(timeout_time=watchdog_ns(2 * line_cycles(3, SCENARIO_BLOCKS)), timeout_unit="ns")
@cocotb.parametrize(chmap=LANDING_MAPS)
async def landing(dut, chmap):
    """One channel far beyond threshold, then one hit by saturated row groups:
    every delivered block is bit-exact with the model or flagged, the other
    channels are bit-exact, and LATE_REJECT is read."""
    blocks = SCENARIO_BLOCKS
    target = LANDING_TARGET[chmap]
    others = [ch for ch in channels(chmap) if ch != target]
    env = None
    figures = []
    for variant in ("beyond", "row_burst"):
        sigmas = {ch: stim.SIGMA_FULL_BUDGET for ch in channels(chmap)}
        if variant == "beyond":
            sigmas[target] = stim.SIGMA_SATURATE
        s = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 1400 + chmap,
                            sigma_per_channel=sigmas, clean_markers=True)
        if variant == "row_burst":
            n_sf = int(s.meta["sf"][own_cycles(s, target)].max())
            saturate_row_groups(s, target, SEED + 1410, range(1, n_sf))
            s.packed = line.pack_cycles(s.samples)
        if env is None:
            env = await bring_up(dut, chmap)
        else:
            env.rx.clear()
            await env.reset()
            await env.configure(chmap, sync=sync_value(*FAST_SYNC))
        env.sink.clear_packets()
        results, _ = expect(env, s, chmap, max_packets=blocks + 6)
        need = {ch: required_packets(results[ch].packets, blocks) for ch in channels(chmap)}
        for ch in channels(chmap):
            assert len(need[ch]) >= blocks, f"the model delivers {len(need[ch])} blocks on {ch}"
        env.rx.load(s.packed)
        await env.run_until(lambda: all(env.sink.packet_count(ch) >= len(need[ch])
                                        for ch in channels(chmap)),
                            len(s.packed) * 2 + 4000, what=f"landing_{variant}")

        errors = check_beats(env.sink.beats, channels(chmap)) + env.sink.protocol_errors
        exact, flagged, bad = exact_or_flagged(target, env.sink.packets[target],
                                               results[target].packets)
        errors += bad
        for ch in others:
            score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
            if score.errors:
                dump_packets(f"landing_{variant}", ch, env.sink.packets[ch], results[ch].packets)
            errors += [f"channel {ch}: {e}" for e in score.errors]
        if bad:
            dump_packets(f"landing_{variant}", target, env.sink.packets[target],
                         results[target].packets)

        counters = await read_counters(env, channels(chmap), LANDING_COUNTERS)
        status, stale = await interrupt_events(env, channels(chmap), [7])
        _, lost = await interrupt_events(env, others, [3, EVT_LATE])
        errors += [f"stale operation discarded: {e}" for e in stale]
        errors += [f"program abandoned or record rejected on a clean channel: {e}" for e in lost]
        figure = (f"{variant}: channel {target} {exact} blocks exact and {flagged} flagged of "
                  f"{exact + flagged}, LATE_REJECT " +
                  ", ".join(f"ch{ch} {counters[ch]['LATE_REJECT']}" for ch in channels(chmap)) +
                  f", channel {target} ABANDON {counters[target]['ABANDON']} TAIL_REJECT "
                  f"{counters[target]['TAIL_REJECT']} DEC_FAIL {counters[target]['DEC_FAIL']} "
                  f"FLIP_STALL {counters[target]['FLIP_STALL']} UNCORR "
                  f"{counters[target]['UNCORR']}, INT_STATUS {status:#x}")
        figures.append(figure)
        env.log.info("landing %s", figure)
        assert not errors, f"{variant}: " + "; ".join(errors[:6])
        assert exact + flagged >= blocks
    record_result(f"landing[{MAP_NAMES[chmap]}]", f"{blocks} blocks per channel; "
                  + "; ".join(figures) + f" ({target_make()})")


# ---------------------------------------------------------------------------
# 4 Sizing program of 1x400G
# ---------------------------------------------------------------------------
class ProgramMonitor:
    """Issue cycles of channel 0 between its block events, from the scheduler's
    issue register and the block event strobe."""

    def __init__(self, dut):
        self.dut = dut
        self.event = None
        self.last_issue = None
        self.issues = 0
        self.blocks = []                  # (event cycle, cycles to the last issue, issues)
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        self._task.cancel()

    async def _run(self):
        d = self.dut
        edge = RisingEdge(d.i_clk)
        ro = ReadOnly()
        cycle = 0
        while True:
            await edge
            await ro
            cycle += 1
            if not d.i_rst_n.value:
                self.event = None
                continue
            if int(d.iss_valid.value) and ((int(d.iss.value) >> 15) & 3) == 0:
                self.issues += 1
                self.last_issue = cycle
            if int(d.cs_evt.value) & 1:
                if self.event is not None:
                    length = 0 if self.last_issue is None else self.last_issue - self.event
                    self.blocks.append((self.event, length, self.issues))
                self.event = cycle
                self.last_issue = None
                self.issues = 0


@cocotb.test(timeout_time=watchdog_ns(line_cycles(0, SIZING_BLOCKS)), timeout_unit="ns")
async def sizing_1x400g(dut):
    """1x400G at the full-budget BER: worst program length per block time, to
    the last landing of its operations, with no late rejection and no abandoned
    program."""
    blocks = SIZING_BLOCKS
    env = await bring_up(dut, 0)
    # the landing times come from the invariant checkers
    assert env.invariants is not None, "sizing_1x400g needs the invariant checkers (ASB_INV=1)"
    monitor = ProgramMonitor(dut)
    s = stim.build_line(0, stim.superframes_needed(blocks), SEED + 1500,
                        sigma=stim.SIGMA_FULL_BUDGET, clean_markers=True)
    results, _ = expect(env, s, 0, max_packets=blocks + 6)
    await run_and_check(env, s, 0, blocks, results=results, name="sizing")
    monitor.stop()
    counters = await read_counters(env, [0], {"LATE_REJECT": LATE_REJECT,
                                              "ABANDON": COUNTERS["ABANDON"],
                                              "SLOT_USED": COUNTERS["SLOT_USED"]})
    # programs of the restart's first blocks decode fewer groups, so only full windows count
    full = monitor.blocks[6:]
    assert full, f"only {len(monitor.blocks)} block times seen"
    longest = max(full, key=lambda b: b[1])
    busiest = max(full, key=lambda b: b[2])
    spans = [b2[0] - b1[0] for b1, b2 in zip(full, full[1:])]
    # programs of arriving block 7 on, the same block times as full
    landed = [p for p in env.invariants.program_landings(0) if p[0] >= 7]
    assert landed, "no program of a full window has landed all its operations"
    worst = max(landed, key=lambda p: p[2])
    record_result("sizing_1x400g",
                  f"{len(landed)} block times with all window groups: worst program "
                  f"{worst[2]} cycles from the block event to the last landing of its "
                  f"operations (arriving block {worst[0]}), worst last issue {longest[1]} "
                  f"cycles, most issue cycles {busiest[2]}, block time "
                  f"{min(spans)} to {max(spans)} cycles, LATE_REJECT "
                  f"{counters[0]['LATE_REJECT']}, ABANDON {counters[0]['ABANDON']}, sigma "
                  f"{stim.SIGMA_FULL_BUDGET}, {blocks} blocks ({target_make()})")
    assert counters[0]["LATE_REJECT"] == 0, f"{counters[0]['LATE_REJECT']} late rejections"
    assert counters[0]["ABANDON"] == 0, f"{counters[0]['ABANDON']} programs abandoned"
    assert worst[2] < min(spans), "a program's operations landed in the next block time"


# ---------------------------------------------------------------------------
# 5 Map change
# ---------------------------------------------------------------------------
async def raw_write(dut, addr, data):
    """One APB write driven at the pins; returns PSLVERR.

    The register layer treats PSLVERR as a failure, and a MAP write may end
    either way here, so this access bypasses it. The layer must be idle.
    """
    clk = dut.i_pclk
    # the layer releases the bus one edge after its last access returns
    await ClockCycles(clk, 2)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = 1
    dut.i_paddr.value = addr
    dut.i_pwdata.value = data
    dut.i_pstrb.value = 0xF
    await RisingEdge(clk)
    dut.i_penable.value = 1
    while True:
        await FallingEdge(clk)
        if int(dut.o_pready.value):
            error = bool(int(dut.o_pslverr.value))
            break
    await RisingEdge(clk)
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    dut.i_paddr.value = 0
    dut.i_pwdata.value = 0
    dut.i_pstrb.value = 0
    return error


@cocotb.test(timeout_time=watchdog_ns(2 * line_cycles(3, 3)), timeout_unit="ns")
@cocotb.parametrize(chmap=[3])
async def map_change(dut, chmap):
    """MAP written at once after every channel enters soft reset under traffic:
    refused with PSLVERR and STATUS[8] or accepted, as STATUS[9] said just
    before; accepted once STATUS[9] reads 1; the new map then decodes bit-exact."""
    old_map, blocks = 1, 3
    env = await bring_up(dut, old_map)
    s = stim.build_line(old_map, stim.superframes_needed(blocks), SEED + 1600,
                        sigma=stim.SIGMA_MODERATE, clean_markers=True)
    env.rx.load(s.packed)
    await env.run_until(lambda: all(env.sink.packet_count(ch) >= 1 for ch in channels(old_map)),
                        len(s.packed), what="traffic before the map change")

    # a write with channels active is refused
    refused = await raw_write(dut, REGS["MAP"], chmap)
    status = await env.regs.read("STATUS")
    mapped = await env.regs.read("MAP")
    assert refused and status & STATUS_REFUSED and mapped & 3 == old_map, (
        f"MAP write with channels active: PSLVERR {int(refused)}, STATUS {status:#x}, "
        f"MAP {mapped:#x}")
    await env.regs.write("MAP_CLR", 1)

    # every channel in soft reset, MAP written at once
    await env.regs.write("TX_RST", 0xF)
    await env.regs.write("RX_RST", 0xF)
    reset_cycle = sim_cycle()
    before = await env.regs.read("STATUS")
    refused = await raw_write(dut, REGS["MAP"], chmap)
    write_cycle = sim_cycle()
    after = await env.regs.read("STATUS")
    mapped = await env.regs.read("MAP")
    ready = bool(before & STATUS_MAP_OK)
    first = (f"STATUS {before:#x} before, PSLVERR {int(refused)}, STATUS {after:#x} after, MAP "
             f"{mapped:#x}, write {write_cycle - reset_cycle} cycles after the reset write")
    if ready:
        assert not refused and not after & STATUS_REFUSED and mapped & 3 == chmap, (
            f"STATUS[9] set but the MAP write was not accepted: {first}")
    else:
        assert refused and after & STATUS_REFUSED and mapped & 3 == old_map, (
            f"STATUS[9] clear but the MAP write was not refused: {first}")
        await env.regs.write("MAP_CLR", 1)

        # poll STATUS[9], then the write is accepted
        polls = 0
        while not (await env.regs.read("STATUS")) & STATUS_MAP_OK:
            polls += 1
            assert polls < 200, "STATUS[9] still clear after 200 reads"
        refused = await raw_write(dut, REGS["MAP"], chmap)
        after = await env.regs.read("STATUS")
        mapped = await env.regs.read("MAP")
        assert not refused and not after & STATUS_REFUSED and mapped & 3 == chmap, (
            f"MAP write after STATUS[9] read 1: PSLVERR {int(refused)}, STATUS {after:#x}, "
            f"MAP {mapped:#x}")
        first += f", accepted after {polls} more reads of STATUS"

    # traffic in the new map
    env.rx.clear()
    await ClockCycles(dut.i_clk, 8)
    env.sink.clear_packets()
    await env.regs.write("RX_RST", 0)
    await env.regs.write("TX_RST", 0)
    s2 = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 1601,
                         sigma=stim.SIGMA_MODERATE, clean_markers=True)
    results, _ = expect(env, s2, chmap)
    need = {ch: required_packets(results[ch].packets, blocks) for ch in channels(chmap)}
    env.rx.load(s2.packed)
    await env.run_until(lambda: all(env.sink.packet_count(ch) >= len(need[ch])
                                    for ch in channels(chmap)),
                        len(s2.packed) * 2 + 4000, what="traffic after the map change")

    # UNCORR also counts the blocks cut by the resets, so only the packets are compared
    errors = check_beats(env.sink.beats, channels(chmap)) + env.sink.protocol_errors
    matched = 0
    for ch in channels(chmap):
        score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
        if score.errors:
            dump_packets("map_change", ch, env.sink.packets[ch], results[ch].packets)
        errors += [f"channel {ch}: {e}" for e in score.errors]
        matched += score.matched
    assert not errors, "; ".join(errors[:6])
    await assert_no_loss(env, channels(chmap))
    record_result(f"map_change[{MAP_NAMES[old_map]} to {MAP_NAMES[chmap]}]",
                  f"refused with channels active; all channels in reset: {first}; "
                  f"{matched} blocks bit-exact in the new map")
