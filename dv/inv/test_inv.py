# =============================================================================
# test_inv.py : invariant checkers on asb_top, clean and with planted faults
# =============================================================================

import logging
import os
import re
import shutil
import sys
import time
from collections import defaultdict
from contextlib import contextmanager
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TOP = ROOT / "dv" / "top"
for p in (HERE, TOP, ROOT / "dv" / "model", ROOT / "dv"):
    if str(p) not in sys.path:
        sys.path.insert(0, str(p))

import asb_paths  # noqa: E402
import test_top  # noqa: E402
from asb_invariants import (BANKS, BCH_N, FIRST_TICKS, HELD_RESOLVE, P, Channel,  # noqa: E402
                            Decode, InvariantError, Invariants, Ports, Program, Record, Ring,
                            codeword_syndrome, flip_ops, group_syndromes)

SEED = int(os.environ.get("ASB_SEED", "1"))
BUILD = asb_paths.build_dir("inv")
SCENARIO = "awgn_1x400g_inv"
SLOWDOWN_LIMIT = 3.0

# make test runs the short list, make test-long (ASB_LONG) every case
LONG = bool(os.environ.get("ASB_LONG"))
VARIANTS = ["default", "single"] if LONG else ["default"]
SCENARIOS = ["awgn_4x100g_inv", "rx_reset_one_channel_inv", "window_edges_inv",
             "marker_corruption_inv", "saturated_burst_inv", "target_isolation_inv",
             "every_map_2_inv"]

# -----------------------------------------------------------------------------
# Deliberate test bugs, each applied to a copy of rtl/ and never to the
# product. A replacement names its file, original text and faulty text. A
# port fault reroutes one connection of an instance in asb_top through an
# expression or a delay line of its own.
# -----------------------------------------------------------------------------
FAULTS = {
    "abandon_inverted": (
        "asb_sched_prog.sv",
        "o_abandon    <= i_en && i_evt && unfinished;",
        "o_abandon    <= i_en && i_evt && !unfinished;",
    ),
    "upd_dropped": (
        "asb_syn_bank.sv",
        "if (i_upd && (i_upd_slot == SLOT_W'(s)) && (i_upd_hi == CW_HI_W'(e)))",
        "if (i_upd && (i_upd_slot == SLOT_W'(s)) && (i_upd_hi == CW_HI_W'(e)) && (e != 5))",
    ),
    "rd_tog_lost": (
        "asb_blk_mem.sv",
        "o_rd_tog  <= lane_rtog;",
        "o_rd_tog  <= b_row_r[0][0] ? '0 : lane_rtog;",
    ),
    "tog_port_twice": (
        "asb_flip_tog_bank.sv",
        "      load[c] = !o_tog_valid[c] || i_tog_ready[c];",
        "      load[c] = !o_tog_valid[c] || (i_tog_ready[c] && !o_tog_mask[c][0]);",
    ),
    "tog_twice": (
        "asb_blk_mem_tog.sv",
        "assign rmw_data    = held_r ? row_r : (ram_rdata[pend_loc.half] ^ row_r);",
        "assign rmw_data    = held_r ? row_r : (ram_rdata[pend_loc.half] ^ row_r "
        "^ (pend_loc.addr[0] ? row_r : '0));",
    ),
}

# Each port fault is a list of (instance, ports, change). A change is an
# expression of the net ("expr", text with {net}), a delay line ("delay", D)
# or a flag held for D cycles after it falls ("hold", D).
# A port marked with "?" is rerouted only where it is connected.
UPD_PORTS = ["i_upd_valid", "i_upd_ch?", "i_upd_slot", "i_upd_hi", "i_upd_val"]
SWAP_01 = ("expr", "{{{net}[3], {net}[2], {net}[0], {net}[1]}}")
PORT_FAULTS = {
    "upd_channel_swapped": [("asb_syn", ["i_upd_ch"], ("expr", "~({net})"))],
    "upd_ports_swapped":   [("asb_syn", ["i_upd_valid", "i_upd_slot", "i_upd_hi", "i_upd_val"],
                             SWAP_01)],
    "upd_late":            [("asb_syn", UPD_PORTS, ("delay", 240))],
    "upd_land_late":       [("asb_syn", UPD_PORTS, ("delay", 240)),
                            ("asb_sched", ["i_pend"], ("hold", 250))],
    "nz_codeword0_masked": [("asb_sched", ["i_nz"],
                             ("expr", "({net}) & ~{{($bits({net}) / 510){{{{509{{1'b0}}}}, 1'b1}}}}"))],
    "flip_epoch_late":     [("asb_flip", ["i_epoch"], ("delay", 40))],
}

