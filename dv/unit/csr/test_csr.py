# =============================================================================
# test_csr.py : unit tests of the register file and its APB crossing
# =============================================================================

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import ApbBus, ApbMaster

CLK_NS = 2.5
NUM_CH = int(os.environ.get("ASB_NUM_CH", "4"))
SCHED_EN = int(os.environ.get("ASB_SCHED_EN", "1"))
HIST_EN = int(os.environ.get("ASB_HIST_EN", "1"))
CHASE_EN = int(os.environ.get("ASB_CHASE_EN", "1"))
PCLK_NS = float(os.environ.get("ASB_PCLK_NS", "7.3"))

# register offsets
ID, BUILD, MAP, STATUS = 0x000, 0x004, 0x008, 0x00C
RX_RST, TX_RST, SCALE, SYNC = 0x010, 0x014, 0x018, 0x01C
INT_STATUS, INT_ENABLE, SNAPSHOT, MAP_CLR = 0x020, 0x024, 0x028, 0x02C
VERSION = 0x030
CNT_BASE, HIST_BASE = 0x100, 0x200

STATUS_REFUSED, STATUS_READY = 0x100, 0x200

# release 1.0, major in bits 31:16 and minor in bits 15:0
VERSION_VALUE = 0x00010000

# APB cycles from the setup phase to PREADY of an access during a core reset:
# the setup cycle and an access phase of at most 34 cycles
PSLVERR_BOUND = 1 + 34

CH_MASK = (1 << NUM_CH) - 1
INT_MASK = (1 << (8 * NUM_CH)) - 1

# stat_t fields, most significant first
STAT_FIELDS = [
    ("prefec", 6), ("corrected", 11), ("uncorr_blk", 1), ("slot_used", 1),
    ("slot_lent", 1), ("slot_borrowed", 1), ("tail_reject", 6), ("dec_fail", 6),
    ("abandon", 1), ("late_reject", 6), ("flip_stall", 1), ("stale", 6),
    ("egr_drop", 1), ("tx_underrun", 1), ("tx_discard", 1), ("lof", 1), ("lock", 1),
]
STAT_W = sum(w for _, w in STAT_FIELDS)
STAT_POS = {}
_pos = STAT_W
for _name, _w in STAT_FIELDS:
    _pos -= _w
    STAT_POS[_name] = (_pos, _w)

# counter offset within a channel: (field, width in bits)
COUNTERS = [
    (0x00, "prefec", 48), (0x08, "corrected", 48), (0x10, "uncorr_blk", 32),
    (0x14, "slot_used", 32), (0x18, "slot_lent", 32), (0x1C, "slot_borrowed", 32),
    (0x20, "tail_reject", 32), (0x24, "dec_fail", 32), (0x28, "abandon", 32),
    (0x2C, "late_reject", 32), (0x30, "flip_stall", 32), (0x34, "egr_drop", 32),
    (0x38, "tx_underrun", 32), (0x3C, "tx_discard", 32),
]

# interrupt event e of a channel
EVENTS = ["lof", "lock", "uncorr_blk", "abandon", "late_reject", "egr_drop", "tx_underrun", "stale"]


def core_edge():
    return round(get_sim_time("ps") / (CLK_NS * 1000))


def pack_stat(chan_fields):
    """chan_fields: list per channel of dict field -> value."""
    value = 0
    for c, fields in enumerate(chan_fields):
        word = 0
        for name, val in fields.items():
            pos, width = STAT_POS[name]
            word |= (val & ((1 << width) - 1)) << pos
        value |= word << (STAT_W * c)
    return value


def cfg_fields(dut):
    v = int(dut.o_cfg.value)
    return {
        "unlock": v & 0xF, "lock": (v >> 4) & 0xF, "thr": (v >> 8) & 0xF,
        "scale_y": (v >> 12) & 0xFF, "scale_x": (v >> 20) & 0xFF,
        "tx_rst": (v >> 28) & 0xF, "rx_rst": (v >> 32) & 0xF, "map": (v >> 36) & 0x3,
    }


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut):
        self.dut = dut
        bus = ApbBus(
            dut,
            signals={"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
                     "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"},
            optional_signals={"penable": "i_penable", "pstrb": "i_pstrb",
                              "pprot": "i_pprot", "pslverr": "o_pslverr"},
        )
        self.apb = ApbMaster(bus, dut.i_pclk, seednum=1)
        self.apb.return_int = True
        self.events = []        # (edge, per-channel dict) of driven statistics
        self.snap_edges = []
        self.exec_hooks = []
        self.stat_gen = None
        cocotb.start_soon(self._drive_stat())
        cocotb.start_soon(self._watch_core())

    async def read(self, addr, err=False):
        return await self.apb.read(addr, error_expected=err)

    async def write(self, addr, data, strb=-1, err=False):
        await self.apb.write(addr, data, strb=strb, error_expected=err)

    async def _drive_stat(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.i_clk)
            if self.stat_gen is None:
                continue
            fields = next(self.stat_gen)
            dut.i_stat.value = pack_stat(fields)
            if int(dut.i_rst_n.value):
                self.events.append((core_edge() + 1, fields))

    async def _watch_core(self):
        dut = self.dut
        # a netlist keeps no internal names, so its runs watch nothing here
        if not hasattr(dut, "wr_snapshot"):
            return
        while True:
            await RisingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.i_rst_n.value) == 0:
                continue
            if int(dut.wr_snapshot.value):
                self.snap_edges.append(core_edge())
            if self.exec_hooks and int(dut.exec.value):
                hook = self.exec_hooks.pop(0)
                await Timer(1, "ps")
                hook()

    def expected_counts(self, edge):
        """Counter values from the events sampled at edges up to 'edge'."""
        totals = [dict((name, 0) for _, name, _ in COUNTERS) for _ in range(NUM_CH)]
        for ev_edge, fields in self.events:
            if ev_edge > edge:
                break
            for c, f in enumerate(fields):
                for name in totals[c]:
                    totals[c][name] += f.get(name, 0)
        return totals


