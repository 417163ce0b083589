# =============================================================================
# inv_tests.py : top-level scenarios run under the invariant checkers
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import asb_stim as stim
import top_tests
from asb_env import AsbEnv, record_result
from asb_invariants import BANKS, BLK_ROWS, ROW_BITS
from asb_model import line, transmit
from top_tests import SEED, WATCHDOG_NS


async def run_checked(dut, flow):
    """Run a top-level flow; its environment starts the checkers, and at the
    end at least one group must have been checked."""
    await flow
    inv = AsbEnv.last.invariants
    if inv:
        inv.finish()


# -----------------------------------------------------------------------------
# Scenarios
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def awgn_1x400g_inv(dut):
    await run_checked(dut, top_tests.awgn_flow(dut, 0, "awgn_1x400g_inv"))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def target_zero_drops_1x400g_inv(dut):
    await run_checked(dut, top_tests.target_zero_drops.func(dut, chmap=0))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def awgn_4x100g_inv(dut):
    await run_checked(dut, top_tests.awgn_flow(dut, 3, "awgn_4x100g_inv"))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def rx_reset_one_channel_inv(dut):
    await run_checked(dut, top_tests.rx_reset_one_channel.func(dut))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def window_edges_inv(dut):
    await run_checked(dut, top_tests.window_edges.func(dut))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def marker_corruption_inv(dut):
    await run_checked(dut, top_tests.marker_corruption.func(dut))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def saturated_burst_inv(dut):
    await run_checked(dut, top_tests.saturated_burst.func(dut))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def target_isolation_inv(dut):
    await run_checked(dut, top_tests.target_isolation.func(dut, chmap=3))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def every_map_2_inv(dut):
    await run_checked(dut, top_tests.every_map.func(dut, chmap=2))


# -----------------------------------------------------------------------------
# Operations in flight at block events
# -----------------------------------------------------------------------------
# A noiseless 1x400G line whose block B(3) carries three errors in every
# column, all in the eleven rows of toggle bank 5. Rows keep far more than
# three errors, so G(3) leaves them, and the G5 decode of G(4) after event 5
# sends up to eleven toggles into bank 5 in each of its issue cycles. The
# bank drains them at one per two cycles, more slowly than a block time, so
# they are still queued at event 6 and the syndrome check must count them in.
# The run goes on until B(3) has been read out with every toggle.
INFLIGHT_BLOCK = 3
INFLIGHT_BANK = 5
INFLIGHT_EVENTS = 11


def bank_burst_line(seed, superframes=2, chmap=0, ch=0):
    tx = transmit.LineTx(chmap)
    chan = tx.channels[ch]
    build = chan.build_superframe

    def build_with_errors(underrun=None):
        rows, cycles = build(underrun)
        if chan.superframes == 1:
            rows = rows.copy()
            base = INFLIGHT_BLOCK * BLK_ROWS
            bank_rows = list(range(INFLIGHT_BANK, BLK_ROWS, BANKS))
            for col in range(ROW_BITS):
                for k in (0, 4, 7):
                    rows[base + bank_rows[(col + k) % len(bank_rows)], col] ^= 1
            cycles = transmit.superframe_cycles(rows)
        return rows, cycles

    chan.build_superframe = build_with_errors
    transmit.feed_random(tx, np.random.default_rng(seed), superframes + 1)
    bits, meta = tx.cycles(stim.cycles_for(chmap, superframes) + 2)
    samples = line.map_bits(bits)
    return stim.offset(stim.LineStimulus(chmap, samples, samples, meta, tx), 0, 0, seed)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def inflight_at_event_inv(dut):
    env = await top_tests.bring_up(dut, 0)
    s = bank_burst_line(SEED + 1200)
    env.rx.load(s.packed)
    inv = env.invariants
    await env.run_until(lambda: inv.chs[0].arr >= INFLIGHT_EVENTS, len(s.packed),
                        what="in flight", poll=50)
    inv.finish()
    record_result("inflight_at_event_inv", inv.summary())
    assert inv.stats["groups checked with operations in flight"] > 0, \
        "no group was checked with an operation in flight"


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def rx_reset_busy_inv(dut):
    """Receive soft reset of channel 1 of 2x200G while the toggles of its bank
    burst are queued, released after 300 cycles; checked until the channel has
    restarted and decoded again."""
    chmap, target = 1, 1
    env = await top_tests.bring_up(dut, chmap)
    s = bank_burst_line(SEED + 1300, superframes=4, chmap=chmap, ch=target)
    env.rx.load(s.packed)
    inv = env.invariants
    # each poll goes through inv.chs, which brings the checkers up to date
    await env.run_until(lambda: inv.chs[target].arr >= INFLIGHT_BLOCK + 2
                        and sum(len(m) for m in inv.chs[target].exp_tog.values()) > 20,
                        len(s.packed), what="before reset", poll=1)
    events = inv.stats["events"]
    await env.regs.write("RX_RST", 1 << target)
    await ClockCycles(dut.i_clk, 300)
    await env.regs.write("RX_RST", 0)
    await env.run_until(lambda: inv.stats["restarts"] >= 3 and inv.chs[target].arr >= 3,
                        len(s.packed), what="after reset", poll=50)
    inv.finish()
    record_result("rx_reset_busy_inv", inv.summary())
    assert inv.stats["epoch changes"] >= 1 and inv.stats["events"] > events
    assert inv.stats["operations discarded at an epoch change"] > 0, \
        "no operation was outstanding at the epoch change"
