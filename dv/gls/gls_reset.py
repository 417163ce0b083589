# =============================================================================
# gls_reset.py : control outputs of a netlist known after reset
# =============================================================================

import os
import re

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

RESET_CYCLES = 16
WATCH_CYCLES = 32


def pairs(name):
    """NAME=VALUE words of an environment variable, as (name, int) pairs."""
    words = os.environ.get(name, "").split()
    return [(word.split("=")[0], int(word.split("=")[1], 0)) for word in words]


def control_bits(dut, name):
    """Value string of a control output, or of its bits NAME[HI:LO] or NAME[BIT]."""
    match = re.fullmatch(r"(\w+)(?:\[(\d+)(?::(\d+))?\])?", name)
    text = str(getattr(dut, match.group(1)).value)
    if match.group(2) is None:
        return text
    high = int(match.group(2))
    low = int(match.group(3)) if match.group(3) is not None else high
    return text[len(text) - 1 - high:len(text) - low]


# Every flop starts unknown. The inputs named in GLS_IDLE are held at their
# idle values and the data inputs are left unknown, so a control output that
# depends on data or on an unreset flop shows up as unknown.
@cocotb.test()
async def reset_from_x(dut):
    clocks = pairs("GLS_CLOCKS")
    resets = os.environ["GLS_RESETS"].split()
    controls = os.environ["GLS_CONTROLS"].split()
    main_clock = getattr(dut, clocks[0][0])

    for name, value in pairs("GLS_IDLE"):
        getattr(dut, name).value = value
    for name in resets:
        getattr(dut, name).value = 0
    for name, period in clocks:
        cocotb.start_soon(Clock(getattr(dut, name), period, unit="ps").start())

    slowest = max(period for _, period in clocks)
    await Timer(RESET_CYCLES * slowest, unit="ps")
    await FallingEdge(main_clock)
    for name in resets:
        getattr(dut, name).value = 1

    unknown = []
    for cycle in range(WATCH_CYCLES):
        await FallingEdge(main_clock)
        for name in controls:
            value = control_bits(dut, name)
            if set(value) - set("01"):
                unknown.append(f"cycle {cycle}: {name}={value}")
    for line in unknown[:10]:
        dut._log.error("unknown control output, %s", line)
    assert not unknown, f"{len(unknown)} unknown control output samples after reset"
    dut._log.info("all control outputs known for %d cycles after reset: %s",
                  WATCH_CYCLES, " ".join(controls))
