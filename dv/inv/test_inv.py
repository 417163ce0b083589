# =============================================================================
# test_inv.py : invariant checkers on asb_top, clean and with planted faults
# =============================================================================

import os
import re
import shutil
import sys
import time
from contextlib import contextmanager
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TOP = ROOT / "dv" / "top"
for p in (HERE, TOP, ROOT / "dv" / "model", ROOT / "dv"):
    if str(p) not in sys.path:
        sys.path.insert(0, str(p))

import asb_paths  # noqa: E402
import test_top  # noqa: E402
from asb_invariants import (BCH_N, P, SETTLE, Channel, codeword_syndrome,  # noqa: E402
                            group_syndromes)

SEED = int(os.environ.get("ASB_SEED", "1"))
BUILD = asb_paths.build_dir("inv")
SCENARIO = "awgn_1x400g_inv"
SLOWDOWN_LIMIT = 3.0

# make test runs the short list, make test-long (ASB_LONG) every case
LONG = bool(os.environ.get("ASB_LONG"))
VARIANTS = ["default", "single"] if LONG else ["default"]
SCENARIOS = ["awgn_4x100g_inv", "rx_reset_one_channel_inv", "window_edges_inv",
             "marker_corruption_inv", "saturated_burst_inv", "target_isolation_inv",
             "every_map_2_inv"]

# -----------------------------------------------------------------------------
# Deliberate test bugs, each applied to a copy of rtl/ and never to the
# product: file, original text, faulty text
# -----------------------------------------------------------------------------
FAULTS = {
    "abandon_inverted": (
        "asb_sched_prog.sv",
        "o_abandon    <= i_en && i_evt && unfinished;",
        "o_abandon    <= i_en && i_evt && !unfinished;",
    ),
    "upd_dropped": (
        "asb_syn_bank.sv",
        "if (i_upd && (i_upd_slot == SLOT_W'(s)) && (i_upd_hi == CW_HI_W'(e)))",
        "if (i_upd && (i_upd_slot == SLOT_W'(s)) && (i_upd_hi == CW_HI_W'(e)) && (e != 5))",
    ),
    "rd_tog_lost": (
        "asb_blk_mem.sv",
        "o_rd_tog  <= lane_rtog;",
        "o_rd_tog  <= b_row_r[0][0] ? '0 : lane_rtog;",
    ),
    "tog_port_twice": (
        "asb_flip_tog_bank.sv",
        "    load      = !o_tog_valid || i_tog_ready;",
        "    load      = !o_tog_valid || (i_tog_ready && !o_tog_mask[0]);",
    ),
    "tog_twice": (
        "asb_blk_mem_tog.sv",
        "assign rmw_data  = held_r ? wdata_r : (ram_rdata[ch_index(pend_ch_r)][pend_loc_r.half] ^ mask_r);",
        "assign rmw_data  = held_r ? wdata_r : (ram_rdata[ch_index(pend_ch_r)][pend_loc_r.half] "
        "^ mask_r ^ (pend_loc_r.addr[0] ? mask_r : '0));",
    ),
}


# -----------------------------------------------------------------------------
# Syndrome computation against the code definition
# -----------------------------------------------------------------------------
def poly_mod(value, gen, gen_deg):
    for k in range(value.bit_length() - 1, gen_deg - 1, -1):
        if (value >> k) & 1:
            value ^= gen << (k - gen_deg)
    return value


def test_syndrome_of_codewords():
    """Encoded rows have zero syndrome, and one error gives P(i)."""
    gen = 0x50A91113
    assert codeword_syndrome([BCH_N - 1 - k for k in range(31) if (gen >> k) & 1]) == 0
    rng = np.random.default_rng(SEED)
    for _ in range(20):
        msg = int.from_bytes(rng.bytes(124), "little") & ((1 << 990) - 1)
        word = (msg << 30) | poly_mod(msg << 30, gen, 30)
        bits = [BCH_N - 1 - k for k in range(BCH_N) if (word >> k) & 1]
        assert codeword_syndrome(bits) == 0
        i = int(rng.integers(0, BCH_N))
        assert codeword_syndrome(bits + [i]) == P[i]


def test_group_syndromes_match_codewords():
    rng = np.random.default_rng(SEED + 1)
    prev = rng.integers(0, 2, (510, 510), dtype=np.uint8)
    rows = rng.integers(0, 2, (510, 510), dtype=np.uint8)
    got = group_syndromes(prev, rows)
    for c in (0, 47, 48, 509):
        bits = [i for i in range(510) if prev[i, c]] + [510 + t for t in range(510) if rows[c, t]]
        assert int(got[c]) == codeword_syndrome(bits)


def test_in_flight_rules():
    """Groups touched by an outstanding or recent operation are left out."""
    st = Channel(0)
    st.arr = 10
    assert not st.busy(5, 100)
    st.exp_upd[(5, 3)].append(0x1)
    assert st.busy(5, 100) and not st.busy(4, 100)
    st.exp_upd[(5, 3)].clear()
    st.exp_tog[(5, 7)].append(1 << 4)
    assert st.busy(5, 100) and st.busy(6, 100) and not st.busy(4, 100)
    st.exp_tog[(5, 7)].clear()
    st.exp_clr[(4, 9)] = 90
    assert st.busy(4, 100) and not st.busy(5, 100)
    del st.exp_clr[(4, 9)]
    st.recent[("B", 3)] = 100
    assert st.busy(3, 100 + SETTLE) and st.busy(4, 100 + SETTLE)
    assert not st.busy(3, 101 + SETTLE)


