# =============================================================================
# top_tests.py : top-level cocotb tests of asb_top against the model
# =============================================================================

import os
import pickle
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import asb_stim as stim
from asb_env import AsbEnv, record_result, sim_cycle, target_blocks, target_make
from asb_model import channel, framing, line, receive, transmit
from asb_model.chain import RxConfig, RxModel
from asb_model.params import (CALENDAR, MAP_NAMES, SF_TICKS, SLOTS, block_time_cycles,
                              channels, weight)
from asb_regs import ID_VALUE, RESET_VALUES, int_bit, sync_value
from asb_scoreboard import check_beats, compare_channel, required_packets, uncorr_bounds

SEED = int(os.environ.get("ASB_SEED", "1"))
MAPS = [0, 1, 2, 3]
# simulated time after which any test fails, beside the cycle watchdog of each wait
WATCHDOG_NS = 2.5 * (100_000 + 1_000 * target_blocks())
# lock at the first marker, so that a run needs one superframe less
FAST_SYNC = (4, 1, 3)
RESET_SYNC = (4, 2, 3)


# ---------------------------------------------------------------------------
# Shared flows
# ---------------------------------------------------------------------------
async def bring_up(dut, chmap=0, sync=FAST_SYNC, scale=0x20, seed=SEED, tx_monitor=False):
    env = AsbEnv(dut, seed, tx_monitor)
    await env.reset()
    await env.configure(chmap, scale=scale | (scale << 8), sync=sync_value(*sync))
    return env


def expect(env, stimulus, chmap, sync=FAST_SYNC, scale=0x20, resets=None, max_packets=None):
    if max_packets is None:
        max_packets = 16
    results, model = stim.model_expect(stimulus.samples, chmap, env.build, scale, sync, resets,
                                       max_packets)
    return results, model


async def run_and_check(env, stimulus, chmap, blocks, sync=FAST_SYNC, check=None,
                        results=None, slack_cycles=4000, name="rx"):
    """Drive a precomputed line, wait for `blocks` packets per channel, compare."""
    check = channels(chmap) if check is None else check
    if results is None:
        results, _ = expect(env, stimulus, chmap, sync)
    need = {ch: required_packets(results[ch].packets, blocks) for ch in check}
    for ch in check:
        assert len(need[ch]) >= blocks, (
            f"stimulus too short: the model delivers {len(need[ch])} blocks on channel {ch}")
    first_sent = len(env.rx.sent_cycles)
    env.rx.load(stimulus.packed, stimulus.valid)

    def done():
        return all(env.sink.packet_count(ch) >= len(need[ch]) for ch in check)

    await env.run_until(done, len(stimulus.packed) * 2 + slack_cycles, what=name)
    scores = {}
    for ch in check:
        score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
        scores[ch] = score
        if score.errors:
            dump_packets(name, ch, env.sink.packets[ch], results[ch].packets)
        assert not score.errors, f"channel {ch}: " + "; ".join(score.errors[:5])
        assert score.matched >= blocks
    beat_errors = check_beats(env.sink.beats, channels(chmap))
    beat_errors += env.sink.protocol_errors
    assert not beat_errors, "; ".join(beat_errors[:5])
    if stimulus.valid is None and not env.sink.paused:
        late = check_packet_spans(env, chmap, check)
        assert not late, "; ".join(late[:5])
    await check_uncorr_counter(env, check)
    # cycles count from the first valid input cycle, which is exact where the
    # cycle of the load call is not (it follows the APB clock)
    start = env.rx.sent_cycles[first_sent]
    return results, scores, start


def check_packet_spans(env, chmap, chs):
    """Every packet leaves within one block time of its first beat.

    Beats launch at the channel's own ticks, one per tick, so with the line
    never idle and TREADY high a block of 192 beats must end within one block
    time (218 4/7 ticks). A longer span means the egress waited on another
    channel or on a late block event.
    """
    errors = []
    for ch in chs:
        limit = block_time_cycles(chmap, ch) + SLOTS
        for k, pkt in enumerate(env.sink.packets[ch]):
            span = pkt.last_cycle - pkt.first_cycle
            if span > limit:
                errors.append(f"channel {ch} packet {k}: {span} cycles from first to last "
                              f"beat, above one block time ({limit:.0f})")
    return errors


async def check_uncorr_counter(env, chs):
    """UNCORR counts the packets with TUSER delivered by the snapshot.

    The packet still open at the sink counts as in delivery from its first
    beat, so a block whose first beat left before the snapshot but whose last
    had not may be counted or not.
    """
    start, end = await timed_snapshot(env)
    counters = await env.regs.counters(chs, ["UNCORR"], take=False)
    for ch in chs:
        low, high = uncorr_bounds(env.sink.packets[ch], env.sink.open[ch], start, end)
        got = counters[ch]["UNCORR"]
        assert low <= got <= high, (f"channel {ch}: UNCORR {got}, {low} packets with TUSER "
                                    f"delivered before the snapshot (cycles {start} to {end}) "
                                    f"and {high} started by its end")


async def timed_snapshot(env):
    """SNAPSHOT write, with the cycles before its setup phase and after its PREADY."""
    start = sim_cycle()
    await env.regs.snapshot()
    return start, sim_cycle()


def dump_packets(name, ch, received, expected):
    """Received and expected packets of a failing channel, for a case report."""
    path = Path(f"{name}_ch{ch}_packets.pkl")
    with path.open("wb") as f:
        pickle.dump({"received": [(p.data, p.tuser, [b.cycle for b in p.beats])
                                  for p in received],
                     "expected": [(p.data, p.tuser, p.index, p.sf, p.blk, p.optional)
                                  for p in expected]}, f)