async def setup(dut):
    cocotb.start_soon(Clock(dut.i_clk, CLK_NS, unit="ns").start())
    cocotb.start_soon(Clock(dut.i_pclk, PCLK_NS, unit="ns").start(start_high=False))
    dut.i_rst_n.value = 0
    dut.i_presetn.value = 0
    dut.i_stat.value = 0
    dut.i_locked.value = 0
    dut.i_hist_valid.value = 0
    dut.i_hist_slots.value = 0
    dut.i_map_busy.value = 0
    bench = Bench(dut)
    for _ in range(8):
        await RisingEdge(dut.i_pclk)
    dut.i_rst_n.value = 1
    dut.i_presetn.value = 1
    for _ in range(4):
        await RisingEdge(dut.i_pclk)
    return bench


# A direct APB driver for accesses whose outcome depends on a reset.
async def raw_access(dut, write, addr, data=0, strb=0xF, abort=None, max_cycles=400, settle=True,
                     info=None):
    """Returns (rdata, pslverr), or None when 'abort' (an awaitable run from the
    access phase) ended the access first. 'info', if given, receives the
    number of APB cycles from the setup phase to the PREADY cycle."""
    # let a preceding ApbMaster transfer finish its last cycle
    if settle:
        for _ in range(2):
            await RisingEdge(dut.i_pclk)
        await FallingEdge(dut.i_pclk)
    dut.i_psel.value = 1
    dut.i_penable.value = 0
    dut.i_pwrite.value = int(write)
    dut.i_paddr.value = addr
    dut.i_pwdata.value = data
    dut.i_pstrb.value = strb if write else 0
    await RisingEdge(dut.i_pclk)
    dut.i_penable.value = 1
    result = None
    for n in range(max_cycles):
        if abort is not None and abort(n):
            # inputs change between clock edges, away from assertion sampling
            await FallingEdge(dut.i_pclk)
            break
        await FallingEdge(dut.i_pclk)
        if int(dut.o_pready.value):
            result = (int(dut.o_prdata.value), int(dut.o_pslverr.value))
            if info is not None:
                info["cycles"] = n + 2
            await RisingEdge(dut.i_pclk)
            break
        await RisingEdge(dut.i_pclk)
    else:
        raise AssertionError(f"APB access to {addr:#x} hung")
    dut.i_psel.value = 0
    dut.i_penable.value = 0
    dut.i_pwrite.value = 0
    return result


def all_registers():
    regs = {ID: 0x41534246,
            BUILD: (48 << 16) | (NUM_CH << 8) | (HIST_EN << 2) | (SCHED_EN << 1) | CHASE_EN,
            MAP: 0, STATUS: STATUS_READY, RX_RST: 0, TX_RST: 0, SCALE: 0x2020, SYNC: 0x00030204,
            INT_STATUS: 0, INT_ENABLE: 0, SNAPSHOT: 0, MAP_CLR: 0, VERSION: VERSION_VALUE}
    for c in range(NUM_CH):
        for off in range(0, 0x40, 4):
            regs[CNT_BASE + 0x40 * c + off] = 0
            if HIST_EN:
                regs[HIST_BASE + 0x40 * c + off] = 0
    return regs


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    """Every register reads its reset value and the configuration outputs
    match."""
    b = await setup(dut)
    for addr, value in all_registers().items():
        got = await b.read(addr)
        assert got == value, f"{addr:#05x}: {got:#x}, expected {value:#x}"
    cfg = cfg_fields(dut)
    assert cfg == {"unlock": 3, "lock": 2, "thr": 4, "scale_y": 0x20, "scale_x": 0x20,
                   "tx_rst": 0, "rx_rst": 0, "map": 0}, cfg
    assert int(dut.o_irq.value) == 0


