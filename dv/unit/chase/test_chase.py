# =============================================================================
# test_chase.py : inner decoder unit test, both builds, bit-exact
# =============================================================================

import os
import random

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import asb_paths
import chase_model as model

BUILD = asb_paths.build_dir("chase")
COVERAGE = asb_paths.coverage_args()

N = model.N
K = model.K
# a layout-size netlist has fewer lanes
WORDS = int(os.environ.get("ASB_CHASE_LANES", model.WORDS))
LLR_W = 5
TAG_W = 20
LATENCY = {1: 9, 0: 2}
SEED = 1190

SOURCES = ["asb_pkg.sv", "asb_chase_pkg.sv", "asb_chase_lrp.sv", "asb_chase_lane.sv",
           "asb_chase_hard.sv", "asb_chase.sv"]


# -----------------------------------------------------------------------------
# Word generators, lists of 128 LLRs
# -----------------------------------------------------------------------------
def random_word(rng):
    return [rng.randint(-15, 15) for _ in range(N)]


def saturated_word(rng):
    return [rng.choice((-15, 15)) for _ in range(N)]


def tied_word(rng):
    levels = rng.choice(((0,), (0, 1), (1, 2), (7,), (3, 4, 5), (0, 15), (14, 15)))
    return [rng.choice((-1, 1)) * rng.choice(levels) for _ in range(N)]


def codeword_llrs(rng, word, tied=False):
    levels = (2, 9) if tied else range(1, 16)
    llrs = []
    for t in range(N):
        mag = rng.choice(levels)
        llrs.append(-mag if (word >> t) & 1 else mag)
    return llrs


def errored_word(rng, errors=None):
    if errors is None:
        errors = rng.randint(0, 6)
    word = model.encode(rng.getrandbits(K))
    llrs = codeword_llrs(rng, word, tied=rng.random() < 0.3)
    for t in rng.sample(range(N), errors):
        llrs[t] = -llrs[t]
        if rng.random() < 0.5:
            llrs[t] = (-1 if llrs[t] < 0 else 1) * rng.randint(0, 4)
    return llrs


def all_fail_word(rng):
    # Four weak bits whose columns lie below 64 and a hard syndrome with bits 7
    # and 6 set: every test pattern keeps a syndrome of 192 or more, which is
    # no column, so every pattern fails.
    weak_pool = [t for t in range(N - 1) if model.COLUMNS[t] < 64] + [N - 1]
    while True:
        llrs = [rng.choice((-1, 1)) * rng.randint(6, 15) for _ in range(N)]
        weak = rng.sample(weak_pool, model.LRP)
        for t in weak:
            llrs[t] = rng.choice((-1, 1)) * rng.randint(0, 3)
        need = model.syndrome(model.hard_word(llrs)) ^ rng.randint(192, 255)
        if need:
            if need not in model.COLUMN_OF or model.COLUMN_OF[need] in weak:
                continue
            llrs[model.COLUMN_OF[need]] = -llrs[model.COLUMN_OF[need]]
        assert all(w is None for w in model.pattern_words(llrs))
        return llrs


GENERATORS = {
    "random": random_word,
    "saturated": saturated_word,
    "ties": tied_word,
    "errors": errored_word,
    "all_fail": all_fail_word,
}

PHASES = [("random", 200), ("saturated", 30), ("ties", 120), ("errors", 300),
          ("all_fail", 40), ("mixed", 200)]


def cycle_llrs(rng, phase):
    llrs = []
    for _ in range(WORDS):
        name = rng.choice(list(GENERATORS)) if phase == "mixed" else phase
        llrs += GENERATORS[name](rng)
    return llrs


