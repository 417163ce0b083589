# =============================================================================
# build_tests.py : build, latency, counter and reset tests of asb_top
# =============================================================================

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import asb_stim as stim
from asb_env import AsbEnv, record_result, sim_cycle, target_make
from asb_model import channel, line, receive, transmit
from asb_model.chain import emission_schedule
from asb_model.params import (BLK_ROWS, GRP_ROWS, GRP_TICKS, HAM_WORDS, LINE_BITS,
                              MAP_NAMES, SF_BLOCKS, SF_TICKS, SLOTS, channels, weight)
from asb_regs import (COUNTERS, HIST_BINS, ID_VALUE, REGS, RESET_VALUES, VERSION_VALUE,
                      counter_addr, hist_addr, int_bit, sync_value)
from asb_scoreboard import compare_channel, required_packets
from top_tests import (FAST_SYNC, RESET_SYNC, WATCHDOG_NS, assert_no_loss, bring_up,
                       decode_tx_line, dump_packets, expect, infer_rows, run_and_check)

SEED       = int(os.environ.get("ASB_SEED", "1"))
BUILD_NAME = os.environ.get("ASB_BUILD", "default")

# hard-decision output BER about 9e-4, a quarter of the outer code's threshold
SIGMA_HARD = 11.5

# End-to-end latency of the default build by weight and block index, first
# and last beat
LATENCY_FIRST = {
    4: (1566, 1569, 1568, 1568, 1567, 1567, 1567),
    2: (3099, 3105, 3103, 3103, 3101, 3101, 3101),
    1: (6165, 6177, 6173, 6173, 6169, 6169, 6169),
}
LATENCY_LAST = {
    4: (1784, 1786, 1786, 1785, 1785, 1785, 1784),
    2: (3535, 3539, 3539, 3537, 3537, 3537, 3535),
    1: (7037, 7045, 7045, 7041, 7041, 7041, 7037),
}
# The hard-decision decoder takes 2 cycles where Chase takes 9.
HARD_DECODER_SAVING = 7
LATENCY_BLOCKS      = 16

# An APB access in core reset must end with PSLVERR within this many APB cycles
# of its setup phase: the setup cycle and an access phase of at most 34.
CORE_RESET_ERROR_BOUND = 1 + 34
CORE_RESET_CYCLES      = 320
# The reset of the core reset test falls a seed-drawn number of cycles, up to
# one superframe of the 400G channel, after the second packet is under way, so
# that the seeds place it at different points of the frame. The line before
# it is three superframes long and still runs at the latest point.
CORE_RESET_SPREAD      = SF_TICKS

# Ticks of the slowest channel after the last whole superframe of the counter
# test. The last whole block leaves within about 40, and a channel of twice the
# weight must stay below the 219 ticks of the next block event.
COUNTER_TAIL_TICKS = 100


def expected_build():
    return {"chase": BUILD_NAME != "no_chase", "sched": BUILD_NAME != "single",
            "hist": BUILD_NAME != "no_hist", "channels": 1 if BUILD_NAME == "single" else 4,
            "lanes": 48}


def line_sigma(env):
    return stim.SIGMA_MODERATE if env.build["chase"] else SIGMA_HARD


# ---------------------------------------------------------------------------
# Direct port drivers
# ---------------------------------------------------------------------------
# These drive on the falling edge and sample the ready and valid outputs
# there, so that a transfer can be placed in an exact cycle next to a reset.
# Cycle c runs from rising edge c to rising edge c + 1, so its falling edge
# reads sim_cycle() = c + 1.
def cycle_at_fall():
    return sim_cycle() - 1


