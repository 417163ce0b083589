# =============================================================================
# fault_tests.py : transmit underrun and late rejection at the top level
# =============================================================================

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import asb_stim as stim
from asb_env import record_result, sim_cycle, target_make
from asb_model import channel, line, transmit
from asb_model.params import (BLK_ROWS, MAP_NAMES, SF_BLOCKS, SF_TICKS, SLOTS, channels,
                              weight)
from asb_regs import COUNTERS, int_bit, sync_value
from asb_scoreboard import check_beats, compare_channel, required_packets
from target_tests import (LATE_REJECT, Loopback, TxClients, beat_record, check_channel_line,
                          exact_or_flagged, first_difference, own_cycles, read_counters)
from top_tests import FAST_SYNC, WATCHDOG_NS, bring_up, dump_packets, expect

SEED = int(os.environ.get("ASB_SEED", "1"))

# -----------------------------------------------------------------------------
# Transmit underrun
# -----------------------------------------------------------------------------
UNDERRUN_MAP    = 1
LAGGING         = 1
UNDERRUN_SF     = 3              # whole superframes of the slowest channel on the line
LAG_START_SF    = 1.3            # superframes of the line before the client stops
LAG_CYCLES      = 800

# -----------------------------------------------------------------------------
# Late rejection
# -----------------------------------------------------------------------------
LATE_MAP        = 1
LATE_TARGET     = 1
LATE_BLOCKS     = 8
LATE_VARIANTS   = ["clean", "chain", "bursts"]
CHAIN_WIDTH     = 486            # tail codewords of the drain chain, 3 x 3 x 3 x 3 x 6
BANK_ROWS       = list(range(0, BLK_ROWS, 48))