@cocotb.test()
async def test_access_types(dut):
    """RW fields with reserved bits, byte strobes, read-only and write-only
    registers."""
    b = await setup(dut)
    dut.i_locked.value = 0b1010 & CH_MASK

    # read-write fields and reserved bits
    rw = {RX_RST: CH_MASK, TX_RST: CH_MASK, SCALE: 0xFFFF, SYNC: 0x000F0F0F,
          INT_ENABLE: INT_MASK}
    rng = random.Random(3)
    for addr, mask in rw.items():
        for value in (0xFFFFFFFF, 0, rng.getrandbits(32)):
            await b.write(addr, value)
            got = await b.read(addr)
            assert got == value & mask, f"{addr:#x}: {got:#x} after {value:#x}"

    # byte strobes
    await b.write(SCALE, 0x1234)
    await b.write(SCALE, 0xABCD, strb=0x2)
    assert await b.read(SCALE) == 0xAB34
    await b.write(SYNC, 0x00050607)
    await b.write(SYNC, 0x00090A0B, strb=0x5)
    assert await b.read(SYNC) == 0x0009060B
    await b.write(SYNC, 0x000F0F0F, strb=0x0)
    assert await b.read(SYNC) == 0x0009060B
    await b.write(INT_ENABLE, INT_MASK)
    await b.write(INT_ENABLE, 0, strb=0x1)
    assert await b.read(INT_ENABLE) == INT_MASK & ~0xFF
    await b.write(RX_RST, 0)
    await b.write(RX_RST, 0xF, strb=0xE)
    assert await b.read(RX_RST) == 0
    cfg = cfg_fields(dut)
    assert cfg["scale_x"] == 0x34 and cfg["scale_y"] == 0xAB
    assert cfg["thr"] == 0xB and cfg["lock"] == 6 and cfg["unlock"] == 9

    # read-only registers ignore writes
    for addr in (ID, BUILD, STATUS, VERSION, CNT_BASE, CNT_BASE + 0x3C):
        before = await b.read(addr)
        await b.write(addr, 0x5A5A5A5A)
        assert await b.read(addr) == before
    assert await b.read(STATUS) == (0b1010 & CH_MASK) | STATUS_READY

    # write-only registers read zero
    assert await b.read(SNAPSHOT) == 0
    assert await b.read(MAP_CLR) == 0


@cocotb.test()
async def test_unmapped(dut):
    """Unmapped addresses, absent channels and absent histograms end with
    PSLVERR and change nothing."""
    b = await setup(dut)
    await b.write(SCALE, 0x1111)
    bad = [0x034, 0x038, 0x0FC, 0x0F0, 0x001, 0x00A, 0x031, 0x102, 0x300, 0x400, 0xFFC, 0x800]
    bad += [CNT_BASE + 0x40 * c for c in range(NUM_CH, 4)]
    bad += [HIST_BASE + 0x40 * c + 0x3C for c in range(NUM_CH, 4)]
    if not HIST_EN:
        bad += [HIST_BASE + 0x40 * c + 4 * k for c in range(NUM_CH) for k in range(16)]
    for addr in bad:
        assert await b.read(addr, err=True) == 0, f"{addr:#x} read data"
        await b.write(addr, 0xFFFFFFFF, err=True)
    # a write at an address whose low bits alias SCALE must not land there
    await b.write(SCALE + 1, 0x2222, err=True)
    assert await b.read(SCALE) == 0x1111
    assert await b.read(INT_ENABLE) == 0


@cocotb.test()
async def test_snapshot_counting(dut):
    """SNAPSHOT against counting traffic: every counter of every channel is
    captured in one cycle, an event in that cycle counts towards the next
    snapshot, multi-bit fields add their value, and counters wrap."""
    b = await setup(dut)
    rng = random.Random(7)

    def traffic():
        while True:
            fields = []
            for _ in range(NUM_CH):
                f = {}
                if rng.random() < 0.7:
                    f["prefec"] = rng.randrange(51)
                    f["corrected"] = rng.randrange(1531)
                    f["tail_reject"] = rng.randrange(64)
                    f["dec_fail"] = rng.randrange(64)
                    f["late_reject"] = rng.randrange(49)
                    for name in ("uncorr_blk", "slot_used", "slot_lent", "slot_borrowed",
                                 "abandon", "flip_stall", "egr_drop",
                                 "tx_underrun", "tx_discard"):
                        f[name] = int(rng.random() < 0.5)
                fields.append(f)
            yield fields

    b.stat_gen = traffic()
    for round_no in range(3):
        for _ in range(rng.randrange(20, 60)):
            await RisingEdge(dut.i_pclk)
        await b.write(SNAPSHOT, 1)
        snap = b.snap_edges[-1]
        exp = b.expected_counts(snap)
        # reads return the shadow while the live counters move on
        for c in range(NUM_CH):
            for off, name, width in COUNTERS:
                base = CNT_BASE + 0x40 * c + off
                lo = await b.read(base)
                val = lo
                if width == 48:
                    val |= (await b.read(base + 4)) << 32
                assert val == exp[c][name] % (1 << width), \
                    f"round {round_no} ch{c} {name}: {val}, expected {exp[c][name]}"
    assert len(b.snap_edges) == 3

    # an event in the snapshot cycle goes to the next snapshot
    b.stat_gen = None
    dut.i_stat.value = 0
    await RisingEdge(dut.i_clk)
    b.events.clear()
    fields = [{"slot_used": 1, "prefec": 9} for _ in range(NUM_CH)]

    def drive_event():
        dut.i_stat.value = pack_stat(fields)
        b.events.append((core_edge() + 1, fields))

        async def clear():
            await RisingEdge(dut.i_clk)
            dut.i_stat.value = 0
        cocotb.start_soon(clear())

    await b.write(SNAPSHOT, 1)
    base_used = await b.read(CNT_BASE + 0x14)
    b.exec_hooks.append(drive_event)
    await b.write(SNAPSHOT, 1)
    assert await b.read(CNT_BASE + 0x14) == base_used
    await b.write(SNAPSHOT, 1)
    assert await b.read(CNT_BASE + 0x14) == base_used + 1

    # wrap of a 32-bit and a 48-bit counter, with the carry into PREFEC_HI
    cnt = dut.g_ch[0].u_cnt
    await RisingEdge(dut.i_clk)
    narrow = int(cnt.narrow_r.value)
    narrow = (narrow & ~(0xFFFFFFFF << 32)) | (0xFFFFFFFE << 32)   # SLOT_USED is narrow counter 1
    cnt.narrow_r.value = narrow
    cnt.prefec_r.value = (1 << 48) - 3
    cnt.corr_r.value = 0xFFFFFFF0
    await RisingEdge(dut.i_clk)
    dut.i_stat.value = pack_stat([{"slot_used": 1, "prefec": 5, "corrected": 0x20}]
                                 + [{}] * (NUM_CH - 1))
    for _ in range(3):
        await RisingEdge(dut.i_clk)
    dut.i_stat.value = 0
    await RisingEdge(dut.i_clk)
    await b.write(SNAPSHOT, 1)
    assert await b.read(CNT_BASE + 0x14) == (0xFFFFFFFE + 3) & 0xFFFFFFFF
    assert await b.read(CNT_BASE + 0x00) == ((1 << 48) - 3 + 15) & 0xFFFFFFFF
    assert await b.read(CNT_BASE + 0x04) == 0
    assert await b.read(CNT_BASE + 0x08) == (0xFFFFFFF0 + 0x60) & 0xFFFFFFFF
    assert await b.read(CNT_BASE + 0x0C) == 1


