# =============================================================================
# test_crossing.py : register crossing against resets and synchronizer latency
# =============================================================================

import json
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

CLK_PS = 2500
PCLK_NS = float(os.environ.get("ASB_PCLK_NS", "7.3"))
PCLK_PS = round(PCLK_NS * 1000)
SEED = int(os.environ.get("ASB_SEED", "1"))
RUN = os.environ.get("ASB_RUN", "full")

# Window after either reset ends, in pclk cycles, within which an access may
# still end with PSLVERR (Interface, section Resets: the window is empty).
WINDOW = 0

# access phase of an access made during a core reset, PREADY cycle included
RESET_ERROR_BOUND = 34

SCALE, SNAPSHOT = 0x018, 0x028
SCALE_RESET = 0x2020

# sweep
CORE_RESETS = (1, 2, 24)       # core cycles
APB_RESETS = (1, 4)            # pclk cycles
# Pairs of one-cycle APB resets, by the pclk cycles between them. The APB side
# ignores the core's echo for a while after an APB reset, so the gaps span
# that time.
APB_PAIR_GAPS = (1, 2, 4, 8, 12, 16)
ROUNDS = 1                     # passes over the sweep, each at other clock phases
# SCALE writes show a second application only across a core reset, so the
# APB resets also count SNAPSHOT strobes
OPS = {"core": ("read", "write"), "apb": ("read", "write", "snapshot"),
       "apb_pair": ("read", "write", "snapshot")}

# waits
HANG_CYCLES = 200              # pclk cycles
SETTLE = 24                    # core and pclk cycles after a trial


# -----------------------------------------------------------------------------
# Clock edges
# -----------------------------------------------------------------------------
# The core clock rises at 0 and the APB clock at half its period, so every
# edge time is known ahead and a trial is laid out before it starts.
def now():
    return int(get_sim_time("ps"))