async def underrun_run(env, chmap, streams, lag):
    """One run from a core reset: clients, transmit line and loopback."""
    env.rx.clear()
    env.tx_mon.values.clear()
    env.tx_mon.cycles.clear()
    await env.reset()
    events = sum(int_bit(ch, "TX_UNDERRUN") for ch in channels(chmap))
    await env.configure(chmap, sync=sync_value(*FAST_SYNC), int_enable=events)
    env.sink.clear_packets()
    env.tx_mon.enabled = True
    clients = TxClients(env.dut, streams, channels(chmap))
    looper = Loopback(env)
    per = SLOTS // min(weight(chmap, ch) for ch in channels(chmap))

    # rows zero-filled before the first client beats are left out of the figures
    lag_at = int(LAG_START_SF * SF_TICKS * per)
    await env.run_until(lambda: len(env.tx_mon.values) >= lag_at, 2 * lag_at, what="before lag")
    await env.regs.write("INT_STATUS", 0xFFFFFFFF)
    cleared = await env.regs.read("INT_STATUS")
    base = await read_counters(env, channels(chmap), {"TX_UNDERRUN": COUNTERS["TX_UNDERRUN"]})
    if lag:
        clients.active[LAGGING] = False
        await ClockCycles(env.dut.i_clk, LAG_CYCLES)
        clients.active[LAGGING] = True

    # counters and events are read while the clients still run, because the
    # buffers run dry once they stop
    total = (UNDERRUN_SF + 1) * SF_TICKS * per + 2000
    await env.run_until(lambda: len(env.tx_mon.values) >= total, 2 * total, what="underrun")
    after = await read_counters(env, channels(chmap), {"TX_UNDERRUN": COUNTERS["TX_UNDERRUN"],
                                                        "TX_DISCARD": COUNTERS["TX_DISCARD"],
                                                        "UNCORR": COUNTERS["UNCORR"]})
    status = await env.regs.read("INT_STATUS")
    irq = int(env.dut.o_irq.value)
    clients.stop()
    looper.stop()
    env.tx_mon.enabled = False
    return {
        "samples": env.tx_mon.samples(),
        "received": env.rx.sent_samples(),
        "packets": {ch: list(env.sink.packets[ch]) for ch in channels(chmap)},
        "beats": list(env.sink.beats),
        "protocol": list(env.sink.protocol_errors),
        "underruns": {ch: (after[ch]["TX_UNDERRUN"] - base[ch]["TX_UNDERRUN"]) & 0xFFFFFFFF
                      for ch in channels(chmap)},
        "discards": {ch: after[ch]["TX_DISCARD"] for ch in channels(chmap)},
        "uncorr": {ch: after[ch]["UNCORR"] for ch in channels(chmap)},
        "status": status,
        "cleared": cleared,
        "irq": irq,
        "sent": dict(clients.position),
    }


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def tx_underrun(dut):
    """One client of 2x200G stops for a while: its rows are zero-filled and
    counted with an interrupt, the other channel's line is the same as in a
    run where every client keeps up, and the noiseless loopback delivers
    both channels as the model does, with no block flagged."""
    chmap = UNDERRUN_MAP
    others = [ch for ch in channels(chmap) if ch != LAGGING]
    nbytes = (UNDERRUN_SF + 2) * transmit.SF_CLIENT_BYTES
    rng = np.random.default_rng(SEED + 2000)
    streams = {ch: transmit.random_client(rng, nbytes) for ch in channels(chmap)}
    env = await bring_up(dut, chmap, tx_monitor=False)
    runs = {}
    for variant in ("keeps_up", "falls_behind"):
        runs[variant] = await underrun_run(env, chmap, streams, variant == "falls_behind")

    errors = []
    figures = {}
    for variant, run in runs.items():
        # transmit line against the model, zero rows inferred
        lines = {}
        zero_rows = {}
        for ch in channels(chmap):
            sent = streams[ch][:run["sent"][ch]]
            lines[ch], per_sf, _ = check_channel_line(run["samples"], chmap, ch, sent,
                                                      UNDERRUN_SF)
            zero_rows[ch] = [int(n) for n in per_sf]
        run["lines"] = lines
        run["zero_rows"] = zero_rows
        assert all(v == 0 for v in run["discards"].values()), f"{variant}: {run['discards']}"

        # loopback: bit-exact with the model of the received line, nothing flagged
        results, _ = expect(env, stim.LineStimulus(chmap, run["received"], None, None, None),
                            chmap)
        errors += [f"{variant}: {e}" for e in check_beats(run["beats"], channels(chmap))]
        errors += [f"{variant}: {e}" for e in run["protocol"]]
        for ch in channels(chmap):
            got = run["packets"][ch][:len(results[ch].packets)]
            score = compare_channel(ch, got, results[ch].packets)
            if score.errors:
                dump_packets(f"tx_underrun_{variant}", ch, got, results[ch].packets)
            errors += [f"{variant} loopback channel {ch}: {e}" for e in score.errors[:3]]
            if score.matched < 2:
                errors.append(f"{variant} loopback channel {ch}: {score.matched} blocks matched")
            run.setdefault("flagged", {})[ch] = [results[ch].packets[k].index
                                                 for k, p in enumerate(got) if p.tuser]
            if run["flagged"][ch] or run["uncorr"][ch]:
                errors.append(f"{variant} loopback channel {ch}: blocks {run['flagged'][ch]} "
                              f"flagged, UNCORR {run['uncorr'][ch]}")
        lof = [ch for ch in channels(chmap) if run["status"] & int_bit(ch, "LOF")]
        if lof:
            errors.append(f"{variant}: loss of frame on channels {lof}")
        figures[variant] = (f"{variant}: TX_UNDERRUN after the start "
                            + ", ".join(f"ch{ch} {run['underruns'][ch]}"
                                        for ch in channels(chmap))
                            + ", zero rows per superframe "
                            + ", ".join(f"ch{ch} {zero_rows[ch]}" for ch in channels(chmap))
                            + f", INT_STATUS {run['cleared']:#x} after the clear and "
                            + f"{run['status']:#x} at the end, o_irq {run['irq']}, flagged blocks "
                            + ", ".join(f"ch{ch} {run['flagged'][ch]}" for ch in channels(chmap))
                            + ", "
                            + ", ".join(f"ch{ch} {len(run['packets'][ch])} packets"
                                        for ch in channels(chmap)))

    keep = runs["keeps_up"]
    lag = runs["falls_behind"]

    # the client that keeps up causes no underrun after the start
    for ch in channels(chmap):
        if keep["underruns"][ch]:
            errors.append(f"keeps_up: channel {ch} TX_UNDERRUN grew by {keep['underruns'][ch]}")
    events = sum(int_bit(ch, "TX_UNDERRUN") for ch in channels(chmap))
    if keep["status"] & events or keep["irq"]:
        errors.append(f"keeps_up: underrun event with no underrun counted, INT_STATUS "
                      f"{keep['cleared']:#x} after the clear and {keep['status']:#x} at the "
                      f"end, o_irq {keep['irq']}")


    # zero fill, counter and interrupt of the lagging channel
    extra = sum(lag["zero_rows"][LAGGING]) - sum(keep["zero_rows"][LAGGING])
    if extra <= 0:
        errors.append(f"falls_behind: no zero-filled row of channel {LAGGING} on the line")
    if not 0 < lag["underruns"][LAGGING] <= max(extra, 0):
        errors.append(f"falls_behind: TX_UNDERRUN of channel {LAGGING} grew by "
                      f"{lag['underruns'][LAGGING]} for {extra} zero-filled rows")
    if not lag["status"] & int_bit(LAGGING, "TX_UNDERRUN") or not lag["irq"]:
        errors.append(f"falls_behind: underrun event not raised, INT_STATUS "
                      f"{lag['status']:#x}, o_irq {lag['irq']}")

    # the other channels are untouched
    for ch in others:
        if lag["underruns"][ch] or lag["status"] & int_bit(ch, "TX_UNDERRUN"):
            errors.append(f"falls_behind: channel {ch} TX_UNDERRUN grew by "
                          f"{lag['underruns'][ch]}, INT_STATUS {lag['cleared']:#x} after the "
                          f"clear and {lag['status']:#x} at the end")
        a = keep["lines"][ch]
        b = lag["lines"][ch]
        n = min(len(a), len(b))
        bad = np.nonzero(np.any(a[:n] != b[:n], axis=(1, 2)))[0]
        if n < SF_TICKS or bad.size:
            errors.append(f"channel {ch}: line differs from the run that keeps up in "
                          f"{bad.size} of {n} cycles")

    record_result("tx_underrun", f"{MAP_NAMES[chmap]}, client of channel {LAGGING} stopped "
                  f"for {LAG_CYCLES} cycles: " + "; ".join(figures.values()) +
                  f"; {extra} rows zero-filled by the lag ({target_make()})")
    assert not errors, "; ".join(errors[:8])