@cocotb.test(skip=not HIST_EN)
async def test_histograms(dut):
    """Histogram bins, including the clamp into bin 15, captured by SNAPSHOT."""
    b = await setup(dut)
    rng = random.Random(9)
    exp = [[0] * 16 for _ in range(NUM_CH)]
    for _ in range(200):
        await RisingEdge(dut.i_clk)
        valid = rng.getrandbits(NUM_CH)
        slots = [rng.choice([rng.randrange(256), rng.randrange(1024), 255, 256, 1023, 0, 16])
                 for _ in range(NUM_CH)]
        dut.i_hist_valid.value = valid
        dut.i_hist_slots.value = sum(s << (10 * c) for c, s in enumerate(slots))
        for c in range(NUM_CH):
            if (valid >> c) & 1:
                exp[c][min(15, slots[c] >> 4)] += 1
    await RisingEdge(dut.i_clk)
    dut.i_hist_valid.value = 0
    for c in range(NUM_CH):
        for k in range(16):
            assert await b.read(HIST_BASE + 0x40 * c + 4 * k) == 0
    await b.write(SNAPSHOT, 1)
    for c in range(NUM_CH):
        for k in range(16):
            got = await b.read(HIST_BASE + 0x40 * c + 4 * k)
            assert got == exp[c][k], f"ch{c} bin {k}: {got}, expected {exp[c][k]}"


@cocotb.test()
async def test_map_write(dut):
    """MAP writes are refused unless every channel is in both soft resets, no
    closing beat is pending and the flip path is idle. A refused write has no
    effect, sets STATUS[8] and ends with PSLVERR; MAP_CLR clears STATUS[8];
    STATUS[9] follows the busy input; polling STATUS[9] and then writing MAP
    succeeds."""
    b = await setup(dut)
    new_map = 3 if SCHED_EN else 0

    await b.write(MAP, 3, err=True)
    assert await b.read(MAP) == 0
    assert await b.read(STATUS) & STATUS_REFUSED
    await b.write(MAP_CLR, 0)
    assert await b.read(STATUS) & STATUS_REFUSED
    await b.write(MAP_CLR, 1)
    assert not await b.read(STATUS) & STATUS_REFUSED

    # only some resets
    for rx, tx in ((CH_MASK, 0), (0, CH_MASK), (CH_MASK & 0x1, CH_MASK), (CH_MASK, CH_MASK >> 1)):
        if rx == CH_MASK and tx == CH_MASK:
            continue
        await b.write(RX_RST, rx)
        await b.write(TX_RST, tx)
        await b.write(MAP, 3, err=True)
        assert await b.read(MAP) == 0 and cfg_fields(dut)["map"] == 0
        assert await b.read(STATUS) & STATUS_REFUSED
        await b.write(MAP_CLR, 1)

    # all resets, closing beat pending or flip path busy: refused, STATUS[9] low
    await b.write(RX_RST, 0xF)
    await b.write(TX_RST, 0xF)
    dut.i_map_busy.value = 1
    status = await b.read(STATUS)
    assert not status & STATUS_READY and not status & STATUS_REFUSED, f"STATUS {status:#x} while busy"
    await b.write(MAP, 3, err=True)
    assert await b.read(MAP) == 0 and cfg_fields(dut)["map"] == 0
    assert await b.read(STATUS) & STATUS_REFUSED
    await b.write(MAP_CLR, 1)

    # the busy input of the core cycle in which the write is applied decides
    def set_busy(value):
        def hook():
            dut.i_map_busy.value = value
        return hook

    b.exec_hooks.append(set_busy(0))
    await b.write(MAP, 3)
    assert await b.read(MAP) == new_map
    assert await b.read(STATUS) == STATUS_READY
    b.exec_hooks.append(set_busy(1))
    await b.write(MAP, 0, err=True)
    assert await b.read(MAP) == new_map
    assert await b.read(STATUS) == STATUS_REFUSED
    await b.write(MAP_CLR, 1)
    dut.i_map_busy.value = 0
    await b.write(MAP, 0)
    assert await b.read(MAP) == 0
    dut.i_map_busy.value = 1

    # retry rule: poll STATUS[9], then write MAP
    async def clear_later():
        for _ in range(37):
            await RisingEdge(dut.i_clk)
        dut.i_map_busy.value = 0

    cocotb.start_soon(clear_later())
    polls = 0
    while not await b.read(STATUS) & STATUS_READY:
        polls += 1
        assert polls < 100, "STATUS[9] never rose"
    assert polls > 0
    await b.write(MAP, 3)
    assert await b.read(MAP) == new_map
    assert cfg_fields(dut)["map"] == new_map
    assert not await b.read(STATUS) & STATUS_REFUSED

    # a MAP write without its byte strobe does nothing at all
    await b.write(RX_RST, 0)
    await b.write(MAP, 1, strb=0xE)
    assert await b.read(MAP) == new_map
    assert not await b.read(STATUS) & STATUS_REFUSED