# scenario that each fault runs, where it is not the 1x400G AWGN run
FAULT_SCENARIO = {
    "upd_channel_swapped": "awgn_4x100g_inv",
    "upd_ports_swapped": "awgn_4x100g_inv",
    "upd_land_late": "window_edges_inv",
    "flip_epoch_late": "rx_reset_busy_inv",
}
# faults written for one form of the update ports, one port per bank with a
# channel field or one port per channel and bank
FAULT_FORM = {"upd_channel_swapped": "bank", "upd_ports_swapped": "channel"}
# faults found by a check that a build without the admission check only counts,
# and the clean scenarios that enforce it too
FAULT_LANDING = {"upd_land_late"}
LANDING_SCENARIOS = {"window_edges_inv"}

FAULT_MODULES = """
module asb_fault_delay #(
  parameter int W = 1,
  parameter int D = 1
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [W-1:0] i_d,
  output logic [W-1:0] o_q
);
  logic [D-1:0][W-1:0] line_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line_r <= '0;
    else          line_r <= {line_r[D-2:0], i_d};
  end
  assign o_q = line_r[D-1];
endmodule

module asb_fault_hold #(
  parameter int W = 1,
  parameter int D = 1
) (
  input  logic         i_clk,
  input  logic         i_rst_n,
  input  logic [W-1:0] i_d,
  output logic [W-1:0] o_q
);
  logic [W-1:0][$clog2(D+1)-1:0] left_r;
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < W; k++) begin
      if (!i_rst_n)    left_r[k] <= '0;
      else if (i_d[k]) left_r[k] <= D;
      else if (left_r[k] != 0) left_r[k] <= left_r[k] - 1;
    end
  end
  always_comb begin
    for (int k = 0; k < W; k++) o_q[k] = i_d[k] || (left_r[k] != 0);
  end
endmodule
"""


def plant_port_fault(text, fault):
    """asb_top text with connections of its instances rerouted."""
    added = []
    for unit, ports, (kind, arg) in PORT_FAULTS[fault]:
        head = re.search(rf"\b{unit}\b[^;]*?\(", text)
        assert head, f"fault {fault}: no instance of {unit} in asb_top"
        body_end = text.index(");", head.end())
        body = text[head.end():body_end]
        for port in ports:
            optional = port.endswith("?")
            port = port.rstrip("?")
            found = list(re.finditer(rf"\.{port}\s*\(\s*([^()]*?)\s*\)", body))
            if optional and not found:
                continue
            assert len(found) == 1, f"fault {fault}: port {port} of {unit} not connected once"
            net = found[0].group(1)
            if kind == "expr":
                expr = arg.format(net=net)
            else:
                expr = f"fault_{unit}_{port}"
                added.append(f"  logic [$bits({net})-1:0] {expr};\n"
                             f"  asb_fault_{kind} #(.W($bits({net})), .D({arg})) u_{expr} "
                             f"(.i_clk(i_clk), .i_rst_n(i_rst_n), .i_d({net}), .o_q({expr}));\n")
            body = body[:found[0].start(1)] + expr + body[found[0].end(1):]
        text = text[:head.end()] + body + text[body_end:]
    end = text.rindex("endmodule")
    return text[:end] + "".join(added) + text[end:] + FAULT_MODULES


