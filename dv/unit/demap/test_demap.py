# =============================================================================
# test_demap.py : demapper unit test against the LLR formula
# =============================================================================

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from asb_paths import build_dir, check_results, coverage_args, rtl_dir

BUILD = build_dir("demap")
COVERAGE = coverage_args()

SYMS = 160
AXES = 4
SAMPLES = SYMS * AXES
LLRS = 2 * SAMPLES
LLR_W = 5
LATENCY = 2
RESET_CYCLES = 3
SCALES = (0x00, 0x01, 0x20, 0x55, 0xFF)
SEED = 20261220


# -----------------------------------------------------------------------------
# Reference: the formula of the specification, one value at a time
# -----------------------------------------------------------------------------
def sign(value):
    return (value > 0) - (value < 0)


def label_metrics(v):
    f0 = v if abs(v) <= 64 else 2 * v - 64 * sign(v)
    f1 = abs(v) - 64
    return f0, f1


def quantize(f, scale):
    return sign(f) * min(15, (abs(f) * scale + 128) >> 8)


# every (sample, scale) pair computed once; index [v + 128][scale]
LLR_TABLE = np.array([[[quantize(f, s) for f in label_metrics(v)] for s in range(256)]
                      for v in range(-128, 128)], dtype=np.int64)


def expected_llrs(samples, scale_x, scale_y):
    """LLRs 0..1279 of one cycle; samples[4 s + a] is axis a of symbol s."""
    samples = np.asarray(samples, dtype=np.int64)
    scale = np.where(np.arange(SAMPLES) % AXES < 2, scale_x, scale_y)
    pair = LLR_TABLE[samples + 128, scale]               # (640, 2)
    return pair.reshape(-1)


# -----------------------------------------------------------------------------
# Bus packing
# -----------------------------------------------------------------------------
def pack_samples(samples):
    return int.from_bytes(np.asarray(samples, dtype=np.int8).tobytes(), "little")


def pack_llrs(llrs):
    fields = np.asarray(llrs, dtype=np.int64) & ((1 << LLR_W) - 1)
    bits = ((fields[:, None] >> np.arange(LLR_W)) & 1).astype(np.uint8).reshape(-1)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def exhaustive_cycles(scale_x, scale_y):
    """256 cycles in which every field takes every value -128..127 once."""
    offset = (np.arange(SAMPLES) * 37) % 256
    for c in range(256):
        yield ((offset + c) % 256) - 128, scale_x, scale_y


def stimulus(rng):
    pairs = list(zip(SCALES, reversed(SCALES)))
    pairs += [(0x55, 0x20)]
    pairs += [(rng.randrange(256), rng.randrange(256)) for _ in range(3)]
    for scale_x, scale_y in pairs:
        yield from exhaustive_cycles(scale_x, scale_y)
    # random buses with a new scale in every cycle
    for _ in range(400):
        samples = np.array([rng.randrange(-128, 128) for _ in range(SAMPLES)])
        yield samples, rng.randrange(256), rng.randrange(256)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def demap_formula(dut):
    rng = random.Random(SEED)
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())

    # reset with valid input on the bus: only the valid bits are reset, and
    # they hold o_valid low from the first edge in reset
    dut.i_rst_n.value = 0
    dut.i_valid.value = 1
    dut.i_sym.value = rng.getrandbits(32 * SYMS)
    dut.i_scale_x.value = rng.randrange(256)
    dut.i_scale_y.value = rng.randrange(256)
    await FallingEdge(dut.i_clk)
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.i_clk)
        assert int(dut.o_valid.value) == 0, f"reset cycle {cycle}: o_valid during reset"
        dut.i_sym.value = rng.getrandbits(32 * SYMS)
    dut.i_valid.value = 0
    dut.i_rst_n.value = 1

    sent = []                                            # expected output per cycle, or None
    checked = 0
    gaps = 0
    after_reset = 0
    source = stimulus(rng)
    pending = True
    step = 0
    while pending or step < len(sent) + LATENCY:
        await FallingEdge(dut.i_clk)

        # the first outputs after reset follow the reset valid bits
        if step < LATENCY:
            assert int(dut.o_valid.value) == 0, f"cycle {step}: o_valid just after reset"
            after_reset += 1

        # output of the cycle driven LATENCY cycles ago
        if step >= LATENCY and step - LATENCY < len(sent):
            want = sent[step - LATENCY]
            valid = int(dut.o_valid.value)
            if want is None:
                assert valid == 0, f"cycle {step}: o_valid without input"
            else:
                assert valid == 1, f"cycle {step}: o_valid missing"
                got = dut.o_llr.value.to_unsigned()
                if got != want:
                    diff = [b for b in range(LLRS) if ((got ^ want) >> (LLR_W * b)) & 31]
                    raise AssertionError(f"cycle {step}: {len(diff)} LLRs differ, first {diff[:8]}")
                checked += 1

        # next input: a gap with garbage on the bus, or the next stimulus cycle
        if pending and rng.random() < 0.1:
            dut.i_valid.value = 0
            dut.i_sym.value = rng.getrandbits(32 * SYMS)
            dut.i_scale_x.value = rng.randrange(256)
            dut.i_scale_y.value = rng.randrange(256)
            sent.append(None)
            gaps += 1
        elif pending:
            item = next(source, None)
            if item is None:
                pending = False
                dut.i_valid.value = 0
                sent.append(None)
            else:
                samples, scale_x, scale_y = item
                dut.i_valid.value = 1
                dut.i_sym.value = pack_samples(samples)
                dut.i_scale_x.value = scale_x
                dut.i_scale_y.value = scale_y
                sent.append(pack_llrs(expected_llrs(samples, scale_x, scale_y)))
        else:
            dut.i_valid.value = 0
        step += 1

    dut._log.info("checked %d valid cycles, %d gaps, %d reset cycles and %d cycles after reset",
                  checked, gaps, RESET_CYCLES, after_reset)
    assert after_reset == LATENCY
    assert checked == 9 * 256 + 400
    assert gaps > 100


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
def test_demap():
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    runner.build(
        sources=[rtl_dir() / "asb_pkg.sv", rtl_dir() / "asb_demap.sv"],
        hdl_toplevel="asb_demap",
        build_dir=BUILD,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-O2"] + COVERAGE,
    )
    results = runner.test(
        hdl_toplevel="asb_demap",
        test_module="test_demap",
        build_dir=BUILD,
        test_dir=BUILD,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED % 1000}",
                  f"+verilator+coverage+file+{BUILD / 'coverage_demap.dat'}"],
    )
    check_results(results, "demap")
