# =============================================================================
# test_tx_out.py : transmit output queue against a queue model
# =============================================================================

import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

DEPTH = 4
WIDTH = 16
CYCLES = 4000


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def queue_order(dut):
    """Random pushes within the credit and random ready: every cycle the count,
    the valid flag and the head entry equal those of the model queue."""
    rng = random.Random(3)
    cocotb.start_soon(Clock(dut.i_clk, 2.5, unit="ns").start())
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_ready.value = 0
    dut.i_data.value = 0
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    model = deque()
    pops = 0
    for cycle in range(CYCLES):
        # long stalls and long bursts as well as random mixes
        phase = (cycle // 200) % 4
        ready = rng.random() < (0.1, 0.5, 0.9, 1.0)[phase]
        push = len(model) < DEPTH and rng.random() < (0.9, 0.5, 0.3, 0.7)[phase]
        value = rng.getrandbits(WIDTH)
        dut.i_ready.value = int(ready)
        dut.i_valid.value = int(push)
        dut.i_data.value = value
        await ReadOnly()
        count = int(dut.o_count.value)
        valid = int(dut.o_valid.value)
        assert count == len(model), f"cycle {cycle}: count {count}, model {len(model)}"
        assert valid == int(len(model) != 0), f"cycle {cycle}: valid {valid} with {len(model)} entries"
        if valid:
            head = int(dut.o_data.value)
            assert head == model[0], f"cycle {cycle}: head {head:#x}, model {model[0]:#x}"
        await RisingEdge(dut.i_clk)
        if valid and ready:
            model.popleft()
            pops += 1
        if push:
            model.append(value)
        await FallingEdge(dut.i_clk)
    assert pops > CYCLES // 4, f"only {pops} entries left the queue"


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def test_tx_out():
    from cocotb_tools.runner import get_runner

    import asb_paths

    rtl = asb_paths.rtl_dir()
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    build_dir = asb_paths.build_dir("tx_out")
    runner = get_runner("verilator")
    runner.build(
        sources=[rtl / "asb_pkg.sv", rtl / "asb_tx_pkg.sv", rtl / "asb_tx_out.sv"],
        hdl_toplevel="asb_tx_out",
        parameters={"DEPTH": DEPTH, "WIDTH": WIDTH},
        build_args=["--assert", "-Wno-fatal", "-O2", "--x-assign", "unique",
                    "--x-initial", "unique"] + asb_paths.coverage_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    xml = build_dir / "results.xml"
    runner.test(
        hdl_toplevel="asb_tx_out",
        test_module="test_tx_out",
        test_dir=build_dir,
        build_dir=build_dir,
        results_xml=str(xml),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+5",
                  f"+verilator+coverage+file+{build_dir / 'coverage_tx_out.dat'}"],
    )
    asb_paths.check_results(xml, "transmit output queue")
