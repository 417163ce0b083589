# =============================================================================
# test_budget.py : inner decoder target and the unlimited staircase decoder
# =============================================================================

import os

import pytest

from asb_model import calibrate

LONG = os.environ.get("ASB_LONG") == "1"
long_only = pytest.mark.skipif(not LONG, reason="long measurement, set ASB_LONG=1")

# ---------------------------------------------------------------------------
# Inner decoder within 5% of the floating-point Chase reference
# ---------------------------------------------------------------------------
MIN_ERRORS = 2000


def _inner_check(cycles_factor, seed):
    misses = []
    for snr, cycles in calibrate.INNER_POINTS:
        point = calibrate.inner_point(snr, cycles * cycles_factor, seed)
        ratio = calibrate.inner_ratio(point)
        print(f"Es/N0 {snr} dB sigma {point['sigma']:.2f} scale {point['scale']} "
              f"bits {point['bits']} fixed {point['fixed_errors']} "
              f"float {point['float_errors']} diff {100 * ratio:+.2f}%")
        if min(point["fixed_errors"], point["float_errors"]) < MIN_ERRORS * cycles_factor:
            misses.append(f"{snr} dB: too few errors")
        if abs(ratio) > calibrate.INNER_BOUND:
            misses.append(f"{snr} dB: {100 * ratio:+.2f}%")
    assert not misses, misses


def test_inner_ber_within_bound_of_float_reference():
    _inner_check(1, seed=5)


@long_only
def test_inner_ber_within_bound_long():
    _inner_check(10, seed=105)


# ---------------------------------------------------------------------------
# Unlimited decoder error-free wherever the fixed program is
# ---------------------------------------------------------------------------
def _budget_run(seeds, superframes, sigma=calibrate.FULL_BUDGET_SIGMA):
    rows = []
    for seed in seeds:
        sent, received, counts = calibrate.staircase_line(sigma, superframes, seed)
        two = calibrate.residual(sent, received, passes=2)
        fixed = calibrate.residual(sent, received, passes=3, check_invariant=True)
        unlimited = calibrate.residual(sent, received, unlimited=True)
        rows.append((seed, counts, two, fixed, unlimited))
        print(f"seed {seed} line {counts['line_errors']}/{counts['line_bits']} "
              f"inner {counts['inner_errors']}/{counts['inner_bits']} "
              f"residual 2 passes {two['errors']} 3 passes {fixed['errors']} "
              f"unlimited {unlimited['errors']} over {fixed['bits']} bits, "
              f"silent {fixed['silent']} unlimited cycles {unlimited['stats']['cycles']} "
              f"guard {unlimited['stats']['no_convergence']}")
    return rows


def _budget_check(rows):
    misses = [seed for seed, _, _, fixed, unl in rows if fixed["errors"] == 0 and unl["errors"]]
    clean = [seed for seed, _, _, fixed, _ in rows if fixed["errors"] == 0]
    short = [seed for seed, _, two, _, _ in rows if two["errors"]]
    guard = sum(unl["stats"]["no_convergence"] for *_, unl in rows)
    # the point must be one where the fixed program is error-free and needs
    # its third pass
    assert clean, "the fixed program is error-free on no seed"
    assert short, "two passes suffice on every seed"
    assert guard == 0, "the unlimited decoder reached its pass guard"
    assert not misses, f"unlimited decoder leaves errors where the fixed program does not: {misses}"


def test_unlimited_error_free_where_fixed_is():
    _budget_check(_budget_run(calibrate.BUDGET_SEEDS, superframes=3))


@long_only
def test_unlimited_error_free_where_fixed_is_long():
    _budget_check(_budget_run(range(100, 116), superframes=6))


@long_only
def test_unlimited_whole_chain_long():
    # packet by packet, since the first blocks after the restart may keep errors
    misses = []
    clean = 0
    for seed in (11, 12, 13, 14):
        point = calibrate.chain_point(calibrate.FULL_BUDGET_SIGMA, 6, seed)
        fixed, unlimited = point[3], point["unlimited"]
        print(f"seed {seed} line {point['line_errors']}/{point['line_bits']} "
              f"inner {point['inner_errors']}/{point['inner_bits']} "
              f"fixed {calibrate.packet_summary(fixed)} "
              f"unlimited {calibrate.packet_summary(unlimited)}")
        assert fixed and [i for i, *_ in fixed] == [i for i, *_ in unlimited]
        for (index, errors, _), (_, unlimited_errors, _) in zip(fixed, unlimited):
            clean += errors == 0
            if errors == 0 and unlimited_errors:
                misses.append((seed, index))
    assert clean, "no packet of the fixed program is error-free"
    assert not misses, misses