@cocotb.test()
async def test_interrupts(dut):
    """Each event sets its INT_STATUS bit, W1C clears it, an event in the
    cycle of its clear keeps it, and o_irq follows INT_STATUS & INT_ENABLE."""
    b = await setup(dut)

    async def pulse(c, event, value=1):
        fields = [{} for _ in range(NUM_CH)]
        fields[c][event] = value
        await RisingEdge(dut.i_clk)
        dut.i_stat.value = pack_stat(fields)
        await RisingEdge(dut.i_clk)
        dut.i_stat.value = 0
        for _ in range(3):
            await RisingEdge(dut.i_clk)

    for c in range(NUM_CH):
        for e, name in enumerate(EVENTS):
            bit = 1 << (8 * c + e)
            await pulse(c, name, {"stale": 5, "late_reject": 48}.get(name, 1))
            assert await b.read(INT_STATUS) == bit, f"ch{c} event {name}"
            assert int(dut.o_irq.value) == 0
            await b.write(INT_ENABLE, bit)
            await RisingEdge(dut.i_clk)
            await RisingEdge(dut.i_clk)
            assert int(dut.o_irq.value) == 1
            await b.write(INT_ENABLE, INT_MASK & ~bit)
            await RisingEdge(dut.i_clk)
            await RisingEdge(dut.i_clk)
            assert int(dut.o_irq.value) == 0
            await b.write(INT_STATUS, bit)
            assert await b.read(INT_STATUS) == 0
            await b.write(INT_ENABLE, 0)

    # o_irq is a registered level: status and enable both set
    await b.write(INT_ENABLE, INT_MASK)
    await pulse(NUM_CH - 1, "lof")
    assert int(dut.o_irq.value) == 1
    await b.write(INT_STATUS, INT_MASK)
    await RisingEdge(dut.i_clk)
    await RisingEdge(dut.i_clk)
    assert int(dut.o_irq.value) == 0

    # an event in the cycle of its W1C keeps the bit set
    fields = [{} for _ in range(NUM_CH)]
    fields[0]["lock"] = 1
    await pulse(0, "lock")

    def drive_event():
        dut.i_stat.value = pack_stat(fields)

        async def clear():
            await RisingEdge(dut.i_clk)
            dut.i_stat.value = 0
        cocotb.start_soon(clear())

    b.exec_hooks.append(drive_event)
    await b.write(INT_STATUS, 0x2)
    assert await b.read(INT_STATUS) == 0x2
    await b.write(INT_STATUS, 0x2)
    assert await b.read(INT_STATUS) == 0
    await b.write(INT_ENABLE, 0)


@cocotb.test()
async def test_core_reset(dut):
    """Core reset alone in mid-traffic: accesses during it end with PSLVERR
    and no effect, the registers return to their defaults, an access in the
    first cycle after it ends is whole, and the APB side never hangs."""
    b = await setup(dut)
    fields = [{"slot_used": 1, "prefec": 3} for _ in range(NUM_CH)]
    b.stat_gen = iter(lambda: fields, None)
    await b.write(SCALE, 0x4455)
    await b.write(INT_ENABLE, 0x3)

    # an access in flight when the core reset starts
    async def core_reset(cycles):
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    for delay in range(0, 6):
        await RisingEdge(dut.i_pclk)
        await b.write(SCALE, 0x4455)

        def abort(n, delay=delay):
            if n == delay:
                cocotb.start_soon(core_reset(60))
            return False

        res = await raw_access(dut, True, SCALE, 0x6677, abort=abort)
        # the access either completed before the reset or ended with an error
        while int(dut.i_rst_n.value) == 0:
            await RisingEdge(dut.i_pclk)
        # accesses during the reset: none was possible after it, wait and check
        val = await b.read(SCALE)
        assert val == 0x2020, f"delay {delay}: SCALE {val:#x} after core reset"
        dut._log.info(f"core reset {delay} APB cycles into an access: {res}")

    # accesses wholly inside the reset, each ended with PSLVERR within the
    # bound, the first one set up in the cycle the reset starts
    await FallingEdge(dut.i_pclk)
    dut.i_rst_n.value = 0
    info = {}
    res = await raw_access(dut, True, SCALE, 0x1234, settle=False, info=info)
    assert res == (0, 1) and info["cycles"] <= PSLVERR_BOUND, f"access as the core reset starts: {res}, {info}"
    for addr in (SCALE, ID, MAP):
        for write in (True, False):
            info = {}
            res = await raw_access(dut, write, addr, 0x1234, info=info)
            assert res == (0, 1), f"{addr:#x} during the core reset: {res}"
            assert info["cycles"] <= PSLVERR_BOUND, f"PSLVERR after {info['cycles']} APB cycles"
    dut._log.info(f"PSLVERR {info['cycles']} APB cycles after the setup phase during a core reset")

    # an access in the first APB cycle after the reset ends
    await FallingEdge(dut.i_pclk)
    dut.i_rst_n.value = 1
    release = core_edge()
    res = await raw_access(dut, True, SCALE, 0x7788, settle=False)
    assert res == (0, 0), f"access in the first cycle after the core reset: {res}"
    assert await b.read(SCALE) == 0x7788
    assert await b.read(ID) == 0x41534246
    assert await b.read(INT_ENABLE) == 0

    # the counters restarted from zero at the end of the reset
    await b.write(SNAPSHOT, 1)
    snap = b.snap_edges[-1]
    used = await b.read(CNT_BASE + 0x14)
    exp = sum(f[0].get("slot_used", 0) for e, f in b.events if release < e <= snap)
    assert abs(used - exp) <= 2, f"SLOT_USED {used} after the core reset, about {exp} expected"


