# =============================================================================
# gls_flip.py : flip path unit tests on the layout-size netlist
# =============================================================================

import os

import flip_model
import test_flip
from flip_model import BANKS, ROW_BITS, Lane, Result

BUILT_BANKS = int(os.environ.get("GLS_BUILT_BANKS", "4"))


# -----------------------------------------------------------------------------
# Model of the layout build
# -----------------------------------------------------------------------------
# The layout build keeps the first BUILT_BANKS toggle and syndrome banks, and
# drops every flip whose toggle row or updated codeword falls in another bank.
# The clears of a lane do not depend on its flips, so they are kept.
def flip_built(lane, hi, pos):
    codeword = lane + BANKS * hi
    if pos >= ROW_BITS:
        toggle_row = codeword
        update_codeword = pos - ROW_BITS
    else:
        toggle_row = pos
        update_codeword = pos
    return toggle_row % BANKS < BUILT_BANKS and update_codeword % BANKS < BUILT_BANKS


def built_result(res):
    lanes = {}
    for lane, ln in res.lanes.items():
        kept = [p for p in ln.pos if flip_built(lane, ln.hi, p)]
        lanes[lane] = Lane(ln.hi, accept=ln.accept, fail=ln.fail, reject=ln.reject, pos=kept)
    return Result(res.iss, lanes)


full_operations = flip_model.Result._operations
full_key_order = flip_model.bank_key_order


def layout_operations(self):
    return full_operations(built_result(self))


def layout_key_order(res, bank):
    return full_key_order(built_result(res), bank)


flip_model.Result._operations = layout_operations
flip_model.bank_key_order = layout_key_order
test_flip.bank_key_order = layout_key_order


# -----------------------------------------------------------------------------
# Outputs read as whole words
# -----------------------------------------------------------------------------
# The testbench reads the data outputs of every lane as one integer, but the
# netlist leaves the lanes that are not valid unknown. Those lanes read as
# zero here, and a lane that is valid must be known in every bit.
LANE_FIELDS = {
    "o_upd_slot": ("o_upd_valid", 3),
    "o_upd_hi":   ("o_upd_valid", 4),
    "o_upd_val":  ("o_upd_valid", 30),
    "o_tog_slot": ("o_tog_valid", 3),
    "o_tog_hi":   ("o_tog_valid", 4),
    "o_tog_mask": ("o_tog_valid", ROW_BITS),
    "o_clr_hi":   ("o_clr_valid", 4),
    "o_clr_ch":   ("o_clr_valid", None),
    "o_clr_slot": ("o_clr_valid", None),
}


class LaneData:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name

    @property
    def value(self):
        valid_name, width = LANE_FIELDS[self.name]
        text = str(getattr(self.dut, self.name).value)
        valid = int(getattr(self.dut, valid_name).value)
        total = len(text)
        if width is None:
            lanes = [(0, total)] if valid else []
        else:
            lanes = [(i * width, (i + 1) * width) for i in range(total // width) if valid >> i & 1]
        for low, high in lanes:
            bits = text[total - high:total - low]
            assert not set(bits) - set("01"), f"{self.name} unknown in a valid lane: {bits}"
        return int("".join(c if c in "01" else "0" for c in text), 2)


class NetlistDut:
    def __init__(self, dut):
        self._dut = dut

    def __getattr__(self, name):
        if name in LANE_FIELDS:
            return LaneData(self._dut, name)
        return getattr(self._dut, name)


unit_setup = test_flip.setup


async def netlist_setup(dut, map_code=0):
    return await unit_setup(NetlistDut(dut), map_code)


test_flip.setup = netlist_setup

# the tests of the unit module that run here, discovered under their own names
from test_flip import (  # noqa: E402,F401
    test_drain_bound,
    test_drain_worst,
    test_epoch_discard,
    test_generation_discard,
    test_random_no_late,
    test_random_ops,
    test_sizing_drain,
    test_sizing_drain_bound,
    test_sizing_drain_rmw,
    test_upd_order,
)