class RxBeatCycles:
    """Cycle of every beat on the receive stream, read mid-cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        d = self.dut
        while True:
            await FallingEdge(d.i_clk)
            if d.o_rx_tvalid.value and d.i_rx_tready.value:
                self.cycles.append(cycle_at_fall())

class ApbPort:
    """APB4 accesses driven directly, with their PREADY cycle counted."""

    def __init__(self, dut):
        self.dut = dut

    async def idle(self):
        await FallingEdge(self.dut.i_pclk)
        self.release()

    def release(self):
        """Bus back to its idle values. Another master of the bus sets PWRITE
        only for its writes, so a PWRITE left high would turn its reads into
        writes."""
        d = self.dut
        d.i_psel.value = 0
        d.i_penable.value = 0
        d.i_pwrite.value = 0
        d.i_pstrb.value = 0

    async def setup(self, addr, write=False, data=0, strb=0xF):
        d = self.dut
        d.i_psel.value = 1
        d.i_penable.value = 0
        d.i_pwrite.value = int(write)
        d.i_paddr.value = addr
        d.i_pwdata.value = data
        d.i_pstrb.value = strb if write else 0

    async def finish(self, limit=400):
        """Access phase after a setup phase driven at the last falling edge.

        Returns (read data, PSLVERR, APB cycles from the setup phase to PREADY),
        or None when PREADY does not come within limit cycles.
        """
        d = self.dut
        await FallingEdge(d.i_pclk)
        d.i_penable.value = 1
        cycles = 1
        while cycles <= limit:
            await FallingEdge(d.i_pclk)
            cycles += 1
            if d.o_pready.value:
                data = int(d.o_prdata.value)
                error = bool(d.o_pslverr.value)
                await RisingEdge(d.i_pclk)
                self.release()
                return data, error, cycles
        self.release()
        return None

    async def access(self, addr, write=False, data=0, strb=0xF, limit=400):
        await FallingEdge(self.dut.i_pclk)
        await self.setup(addr, write, data, strb)
        return await self.finish(limit)


class TxStream:
    """Client beats on i_tx_*, a transfer counted where TVALID and TREADY meet."""

    def __init__(self, dut, data, dest=0):
        self.dut = dut
        self.data = data
        self.dest = dest
        self.position = 0
        self.accepted = []
        self.refused_in_reset = []
        self.enabled = False
        self._task = cocotb.start_soon(self._run())

    def _present(self):
        d = self.dut
        chunk = self.data[self.position:self.position + 160]
        valid = self.enabled and len(chunk) == 160
        d.i_tx_tvalid.value = int(valid)
        d.i_tx_tdata.value = int.from_bytes(chunk.ljust(160, b"\0"), "little")
        d.i_tx_tkeep.value = (1 << 160) - 1
        d.i_tx_tdest.value = self.dest
        d.i_tx_tlast.value = 0
        return valid

    async def _run(self):
        d = self.dut
        while True:
            await FallingEdge(d.i_clk)
            valid = self._present()
            # the handshake is read once every write of this step, the reset
            # of the test included, has reached TREADY
            await ReadOnly()
            if valid and d.o_tx_tready.value:
                if not d.i_rst_n.value:
                    self.refused_in_reset.append(cycle_at_fall())
                self.accepted.append(cycle_at_fall())
                self.position += 160

    def sent_bytes(self):
        return self.data[:self.position]


class TxLine:
    """Drives i_tx_ready and records o_tx_sym where it meets o_tx_valid."""

    def __init__(self, dut):
        self.dut = dut
        self.values = []
        self.cycles = []
        self.in_reset = []
        self.recording = False
        self._task = cocotb.start_soon(self._run())

    def set_ready(self, ready):
        self.dut.i_tx_ready.value = int(ready)

    async def _run(self):
        d = self.dut
        while True:
            await FallingEdge(d.i_clk)
            await ReadOnly()
            if d.o_tx_valid.value and d.i_tx_ready.value:
                if not d.i_rst_n.value:
                    self.in_reset.append(cycle_at_fall())
                if self.recording:
                    self.values.append(d.o_tx_sym.value.to_unsigned())
                    self.cycles.append(cycle_at_fall())

    def samples(self):
        return np.stack([line.unpack_cycle(v) for v in self.values])


def check_tx_line(samples, stream):
    """The 1x400G transmit line carries the client stream from its first byte.

    Every whole superframe on the line must equal the model's, with the rows
    that the design zero-filled taken as underruns. Returns (superframes,
    client bytes carried).
    """
    first, stride, cycles = decode_tx_line(samples, 0, 0)
    n_sf = cycles.shape[0] // SF_TICKS
    assert n_sf >= 1, "no whole superframe on o_tx_sym"
    underrun, errors, carried = infer_rows(cycles[:n_sf * SF_TICKS], stream, 0)
    assert not errors, f"rows neither client bytes in order nor zero: {errors[:5]}"
    assert carried > 0, "no client byte reached o_tx_sym"
    ctx = transmit.ChannelTx(0, 0)
    ctx.push(stream)
    for s in range(n_sf):
        _, expected = ctx.build_superframe(underrun=underrun[s])
        got = samples[first + s * SF_TICKS:first + (s + 1) * SF_TICKS]
        bad = np.nonzero(np.any(line.map_bits(expected) != got, axis=(1, 2)))[0]
        assert bad.size == 0, f"superframe {s}: {bad.size} cycles differ, first at {bad[0]}"
    return n_sf, carried


# ---------------------------------------------------------------------------
# 1 Registers of the build
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def registers_build(dut):
    """BUILD fields, reset values, access types and the addresses of absent
    channels and histograms, for the build under test."""
    want = expected_build()
    env = AsbEnv(dut, SEED)
    fields = await env.reset()
    assert fields == want, f"BUILD reads {fields}, expected {want} for build {BUILD_NAME}"
    regs = env.regs
    chs = list(range(want["channels"]))
    ch_bits = (1 << want["channels"]) - 1
    int_mask = (1 << (8 * want["channels"])) - 1

    # identity and reset values
    assert await regs.read("ID") == ID_VALUE
    version = await regs.read("VERSION")
    assert version == VERSION_VALUE, f"VERSION reads {version:#x}, expected {VERSION_VALUE:#x}"
    for name, value in RESET_VALUES.items():
        got = await regs.read(name)
        assert got == value, f"{name} reset value {got:#x}, expected {value:#x}"
    status = await regs.read("STATUS")
    assert status & 0x10F == 0, f"STATUS {status:#x} after reset"

    # read-write fields, reserved bits and byte strobes
    rw = {"SCALE": 0xFFFF, "SYNC": 0x000F0F0F, "INT_ENABLE": int_mask,
          "RX_RST": ch_bits, "TX_RST": ch_bits}
    for name, mask in rw.items():
        for pattern in (0xFFFFFFFF, 0x5A5AA5A5):
            await regs.write(name, pattern)
            got = await regs.read(name)
            assert got == pattern & mask, f"{name}: wrote {pattern:#x}, read {got:#x}"
        await regs.write(name, 0)
    await regs.write("SCALE", 0x1234)
    await regs.write("SCALE", 0xABCD, strb=0x2)
    got = await regs.read("SCALE")
    assert got == 0xAB34, f"SCALE with byte 1 strobed reads {got:#x}"
    await regs.write("SCALE", RESET_VALUES["SCALE"])
    await regs.write("SYNC", RESET_VALUES["SYNC"])

    # read-only and write-only registers
    for name in ("ID", "BUILD", "STATUS", "VERSION"):
        before = await regs.read(name)
        await regs.write(name, ~before & 0xFFFFFFFF)
        assert await regs.read(name) == before, f"write changed RO register {name}"
    for name in ("SNAPSHOT", "MAP_CLR"):
        await regs.write(name, 1)
        assert await regs.read(name) == 0, f"{name} does not read as zero"

    # MAP, which only a build with the scheduler can change
    if want["sched"]:
        await regs.set_map(3)
        await regs.set_map(0)
    else:
        assert await regs.read("MAP") == 0
    await regs.write("RX_RST", 0)
    await regs.write("TX_RST", 0)

    # counters and histograms of every channel, and of absent channels
    await regs.snapshot()
    for ch in range(4):
        present = ch in chs
        for name in COUNTERS:
            value = await regs.read(counter_addr(ch, name), error=not present)
            if present and name != "TX_UNDERRUN":
                assert value == 0, f"channel {ch} {name} reads {value} with no line"
        for b in range(HIST_BINS):
            has = present and want["hist"]
            value = await regs.read(hist_addr(ch, b), error=not has)
            if has:
                assert value == 0, f"channel {ch} histogram bin {b} reads {value}"
            if not has:
                await regs.write(hist_addr(ch, b), 0xFFFFFFFF, error=True)

    # unmapped addresses
    for addr in (0x034, 0x0FC, 0x001, 0x102, 0x300, 0x7FC, 0xFFC):
        await regs.read(addr, error=True)
        await regs.write(addr, 0, error=True)
    assert await regs.read("INT_ENABLE") == 0
    record_result("registers_build", f"{BUILD_NAME}: BUILD {fields}, "
                  f"histograms {'present' if want['hist'] else 'absent, PSLVERR'}")


# ---------------------------------------------------------------------------
# 2 AWGN with hard-decision inner decoding
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def awgn_hard_1x400g(dut):
    """1x400G at a noise level where SEC-DED decoding leaves the outer code well
    inside its budget, bit-exact against the model of the build."""
    blocks = 3
    env = await bring_up(dut, 0)
    rng = np.random.default_rng(SEED + 1200)
    s = stim.build_line(0, stim.superframes_needed(blocks), SEED + 1200, sigma=SIGMA_HARD,
                        rotation=int(rng.integers(1, 160)), start_cycle=int(rng.integers(0, 400)))
    s.valid = stim.gaps(len(s.packed), 0.03, SEED + 1201)
    results, scores, _ = await run_and_check(env, s, 0, blocks, name="awgn_hard")
    await assert_no_loss(env, [0])
    stats = results[0].stats[0]
    assert stats["flips"] > 0, "the outer decoder corrected nothing"
    record_result("awgn_hard_1x400g", f"{BUILD_NAME}: {scores[0].matched} blocks bit-exact, "
                  f"sigma {SIGMA_HARD}, inner decoder chase={env.build['chase']}, "
                  f"{stats['prefec']} inner and {stats['flips']} outer corrections in the model")


# ---------------------------------------------------------------------------
# 3 End-to-end latency
# ---------------------------------------------------------------------------
def expected_latency(env, chmap, ch):
    saving = 0 if env.build["chase"] else HARD_DECODER_SAVING
    return [(first - saving, last - saving) for first, last in
            zip(LATENCY_FIRST[weight(chmap, ch)], LATENCY_LAST[weight(chmap, ch)])]


def block_start_cycles(meta, ch):
    """Line cycle of the first cycle of each block's first row group, by
    (superframe of the channel, block index)."""
    own = np.nonzero(meta["ch"] == ch)[0]
    starts = np.nonzero((meta["ch"] == ch) & (meta["sf_pos"] == 0))[0]
    out = {}
    for sf, start in enumerate(starts):
        base = int(np.searchsorted(own, start))
        for blk in range(SF_BLOCKS):
            tick = base + GRP_TICKS * ((BLK_ROWS * blk) // GRP_ROWS)
            if tick < own.size:
                out[(sf, blk)] = int(own[tick])
    return out


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=[0, 1, 2, 3])
async def latency(dut, chmap):
    """Cycles from a block's first input cycle to the first and the last beat of
    its packet, the same for every block of one index and equal to the
    figure of its rate."""
    env = await bring_up(dut, chmap)
    beats = RxBeatCycles(dut)
    s = stim.build_line(chmap, stim.superframes_needed(LATENCY_BLOCKS), SEED + 1300 + chmap,
                        sigma=line_sigma(env), clean_markers=True)
    results, _ = expect(env, s, chmap, max_packets=LATENCY_BLOCKS + 4)
    results, scores, start = await run_and_check(env, s, chmap, LATENCY_BLOCKS, results=results,
                                                 name=f"latency{chmap}")
    first_sent = env.rx.sent_cycles.index(start)
    # the two monitors may disagree on the beat of the current cycle only
    assert abs(len(beats.cycles) - len(env.sink.beats)) <= 1, (
        f"{len(beats.cycles)} beats seen mid-cycle, {len(env.sink.beats)} by the sink")
    beat_cycle = {id(b): c for b, c in zip(env.sink.beats, beats.cycles)}
    errors = []
    text = []
    for ch in channels(chmap):
        starts = block_start_cycles(s.meta, ch)
        want = expected_latency(env, chmap, ch)
        expected = [p for p in results[ch].packets if not p.optional]
        seen = {}
        for pkt, exp in zip(env.sink.packets[ch], expected):
            assert pkt.data == exp.data, f"channel {ch}: packet out of step at block {exp.index}"
            cycle = env.rx.sent_cycles[first_sent + starts[(exp.sf, exp.blk)]]
            seen.setdefault(exp.blk, []).append((beat_cycle[id(pkt.beats[0])] - cycle,
                                                 beat_cycle[id(pkt.beats[-1])] - cycle))
        for blk in range(SF_BLOCKS):
            figures = seen.get(blk, [])
            if len(figures) < 2:
                errors.append(f"channel {ch} B{blk}: {len(figures)} blocks measured, 2 needed")
                continue
            if len(set(figures)) > 1:
                errors.append(f"channel {ch} B{blk}: latency varies, {sorted(set(figures))}")
            first = {f for f, _ in figures}
            if first != {want[blk][0]}:
                errors.append(f"channel {ch} B{blk}: first beat after {sorted(first)} cycles, "
                              f"expected {want[blk][0]}")
            last = {x for _, x in figures}
            if last != {want[blk][1]}:
                errors.append(f"channel {ch} B{blk}: last beat after {sorted(last)} cycles, "
                              f"expected {want[blk][1]}")
        text.append(f"ch{ch} first " + "/".join(
            ",".join(str(f) for f in sorted({f for f, _ in seen.get(b, ())}))
            for b in range(SF_BLOCKS)) + " last " + "/".join(
            ",".join(str(x) for x in sorted({x for _, x in seen.get(b, ())}))
            for b in range(SF_BLOCKS)))
    record_result(f"latency[{MAP_NAMES[chmap]}]", f"{BUILD_NAME}: " + "; ".join(text)
                  + f" ({target_make()})")
    assert not errors, "; ".join(errors[:8])


# ---------------------------------------------------------------------------
# 4 Counters against the model
# ---------------------------------------------------------------------------
def counter_line(chmap, superframes, seed, sigma):
    """Line of whole superframes and part of the next one's first block.

    The egress launches beats only at the channel's ticks, so the line runs
    on past the last block event until the last whole block has left. It
    stops before the next block event, so the model, which decodes whole
    superframes, has run every program the design has run.
    """
    per = SLOTS // min(weight(chmap, ch) for ch in channels(chmap))
    rng = np.random.default_rng(seed)
    tx = transmit.LineTx(chmap)
    transmit.feed_random(tx, rng, superframes + 1)
    bits, meta = tx.cycles(per * (SF_TICKS * superframes + COUNTER_TAIL_TICKS))
    clean = line.map_bits(bits)
    noisy = channel.awgn(clean, sigma, seed + 7)
    starts = np.nonzero(meta["sf_pos"] == 0)[0]
    noisy = channel.keep_clean(noisy, clean, starts, channel.marker_symbols())
    return stim.offset(stim.LineStimulus(chmap, noisy, clean, meta, tx), 0, 0, seed)


def rows_read_out(ticks):
    """(arriving block, row) of every row emitted in the first `ticks` ticks."""
    schedule = emission_schedule()
    out = []
    for sf in range(ticks // SF_TICKS + 1):
        for t in range(min(len(schedule), ticks - sf * SF_TICKS)):
            if t < 2 and sf > 0:
                continue                       # spill rows, listed under the superframe before
            for r in schedule[t]:
                out.append((SF_BLOCKS * sf + r // BLK_ROWS, r % BLK_ROWS))
    return out


def model_counters(s, results, ch, build):
    """Counter values the model predicts for one channel at the end of the line.

    An aligned cycle is presented with the input cycle that follows it, so the
    last input cycle of the line stays in the aligner and is left out.
    """
    own = np.nonzero(s.meta["ch"] == ch)[0]
    own = own[own < s.samples.shape[0] - 1]
    restart = int(np.nonzero(s.meta["sf_pos"][own] == 0)[0][0])
    ticks = own.size - restart
    llr = receive.demap(s.samples[own[restart:]])
    _, changed = receive.chase(llr.reshape(-1, HAM_WORDS, LINE_BITS // HAM_WORDS),
                               enable=build["chase"])
    rows = {index: toggles for seg, index, toggles in results[ch].readouts if seg == 0}
    corr = sum(int(rows[k - SF_BLOCKS][r]) for k, r in rows_read_out(ticks) if k >= SF_BLOCKS)
    stats = results[ch].stats[0]
    return {"PREFEC": int(changed.sum()), "CORR": corr, "DEC_FAIL": stats["failed"],
            "TAIL_REJECT": stats["rejected"], "SLOT_USED": stats["issue_cycles"]}


async def counter_flow(dut, chmap, names):
    """Run the counter line and compare the named counters with the model."""
    superframes = 3
    env = await bring_up(dut, chmap)
    s = counter_line(chmap, superframes, SEED + 1400 + chmap, line_sigma(env))
    results, _ = stim.model_expect(s.samples, chmap, env.build, 0x20, FAST_SYNC)
    chs = channels(chmap)
    # the last block flagged in the model is read out only in part
    need = {ch: len(results[ch].packets) - 1 for ch in chs}
    env.rx.load(s.packed)
    await env.run_until(lambda: all(env.sink.packet_count(ch) >= need[ch] for ch in chs),
                        len(s.packed) * 2 + 4000, what="counters")
    # the program after the last event and the flip path finish with no line
    await ClockCycles(dut.i_clk, 2000)
    registers = ["PREFEC_LO", "PREFEC_HI", "CORR_LO", "CORR_HI", "UNCORR", "DEC_FAIL",
                 "TAIL_REJECT", "SLOT_USED", "ABANDON", "EGR_DROP"]
    values = await env.regs.counters(chs, registers)
    errors = []
    text = []
    for ch in chs:
        score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
        if score.errors:
            dump_packets("counters", ch, env.sink.packets[ch], results[ch].packets)
        assert not score.errors, f"channel {ch}: " + "; ".join(score.errors[:5])
        got = values[ch]
        got["PREFEC"] = got["PREFEC_LO"] | (got["PREFEC_HI"] << 32)
        got["CORR"] = got["CORR_LO"] | (got["CORR_HI"] << 32)
        want = model_counters(s, results, ch, env.build)
        want["UNCORR"] = sum(p.tuser for p in results[ch].packets[:need[ch]])
        # whether a block counts when its first beat or its last leaves is open
        if results[ch].packets[need[ch]].tuser and got["UNCORR"] == want["UNCORR"] + 1:
            want["UNCORR"] += 1
        assert got["ABANDON"] == 0 and got["EGR_DROP"] == 0, f"channel {ch}: {got}"
        assert env.sink.packet_count(ch) == need[ch], (
            f"channel {ch}: {env.sink.packet_count(ch)} packets, {need[ch]} expected")
        for name in names:
            if got[name] != want[name]:
                errors.append(f"channel {ch} {name} {got[name]}, model {want[name]}")
        text.append(f"ch{ch} " + ", ".join(f"{n} {got[n]} (model {want[n]})" for n in want))
    return errors, text


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=[0, 1, 2, 3])
async def counters(dut, chmap):
    """PREFEC, UNCORR, DEC_FAIL, TAIL_REJECT and SLOT_USED of every channel equal
    the model's after a line that stops between two block events."""
    errors, text = await counter_flow(dut, chmap, ["PREFEC", "UNCORR", "DEC_FAIL",
                                                   "TAIL_REJECT", "SLOT_USED"])
    record_result(f"counters[{MAP_NAMES[chmap]}]", f"{BUILD_NAME}: " + "; ".join(text)
                  + f" ({target_make()})")
    assert not errors, "; ".join(errors)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=[0, 1, 2, 3])
