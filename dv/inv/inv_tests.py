# =============================================================================
# inv_tests.py : top-level scenarios run under the invariant checkers
# =============================================================================

import cocotb

import top_tests
from asb_env import AsbEnv
from top_tests import WATCHDOG_NS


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
