# =============================================================================
# test_egress.py : unit tests of the client egress
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamSink

sys.path.insert(0, str(Path(__file__).resolve().parent))
from egress_model import (  # noqa: E402
    BLK_ROWS,
    PKT_BEATS,
    SF_BLOCKS,
    SLOT_OWNER,
    ChannelModel,
    Emitter,
    map_channels,
    packet_beats,
)

PERIOD_NS = 2.5
RESET_CYCLES = 5
QUIET_CYCLES = 16
NUM_CH = int(os.environ.get("ASB_NUM_CH", "4"))
ROW_MASK = (1 << 510) - 1


# -----------------------------------------------------------------------------
# Stream sink
# -----------------------------------------------------------------------------
class EgressBus(AxiStreamBus):
    _signals = {"tdata": "o_tdata"}
    _optional_signals = {
        "tvalid": "o_tvalid",
        "tready": "i_tready",
        "tkeep": "o_tkeep",
        "tlast": "o_tlast",
        "tdest": "o_tdest",
        "tuser": "o_tuser",
    }


class BeatSink(AxiStreamSink):
    """AxiStreamSink that keeps every accepted beat with its cycle, reading each
    1,280-bit bus value once per beat."""

    def __init__(self, *args, **kwargs):
        self.beats = []
        super().__init__(*args, **kwargs)

    async def _run(self):
        bus = self.bus
        edge = RisingEdge(self.clock)
        while True:
            pause_sample = bool(self.pause)
            await edge
            if bus.tready.value and bus.tvalid.value:
                self.beats.append((
                    int(bus.tdata.value),
                    int(bus.tkeep.value),
                    int(bus.tlast.value),
                    int(bus.tdest.value),
                    int(bus.tuser.value),
                    cycle_now(),
                ))
            bus.tready.value = 0 if (self.full() or pause_sample) else 1


def cycle_now():
    return round(get_sim_time("ps") / (PERIOD_NS * 1000))


def split_packets(beats, ch):
    """Beats of one channel grouped by TLAST, as (data, keep, last, user, cycle)."""
    packets = []
    cur = []
    for data, keep, last, dest, user, cyc in beats:
        if dest != ch:
            continue
        cur.append((data, keep, last, user, cyc))
        if last:
            packets.append(cur)
            cur = []
    return packets, cur