async def corr_counter(dut, chmap):
    """CORR of every channel equals the model's toggles of the rows of delivered
    blocks read out, which leaves out B(0) and B(1)."""
    errors, text = await counter_flow(dut, chmap, ["CORR"])
    record_result(f"corr_counter[{MAP_NAMES[chmap]}]", f"{BUILD_NAME}: " + "; ".join(text)
                  + f" ({target_make()})")
    assert not errors, "; ".join(errors)


# ---------------------------------------------------------------------------
# 5 Resets
# ---------------------------------------------------------------------------
async def rw_values(regs):
    return {name: await regs.read(name) for name in RESET_VALUES}


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def core_reset(dut):
    """Core reset alone under line, client and APB traffic, then a transfer on
    every port in the first cycle after it."""
    env = await bring_up(dut, 0)
    apb = ApbPort(dut)
    # one superframe of client bytes more for the latest reset point
    stream = transmit.random_client(np.random.default_rng(SEED + 1500),
                                    4 * transmit.SF_CLIENT_BYTES)
    tx = TxStream(dut, stream)
    tx_line = TxLine(dut)
    tx.enabled = True
    await env.regs.write("SCALE", 0x3030)
    await env.regs.write("INT_ENABLE", 0xFF)

    # traffic before the reset
    before = stim.build_line(0, 3, SEED + 1501, sigma=stim.SIGMA_MODERATE)
    env.rx.load(before.packed)
    await env.run_until(lambda: env.sink.packet_count(0) >= 1 and len(env.sink.open[0]) >= 40,
                        len(before.packed), what="before reset", poll=1)
    offset = int(np.random.default_rng(SEED + 1503).integers(0, CORE_RESET_SPREAD))
    await ClockCycles(dut.i_clk, offset)
    assert env.rx.pending() > 0, "line before the reset ended ahead of the reset"

    # where the reset falls in the line and on the receive stream
    line_cycle = len(env.rx.sent)
    frame_cycle = line_cycle % SF_TICKS
    phase = (f"line cycle {line_cycle}, {frame_cycle} into its superframe (block "
             f"{frame_cycle * SF_BLOCKS // SF_TICKS}), {env.sink.packet_count(0)} packets "
             f"delivered and {len(env.sink.open[0])} beats of the next")

    # core reset with the line running and APB accesses inside it
    failures = []
    watch = {"on": True}

    # The stream ports are checked from the half cycle in which the reset is
    # driven, before its first edge, and the level interrupt from the cycle
    # after that edge.
    async def outputs_in_reset():
        first = True
        while watch["on"]:
            await ReadOnly()
            if not dut.i_rst_n.value:
                names = ("o_rx_tvalid", "o_tx_tready", "o_tx_valid")
                for name in names if first else names + ("o_irq",):
                    if getattr(dut, name).value:
                        failures.append(f"cycle {cycle_at_fall()}: {name} high in core reset")
                first = False
            await FallingEdge(dut.i_clk)

    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    reset_start = sim_cycle()
    env.sink.pause = True
    tx_line.set_ready(False)
    monitor = cocotb.start_soon(outputs_in_reset())
    in_reset = []

    # accesses start early enough to end inside the reset when they meet the bound
    last_start = reset_start + CORE_RESET_CYCLES - (CORE_RESET_ERROR_BOUND * 3 + 3)

    async def apb_in_reset():
        k = 0
        while sim_cycle() < last_start:
            k += 1
            write = k % 2 == 1
            result = await apb.access(REGS["SCALE"], write, 0x4040 + k)
            in_reset.append((write, result))

    apb_task = cocotb.start_soon(apb_in_reset())
    await ClockCycles(dut.i_clk, CORE_RESET_CYCLES)
    await apb_task

    # release, with a transfer on every port in the first cycle
    after = stim.build_line(0, stim.superframes_needed(2, lock=2), SEED + 1502,
                            sigma=stim.SIGMA_MODERATE)
    env.rx.hold_invalid = True
    await FallingEdge(dut.i_clk)
    env.rx.clear()
    env.sink.clear_packets()
    dut.i_rst_n.value = 1
    release = cycle_at_fall()
    dut.i_rx_valid.value = 1
    dut.i_rx_sym.value = after.packed[0]
    env.rx.sent.append(after.packed[0])
    env.rx.sent_cycles.append(release)
    env.rx.load(after.packed[1:])
    env.rx.hold_invalid = False
    tx_line.set_ready(True)
    dut.i_rx_tready.value = 1
    env.sink.pause = False
    tx_line.recording = True
    watch["on"] = False
    tx_first = tx.position

    # APB access in the first APB cycle after the release
    await FallingEdge(dut.i_pclk)
    await apb.setup(REGS["INT_ENABLE"], True, int_bit(0, "LOCK"))
    first_apb = await apb.finish()
    monitor.cancel()

    # outcome, every problem gathered so that one fault does not hide another
    problems = list(failures[:5])
    if not in_reset:
        problems.append("no APB access completed in core reset")
    late = [r for _, r in in_reset if r is None or not r[1] or r[2] > CORE_RESET_ERROR_BOUND]
    if late:
        problems.append(f"{len(late)} of {len(in_reset)} accesses in core reset did not end "
                        f"with PSLVERR within {CORE_RESET_ERROR_BOUND} APB cycles: {late[:3]}")
    if first_apb is None or first_apb[1]:
        problems.append(f"access in the first APB cycle after core reset: {first_apb}")
    if release not in tx.accepted:
        problems.append(f"no client beat taken in the first cycle after core reset (cycle "
                        f"{release}), first at {[c for c in tx.accepted if c > release][:1]}")
    if tx.refused_in_reset:
        problems.append(f"{len(tx.refused_in_reset)} client beats taken in core reset, first "
                        f"in cycle {tx.refused_in_reset[0]}")
    values = await rw_values(env.regs)
    want = dict(RESET_VALUES, INT_ENABLE=int_bit(0, "LOCK"))
    if values != want:
        problems.append(f"registers after core reset {values}, expected {want}")

    # the line from the first cycle locks at its second marker and is bit-exact
    results, _ = expect(env, after, 0, sync=RESET_SYNC)
    need = [p for p in results[0].packets if not p.optional][:2]
    assert len(need) == 2, "line after the reset too short"
    try:
        await env.run_until(lambda: env.sink.packet_count(0) >= 2 and env.rx.pending() == 0,
                            len(after.packed) * 2, what="after core reset")
    except TimeoutError as err:
        problems.append(str(err))
    score = compare_channel(0, env.sink.packets[0], results[0].packets)
    if score.errors:
        dump_packets("core_reset", 0, env.sink.packets[0], results[0].packets)
        problems.append("receive stream: " + "; ".join(score.errors[:3]))
    if not dut.o_irq.value:
        problems.append("lock event not raised after core reset")

    # client stream from the first cycle after the release
    tx.enabled = False
    try:
        n_sf, carried = check_tx_line(tx_line.samples(), stream[tx_first:tx.position])
    except AssertionError as err:
        n_sf, carried = 0, 0
        problems.append(f"transmit line: {err}")
    record_result("core_reset", f"{len(in_reset)} APB accesses in a {CORE_RESET_CYCLES}-cycle "
                  f"reset from cycle {reset_start} ({offset} cycles after the 40th beat of "
                  f"the second packet; {phase}), ended after "
                  f"{[(r[1], r[2]) if r else None for _, r in in_reset]} (PSLVERR, APB cycles); "
                  f"after release {score.matched} blocks bit-exact, {n_sf} transmit superframes "
                  f"with {carried} client bytes, first APB access {first_apb}")
    assert not problems, "; ".join(problems)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def apb_reset(dut):
    """APB reset alone, cutting accesses at each phase, under line and client
    traffic and register polling, then an access in its first APB cycle."""
    blocks = 4
    env = await bring_up(dut, 0)
    apb = ApbPort(dut)
    stream = transmit.random_client(np.random.default_rng(SEED + 1600),
                                    3 * transmit.SF_CLIENT_BYTES)
    tx = TxStream(dut, stream)
    tx_line = TxLine(dut)
    tx.enabled = True
    tx_line.recording = True
    tx_first = tx.position
    s = stim.build_line(0, stim.superframes_needed(blocks), SEED + 1601,
                        sigma=stim.SIGMA_MODERATE)
    results, _ = expect(env, s, 0)
    env.rx.load(s.packed)

    # polling with APB resets cut into writes of INT_ENABLE
    outcomes = []
    value = 0
    for cut in range(8):
        for _ in range(3):
            result = await apb.access(REGS["STATUS"])
            assert result is not None and not result[1], f"STATUS poll: {result}"
        new = 0x10 + cut
        await FallingEdge(dut.i_pclk)
        await apb.setup(REGS["INT_ENABLE"], True, new)
        ended = False
        for k in range(cut):
            await FallingEdge(dut.i_pclk)
            dut.i_penable.value = 1
            if dut.o_pready.value:
                ended = True
                await RisingEdge(dut.i_pclk)
                dut.i_psel.value = 0
                dut.i_penable.value = 0
                break
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 0
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        await ClockCycles(dut.i_pclk, 3)
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1
        await apb.setup(REGS["INT_ENABLE"])
        result = await apb.finish()
        assert result is not None and not result[1], (
            f"access in the first APB cycle after a reset cut at cycle {cut}: {result}")
        assert result[0] in (value, new), (
            f"reset cut at cycle {cut}: INT_ENABLE {result[0]:#x}, expected {value:#x} or {new:#x}")
        if ended:
            assert result[0] == new, f"write ended before the reset at cycle {cut} was lost"
        outcomes.append((cut, "ended" if ended else "applied" if result[0] == new else "absent",
                         result[2]))
        value = result[0]
        await ClockCycles(dut.i_pclk, 20)

    # the core ran on: every block bit-exact and on time, the client stream whole
    await env.run_until(lambda: env.sink.packet_count(0) >= blocks, len(s.packed) * 2,
                        what="apb reset")
    score = compare_channel(0, env.sink.packets[0], results[0].packets)
    if score.errors:
        dump_packets("apb_reset", 0, env.sink.packets[0], results[0].packets)
    assert not score.errors, "; ".join(score.errors[:5])
    assert score.matched >= blocks
    await env.regs.write("INT_ENABLE", 0)
    counters = await assert_no_loss(env, [0])
    values = await rw_values(env.regs)
    assert values["SCALE"] == 0x2020 and values["SYNC"] == sync_value(*FAST_SYNC), values
    tx.enabled = False
    n_sf, carried = check_tx_line(tx_line.samples(), stream[tx_first:tx.position])
    record_result("apb_reset", f"8 APB resets cutting a write at APB cycles 0 to 7: "
                  f"{outcomes}; {score.matched} blocks bit-exact, {n_sf} transmit "
                  f"superframes with {carried} client bytes, counters {counters}")