# -----------------------------------------------------------------------------
# Syndrome computation against the code definition
# -----------------------------------------------------------------------------
def poly_mod(value, gen, gen_deg):
    for k in range(value.bit_length() - 1, gen_deg - 1, -1):
        if (value >> k) & 1:
            value ^= gen << (k - gen_deg)
    return value


def test_syndrome_of_codewords():
    """Encoded rows have zero syndrome, and one error gives P(i)."""
    gen = 0x50A91113
    assert codeword_syndrome([BCH_N - 1 - k for k in range(31) if (gen >> k) & 1]) == 0
    rng = np.random.default_rng(SEED)
    for _ in range(20):
        msg = int.from_bytes(rng.bytes(124), "little") & ((1 << 990) - 1)
        word = (msg << 30) | poly_mod(msg << 30, gen, 30)
        bits = [BCH_N - 1 - k for k in range(BCH_N) if (word >> k) & 1]
        assert codeword_syndrome(bits) == 0
        i = int(rng.integers(0, BCH_N))
        assert codeword_syndrome(bits + [i]) == P[i]


def test_group_syndromes_match_codewords():
    rng = np.random.default_rng(SEED + 1)
    prev = rng.integers(0, 2, (510, 510), dtype=np.uint8)
    rows = rng.integers(0, 2, (510, 510), dtype=np.uint8)
    got = group_syndromes(prev, rows)
    for c in (0, 47, 48, 509):
        bits = [i for i in range(510) if prev[i, c]] + [510 + t for t in range(510) if rows[c, t]]
        assert int(got[c]) == codeword_syndrome(bits)


def test_decode_work_list():
    """Each issue cycle takes the lowest remaining codeword of every lane."""
    dec = Decode(4, 2, [0, 48, 96, 5, 53, 509])
    assert dec.expected() == {0: 0, 5: 0, 29: 10}
    dec.take({0: 0, 5: 0, 29: 10})
    assert dec.expected() == {0: 1, 5: 1}
    dec.take({0: 1, 5: 1})
    assert dec.expected() == {0: 2} and not dec.complete()
    dec.take({0: 2})
    assert dec.complete() and dec.remaining() == 0


def test_program_groups():
    prog = Program(6)
    assert [prog.group(r) for r in range(1, 6)] == [1, 2, 3, 4, 5]
    assert prog.decodable(1)
    assert not Program(5).decodable(1) and Program(5).decodable(2)


def test_operations_in_flight():
    """Stored syndromes XOR the updates not yet applied equal the syndromes of
    the bits XOR the toggles not yet taken, once an own clear is applied."""
    rng = np.random.default_rng(SEED + 2)
    zero = np.zeros((510, 510), dtype=np.uint8)
    blocks = {-1: zero, 0: zero.copy(), 1: zero.copy(), 2: zero.copy()}
    cw, row_pos, col_pos = 17, 510 + int(rng.integers(0, 510)), int(rng.integers(0, 510))
    blocks[1][cw, row_pos - 510] ^= 1
    blocks[0][col_pos, cw] ^= 1
    store = {g: group_syndromes(blocks[g - 1], blocks[g]).copy() for g in (0, 1, 2)}
    assert store[1][cw] == P[row_pos] ^ P[col_pos]
    upd, tog = flip_ops(1, {cw: [row_pos, col_pos]})
    store[1][cw] = 0
    pend = {j: blocks[j].copy() for j in blocks}
    for (j, row), mask in tog.items():
        pend[j][row] ^= np.array([(mask >> i) & 1 for i in range(510)], dtype=np.uint8)
    for g in (0, 1, 2):
        got = store[g].copy()
        for (group, c), value in upd.items():
            if group == g:
                got[c] ^= value
        assert np.array_equal(got, group_syndromes(pend[g - 1], pend[g])), g
    assert not np.array_equal(store[1], group_syndromes(blocks[0], blocks[1]))