# -----------------------------------------------------------------------------
# Readout driver
# -----------------------------------------------------------------------------
class Harness:
    def __init__(self, dut, map_code, seed, start_pos=None, gap=0.0, deliver_p=1.0,
                 uncorr_p=0.3, tog_ands=5):
        self.dut = dut
        self.map = map_code
        self.rng = random.Random(seed)
        self.gap = gap
        self.deliver_p = deliver_p
        self.uncorr_p = uncorr_p
        self.tog_ands = tog_ands
        self.channels = [c for c in map_channels(map_code) if c < NUM_CH]
        start_pos = start_pos or {}
        self.emit = {c: Emitter(start_pos.get(c, 0)) for c in self.channels}
        self.models = {c: ChannelModel(c) for c in self.channels}
        self.blocks = {c: {} for c in self.channels}
        self.rx_rst = 0
        self.slot = 0
        self.force = {}          # cycle -> channel whose tick must occur
        self.cut = {c: [] for c in self.channels}
        self.skip = {c: set() for c in self.channels}   # rows never read out
        self.base = cycle_now()

    def block_info(self, ch, absblk):
        info = self.blocks[ch].get(absblk)
        if info is None:
            info = (self.rng.random() < self.deliver_p, self.rng.random() < self.uncorr_p)
            self.blocks[ch][absblk] = info
        return info

    def rand_tog(self):
        tog = ROW_MASK
        for _ in range(self.tog_ands):
            tog &= self.rng.getrandbits(510)
        return tog

    def idle(self):
        self.dut.i_rd_tick.value = 0
        self.dut.i_rd_valid.value = 0

    def drive_cycle(self, cycle):
        """Drive the readout sampled at edge 'cycle'."""
        dut = self.dut
        valid = self.rng.random() >= self.gap
        if cycle - self.base in self.force:
            valid = True
        if not valid:
            self.idle()
            return None
        ch = SLOT_OWNER[self.map][self.slot]
        self.slot = (self.slot + 1) % 4
        if ch not in self.channels:
            self.idle()
            return None
        rows = [r for r in self.emit[ch].next() if r not in self.skip[ch]]
        in_reset = bool((self.rx_rst >> ch) & 1)
        blk = 0
        deliver = uncorr = False
        tick_rows = []
        if rows:
            absblk = rows[0] // BLK_ROWS
            blk = absblk % SF_BLOCKS
            deliver, uncorr = self.block_info(ch, absblk)
            for r in rows:
                tick_rows.append((r % BLK_ROWS, self.rng.getrandbits(510), self.rand_tog()))
        valid_mask = (1 << len(tick_rows)) - 1
        row_v = data_v = tog_v = 0
        for i, (r, d, t) in enumerate(tick_rows):
            row_v |= r << (9 * i)
            data_v |= d << (510 * i)
            tog_v |= t << (510 * i)
        dut.i_rd_tick.value = 1
        dut.i_rd_ch.value = ch
        dut.i_rd_valid.value = valid_mask
        dut.i_rd_row.value = row_v
        dut.i_rd_data.value = data_v
        dut.i_rd_tog.value = tog_v
        dut.i_rd_tag.value = (blk << 6) | (int(deliver) << 5) | (int(uncorr) << 4)
        if in_reset:
            self.models[ch].tick(cycle, blk, [], False, False)
        else:
            self.models[ch].tick(cycle, blk, tick_rows, deliver, uncorr)
        return ch

    def set_rx_rst(self, value):
        rising = value & ~self.rx_rst
        for c in self.channels:
            if (rising >> c) & 1:
                model = self.models[c]
                if model.active is not None:
                    self.cut[c].append(model.active)
                model.flush()
        self.rx_rst = value
        self.dut.i_rx_rst.value = value

    async def run(self, cycles, hook=None):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_clk)
            cyc = cycle_now() + 1
            if hook is not None:
                hook(self, cyc - self.base)
            self.drive_cycle(cyc)
        await RisingEdge(self.dut.i_clk)
        self.idle()


async def setup(dut, map_code=0):
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_map.value = map_code
    dut.i_rx_rst.value = 0
    dut.i_rd_tick.value = 0
    dut.i_rd_ch.value = 0
    dut.i_rd_valid.value = 0
    dut.i_rd_row.value = 0
    dut.i_rd_data.value = 0
    dut.i_rd_tog.value = 0
    dut.i_rd_tag.value = 0
    sink = BeatSink(EgressBus(dut), dut.i_clk, dut.i_rst_n, reset_active_level=False)
    for _ in range(5):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    return sink


class StatMonitor:
    """Per-cycle capture of the statistics outputs."""

    def __init__(self, dut):
        self.dut = dut
        self.corrected = {c: {} for c in range(NUM_CH)}
        self.uncorr = [0] * NUM_CH
        self.drop = [0] * NUM_CH
        self.busy = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        width = 11
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            cyc = cycle_now()
            corr = int(dut.o_corrected.value)
            unc = int(dut.o_uncorr_blk.value)
            drp = int(dut.o_drop.value)
            for c in range(NUM_CH):
                val = (corr >> (width * c)) & 0x7FF
                if val:
                    self.corrected[c][cyc] = val
                self.uncorr[c] += (unc >> c) & 1
                self.drop[c] += (drp >> c) & 1
            self.busy.append((cyc, int(dut.o_map_busy.value)))


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def complete_packets(harness, ch):
    """Expected packets whose every beat was launched before the run ended."""
    return [p for p in harness.models[ch].packets if p["launched"] == PKT_BEATS]