@cocotb.test()
async def test_short_core_reset(dut):
    """Core resets of one to four core cycles alone, each released at a
    different phase of the APB clock, then a write set up in the first APB
    cycle after the reset ends: it completes without PSLVERR and is applied
    once, after the reset."""
    b = await setup(dut)
    cases = []
    for length in (1, 2, 3, 4):
        for phase in range(6):
            label = f"{length}-cycle core reset, phase {phase}"
            await b.write(SCALE, 0x1111)
            snaps = len(b.snap_edges)
            await FallingEdge(dut.i_pclk)
            for _ in range(phase):
                await RisingEdge(dut.i_clk)
            await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 0
            for _ in range(length):
                await FallingEdge(dut.i_clk)
            dut.i_rst_n.value = 1
            await FallingEdge(dut.i_pclk)
            info = {}
            res = await raw_access(dut, True, SNAPSHOT, 1, settle=False, info=info)
            cases.append((label, res, info.get("cycles")))
            assert res == (0, 0), f"{label}: write in the first APB cycle after it {res}"
            assert len(b.snap_edges) - snaps == 1, f"{label}: applied {len(b.snap_edges) - snaps} times"
            assert await b.read(SCALE) == 0x2020, f"{label}: SCALE not reset"
    dut._log.info(f"short core resets: {cases}")


@cocotb.test()
async def test_apb_reset(dut):
    """APB reset alone in mid-access: the core keeps its state and counts on,
    the abandoned access is applied whole once or not at all, and an access
    in the first cycle after the reset ends completes."""
    b = await setup(dut)
    await b.write(SCALE, 0x1111)
    await b.write(SYNC, 0x00010101)
    await b.write(INT_ENABLE, 0x1)
    fields = [{"slot_used": 1} for _ in range(NUM_CH)]
    b.stat_gen = iter(lambda: fields, None)

    resets = 0
    for delay in range(0, 14):
        snaps_before = len(b.snap_edges)
        await b.write(SCALE, 0x1111)
        target = SNAPSHOT if delay % 2 else SCALE
        value = 1 if target == SNAPSHOT else 0xABCD

        async def apb_reset():
            dut.i_presetn.value = 0
            for _ in range(1 + delay % 3):
                await RisingEdge(dut.i_pclk)
            await FallingEdge(dut.i_pclk)
            dut.i_presetn.value = 1

        started = []

        def abort(n, delay=delay):
            if n == delay:
                started.append(n)
                return True
            return False

        res = await raw_access(dut, True, target, value, abort=abort)
        if res is not None:
            continue
        await apb_reset()
        resets += 1
        # a read of SYNC set up in the first cycle after the APB reset
        res = await raw_access(dut, False, SYNC, settle=False)
        assert res == (0x00010101, 0), f"delay {delay}: first access after APB reset {res}"
        if target == SCALE:
            scale = await b.read(SCALE)
            assert scale in (0x1111, 0xABCD), f"delay {delay}: SCALE {scale:#x}"
        else:
            assert len(b.snap_edges) - snaps_before <= 1
        assert int(dut.o_cfg.value) != 0
        assert await b.read(INT_ENABLE) == 0x1

    assert resets >= 4

    # the core kept counting through every APB reset
    await b.write(SNAPSHOT, 1)
    used = await b.read(CNT_BASE + 0x14)
    exp = b.expected_counts(b.snap_edges[-1])
    assert used == exp[0]["slot_used"] and used > 100


@cocotb.test()
async def test_apb_reset_pair(dut):
    """Two APB resets a few APB cycles apart cut an access, then two SNAPSHOT
    writes follow at once: each of them is applied exactly once before its
    PREADY, and the cut access is applied whole once or, when the reset came
    in its setup phase, not at all."""
    b = await setup(dut)
    fields = [{"slot_used": 1} for _ in range(NUM_CH)]
    b.stat_gen = iter(lambda: fields, None)
    await b.write(SYNC, 0x00010101)

    async def apb_reset(cycles):
        dut.i_presetn.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_pclk)
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1

    async def snapshot_once(label):
        before = len(b.snap_edges)
        res = await raw_access(dut, True, SNAPSHOT, 1, settle=False)
        assert res == (0, 0), f"{label}: {res}"
        applied = len(b.snap_edges) - before
        assert applied == 1, f"{label}: applied {applied} times by its PREADY"

    cases = 0
    for delay in range(4):
        for gap in (1, 2, 4):
            for first, second in ((1, 1), (2, 1), (1, 3)):
                label = f"delay {delay} gap {gap} resets {first}/{second}"
                await b.write(SCALE, 0x1111)
                snaps_before = len(b.snap_edges)

                def abort(n, delay=delay):
                    return n == delay

                res = await raw_access(dut, True, SCALE, 0xABCD, abort=abort)
                assert res is None, f"{label}: access ended before the reset {res}"
                await apb_reset(first)
                for _ in range(gap):
                    await RisingEdge(dut.i_pclk)
                await FallingEdge(dut.i_pclk)
                await apb_reset(second)

                await snapshot_once(f"{label}, first access")
                await FallingEdge(dut.i_pclk)
                await snapshot_once(f"{label}, second access")
                assert len(b.snap_edges) - snaps_before == 2, label

                scale = await b.read(SCALE)
                if delay == 0:
                    assert scale == 0x1111, f"{label}: access cut in setup applied, SCALE {scale:#x}"
                else:
                    assert scale in (0x1111, 0xABCD), f"{label}: SCALE {scale:#x}"
                assert await b.read(SYNC) == 0x00010101, label
                cases += 1

    assert cases == 36


