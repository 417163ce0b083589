# =============================================================================
# test_pas_match.py : matcher unit against the shaping code model
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pas_unit import (Cycle, Variant, assemble, build_and_run, mask,  # noqa: E402
                      pack_lanes, run_pipeline, variant_from_env)

from pas_code import k_of, match, weight_of  # noqa: E402

SEED = 20261222
W_W = 7
VARIANTS = {
    "n16": Variant("n16", 16, 1, 3),
    "n128": Variant("n128", 128, 5, 11),
}
GROUPS_PER_MODE = 200
GAP_RATE = 0.15


def latency(n):
    return 2 * n


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def garbage(rng, variant):
    def inputs():
        return {"i_bypass": rng.getrandbits(1), "i_weight": rng.getrandbits(W_W),
                "i_index": rng.getrandbits(variant.n * variant.lanes),
                "i_tag": rng.getrandbits(variant.tag_width)}
    return inputs


def group_cycle(rng, variant, weight, bypass, indices):
    n = variant.n
    blocks = [match(index, n, weight, bypass) for index in indices]
    if not bypass:
        assert all(weight_of(block) == weight for block in blocks)
    tag = rng.getrandbits(variant.tag_width)
    inputs = {"i_bypass": int(bypass), "i_weight": weight,
              "i_index": pack_lanes(indices, n), "i_tag": tag}
    expected = {"block": pack_lanes(blocks, n), "tag": tag}
    label = f"{'bypass' if bypass else 'shaped'} w={weight} indices={[hex(i) for i in indices]}"
    return Cycle(valid=True, inputs=inputs, expected=expected, label=label)


def exhaustive_groups(rng, variant):
    """Every index of every weight, and every bypass block, in random order."""
    n = variant.n
    modes = [(w, False, range(1 << k_of(n, w))) for w in range(1, n // 2 + 1)]
    modes += [(None, True, range(1 << n))]
    groups = []
    for weight, bypass, indices in modes:
        for start in range(0, len(indices), variant.lanes):
            chunk = list(indices[start:start + variant.lanes])
            chunk += [0] * (variant.lanes - len(chunk))
            group_weight = rng.randint(1, n // 2) if bypass else weight
            groups.append(group_cycle(rng, variant, group_weight, bypass, chunk))
    rng.shuffle(groups)
    return groups


def random_index(rng, k):
    kind = rng.random()
    if kind < 0.05:
        return 0
    if kind < 0.10:
        return mask(k)
    if kind < 0.20:
        # few or many ones, near the ends of the range
        value = rng.getrandbits(k)
        return value & rng.getrandbits(k) & rng.getrandbits(k) if rng.random() < 0.5 else \
            value | rng.getrandbits(k) | rng.getrandbits(k)
    return rng.getrandbits(k)


def random_groups(rng, variant, per_mode):
    n = variant.n
    plan = [(w, False) for w in range(1, n // 2 + 1) for _ in range(per_mode)]
    plan += [(rng.randint(1, n // 2), True) for _ in range(per_mode)]
    rng.shuffle(plan)
    groups = []
    for weight, bypass in plan:
        k = n if bypass else k_of(n, weight)
        indices = [random_index(rng, k) for _ in range(variant.lanes)]
        groups.append(group_cycle(rng, variant, weight, bypass, indices))
    return groups


def stimulus(rng, variant):
    idle = garbage(rng, variant)
    if variant.n <= 16:
        groups = exhaustive_groups(rng, variant)
    else:
        groups = random_groups(rng, variant, GROUPS_PER_MODE)
    in_flight = random_groups(rng, variant, 1)[:rng.randint(1, latency(variant.n) - 1)]
    cycles = assemble(rng, groups, in_flight, latency(variant.n), idle, GAP_RATE)
    return cycles, len(groups)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def match_model(dut):
    variant = variant_from_env()
    rng = random.Random(int(os.environ["ASB_PAS_SEED"]))
    cycles, groups = stimulus(rng, variant)

    def read_outputs(dut):
        return {"block": dut.o_block.value.to_unsigned(), "tag": dut.o_tag.value.to_unsigned()}

    def describe(cycle):
        return cycle.label + f" tag={cycle.inputs['i_tag']:#x}"

    stats = await run_pipeline(dut, cycles, latency(variant.n), read_outputs, describe)
    dut._log.info("%s: %d groups checked, %d flushed by reset, %d idle cycles checked, "
                  "%d gaps, %d reset cycles", variant.name, stats.checked, stats.flushed,
                  stats.idle_checked, stats.gaps, stats.reset_cycles)
    assert stats.checked == groups


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant", list(VARIANTS))
def test_pas_match(variant):
    build_and_run("match", VARIANTS[variant], "test_pas_match", SEED)