class FakeValue(int):
    def __new__(cls, value, bits):
        obj = super().__new__(cls, value)
        obj.bits = bits
        return obj

    def to_unsigned(self):
        return int(self)

    def __len__(self):
        return self.bits


class FakeHandle:
    def __init__(self, name, bits, value=0):
        self._name = name
        self.value = FakeValue(value, bits)


def fake_unit(name, prefix, lanes, payload, with_channel):
    unit = type("Unit", (), {})()
    unit._name = name
    fields = {"valid": 1, "slot": 3, "hi": 4, payload[0]: payload[1]}
    for suffix, bits in fields.items():
        setattr(unit, f"{prefix}_{suffix}", FakeHandle(f"{prefix}_{suffix}", lanes * bits))
    if with_channel:
        setattr(unit, f"{prefix}_ch", FakeHandle(f"{prefix}_ch", lanes * 2))
    return unit


@pytest.mark.parametrize("form", ["bank", "channel"])
def test_update_port_forms(form):
    """Updates are taken from either port form with the right channel and bank."""
    nch = 4
    lanes = BANKS if form == "bank" else nch * BANKS
    syn = fake_unit("u_syn", "i_upd", lanes, ("val", 30), form == "bank")
    inv = object.__new__(Invariants)
    inv.nch = nch
    inv.ports = SimpleNamespace(syn=syn, upd_form=Ports._form(SimpleNamespace(nch=nch), syn,
                                                               "i_upd", "i_upd_ch", "update"))
    assert inv.ports.upd_form == form
    seen = []
    inv._update = lambda c, b, slot, hi, value: seen.append((c, b, slot, hi, value))
    c, b = 2, 7
    k = b if form == "bank" else c * BANKS + b
    syn.i_upd_valid.value = FakeValue(1 << k, lanes)
    syn.i_upd_slot.value = FakeValue(5 << (3 * k), 3 * lanes)
    syn.i_upd_hi.value = FakeValue(9 << (4 * k), 4 * lanes)
    syn.i_upd_val.value = FakeValue(0x2ABCDEF1 << (30 * k), 30 * lanes)
    if form == "bank":
        syn.i_upd_ch.value = FakeValue(c << (2 * b), 2 * lanes)
    inv._updates()
    assert seen == [(c, b, 5, 9, 0x2ABCDEF1)]


@pytest.mark.parametrize("form", ["bank", "channel"])
def test_toggle_port_forms(form):
    """Toggles are taken from either port form, only where ready is high."""
    nch = 4
    lanes = BANKS if form == "bank" else nch * BANKS
    mem = fake_unit("u_blk_mem", "i_tog", lanes, ("mask", 510), form == "bank")
    mem.o_tog_ready = FakeHandle("o_tog_ready", lanes)
    inv = object.__new__(Invariants)
    inv.nch = nch
    inv.ports = SimpleNamespace(mem=mem, tog_form=Ports._form(SimpleNamespace(nch=nch), mem,
                                                               "i_tog", "i_tog_ch", "toggle"))
    seen = []
    inv._toggle = lambda c, slot, row, mask: seen.append((c, slot, row, mask))
    c, b, other = 3, 40, 41
    k = b if form == "bank" else c * BANKS + b
    j = other if form == "bank" else c * BANKS + other
    mem.i_tog_valid.value = FakeValue((1 << k) | (1 << j), lanes)
    mem.o_tog_ready.value = FakeValue(1 << k, lanes)
    mem.i_tog_slot.value = FakeValue(6 << (3 * k), 3 * lanes)
    mem.i_tog_hi.value = FakeValue(9 << (4 * k), 4 * lanes)
    mem.i_tog_mask.value = FakeValue((1 << 509 | 1) << (510 * k), 510 * lanes)
    if form == "bank":
        mem.i_tog_ch.value = FakeValue(c << (2 * b), 2 * lanes)
    inv._toggles()
    assert seen == [(c, 6, b + BANKS * 9, 1 << 509 | 1)]


