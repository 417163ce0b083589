# =============================================================================
# calibrate.py : decoder margins against noise
# =============================================================================

import argparse
import sys

import numpy as np

from . import channel, hamming, line, receive, transmit
from .chain import RxConfig, RxModel
from .params import (BLK_ROWS, GRP_ROWS, GRP_TICKS, HAM_K, HAM_N, HAM_WORDS, LINE_BITS,
                     ROW_BITS, ROW_INFO, SCALE_RESET, SF_BLOCKS, SF_GROUPS, SF_ROWS, SF_TICKS)
from .staircase import StaircaseDecoder

# The scale sets one LLR step to 2/3 of a natural-log unit. The max-log LLR
# is 64 f / sigma^2 and the quantized LLR is f scale / 256.
SCALE_GAIN = 1.5 * 2 ** 14

# Inner decoder target: fixed-point Chase BER within 5% of the float reference
INNER_BOUND = 0.05
INNER_POINTS = ((13.2, 900), (13.9, 1200), (14.4, 2600))     # (Es/N0 dB, cycles)

# Steady-state full-budget point at the reset scale, from a sweep of this
# module. Most runs need the third pass there, and the fixed program is
# error-free on about half of them.
FULL_BUDGET_SIGMA = 14.32
BUDGET_SEEDS = (1, 2, 3, 4)

# Blocks after a restart left out of the steady-state count. G(0) is never
# decoded, so B(0) has one component code only and its residual errors can
# reach B(2) and B(3).
FIRST_COUNTED = 4


def receiver_scale(sigma):
    return int(min(255, round(SCALE_GAIN / sigma ** 2)))


# ---------------------------------------------------------------------------
# Inner decoder against the floating-point Chase reference
# ---------------------------------------------------------------------------
def inner_point(snr, cycles, seed, scale=None):
    """Chase output errors of the fixed-point chain and of the float reference.

    The fixed-point path takes the received values through the ADC, the
    demapper and the quantizer. The reference decodes max-log LLRs of the
    received values in floating point, with no rounding and no saturation.
    Returns a dict of bit counts.
    """
    sigma = channel.noise_sigma(snr)
    if scale is None:
        scale = receiver_scale(sigma)
    rng = np.random.default_rng(seed)
    info = rng.integers(0, 2, (cycles, HAM_WORDS, HAM_K), dtype=np.uint8)
    words = hamming.encode(info)
    samples = line.map_bits(line.words_to_line(words))
    received = channel.awgn_float(samples, sigma, seed + 1)

    fixed_llr = receive.demap(channel.adc(received), scale, scale)
    float_llr = receive.llr_float(received, sigma)
    fixed, _ = receive.chase(fixed_llr.reshape(-1, HAM_WORDS, HAM_N))
    reference, _ = receive.chase(float_llr.reshape(-1, HAM_WORDS, HAM_N))
    sent = words.reshape(cycles, LINE_BITS)
    return {
        "snr": snr, "sigma": sigma, "scale": scale, "bits": int(info.size),
        "line_errors": int(np.count_nonzero(receive.hard(float_llr) != sent)),
        "line_bits": int(sent.size),
        "fixed_errors": int(np.count_nonzero(fixed != info)),
        "float_errors": int(np.count_nonzero(reference != info)),
    }


def inner_ratio(point):
    return point["fixed_errors"] / point["float_errors"] - 1.0


