# =============================================================================
# test_clock_stop.py : register crossing with the core clock stopped
# =============================================================================

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

CLK_PS = 2500
PCLK_NS = float(os.environ.get("ASB_PCLK_NS", "7.3"))

SCALE = 0x018
SCALE_RESET = 0x2020

STOP_CYCLES = 100              # pclk cycles of the stop in a waiting access
RESET_CORE_CYCLES = 4
STOP_DELAYS = (0, 1, 2, 3)     # core cycles from the end of the resets to the stop
WAIT_OFFSETS = (0, 1, 2, 4)    # pclk cycles from the setup phase to the stop

# access phase of an access that finds the crossing closed, PREADY cycle
# included, and its setup cycle
CLOSED_BOUND = 1 + 34
HANG_CYCLES = 400


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
def scale_of(cfg):
    return ((cfg >> 20) & 0xFF) | (((cfg >> 12) & 0xFF) << 8)


class CoreClock:
    """Core clock that stops low at its next falling edge and starts again
    with a full high phase."""

    def __init__(self, dut):
        self.dut = dut
        self.running = True
        self.edges = 0
        dut.i_clk.value = 0
        cocotb.start_soon(self._drive())

    async def _drive(self):
        level = 0
        while True:
            await Timer(CLK_PS // 2, "ps")
            if level:
                level = 0
            elif self.running:
                level = 1
                self.edges += 1
            self.dut.i_clk.value = level

    async def stop(self):
        self.running = False
        await Timer(CLK_PS, "ps")

    def start(self):
        self.running = True


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.core = CoreClock(dut)
        self.scale = []            # every change of SCALE at o_cfg, in core edges
        cocotb.start_soon(self._watch())

    async def _watch(self):
        last = None
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            value = scale_of(int(self.dut.o_cfg.value))
            if value != last:
                self.scale.append(value)
                last = value

    async def pclk(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.i_pclk)

    async def access(self, write, addr, data=0, during=None):
        """APB access from the next falling pclk edge. 'during' is called with
        the number of access cycles so far at each falling edge. Returns
        (rdata, pslverr) and the cycles from the setup phase to PREADY."""
        dut = self.dut
        await FallingEdge(dut.i_pclk)
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(write)
        dut.i_paddr.value = addr
        dut.i_pwdata.value = data
        dut.i_pstrb.value = 0xF if write else 0
        await RisingEdge(dut.i_pclk)
        dut.i_penable.value = 1
        for n in range(HANG_CYCLES):
            await FallingEdge(dut.i_pclk)
            if during is not None:
                during(n)
            if int(dut.o_pready.value):
                result = (int(dut.o_prdata.value), int(dut.o_pslverr.value))
                await RisingEdge(dut.i_pclk)
                break
        else:
            raise AssertionError(f"APB access to {addr:#x} hung")
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        return result, n + 2

    async def both_resets(self, core_cycles=8):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        dut.i_presetn.value = 0
        for _ in range(core_cycles):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        dut.i_presetn.value = 1


async def setup(dut):
    dut.i_rst_n.value = 0
    dut.i_presetn.value = 0
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    dut.i_paddr.value = 0
    dut.i_pwdata.value = 0
    dut.i_pstrb.value = 0
    dut.i_pprot.value = 0
    dut.i_stat.value = 0
    dut.i_locked.value = 0
    dut.i_hist_valid.value = 0
    dut.i_hist_slots.value = 0
    dut.i_map_busy.value = 0
    cocotb.start_soon(Clock(dut.i_pclk, PCLK_NS, unit="ns").start(start_high=False))
    b = Bench(dut)
    await b.pclk(8)
    await b.both_resets()
    await b.pclk(40)
    return b


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_stop_while_waiting(dut):
    """A read completes, then the core clock stops for 100 pclk cycles at
    several points of a write. The write waits with PREADY low while the
    clock is stopped, and ends OKAY, applied once, once it runs again."""
    b = await setup(dut)
    waited = 0
    for k, offset in enumerate(WAIT_OFFSETS):
        value = 0x1100 + k
        result, _ = await b.access(False, SCALE)
        assert result[1] == 0, f"read before the stop {result}"
        before = len(b.scale)
        stopped = []

        def during(n, offset=offset):
            if n == offset:
                b.core.running = False
                stopped.append(n)
            elif stopped and n == offset + STOP_CYCLES:
                b.core.start()

        result, cycles = await b.access(True, SCALE, value, during=during)
        if not b.core.running:
            await b.pclk(STOP_CYCLES + offset + 2 - cycles)
            b.core.start()
        await b.pclk(8)
        assert result == (0, 0), f"stop at {offset}: write ended {result}"
        applied = b.scale[before:]
        assert applied == [value], f"stop at {offset}: SCALE at the core went through {applied}"
        result, _ = await b.access(False, SCALE)
        assert result == (value, 0), f"stop at {offset}: read back {result}"
        waited += cycles > offset + STOP_CYCLES
        dut._log.info(f"stop at access cycle {offset}: write ended OKAY after {cycles} pclk cycles")
    # A write whose answer was already on its way when the clock stopped may
    # end during the stop. These cases are for writes that wait it out.
    assert waited, "no write waited for the core clock"


@cocotb.test()
async def test_stop_after_resets(dut):
    """Both resets are held for four core cycles and released, and the core
    clock stops zero to three core cycles later. A write set up during the
    stop ends OKAY applied once, or with PSLVERR not applied, within the
    bound of a closed crossing. Once the clock runs again, the crossing
    reopens and a write completes."""
    b = await setup(dut)
    errors = 0
    for delay in STOP_DELAYS:
        await b.both_resets(RESET_CORE_CYCLES)
        for _ in range(delay):
            await RisingEdge(dut.i_clk)
        await b.core.stop()
        before = len(b.scale)
        value = 0x2200 + delay
        result, cycles = await b.access(True, SCALE, value)
        await b.pclk(4)
        b.core.start()
        await b.pclk(60)
        applied = b.scale[before:]
        label = f"stop {delay} core cycles after the resets"
        if result == (0, 0):
            assert applied == [value], f"{label}: OKAY write, SCALE went through {applied}"
        else:
            assert result == (0, 1), f"{label}: write ended {result}"
            assert applied == [], f"{label}: PSLVERR write, SCALE went through {applied}"
            assert cycles <= CLOSED_BOUND, f"{label}: PSLVERR after {cycles} pclk cycles"
            errors += 1
        expected = value if result == (0, 0) else SCALE_RESET
        back, _ = await b.access(False, SCALE)
        assert back == (expected, 0), f"{label}: read back {back}, expected ({expected:#x}, 0)"
        dut._log.info(f"{label}: write ended {result} after {cycles} pclk cycles")
        result, _ = await b.access(True, SCALE, 0x3300 + delay)
        assert result == (0, 0), f"{label}: write after the restart {result}"
    # these cases are for writes that find the crossing closed
    assert errors, "no write found the crossing closed"


@cocotb.test()
async def test_held_pready(dut):
    """Run only on a copy with PREADY held low (HELD_PREADY below). A write
    is set up with the core clock running throughout, and the bench waits
    for PREADY longer than the checker's bound of 48 APB cycles. a_complete
    must stop the run before the wait ends."""
    b = await setup(dut)
    await b.access(True, SCALE, 0x1234)
    raise AssertionError("the write ended although PREADY is held low")


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
FULL = {"NUM_CH": 4, "CHASE_EN": 1, "SCHED_EN": 1, "HIST_EN": 1}
SINGLE = {"NUM_CH": 1, "CHASE_EN": 0, "SCHED_EN": 0, "HIST_EN": 0}

# parameters and APB clock period in ns, at the slowest and the fastest pclk
# of the unit runs
RUNS = {
    "full": (FULL, 7.3),
    "full_1to2": (FULL, 1.3),
    "full_5ns": (FULL, 5.0),
    "full_10ns": (FULL, 10.0),
    "single": (SINGLE, 1.9),
}
CLOCK_STOP_TESTS = ["test_stop_while_waiting", "test_stop_after_resets"]

# Deliberate test bug, applied to a copy of the APB slave in the run's own
# folder and never to the product: PREADY is held low. The checker's
# a_complete must catch it while the core clock runs, at APB periods of two
# and four core periods.
HELD_PREADY = ("lib/asb_csr_apb.sv",
               "assign o_pready = i_presetn && pready_r;",
               "assign o_pready = 1'b0;")
FAULT_RUNS = {
    "held_pready_5ns": 5.0,
    "held_pready_10ns": 10.0,
}

# known failures, kept in the list and expected to fail until the design is fixed
KNOWN_FAILURES = {}


def case_param(name):
    reason = KNOWN_FAILURES.get(name)
    marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
    return pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("name", [case_param(n) for n in RUNS])
def test_clock_stop(name):
    from cocotb_tools.runner import get_runner

    import asb_paths

    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import test_csr

    params, pclk = RUNS[name]
    build_tag = "_".join(f"{k}{v}" for k, v in params.items())
    build_dir = asb_paths.build_dir("csr") / build_tag
    test_dir = asb_paths.build_dir("csr") / f"clock_stop_{name}"
    test_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    runner.build(
        sources=test_csr.csr_sources(),
        hdl_toplevel="asb_csr",
        parameters=params,
        build_args=test_csr.BUILD_ARGS + asb_paths.coverage_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    seed = int(os.environ.get("ASB_SEED", "1"))
    env = {f"ASB_{k}": str(v) for k, v in params.items()}
    env["ASB_PCLK_NS"] = str(pclk)
    runner.test(
        hdl_toplevel="asb_csr",
        test_module="test_clock_stop",
        test_dir=test_dir,
        build_dir=build_dir,
        results_xml=str(test_dir / "results.xml"),
        testcase=CLOCK_STOP_TESTS,
        extra_env=env,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11", f"+asb_sync_random={seed}",
                  f"+verilator+coverage+file+{test_dir / 'coverage_csr.dat'}"],
    )
    asb_paths.check_results(test_dir / "results.xml", f"clock stop run {name}")


@pytest.mark.parametrize("name", [case_param(n) for n in FAULT_RUNS])
def test_checker_catches(name):
    """The held-PREADY copy fails its run through a_complete, not through the
    bench's own wait."""
    from cocotb_tools.runner import get_runner

    import asb_paths

    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import test_csr

    test_dir = asb_paths.build_dir("csr") / f"checker_{name}"
    build_dir = test_dir / "build"
    build_dir.mkdir(parents=True, exist_ok=True)
    rel, old, new = HELD_PREADY
    product = asb_paths.rtl_dir() / rel
    text = product.read_text()
    assert text.count(old) == 1, f"{rel}: the line of the test bug is not found once"
    copy = test_dir / Path(rel).name
    copy.write_text(text.replace(old, new))
    sources = [copy if Path(f) == product else f for f in test_csr.csr_sources()]
    assert copy in sources, f"{rel} is not among the register unit's sources"

    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="asb_csr",
        parameters=FULL,
        build_args=test_csr.BUILD_ARGS,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    env = {f"ASB_{k}": str(v) for k, v in FULL.items()}
    env["ASB_PCLK_NS"] = str(FAULT_RUNS[name])
    log = test_dir / "sim.log"
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)
    # the run is to fail: the runner ends a failed test with SystemExit, and
    # a run stopped by an assertion with RuntimeError
    try:
        runner.test(
            hdl_toplevel="asb_csr",
            test_module="test_clock_stop",
            testcase="test_held_pready",
            test_dir=test_dir,
            build_dir=build_dir,
            results_xml=str(results),
            extra_env=env,
            seed=1,
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+11", "+asb_sync_random=1"],
            log_file=log,
        )
    except (SystemExit, RuntimeError):
        pass
    assert log.is_file(), f"{name}: no simulation log"
    passed, failed, _ = asb_paths.read_results(results)
    assert failed == 1 and passed == 0, f"{name}: {passed} passed, {failed} failed, see {results}"
    text = log.read_text(errors="replace")
    fired = [line for line in text.splitlines() if "a_complete" in line]
    assert fired, f"{name}: a_complete did not fire on held PREADY, see {log}"
    assert "hung" not in text, f"{name}: the bench's wait ended before a_complete fired, see {log}"