def held_checker(outcome, updates=0):
    """A checker one cycle before it decides on a program counted finished at
    the event of cycle 100, whose last visit G4 (G(8)) was clean, with a G5
    result of its own issues in flight at the event."""
    inv = object.__new__(Invariants)
    inv.log = logging.getLogger("test_inv")
    inv.raise_on_error = True
    inv.max_errors = 20
    inv.errors = []
    inv.stats = defaultdict(int)
    inv.chs = [Channel(0)]
    prog = Program(10)
    prog.clean, prog.evt, prog.verdict = [4], 100, "undecided"
    rec = Record(9, 98, {9: [600]}, arr=10)
    rec.outcome, rec.done = outcome, 102
    st = inv.chs[0]
    st.history = [rec]
    st.evt_upd = {8: updates} if updates else {}
    st.held = (prog, 100 + HELD_RESOLVE)
    inv.cycle = 100 + HELD_RESOLVE
    return inv


def test_held_program():
    """A program counted finished with a result in flight for a neighbour of
    its clean remaining group passes only if that result is rejected late."""
    inv = held_checker("rejected")
    inv._held()
    assert not inv.errors and inv.stats["programs finished"] == 1
    with pytest.raises(InvariantError, match="counted finished at its block event"):
        held_checker("accepted")._held()
    with pytest.raises(InvariantError, match="1 updates outstanding"):
        held_checker("rejected", updates=1)._held()


def test_port_form_refused():
    """A port in neither form fails before the run."""
    syn = fake_unit("u_syn", "i_upd", 2 * BANKS, ("val", 30), True)
    with pytest.raises(InvariantError):
        Ports._form(SimpleNamespace(nch=4), syn, "i_upd", "i_upd_ch", "update")


def sleeping_checker(done=1000, drained=None):
    """A checker at a wake, two channels, between its replays."""
    inv = object.__new__(Invariants)
    inv.chs = [Channel(0), Channel(1)]
    inv.done = inv.edges = done
    inv.snap_due = {}
    inv.pending = defaultdict(list)
    inv.timing = None
    inv.taps = SimpleNamespace(drained_by=lambda: drained, read=lambda now: [],
                               now=lambda: done + 10)
    return inv


def test_next_wake_from_ticks():
    """The wake falls in the cycle after the earliest event the ticks allow."""
    inv = sleeping_checker()
    assert inv._next_wake() == 1000 + FIRST_TICKS + 1
    st = inv.chs[0]
    st.chain, st.evt_tick, st.ticks = True, 100, 300
    assert inv._next_wake() == 1000 + 18 + 1
    st.ticks = 330
    assert inv._next_wake() == 1002
    inv.snap_due = {1: 1001}
    assert inv._next_wake() == 1001
    inv = sleeping_checker(drained=1050)
    assert inv._next_wake() == 1050


def test_missed_wake_fails():
    """A recorded cycle after a block event fails, marked or with its memory check due."""
    inv = sleeping_checker(done=5)
    inv.ports = SimpleNamespace(upd_form="channel", tog_form="channel", nz_slots=7, nch=2)
    inv.snap_due = {0: 6}
    inv._replay(8, stop_at_due=True)
    assert inv.done == 5
    with pytest.raises(InvariantError, match="cycle 6 follows a block event"):
        inv._replay(8, stop_at_due=False)
    inv = sleeping_checker(done=5)
    inv.ports = SimpleNamespace(upd_form="channel", tog_form="channel", nz_slots=7, nch=2)
    inv.pending[6] = [("ctl", {"sync": 1})]
    with pytest.raises(InvariantError, match="cycle 6 follows a block event"):
        inv._replay(8, stop_at_due=False)


def test_buffer_overrun_fails():
    """Records written past a buffer's depth since its last read fail the run."""
    ring = object.__new__(Ring)
    ring.name, ring.depth, ring.fields = "tog", 4, []
    ring.raw = []
    ring.rd, ring.read_at, ring.rate, ring.most = 10, 100, 0.0, 0
    ring.wr = 15
    with pytest.raises(InvariantError, match="overran: 5 records written in the 20 cycles"):
        ring.read(120)