async def assert_no_loss(env, chs):
    """Counters that must stay zero for a run to match the model."""
    counters = await env.regs.counters(chs, ["ABANDON", "LATE_REJECT", "EGR_DROP"])
    for ch in chs:
        assert counters[ch]["ABANDON"] == 0, f"channel {ch}: program abandoned"
        assert counters[ch]["LATE_REJECT"] == 0, f"channel {ch}: late rejection"
        assert counters[ch]["EGR_DROP"] == 0, f"channel {ch}: egress packet cut"
    # no abandoned program, late rejection, egress cut or stale operation was flagged
    status = await env.regs.read("INT_STATUS")
    events = ("ABANDON", "LATE_REJECT", "EGR_CUT", "STALE")
    raised = [f"ch{ch} {e}" for ch in chs for e in events if status & int_bit(ch, e)]
    assert not raised, f"INT_STATUS {status:#x}: " + ", ".join(raised)
    return counters


def bit_errors(reference, data):
    if reference is None or len(reference) != len(data):
        return None
    return bin(int.from_bytes(reference, "little") ^ int.from_bytes(data, "little")).count("1")


def transmit_offset(stimulus, packets, ch):
    """Superframe offset from the model's count to the transmitter's.

    The model counts superframes from the first marker it found, so the
    offset taken is the one under which the most packets equal the
    transmitted blocks.
    """
    best = None
    for offset in range(3):
        exact = sum(1 for p in packets if bit_errors(
            stim.client_block(stimulus, ch, p.sf + offset, p.blk), p.data) == 0)
        if exact and (best is None or exact > best[1]):
            best = (offset, exact)
    return None if best is None else best[0]


def paired_packets(received, expected):
    """(received, expected) in delivery order; a missing optional packet is passed over."""
    pairs = []
    k = 0
    for pkt in received:
        while (k < len(expected) and expected[k].optional
               and (pkt.data, pkt.tuser) != (expected[k].data, expected[k].tuser)):
            k += 1
        if k >= len(expected):
            break
        pairs.append((pkt, expected[k]))
        k += 1
    return pairs


def residual_blocks(s, ch, received, expected, unlimited):
    """Residual bit errors of every delivered block of a channel.

    Returns rows of (block index, design bits, design TUSER, model bits,
    model TUSER, unlimited decoder bits), bits counted against the transmitted
    client data, or None where the transmitter's block is not known.
    """
    offset = transmit_offset(s, expected, ch)
    if offset is None:
        return None
    loose = {(p.segment, p.index): p for p in unlimited}
    rows = []
    for pkt, exp in paired_packets(received, expected):
        reference = stim.client_block(s, ch, exp.sf + offset, exp.blk)
        other = loose.get((exp.segment, exp.index))
        rows.append((exp.index, bit_errors(reference, pkt.data), pkt.tuser,
                     bit_errors(reference, exp.data), exp.tuser,
                     None if other is None else bit_errors(reference, other.data)))
    return rows


def unlimited_figure(s, chmap, env, results, name, sync=FAST_SYNC):
    """Residual errors of the design, of the fixed program and of the unlimited
    decoder, block by block.

    A residual bit error in a block delivered without TUSER is a silent error.
    It fails the test when the model's fixed program leaves that block
    error-free, and is otherwise counted and printed. A run where the fixed
    program is error-free and the unlimited decoder is not is reported for the
    known-issues list; it does not fail the test.
    """
    # the unlimited decoder must lock at the same marker as the run, or it
    # decodes other blocks than the fixed program it is compared with
    max_packets = max(len(r.packets) for r in results.values())
    cfg = RxConfig(chmap=chmap, sync_thr=sync[0], sync_lock=sync[1], sync_unlock=sync[2],
                   chase=env.build.get("chase", True), unlimited=True)
    unlimited = RxModel(cfg, max_packets=max_packets).run(s.samples)
    errors = {}
    rows = {}
    for ch in results:
        n = len(results[ch].packets)
        errors[ch] = (stim.residual_errors(s, results[ch].packets, ch),
                      stim.residual_errors(s, unlimited[ch].packets[:n], ch))
        rows[ch] = residual_blocks(s, ch, env.sink.packets[ch], results[ch].packets,
                                   unlimited[ch].packets[:n])
    text = ", ".join(f"ch{ch} fixed {f} unlimited {u}" for ch, (f, u) in errors.items())
    misses = [ch for ch, (f, u) in errors.items() if f == 0 and u]

    # residual errors of delivered blocks, flagged or silent
    unknown = [ch for ch, r in rows.items() if r is None]
    missing = sum(1 for r in rows.values() for row in r or [] if row[1] is None)
    flagged = []
    silent = []
    faults = []
    for ch, r in rows.items():
        for index, design, tuser, model, model_tuser, loose in r or []:
            if design is None or not design:
                continue
            block = (f"ch{ch} B({index}) {design} bits, model {model} bits TUSER "
                     f"{int(model_tuser)}, unlimited {loose}")
            if tuser:
                flagged.append(block)
            elif model == 0:
                faults.append(block)
            else:
                silent.append(block)
    blocks = (f"; delivered blocks with residual errors: {len(flagged)} flagged with TUSER"
              + (f" ({'; '.join(flagged)})" if flagged else "")
              + f", {len(silent) + len(faults)} silent"
              + (f" ({'; '.join(silent + faults)})" if silent or faults else ""))
    if missing:
        blocks += f", {missing} blocks past the transmitted data not counted"
    if unknown:
        blocks += f", channels {unknown} not counted (transmitted blocks not found)"
    record_result(name + " residual", text + (f", UNLIMITED MISS on {misses}" if misses else "")
                  + blocks)
    record_result(name + " silent errors", f"{len(silent) + len(faults)} blocks delivered "
                  f"without TUSER with residual errors, {len(faults)} of them where the model's "
                  f"fixed program is error-free")
    assert not unknown, f"residual errors not counted on channels {unknown}"
    assert not faults, ("silent errors in blocks that the model's fixed program delivers "
                        "error-free: " + "; ".join(faults[:6]))
    return errors


