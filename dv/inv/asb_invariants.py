# =============================================================================
# asb_invariants.py : staircase decoder invariant checkers of asb_top
# =============================================================================
"""Invariant checkers that read the internal state of asb_top.

Start them with ``Invariants(dut).start()`` before the first clock edge, in a
build made with --public. Every check runs in the read-only phase of a clock
edge, and the first violation fails the test.

Syndromes are checked one cycle after each block event of a channel, when
the last rows of the completed block have been written and no row of the
next block has. For arriving block A, the groups G(A-1) to G(A-5) (G5 to G1)
and the FROZEN group G(A-6) are recomputed from the data and toggle
memories and compared with the syndrome store, leaving out groups older
than the restart. G(0) is recomputed with a zero predecessor. The finishing
group is never checked, because its rows are still arriving. A group is
also left out while a correction into it or into one of its two blocks is in
flight, from the pool result until its own clear, crossing update and toggle
have been seen at the store and memory ports, and for six cycles after any
of them. The full check stays well inside the slowdown budget of a 1x400G
run, so every event is checked and no subset is taken.

Each accepted pool result is expanded into the own clears, the crossing
updates (one per codeword and issue cycle) and the toggle masks (one per row
and issue cycle) that the flip path must apply. Each operation seen at the
store and memory ports must match one outstanding expectation. At readout
the toggle row read must equal the XOR of the toggles applied to that row,
and no toggle of the row may be outstanding.

At every block event the program must be finished, or else abandoned with
the ABANDON counter incremented. Events of a channel must be 218 or 219 of
its ticks apart. A tail decode may start at any time; the toggle and update
checks above find any operation that lands too late.

After an epoch change without a restart, a channel is not checked until its
next restart.
"""

import logging
from collections import defaultdict

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

# -----------------------------------------------------------------------------
# Code constants
# -----------------------------------------------------------------------------
GF_POLY        = 0x409          # x^10 + x^3 + 1
GF_ORDER       = 1023
BCH_N          = 1020
ROW_BITS       = 510
BLK_ROWS       = 510
WIN            = 7
BANKS          = 48
DATA_BANKS     = 15
DATA_ROWS      = BLK_ROWS // DATA_BANKS
TOG_STRIDE     = 11
TOG_LO_SLOTS   = 4
ROLE_G1        = 5
SETTLE         = 6              # cycles from a store or memory port to the array
BLOCK_TICKS    = (218, 219)
SYN_TICK_EPOCH = 8              # lsb of the epoch in the arrival tick record
ISSUE_GAP      = 4              # owner issue spacing inside one group decode

class InvariantError(AssertionError):
    pass


def gf_exp_table():
    exp = []
    x = 1
    for _ in range(GF_ORDER):
        exp.append(x)
        x <<= 1
        if x & (1 << 10):
            x ^= GF_POLY
    return exp


EXP = gf_exp_table()


def pos_syndrome(i):
    """{S5, S3, S1} of a single one at codeword bit index i."""
    e = BCH_N - 1 - i
    s1 = EXP[e % GF_ORDER]
    s3 = EXP[(3 * e) % GF_ORDER]
    s5 = EXP[(5 * e) % GF_ORDER]
    return s1 | (s3 << 10) | (s5 << 20)


P = [pos_syndrome(i) for i in range(BCH_N)]
P_BITS = np.array([[(p >> k) & 1 for k in range(30)] for p in P], dtype=np.int32)
WEIGHTS = np.array([1 << k for k in range(30)], dtype=np.int64)


def codeword_syndrome(bits):
    """Syndrome of a codeword given as a list of set bit indices."""
    s = 0
    for i in bits:
        s ^= P[i]
    return s


def group_syndromes(prev_rows, rows):
    """Syndromes of the 510 codewords of [prev transposed | rows].

    Both blocks are 510 by 510 arrays of bits, indexed [row][column].
    """
    part = rows.astype(np.int32) @ P_BITS[ROW_BITS:] + prev_rows.T.astype(np.int32) @ P_BITS[:ROW_BITS]
    return (part & 1).astype(np.int64) @ WEIGHTS


