# =============================================================================
# gls_syn.py : arrival and readout on the layout-size syndrome netlist
# =============================================================================

import os

import numpy as np

import cocotb
import test_syn
from test_syn import BANKS, ROW, Script, run_bench

BUILT_BANKS = int(os.environ.get("GLS_BUILT_BANKS", "4"))
ABSENT = np.arange(ROW) % BANKS >= BUILT_BANKS


# -----------------------------------------------------------------------------
# Model of the layout build
# -----------------------------------------------------------------------------
# The banks that the layout build leaves out read as empty, so the model
# holds their codewords at zero after every change to the store. They are
# also taken as cleared, which keeps them out of the check of each settled
# group against its definition.
class LayoutBench(test_syn.Bench):
    def drop_absent(self):
        for m in self.chs:
            m.store[:, ABSENT] = 0
            m.cleared[:, ABSENT] = True

    def apply_ops(self, ops):
        super().apply_ops(ops)
        self.drop_absent()

    def apply_effect(self, e):
        super().apply_effect(e)
        self.drop_absent()


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_arrival_layout(dut):
    """One channel through three blocks, a loss of frame and a restart whose
    readout returns the stale blocks of the first chain, with store reads,
    clears, updates and toggles beside it."""
    num_ch = len(dut.o_evt)
    assert num_ch == 1, "the layout build has one channel"
    seed = int(os.environ.get("SYN_SEED", "7"))
    scripts = [Script([("idle", 40), ("live", 700), ("idle", 60), ("live", 700), ("idle", 20)],
                      sf_pos=1490, epoch=1)]
    test_syn.Bench = LayoutBench
    bench = await run_bench(dut, num_ch, scripts, [1], int(os.environ.get("SYN_CYCLES", "2200")), seed)
    s = bench.stats
    dut._log.info("layout build of %d banks: %s", BUILT_BANKS, s)
    assert s["events"] >= 5, "too few block events"
    assert s["rd_checked"] > 0, "no stored row read back"
    assert s["srd"] > 0 and s["nz"] > 0, "store not read"
    assert s["clr"] > 0 and s["upd"] > 0, "store not written"