@cocotb.test()
async def test_apb_reset_startup(dut):
    """APB resets close together while the core leaves its own reset, then
    two SNAPSHOT writes set up at once: both complete without PSLVERR and
    each is applied exactly once before its PREADY."""
    b = await setup(dut)

    async def apb_pulse(cycles):
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_pclk)
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1

    cases = 0
    for offset in range(7):
        for gap in (1, 2, 3, 4):
            label = f"offset {offset} gap {gap}"
            dut.i_rst_n.value = 0
            dut.i_presetn.value = 0
            for _ in range(8):
                await RisingEdge(dut.i_pclk)
            await FallingEdge(dut.i_pclk)
            dut.i_presetn.value = 1
            await RisingEdge(dut.i_clk)
            dut.i_rst_n.value = 1
            for _ in range(offset):
                await RisingEdge(dut.i_clk)
            await apb_pulse(1)
            for _ in range(gap):
                await RisingEdge(dut.i_pclk)
            await apb_pulse(1)

            for access in ("first", "second"):
                before = len(b.snap_edges)
                res = await raw_access(dut, True, SNAPSHOT, 1, settle=access == "second")
                assert res == (0, 0), f"{label}, {access} access: {res}"
                applied = len(b.snap_edges) - before
                assert applied == 1, f"{label}, {access} access: applied {applied} times by its PREADY"
            for _ in range(40):
                await RisingEdge(dut.i_clk)
            assert len(b.snap_edges) - before == 1, f"{label}: a late application"
            cases += 1

    assert cases == 28


@cocotb.test()
async def test_both_resets(dut):
    """Core and APB resets close together, in both orders, cutting an access
    at two points: the cut access is applied at most once, the core
    registers return to their defaults, and an access set up in the first
    APB cycle after the later reset ends completes."""
    b = await setup(dut)

    async def core_pulse(cycles):
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1

    async def apb_pulse(cycles):
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 0
        for _ in range(cycles):
            await RisingEdge(dut.i_pclk)
        await FallingEdge(dut.i_pclk)
        dut.i_presetn.value = 1

    cases = 0
    for first in ("core", "apb"):
        for gap in (0, 1, 3):
            for delay in (0, 2):
                label = f"{first} first, gap {gap}, cut at {delay}"
                await b.write(SCALE, 0x1111)
                snaps = len(b.snap_edges)
                pulses = {"core": lambda: core_pulse(6), "apb": lambda: apb_pulse(2)}
                tasks = []

                async def resets(first=first, gap=gap):
                    tasks.append(cocotb.start_soon(pulses[first]()))
                    for _ in range(gap):
                        await RisingEdge(dut.i_pclk)
                    tasks.append(cocotb.start_soon(pulses["apb" if first == "core" else "core"]()))

                # The master holds the access until PREADY or until it is reset
                # with the slave.
                await FallingEdge(dut.i_pclk)
                dut.i_psel.value = 1
                dut.i_pwrite.value = 1
                dut.i_paddr.value = SNAPSHOT
                dut.i_pwdata.value = 1
                dut.i_pstrb.value = 0xF
                await RisingEdge(dut.i_pclk)
                dut.i_penable.value = 1
                starter = None
                for n in range(200):
                    if n == delay:
                        starter = cocotb.start_soon(resets())
                    await FallingEdge(dut.i_pclk)
                    if not int(dut.i_presetn.value) or int(dut.o_pready.value):
                        break
                    await RisingEdge(dut.i_pclk)
                dut.i_psel.value = 0
                dut.i_penable.value = 0
                assert starter is not None, f"{label}: access ended before the resets"
                await starter
                for task in tasks:
                    await task
                await FallingEdge(dut.i_pclk)
                res = await raw_access(dut, False, SCALE, settle=False)
                assert res == (0x2020, 0), f"{label}: first access after the resets {res}"
                assert len(b.snap_edges) - snaps <= 1, f"{label}: cut access applied twice"
                res = await raw_access(dut, True, SNAPSHOT, 1)
                assert res == (0, 0), f"{label}: second access {res}"
                cases += 1
    assert cases == 12


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
FULL = {"NUM_CH": 4, "CHASE_EN": 1, "SCHED_EN": 1, "HIST_EN": 1}
NO_HIST = {"NUM_CH": 4, "CHASE_EN": 1, "SCHED_EN": 1, "HIST_EN": 0}
SINGLE = {"NUM_CH": 1, "CHASE_EN": 0, "SCHED_EN": 0, "HIST_EN": 0}

