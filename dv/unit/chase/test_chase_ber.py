# =============================================================================
# test_chase_ber.py : inner decoder BER against a floating-point Chase decoder
# =============================================================================

from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import asb_paths
import chase_model as model
from test_chase import BUILD, SEED, build_chase, chase_build_dir, pack_llrs

N = model.N
K = model.K
WORDS = model.WORDS
REPORT = BUILD / "ber_report.txt"

# Es/N0 per polarization in dB, with Es = 2 (32^2 + 96^2) / 2 = 10240 and
# N0 = 2 sigma^2, and the cycles run at each point (3,000 to 10,000 errors)
POINTS = ((13.2, 900), (13.9, 1200), (14.4, 2600))
ES = 32 ** 2 + 96 ** 2

# The receiver sets the scale from its noise estimate: scale = 1.5 * 2^14 /
# sigma^2 makes one LLR step 2/3 of a natural-log unit, since the max-log
# LLR is 64 f / sigma^2 and the quantized LLR is f scale / 256.
SCALE_GAIN = 1.5 * 2 ** 14
BOUND = 0.05
MIN_ERRORS = 2000


def noise_sigma(snr_db):
    return float(np.sqrt(ES / (2 * 10 ** (snr_db / 10))))


def receiver_scale(sigma):
    return int(min(255, round(SCALE_GAIN / sigma ** 2)))


# -----------------------------------------------------------------------------
# Channel and demapper
# -----------------------------------------------------------------------------
def label_metrics(x):
    """Max-log metrics (f0, f1) of axis samples, in sample units."""
    mag = np.abs(x)
    f0 = np.where(mag <= 64, x, 2 * x - 64 * np.sign(x))
    return f0, mag - 64


def quantize(f, scale):
    mag = np.minimum(15, (np.abs(f).astype(np.int64) * scale + 128) >> 8)
    return np.where(f < 0, -mag, mag)


def channel(rng, words, sigma):
    """Information bits, quantized LLRs and unquantized LLRs of random words."""
    info = rng.integers(0, 2, (words, K), dtype=np.int64)
    code = model.encode_array(info).astype(np.int64)
    sign_label = code[:, 0::2]
    level_label = code[:, 1::2]
    level = (1 - 2 * sign_label) * np.where(level_label == 0, 96, 32)
    received = level + rng.normal(0.0, sigma, level.shape)
    sample = np.clip(np.rint(received), -128, 127).astype(np.int64)

    scale = receiver_scale(sigma)
    f0, f1 = label_metrics(sample)
    fixed = np.empty((words, N), dtype=np.int64)
    fixed[:, 0::2] = quantize(f0, scale)
    fixed[:, 1::2] = quantize(f1, scale)

    f0, f1 = label_metrics(received)
    real = np.empty((words, N))
    real[:, 0::2] = f0
    real[:, 1::2] = f1
    return info, fixed, real


def unpack_info(value):
    bits = np.frombuffer(value.to_bytes((WORDS * K + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(bits, bitorder="little")[:WORDS * K].reshape(WORDS, K)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
async def decode_rtl(dut, llrs):
    """RTL information bits (words, 119) for a back-to-back run of cycles."""
    cycles = llrs.shape[0] // WORDS
    out = []
    step = 0
    while len(out) < cycles:
        await FallingEdge(dut.i_clk)
        if int(dut.o_valid.value):
            out.append(unpack_info(dut.o_info.value.to_unsigned()))
        if step < cycles:
            dut.i_valid.value = 1
            dut.i_llr.value = pack_llrs(llrs[WORDS * step:WORDS * (step + 1)].reshape(-1))
        else:
            dut.i_valid.value = 0
        step += 1
        assert step < cycles + 20, "outputs missing"
    return np.concatenate(out)


@cocotb.test()
async def chase_ber(dut):
    rng = np.random.default_rng(SEED)
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())
    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_llr.value = 0
    dut.i_tag.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    lines = [f"{'Es/N0 dB':>8}  {'sigma':>6}  {'scale':>5}  {'bits':>9}  {'pre-FEC':>9}  "
             f"{'BER RTL':>9}  {'BER float':>9}  {'rel diff':>8}"]
    misses = []
    for snr_db, cycles in POINTS:
        sigma = noise_sigma(snr_db)
        info, fixed, real = channel(rng, cycles * WORDS, sigma)
        rtl = await decode_rtl(dut, fixed)
        reference, _ = model.chase_array(real)
        bits = info.size
        rtl_errors = int((rtl != info).sum())
        float_errors = int((reference[:, :K] != info).sum())
        pre_errors = int(((real[:, :K] < 0) != info).sum())
        rel = (rtl_errors - float_errors) / float_errors
        lines.append(f"{snr_db:8.1f}  {sigma:6.2f}  {receiver_scale(sigma):5d}  {bits:9d}  "
                     f"{pre_errors / bits:9.2e}  {rtl_errors / bits:9.2e}  "
                     f"{float_errors / bits:9.2e}  {100 * rel:+7.2f}%")
        if min(rtl_errors, float_errors) < MIN_ERRORS:
            misses.append(f"{snr_db} dB: too few errors")
        if abs(rel) > BOUND:
            misses.append(f"{snr_db} dB: {100 * rel:+.2f}%")

    REPORT.write_text("\n".join(lines) + "\n")
    for line in lines:
        dut._log.info(line)
    assert not misses, "BER bound missed: " + ", ".join(misses)


# -----------------------------------------------------------------------------
# pytest entry, on the Chase build of test_chase
# -----------------------------------------------------------------------------
def test_chase_ber():
    with asb_paths.build_lock(chase_build_dir(1)):
        runner, build_dir = build_chase(1)
        results = runner.test(
            hdl_toplevel="asb_chase",
            test_module="test_chase_ber",
            testcase="chase_ber",
            build_dir=build_dir,
            test_dir=build_dir,
            results_xml=None,
            plusargs=[f"+verilator+coverage+file+{build_dir / 'coverage_ber.dat'}"],
        )
    asb_paths.check_results(results, "chase BER")
    print(Path(REPORT).read_text())