# ---------------------------------------------------------------------------
# Staircase chain over an AWGN line
# ---------------------------------------------------------------------------
def staircase_line(sigma, superframes, seed, scale=SCALE_RESET, chase=True):
    """Encoded blocks and the blocks the inner decoder delivers for them.

    Random information is staircase encoded from a zero block, carried by
    the interleaver, the Hamming code and the mapper over AWGN, demapped and
    Chase decoded. Framing and scrambling change nothing here, so they are
    left out. Returns (sent blocks, received blocks, counts).
    """
    rng = np.random.default_rng(seed)
    sent = []
    received = []
    counts = {"line_errors": 0, "line_bits": 0, "inner_errors": 0, "inner_bits": 0}
    prev = np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)
    for s in range(superframes):
        blocks = []
        for _ in range(SF_BLOCKS):
            info = rng.integers(0, 2, (BLK_ROWS, ROW_INFO), dtype=np.uint8)
            prev = transmit.staircase_encode(prev, info)
            blocks.append(prev)
        rows = np.concatenate(blocks).reshape(SF_GROUPS, GRP_ROWS, ROW_BITS)
        info_bits = line.interleave(rows)
        bits = line.words_to_line(hamming.encode(info_bits)).reshape(SF_TICKS, LINE_BITS)
        samples = channel.awgn(line.map_bits(bits), sigma, seed * 1009 + s)
        llr = receive.demap(samples, scale, scale)
        decoded, _ = receive.chase(llr.reshape(SF_TICKS, HAM_WORDS, HAM_N), enable=chase)
        decoded = decoded.reshape(SF_GROUPS, GRP_TICKS, HAM_WORDS, HAM_K)
        counts["line_errors"] += int(np.count_nonzero(receive.hard(llr) != bits))
        counts["line_bits"] += int(bits.size)
        counts["inner_errors"] += int(np.count_nonzero(decoded != info_bits))
        counts["inner_bits"] += int(info_bits.size)
        out = line.deinterleave(decoded).reshape(SF_BLOCKS, BLK_ROWS, ROW_BITS)
        sent.extend(blocks)
        received.extend(out)
    return sent, received, counts


def residual(sent, received, passes=3, unlimited=False, first_counted=FIRST_COUNTED,
             check_invariant=False):
    """Residual information-bit errors of the blocks delivered from first_counted on.

    Returns a dict with the errors, the bits counted, the erroneous and
    flagged blocks, the erroneous blocks that left without TUSER (silent),
    and the decoder statistics.
    """
    dec = StaircaseDecoder(passes=passes, unlimited=unlimited, check_invariant=check_invariant)
    result = {"errors": 0, "bits": 0, "blocks": 0, "bad_blocks": [], "flagged": 0,
              "silent": 0}
    for block in received:
        out = dec.push_block(block)
        if out is None or not out.deliver or out.index < first_counted:
            continue
        errors = int(np.count_nonzero(out.bits[:, :ROW_INFO] != sent[out.index][:, :ROW_INFO]))
        result["errors"] += errors
        result["bits"] += BLK_ROWS * ROW_INFO
        result["blocks"] += 1
        result["flagged"] += int(out.uncorrectable)
        if errors:
            result["bad_blocks"].append(out.index)
            result["silent"] += int(not out.uncorrectable)
    result["stats"] = dict(dec.stats)
    return result


def sweep(sigmas, superframes, seeds, scale=SCALE_RESET, programs=(1, 2, 3, "unlimited")):
    """Residual errors per program over seeds at each sigma; one row per sigma."""
    rows = []
    for sigma in sigmas:
        row = {"sigma": sigma, "line_errors": 0, "line_bits": 0, "inner_errors": 0,
               "inner_bits": 0, "third_pass_flips": 0}
        for program in programs:
            row[program] = {"errors": 0, "bits": 0, "bad_seeds": []}
        for seed in seeds:
            sent, received, counts = staircase_line(sigma, superframes, seed, scale)
            for key, value in counts.items():
                row[key] += value
            for program in programs:
                unlimited = program == "unlimited"
                res = residual(sent, received, 3 if unlimited else program, unlimited)
                row[program]["errors"] += res["errors"]
                row[program]["bits"] += res["bits"]
                if res["errors"]:
                    row[program]["bad_seeds"].append(seed)
                if program == 3:
                    row["third_pass_flips"] += res["stats"]["pass_flips"][2]
        rows.append(row)
    return rows


