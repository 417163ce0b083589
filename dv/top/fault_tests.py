# =============================================================================
# fault_tests.py : fault scenarios of asb_top against the model
# =============================================================================

import os
from functools import lru_cache

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import asb_stim as stim
from asb_env import record_result, sim_cycle, target_make
from asb_model import channel, framing, line, receive, transmit
from asb_model.chain import BEAT_OFFSET_CYCLES, RxConfig, RxModel, beat_launch_ticks
from asb_model.params import (BLK_ROWS, CALENDAR, GRP_ROWS, GRP_TICKS, HAM_K, HAM_N,
                              HAM_WORDS, LINE_BITS, MAP_NAMES, ROW_BITS, SF_BLOCKS,
                              SF_TICKS, SLOTS, SYMS, channels, first_slot, weight)
from asb_regs import COUNTERS, int_bit, sync_value
from asb_scoreboard import check_beats, compare_channel, required_packets
from build_tests import RxBeatCycles, rows_read_out
from target_tests import (LATE_REJECT, Loopback, TxClients, beat_record, check_channel_line,
                          exact_or_flagged, first_difference, own_cycles, read_counters,
                          watchdog_ns)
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


# ---------------------------------------------------------------------------
# Runs checked whole against the model
# ---------------------------------------------------------------------------
# These lines end a set number of ticks past whole superframes of every
# channel, after the event of block 6 and before that of block 0, so that the
# design has run exactly the programs the model has run.
TAIL_TICKS      = 100
SETTLE_CYCLES   = 2000
MODEL_COUNTERS  = ["PREFEC", "CORR", "UNCORR", "DEC_FAIL", "TAIL_REJECT", "SLOT_USED",
                   "LATE_REJECT", "ABANDON", "EGR_DROP"]
LOSS_EVENTS     = ("ABANDON", "LATE_REJECT", "EGR_CUT", "STALE")


@lru_cache(maxsize=None)
def launch_ticks():
    return beat_launch_ticks()


