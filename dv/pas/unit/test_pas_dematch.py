# =============================================================================
# test_pas_dematch.py : dematcher unit against the shaping code model
# =============================================================================

import os
import random
import sys
from math import comb
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pas_unit import (Cycle, Variant, assemble, build_and_run, pack_lanes,  # noqa: E402
                      run_pipeline, variant_from_env)

from pas_code import dematch, k_of, unrank  # noqa: E402

SEED = 20261223
W_W = 7
K_W = 8
VARIANTS = {
    "n16": Variant("n16", 16, 1, 3),
    "n128": Variant("n128", 128, 5, 11),
}
GROUPS_PER_MODE = 200
GAP_RATE = 0.15
GAP_RATE_EXHAUSTIVE = 0.05


def latency(n):
    return 2 * n + 1


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def garbage(rng, variant):
    def inputs():
        return {"i_bypass": rng.getrandbits(1), "i_weight": rng.getrandbits(W_W),
                "i_k": rng.getrandbits(K_W),
                "i_block": rng.getrandbits(variant.n * variant.lanes),
                "i_tag": rng.getrandbits(variant.tag_width)}
    return inputs


def group_cycle(rng, variant, weight, bypass, blocks):
    n = variant.n
    k = n if bypass else k_of(n, weight)
    results = [dematch(block, n, weight, k, bypass) for block in blocks]
    tag = rng.getrandbits(variant.tag_width)
    inputs = {"i_bypass": int(bypass), "i_weight": weight, "i_k": k,
              "i_block": pack_lanes(blocks, n), "i_tag": tag}
    expected = {"bits": pack_lanes([bits for bits, _, _ in results], n),
                "invalid": pack_lanes([int(invalid) for _, invalid, _ in results], 1),
                "range": pack_lanes([int(out) for _, _, out in results], 1),
                "tag": tag}
    label = f"{'bypass' if bypass else 'shaped'} w={weight} k={k} blocks={[hex(b) for b in blocks]}"
    return Cycle(valid=True, inputs=inputs, expected=expected, label=label)


def exhaustive_groups(rng, variant):
    """Every block at every weight, and in bypass, in random order."""
    n = variant.n
    modes = [(w, False) for w in range(1, n // 2 + 1)] + [(None, True)]
    groups = []
    for weight, bypass in modes:
        for start in range(0, 1 << n, variant.lanes):
            chunk = [value & ((1 << n) - 1) for value in range(start, start + variant.lanes)]
            group_weight = rng.randint(1, n // 2) if bypass else weight
            groups.append(group_cycle(rng, variant, group_weight, bypass, chunk))
    rng.shuffle(groups)
    return groups


def flip_bits(rng, block, n, count):
    for position in rng.sample(range(n), count):
        block ^= 1 << position
    return block


def random_block(rng, n, w):
    """Valid, out-of-range, invalid and edge blocks of weight w."""
    k = k_of(n, w)
    total = comb(n, w)
    kind = rng.random()
    if kind < 0.45:
        return unrank(rng.getrandbits(k), n, w)
    if kind < 0.60 and total > 1 << k:
        return unrank(rng.randrange(1 << k, total), n, w)
    if kind < 0.70:
        # a single line error changes the weight
        return flip_bits(rng, unrank(rng.getrandbits(k), n, w), n, 1)
    if kind < 0.80:
        # a swap of a one and a zero keeps the weight
        block = unrank(rng.getrandbits(k), n, w)
        ones = [p for p in range(n) if block >> p & 1]
        zeros = [p for p in range(n) if not block >> p & 1]
        return block ^ (1 << rng.choice(ones)) ^ (1 << rng.choice(zeros))
    if kind < 0.90:
        # any weight
        return sum(1 << p for p in rng.sample(range(n), rng.randint(0, n)))
    edges = [0, (1 << n) - 1, unrank(0, n, w), unrank((1 << k) - 1, n, w),
             unrank(total - 1, n, w)]
    if total > 1 << k:
        edges.append(unrank(1 << k, n, w))
    edges.append(sum(1 << p for p in rng.sample(range(n), min(n, w + 1))))
    edges.append(sum(1 << p for p in rng.sample(range(n), w - 1)))
    return rng.choice(edges)


def random_groups(rng, variant, per_mode):
    n = variant.n
    plan = [(w, False) for w in range(1, n // 2 + 1) for _ in range(per_mode)]
    plan += [(rng.randint(1, n // 2), True) for _ in range(per_mode)]
    rng.shuffle(plan)
    groups = []
    for weight, bypass in plan:
        if bypass:
            blocks = [rng.getrandbits(n) if rng.random() < 0.7 else random_block(rng, n, weight)
                      for _ in range(variant.lanes)]
        else:
            blocks = [random_block(rng, n, weight) for _ in range(variant.lanes)]
        groups.append(group_cycle(rng, variant, weight, bypass, blocks))
    return groups


def stimulus(rng, variant):
    idle = garbage(rng, variant)
    if variant.n <= 16:
        groups, gap_rate = exhaustive_groups(rng, variant), GAP_RATE_EXHAUSTIVE
    else:
        groups, gap_rate = random_groups(rng, variant, GROUPS_PER_MODE), GAP_RATE
    in_flight = random_groups(rng, variant, 1)[:rng.randint(1, latency(variant.n) - 1)]
    cycles = assemble(rng, groups, in_flight, latency(variant.n), idle, gap_rate)
    return cycles, groups


def outcome_counts(groups, lanes):
    counts = {"valid": 0, "invalid": 0, "range": 0}
    for group in groups:
        if group.inputs["i_bypass"]:
            continue
        for lane in range(lanes):
            if group.expected["invalid"] >> lane & 1:
                counts["invalid"] += 1
            elif group.expected["range"] >> lane & 1:
                counts["range"] += 1
            else:
                counts["valid"] += 1
    return counts


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def dematch_model(dut):
    variant = variant_from_env()
    rng = random.Random(int(os.environ["ASB_PAS_SEED"]))
    cycles, groups = stimulus(rng, variant)
    counts = outcome_counts(groups, variant.lanes)

    def read_outputs(dut):
        return {"bits": dut.o_bits.value.to_unsigned(),
                "invalid": dut.o_invalid.value.to_unsigned(),
                "range": dut.o_range.value.to_unsigned(),
                "tag": dut.o_tag.value.to_unsigned()}

    def describe(cycle):
        return cycle.label + f" tag={cycle.inputs['i_tag']:#x}"

    stats = await run_pipeline(dut, cycles, latency(variant.n), read_outputs, describe)
    dut._log.info("%s: %d groups checked (%d valid, %d invalid, %d out-of-range shaped "
                  "blocks), %d flushed by reset, %d idle cycles checked, %d gaps, "
                  "%d reset cycles", variant.name, stats.checked, counts["valid"],
                  counts["invalid"], counts["range"], stats.flushed, stats.idle_checked,
                  stats.gaps, stats.reset_cycles)
    assert stats.checked == len(groups)
    assert min(counts.values()) > 0


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant", list(VARIANTS))
def test_pas_dematch(variant):
    build_and_run("dematch", VARIANTS[variant], "test_pas_dematch", SEED)
