# =============================================================================
# test_sync_model.py : checks of the synchronizer latency model
# =============================================================================

import json
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

WIDTH = 8
STAGES = 2
CYCLES = 3000
RANDOM = os.environ.get("ASB_SYNC_RANDOM") == "1"


async def record(dut):
    """Input sampled at each rising edge and output after it."""
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    rng = random.Random(5)
    dut.i_rst_n.value = 0
    dut.i_d.value = 0
    for _ in range(STAGES + 2):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    inputs, outputs = [], []
    value = 0
    for n in range(CYCLES):
        # runs of one to four cycles, so that pulses of one cycle occur
        if n >= 4 and n % rng.choice((1, 1, 2, 4)) == 0:
            value ^= rng.getrandbits(WIDTH) if rng.random() < 0.8 else (1 << WIDTH) - 1
        dut.i_d.value = value
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        inputs.append(value)
        outputs.append(int(dut.o_q.value))
        await FallingEdge(dut.i_clk)
    return inputs, outputs


def changes(trace, bit):
    out = []
    for n in range(1, len(trace)):
        if (trace[n] >> bit) & 1 != (trace[n - 1] >> bit) & 1:
            out.append((n, (trace[n] >> bit) & 1))
    return out


@cocotb.test()
async def test_latency(dut):
    """Every change of every bit leaves after STAGES edges in the fixed mode and
    after STAGES or STAGES + 1 edges in the random mode, in order and none
    lost. Bits changed together leave apart in the random mode."""
    inputs, outputs = await record(dut)
    delays = {}
    for bit in range(WIDTH):
        ins = changes(inputs, bit)
        outs = changes(outputs, bit)
        ins = [(m, v) for m, v in ins if m + STAGES + 1 < len(outputs)]
        outs = outs[:len(ins)]
        assert len(outs) == len(ins), f"bit {bit}: {len(ins)} changes in, {len(outs)} out"
        for (m, vin), (n, vout) in zip(ins, outs):
            assert vin == vout, f"bit {bit}: change at edge {m} left as {vout}"
            delay = n - m + 1
            allowed = (STAGES, STAGES + 1) if RANDOM else (STAGES,)
            assert delay in allowed, f"bit {bit}: change at edge {m} left after {delay} cycles"
            delays.setdefault(m, []).append(delay)
    counts = {d: sum(v.count(d) for v in delays.values()) for d in (STAGES, STAGES + 1)}
    split = sum(1 for v in delays.values() if len(set(v)) > 1)
    dut._log.info(f"delays {counts}, launches split {split} of {len(delays)}")
    if RANDOM:
        assert min(counts.values()) > len(delays) // 4, f"delays {counts}"
        assert split > len(delays) // 4, f"only {split} launches split"
    Path(os.environ["ASB_SYNC_TRACE"]).write_text(json.dumps(outputs))


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
# seed of the random delays, None for the fixed ones; the wrapper's RTL runs
# the same input for comparison
RUNS = {"fixed": None, "seed3": 3, "seed3_again": 3, "seed4": 4, "wrapper": None}


def run_model(name):
    from cocotb_tools.runner import get_runner

    import asb_paths

    sys.path.insert(0, str(Path(__file__).resolve().parent))
    if name == "wrapper":
        source = asb_paths.rtl_dir() / "lib" / "asb_sync.sv"
        build_dir = asb_paths.build_dir("csr") / "sync_wrapper"
        cover = asb_paths.coverage_args()
    else:
        source = Path(__file__).resolve().parents[2] / "sim" / "asb_sync.sv"
        build_dir = asb_paths.build_dir("csr") / "sync_model"
        cover = []
    test_dir = asb_paths.build_dir("csr") / f"sync_{name}"
    test_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    runner.build(
        sources=[source],
        hdl_toplevel="asb_sync",
        parameters={"WIDTH": WIDTH, "STAGES": STAGES},
        build_args=["-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"] + cover,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    seed = RUNS[name]
    trace = test_dir / "trace.json"
    trace.unlink(missing_ok=True)
    env = {"ASB_SYNC_RANDOM": "0" if seed is None else "1",
           "ASB_SYNC_TRACE": str(trace)}
    runner.test(
        hdl_toplevel="asb_sync",
        test_module="test_sync_model",
        test_dir=test_dir,
        build_dir=build_dir,
        results_xml=str(test_dir / "results.xml"),
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", f"+verilator+coverage+file+{test_dir / 'coverage_sync.dat'}"]
                 + ([] if seed is None else [f"+asb_sync_random={seed}"]),
    )
    asb_paths.check_results(test_dir / "results.xml", f"synchronizer model {name}")
    return json.loads(trace.read_text())


def test_sync_model():
    """Fixed and random delays, the same stream from the same seed, and the
    fixed delays cycle for cycle equal to the wrapper's."""
    traces = {name: run_model(name) for name in RUNS}
    assert traces["fixed"] == traces["wrapper"], "fixed delays differ from the wrapper"
    assert traces["seed3"] == traces["seed3_again"], "the same seed gave other delays"
    assert traces["seed3"] != traces["seed4"], "two seeds gave the same delays"
    assert traces["seed3"] != traces["fixed"]