def covers(results, chs):
    total = {}
    for ch in chs:
        for seg in results[ch].stats.values():
            for k, v in seg.items():
                if isinstance(v, (int, np.integer)):
                    total[k] = total.get(k, 0) + int(v)
    return total


# ---------------------------------------------------------------------------
# 1 Smoke
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def smoke_1x400g(dut):
    """Noiseless 1x400G line: registers, lock, delivered blocks bit-exact."""
    blocks = 3
    env = AsbEnv(dut, SEED)
    await env.reset()
    assert await env.regs.read("ID") == ID_VALUE
    for name, value in RESET_VALUES.items():
        got = await env.regs.read(name)
        assert got == value, f"{name} reset value {got:#x}, expected {value:#x}"
    await env.regs.read(0xFFC, error=True)
    await env.configure(0, int_enable=int_bit(0, "LOCK"))
    assert not dut.o_irq.value, "o_irq high before any event"
    s = stim.build_line(0, stim.superframes_needed(blocks, lock=2), SEED)
    results, scores, _ = await run_and_check(env, s, 0, blocks, sync=RESET_SYNC, name="smoke")
    status = await env.regs.read("STATUS")
    assert status & 1, f"STATUS {status:#x}: channel 0 not locked"
    await assert_no_loss(env, [0])

    # lock interrupt, then its W1C clear
    pending = await env.regs.read("INT_STATUS")
    assert pending & int_bit(0, "LOCK"), f"INT_STATUS {pending:#x}: no lock event"
    assert dut.o_irq.value, "o_irq low with an enabled lock event pending"
    await env.regs.write("INT_STATUS", int_bit(0, "LOCK"))
    await ClockCycles(dut.i_clk, 4)
    pending = await env.regs.read("INT_STATUS")
    assert not pending & int_bit(0, "LOCK"), f"INT_STATUS {pending:#x} after W1C"
    assert not dut.o_irq.value, "o_irq high after the lock event was cleared"
    record_result("smoke_1x400g", f"{scores[0].matched} blocks bit-exact, no noise")


# ---------------------------------------------------------------------------
# 2 AWGN at a moderate BER
# ---------------------------------------------------------------------------
async def awgn_flow(dut, chmap, name):
    blocks = 3
    env = await bring_up(dut, chmap)
    rng = np.random.default_rng(SEED + chmap)
    s = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 10 * chmap,
                        sigma=stim.SIGMA_MODERATE, rotation=int(rng.integers(1, 160)),
                        start_cycle=int(rng.integers(0, 400)))
    s.valid = stim.gaps(len(s.packed), 0.03, SEED + 20 + chmap)
    results, scores, _ = await run_and_check(env, s, chmap, blocks, name=name)
    await assert_no_loss(env, channels(chmap))
    cov = covers(results, channels(chmap))
    corr = await corr_figure(env, results, channels(chmap))
    record_result(name, f"{sum(sc.matched for sc in scores.values())} blocks bit-exact, "
                        f"sigma {stim.SIGMA_MODERATE}, 3% idle cycles, {cov.get('flips', 0)} "
                        f"model flips; {corr}")


async def corr_figure(env, results, chs):
    """CORR against the bits the model's decoder changed in the delivered blocks.

    The model counts every changed bit of a block, parity columns included, and
    the specification does not say whether CORR counts the parity columns, so
    the figure is printed and not checked.
    """
    before = sim_cycle()
    counters = await env.regs.counters(chs, ["CORR_LO", "CORR_HI"])
    text = []
    for ch in chs:
        done = [p for p in env.sink.packets[ch] if p.last_cycle < before]
        model = sum(e.toggles for e in results[ch].packets[:len(done)])
        got = counters[ch]["CORR_LO"] | (counters[ch]["CORR_HI"] << 32)
        text.append(f"ch{ch} CORR {got} against {model} model toggles in {len(done)} blocks")
    return ", ".join(text)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def awgn_1x400g(dut):
    await awgn_flow(dut, 0, "awgn_1x400g")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def awgn_4x100g(dut):
    await awgn_flow(dut, 3, "awgn_4x100g")


# ---------------------------------------------------------------------------
# 3 Every map, with symbol rotation and idle input cycles
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=MAPS)
async def every_map(dut, chmap):
    blocks = 2
    env = await bring_up(dut, chmap)
    rng = np.random.default_rng(SEED + 100 + chmap)
    s = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 100 + chmap,
                        sigma=stim.SIGMA_MODERATE, rotation=int(rng.integers(0, 160)),
                        start_cycle=int(rng.integers(0, 2000)))
    s.valid = stim.gaps(len(s.packed), 0.03, SEED + chmap)
    results, scores, _ = await run_and_check(env, s, chmap, blocks, name=f"map{chmap}")
    await assert_no_loss(env, channels(chmap))
    status = await env.regs.read("STATUS")
    for ch in channels(chmap):
        assert (status >> ch) & 1, f"channel {ch} not locked, STATUS {status:#x}"
    record_result(f"every_map[{MAP_NAMES[chmap]}]",
                  f"{sum(sc.matched for sc in scores.values())} blocks bit-exact with 3% idle cycles")


# ---------------------------------------------------------------------------
# 4 Transmit
# ---------------------------------------------------------------------------
def client_streams(chmap, nbytes, seed):
    rng = np.random.default_rng(seed)
    return {ch: transmit.random_client(rng, nbytes) for ch in channels(chmap)}