# ---------------------------------------------------------------------------
# 6 Soft resets of one channel
# ---------------------------------------------------------------------------
def soft_reset_map():
    """2x200G with its last channel reset, or 1x400G in the single-channel build."""
    chmap = 0 if BUILD_NAME == "single" else 1
    chs = channels(chmap)
    return chmap, chs, chs[-1]


class TxClients:
    """Client beats of every channel in calendar order, one beat in each cycle.

    A beat stays on the port until it is taken. Setting `only` limits the
    beats to those channels from the next beat on.
    """

    def __init__(self, dut, chmap, streams):
        from asb_model.params import CALENDAR
        self.dut = dut
        self.order = list(CALENDAR[chmap])
        self.streams = streams
        self.position = {ch: 0 for ch in streams}
        self.accepted = {ch: [] for ch in streams}
        self.only = None
        self.enabled = False
        self.slot = 0
        self.current = None
        self._task = cocotb.start_soon(self._run())

    def _next(self):
        for _ in range(len(self.order)):
            ch = self.order[self.slot]
            self.slot = (self.slot + 1) % len(self.order)
            if self.only is None or ch in self.only:
                return ch
        return None

    async def _run(self):
        d = self.dut
        d.i_tx_tkeep.value = (1 << 160) - 1
        d.i_tx_tlast.value = 0
        while True:
            await FallingEdge(d.i_clk)
            if self.current is None and self.enabled:
                self.current = self._next()
                if self.current is not None:
                    ch = self.current
                    data = self.streams[ch][self.position[ch]:self.position[ch] + 160]
                    d.i_tx_tdata.value = int.from_bytes(data, "little")
                    d.i_tx_tdest.value = ch
            ch = self.current
            valid = ch is not None
            d.i_tx_tvalid.value = int(valid)
            await ReadOnly()
            if valid and d.o_tx_tready.value:
                self.accepted[ch].append((cycle_at_fall(), self.position[ch]))
                self.position[ch] += 160
                self.current = None

    def bytes_from(self, ch, cycle):
        """Bytes of the channel's beats taken in `cycle` or later."""
        first = next((p for c, p in self.accepted[ch] if c >= cycle), self.position[ch])
        return self.streams[ch][first:self.position[ch]]

    def count(self, ch, start, end):
        return sum(1 for c, _ in self.accepted[ch] if start <= c < end)