# ---------------------------------------------------------------------------
# Late rejection
# ---------------------------------------------------------------------------
def drain_chain(rng):
    """Staircase errors of blocks 1 to 5 of a superframe that leave the tail
    group a drain-sized decode late in the program.

    Block 1 holds three errors in each of 486 columns, all in the rows of
    toggle bank 0, and block 2 one error in the row of each of those columns,
    so each of those codewords of the group of blocks 1 and 2 starts with
    four errors. Each later block holds one error in a codeword of the next
    group for every three blocked codewords of the group before, until six
    codewords of the group of blocks 5 and 6 decode with three. The program
    after the event of block 6 unblocks two groups in each of its first two
    passes, and the group of blocks 1 and 2, then the tail group, decodes in
    the third with about eleven toggle rows per issue cycle in bank 0 of the
    exiting block.
    """
    errors = {b: np.zeros((BLK_ROWS, BLK_ROWS), dtype=np.uint8) for b in range(1, 6)}
    level = rng.permutation(BLK_ROWS)[:CHAIN_WIDTH]
    for c in level:
        errors[1][rng.choice(BANK_ROWS, 3, replace=False), c] = 1
    for blk in range(2, 6):
        nxt = rng.permutation(BLK_ROWS)[:len(level) // 3]
        for k, x in enumerate(nxt):
            errors[blk][level[3 * k:3 * k + 3], x] = 1
        level = nxt
    return errors


class PatternTx(transmit.ChannelTx):
    """Channel transmitter that adds staircase-level errors after encoding.

    The errors sit in valid Hamming words, so the inner decoder passes them
    through and the outer decoder sees exactly the pattern.
    """

    def __init__(self, chmap, ch, errors):
        super().__init__(chmap, ch)
        self.errors = errors                 # {(superframe, block index): (510, 510)}

    def build_superframe(self, underrun=None):
        sf = self.superframes
        rows, _ = super().build_superframe(underrun)
        for (s, b), pattern in self.errors.items():
            if s == sf:
                rows[b * BLK_ROWS:(b + 1) * BLK_ROWS] ^= pattern
        return rows, transmit.superframe_cycles(rows)


def late_line(chmap, target, variant, superframes, seed):
    """Line of the late-rejection test for one variant.

    Every channel but the target is at the full-budget noise in every
    variant. The target is clean in the clean run and carries the drain
    chain of superframe 1 in the chain run, both without noise. With bursts
    it is at the full-budget noise with a saturated row group in every block
    after its first superframe.
    """
    rng = np.random.default_rng(seed)
    tx = transmit.LineTx(chmap)
    if variant == "chain":
        chain = drain_chain(np.random.default_rng(seed + 1))
        tx.channels[target] = PatternTx(chmap, target,
                                        {(1, b): e for b, e in chain.items()})
    transmit.feed_random(tx, rng, superframes + 1)
    bits, meta = tx.cycles(stim.cycles_for(chmap, superframes) + 2)
    clean = line.map_bits(bits)
    noisy = clean.copy()
    for k, ch in enumerate(channels(chmap)):
        if ch == target and variant != "bursts":
            continue
        sel = np.nonzero(meta["ch"] == ch)[0]
        noisy[sel] = channel.awgn(clean[sel], stim.SIGMA_FULL_BUDGET, seed * 100 + 7 + k)
    starts = np.nonzero(meta["sf_pos"] == 0)[0]
    noisy = channel.keep_clean(noisy, clean, starts, channel.marker_symbols())
    s = stim.LineStimulus(chmap, noisy, clean, meta, tx)
    if variant == "bursts":
        own = own_cycles(s, target)
        for sf in range(1, superframes):
            for blk in range(SF_BLOCKS):
                group = (blk * BLK_ROWS + 150 + 29 * sf) // 7
                live = own[(s.meta["sf"][own] == sf) & (s.meta["sf_pos"][own] >= 3 * group)
                           & (s.meta["sf_pos"][own] < 3 * group + 3)]
                signs = np.random.default_rng(seed + 31 * sf + blk).integers(0, 2, (3, 160, 4))
                s.samples[live] = np.where(signs[:len(live)] > 0, 127, -128).astype(np.int8)
    return stim.offset(s, 0, 0, seed)


@cocotb.test(timeout_time=WATCHDOG_NS * 2, timeout_unit="ns")
async def late_reject(dut):
    """Channel 1 of 2x200G with a drain-sized tail decode reproduced through the
    line, then with back-to-back saturated row groups: LATE_REJECT counts the
    rejected codewords with an interrupt, every delivered block of that
    channel is bit-exact with the model or flagged, and the other channel is
    bit-exact and identical in data and cycle to a run with a clean target."""
    chmap = LATE_MAP
    target = LATE_TARGET
    others = [ch for ch in channels(chmap) if ch != target]
    superframes = stim.superframes_needed(LATE_BLOCKS)
    env = None
    figures = []
    problems = []
    runs = {}
    rejected = 0
    for variant in LATE_VARIANTS:
        s = late_line(chmap, target, variant, superframes, SEED + 2200)
        if env is None:
            env = await bring_up(dut, chmap)
        else:
            env.rx.clear()
            await env.reset()
            await env.configure(chmap, sync=sync_value(*FAST_SYNC))
        env.sink.clear_packets()
        await env.regs.write("INT_ENABLE", sum(int_bit(ch, "LATE_REJECT")
                                               for ch in channels(chmap)))
        results, _ = expect(env, s, chmap, max_packets=LATE_BLOCKS + 6)
        need = {ch: required_packets(results[ch].packets, LATE_BLOCKS) for ch in channels(chmap)}
        env.rx.load(s.packed)
        start_cycle = sim_cycle()
        await env.run_until(lambda: all(env.sink.packet_count(ch) >= len(need[ch])
                                        for ch in channels(chmap)),
                            len(s.packed) * 2 + 4000, what=f"late_{variant}")
        start = env.rx.sent_cycles[0] if env.rx.sent_cycles else start_cycle

        errors = check_beats(env.sink.beats, channels(chmap)) + env.sink.protocol_errors
        exact, flagged, bad = exact_or_flagged(target, env.sink.packets[target],
                                               results[target].packets)
        errors += bad
        if exact + flagged < LATE_BLOCKS:
            errors.append(f"channel {target}: {exact + flagged} blocks delivered")
        if bad:
            dump_packets(f"late_{variant}", target, env.sink.packets[target],
                         results[target].packets)
        for ch in others:
            score = compare_channel(ch, env.sink.packets[ch], results[ch].packets)
            if score.errors:
                dump_packets(f"late_{variant}", ch, env.sink.packets[ch], results[ch].packets)
            errors += [f"channel {ch}: {e}" for e in score.errors[:3]]
        runs[variant] = {ch: beat_record(env, ch, start, LATE_BLOCKS) for ch in others}

        counters = await read_counters(env, channels(chmap), {
            "LATE_REJECT": LATE_REJECT, "ABANDON": COUNTERS["ABANDON"],
            "TAIL_REJECT": COUNTERS["TAIL_REJECT"], "FLIP_STALL": COUNTERS["FLIP_STALL"],
            "UNCORR": COUNTERS["UNCORR"]})
        status = await env.regs.read("INT_STATUS")
        irq = int(dut.o_irq.value)
        count = counters[target]["LATE_REJECT"]
        raised = bool(status & int_bit(target, "LATE_REJECT"))
        if variant != "clean":
            rejected += count
        if raised != (count > 0) or irq != int(count > 0):
            errors.append(f"channel {target}: LATE_REJECT {count} with its interrupt "
                          f"{int(raised)} and o_irq {irq}")
        for ch in others:
            if counters[ch]["LATE_REJECT"] or counters[ch]["ABANDON"]:
                errors.append(f"channel {ch}: {counters[ch]}")
            if status & (int_bit(ch, "LATE_REJECT") | int_bit(ch, "ABANDON")):
                errors.append(f"channel {ch}: INT_STATUS {status:#x}")
        if status & sum(int_bit(ch, "STALE") for ch in channels(chmap)):
            errors.append(f"stale operation discarded, INT_STATUS {status:#x}")
        target_counts = ", ".join(f"{name} {value}" for name, value in counters[target].items())
        figures.append(f"{variant}: channel {target} {exact} blocks exact and {flagged} "
                       f"flagged, {target_counts}, INT_STATUS {status:#x}")
        env.log.info("late_reject %s", figures[-1])
        problems += [f"{variant}: {e}" for e in errors]

    # the other channel is the same as with a clean target
    for variant in LATE_VARIANTS[1:]:
        for ch in others:
            d = first_difference(runs["clean"][ch], runs[variant][ch])
            if d is not None:
                problems.append(f"{variant}: channel {ch} beat {d[0]} differs from the clean "
                                f"run in {d[1]}")

    record_result(f"late_reject[{MAP_NAMES[chmap]}]", f"{LATE_BLOCKS} blocks per channel; "
                  + "; ".join(figures) + f" ({target_make()})")
    assert not problems, "; ".join(problems[:8])
    assert rejected > 0, "no variant forced a late rejection"