def chain_point(sigma, superframes, seed, programs=(3, "unlimited"), scale=SCALE_RESET):
    """Residual errors of the whole receive model on a noisy 1x400G line.

    The markers are kept noiseless so that lock does not depend on the
    noise. Returns a dict with the line and Chase counts and, per program,
    the bit errors and TUSER of every delivered packet as (index, errors, tuser).
    """
    rng = np.random.default_rng(seed)
    lt = transmit.LineTx(0)
    transmit.feed_random(lt, rng, superframes + 1)
    bits, _ = lt.cycles(SF_TICKS * superframes)
    clean = line.map_bits(bits)
    noisy = channel.awgn(clean, sigma, seed + 1)
    for c in range(0, noisy.shape[0], SF_TICKS):
        noisy = channel.keep_clean(noisy, clean, c, channel.marker_symbols())
    llr = receive.demap(noisy, scale, scale)
    info, _ = receive.chase(llr.reshape(-1, HAM_WORDS, HAM_N))
    out = {"sigma": sigma,
           "line_errors": int(np.count_nonzero(receive.hard(llr) != bits)),
           "line_bits": int(bits.size),
           "inner_errors": int(np.count_nonzero(info != line.line_to_words(bits)[..., :HAM_K])),
           "inner_bits": int(info.size)}
    log = lt.client_row_log(0)
    for program in programs:
        unlimited = program == "unlimited"
        cfg = RxConfig(chmap=0, scale_x=scale, scale_y=scale,
                       passes=3 if unlimited else program, unlimited=unlimited)
        result = RxModel(cfg).run(noisy)[0]
        packets = []
        for packet in result.packets:
            first = packet.sf * SF_ROWS + packet.blk * BLK_ROWS
            sent = np.frombuffer(b"".join(log[first:first + BLK_ROWS]), dtype=np.uint8)
            got = np.frombuffer(packet.data, dtype=np.uint8)
            packets.append((packet.index, int(np.unpackbits(sent ^ got).sum()), packet.tuser))
        out[program] = packets
    return out


def packet_summary(packets):
    """(bit errors, flagged packets, packets, packets with errors, of them without TUSER)."""
    return (sum(e for _, e, _ in packets), sum(int(t) for *_, t in packets), len(packets),
            [i for i, e, _ in packets if e], [i for i, e, t in packets if e and not t])


# ---------------------------------------------------------------------------
# Command line
# ---------------------------------------------------------------------------
def main(argv=None):
    parser = argparse.ArgumentParser(description="decoder margins against noise")
    parser.add_argument("--sigma", type=float, nargs="+", default=[14.0, 14.1, 14.2, 14.3])
    parser.add_argument("--superframes", type=int, default=4)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3, 4])
    parser.add_argument("--scale", type=int, default=SCALE_RESET)
    parser.add_argument("--inner", action="store_true", help="inner decoder points only")
    parser.add_argument("--chain", action="store_true", help="whole receive model, 1x400G")
    args = parser.parse_args(argv)

    if args.chain:
        for sigma in args.sigma:
            for seed in args.seeds:
                p = chain_point(sigma, args.superframes, seed, programs=(2, 3, "unlimited"),
                                scale=args.scale)
                print(f"sigma {sigma:5.2f} seed {seed} line {p['line_errors']}/{p['line_bits']} "
                      f"inner {p['inner_errors']}/{p['inner_bits']} "
                      + " ".join(f"{k}: {packet_summary(p[k])}" for k in (2, 3, "unlimited")))
                sys.stdout.flush()
        return

    if args.inner:
        print(f"{'Es/N0':>6} {'sigma':>6} {'scale':>5} {'bits':>9} {'line BER':>9} "
              f"{'fixed':>7} {'float':>7} {'diff':>7}")
        for snr, cycles in INNER_POINTS:
            p = inner_point(snr, cycles, seed=5)
            print(f"{snr:6.1f} {p['sigma']:6.2f} {p['scale']:5d} {p['bits']:9d} "
                  f"{p['line_errors'] / p['line_bits']:9.3e} {p['fixed_errors']:7d} "
                  f"{p['float_errors']:7d} {100 * inner_ratio(p):+6.2f}%")
        return

    programs = (1, 2, 3, "unlimited")
    print(f"{'sigma':>6} {'line BER':>9} {'inner BER':>9} {'bits':>10} "
          + " ".join(f"{str(p):>10}" for p in programs) + f" {'pass 3':>7}")
    for row in sweep(args.sigma, args.superframes, args.seeds, args.scale, programs):
        cells = " ".join(f"{row[p]['errors']:10d}" for p in programs)
        print(f"{row['sigma']:6.2f} {row['line_errors'] / row['line_bits']:9.3e} "
              f"{row['inner_errors'] / row['inner_bits']:9.3e} {row[3]['bits']:10d} "
              f"{cells} {row['third_pass_flips']:7d}")
        sys.stdout.flush()


if __name__ == "__main__":
    main()