def check_packet(rx, exp, where):
    assert len(rx) == len(exp), f"{where}: {len(rx)} beats, expected {len(exp)}"
    for i, ((d, k, last, user, _), (ed, ek, elast, euser)) in enumerate(zip(rx, exp)):
        assert k == ek, f"{where} beat {i}: tkeep {k:x}, expected {ek:x}"
        assert d == ed, f"{where} beat {i}: tdata differs"
        assert last == elast, f"{where} beat {i}: tlast {last}"
        assert user == euser, f"{where} beat {i}: tuser {user}"


def check_channel_exact(sink, harness, ch, skip_first=0):
    packets, partial = split_packets(sink.beats, ch)
    exp = complete_packets(harness, ch)
    assert len(packets) >= len(exp), f"ch{ch}: {len(packets)} packets, expected {len(exp)}"
    for n, (rx, pkt) in enumerate(zip(packets, exp)):
        if n < skip_first:
            continue
        check_packet(rx, pkt["beats"], f"ch{ch} packet {n} (block {pkt['blk']})")
    return packets


def check_launch_timing(sink, harness, chans):
    """With TREADY high, each beat leaves a fixed number of cycles after the tick
    that launched it."""
    offsets = set()
    for ch in chans:
        rx = [b for b in sink.beats if b[3] == ch]
        launches = harness.models[ch].launches
        n = min(len(rx), len(launches))
        assert len(rx) >= len(launches) - 8
        for (cyc, pkt, beat), b in zip(launches[:n], rx[:n]):
            offsets.add(b[5] - cyc)
    assert len(offsets) == 1, f"launch to output offsets vary: {sorted(offsets)}"
    return offsets.pop()


