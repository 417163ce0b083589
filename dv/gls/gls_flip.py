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

# the tests of the unit module that run here, discovered under their own names
from test_flip import (  # noqa: E402,F401
    test_drain_bound,
    test_epoch_discard,
    test_random_ops,
    test_sizing_drain,
    test_upd_order,
)