def row_bits(value):
    raw = np.frombuffer(value.to_bytes(64, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:ROW_BITS]


# -----------------------------------------------------------------------------
# Signal access
# -----------------------------------------------------------------------------
def val(handle):
    value = handle.value
    return int(value.to_unsigned()) if hasattr(value, "to_unsigned") else int(value)


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def slot_sub(a, d):
    return (a - d) % WIN


def array_ints(handle):
    return [int(v.to_unsigned()) for v in handle.value]


def ram_tiles(ram):
    """Tile arrays of an asb_ram_sp instance, low bits first."""
    if hasattr(ram, "g_flops"):
        return [(ram.g_flops.mem, 0)]
    cols = ram.g_macro.g_row[0].g_col
    tiles = []
    for k in range(len(cols)):
        col = cols[k]
        macro = col.g_256.u_ram if hasattr(col, "g_256") else col.g_64.u_ram
        tiles.append((macro.mem, 256 * k))
    return tiles


def ram_words(ram):
    words = None
    for mem, shift in ram_tiles(ram):
        part = array_ints(mem)
        if words is None:
            words = [0] * len(part)
        for a, v in enumerate(part):
            words[a] |= v << shift
    mask = (1 << ROW_BITS) - 1
    return [w & mask for w in words]


# -----------------------------------------------------------------------------
# Channel state
# -----------------------------------------------------------------------------
class Channel:
    def __init__(self, ch):
        self.ch = ch
        self.live = False
        self.epoch = None
        self.epoch_seen = False
        self.arr = 0                      # arriving block since restart
        self.ticks = 0
        self.evt_tick = None
        self.tail_start = None
        self.last_role = None
        self.last_issue = 0
        self.read_pos = (-1, -1)          # last readout (block, row)
        self.exp_clr = {}
        self.exp_upd = defaultdict(list)
        self.exp_tog = defaultdict(list)
        self.tog = {}
        self.recent = {}

    def restart(self, epoch):
        self.__init__(self.ch)
        self.live = True
        self.epoch = epoch

    def group_of_slot(self, slot):
        return self.arr - slot_sub(self.arr % WIN, slot)

    def busy(self, group, cycle):
        for key in (("G", group), ("B", group), ("B", group - 1)):
            if cycle - self.recent.get(key, -SETTLE - 1) <= SETTLE:
                return True
        if any(k[0] == group for k in self.exp_clr):
            return True
        if any(k[0] == group and v for k, v in self.exp_upd.items()):
            return True
        return any(k[0] in (group, group - 1) and v for k, v in self.exp_tog.items())


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------
class Invariants:
    def __init__(self, dut, raise_on_error=True, max_errors=20):
        self.dut = dut
        self.log = logging.getLogger("cocotb.invariants")
        self.raise_on_error = raise_on_error
        self.max_errors = max_errors
        self.nch = int(dut.u_syn.NUM_CH.value.to_unsigned())
        self.chs = [Channel(c) for c in range(self.nch)]
        self.errors = []
        self.cycle = 0
        self.stats = defaultdict(int)
        self.snap_due = {}
        self.abandon_due = {}
        self._task = None

    # -------------------------------------------------------------------------
    # Control
    # -------------------------------------------------------------------------
    def start(self):
        self._task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def summary(self):
        keys = sorted(self.stats)
        return ", ".join(f"{k} {self.stats[k]}" for k in keys)

    def finish(self):
        """Stop and fail on any error, or on a run in which nothing was checked."""
        self.stop()
        self.log.info("invariants: %s", self.summary())
        if self.errors:
            raise InvariantError(f"{len(self.errors)} invariant errors, first: {self.errors[0]}")
        if self.stats["groups checked"] == 0:
            raise InvariantError("invariants: no group was checked")

    def error(self, text):
        msg = f"invariant, cycle {self.cycle}: {text}"
        self.errors.append(msg)
        self.log.error(msg)
        if self.raise_on_error or len(self.errors) >= self.max_errors:
            raise InvariantError(msg)

    # -------------------------------------------------------------------------
    # Main loop
    # -------------------------------------------------------------------------
    async def _run(self):
        d = self.dut
        edge = RisingEdge(d.i_clk)
        ro = ReadOnly()
        while True:
            await edge
            await ro
            self.cycle += 1
            if not d.i_rst_n.value:
                self.chs = [Channel(c) for c in range(self.nch)]
                continue
            self._restarts()
            self._ticks()
            self._results()
            self._clears()
            self._updates()
            self._toggles()
            self._readout()
            self._issues()
            self._events()
            self._due()

    # -------------------------------------------------------------------------
    # Restarts and epochs
    # -------------------------------------------------------------------------
    def _restarts(self):
        d = self.dut
        wipe = val(d.u_syn.wipe)
        epochs = val(d.cs_epoch)
        for c, st in enumerate(self.chs):
            if (wipe >> c) & 1:
                # the epoch output follows the restart tick by one cycle
                st.restart(field(val(d.u_syn.sy_tick), SYN_TICK_EPOCH, 4))
                self.stats["restarts"] += 1
            elif st.live and st.epoch_seen and field(epochs, 4 * c, 4) != st.epoch:
                st.live = False
                self.stats["epoch changes"] += 1
            elif st.live:
                st.epoch_seen = field(epochs, 4 * c, 4) == st.epoch

    def _ticks(self):
        d = self.dut
        if d.arr_tick.value:
            self.chs[val(d.arr_ch) % self.nch].ticks += 1

    # -------------------------------------------------------------------------
    # Pool results: the operations each accepted decode must cause
    # -------------------------------------------------------------------------
    def _results(self):
        d = self.dut
        if not d.pr_valid.value:
            return
        iss = val(d.pr_iss)
        c = field(iss, 15, 2)
        slot = field(iss, 12, 3)
        epoch = field(iss, 5, 4)
        arr_iss = field(iss, 0, 3)
        st = self.chs[c % self.nch]
        if not st.live or epoch != st.epoch:
            self.stats["results of an old epoch"] += 1
            return
        act = val(d.pr_lane_valid) & val(d.pr_accept) & ~val(d.pr_fail) & ~val(d.pr_reject)
        if not act:
            return
        his = val(d.pr_lane_hi)
        nerr = val(d.pr_nerr)
        pos = val(d.pr_pos)
        arr_at_issue = st.arr - slot_sub(st.arr % WIN, arr_iss)
        group = arr_at_issue - slot_sub(arr_iss, slot)
        upd = defaultdict(int)
        tog = defaultdict(int)
        for lane in range(BANKS):
            if not (act >> lane) & 1:
                continue
            cw = lane + BANKS * field(his, 4 * lane, 4)
            st.exp_clr[(group, cw)] = self.cycle
            for k in range(field(nerr, 2 * lane, 2)):
                i = field(pos, 10 * (3 * lane + k), 10)
                if i >= ROW_BITS:
                    tog[(group, cw)] |= 1 << (i - ROW_BITS)
                    upd[(group + 1, i - ROW_BITS)] ^= P[cw]
                else:
                    tog[(group - 1, i)] |= 1 << cw
                    upd[(group - 1, i)] ^= P[ROW_BITS + cw]
                self.stats["flips"] += 1
        for key, value in upd.items():
            st.exp_upd[key].append(value)
        for (blk, row), mask in tog.items():
            if (blk, row) <= st.read_pos:
                self.error(f"ch{c}: flip into block {blk} row {row} decided after its readout")
            st.exp_tog[(blk, row)].append(mask)
        st.recent[("G", group)] = self.cycle

    # -------------------------------------------------------------------------
    # Store ports: own clears and crossing updates
    # -------------------------------------------------------------------------
    def _clears(self):
        d = self.dut
        valid = val(d.clr_valid)
        if not valid:
            return
        c = val(d.clr_ch) % self.nch
        st = self.chs[c]
        if not st.live:
            return
        group = st.group_of_slot(val(d.clr_slot))
        his = val(d.clr_hi)
        for b in range(BANKS):
            if (valid >> b) & 1:
                cw = b + BANKS * field(his, 4 * b, 4)
                if st.exp_clr.pop((group, cw), None) is None:
                    self.error(f"ch{c}: own clear of G({group}) codeword {cw} without an "
                               f"outstanding accepted decode")
                self.stats["clears"] += 1
        st.recent[("G", group)] = self.cycle

    def _updates(self):
        d = self.dut
        valid = val(d.upd_valid)
        if not valid:
            return
        slots = val(d.upd_slot)
        his = val(d.upd_hi)
        vals = val(d.upd_val)
        # one port per channel and bank, channel-major
        for k in range(self.nch * BANKS):
            if not (valid >> k) & 1:
                continue
            c, b = divmod(k, BANKS)
            st = self.chs[c]
            if not st.live:
                continue
            group = st.group_of_slot(field(slots, 3 * k, 3))
            cw = b + BANKS * field(his, 4 * k, 4)
            value = field(vals, 30 * k, 30)
            pend = st.exp_upd.get((group, cw), [])
            if value in pend:
                pend.remove(value)
            else:
                self.error(f"ch{c}: crossing update {value:#010x} into G({group}) codeword {cw} "
                           f"matches no outstanding flip (outstanding {[hex(p) for p in pend]})")
            st.recent[("G", group)] = self.cycle
            self.stats["updates"] += 1

    # -------------------------------------------------------------------------
    # Toggle memory port
    # -------------------------------------------------------------------------
    def _toggles(self):
        d = self.dut
        acc = val(d.tog_valid) & val(d.tog_ready)
        if not acc:
            return
        # one port per channel and bank, channel-major
        for k in range(self.nch * BANKS):
            if not (acc >> k) & 1:
                continue
            c, b = divmod(k, BANKS)
            u = d.u_blk_mem.g_tch[c].g_tbank[b].u_tog
            st = self.chs[c]
            if not st.live:
                continue
            slot = val(u.i_tog_slot)
            row = b + BANKS * val(u.i_tog_hi)
            mask = val(u.i_tog_mask)
            if slot == st.arr % WIN:
                self.error(f"ch{c}: toggle into the arriving slot {slot}, row {row}")
                continue
            blk = st.group_of_slot(slot)
            self._consume_toggle(st, blk, row, mask)
            st.tog[(blk, row)] = st.tog.get((blk, row), 0) ^ mask
            st.recent[("B", blk)] = self.cycle
            self.stats["toggle writes"] += 1

    def _consume_toggle(self, st, blk, row, mask):
        pend = st.exp_tog.get((blk, row), [])
        if mask in pend:
            pend.remove(mask)
            return
        left = mask
        for k, m in enumerate(pend):
            take = m & left
            if take:
                pend[k] = m & ~take
                left &= ~take
        pend[:] = [m for m in pend if m]
        if left:
            bits = [i for i in range(ROW_BITS) if (left >> i) & 1][:6]
            self.error(f"ch{st.ch}: toggle of block {blk} row {row} bits {bits} written with no "
                       f"outstanding flip of those bits")

    # -------------------------------------------------------------------------
    # Readout: toggles read equal the flips applied, all landed in time
    # -------------------------------------------------------------------------
    def _readout(self):
        d = self.dut
        if not d.rd_tick.value:
            return
        valid = val(d.rd_valid)
        if not valid:
            return
        c = val(d.rd_ch) % self.nch
        st = self.chs[c]
        if not st.live:
            return
        tag_blk = field(val(d.rd_tag), 6, 3)
        if tag_blk == st.arr % WIN:
            blk = st.arr - WIN
        elif tag_blk == (st.arr - 1) % WIN:
            blk = st.arr - 1 - WIN
        else:
            self.error(f"ch{c}: readout of slot {tag_blk} with arriving block {st.arr}")
            return
        rows = val(d.rd_row)
        togs = val(d.rd_tog)
        for k in range(3):
            if not (valid >> k) & 1:
                continue
            row = field(rows, 9 * k, 9)
            got = field(togs, ROW_BITS * k, ROW_BITS)
            want = st.tog.pop((blk, row), 0)
            pend = [m for m in st.exp_tog.pop((blk, row), []) if m]
            st.read_pos = max(st.read_pos, (blk, row))
            if blk < 0:
                continue
            if pend:
                self.error(f"ch{c}: block {blk} row {row} read out with flips not landed "
                           f"({len(pend)} toggle writes outstanding)")
            if got != want:
                diff = got ^ want
                bits = [i for i in range(ROW_BITS) if (diff >> i) & 1][:6]
                self.error(f"ch{c}: block {blk} row {row} toggles read {bin(got).count('1')} bits, "
                           f"applied flips give {bin(want).count('1')}, differing at {bits}")
            self.stats["rows read"] += 1
            self.stats["toggles read"] += bin(got).count("1")

    # -------------------------------------------------------------------------
    # Issues: tail decode starts
    # -------------------------------------------------------------------------
    def _issues(self):
        d = self.dut
        if not d.iss_valid.value:
            return
        iss = val(d.iss)
        c = field(iss, 15, 2) % self.nch
        role = field(iss, 9, 3)
        st = self.chs[c]
        # A decode's issues are at most one calendar round apart, and the next
        # decode of the same group waits for the pool, so a gap marks a start.
        start = role != st.last_role or self.cycle - st.last_issue > ISSUE_GAP
        if role == ROLE_G1 and start:
            st.tail_start = st.ticks
        st.last_role = role
        st.last_issue = self.cycle

    # -------------------------------------------------------------------------
    # Block events
    # -------------------------------------------------------------------------
    def _events(self):
        d = self.dut
        evt = val(d.cs_evt)
        if not evt:
            return
        arr_blk = val(d.cs_arr_blk)
        for c, st in enumerate(self.chs):
            if not (evt >> c) & 1:
                continue
            prog = d.u_sched.g_prog[c].u_prog
            unfinished = bool(prog.active_r.value) or val(prog.visit_r) != 15
            self.abandon_due[c] = (self.cycle + 4, self._abandon_count(c), unfinished)
            if not st.live:
                continue
            st.arr += 1
            if st.arr % WIN != field(arr_blk, 3 * c, 3):
                self.error(f"ch{c}: arriving block index {field(arr_blk, 3 * c, 3)} after event "
                           f"{st.arr}, expected {st.arr % WIN}")
            if st.evt_tick is not None:
                span = st.ticks - st.evt_tick
                if span not in BLOCK_TICKS:
                    self.error(f"ch{c}: {span} ticks between block events")
            if st.tail_start is not None:
                self.stats["tail starts"] += 1
            st.evt_tick = st.ticks
            st.tail_start = None
            st.last_role = None
            self._expire(st)
            self.snap_due[c] = self.cycle + 1
            self.stats["events"] += 1

    def _expire(self, st):
        oldest = st.arr - 6
        for (group, cw) in [k for k in st.exp_clr if k[0] < oldest]:
            del st.exp_clr[(group, cw)]
            self.error(f"ch{st.ch}: own clear of G({group}) codeword {cw} never applied")
        for (group, cw), pend in st.exp_upd.items():
            if group < oldest and pend:
                self.error(f"ch{st.ch}: crossing update into G({group}) codeword {cw} never applied")
        st.exp_upd = defaultdict(list, {k: v for k, v in st.exp_upd.items() if v and k[0] >= oldest})

    def _abandon_count(self, c):
        narrow = val(self.dut.u_csr.g_ch[c].u_cnt.narrow_r)
        return field(narrow, 32 * 6, 32)

    def _due(self):
        for c, (when, before, unfinished) in list(self.abandon_due.items()):
            if self.cycle < when:
                continue
            del self.abandon_due[c]
            counted = self._abandon_count(c) - before
            if counted != int(unfinished):
                self.error(f"ch{c}: program {'unfinished' if unfinished else 'finished'} at the "
                           f"block event, ABANDON counted {counted}")
            self.stats["programs abandoned" if unfinished else "programs finished"] += 1
        for c, when in list(self.snap_due.items()):
            if self.cycle >= when:
                del self.snap_due[c]
                self._check_syndromes(self.chs[c])

    # -------------------------------------------------------------------------
    # Syndrome recomputation from the memories
    # -------------------------------------------------------------------------
    def _check_syndromes(self, st):
        if not st.live:
            return
        groups = [st.arr - r for r in range(1, 7) if st.arr - r >= 0]
        todo = [g for g in groups if not st.busy(g, self.cycle)]
        self.stats["groups skipped in flight"] += len(groups) - len(todo)
        if not todo:
            return
        data, tog = self._read_blocks(st.ch)
        store = self._read_store(st.ch)
        zero = np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)

        def block(j):
            if j < 0:
                return zero
            s = j % WIN
            return np.stack([row_bits(data[s][r] ^ tog[s][r]) for r in range(BLK_ROWS)])

        blocks = {}
        for g in todo:
            for j in (g - 1, g):
                if j not in blocks:
                    blocks[j] = block(j)
            want = group_syndromes(blocks[g - 1], blocks[g])
            got = store[g % WIN]
            bad = [cw for cw in range(BLK_ROWS) if int(want[cw]) != got[cw]]
            self.stats["groups checked"] += 1
            self.stats["nonzero syndromes"] += sum(1 for v in got if v)
            if bad:
                cw = bad[0]
                self.error(f"ch{st.ch}: G({g}) in slot {g % WIN}: {len(bad)} stored syndromes differ "
                           f"from the memories, codeword {cw} stored {got[cw]:#010x} recomputed "
                           f"{int(want[cw]):#010x}")

    def _read_blocks(self, c):
        """Data and toggle rows of every slot of a channel, [slot][row]."""
        mem = self.dut.u_blk_mem
        data = [[0] * BLK_ROWS for _ in range(WIN)]
        tog = [[0] * BLK_ROWS for _ in range(WIN)]
        for b in range(DATA_BANKS):
            words = ram_words(mem.g_dch[c].g_dbank[b].u_ram)
            for s in range(WIN):
                for q in range(DATA_ROWS):
                    data[s][b + DATA_BANKS * q] = words[s * DATA_ROWS + q]
        for b in range(BANKS):
            halves = mem.g_tch[c].g_tbank[b].u_tog.g_half
            words = [ram_words(halves[h].u_ram) for h in range(2)]
            for s in range(WIN):
                h = int(s >= TOG_LO_SLOTS)
                base = (s - TOG_LO_SLOTS * h) * TOG_STRIDE
                for hi in range(TOG_STRIDE):
                    row = b + BANKS * hi
                    if row < BLK_ROWS:
                        tog[s][row] = words[h][base + hi]
        return data, tog

    def _read_store(self, c):
        """Stored syndromes of every group slot of a channel, [slot][codeword]."""
        banks = self.dut.u_syn.u_store.g_ch[c].g_bank
        store = [[0] * BLK_ROWS for _ in range(WIN)]
        for b in range(BANKS):
            entries = banks[b].u_bank.syn_r.value
            for s in range(WIN):
                for e, v in enumerate(entries[s]):
                    cw = b + BANKS * e
                    if cw < BLK_ROWS:
                        store[s][cw] = int(v.to_unsigned())
        return store