# Runs by name: parameters and APB clock period in ns. With the 2.5 ns core
# clock the full build crosses at core to APB clock ratios of about 3:1, 2:1,
# 1:1 and 1:2, each period chosen so that the two clocks' edges drift.
BUILDS = {
    "full": (FULL, 7.3),
    "full_2to1": (FULL, 4.9),
    "full_1to1": (FULL, 2.7),
    "full_1to2": (FULL, 1.3),
    "no_hist": (NO_HIST, 7.3),
    "single": (SINGLE, 1.9),
}


BUILD_ARGS = ["--assert", "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"]
SEED = int(os.environ.get("ASB_SEED", "1"))


def csr_sources():
    """The register file with the synchronizer model in place of the wrapper.

    Every run turns on the model's random delays (+asb_sync_random), so that
    no result rests on the latency of a synchronizer.
    """
    import asb_paths

    model = Path(__file__).resolve().parents[2] / "sim" / "asb_sync.sv"
    sources = [asb_paths.rtl_dir() / "asb_pkg.sv", model]
    sources += [asb_paths.rtl_dir() / "lib" / f for f in ("asb_csr_apb.sv", "asb_csr_crossing.sv")]
    sources += [asb_paths.rtl_dir() / f for f in ("asb_csr_cnt.sv", "asb_csr_hist.sv", "asb_csr.sv")]
    return sources + asb_paths.bind_sources("asb_csr")


# known failures, kept in the list and expected to fail until the design is fixed
KNOWN_FAILURES = {}


def case_param(name):
    reason = KNOWN_FAILURES.get(name)
    marks = [pytest.mark.xfail(reason=reason, strict=False)] if reason else []
    return pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("name", [case_param(n) for n in BUILDS])
def test_csr(name):
    from cocotb_tools.runner import get_runner

    import asb_paths

    sources = csr_sources()
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    params, pclk = BUILDS[name]
    # runs of one parameter set share their build
    build_tag = "_".join(f"{k}{v}" for k, v in params.items())
    build_dir = asb_paths.build_dir("csr") / build_tag
    test_dir = asb_paths.build_dir("csr") / name
    test_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="asb_csr",
        parameters=params,
        build_args=BUILD_ARGS + asb_paths.coverage_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    env = {f"ASB_{k}": str(v) for k, v in params.items()}
    env["ASB_PCLK_NS"] = str(pclk)
    runner.test(
        hdl_toplevel="asb_csr",
        test_module="test_csr",
        test_dir=test_dir,
        build_dir=build_dir,
        results_xml=str(test_dir / "results.xml"),
        extra_env=env,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11", f"+asb_sync_random={SEED}",
                  f"+verilator+coverage+file+{test_dir / 'coverage_csr.dat'}"],
    )
    asb_paths.check_results(test_dir / "results.xml", f"csr build {name}")


def test_regs_header():
    """The C header carries the offsets and reset values used here."""
    import re

    root = Path(__file__).resolve().parents[3]
    text = (root / "sw/asb_regs.h").read_text()
    defs = {m.group(1): int(m.group(2), 16)
            for m in re.finditer(r"#define\s+(ASB_\w+)\s+0x([0-9A-Fa-f]+)u", text)}
    regs = {"ASB_ID": ID, "ASB_BUILD": BUILD, "ASB_MAP": MAP, "ASB_STATUS": STATUS,
            "ASB_RX_RST": RX_RST, "ASB_TX_RST": TX_RST, "ASB_SCALE": SCALE, "ASB_SYNC": SYNC,
            "ASB_INT_STATUS": INT_STATUS, "ASB_INT_ENABLE": INT_ENABLE,
            "ASB_SNAPSHOT": SNAPSHOT, "ASB_MAP_CLR": MAP_CLR, "ASB_VERSION": VERSION,
            "ASB_ID_VALUE": 0x41534246, "ASB_VERSION_VALUE": VERSION_VALUE,
            "ASB_SCALE_RESET": 0x2020, "ASB_SYNC_RESET": 0x00030204}
    bits = {m.group(1): 1 << int(m.group(2))
            for m in re.finditer(r"#define\s+(ASB_\w+)\s+\(1u << (\d+)\)", text)}
    assert bits.get("ASB_STATUS_MAP_REFUSED") == STATUS_REFUSED
    assert bits.get("ASB_STATUS_MAP_READY") == STATUS_READY
    names = {"prefec": "PREFEC_LO", "corrected": "CORR_LO", "uncorr_blk": "UNCORR",
             "slot_used": "SLOT_USED", "slot_lent": "SLOT_LENT",
             "slot_borrowed": "SLOT_BORROWED", "tail_reject": "TAIL_REJECT",
             "dec_fail": "DEC_FAIL", "abandon": "ABANDON", "late_reject": "LATE_REJECT",
             "flip_stall": "FLIP_STALL", "egr_drop": "EGR_DROP",
             "tx_underrun": "TX_UNDERRUN", "tx_discard": "TX_DISCARD"}
    for off, field, _ in COUNTERS:
        regs["ASB_CNT_" + names[field]] = off
    for name, value in regs.items():
        assert defs.get(name) == value, f"{name}: header {defs.get(name)}, map {value:#x}"
    for e, name in enumerate(("LOF", "LOCK", "UNCORR", "ABANDON", "LATE_REJECT", "EGR_DROP",
                              "TX_UNDERRUN", "STALE")):
        m = re.search(rf"#define\s+ASB_EVT_{name}\s+(\d+)", text)
        assert m and int(m.group(1)) == e, f"ASB_EVT_{name}"