def check_corrected(stats, harness, ch):
    exp = [(cyc, n) for cyc, n in harness.models[ch].corrected if n]
    got = sorted(stats.corrected[ch].items())
    if not exp:
        assert not got, f"ch{ch}: unexpected corrected counts"
        return
    if len(got) != len(exp):
        off = got[0][0] - exp[0][0]
        gs = {c - off: v for c, v in got}
        es = dict(exp)
        diff = sorted(set(gs.items()) ^ set(es.items()))
        raise AssertionError(f"ch{ch}: {len(got)} corrected counts, expected {len(exp)}, first differences {diff[:6]}")
    offsets = {g[0] - e[0] for g, e in zip(got, exp)}
    assert len(offsets) == 1, f"ch{ch}: corrected count latency varies {offsets}"
    for g, e in zip(got, exp):
        assert g[1] == e[1], f"ch{ch}: corrected {g[1]}, expected {e[1]}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_quiet(dut):
    """Core reset from the random start state with garbage on the readout bus:
    no beat, statistic or busy flag in reset or in the idle cycles after it,
    then rows of a block whose row 0 was not seen are ignored."""
    rng = random.Random(61)
    seen = []

    async def watch():
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            seen.append((int(dut.i_rst_n.value), int(dut.o_tvalid.value), int(dut.o_corrected.value),
                         int(dut.o_uncorr_blk.value), int(dut.o_drop.value), int(dut.o_map_busy.value)))

    # reset with every readout field random except the tick
    cocotb.start_soon(Clock(dut.i_clk, PERIOD_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_map.value = 0
    dut.i_rx_rst.value = 0
    dut.i_rd_tick.value = 0
    dut.i_rd_valid.value = 0
    dut.i_rd_ch.value = rng.randrange(4)
    dut.i_rd_row.value = rng.getrandbits(27)
    dut.i_rd_data.value = rng.getrandbits(3 * 510)
    dut.i_rd_tog.value = rng.getrandbits(3 * 510)
    dut.i_rd_tag.value = rng.getrandbits(9)
    sink = BeatSink(EgressBus(dut), dut.i_clk, dut.i_rst_n, reset_active_level=False)
    watcher = cocotb.start_soon(watch())
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    for _ in range(QUIET_CYCLES):
        await RisingEdge(dut.i_clk)
        dut.i_rd_ch.value = rng.randrange(NUM_CH)
        dut.i_rd_row.value = rng.getrandbits(27)
        dut.i_rd_tag.value = rng.getrandbits(9)

    # the first sample may precede the first clock edge
    quiet = seen[1:]
    assert sum(1 for entry in quiet if entry[0]) >= QUIET_CYCLES - 1
    for n, (_, tvalid, corrected, uncorr, drop, busy) in enumerate(quiet):
        assert (tvalid, corrected, uncorr, drop, busy) == (0, 0, 0, 0, 0), \
            f"cycle {n + 1} from the start: tvalid {tvalid}, corrected {corrected:x}, " \
            f"uncorrectable {uncorr:x}, drop {drop:x}, busy {busy} without a tick"
    assert not sink.beats
    watcher.cancel()

    # the first ticks join block 5 in mid-flight, and block 6 is the first packet
    stats = StatMonitor(dut)
    h = Harness(dut, 0, seed=62, start_pos={0: 1250})
    await h.run(330)
    h.idle()
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    packets = check_channel_exact(sink, h, 0)
    done = complete_packets(h, 0)
    assert done and done[0]["blk"] == 6 and len(packets) == len(done), \
        f"packets of blocks {[p['blk'] for p in done]}, {len(packets)} received"
    check_corrected(stats, h, 0)
    assert stats.uncorr[0] == h.models[0].uncorr_blocks
    assert sum(stats.drop) == 0


@cocotb.test()
async def test_block_phases_1x400(dut):
    """One superframe in 1x400G: every block phase, including block 0 with its
    overhead, against the model, with launch timing and statistics."""
    sink = await setup(dut, 0)
    stats = StatMonitor(dut)
    h = Harness(dut, 0, seed=1, start_pos={0: 1500})
    await h.run(1530 + 300)
    h.idle()
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    packets = check_channel_exact(sink, h, 0)
    blks = [p["blk"] for p in complete_packets(h, 0)]
    assert 0 in blks and len(set(blks)) == SF_BLOCKS, f"blocks covered {blks}"
    for rx, pkt in zip(packets, complete_packets(h, 0)):
        last_bytes = bin(rx[-1][1]).count("1")
        assert last_bytes == (24 if pkt["blk"] == 0 else 40)
    off = check_launch_timing(sink, h, [0])
    dut._log.info(f"launch to output latency {off} cycles, {len(packets)} packets")
    check_corrected(stats, h, 0)
    assert stats.uncorr[0] == h.models[0].uncorr_blocks
    assert sum(stats.drop) == 0


async def run_map(dut, map_code, seed, gap):
    sink = await setup(dut, map_code)
    stats = StatMonitor(dut)
    rng = random.Random(seed)
    chans = [c for c in map_channels(map_code) if c < NUM_CH]
    # each channel starts at its own place in the superframe, near a block end
    start = {c: rng.choice([200, 700, 1270, 1500]) + rng.randrange(20) for c in chans}
    h = Harness(dut, map_code, seed=seed, start_pos=start, gap=gap, deliver_p=0.8)
    weight = {0: 4, 1: 2, 2: 1, 3: 1}
    cycles = int(3 * 219 * 4 / min(weight[map_code], 2 if map_code else 4) / (1 - gap)) + 200
    await h.run(cycles)
    h.idle()
    for _ in range(60):
        await RisingEdge(dut.i_clk)
    for c in chans:
        check_channel_exact(sink, h, c)
        check_corrected(stats, h, c)
        assert stats.uncorr[c] == h.models[c].uncorr_blocks
    npk = {c: len(complete_packets(h, c)) for c in chans}
    assert sum(npk.values()) > 0
    off = check_launch_timing(sink, h, chans)
    dut._log.info(f"map {map_code}: packets {npk}, latency {off}")


@cocotb.test(skip=NUM_CH == 1)
async def test_map_2x200(dut):
    """2x200G with invalid line cycles: per-tick launch rule and packets."""
    await run_map(dut, 1, seed=11, gap=0.1)


@cocotb.test(skip=NUM_CH == 1)
async def test_map_1x200_2x100(dut):
    """1x200G+2x100G with invalid line cycles."""
    await run_map(dut, 2, seed=12, gap=0.05)


@cocotb.test(skip=NUM_CH == 1)
async def test_map_4x100(dut):
    """4x100G: four channels at different superframe phases."""
    await run_map(dut, 3, seed=13, gap=0.0)


@cocotb.test()
async def test_map_1x400_gaps(dut):
    """1x400G with invalid line cycles."""
    await run_map(dut, 0, seed=14, gap=0.15)


@cocotb.test()
async def test_backpressure(dut):
    """Random TREADY: the FIFO absorbs the stalls and nothing is lost."""
    map_code = 3 if NUM_CH > 1 else 0
    sink = await setup(dut, map_code)
    stats = StatMonitor(dut)
    rng = random.Random(21)

    def pause_gen():
        while True:
            if rng.random() < 0.002:
                for _ in range(rng.randrange(10, 40)):
                    yield True
            yield rng.random() < 0.02

    sink.set_pause_generator(pause_gen())
    chans = [c for c in map_channels(map_code) if c < NUM_CH]
    h = Harness(dut, map_code, seed=22, start_pos={c: 210 + 30 * c for c in chans})
    await h.run(2400)
    h.idle()
    sink.clear_pause_generator()
    sink.pause = False
    for _ in range(200):
        await RisingEdge(dut.i_clk)
    assert sum(stats.drop) == 0, "back-pressure within budget must not drop"
    for c in chans:
        check_channel_exact(sink, h, c)
        assert len(complete_packets(h, c)) >= 1


@cocotb.test()
async def test_overflow(dut):
    """A long TREADY stall: cut packets close with TLAST and TUSER, whole
    packets that never started are dropped, and each is counted once."""
    map_code = 3 if NUM_CH > 1 else 0
    sink = await setup(dut, map_code)
    stats = StatMonitor(dut)
    chans = [c for c in map_channels(map_code) if c < NUM_CH]
    h = Harness(dut, map_code, seed=31, start_pos={c: 200 + 60 * c for c in chans},
                uncorr_p=0.0)

    sink.pause = True
    stall_end = 1700 if map_code == 3 else 500

    def hook(harness, cyc):
        if cyc == stall_end:
            sink.pause = False
    cycles = 4400 if map_code == 3 else 1500
    await h.run(cycles, hook)
    sink.pause = False
    h.idle()
    for _ in range(200):
        await RisingEdge(dut.i_clk)

    total_cut = 0
    prefix_cuts = 0
    for c in chans:
        packets, _ = split_packets(sink.beats, c)
        exp = complete_packets(h, c)
        k = 0
        cut = 0
        for n, rx in enumerate(packets):
            # find the block whose first beat matches, skipping whole drops
            while k < len(exp) and exp[k]["beats"][0][0] != rx[0][0]:
                k += 1
                cut += 1
            assert k < len(exp), f"ch{c} packet {n}: no matching block"
            beats = exp[k]["beats"]
            if len(rx) == len(beats) and rx[-1][1] != 0:
                check_packet(rx, beats, f"ch{c} packet {n}")
            else:
                cut += 1
                prefix_cuts += 1
                close = rx[-1]
                assert close[1] == 0 and close[2] == 1 and close[3] == 1 and close[0] == 0, \
                    f"ch{c} packet {n}: closing beat {close[1:4]}"
                for i, b in enumerate(rx[:-1]):
                    assert b[0] == beats[i][0] and b[1] == beats[i][1] and b[3] == 0
                    assert b[2] == 0
            k += 1
        # blocks delivered after the last received packet were dropped whole
        cut += len(exp) - k
        assert stats.drop[c] == cut, f"ch{c}: {stats.drop[c]} drops counted, {cut} seen"
        total_cut += cut
        dut._log.info(f"ch{c}: {len(packets)} packets received, {cut} cut")
    assert total_cut > prefix_cuts > 0, "both cut and wholly dropped packets are expected"
    # the stream recovers: the last packets are complete
    for c in chans:
        packets, _ = split_packets(sink.beats, c)
        assert packets and len(packets[-1]) == PKT_BEATS and packets[-1][-1][1] != 0


@cocotb.test()
async def test_rx_reset(dut):
    """Receive soft reset of one channel mid-packet: one closing beat with TLAST,
    TUSER and TKEEP 0, the rest of the block discarded, the other channels
    untouched, and a readout tick of row 0 in the first cycle after the reset."""
    map_code = 3 if NUM_CH > 1 else 0
    sink = await setup(dut, map_code)
    stats = StatMonitor(dut)
    chans = [c for c in map_channels(map_code) if c < NUM_CH]
    victim = chans[-1]
    h = Harness(dut, map_code, seed=41, start_pos={c: 0 for c in chans})
    per_tick = 4 if map_code == 3 else 1
    t_rst = 550 * per_tick              # about row 260 of block 2 of the victim
    t_rel = t_rst + 12 * per_tick

    def hook(harness, cyc):
        if cyc == t_rst:
            harness.set_rx_rst(1 << victim)
        if cyc == t_rel:
            harness.set_rx_rst(0)
            # the victim's first tick after the reset reads row 0 of block 3
            harness.emit[victim].find_block_start(3)
            harness.slot = victim
            harness.force[cyc] = victim

    await h.run(t_rel + 2 * 219 * per_tick + 100, hook)
    h.idle()
    for _ in range(60):
        await RisingEdge(dut.i_clk)

    busy = [cyc - h.base for cyc, b in stats.busy if b]
    assert busy and min(busy) >= t_rst and max(busy) < t_rst + 8 * per_tick, f"map busy {busy}"
    assert not stats.busy[-1][1]

    for c in chans:
        if c != victim:
            check_channel_exact(sink, h, c)
            check_corrected(stats, h, c)
    if len(chans) > 1:
        check_launch_timing(sink, h, [c for c in chans if c != victim])

    packets, _ = split_packets(sink.beats, victim)
    done = complete_packets(h, victim)
    done_before = [p for p in done if p["index"] < h.cut[victim][0]["index"]]
    after = [p for p in done if p["index"] > h.cut[victim][0]["index"]]
    for n, pkt in enumerate(done_before):
        check_packet(packets[n], pkt["beats"], f"victim packet {n}")
    rx_cut = packets[len(done_before)]
    cut_pkt = h.cut[victim][0]
    exp_cut = packet_beats(cut_pkt["blk"], cut_pkt["rows"], cut_pkt["uncorr"])
    close = rx_cut[-1]
    assert close[0] == 0 and close[1] == 0 and close[2] == 1 and close[3] == 1
    assert len(rx_cut) >= 3
    for i, b in enumerate(rx_cut[:-1]):
        assert b[0] == exp_cut[i][0] and b[2] == 0
    rest = packets[len(done_before) + 1:]
    assert len(rest) == len(after) and after and after[0]["blk"] == 3
    for n, (rx, pkt) in enumerate(zip(rest, after)):
        check_packet(rx, pkt["beats"], f"victim packet after reset {n}")


@cocotb.test()
async def test_cut_block(dut):
    """Row 509 of a delivered block never read out, then row 0 of the next
    block: the open packet ends with a closing beat, and the next block,
    delivered or not, never joins it."""
    sink = await setup(dut, 0)
    h = Harness(dut, 0, seed=71, start_pos={0: 0}, uncorr_p=0.0)
    # blocks 2 and 4 lose their last row, block 3 follows a cut packet and
    # block 5, not delivered, follows the other; block 7 is left out so the
    # run ends between packets
    for absblk in (2, 3, 4, 6):
        h.blocks[0][absblk] = (True, False)
    h.blocks[0][5] = (False, False)
    h.blocks[0][7] = (False, False)
    h.skip[0] = {2 * BLK_ROWS + BLK_ROWS - 1, 4 * BLK_ROWS + BLK_ROWS - 1}
    await h.run(7 * 219 + 120)
    h.idle()
    for _ in range(60):
        await RisingEdge(dut.i_clk)

    model = h.models[0]
    packets, partial = split_packets(sink.beats, 0)
    expected = [p for p in model.stream if p.get("cut") or p["launched"] == PKT_BEATS]
    blks = [(p["index"], p["blk"], p.get("cut", False)) for p in expected]
    assert [b[1:] for b in blks if b[2]] == [(2, True), (4, True)], f"packets expected {blks}"
    assert len(packets) == len(expected), f"{len(packets)} packets, expected {blks}"
    assert not partial, f"{len(partial)} beats after the last TLAST"
    for n, (rx, pkt) in enumerate(zip(packets, expected)):
        where = f"packet {n} (block {pkt['blk']})"
        if not pkt.get("cut"):
            check_packet(rx, pkt["beats"], where)
            continue
        beats = packet_beats(pkt["blk"], pkt["rows"], pkt["uncorr"])[:pkt["launched"]]
        assert len(rx) == len(beats) + 1, f"{where}: {len(rx)} beats, expected {len(beats)} and a closing beat"
        for i, (b, e) in enumerate(zip(rx, beats)):
            assert (b[0], b[1], b[2], b[3]) == (e[0], e[1], 0, 0), f"{where} beat {i} differs"
        close = rx[-1]
        assert close[:4] == (0, 0, 1, 1), f"{where}: closing beat {close[1:4]}"


@cocotb.test()
async def test_core_reset(dut):
    """Core reset in mid-traffic, then a readout tick of row 0 in the first
    cycle after the reset ends."""
    sink = await setup(dut, 0)
    h = Harness(dut, 0, seed=51, start_pos={0: 0})
    await h.run(400)
    assert sink.beats
    dut.i_rst_n.value = 0
    h.idle()
    for _ in range(6):
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        assert not dut.o_tvalid.value
        assert int(dut.o_map_busy.value) == 0
    await RisingEdge(dut.i_clk)
    sink.beats.clear()
    h2 = Harness(dut, 0, seed=52, start_pos={0: 0})
    h2.emit[0].find_block_start(2)

    def hook(harness, cyc):
        if harness.dut.i_rst_n.value == 0:
            harness.dut.i_rst_n.value = 1

    await h2.run(2 * 219 + 80, hook)
    h2.idle()
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    packets = check_channel_exact(sink, h2, 0)
    assert len(packets) >= 1 and complete_packets(h2, 0)[0]["blk"] == 2
    check_launch_timing(sink, h2, [0])


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("num_ch", [4, 1])
def test_egress(num_ch):
    from cocotb_tools.runner import get_runner

    import asb_paths

    rtl = asb_paths.rtl_dir()
    sources = [
        rtl / "asb_pkg.sv",
        rtl / "lib/asb_ram_1r1w.sv",
        rtl / "sim/fakeregfile_64x64.sv",
        rtl / "asb_egress_row.sv",
        rtl / "asb_egress_popcnt.sv",
        rtl / "asb_egress_align.sv",
        rtl / "asb_egress_fifo.sv",
        rtl / "asb_egress.sv",
    ] + asb_paths.bind_sources("asb_egress_fifo")
    build_dir = asb_paths.build_dir("egress") / f"ch{num_ch}"
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="asb_egress",
        parameters={"NUM_CH": num_ch},
        build_args=["--assert", "-Wno-fatal", "-O2", "--x-assign", "unique",
                    "--x-initial", "unique"] + asb_paths.coverage_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    runner.test(
        hdl_toplevel="asb_egress",
        test_module="test_egress",
        test_dir=build_dir,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        extra_env={"ASB_NUM_CH": str(num_ch)},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7",
                  f"+verilator+coverage+file+{build_dir / 'coverage_egress.dat'}"],
    )
    asb_paths.check_results(build_dir / "results.xml", f"egress NUM_CH={num_ch}")