def core_fall_after(t):
    n = max(0, -(-(t - CLK_PS // 2) // CLK_PS))
    return CLK_PS // 2 + n * CLK_PS


def core_rise_at_or_after(t):
    return -(-t // CLK_PS) * CLK_PS


def apb_rise_after(t):
    """First pclk rising edge strictly after t."""
    m = (t - PCLK_PS // 2) // PCLK_PS + 1
    return PCLK_PS // 2 + max(0, m) * PCLK_PS


async def wait_until(t):
    delta = t - now()
    if delta > 0:
        await Timer(delta, "ps")


def scale_of(cfg):
    return ((cfg >> 20) & 0xFF) | (((cfg >> 12) & 0xFF) << 8)


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.scale = []            # (time, value) of every change of SCALE at o_cfg
        self.snaps = []            # core edges with a SNAPSHOT strobe
        self.abort_at = []         # the master drops an access at these times
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        last = None
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            value = scale_of(int(dut.o_cfg.value))
            if value != last:
                self.scale.append((now(), value))
                last = value
            if int(dut.wr_snapshot.value) and int(dut.i_rst_n.value):
                self.snaps.append(now())

    def scale_at(self, t):
        value = None
        for when, v in self.scale:
            if when > t:
                break
            value = v
        return value

    def scale_values(self, start, end):
        values = {self.scale_at(start)}
        values |= {v for when, v in self.scale if start <= when <= end}
        return values

    def scale_sets(self, value, start):
        return [when for when, v in self.scale if when >= start and v == value]

    async def access(self, write, addr, data=0, setup_at=None):
        """APB access with its setup phase at the pclk edge after setup_at, or
        the next one. Returns a record with the result, or 'abandoned'."""
        dut = self.dut
        if setup_at is None:
            await FallingEdge(dut.i_pclk)
        else:
            await wait_until(setup_at)
        dut.i_psel.value = 1
        dut.i_penable.value = 0
        dut.i_pwrite.value = int(write)
        dut.i_paddr.value = addr
        dut.i_pwdata.value = data
        dut.i_pstrb.value = 0xF if write else 0
        setup = apb_rise_after(now())
        record = {"setup": setup, "end": None, "result": None, "cycles": None}
        await RisingEdge(dut.i_pclk)
        for n in range(HANG_CYCLES):
            await FallingEdge(dut.i_pclk)
            if any(setup < t <= now() for t in self.abort_at):
                record["result"] = "abandoned"
                record["end"] = now()
                break
            dut.i_penable.value = 1
            if int(dut.o_pready.value):
                record["result"] = (int(dut.o_prdata.value), int(dut.o_pslverr.value))
                record["cycles"] = n + 2
                await RisingEdge(dut.i_pclk)
                record["end"] = now()
                break
        else:
            record["result"] = "hung"
            record["end"] = now()
        dut.i_psel.value = 0
        dut.i_penable.value = 0
        dut.i_pwrite.value = 0
        return record

    async def settle(self):
        for _ in range(SETTLE):
            await RisingEdge(self.dut.i_clk)
        for _ in range(SETTLE):
            await RisingEdge(self.dut.i_pclk)

    async def both_resets(self):
        dut = self.dut
        await FallingEdge(dut.i_pclk)
        dut.i_rst_n.value = 0
        dut.i_presetn.value = 0
        for _ in range(8):
            await RisingEdge(dut.i_pclk)
        for _ in range(8):
            await RisingEdge(dut.i_clk)
        await FallingEdge(dut.i_pclk)
        dut.i_rst_n.value = 1
        dut.i_presetn.value = 1
        await self.settle()


async def setup(dut):
    dut.i_rst_n.value = 0
    dut.i_presetn.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLK_PS, unit="ps").start())
    cocotb.start_soon(Clock(dut.i_pclk, PCLK_PS, unit="ps").start(start_high=False))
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
    bench = Bench(dut)
    await bench.both_resets()
    await RisingEdge(dut.i_pclk)
    assert now() == apb_rise_after(now() - 1), "pclk edges off their expected times"
    await FallingEdge(dut.i_clk)
    assert now() == core_fall_after(now()), "core clock edges off their expected times"
    return bench


# -----------------------------------------------------------------------------
# Rule check
# -----------------------------------------------------------------------------
def judge(b, trial, acc, old, new, readback, follow):
    """Problems of one access against the rule as text, and the core edges
    at which it was applied."""
    kind, op, offset = trial["kind"], trial["op"], trial["offset"]
    t_assert, t_release = trial["assert"], trial["release"]
    setup, end, result = acc["setup"], acc["end"], acc["result"]
    if result == "hung":
        return [f"no PREADY within {HANG_CYCLES} pclk cycles"], []
    problems = []

    # the access against the reset
    in_flight = any(setup < low <= end for low, _ in trial["resets"])
    in_reset = kind == "core" and t_assert <= setup < t_release
    meets = in_flight or in_reset or (t_release <= setup and offset < WINDOW)
    ok = isinstance(result, tuple) and result[1] == 0
    err = isinstance(result, tuple) and result[1] == 1
    # i_rst_n low at every core edge from the setup phase to PREADY
    held = kind == "core" and core_rise_at_or_after(setup) > t_assert \
        and core_rise_at_or_after(end + 1) - CLK_PS < t_release

    # effect seen by the core
    if op == "write":
        applied = b.scale_sets(new, setup)
    elif op == "snapshot":
        applied = [t for t in b.snaps if t >= setup]
    else:
        applied = []
    if len(applied) > 1:
        problems.append(f"applied {len(applied)} times (core edges at {applied} ps)")
    if ok and op != "read" and not applied:
        problems.append("OKAY write not applied")
    if err and applied:
        problems.append("PSLVERR write applied")

    if result == "abandoned":
        if not (kind != "core" and in_flight):
            problems.append("access abandoned without an APB reset")
    elif not (ok or err):
        problems.append(f"result {result}")
    elif kind != "core" and in_flight and err:
        problems.append("access cut by the APB reset ended with PSLVERR")
    elif held and not err:
        problems.append("access held in the core reset throughout ended OKAY")
    elif held and acc["cycles"] > 1 + RESET_ERROR_BOUND:
        problems.append(f"PSLVERR after {acc['cycles']} pclk cycles")
    elif kind == "core" and in_reset and ok and applied and applied[0] < t_release:
        problems.append("write set up in the core reset applied inside it")
    elif err and not meets:
        problems.append("PSLVERR for an access that meets no reset")

    if ok and op == "read":
        values = b.scale_values(setup - CLK_PS, end + CLK_PS)
        if result[0] not in values:
            problems.append(f"read {result[0]:#x}, SCALE held {sorted(hex(v) for v in values)}")

    # register state afterwards
    if op == "write" and kind == "core":
        final = new if applied and applied[-1] > t_release else SCALE_RESET
    elif op == "write":
        final = new if applied else old
    else:
        final = SCALE_RESET if kind == "core" else old
    seen = b.scale[-1][1]
    if seen != final:
        problems.append(f"SCALE {seen:#x} at the core afterwards, expected {final:#x}")
    if readback != (final, 0):
        problems.append(f"read back {readback}, expected ({final:#x}, 0)")

    # an access cut by an APB reset lands before the first access after it
    if follow is not None:
        if follow["result"] != (final, 0):
            problems.append(f"read in the first pclk cycle after the APB reset {follow['result']}, "
                            f"expected ({final:#x}, 0)")
        if op == "snapshot" and applied and applied[0] > follow["end"]:
            problems.append("SNAPSHOT applied after the read that follows the APB reset")
    return problems, applied


# -----------------------------------------------------------------------------
# Trials
# -----------------------------------------------------------------------------
def setup_in_apb_reset(kind, length, gap, offset):
    """Whether the setup edge falls in an APB reset, when the master is in
    reset with the slave and sets nothing up."""
    if kind == "core":
        return False
    edges = [-length] if kind == "apb" else [-length, -(2 * length + gap)]
    return any(first <= offset < first + length for first in edges)


async def run_trial(b, rng, kind, length, gap, offset, op, lead):
    dut = b.dut
    old = rng.randrange(0x100, 0x10000)
    new = old ^ rng.randrange(1, 0x10000)
    while new in (old, SCALE_RESET) or old == SCALE_RESET:
        old = rng.randrange(0x100, 0x10000)
        new = old ^ rng.randrange(1, 0x10000)

    prep = await b.access(True, SCALE, old)
    if prep["result"] != (0, 0):
        return {"problems": [f"write before the trial ended {prep['result']}"]}
    await b.settle()

    # layout: resets, then the setup edge of the access relative to the end of
    # the last one
    start = now() + (lead + 4) * PCLK_PS + rng.randrange(8) * CLK_PS
    if kind == "core":
        t_assert = core_fall_after(start)
        resets = [(t_assert, t_assert + length * CLK_PS)]
    else:
        t_assert = apb_rise_after(start) + PCLK_PS // 2
        resets = [(t_assert, t_assert + length * PCLK_PS)]
        if kind == "apb_pair":
            second = resets[0][1] + gap * PCLK_PS
            resets.append((second, second + length * PCLK_PS))
    t_release = resets[-1][1]
    first = apb_rise_after(t_release)
    setup = first + offset * PCLK_PS
    drive = setup - PCLK_PS // 2
    if kind == "core" and offset >= 0:
        drive = max(drive, t_release + 1)
    trial = {"kind": kind, "length": length, "gap": gap, "offset": offset, "op": op,
             "assert": t_assert, "release": t_release, "resets": resets}

    async def reset():
        signal = dut.i_rst_n if kind == "core" else dut.i_presetn
        for low, high in resets:
            await wait_until(low)
            signal.value = 0
            await wait_until(high)
            signal.value = 1

    b.abort_at = [low for low, _ in resets] if kind != "core" else []
    resetter = cocotb.start_soon(reset())
    if op == "snapshot":
        acc = await b.access(True, SNAPSHOT, 1, setup_at=drive)
    else:
        acc = await b.access(op == "write", SCALE, new, setup_at=drive)
    assert acc["setup"] == setup, f"access set up at {acc['setup']} ps, planned {setup} ps"
    await resetter
    b.abort_at = []
    follow = None
    if kind != "core" and setup < resets[-1][0]:
        follow = await b.access(False, SCALE, setup_at=t_release)
    await b.settle()
    back = await b.access(False, SCALE)
    readback = back["result"]
    await b.settle()
    problems, applied = judge(b, trial, acc, old, new, readback, follow)
    return dict(trial, result=acc["result"], cycles=acc["cycles"], setup=setup, end=acc["end"],
                applied=applied, problems=problems)


def offsets(kind, length, gap, lead):
    """Setup edges from before the first reset starts to past the window."""
    last = max(WINDOW, 0) + 2
    if kind == "core":
        span = -(-length * CLK_PS // PCLK_PS) + 1
    else:
        span = length if kind == "apb" else 2 * length + gap
    return [k for k in range(-(span + lead), last + 1)
            if not setup_in_apb_reset(kind, length, gap, k)]


def describe(case):
    cycles = "core" if case["kind"] == "core" else "pclk"
    what = f"{case['kind']} reset of {case['length']} {cycles} cycles"
    if case["kind"] == "apb_pair":
        what = f"two APB resets of {case['length']} pclk cycles, {case['gap']} pclk cycles apart"
    timing = "" if "setup" not in case else (
        f", resets {case['resets']} ps, set up {case['setup']} ps, "
        f"ended {case['end']} ps with {case['result']}, applied at {case['applied']} ps")
    return f"{what}, offset {case['offset']}, {case['op']}{timing}: {'; '.join(case['problems'])}"


@cocotb.test()
async def test_reset_sweep(dut):
    """A read and a write of SCALE set up at every pclk edge across a core
    reset of one, two and many core cycles, an APB reset alone and a pair of
    APB resets (with a SNAPSHOT write as well), the synchronizers' delays
    drawn at random, each checked against the reset rule and the register
    state that the core holds afterwards."""
    b = await setup(dut)
    rng = random.Random(SEED)
    assert hasattr(dut, "wr_snapshot"), "no SNAPSHOT strobe to count"

    # an access with the crossing idle gives the lead before a reset
    durations = []
    for _ in range(8):
        acc = await b.access(False, SCALE)
        assert acc["result"] == (SCALE_RESET, 0), f"idle read {acc['result']}"
        durations.append(acc["cycles"])
    lead = 2 * max(durations)
    dut._log.info(f"idle access {min(durations)} to {max(durations)} pclk cycles, lead {lead}")

    cases = []
    sweep = [("core", length, 0) for length in CORE_RESETS]
    sweep += [("apb", length, 0) for length in APB_RESETS]
    sweep += [("apb_pair", 1, gap) for gap in APB_PAIR_GAPS]
    for kind, length, gap in sweep * ROUNDS:
        for offset in offsets(kind, length, gap, lead):
            for op in OPS[kind]:
                case = await run_trial(b, rng, kind, length, gap, offset, op, lead)
                case.update(kind=kind, length=length, gap=gap, offset=offset, op=op)
                cases.append(case)
                if case["problems"]:
                    dut._log.error(describe(case))
                    await b.both_resets()

    failed = [c for c in cases if c["problems"]]
    out = os.environ.get("ASB_CROSSING_CASES")
    if out:
        Path(out).write_text(json.dumps({"seed": SEED, "pclk_ns": PCLK_NS, "run": RUN,
                                         "cases": cases}, indent=1))
    dut._log.info(f"{len(cases)} accesses, {len(failed)} against the rule")
    assert not failed, f"{len(failed)} of {len(cases)} accesses against the rule, first: " \
                       f"{describe(failed[0])}"


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
# APB clock periods against the 2.5 ns core clock
RATIOS = {"full": 7.3, "full_2to1": 4.9, "full_1to1": 2.7, "full_1to2": 1.3}
FULL = {"NUM_CH": 4, "CHASE_EN": 1, "SCHED_EN": 1, "HIST_EN": 1}

# known failures, kept in the list and expected to fail until the design is fixed
KNOWN_FAILURES = {}


def case_param(name):
    reason = KNOWN_FAILURES.get(name)
    marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
    return pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("name", [case_param(n) for n in RATIOS])
def test_crossing(name):
    from cocotb_tools.runner import get_runner

    import asb_paths

    sys.path.insert(0, str(Path(__file__).resolve().parent))
    import test_csr

    params = FULL
    build_tag = "_".join(f"{k}{v}" for k, v in params.items())
    build_dir = asb_paths.build_dir("csr") / build_tag
    test_dir = asb_paths.build_dir("csr") / f"crossing_{name}"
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
    cases = test_dir / "cases.json"
    cases.unlink(missing_ok=True)
    env = {f"ASB_{k}": str(v) for k, v in params.items()}
    env.update(ASB_PCLK_NS=str(RATIOS[name]), ASB_SEED=str(seed), ASB_RUN=name,
               ASB_CROSSING_CASES=str(cases))
    runner.test(
        hdl_toplevel="asb_csr",
        test_module="test_crossing",
        test_dir=test_dir,
        build_dir=build_dir,
        results_xml=str(test_dir / "results.xml"),
        extra_env=env,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11", f"+asb_sync_random={seed}",
                  f"+verilator+coverage+file+{test_dir / 'coverage_csr.dat'}"],
    )
    asb_paths.check_results(test_dir / "results.xml", f"crossing run {name}")
