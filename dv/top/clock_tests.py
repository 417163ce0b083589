# =============================================================================
# clock_tests.py : register accesses with the core clock stopped
# =============================================================================

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from asb_env import CLK_PS, PCLK_PS
from asb_regs import ID_VALUE, REGS, RESET_VALUES, sync_value

STOP_CYCLES    = 100           # pclk cycles with the core clock stopped
CLOSED_CYCLES  = 32            # access cycles before a closed crossing answers
LAST_CYCLE     = 34            # latest PREADY cycle of that answer
ACCESS_LIMIT   = 100           # pclk cycles an access may take with the clock running
WATCHDOG_NS    = 200_000

log = logging.getLogger("cocotb.clock_tests")


# -----------------------------------------------------------------------------
# Clocks, resets and APB accesses
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.core_clock = Clock(dut.i_clk, CLK_PS, unit="ps")
        d = dut
        d.i_rst_n.value = 0
        d.i_presetn.value = 0
        d.i_rx_valid.value = 0
        d.i_rx_sym.value = 0
        for name in ("i_tx_tvalid", "i_tx_tdata", "i_tx_tkeep", "i_tx_tlast", "i_tx_tdest",
                     "i_psel", "i_penable", "i_pwrite", "i_paddr", "i_pwdata", "i_pstrb", "i_pprot"):
            getattr(d, name).value = 0
        d.i_tx_ready.value = 1
        d.i_rx_tready.value = 1
        self.core_clock.start(start_high=False)
        cocotb.start_soon(Clock(dut.i_pclk, PCLK_PS, unit="ps").start(start_high=False))

    def halt(self):
        self.core_clock.stop()

    async def stop_core_clock(self):
        """Stops the core clock low, after its next falling edge."""
        await FallingEdge(self.dut.i_clk)
        self.halt()

    def run_core_clock(self):
        self.core_clock.start(start_high=False)

    async def reset(self, cycles):
        """Both resets held for the given core cycles, released together."""
        d = self.dut
        d.i_rst_n.value = 0
        d.i_presetn.value = 0
        await ClockCycles(d.i_clk, cycles)
        await FallingEdge(d.i_clk)
        d.i_rst_n.value = 1
        d.i_presetn.value = 1

    async def apb_reset_ended(self):
        """Waits for the pclk edge that ends the APB reset."""
        await RisingEdge(self.dut.i_pclk)

    async def access(self, addr, write=False, data=0, limit=None):
        """One access set up at the next falling pclk edge.

        Returns (PRDATA, PSLVERR, access cycles up to and with the PREADY
        cycle), or None past limit access cycles. PREADY is read in the
        middle of each access cycle, where the edge that ends it samples it.
        """
        d = self.dut
        await FallingEdge(d.i_pclk)
        d.i_psel.value = 1
        d.i_penable.value = 0
        d.i_pwrite.value = int(write)
        d.i_paddr.value = addr
        d.i_pwdata.value = data
        d.i_pstrb.value = 0xF if write else 0
        await FallingEdge(d.i_pclk)
        d.i_penable.value = 1
        cycles = 1
        while not d.o_pready.value:
            if limit is not None and cycles >= limit:
                self.idle()
                return None
            await FallingEdge(d.i_pclk)
            cycles += 1
        result = (int(d.o_prdata.value), bool(d.o_pslverr.value), cycles)
        await RisingEdge(d.i_pclk)
        self.idle()
        return result

    def idle(self):
        d = self.dut
        d.i_psel.value = 0
        d.i_penable.value = 0
        d.i_pwrite.value = 0
        d.i_pstrb.value = 0

    async def okay(self, addr, write=False, data=0, what=""):
        result = await self.access(addr, write, data, ACCESS_LIMIT)
        assert result is not None, f"{what}: no PREADY within {ACCESS_LIMIT} access cycles"
        assert not result[1], f"{what}: PSLVERR after {result[2]} access cycles"
        return result[0]


async def started(dut):
    bench = Bench(dut)
    await bench.reset(20)
    await ClockCycles(dut.i_pclk, 4)
    value = await bench.okay(REGS["ID"], what="ID read after reset")
    assert value == ID_VALUE, f"ID reads {value:#x}"
    return bench