async def feed_tx(env, streams, chmap, beats_per_channel):
    """Send beats round robin by weight, one beat per frame (TLAST is ignored)."""
    from cocotbext.axi import AxiStreamFrame
    order = [c for c in CALENDAR[chmap]]
    pos = {ch: 0 for ch in streams}
    for _ in range(beats_per_channel):
        for ch in order:
            data = streams[ch][pos[ch]:pos[ch] + 160]
            pos[ch] += 160
            if data:
                await env.source.send(AxiStreamFrame(data, tdest=ch))


def decode_tx_line(samples, chmap, ch):
    """Channel cycles of a recorded clean transmit line, from its first marker.

    Returns (first cycle index, channel cycle stride, cycles (n, 1280) bits).
    """
    bits = line.hard_bits(samples)
    stride = SLOTS // weight(chmap, ch)
    for c in range(min(bits.shape[0], 4 * SF_TICKS)):
        if receive.marker_check(bits[c], chmap, 0) == ch:
            return c, stride, bits[c::stride]
    raise AssertionError(f"no marker of channel {ch} on o_tx_sym")


def infer_rows(cycles, stream, offset):
    """Client bytes of each transmitted row: exact next bytes, or zero (underrun)."""
    from asb_model.params import GRP_TICKS, HAM_K, HAM_WORDS, ROW_BITS, SF_ROWS
    from asb_model import scrambler
    n_sf = cycles.shape[0] // SF_TICKS
    words = cycles[:n_sf * SF_TICKS].reshape(-1, GRP_TICKS, HAM_WORDS, 128)[..., :HAM_K]
    rows = line.deinterleave(words).reshape(n_sf, SF_ROWS, ROW_BITS)
    underrun = np.zeros((n_sf, SF_ROWS), dtype=bool)
    errors = []
    scr = scrambler.table()
    for s in range(n_sf):
        for r in range(SF_ROWS):
            blk, brow = divmod(r, 510)
            mask = framing.CLIENT_MASK[blk, brow]
            data = framing.bits_to_bytes(rows[s, r, :480][mask] ^ scr[r][mask])
            want = stream[offset:offset + len(data)]
            if data == want:
                offset += len(data)
            elif not any(data):
                underrun[s, r] = True
            else:
                errors.append((s, r))
    return underrun, errors, offset


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=[0, 3])
async def tx_line(dut, chmap):
    """Client stream through the transmit path, o_tx_sym equal to the model's line."""
    superframes = 2
    env = await bring_up(dut, chmap, tx_monitor=True)
    per_ch_bytes = superframes * transmit.SF_CLIENT_BYTES + 4000
    streams = client_streams(chmap, per_ch_bytes, SEED + 200 + chmap)
    beats = per_ch_bytes // 160
    feeder = cocotb.start_soon(feed_tx(env, streams, chmap, beats))
    need = stim.cycles_for(chmap, superframes) + 4 * SF_TICKS // min(
        weight(chmap, c) for c in channels(chmap))
    await env.run_until(lambda: len(env.tx_mon.values) >= need, need * 2, what="tx")
    feeder.cancel()
    samples = env.tx_mon.samples()
    total_underruns = 0
    for ch in channels(chmap):
        first, stride, cyc = decode_tx_line(samples, chmap, ch)
        if weight(chmap, ch) < 4:
            slot = first % SLOTS
            assert CALENDAR[chmap][slot] == ch and slot == CALENDAR[chmap].index(ch), (
                f"channel {ch} superframe starts in slot {slot}")
        underrun, errors, _ = infer_rows(cyc[:superframes * SF_TICKS], streams[ch], 0)
        assert not errors, f"channel {ch}: rows neither client bytes nor zero: {errors[:5]}"
        ctx = transmit.ChannelTx(chmap, ch)
        ctx.push(streams[ch])
        for s in range(superframes):
            _, expected = ctx.build_superframe(underrun=underrun[s])
            got = cyc[s * SF_TICKS:(s + 1) * SF_TICKS]
            exp_sym = line.map_bits(expected)
            got_sym = samples[first + s * SF_TICKS * stride::stride][:SF_TICKS]
            bad = np.nonzero(np.any(exp_sym != got_sym, axis=(1, 2)))[0]
            assert bad.size == 0, (f"channel {ch} superframe {s}: {bad.size} cycles differ, "
                                   f"first at sf_pos {bad[0]}")
        total_underruns += int(underrun.sum())
    counters = await env.regs.counters(channels(chmap), ["TX_UNDERRUN", "TX_DISCARD"])
    for ch in channels(chmap):
        assert counters[ch]["TX_DISCARD"] == 0
    record_result(f"tx_line[{MAP_NAMES[chmap]}]",
                  f"{superframes} superframes per channel bit-exact on o_tx_sym, "
                  f"{total_underruns} zero-filled rows inferred")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def loopback(dut):
    """Transmit path into AWGN into the receive path, 1x400G."""
    blocks = 2
    env = await bring_up(dut, 0, tx_monitor=True)
    superframes = stim.superframes_needed(blocks)
    nbytes = (superframes + 2) * transmit.SF_CLIENT_BYTES
    streams = client_streams(0, nbytes, SEED + 300)
    feeder = cocotb.start_soon(feed_tx(env, streams, 0, nbytes // 160))
    rng = np.random.default_rng(SEED + 301)
    sent = 0

    async def loop():
        nonlocal sent
        while True:
            await ClockCycles(dut.i_clk, 1)
            while sent < len(env.tx_mon.values):
                v = env.tx_mon.values[sent]
                noisy = channel.awgn(line.unpack_cycle(v), stim.SIGMA_MODERATE,
                                     int(rng.integers(1 << 31)))
                env.rx.load(line.pack_cycles(noisy[None]))
                sent += 1

    looper = cocotb.start_soon(loop())
    need_cycles = (superframes + 1) * SF_TICKS + 2000

    # the model decodes whole superframes, and the first marker on o_tx_sym may come
    # up to a superframe after reset, so the line runs on past the packets
    def done():
        return (env.sink.packet_count(0) >= blocks
                and len(env.rx.sent) >= (superframes + 1) * SF_TICKS)

    await env.run_until(done, need_cycles * 2, what="loopback")
    feeder.cancel()
    looper.cancel()
    received = env.rx.sent_samples()
    results, _ = expect(env, stim.LineStimulus(0, received, None, None, None), 0)
    # packets past the model's last whole superframe are not compared
    got = env.sink.packets[0][:len(results[0].packets)]
    score = compare_channel(0, got, results[0].packets)
    if score.errors:
        dump_packets("loopback", 0, env.sink.packets[0], results[0].packets)
    assert not score.errors, "; ".join(score.errors[:5])
    assert score.matched >= blocks, f"{score.matched} blocks matched, {blocks} needed"
    # the clean transmit line gives the client data the receive path must deliver
    clean = env.tx_mon.samples()
    clean_results, _ = expect(env, stim.LineStimulus(0, clean, None, None, None), 0)
    clean_data = {(p.sf, p.blk): p.data for p in clean_results[0].packets}
    delivered = [p for p in results[0].packets[:score.matched] if not p.tuser]
    wrong = [p for p in delivered if clean_data.get((p.sf, p.blk)) not in (None, p.data)]
    assert not wrong, f"{len(wrong)} blocks delivered without TUSER differ from the transmit data"
    record_result("loopback", f"{score.matched} blocks bit-exact through tx, AWGN and rx")


# ---------------------------------------------------------------------------
# 5 Corner cases
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def window_edges(dut):
    """Near-threshold 1x400G: corrections into the oldest block as it leaves and
    bits flipped by two passes, both seen in the model's decisions."""
    blocks = 4
    env = await bring_up(dut, 0)
    s = stim.build_line(0, stim.superframes_needed(blocks), SEED + 400,
                        sigma=stim.SIGMA_FULL_BUDGET, clean_markers=True)
    results, scores, _ = await run_and_check(env, s, 0, blocks, name="window_edges")
    await assert_no_loss(env, [0])
    unlimited_figure(s, 0, env, results, "window_edges")
    cov = covers(results, [0])
    assert cov["tail_flip"] > 0, "no correction into the oldest block"
    assert cov["double_flip"] > 0 or cov["tail_flip_last_pass"] > 0, "corner not reached"
    record_result("window_edges", f"tail flips {cov['tail_flip']} (last pass "
                  f"{cov['tail_flip_last_pass']}), bits flipped twice {cov['double_flip']}, "
                  f"rejections G1 {cov['reject_g1']} G2 {cov['reject_g2']}")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def marker_corruption(dut):
    """Corrupted markers in PRESYNC (lock retried) and in LOCKED (tolerated)."""
    blocks = 2
    env = await bring_up(dut, 0, sync=RESET_SYNC)
    s = stim.build_line(0, stim.superframes_needed(blocks, lock=2) + 3, SEED + 500,
                        sigma=stim.SIGMA_MODERATE)
    starts = np.nonzero(s.meta["sf_pos"] == 0)[0]
    # superframe 1 fails PRESYNC, superframe 5 is missed once while locked
    for k in (1, 5):
        s.samples = channel.corrupt_marker(s.samples, int(starts[k]), 9, SEED + k)
    s.packed = line.pack_cycles(s.samples)
    results, _ = expect(env, s, 0, sync=RESET_SYNC)
    kinds = [e.kind for e in results[0].events]
    assert kinds[:4] == ["presync", "hunt", "presync", "lock"], kinds
    results, scores, _ = await run_and_check(env, s, 0, blocks, sync=RESET_SYNC,
                                             results=results, name="marker")
    st = await env.regs.read("INT_STATUS")
    assert not st & int_bit(0, "LOF"), "loss of frame on a single missed marker"
    record_result("marker_corruption", f"lock events {kinds}, {scores[0].matched} blocks bit-exact")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def saturated_burst(dut):
    """Saturated-LLR bursts on channel 1 of 1x200G+2x100G; every channel bit-exact."""
    blocks = 2
    chmap = 2
    env = await bring_up(dut, chmap)
    s = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 600,
                        sigma=stim.SIGMA_MODERATE)
    own = np.nonzero(s.meta["ch"] == 1)[0]
    # bursts of 70 symbols in five cycles of channel 1, in the superframe after lock
    bursts = own[SF_TICKS + 300:SF_TICKS + 340:8]
    assert len(bursts) == 5, "line too short for the bursts"
    for k, c in enumerate(bursts):
        s.samples = channel.saturate_burst(s.samples, int(c), 40, 70, SEED + k)
    s.packed = line.pack_cycles(s.samples)
    results, scores, _ = await run_and_check(env, s, chmap, blocks, name="burst")
    await assert_no_loss(env, [0, 2])
    record_result("saturated_burst", f"{sum(sc.matched for sc in scores.values())} blocks "
                  f"bit-exact, channel 1 TUSER blocks {scores[1].tuser}")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def rx_reset_one_channel(dut):
    """Receive soft reset of channel 1 of 2x200G in mid-packet: the open packet is
    closed by one TLAST and TUSER beat, the channel relocks, channel 0 is unchanged."""
    blocks = 2
    chmap, target = 1, 1
    env = await bring_up(dut, chmap)
    s = stim.build_line(chmap, stim.superframes_needed(blocks) + 2, SEED + 700,
                        sigma=stim.SIGMA_MODERATE)
    env.rx.load(s.packed)
    await env.run_until(lambda: env.sink.packet_count(target) >= 1 and
                        len(env.sink.open[target]) >= 40, len(s.packed), what="reset", poll=1)
    a = len(env.rx.sent)
    open_beats = len(env.sink.open[target])
    write_start = sim_cycle()
    await env.regs.write("RX_RST", 1 << target)
    write_cycle = sim_cycle()
    await ClockCycles(dut.i_clk, 300)
    await env.regs.write("RX_RST", 0)
    b = len(env.rx.sent)
    results, _ = expect(env, s, chmap, resets={target: [(a, b)]})
    need = {ch: required_packets(results[ch].packets, blocks) for ch in channels(chmap)}

    def done():
        return all(env.sink.packet_count(ch) >= len(need[ch]) + (1 if ch == target else 0)
                   for ch in channels(chmap))

    await env.run_until(done, len(s.packed) * 2, what="after reset")
    for ch in channels(chmap):
        score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
        if score.errors:
            dump_packets("rx_reset", ch, env.sink.packets[ch], results[ch].packets)
        assert not score.errors, f"channel {ch}: " + "; ".join(score.errors[:5])
    assert len(results[target].segments) == 2, results[target].segments
    # the packet open at the reset ends with exactly one beat after it
    # (the reset lands in the core during the APB write, between write_start and write_cycle)
    cut = [p for p in env.sink.packets[target]
           if p.first_cycle < write_start <= p.last_cycle]
    assert len(cut) == 1, f"{len(cut)} packets of channel {target} span the reset"
    closing = cut[0].beats[-1]
    late = [bt for bt in cut[0].beats if bt.cycle > write_cycle]
    assert closing.user and len(cut[0].beats) < 192, (
        f"packet open at the reset (cycles {write_start}-{write_cycle}, {open_beats} beats "
        f"out) has {len(cut[0].beats)} beats, last TUSER {int(closing.user)}")
    assert len(late) <= 1 and closing.cycle - write_cycle <= 32, (
        f"packet open at the reset ends {closing.cycle - write_cycle} cycles after the "
        f"write with {len(late)} beats after it")
    record_result("rx_reset_one_channel",
                  f"channel {target} cut after {len(cut[0].beats) - 1} beats, closed "
                  f"{closing.cycle - write_cycle} cycles after the reset, segments "
                  f"{results[target].segments}, channel 0 bit-exact")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def backpressure(dut):
    """TREADY low: short stalls absorbed by the output FIFO, a long stall cuts a
    packet with one TLAST and TUSER beat, may drop the next one whole, and
    counts both."""
    env = await bring_up(dut, 0)
    s = stim.build_line(0, stim.superframes_needed(5), SEED + 1100)
    results, _ = expect(env, s, 0)
    expected = [p for p in results[0].packets if not p.optional]
    rng = np.random.default_rng(SEED + 1101)
    mode = {"stall": False}

    async def drive_ready():
        # about 5% of cycles low in runs of up to 6, below the 12% the line leaves
        while True:
            if mode["stall"]:
                env.sink.pause = True
                await ClockCycles(dut.i_clk, 1)
                continue
            env.sink.pause = False
            await ClockCycles(dut.i_clk, int(rng.integers(40, 120)))
            env.sink.pause = True
            await ClockCycles(dut.i_clk, int(rng.integers(1, 7)))

    ready = cocotb.start_soon(drive_ready())
    env.rx.load(s.packed)
    await env.run_until(lambda: env.sink.packet_count(0) >= 2, len(s.packed), what="short stalls")
    counters = await env.regs.counters([0], ["EGR_DROP"])
    assert counters[0]["EGR_DROP"] == 0, "packet cut by short stalls"
    # a stall of one block time in the middle of a packet
    await ClockCycles(dut.i_clk, 60)
    n_before = env.sink.packet_count(0)
    mode["stall"] = True
    stall_start = sim_cycle()
    await ClockCycles(dut.i_clk, 220)
    mode["stall"] = False
    stall_end = sim_cycle()
    await env.run_until(lambda: env.sink.packet_count(0) >= n_before + 4, len(s.packed),
                        what="after stall")
    ready.cancel()
    env.sink.pause = False
    received = env.sink.packets[0]
    errors = []
    cut = 0
    whole = 0
    k_exp = 0
    for k, pkt in enumerate(received):
        # a packet none of whose beats entered the full FIFO is dropped whole
        # (Specification, Readout and egress), so the stream skips a block
        while (k_exp + 1 < len(expected) and (pkt.data, pkt.tuser) != (expected[k_exp].data,
               expected[k_exp].tuser) and pkt.first_cycle > stall_start
               and (pkt.data, pkt.tuser) == (expected[k_exp + 1].data, expected[k_exp + 1].tuser)
               and whole + cut < 4):
            whole += 1
            k_exp += 1
        if k_exp >= len(expected):
            errors.append(f"packet {k}: beyond the model's {len(expected)} packets")
            break
        exp = expected[k_exp]
        k_exp += 1
        if pkt.data == exp.data and pkt.tuser == exp.tuser:
            continue
        body = b"".join(b.data for b in pkt.beats[:-1])
        in_stall = pkt.first_cycle <= stall_end and pkt.last_cycle >= stall_start
        if in_stall and pkt.tuser and pkt.beats[-1].user and exp.data.startswith(body):
            cut += 1
            continue
        errors.append(f"packet {k} (cycles {pkt.first_cycle}-{pkt.last_cycle}): "
                      f"{_describe_short(pkt, exp)}")
    counters = await env.regs.counters([0], ["EGR_DROP"])
    status = await env.regs.read("INT_STATUS")
    record_result("backpressure", f"{len(received)} packets, {cut} cut and {whole} dropped whole "
                  f"by a {stall_end - stall_start}-cycle stall (cycles {stall_start}-{stall_end}), "
                  f"EGR_DROP {counters[0]['EGR_DROP']}, INT_STATUS {status:#x}")
    if errors:
        dump_packets("backpressure", 0, received, results[0].packets)
    assert not errors, "; ".join(errors[:5])
    assert cut >= 1, "a stall of one block time cut no packet"
    assert counters[0]["EGR_DROP"] == cut + whole, (
        f"EGR_DROP {counters[0]['EGR_DROP']}, {cut} packets cut and {whole} dropped whole")
    assert status & int_bit(0, "EGR_CUT"), f"INT_STATUS {status:#x}: no egress cut event"


def _describe_short(pkt, exp):
    n = min(len(pkt.data), len(exp.data))
    first = next((i for i in range(n) if pkt.data[i] != exp.data[i]), n)
    return (f"{len(pkt.data)} bytes TUSER {int(pkt.tuser)}, expected {len(exp.data)} bytes "
            f"TUSER {int(exp.tuser)}, first difference at byte {first}")


# ---------------------------------------------------------------------------
# 6 Targets
# ---------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=MAPS)
async def target_zero_drops(dut, chmap):
    """All channels at the full-budget BER: every block delivered and bit-exact."""
    blocks = target_blocks()
    env = await bring_up(dut, chmap)
    s = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 800 + chmap,
                        sigma=stim.SIGMA_FULL_BUDGET, clean_markers=True)
    results, _ = expect(env, s, chmap, max_packets=blocks + 6)
    results, scores, _ = await run_and_check(env, s, chmap, blocks, results=results,
                                             name=f"drops{chmap}")
    losses = await env.regs.counters(channels(chmap), ["LATE_REJECT", "ABANDON"])
    record_result(f"target_zero_drops[{MAP_NAMES[chmap]}] counters",
                  ", ".join(f"ch{ch} LATE_REJECT {losses[ch]['LATE_REJECT']} "
                            f"ABANDON {losses[ch]['ABANDON']}" for ch in channels(chmap)))
    await assert_no_loss(env, channels(chmap))
    unlimited_figure(s, chmap, env, results, f"target_zero_drops[{MAP_NAMES[chmap]}]")
    total = sum(sc.matched for sc in scores.values())
    record_result(f"target_zero_drops[{MAP_NAMES[chmap]}]",
                  f"{total} blocks over {len(scores)} channels, 0 dropped, 0 abandoned, "
                  f"sigma {stim.SIGMA_FULL_BUDGET}, {blocks} blocks per channel "
                  f"({target_make()})")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def uncorr_snapshot(dut):
    """2x200G at the full-budget BER: snapshots taken back to back while the
    first packets leave, every UNCORR within the model's TUSER packets
    delivered by the snapshot, and at least one snapshot before, during and
    after a packet with TUSER."""
    chmap = 1
    blocks = 3
    chs = channels(chmap)
    env = await bring_up(dut, chmap)
    s = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 1500,
                        sigma=stim.SIGMA_FULL_BUDGET, clean_markers=True)
    results, _ = expect(env, s, chmap, max_packets=blocks + 6)
    for ch in chs:
        flags = [int(p.tuser) for p in results[ch].packets[:blocks]]
        assert any(flags), f"channel {ch}: model TUSER {flags}, no uncorrectable block"
    env.rx.load(s.packed)

    # snapshots back to back until every channel has delivered its blocks
    snaps = []
    limit = sim_cycle() + len(s.packed) * 2 + 4000
    while not all(env.sink.packet_count(ch) >= blocks for ch in chs):
        assert sim_cycle() < limit, "snapshot loop: watchdog"
        start, end = await timed_snapshot(env)
        values = await env.regs.counters(chs, ["UNCORR"], take=False)
        snaps.append((start, end, {ch: values[ch]["UNCORR"] for ch in chs}))

    # packets against the model
    for ch in chs:
        score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
        if score.errors:
            dump_packets("uncorr_snapshot", ch, env.sink.packets[ch], results[ch].packets)
        assert not score.errors, f"channel {ch}: " + "; ".join(score.errors[:5])
    await assert_no_loss(env, chs)

    # each snapshot against the packets delivered around it, TUSER from the model
    errors = []
    seen = {"before": 0, "during": 0, "after": 0}
    counted = {"first": 0, "last": 0}
    for ch in chs:
        expected = results[ch].packets
        spans = [(p.first_cycle, p.last_cycle) for p in env.sink.packets[ch]]
        open_beats = env.sink.open[ch]
        if open_beats:
            spans.append((open_beats[0].cycle, None))
        assert len(spans) <= len(expected), f"channel {ch}: packets beyond the model's"
        if open_beats and any(b.user != expected[len(spans) - 1].tuser for b in open_beats):
            errors.append(f"channel {ch}: TUSER of the open packet differs from the model")
        flagged = [span for k, span in enumerate(spans) if expected[k].tuser]
        for start, end, value in snaps:
            low = sum(1 for _, last in flagged if last is not None and last < start)
            high = sum(1 for first, _ in flagged if first <= end)
            seen["after"] += low
            seen["during"] += high - low
            seen["before"] += len(flagged) - high
            if not low <= value[ch] <= high:
                errors.append(f"channel {ch}: UNCORR {value[ch]} at the snapshot of cycles "
                              f"{start} to {end}, {low} to {high} expected")
            elif high > low:
                counted["first" if value[ch] == high else "last"] += 1
    record_result("uncorr_snapshot", f"{MAP_NAMES[chmap]}: {len(snaps)} snapshots over "
                  f"{blocks} blocks per channel; snapshots before, during and after a "
                  f"packet with TUSER {seen['before']}, {seen['during']}, {seen['after']}; "
                  f"a packet in delivery counted {counted['first']} times and not counted "
                  f"{counted['last']} times")
    assert not errors, "; ".join(errors[:5])
    for where, count in seen.items():
        assert count, f"no snapshot {where} a packet with TUSER"