def launch_tick(index, beat):
    """Launching tick of a beat of block `index`, counted from the restart.

    The schedule repeats every superframe. It is read in its third
    superframe, because the first one it holds lacks the beats of the block
    before and launches block 7 a tick early.
    """
    steady = 2 * SF_BLOCKS + index % SF_BLOCKS
    return launch_ticks()[(steady, beat)] - SF_TICKS * ((steady - index) // SF_BLOCKS)


class ModelRun:
    """Model of a run and the input cycle of every tick of each channel."""

    def __init__(self, s, chmap, build, scale=(0x20, 0x20), sync=FAST_SYNC):
        cfg = RxConfig(chmap=chmap, scale_x=scale[0], scale_y=scale[1], sync_thr=sync[0],
                       sync_lock=sync[1], sync_unlock=sync[2], chase=build.get("chase", True))
        self.cfg = cfg
        self.chmap = chmap
        self.model = RxModel(cfg)
        self.results = self.model.run(s.samples)
        assert self.model.alignment is not None, "the model finds no marker on the line"
        pos, ch0 = self.model.alignment
        # the aligner holds the last input cycle, so the last aligned cycle is
        # the one that input completes
        presented = (s.samples.shape[0] * SYMS - pos - 1) // SYMS
        owners = np.array(CALENDAR[chmap])[(first_slot(chmap, ch0) + np.arange(presented))
                                           % SLOTS]
        llr = receive.demap(s.samples, scale[0], scale[1]).reshape(-1, 8)
        self.llr = llr[pos:pos + presented * SYMS].reshape(presented, LINE_BITS)
        self.own = {ch: np.nonzero(owners == ch)[0] for ch in channels(chmap)}
        self.first = pos // SYMS

    def input_cycle(self, ch, tick):
        """Stimulus cycle that carries the start of own tick `tick` of a channel."""
        return self.first + int(self.own[ch][tick])

    def launch_input(self, ch, packet, beat):
        """Stimulus cycle of the tick that launches a beat."""
        restart = self.results[ch].segments[packet.segment][0]
        return self.input_cycle(ch, restart + launch_tick(packet.index, beat))

    def counters(self, ch, delivered):
        """Counters of one channel at the end of the line, each a (low, high) range.

        delivered is the number of required model packets whose last beat has
        left. The Interface document does not say whether the inner decoder
        counts the ticks of a channel ahead of its first lock, so PREFEC ranges
        from the count of the ticks from the restart to that of every aligned
        tick. UNCORR may count the packet in delivery.
        """
        result = self.results[ch]
        words = self.llr[self.own[ch]].reshape(-1, HAM_WORDS, LINE_BITS // HAM_WORDS)
        _, changed = receive.chase(words, enable=self.cfg.chase)
        changed = changed.reshape(len(self.own[ch]), -1).sum(axis=1)
        restart = result.segments[0][0]
        stats = [result.stats[k] for k in sorted(result.stats)]
        corr = 0
        for seg, (start, stop) in enumerate(result.segments):
            end = len(self.own[ch]) if stop is None else stop
            rows = {index: toggles for number, index, toggles in result.readouts
                    if number == seg}
            corr += sum(int(rows[k - SF_BLOCKS][r]) for k, r in rows_read_out(end - start)
                        if k >= SF_BLOCKS and k - SF_BLOCKS in rows)
        required = [p for p in result.packets if not p.optional]
        uncorr = sum(int(p.tuser) for p in required[:delivered])
        following = required[delivered:delivered + 1]
        exact = {"CORR": corr, "DEC_FAIL": sum(x["failed"] for x in stats),
                 "TAIL_REJECT": sum(x["rejected"] for x in stats),
                 "SLOT_USED": sum(x["issue_cycles"] for x in stats),
                 "LATE_REJECT": 0, "ABANDON": 0, "EGR_DROP": 0}
        ranges = {name: (value, value) for name, value in exact.items()}
        ranges["PREFEC"] = (int(changed[restart:].sum()), int(changed.sum()))
        ranges["UNCORR"] = (uncorr, uncorr + int(bool(following and following[0].tuser)))
        return ranges


def whole_line(chmap, superframes, seed, sigma=None, starts=None, rotation=0, tail=TAIL_TICKS):
    """Model line of whole superframes of every channel and `tail` ticks more.

    starts gives the own tick at which each channel's first superframe
    begins. The ticks ahead of it carry random levels.
    """
    starts = starts or {}
    rng = np.random.default_rng(seed)
    tx = transmit.LineTx(chmap)
    transmit.feed_random(tx, rng, superframes + 2)
    per = SLOTS // min(weight(chmap, ch) for ch in channels(chmap))
    lead = max(starts.values(), default=0)
    n = per * (SF_TICKS * superframes + tail + lead)
    bits, meta = tx.cycles(n)
    clean = line.map_bits(bits)
    levels = np.array([-96, -32, 32, 96], dtype=np.int8)
    for ch, start in starts.items():
        if not start:
            continue
        own = np.nonzero(meta["ch"] == ch)[0]
        keep = own.size - start
        clean[own[start:]] = clean[own[:keep]]
        clean[own[:start]] = levels[rng.integers(0, 4, (start, SYMS, 4))]
        for key in ("sf", "sf_pos"):
            meta[key][own[start:]] = meta[key][own[:keep]]
            meta[key][own[:start]] = -1
    noisy = clean if sigma is None else channel.awgn(clean, sigma, seed * 100 + 7)
    s = stim.LineStimulus(chmap, noisy, clean, meta, tx)
    return stim.offset(s, 0, rotation, seed)


async def drive_and_check(env, s, run, need, what):
    """Drive a line, let the programs and the flip path finish, and check
    packets, beat cycles, counters and events against the model.

    need gives the required model packets per channel whose last beat must
    leave. The problems found are returned, with the counters for the record.
    """
    chs = channels(run.chmap)
    beats = RxBeatCycles(env.dut)
    first_sent = len(env.rx.sent_cycles)
    env.rx.load(s.packed)
    # every needed beat launches before the line ends, so a short count is
    # reported rather than waited for
    await env.run_until(lambda: not env.rx.pending(), len(s.packed) + 4000, what=what)
    await ClockCycles(env.dut.i_clk, SETTLE_CYCLES)
    problems = check_beats(env.sink.beats, chs) + list(env.sink.protocol_errors)

    # packets in order
    for ch in chs:
        expected = run.results[ch].packets
        score = compare_channel(ch, env.sink.packets[ch], expected)
        if score.errors:
            dump_packets(what, ch, env.sink.packets[ch], expected)
        problems += [f"channel {ch}: {e}" for e in score.errors[:3]]
        if env.sink.packet_count(ch) < need[ch]:
            problems.append(f"channel {ch}: {env.sink.packet_count(ch)} packets, "
                            f"{need[ch]} expected")

    # every beat of every packet that equals the model's, at its launch cycle
    if abs(len(beats.cycles) - len(env.sink.beats)) > 1:
        problems.append(f"{len(beats.cycles)} beats seen mid-cycle, {len(env.sink.beats)} "
                        f"by the sink")
    cycle_of = {id(b): c for b, c in zip(env.sink.beats, beats.cycles)}
    run.cycle_of, run.first_sent = cycle_of, first_sent
    for ch in chs:
        late = []
        for pkt, exp in matched_packets(env.sink.packets[ch], run.results[ch].packets):
            for k, beat in enumerate(pkt.beats):
                want = env.rx.sent_cycles[first_sent + run.launch_input(ch, exp, k)] \
                    + BEAT_OFFSET_CYCLES
                got = cycle_of.get(id(beat))
                if got != want:
                    late.append(f"block {exp.index} beat {k} in cycle {got}, expected {want}")
        problems += [f"channel {ch}: {e}" for e in late[:3]]

    # counters and events
    values = await env.regs.counters(chs, list(COUNTERS))
    status = await env.regs.read("INT_STATUS")
    figures = {}
    for ch in chs:
        got = dict(values[ch])
        got["PREFEC"] = got["PREFEC_LO"] | (got["PREFEC_HI"] << 32)
        got["CORR"] = got["CORR_LO"] | (got["CORR_HI"] << 32)
        want = run.counters(ch, need[ch])
        figures[ch] = {name: (got[name], want[name]) for name in MODEL_COUNTERS}
        for name in MODEL_COUNTERS:
            low, high = want[name]
            if not low <= got[name] <= high:
                problems.append(f"channel {ch} {name} {got[name]}, model "
                                + (f"{low}" if low == high else f"{low} to {high}"))
        raised = [e for e in LOSS_EVENTS if status & int_bit(ch, e)]
        if raised:
            problems.append(f"channel {ch}: INT_STATUS {status:#x} holds {', '.join(raised)}")
    return problems, figures, status


def matched_packets(received, expected):
    """(received, expected) pairs of the packets equal to the model's, in order.

    A received packet equal to no later model packet is passed over.
    """
    pairs = []
    k = 0
    for pkt in received:
        j = next((j for j in range(k, len(expected))
                  if (pkt.data, pkt.tuser) == (expected[j].data, expected[j].tuser)), None)
        if j is None:
            continue
        pairs.append((pkt, expected[j]))
        k = j + 1
    return pairs


def counter_text(figures):
    def one(name, got, low, high):
        if low <= got <= high:
            return f"{name} {got}"
        return f"{name} {got} (model " + (f"{low})" if low == high else f"{low} to {high})")

    return "; ".join(f"ch{ch} " + ", ".join(one(name, got, *want)
                                            for name, (got, want) in values.items())
                     for ch, values in figures.items())


# ---------------------------------------------------------------------------
# Admission at full-budget noise with skewed superframes
# ---------------------------------------------------------------------------
# Every channel of 4x100G at sigma 14.1 with the polarization scales apart.
# The superframes of the channels start up to ADMISSION_SKEW ticks apart, and
# the line runs two superframes, 14 block times. Rejections on such lines are
# rare, so the seed is fixed.
ADMISSION_MAP    = 3
ADMISSION_SIGMA  = 14.1
ADMISSION_SCALE  = (0x5F, 0x23)
ADMISSION_SYNC   = (5, 1, 3)
ADMISSION_SKEW   = 120
ADMISSION_ROTATE = 150
ADMISSION_SF     = 2
ADMISSION_TAIL   = 60
ADMISSION_SEED   = SEED + 3000


@cocotb.test(timeout_time=watchdog_ns(stim.cycles_for(ADMISSION_MAP, ADMISSION_SF + 1)),
             timeout_unit="ns")
async def admission_skew(dut):
    """4x100G at sigma 14.1 with skewed superframe starts: no late rejection,
    SLOT_USED and the other counters equal to the model's, and every block
    bit-exact at its launch cycle."""
    chmap = ADMISSION_MAP
    rng = np.random.default_rng(ADMISSION_SEED)
    skew = rng.integers(0, ADMISSION_SKEW + 1, len(channels(chmap)))
    starts = {ch: int(d) for ch, d in zip(channels(chmap), skew - skew.min())}
    s = whole_line(chmap, ADMISSION_SF, ADMISSION_SEED, sigma=ADMISSION_SIGMA, starts=starts,
                   rotation=ADMISSION_ROTATE, tail=ADMISSION_TAIL)
    scale = ADMISSION_SCALE[0] | (ADMISSION_SCALE[1] << 8)
    env = await bring_up(dut, chmap, sync=ADMISSION_SYNC)
    await env.regs.write("SCALE", scale)
    await env.regs.write("INT_ENABLE", sum(int_bit(ch, "LATE_REJECT") for ch in channels(chmap)))
    run = ModelRun(s, chmap, env.build, ADMISSION_SCALE, ADMISSION_SYNC)
    # the last block is read out only in part
    need = {ch: sum(1 for p in run.results[ch].packets if not p.optional) - 1
            for ch in channels(chmap)}
    problems, figures, status = await drive_and_check(env, s, run, need, "admission")
    irq = int(dut.o_irq.value)
    if irq:
        problems.append(f"o_irq high, INT_STATUS {status:#x}")
    record_result("admission_skew", f"seed {ADMISSION_SEED}, superframe starts {starts}, "
                  f"{sum(need.values())} blocks; {counter_text(figures)}; INT_STATUS "
                  f"{status:#x} ({target_make()})")
    assert not problems, "; ".join(problems[:8])


# ---------------------------------------------------------------------------
# Relock while the block in delivery drains
# ---------------------------------------------------------------------------
# A noiseless 1x400G line on which one extra cycle of random levels late in a
# superframe shifts the next marker by one cycle. With UNLOCK 1 that marker is
# missed and the channel loses frame, and with LOCK 1 the hunt finds the marker
# in the very next cycle, while the block in delivery still has its last row
# to read out.
RELOCK_SYNC   = (4, 1, 1)
RELOCK_SF     = 3              # superframe of the extra cycle, counted from the lock
RELOCK_POS    = (1490, 1499)   # channel positions at which it may go
RELOCK_AFTER  = 2              # whole superframes of the new chain


def relock_line(seed):
    """Line with one extra cycle, and the stimulus cycle at which it stands."""
    s = whole_line(0, RELOCK_SF + 1 + RELOCK_AFTER, seed)
    rng = np.random.default_rng(seed + 1)
    place = SF_TICKS * RELOCK_SF + int(rng.integers(RELOCK_POS[0], RELOCK_POS[1] + 1))
    levels = np.array([-96, -32, 32, 96], dtype=np.int8)
    extra = levels[rng.integers(0, 4, (1, SYMS, 4))]
    s.samples = np.concatenate([s.samples[:place], extra, s.samples[place:]])
    s.packed = line.pack_cycles(s.samples)
    return s, place


@cocotb.test(timeout_time=watchdog_ns(stim.cycles_for(0, RELOCK_SF + 2 + RELOCK_AFTER)),
             timeout_unit="ns")
async def relock_drain(dut):
    """A loss of frame followed at once by a lock: the block in delivery
    finishes bit-exact with its last beats at their launch cycles, and the new
    chain's first block follows as a packet of its own."""
    s, place = relock_line(SEED + 3100)
    env = await bring_up(dut, 0, sync=RELOCK_SYNC)
    run = ModelRun(s, 0, env.build, sync=RELOCK_SYNC)
    result = run.results[0]
    kinds = [e.kind for e in result.events]
    assert kinds == ["lock", "lof", "lock"], f"model lock events {kinds}"
    lost = result.segments[0][1]
    assert result.segments[1][0] == lost + 1, f"model segments {result.segments}"
    draining = [p for p in result.packets if p.segment == 0 and not p.optional][-1]
    fresh = next(p for p in result.packets if p.segment == 1)

    # the new chain's last block is read out only in part
    need = {0: sum(1 for p in result.packets if not p.optional) - 1}
    problems, figures, status = await drive_and_check(env, s, run, need, "relock_drain")

    # the draining block beat by beat, and the packet after it
    cycle_of, first_sent = run.cycle_of, run.first_sent
    want = framing.packet_beats(draining.data)
    head = want[0][0]
    received = env.sink.packets[0]
    at = next((k for k, p in enumerate(received) if p.beats[0].data == head), None)
    drain_text = "not found"
    if at is None:
        problems.append(f"no packet starts with the first beat of block {draining.index}")
    else:
        pkt = received[at]
        for k, (data, _) in enumerate(want):
            if k >= len(pkt.beats):
                problems.append(f"block {draining.index}: {len(pkt.beats)} beats, "
                                f"{len(want)} expected")
                break
            beat = pkt.beats[k]
            cycle = env.rx.sent_cycles[first_sent + run.launch_input(0, draining, k)] \
                + BEAT_OFFSET_CYCLES
            last = k == len(want) - 1
            seen = (beat.data, beat.last, beat.user, cycle_of.get(id(beat)))
            if seen != (data, last, draining.tuser, cycle):
                diff = int.from_bytes(beat.data, "little") ^ int.from_bytes(data, "little")
                problems.append(f"block {draining.index} beat {k}: cycle {seen[3]} against "
                                f"{cycle}, {bin(diff).count('1')} bits differ, TLAST "
                                f"{int(beat.last)} against {int(last)}, TUSER "
                                f"{int(beat.user)} against {int(draining.tuser)}")
                break
        drain_text = (f"block {draining.index} in delivery: {len(pkt.beats)} beats, last in "
                      f"cycle {cycle_of.get(id(pkt.beats[-1]))}")
        follower = next((p for p in received[at + 1:] if p.data == fresh.data), None)
        if follower is None:
            problems.append(f"no packet equal to block {fresh.index} of the new chain")
    record_result("relock_drain", f"extra cycle at line cycle {place}, loss of frame at "
                  f"tick {lost}; {drain_text}; {counter_text(figures)}; INT_STATUS "
                  f"{status:#x} ({target_make()})")
    assert not problems, "; ".join(problems[:8])


# ---------------------------------------------------------------------------
# Corrections crowded into one toggle bank
# ---------------------------------------------------------------------------
# 1x400G at sigma 12.4. From the second superframe on, two hard decisions of
# every Hamming word are inverted, chosen among its information bits in rows r
# with r mod 48 = CROWD_BANK, in every row group but the first. The outer
# decoder then corrects mostly rows of that toggle bank.
CROWD_SIGMA  = 12.4
CROWD_SYNC   = (4, 1, 3)
TOGGLE_BANKS = 48
CROWD_BANK   = 13
CROWD_SF     = 3
CROWD_ERRORS = 2
# row in its group of every information bit of a group, [cycle, word, bit]
GROUP_ROWS   = (line.GROUP_INDEX // ROW_BITS).reshape(GRP_TICKS, HAM_WORDS, HAM_K)


@lru_cache(maxsize=None)
def decision_table(scale):
    """Hard decisions of both labels of every axis sample, [sample + 128, label]."""
    values = np.broadcast_to(np.arange(-128, 128, dtype=np.int8)[:, None, None], (256, SYMS, 4))
    return receive.hard(receive.demap(values, scale, scale))[:, :2]


def invert_decisions(samples, cycle, bits, scale=0x20):
    """Invert the hard decisions of line bits of one cycle, each by the nearest
    sample that keeps the decision of the other label of its axis."""
    table = decision_table(scale)
    values = np.arange(-128, 128)
    for b in bits:
        symbol, field = divmod(int(b), 8)
        axis, label = divmod(field, 2)
        v = int(samples[cycle, symbol, axis])
        now = table[v + 128]
        target = now.copy()
        target[label] ^= 1
        fits = values[np.all(table == target, axis=1)]
        mirror = -v if label == 0 else int(np.sign(v) or 1) * (128 - abs(v))
        samples[cycle, symbol, axis] = np.int8(fits[np.argmin(np.abs(fits - mirror))])


def crowd_line(seed):
    s = whole_line(0, CROWD_SF, seed, sigma=CROWD_SIGMA)
    rng = np.random.default_rng(seed + 1)
    for c in np.nonzero(s.meta["sf"] >= 1)[0]:
        group, tick = divmod(int(s.meta["sf_pos"][c]), GRP_TICKS)
        if group == 0:
            continue
        block_rows = (GRP_ROWS * group + GROUP_ROWS[tick]) % BLK_ROWS
        bits = []
        for w in range(HAM_WORDS):
            chosen = np.nonzero(block_rows[w] % TOGGLE_BANKS == CROWD_BANK)[0]
            if chosen.size >= CROWD_ERRORS:
                bits += [HAM_N * w + int(j) for j in rng.choice(chosen, CROWD_ERRORS,
                                                                replace=False)]
        invert_decisions(s.samples, c, bits)
    s.packed = line.pack_cycles(s.samples)
    return s


@cocotb.test(timeout_time=watchdog_ns(stim.cycles_for(0, CROWD_SF + 1)), timeout_unit="ns")
async def crowded_bank(dut):
    """Corrections crowded into toggle bank 13 of 1x400G: no assertion fires,
    and every block, beat cycle and counter equals the model's."""
    s = crowd_line(SEED + 3200)
    env = await bring_up(dut, 0, sync=CROWD_SYNC)
    run = ModelRun(s, 0, env.build, sync=CROWD_SYNC)
    need = {0: len(run.results[0].packets) - 1}
    problems, figures, status = await drive_and_check(env, s, run, need, "crowded_bank")
    record_result("crowded_bank", f"{need[0]} blocks; {counter_text(figures)}; INT_STATUS "
                  f"{status:#x} ({target_make()})")
    assert not problems, "; ".join(problems[:8])
