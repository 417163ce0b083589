# =============================================================================
# pas_unit.py : harness and builds of the Assabet-PAS unit tests
# =============================================================================

import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parent / "model", HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import asb_paths  # noqa: E402

RESET_CYCLES = 4
CLOCK_PS = 2500


# -----------------------------------------------------------------------------
# Build variants
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Variant:
    name: str
    n: int
    lanes: int
    tag_width: int


def variant_from_env():
    return Variant(os.environ["ASB_PAS_VARIANT"], int(os.environ["ASB_PAS_N"]),
                   int(os.environ["ASB_PAS_LANES"]), int(os.environ["ASB_PAS_TAG_W"]))


def mask(width):
    return (1 << width) - 1


def pack_lanes(values, width):
    return sum(value << (width * lane) for lane, value in enumerate(values))


# -----------------------------------------------------------------------------
# Cycles
# -----------------------------------------------------------------------------
@dataclass
class Cycle:
    """One driven cycle: reset, input fields and the output expected later."""
    reset: bool = False
    valid: bool = False
    inputs: dict = field(default_factory=dict)
    expected: dict = None
    label: str = ""
    flushed: bool = False


IDLE = Cycle()


@dataclass
class RunStats:
    checked: int = 0
    flushed: int = 0
    idle_checked: int = 0
    gaps: int = 0
    reset_cycles: int = 0


def with_gaps(items, rng, gap_rate, idle):
    """Cycles of the items, with idle cycles of random garbage in between."""
    for item in items:
        while rng.random() < gap_rate:
            yield Cycle(inputs=idle(), label="gap")
        yield item


def flushed_cycles(items):
    """Valid cycles that a reset must drop before they leave."""
    for item in items:
        item.flushed = True
        item.label = "flushed " + item.label
    return items


def reset_cycles(count, garbage):
    """Reset cycles with valid garbage on the inputs, which must be dropped."""
    return [Cycle(reset=True, valid=True, inputs=garbage(), label="reset")
            for _ in range(count)]


def assemble(rng, groups, in_flight, latency, idle, gap_rate):
    """Reset, the first half of the groups, a reset over groups in flight, the
    second half.

    The pipeline drains before the in-flight groups enter, so that the mid-run
    reset drops only those, and they number fewer than latency.
    """
    assert 0 < len(in_flight) < latency
    split = len(groups) // 2
    cycles = reset_cycles(RESET_CYCLES, idle)
    cycles += [Cycle(inputs=idle(), label="gap") for _ in range(rng.randint(0, 5))]
    cycles += list(with_gaps(groups[:split], rng, gap_rate, idle))
    cycles += [Cycle(inputs=idle(), label="gap") for _ in range(latency)]
    cycles += flushed_cycles(in_flight)
    cycles += reset_cycles(rng.randint(1, 3), idle)
    cycles += list(with_gaps(groups[split:], rng, gap_rate, idle))
    return cycles


# -----------------------------------------------------------------------------
# Pipeline check
# -----------------------------------------------------------------------------
async def run_pipeline(dut, cycles, latency, read_outputs, describe):
    """Drives the cycles and checks every output cycle against them.

    An output is expected exactly latency cycles after a valid input that no
    reset cycle followed before it left. o_valid must be low in every other
    cycle from the first edge in reset on.
    """
    Clock(dut.i_clk, CLOCK_PS, unit="ps").start()
    stats = RunStats()
    if not cycles or not cycles[0].reset:
        raise ValueError("a run starts in reset")

    handles = [(name, getattr(dut, name)) for name in cycles[0].inputs]
    reset, valid_in, valid_out = dut.i_rst_n, dut.i_valid, dut.o_valid
    resets = []
    total = len(cycles) + latency + 2
    for step in range(total):
        await FallingEdge(dut.i_clk)

        # output of the cycle driven latency cycles ago
        if step >= 1:
            source = step - latency
            known = 0 <= source < len(cycles)
            live = known and cycles[source].valid and not any(resets[source:step])
            if live and cycles[source].flushed:
                raise ValueError(f"cycle {source} is to be flushed, but no reset follows it")
            if known and cycles[source].flushed:
                stats.flushed += 1
            valid = int(valid_out.value)
            if live:
                want = cycles[source].expected
                if valid != 1:
                    raise AssertionError(f"cycle {step}: o_valid low, expected output of "
                                         f"{describe(cycles[source])}")
                got = read_outputs(dut)
                if got != want:
                    raise AssertionError(f"cycle {step}: {describe(cycles[source])}\n"
                                         f"  expected {want}\n  observed {got}")
                stats.checked += 1
            else:
                if valid != 0:
                    raise AssertionError(f"cycle {step}: o_valid high without an input "
                                         f"{latency} cycles before")
                stats.idle_checked += 1

        # next input
        cycle = cycles[step] if step < len(cycles) else IDLE
        reset.value = 0 if cycle.reset else 1
        valid_in.value = int(cycle.valid)
        for name, handle in handles:
            if name in cycle.inputs:
                handle.value = cycle.inputs[name]
        resets.append(cycle.reset)
        stats.reset_cycles += cycle.reset
        stats.gaps += cycle.label == "gap"

    return stats


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
def build_and_run(unit, variant, test_module, seed, parameters=None, wrapper=None):
    """Builds the unit, or the wrapper of dv/pas/unit around it, and runs the
    cocotb tests of test_module."""
    from cocotb_tools.runner import get_runner

    rtl = asb_paths.rtl_dir()
    sources = [rtl / "pas" / "asb_pas_binom_pkg.sv", rtl / "pas" / "asb_pas_pkg.sv",
               rtl / "pas" / f"asb_pas_{unit}.sv"]
    toplevel = f"asb_pas_{unit}"
    if wrapper:
        sources.append(HERE / f"{wrapper}.sv")
        toplevel = wrapper
    if parameters is None:
        parameters = {"N": variant.n, "LANES": variant.lanes, "TAG_W": variant.tag_width}
    build = asb_paths.build_dir(f"pas_{unit}") / variant.name
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=toplevel,
        parameters=parameters,
        build_dir=build,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                    "-O2"] + asb_paths.coverage_args(),
        timescale=("1ns", "1ps"),
        waves=False,
    )
    xml = build / "results.xml"
    xml.unlink(missing_ok=True)
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        build_dir=build,
        test_dir=build,
        results_xml=str(xml),
        extra_env={"ASB_PAS_VARIANT": variant.name, "ASB_PAS_N": str(variant.n),
                   "ASB_PAS_LANES": str(variant.lanes),
                   "ASB_PAS_TAG_W": str(variant.tag_width), "ASB_PAS_SEED": str(seed)},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed % 1000 + 1}",
                  f"+verilator+coverage+file+{build / f'coverage_pas_{unit}.dat'}"],
    )
    asb_paths.check_results(xml, f"{unit} {variant.name}")