async def isolation_run(env, s, chmap, blocks, check, sync, results):
    env.sink.clear_packets()
    results, scores, start = await run_and_check(env, s, chmap, blocks, sync=sync, check=check,
                                                 results=results, name="isolation")
    out = {}
    for ch in check:
        out[ch] = [(b.cycle - start, b.data, b.last, b.user)
                   for b in env.sink.beats if b.dest == ch]
    return out, start


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(chmap=[1, 3])
async def target_isolation(dut, chmap):
    """A neighbour in loss of frame or at twice threshold BER changes neither the
    output nor the beat timing of the other channels."""
    blocks = 2
    neighbour = 1
    sync = (4, 1, 1)                  # one missed marker is a loss of frame
    others = [ch for ch in channels(chmap) if ch != neighbour]
    base = stim.build_line(chmap, stim.superframes_needed(blocks), SEED + 900,
                           sigma=stim.SIGMA_MODERATE)
    own = np.nonzero(base.meta["ch"] == neighbour)[0]
    runs = {}
    variants = ["clean", "lof", "twice_threshold"]
    env = None
    for variant in variants:
        s = stim.LineStimulus(chmap, base.samples.copy(), base.clean, base.meta, base.tx)
        if variant == "lof":
            # after lock the neighbour's cycles turn into noise
            lost = own[SF_TICKS // 2:]
            rng = np.random.default_rng(SEED + 901)
            s.samples[lost] = rng.integers(-128, 128, s.samples[lost].shape).astype(np.int8)
        elif variant == "twice_threshold":
            s.samples[own] = channel.awgn(base.clean[own], stim.SIGMA_TWICE_THRESHOLD, SEED + 902)
            marks = own[base.meta["sf_pos"][own] == 0]
            s.samples = channel.keep_clean(s.samples, base.clean, marks, channel.marker_symbols())
        s.packed = line.pack_cycles(s.samples)
        if env is None:
            env = await bring_up(dut, chmap, sync=sync)
        else:
            env.rx.clear()
            await env.reset()
            await env.configure(chmap, sync=sync_value(*sync))
        results, _ = expect(env, s, chmap, sync=sync)
        if variant == "lof":
            assert any(e.kind == "lof" for e in results[neighbour].events)
        runs[variant], _ = await isolation_run(env, s, chmap, blocks, others, sync, results)
        status = await env.regs.read("INT_STATUS")
        lof = bool(status & int_bit(neighbour, "LOF"))
        assert lof == (variant == "lof"), (
            f"{variant}: INT_STATUS {status:#x}, neighbour loss of frame {int(lof)}")
    diffs = []
    for variant in variants[1:]:
        for ch in others:
            a = runs["clean"][ch]
            b = runs[variant][ch]
            n = min(len(a), len(b))
            if a[:n] != b[:n]:
                k = next(i for i in range(n) if a[i] != b[i])
                diffs.append(f"{variant}: channel {ch} beat {k} differs "
                             f"(cycle {a[k][0]} against {b[k][0]})")
    assert not diffs, "; ".join(diffs)
    beats = sum(min(len(runs[v][ch]) for v in variants) for ch in others)
    record_result("target_isolation", f"{MAP_NAMES[chmap]}: {beats} beats of channels {others} "
                  f"identical in data and cycle with neighbour {neighbour} clean, in loss of "
                  f"frame and at twice threshold BER ({target_make()})")


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def target_fairness(dut):
    """All channels saturated: granted slots within 3% of the weight share over
    eight block times, from SLOT_USED snapshots."""
    chmap = int(os.environ.get("ASB_FAIR_MAP", "2"))
    env = await bring_up(dut, chmap)
    s = stim.build_line(chmap, 3, SEED + 1000, sigma=stim.SIGMA_SATURATE, clean_markers=True)
    env.rx.load(s.packed)
    # Every channel locks at its first marker, within the first four cycles of the
    # line. Waiting six blocks of the slowest channel makes all five window groups
    # decodable, so every channel runs full programs.
    slowest = max(block_time_cycles(chmap, ch) for ch in channels(chmap))
    await ClockCycles(dut.i_clk, int(6 * slowest))
    status = await env.regs.read("STATUS")
    for ch in channels(chmap):
        assert (status >> ch) & 1, f"channel {ch} not locked, STATUS {status:#x}"
    # a snapshot every half block time of the slowest channel, windows of eight
    # block times sliding by half a block
    step = int(round(slowest / 2))
    span = 16
    n_windows = 4
    snaps = []
    t0 = sim_cycle()
    for i in range(span + n_windows):
        await ClockCycles(dut.i_clk, max(1, t0 + i * step - sim_cycle()))
        snaps.append(await env.regs.counters(channels(chmap), ["SLOT_USED"]))
    worst = 0.0
    worst_figures = []
    for w in range(len(snaps) - span):
        used = {ch: (snaps[w + span][ch]["SLOT_USED"] - snaps[w][ch]["SLOT_USED"]) & 0xFFFFFFFF
                for ch in channels(chmap)}
        total = sum(used.values())
        assert total > 0, f"window {w}: no pool cycle used"
        figures = []
        window_worst = 0.0
        for ch in channels(chmap):
            share = used[ch] / total
            target = weight(chmap, ch) / SLOTS
            window_worst = max(window_worst, abs(share - target) / target)
            figures.append(f"ch{ch} {share:.4f} of {target:.2f}")
        if window_worst >= worst:
            worst, worst_figures = window_worst, figures
    losses = await env.regs.counters(channels(chmap), ["ABANDON", "LATE_REJECT", "SLOT_LENT",
                                                        "SLOT_BORROWED"], take=False)
    record_result("target_fairness", f"{MAP_NAMES[chmap]}, {n_windows} windows of 8 block "
                  f"times ({span * step} cycles), worst: " + ", ".join(worst_figures)
                  + f", deviation {100 * worst:.2f}% of the weight share ({target_make()}); "
                  f"counters at the last snapshot {losses}")
    assert worst <= 0.03, f"share deviation {100 * worst:.2f}% above 3%"