# -----------------------------------------------------------------------------
# Bus packing
# -----------------------------------------------------------------------------
def pack_llrs(llrs):
    fields = np.asarray(llrs, dtype=np.int64) & ((1 << LLR_W) - 1)
    bits = ((fields[:, None] >> np.arange(LLR_W)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def chase_exact(dut):
    chase_en = int(os.environ["ASB_CHASE_EN"])
    latency = LATENCY[chase_en]
    rng = random.Random(SEED + chase_en)
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())

    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_llr.value = 0
    dut.i_tag.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    stimulus = [phase for phase, count in PHASES for _ in range(count)]
    sent = []                                            # (info, prefec, tag) per cycle, or None
    checked = 0
    gaps = 0
    changed_hist = [0] * 51
    step = 0
    while stimulus or step < len(sent) + latency:
        await FallingEdge(dut.i_clk)

        # output of the cycle driven latency cycles ago
        if step >= latency and step - latency < len(sent):
            want = sent[step - latency]
            valid = int(dut.o_valid.value)
            if want is None:
                assert valid == 0, f"cycle {step}: o_valid without input"
                assert dut.o_prefec.value.to_unsigned() == 0, f"cycle {step}: o_prefec outside valid"
            else:
                assert valid == 1, f"cycle {step}: o_valid missing"
                info, prefec, tag = want
                got = dut.o_info.value.to_unsigned()
                if got != info:
                    words = sorted({b // K for b in range(WORDS * K) if ((got ^ info) >> b) & 1})
                    raise AssertionError(f"cycle {step}: o_info differs in words {words}")
                assert dut.o_prefec.value.to_unsigned() == prefec, f"cycle {step}: o_prefec"
                assert dut.o_tag.value.to_unsigned() == tag, f"cycle {step}: o_tag"
                checked += 1

        # next input: a gap with garbage on the bus, or the next stimulus cycle
        if stimulus and rng.random() < 0.15:
            dut.i_valid.value = 0
            dut.i_llr.value = rng.getrandbits(LLR_W * N * WORDS)
            dut.i_tag.value = rng.getrandbits(TAG_W)
            sent.append(None)
            gaps += 1
        elif stimulus:
            llrs = cycle_llrs(rng, stimulus.pop(0))
            tag = rng.getrandbits(TAG_W)
            info, prefec = model.decode_cycle(llrs, chase=bool(chase_en))
            changed_hist[prefec] += 1
            dut.i_valid.value = 1
            dut.i_llr.value = pack_llrs(llrs)
            dut.i_tag.value = tag
            sent.append((info, prefec, tag))
        else:
            dut.i_valid.value = 0
        step += 1

    dut._log.info("checked %d valid cycles, %d gaps, bits changed per cycle %s",
                  checked, gaps, {c: n for c, n in enumerate(changed_hist) if n})
    assert checked == sum(count for _, count in PHASES)
    assert gaps > 50


# -----------------------------------------------------------------------------
# Model checks without the simulator
# -----------------------------------------------------------------------------
def test_model_generators():
    rng = random.Random(SEED)
    fails = [all_fail_word(rng) for _ in range(20)]
    assert all(model.chase_word(w) == (model.hard_word(w) & ((1 << K) - 1), 0) for w in fails)
    for errors in range(5):
        info = rng.getrandbits(K)
        llrs = [v if abs(v) >= 5 else 5 * v for v in codeword_llrs(rng, model.encode(info))]
        for t in rng.sample(range(N), errors):
            llrs[t] = -1 if llrs[t] > 0 else 1
        assert model.chase_word(llrs) == (info, errors)


def test_model_array_matches_word_model():
    rng = random.Random(SEED + 7)
    words = [GENERATORS[name](rng) for name in GENERATORS for _ in range(60)]
    for chase in (True, False):
        decoded, changed = model.chase_array(np.array(words), chase=chase)
        for w, llrs in enumerate(words):
            info, count = (model.chase_word if chase else model.hard_decision_word)(llrs)
            bits = sum(int(decoded[w, j]) << j for j in range(K))
            assert (bits, int(changed[w])) == (info, count)


# -----------------------------------------------------------------------------
# pytest entry, one simulator build per build option
# -----------------------------------------------------------------------------
# The Chase build is shared with the BER test, so both hold its lock.
def chase_build_dir(chase_en):
    return BUILD / ("soft" if chase_en else "hard")


def build_chase(chase_en):
    from cocotb_tools.runner import get_runner

    build_dir = chase_build_dir(chase_en)
    runner = get_runner("verilator")
    runner.build(
        sources=[asb_paths.rtl_dir() / name for name in SOURCES],
        hdl_toplevel="asb_chase",
        build_dir=build_dir,
        parameters={"CHASE_EN": chase_en},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O2",
                    "-CFLAGS", "-O1"] + COVERAGE,
    )
    return runner, build_dir


@pytest.mark.parametrize("chase_en", [1, 0])
def test_chase(chase_en):
    with asb_paths.build_lock(chase_build_dir(chase_en)):
        runner, build_dir = build_chase(chase_en)
        results = runner.test(
            hdl_toplevel="asb_chase",
            test_module="test_chase",
            testcase="chase_exact",
            build_dir=build_dir,
            test_dir=build_dir,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}",
                      f"+verilator+coverage+file+{build_dir / 'coverage_exact.dat'}"],
            extra_env={"ASB_CHASE_EN": str(chase_en)},
        )
    asb_paths.check_results(results, f"chase CHASE_EN={chase_en}")