def check_channel_line(samples, chmap, ch, stream):
    """Whole superframes of one channel on a recorded line, from its first
    marker, equal to the model's with the inferred zero-filled rows.

    Returns (index of the first marker, superframes, client bytes carried).
    """
    first, stride, cycles = decode_tx_line(samples, chmap, ch)
    n_sf = cycles.shape[0] // SF_TICKS
    assert n_sf >= 1, f"channel {ch}: no whole superframe on o_tx_sym"
    underrun, errors, carried = infer_rows(cycles[:n_sf * SF_TICKS], stream, 0)
    assert not errors, f"channel {ch}: rows neither client bytes in order nor zero: {errors[:5]}"
    ctx = transmit.ChannelTx(chmap, ch)
    ctx.push(stream)
    for s in range(n_sf):
        _, expected = ctx.build_superframe(underrun=underrun[s])
        got = samples[first + s * SF_TICKS * stride::stride][:SF_TICKS]
        bad = np.nonzero(np.any(line.map_bits(expected) != got, axis=(1, 2)))[0]
        assert bad.size == 0, (f"channel {ch} superframe {s}: {bad.size} cycles differ, "
                               f"first at {bad[0]}")
    return first, n_sf, carried


def tx_space(dut, ch):
    return (int(dut.o_tx_space.value) >> (4 * ch)) & 0xF


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def tx_soft_reset(dut):
    """Transmit soft reset of one channel under client traffic on every channel:
    its beats are taken and discarded, the beat of the first cycle after the
    release is carried from the channel's next superframe, an APB access in
    the first APB cycle after the release completes, and the other channels'
    lines are unchanged."""
    chmap, chs, target = soft_reset_map()
    env = await bring_up(dut, chmap)
    apb = ApbPort(dut)
    rng = np.random.default_rng(SEED + 1700)
    streams = {ch: transmit.random_client(rng, 3 * transmit.SF_CLIENT_BYTES) for ch in chs}
    tx_line = TxLine(dut)
    tx_line.set_ready(True)
    tx_line.recording = True
    clients = TxClients(dut, chmap, streams)
    clients.enabled = True
    stride = SLOTS // weight(chmap, target)

    # reset in the middle of the first superframe
    await ClockCycles(dut.i_clk, SF_TICKS * stride // 2)
    await FallingEdge(dut.i_pclk)
    set_start = cycle_at_fall()
    await apb.setup(REGS["TX_RST"], True, 1 << target)
    set_done = await apb.finish()
    set_end = sim_cycle()
    assert set_done is not None and not set_done[1], f"TX_RST write: {set_done}"
    await ClockCycles(dut.i_clk, 200)

    # release with only the reset channel's beats offered, one in every cycle
    clients.only = [target]
    release = {}

    async def watch_release():
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if tx_space(dut, target):
                release["cycle"] = cycle_at_fall()
                return

    watcher = cocotb.start_soon(watch_release())
    await FallingEdge(dut.i_pclk)
    await apb.setup(REGS["TX_RST"], True, 0)
    done = await apb.finish()
    done_cycle = sim_cycle()
    await FallingEdge(dut.i_pclk)
    await apb.setup(REGS["TX_RST"])
    first_apb = await apb.finish()
    await ClockCycles(dut.i_clk, 8)
    clients.only = None
    watcher.cancel()

    problems = []
    if done is None or done[1]:
        problems.append(f"release write: {done}")
    if first_apb is None or first_apb[1] or first_apb[0] != 0:
        problems.append(f"access in the first APB cycle after the release: {first_apb}")
    r = release.get("cycle")
    if r is None or r > done_cycle:
        problems.append(f"channel {target} not released by the PREADY of its write "
                        f"(space first nonzero in cycle {r}, PREADY by cycle {done_cycle})")
    elif not clients.count(target, r, r + 1):
        problems.append(f"no beat of channel {target} taken in the first cycle after its "
                        f"release (cycle {r})")
    assert not problems, "; ".join(problems)

    # line long enough for a whole superframe of the channel after its release
    await ClockCycles(dut.i_clk, SF_TICKS * stride + 800 * stride)
    clients.enabled = False
    await ClockCycles(dut.i_clk, 4)
    samples = tx_line.samples()
    cycles = np.array(tx_line.cycles)

    # every other channel carries its stream whole across the reset
    spans = []
    for ch in chs:
        if ch == target:
            continue
        first, n_sf, carried = check_channel_line(samples, chmap, ch, streams[ch])
        spans.append((ch, n_sf, carried))
        assert cycles[first] < set_start, f"channel {ch}: first superframe after the reset"

    # the reset channel starts over with the beat of its first cycle after the release
    after = int(np.searchsorted(cycles, r))
    stream_after = clients.bytes_from(target, r)
    _, n_sf, carried = check_channel_line(samples[after:], chmap, target, stream_after)

    # beats of the reset channel taken while the reset held are discarded and counted
    values = await env.regs.counters(chs, ["TX_DISCARD"])
    low = clients.count(target, set_end, r)
    high = clients.count(target, set_start, r)
    got = values[target]["TX_DISCARD"]
    assert low <= got <= high and low > 0, (
        f"channel {target} TX_DISCARD {got}, {low} to {high} beats taken in its reset")
    others = {ch: values[ch]["TX_DISCARD"] for ch in chs if ch != target}
    assert not any(others.values()), f"TX_DISCARD of other channels {others}"
    record_result("tx_soft_reset", f"{BUILD_NAME} {MAP_NAMES[chmap]}: channel {target} in "
                  f"reset from cycle {set_start}-{set_end} to {r}, {got} beats discarded, "
                  f"a beat taken in cycle {r} and carried from its next superframe "
                  f"({n_sf} superframes, {carried} bytes), first APB access {first_apb}, "
                  f"other channels (channel, superframes, bytes) {spans}")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def rx_soft_reset(dut):
    """Receive soft reset of one channel under line traffic: the release is
    placed a few line cycles ahead of the channel's next marker, the channel
    locks at that marker, an APB access in the first APB cycle after the
    release completes, and every other channel stays bit-exact."""
    chmap, chs, target = soft_reset_map()
    env = await bring_up(dut, chmap)
    apb = ApbPort(dut)
    stride = SLOTS // weight(chmap, target)
    s = stim.build_line(chmap, 3, SEED + 1800, sigma=stim.SIGMA_MODERATE)
    starts = [int(i) for i in np.nonzero((s.meta["ch"] == target) & (s.meta["sf_pos"] == 0))[0]]
    env.rx.load(s.packed)

    # reset in the middle of the channel's first superframe
    await env.run_until(lambda: len(env.rx.sent) >= starts[0] + SF_TICKS * stride // 2,
                        len(s.packed), what="before reset", poll=1)
    await FallingEdge(dut.i_pclk)
    a = len(env.rx.sent)
    await apb.setup(REGS["RX_RST"], True, 1 << target)
    done = await apb.finish()
    assert done is not None and not done[1], f"RX_RST write: {done}"
    latency = len(env.rx.sent) - a

    # only the lock event of the reset channel drives o_irq from here on
    await env.regs.write("INT_ENABLE", 0)
    await env.regs.write("INT_STATUS", 0xFFFFFFFF)
    await env.regs.write("INT_ENABLE", int_bit(target, "LOCK"))
    lock = {}

    async def watch_lock():
        await RisingEdge(dut.o_irq)
        lock["line"] = len(env.rx.sent)

    watcher = cocotb.start_soon(watch_lock())

    # release a few cycles ahead of the channel's next marker
    marker = next(t for t in starts if t > len(env.rx.sent) + 300)
    following = marker + SF_TICKS * stride
    await env.run_until(lambda: len(env.rx.sent) >= marker - latency - 4 * stride,
                        len(s.packed), what="reset held", poll=1)
    await FallingEdge(dut.i_pclk)
    await apb.setup(REGS["RX_RST"], True, 0)
    done = await apb.finish()
    b = len(env.rx.sent)
    await FallingEdge(dut.i_pclk)
    await apb.setup(REGS["RX_RST"])
    first_apb = await apb.finish()
    problems = []
    if done is None or done[1]:
        problems.append(f"release write: {done}")
    if first_apb is None or first_apb[1] or first_apb[0] != 0:
        problems.append(f"access in the first APB cycle after the release: {first_apb}")
    if b >= marker:
        problems.append(f"release at line cycle {b} not ahead of the marker at {marker}")
    assert not problems, "; ".join(problems)

    # The channel locks at that marker, and the other channels deliver bit-exact
    # the blocks of their first superframe, which spans the reset.
    results, _ = expect(env, s, chmap, resets={target: [(a, b)]})
    others = [ch for ch in chs if ch != target]
    need = {ch: required_packets(results[ch].packets, SF_BLOCKS) for ch in others}

    def settled():
        return "line" in lock and all(env.sink.packet_count(ch) >= len(need[ch]) for ch in others)

    await env.run_until(settled, following - b + 4000, what="after release")
    watcher.cancel()
    assert marker <= lock["line"] < following, (
        f"channel {target} locked by line cycle {lock['line']}, not at its marker at {marker} "
        f"(next at {following})")
    for ch in chs:
        score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
        if score.errors:
            dump_packets("rx_soft_reset", ch, env.sink.packets[ch], results[ch].packets)
        assert not score.errors, f"channel {ch}: " + "; ".join(score.errors[:5])
    record_result("rx_soft_reset", f"{BUILD_NAME} {MAP_NAMES[chmap]}: channel {target} in "
                  f"reset from line cycle {a} to {b}, {marker - b} line cycles before its "
                  f"marker, locked by line cycle {lock['line']}, other channels' packets "
                  f"{ {ch: env.sink.packet_count(ch) for ch in others} } bit-exact, first APB "
                  f"access {first_apb}")