async def after_restart(bench, scale):
    """Accesses once the core clock runs again complete normally."""
    problems = []
    for name, value in (("SCALE", 0x5A5B), ("SYNC", sync_value(5, 3, 4)), ("SCALE", scale)):
        try:
            await bench.okay(REGS[name], True, value, f"write of {name} after the clock ran again")
            got = await bench.okay(REGS[name], what=f"read of {name} after the clock ran again")
        except AssertionError as err:
            problems.append(str(err))
            continue
        if got != value:
            problems.append(f"{name} reads {got:#x} after a write of {value:#x}")
    return problems


# -----------------------------------------------------------------------------
# Access waiting on a stopped core clock
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def stopped_clock_wait(dut):
    """A read completes, then a write waits while the core clock is stopped."""
    bench = await started(dut)
    await bench.okay(REGS["SCALE"], True, 0x3132, "write of SCALE")
    got = await bench.okay(REGS["SCALE"], what="read of SCALE")
    assert got == 0x3132, f"SCALE reads {got:#x}"

    await bench.stop_core_clock()
    write = cocotb.start_soon(bench.access(REGS["SCALE"], True, 0x4142, STOP_CYCLES + ACCESS_LIMIT))
    await ClockCycles(dut.i_pclk, STOP_CYCLES)
    problems = []
    if write.done():
        problems.append(f"write ended with the core clock stopped: {write.result()}")
    bench.run_core_clock()
    result = await write
    log.info(f"write that waited on the stopped clock ended {result} (PRDATA, PSLVERR, access cycles)")
    if result is None or result[1]:
        problems.append(f"write that waited on the stopped clock ended with {result}, expected OKAY")
    got = await bench.okay(REGS["SCALE"], what="read of SCALE after the wait")
    want = 0x4142 if result is not None and not result[1] else 0x3132
    if got != want:
        problems.append(f"SCALE reads {got:#x} after the write that waited ({result}), expected {want:#x}")
    problems += await after_restart(bench, 0x2020)
    assert not problems, "; ".join(problems)


# -----------------------------------------------------------------------------
# Core clock stopped just after both resets
# -----------------------------------------------------------------------------
@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
@cocotb.parametrize(delay=[0, 1, 2, 3])
async def stopped_clock_reset(dut, delay):
    """Both resets for 4 core cycles, the core clock stopped delay core edges
    after their release, and a write set up with the crossing closed."""
    bench = await started(dut)
    await bench.okay(REGS["SCALE"], True, 0x3132, "write of SCALE")

    await bench.reset(4)
    if delay:
        await ClockCycles(dut.i_clk, delay)
        await bench.stop_core_clock()
    else:
        bench.halt()
    await bench.apb_reset_ended()
    write = cocotb.start_soon(bench.access(REGS["SCALE"], True, 0x4142, STOP_CYCLES + ACCESS_LIMIT))
    await ClockCycles(dut.i_pclk, STOP_CYCLES)
    problems = []
    early = write.result() if write.done() else None
    bench.run_core_clock()
    result = await write

    # either PSLVERR from the closed crossing, not applied, or a wait and OKAY
    if result is None:
        problems.append("write gave no PREADY")
    elif result[1]:
        if early is None:
            problems.append(f"write ended with PSLVERR after the core clock ran again ({result[2]} "
                            f"access cycles)")
        elif not CLOSED_CYCLES <= result[2] <= LAST_CYCLE:
            problems.append(f"closed-crossing PSLVERR in access cycle {result[2]}, expected "
                            f"{CLOSED_CYCLES} to {LAST_CYCLE}")
    elif early is not None:
        problems.append(f"write ended OKAY with the core clock stopped ({result[2]} access cycles)")
    applied = result is not None and not result[1]
    want = 0x4142 if applied else RESET_VALUES["SCALE"]
    got = await bench.okay(REGS["SCALE"], what="read of SCALE after the clock ran again")
    if got != want:
        problems.append(f"SCALE reads {got:#x} after the write ({result}), expected {want:#x}")
    log.info(f"stop {delay} core edges after the resets: write ended {result} (PRDATA, PSLVERR, access cycles)")
    problems += await after_restart(bench, RESET_VALUES["SCALE"])
    assert not problems, "; ".join(problems)