# -----------------------------------------------------------------------------
# Simulation runs
# -----------------------------------------------------------------------------
@contextmanager
def built(monkeypatch, fault=None, variant="default"):
    """asb_top built under build/<tag>/inv and locked from the build to the end of the runs."""
    if fault is not None:
        name, old, new = FAULTS[fault]
        rtl = BUILD / "rtl" / fault
        if rtl.exists():
            shutil.rmtree(rtl)
        shutil.copytree(asb_paths.rtl_dir(), rtl)
        text = (rtl / name).read_text()
        assert text.count(old) == 1, f"fault {fault}: the original line is not found once in {name}"
        (rtl / name).write_text(text.replace(old, new))
        monkeypatch.setenv("ASB_RTL_DIR", str(rtl))
        # the bound checkers catch some of these faults first
        monkeypatch.setenv("ASB_BINDS", "0")
        monkeypatch.setenv("ASB_FILELIST", str(rtl / f"asb_{variant}.f"))
    monkeypatch.setattr(test_top, "BUILD", BUILD / (f"fault/{fault}" if fault else "clean"))
    monkeypatch.setattr(test_top, "_BUILT", {})
    with asb_paths.build_lock(test_top.BUILD / variant):
        yield test_top.top_build(variant)


def run(runner, build_dir, label, invariants=True, scenario=SCENARIO):
    test_dir = BUILD / "runs" / label
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(TOP), str(ROOT / "dv" / "model"),
                                       str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")]),
        "ASB_SEED": str(SEED),
        "ASB_INV": "1" if invariants else "0",
    }
    start = time.time()
    try:
        runner.test(test_module="inv_tests", hdl_toplevel="asb_top",
                    test_filter=rf"^inv_tests\.{scenario}$",
                    plusargs=[f"+verilator+rand+reset+{test_top.RAND_RESET}",
                              f"+verilator+seed+{SEED}"],
                    extra_env=env, build_dir=str(build_dir), test_dir=str(test_dir),
                    results_xml=str(xml), seed=SEED, log_file=str(test_dir / "sim.log"))
    except (RuntimeError, SystemExit):
        pass
    passed, failed, _ = asb_paths.read_results(xml)
    log = (test_dir / "sim.log").read_text(errors="replace")
    return passed, failed, time.time() - start, log


def scenario_time(log, scenario):
    """Real time of a cocotb test from its summary line."""
    found = re.findall(rf"{scenario}\s+PASS\s+[0-9.]+\s+([0-9.]+)", log)
    return float(found[-1]) if found else None


@pytest.mark.parametrize("variant", VARIANTS)
def test_clean_awgn_1x400g(variant, monkeypatch):
    """The invariants hold on a 1x400G AWGN run."""
    with built(monkeypatch, variant=variant) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, f"clean_{variant}")
    summary = re.findall(r"invariants: (.*)", log)
    print(f"with invariants: {wall:.1f} s, {summary[-1] if summary else 'no summary'}")
    assert passed == 1 and failed == 0, "clean run failed under the invariants, see " \
        + str(BUILD / "runs" / f"clean_{variant}" / "sim.log")
    assert summary, "the invariants wrote no summary"


@pytest.mark.skipif(not LONG, reason="timing comparison runs with make test-long")
def test_slowdown_12_blocks(monkeypatch):
    """The 12-block 1x400G target run slows by at most 3x under the invariants."""
    scenario = "target_zero_drops_1x400g_inv"
    times = {}
    for on in (False, True):
        label = f"slowdown_{'on' if on else 'off'}"
        with built(monkeypatch) as (runner, build_dir):
            passed, failed, _, log = run(runner, build_dir, label, invariants=on,
                                         scenario=scenario)
        assert passed == 1 and failed == 0, f"{label} failed, see " \
            + str(BUILD / "runs" / label / "sim.log")
        times[on] = scenario_time(log, scenario)
        assert times[on], f"{label}: real time missing from the log"
        if on:
            print("invariants:", re.findall(r"invariants: (.*)", log)[-1])
    print(f"{scenario}: {times[False]:.1f} s without, {times[True]:.1f} s with invariants, "
          f"slowdown {times[True] / times[False]:.2f}")
    assert times[True] / times[False] <= SLOWDOWN_LIMIT


@pytest.mark.skipif(not LONG, reason="scenarios under the checkers run with make test-long; "
                    "make test starts the checkers in every top-level test")
@pytest.mark.parametrize("scenario", SCENARIOS)
def test_more_scenarios(scenario, monkeypatch):
    """Other maps, idle cycles, resets, loss of frame and bursts under the invariants."""
    with built(monkeypatch) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, scenario, scenario=scenario)
    caught = [line.strip() for line in log.splitlines() if "invariant" in line]
    print(f"{scenario}: {passed} passed, {failed} failed, {wall:.1f} s")
    print("\n".join(caught[:3]))
    assert passed == 1 and failed == 0, f"{scenario} failed, see " \
        + str(BUILD / "runs" / scenario / "sim.log")


@pytest.mark.parametrize("fault", sorted(FAULTS) if LONG else ["tog_port_twice", "upd_dropped"])
def test_fault_caught(fault, monkeypatch):
    """A planted flip-path fault fails the run through an invariant."""
    with built(monkeypatch, fault) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, f"fault_{fault}")
    caught = [line.strip() for line in log.splitlines() if "invariant, cycle" in line]
    print(f"{fault}: {passed} passed, {failed} failed, {wall:.1f} s")
    print(caught[0] if caught else "no invariant error")
    assert failed == 1, f"fault {fault} not detected"
    assert caught, f"fault {fault} failed the run, but not through an invariant"
