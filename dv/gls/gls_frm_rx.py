# =============================================================================
# gls_frm_rx.py : frame aligner tests on the netlists of both sizes
# =============================================================================

import cocotb
from frm_rx_model import MAP_1X400, MAP_4X100
from test_frm_rx import Bench, Stream

# the tests of the unit module that run here, discovered under their own names
from test_frm_rx import (  # noqa: F401
    test_core_reset,
    test_false_markers,
    test_search_past_reset,
)


# The single-channel test of the unit module runs twelve superframes, which
# the netlist would take hours over, so the one-channel netlist runs the
# acquisition alone.
@cocotb.test()
async def test_single_lock(dut):
    """NUM_CH = 1: lock at the first marker at a line offset, held for 200
    cycles with every live cycle checked against the transmitter."""
    bench = Bench(dut, map_=MAP_4X100, thr=4, lock=1, unlock=2, offset=152, seed=72, single=True)
    await bench.start()
    stream = Stream(bench.rng, MAP_1X400, 0, {0: 11})
    stream.default_flips = 3
    bench.set_stream(stream)
    await bench.run_to(stream.marker_cycle(0, 0) + 200)
    await bench.drain()

    locks = bench.locks(0)
    assert [e.out_index for e in locks] == [bench.out_of(stream.marker_cycle(0, 0))], locks
    assert bench.lofs(0) == [] and bench.model.rot == 152
    assert bench.live_checks > 100
    bench.report("single 400G lock")