# -----------------------------------------------------------------------------
# Simulation runs
# -----------------------------------------------------------------------------
@contextmanager
def built(monkeypatch, fault=None, variant="default"):
    """asb_top built under build/<tag>/inv and locked from the build to the end of the runs."""
    if fault is not None:
        rtl = BUILD / "rtl" / fault
        if rtl.exists():
            shutil.rmtree(rtl)
        shutil.copytree(asb_paths.rtl_dir(), rtl)
        if fault in PORT_FAULTS:
            top = rtl / "asb_top.sv"
            top.write_text(plant_port_fault(top.read_text(), fault))
        else:
            name, old, new = FAULTS[fault]
            text = (rtl / name).read_text()
            assert text.count(old) == 1, \
                f"fault {fault}: the original line is not found once in {name}"
            (rtl / name).write_text(text.replace(old, new))
        monkeypatch.setenv("ASB_RTL_DIR", str(rtl))
        # the bound checkers catch some of these faults first
        monkeypatch.setenv("ASB_BINDS", "0")
        monkeypatch.setenv("ASB_FILELIST", str(rtl / f"asb_{variant}.f"))
    monkeypatch.setattr(test_top, "BUILD", BUILD / (f"fault/{fault}" if fault else "clean"))
    monkeypatch.setattr(test_top, "_BUILT", {})
    with asb_paths.build_lock(test_top.BUILD / variant):
        yield test_top.top_build(variant)


def run(runner, build_dir, label, invariants=True, scenario=SCENARIO, landing=None):
    test_dir = BUILD / "runs" / label
    test_dir.mkdir(parents=True, exist_ok=True)
    xml = test_dir / "results.xml"
    if xml.exists():
        xml.unlink()
    env = {
        "PYTHONPATH": os.pathsep.join([str(HERE), str(TOP), str(ROOT / "dv" / "model"),
                                       str(ROOT / "dv"), os.environ.get("PYTHONPATH", "")]),
        "ASB_SEED": str(SEED),
        "ASB_INV": "1" if invariants else "0",
    }
    if landing is not None:
        env["ASB_INV_LANDING"] = landing
    start = time.time()
    try:
        runner.test(test_module="inv_tests", hdl_toplevel="asb_top",
                    test_filter=rf"^inv_tests\.{scenario}$",
                    plusargs=[f"+verilator+rand+reset+{test_top.RAND_RESET}",
                              f"+verilator+seed+{SEED}"],
                    extra_env=env, build_dir=str(build_dir), test_dir=str(test_dir),
                    results_xml=str(xml), seed=SEED, log_file=str(test_dir / "sim.log"))
    except (RuntimeError, SystemExit):
        pass
    passed, failed, _ = asb_paths.read_results(xml)
    log = (test_dir / "sim.log").read_text(errors="replace")
    return passed, failed, time.time() - start, log


def scenario_time(log, scenario):
    """Real time of a cocotb test from its summary line."""
    found = re.findall(rf"{scenario}\s+PASS\s+[0-9.]+\s+([0-9.]+)", log)
    return float(found[-1]) if found else None


@pytest.mark.parametrize("variant", VARIANTS)
def test_clean_awgn_1x400g(variant, monkeypatch):
    """The invariants hold on a 1x400G AWGN run."""
    with built(monkeypatch, variant=variant) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, f"clean_{variant}", landing="1")
    summary = re.findall(r"invariants: (.*)", log)
    print(f"with invariants: {wall:.1f} s, {summary[-1] if summary else 'no summary'}")
    assert passed == 1 and failed == 0, "clean run failed under the invariants, see " \
        + str(BUILD / "runs" / f"clean_{variant}" / "sim.log")
    assert summary, "the invariants wrote no summary"


@pytest.mark.skipif(not LONG, reason="timing comparison runs with make test-long")
def test_slowdown_12_blocks(monkeypatch):
    """The 12-block 1x400G target run slows by at most 3x under the invariants."""
    scenario = "target_zero_drops_1x400g_inv"
    times = {}
    for on in (False, True):
        label = f"slowdown_{'on' if on else 'off'}"
        with built(monkeypatch) as (runner, build_dir):
            passed, failed, _, log = run(runner, build_dir, label, invariants=on,
                                         scenario=scenario)
        assert passed == 1 and failed == 0, f"{label} failed, see " \
            + str(BUILD / "runs" / label / "sim.log")
        times[on] = scenario_time(log, scenario)
        assert times[on], f"{label}: real time missing from the log"
        if on:
            print("invariants:", re.findall(r"invariants: (.*)", log)[-1])
    print(f"{scenario}: {times[False]:.1f} s without, {times[True]:.1f} s with invariants, "
          f"slowdown {times[True] / times[False]:.2f}")
    assert times[True] / times[False] <= SLOWDOWN_LIMIT


@pytest.mark.skipif(not LONG, reason="scenarios under the checkers run with make test-long; "
                    "make test starts the checkers in every top-level test")
@pytest.mark.parametrize("scenario", SCENARIOS)
def test_more_scenarios(scenario, monkeypatch):
    """Other maps, idle cycles, resets, loss of frame and bursts under the invariants."""
    with built(monkeypatch) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, scenario, scenario=scenario,
                                        landing="1" if scenario in LANDING_SCENARIOS else None)
    caught = [line.strip() for line in log.splitlines() if "invariant" in line]
    print(f"{scenario}: {passed} passed, {failed} failed, {wall:.1f} s")
    print("\n".join(caught[:3]))
    assert passed == 1 and failed == 0, f"{scenario} failed, see " \
        + str(BUILD / "runs" / scenario / "sim.log")


def run_scenario(monkeypatch, scenario, label=None):
    label = label or scenario
    with built(monkeypatch) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, label, scenario=scenario)
    summary = re.findall(r"invariants: (.*)", log)
    print(f"{scenario}: {passed} passed, {failed} failed, {wall:.1f} s")
    print(summary[-1] if summary else "no summary")
    assert passed == 1 and failed == 0, f"{scenario} failed, see " \
        + str(BUILD / "runs" / label / "sim.log")


def test_inflight_at_event(monkeypatch):
    """Operations queued at block events are counted into the syndrome check."""
    run_scenario(monkeypatch, "inflight_at_event_inv")


def test_epoch_change_busy(monkeypatch):
    """A soft reset with operations outstanding: old operations never land after
    the epoch change, and checking goes on through the restart."""
    run_scenario(monkeypatch, "rx_reset_busy_inv")


def port_form():
    """Form of the update ports that asb_top connects in the RTL under test."""
    text = (asb_paths.rtl_dir() / "asb_top.sv").read_text()
    return "bank" if re.search(r"\.i_upd_ch\s*\(", text) else "channel"


LONG_FAULTS = sorted(FAULTS) + sorted(f for f in PORT_FAULTS
                                      if FAULT_FORM.get(f, port_form()) == port_form())


@pytest.mark.parametrize("fault", LONG_FAULTS if LONG else ["tog_port_twice", "upd_dropped"])
def test_fault_caught(fault, monkeypatch):
    """A planted fault fails its scenario through an invariant."""
    scenario = FAULT_SCENARIO.get(fault, SCENARIO)
    landing = "1" if fault in FAULT_LANDING else None
    with built(monkeypatch, fault) as (runner, build_dir):
        passed, failed, wall, log = run(runner, build_dir, f"fault_{fault}", scenario=scenario,
                                        landing=landing)
    caught = [line.strip() for line in log.splitlines() if "invariant, cycle" in line]
    print(f"{fault} on {scenario}: {passed} passed, {failed} failed, {wall:.1f} s")
    print(caught[0] if caught else "no invariant error")
    assert failed == 1, f"fault {fault} not detected"
    assert caught, f"fault {fault} failed the run, but not through an invariant"
