# =============================================================================
# asb_invariants.py : staircase decoder invariant checkers of asb_top
# =============================================================================
"""Invariant checkers that watch the unit ports and memories of asb_top.

Start them with ``Invariants(dut).start()`` before the first clock edge, in a
build made with --public. The checkers read the ports of asb_bch_pool,
asb_syn and asb_blk_mem, the arrays of the memories and the syndrome store,
and the ABANDON counter. Decisions of the scheduler and the flip path are
never read, and the first violation fails the test.

Where the build binds the taps of asb_inv_taps.sv, the taps record the ports
and the ABANDON counters cycle by cycle. The checkers count edges of the top
clock and read nothing below the top ports between their wakes. They wake at
the earliest cycle after a block event that the tick counts allow, since the
event's check reads the memories, and often enough that no buffer fills.
They then replay every recorded cycle in order with the same checks, and
check the cycle after an event from the ports themselves. Reads of ``chs``
and ``stats`` from a test replay the recorded cycles first. A build without
the taps is checked from the ports on every cycle.

Both forms of the update and toggle ports are accepted: one port per bank
with a channel field, or one port per channel and bank. Neither form fails at
the start.
"""

import logging
import os
import time
from collections import defaultdict, deque

import cocotb
import numpy as np
from cocotb.handle import HierarchyArrayObject
from cocotb.triggers import ReadOnly, RisingEdge

# -----------------------------------------------------------------------------
# Code and window constants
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
SYN_TICK_EPOCH = 8              # lsb of the epoch in the arrival tick record
BLOCK_TICKS    = (218, 219)
VISITS         = (1, 3, 5, 2, 4) * 3

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
SETTLE         = 6              # toggle port to array, read-modify-write included
POOL_IN_LAG    = 2              # issue decision to the pool input
FLAG_LEAD      = 7              # last update cycle before o_evt that the flag still sees
CLEAR_LIMIT    = 8              # pool result to its own clear or late rejection
EPOCH_LAG      = 2              # operations already on a port when the epoch changes
HELD_RESOLVE   = 24             # block event to the fate of the results its program left in flight
IDLE_BOUND     = 12             # epoch change to o_idle
QUIET          = 10             # pool input to the issue rule seeing the clears
NZ_HISTORY     = 8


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
ROW_MASK = (1 << ROW_BITS) - 1


def codeword_syndrome(bits):
    """Syndrome of a codeword given as a list of set bit indices."""
    s = 0
    for i in bits:
        s ^= P[i]
    return s


def pack_words(bits):
    """Rows of bits packed into 64-bit words, 1,024 bits a row."""
    padded = np.zeros((bits.shape[0], 1024), dtype=np.uint8)
    padded[:, :bits.shape[1]] = bits
    return np.packbits(padded, axis=1, bitorder="little").view(np.uint64)


P_MASKS = pack_words(P_BITS.T.astype(np.uint8))


def group_syndromes(prev_rows, rows):
    """Syndromes of the 510 codewords of [prev transposed | rows].

    Both blocks are 510 by 510 arrays of bits, indexed [row][column]. Each
    syndrome bit is the parity of the codeword under its mask of positions,
    taken on packed words, because an integer matrix product takes tenfold
    longer and a floating one starts threads of its own.
    """
    words = pack_words(np.concatenate([prev_rows.T, rows], axis=1))
    parity = np.bitwise_xor.reduce(words[:, None, :] & P_MASKS[None, :, :], axis=2)
    for shift in (32, 16, 8, 4, 2, 1):
        parity ^= parity >> np.uint64(shift)
    return (parity & np.uint64(1)).astype(np.int64) @ WEIGHTS


def row_bits(value):
    raw = np.frombuffer(value.to_bytes(64, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:ROW_BITS]


def flip_ops(group, lanes):
    """Toggles and crossing updates of the accepted lanes of one issue cycle.

    lanes maps codeword to its error positions. Toggles into one row and
    updates into one codeword are merged, as the flip path merges them.
    """
    upd = defaultdict(int)
    tog = defaultdict(int)
    for cw, positions in lanes.items():
        for i in positions:
            if i >= ROW_BITS:
                tog[(group, cw)] |= 1 << (i - ROW_BITS)
                upd[(group + 1, i - ROW_BITS)] ^= P[cw]
            else:
                tog[(group - 1, i)] |= 1 << cw
                upd[(group - 1, i)] ^= P[ROW_BITS + cw]
    return dict(upd), dict(tog)


# -----------------------------------------------------------------------------
# Signal access
# -----------------------------------------------------------------------------
def val(handle):
    # the bit string straight from the simulator, without a typed value
    if isinstance(handle, int):
        return handle
    raw = getattr(handle, "_handle", None)
    if raw is not None:
        try:
            return int(raw.get_signal_val_binstr(), 2)
        except ValueError:
            pass
    value = handle.value
    return int(value.to_unsigned()) if hasattr(value, "to_unsigned") else int(value)


def bits(handle):
    """Bit string of a signal, parsed by val_of() only where it is used."""
    if isinstance(handle, int):
        return handle
    raw = getattr(handle, "_handle", None)
    return raw.get_signal_val_binstr() if raw is not None else val(handle)


def val_of(word):
    return word if isinstance(word, int) else int(word, 2)


def field_of(word, lsb, width):
    """A field of a value from bits(): only that slice of a bit string is parsed."""
    if isinstance(word, int):
        return (word >> lsb) & ((1 << width) - 1)
    end = len(word) - lsb
    return int(word[max(0, end - width):end] or "0", 2)


def width(handle):
    return len(handle.value)


def field(word, lsb, bits):
    return (word >> lsb) & ((1 << bits) - 1)


def slot_sub(a, d):
    return (a - d) % WIN


class ArrayReader:
    """Element values of an unpacked array, read straight from the simulator.

    The element handles are looked up once. Each read then costs one value
    call per element, where handle.value builds a typed array of typed values.
    """

    def __init__(self, handle):
        self.handle = handle
        self.raw = [handle[i]._handle for i in handle.range]

    def ints(self):
        try:
            return [int(h.get_signal_val_binstr(), 2) for h in self.raw]
        except ValueError:
            # an unknown bit fails the check as it did through the typed values
            return [int(v.to_unsigned()) for v in self.handle.value]


_READERS = {}


def array_ints(handle):
    reader = _READERS.get(id(handle))
    if reader is None or reader.handle is not handle:
        reader = _READERS[id(handle)] = ArrayReader(handle)
    return reader.ints()


_SCOPES = {}


def scope(handle, name, index):
    """Instance `index` of the generate block `name` below handle.

    The simulator of make test shows a generate loop as an array. The
    instrumented coverage build shows each instance as a scope of its own,
    named with the index, and has no array to index.
    """
    key = (id(handle), name, index)
    found = _SCOPES.get(key)
    if found is not None and found[0] is handle:
        return found[1]
    child = None
    blocks = getattr(handle, name, None)
    if isinstance(blocks, HierarchyArrayObject):
        try:
            child = blocks[index]
        except IndexError:
            child = None
    else:
        # A name past the last instance is answered there with an empty
        # array object rather than an error, so only a scope is taken.
        try:
            child = handle[f"{name}[{index}]"]
        except (AttributeError, IndexError, KeyError, TypeError):
            child = None
        if isinstance(child, HierarchyArrayObject):
            child = None
    if child is None:
        raise InvariantError(f"no instance {name}[{index}] below {handle._path}")
    _SCOPES[key] = (handle, child)
    return child


def has_scope(handle, name, index=None):
    try:
        if index is None:
            getattr(handle, name)
        else:
            scope(handle, name, index)
        return True
    except (AttributeError, InvariantError):
        return False


_TILES = {}


def ram_tiles(ram):
    """Tile arrays of an asb_ram_sp instance, low bits first."""
    found = _TILES.get(id(ram))
    if found is None or found[0] is not ram:
        found = _TILES[id(ram)] = (ram, find_tiles(ram))
    return found[1]


def find_tiles(ram):
    if has_scope(ram, "g_flops"):
        return [(ram.g_flops.mem, 0)]
    row = scope(ram.g_macro, "g_row", 0)
    tiles = []
    k = 0
    while has_scope(row, "g_col", k):
        col = scope(row, "g_col", k)
        macro = col.g_256.u_ram if has_scope(col, "g_256") else col.g_64.u_ram
        tiles.append((macro.mem, 256 * k))
        k += 1
    return tiles


def ram_words(ram):
    words = None
    for mem, shift in ram_tiles(ram):
        part = array_ints(mem)
        if words is None:
            words = [0] * len(part)
        for a, v in enumerate(part):
            words[a] |= v << shift
    return [w & ROW_MASK for w in words]


def find_below(handle, name, want, depth=4):
    """First instance called `name` below handle whose path contains every
    string of want, searched breadth first."""
    queue = deque([(handle, "", 0)])
    while queue:
        h, path, level = queue.popleft()
        try:
            children = list(h)
        except TypeError:
            continue
        for child in children:
            cname = child._name
            cpath = f"{path}.{cname}"
            if cname == name and all(w in cpath for w in want):
                return child
            if level + 1 < depth and cname.startswith(("g_", "u_", "g")):
                queue.append((child, cpath, level + 1))
    return None


# -----------------------------------------------------------------------------
# Program of one block interval, rebuilt from the pool input
# -----------------------------------------------------------------------------
class Decode:
    """Work list of one group decode: lane to its codeword rows, ascending."""

    def __init__(self, group, role, codewords):
        self.group = group
        self.role = role
        self.left = defaultdict(list)
        for cw in sorted(codewords):
            self.left[cw % BANKS].append(cw // BANKS)
        self.count = len(codewords)

    def expected(self):
        return {lane: his[0] for lane, his in self.left.items() if his}

    def take(self, issued):
        for lane, hi in issued.items():
            his = self.left.get(lane)
            if his and his[0] == hi:
                his.pop(0)

    def complete(self):
        return not any(self.left.values())

    def remaining(self):
        return sum(len(h) for h in self.left.values())


class Program:
    def __init__(self, arr):
        self.arr = arr
        self.ptr = 0
        self.decode = None
        self.tail_skips = 0
        self.verdict = None

    def group(self, role):
        return self.arr - 6 + role

    def decodable(self, role):
        return self.group(role) >= 1


# -----------------------------------------------------------------------------
# Channel state
# -----------------------------------------------------------------------------
class Record:
    def __init__(self, group, cycle, lanes, arr=None):
        self.group = group
        self.cycle = cycle
        self.arr = arr                    # arriving block of the issuing program
        self.codewords = set(lanes)
        self.upd, self.tog = flip_ops(group, lanes)
        self.outcome = None               # accepted, rejected or lost
        self.done = None


class Channel:
    def __init__(self, ch):
        self.ch = ch
        self.chain = False                # live chain of the current epoch
        self.drain = False                # epoch changed, rows of the exiting block may still be read
        self.epoch = None
        self.epoch_seen = False
        self.changed = None               # cycle of the last epoch change or restart
        self.arr = 0                      # arriving block since restart
        self.ticks = 0
        self.evt_tick = None
        self.read_pos = (-1, -1)
        self.records = []                 # pool results waiting for their clears
        self.pending_clear = {}
        self.exp_upd = defaultdict(list)  # (group, codeword) to values not yet applied
        self.exp_tog = defaultdict(list)  # (block, row) to masks not yet taken
        self.tog = {}                     # (block, row) to the XOR of the masks taken
        self.tog_cycle = {}
        self.upd_cycle = {}
        self.prog = None
        self.prog_old = None
        self.old_until = None
        self.last_issue = -1000
        self.busy_prev = False
        self.history = []                 # recent pool results, with their outcome
        self.evt_upd = {}                 # groups with updates outstanding at the last event
        self.held = None                  # undecided program waiting for its results' fate
        self.upd_src = defaultdict(list)  # (group, codeword) to issuing programs, as exp_upd
        self.tog_src = defaultdict(list)  # (block, row) to [mask left, issuing program]
        self.land = {}                    # program to the cycle of its last landing
        self.evt_cycle = {}               # arriving block to the cycle of its event

    def restart(self, epoch, cycle):
        self.__init__(self.ch)
        self.chain = True
        self.epoch = epoch
        self.changed = cycle
        self.prog = Program(0)

    def group_of_slot(self, slot):
        return self.arr - slot_sub(self.arr % WIN, slot)

    def outstanding(self):
        return bool(self.records or self.exp_upd or self.exp_tog)

    def discard(self):
        n = len(self.records) + sum(len(v) for v in self.exp_upd.values()) \
            + sum(len(v) for v in self.exp_tog.values())
        self.records = []
        self.pending_clear = {}
        self.exp_upd = defaultdict(list)
        self.exp_tog = defaultdict(list)
        self.upd_src = defaultdict(list)
        self.tog_src = defaultdict(list)
        self.held = None
        return n


# -----------------------------------------------------------------------------
# Port forms
# -----------------------------------------------------------------------------
class Ports:
    """Handles of the unit ports, in whichever form the build has."""

    def __init__(self, dut, nch):
        self.syn = dut.u_syn
        self.mem = dut.u_blk_mem
        self.pool = dut.u_bch_pool
        self.flip = dut.u_flip
        self.sched = dut.u_sched
        self.csr = dut.u_csr
        self.nch = nch
        self.upd_form = self._form(self.syn, "i_upd", "i_upd_ch", "crossing update")
        self.tog_form = self._form(self.mem, "i_tog", "i_tog_ch", "toggle")
        self.late_reject = getattr(self.flip, "o_late_reject", None)
        self.idle = getattr(self.flip, "o_idle", None)
        self.tail_skip = getattr(self.sched, "o_tail_skip", None)
        self.nz = self.syn.o_nz
        self.nz_slots = width(self.nz) // (nch * BLK_ROWS)
        if self.nz_slots * nch * BLK_ROWS != width(self.nz) or self.nz_slots < WIN:
            raise InvariantError(f"asb_syn o_nz has {width(self.nz)} bits, not a whole number of "
                                 f"channels and slots of 510 codewords")

    def _form(self, unit, prefix, chan_port, what):
        valid = getattr(unit, f"{prefix}_valid")
        n = width(valid)
        form = None
        if hasattr(unit, chan_port) and n == BANKS:
            form = "bank"
        elif not hasattr(unit, chan_port) and n == self.nch * BANKS:
            form = "channel"
        if form is not None:
            sizes = {"_slot": 3, "_hi": 4, "_val" if prefix == "i_upd" else "_mask":
                     30 if prefix == "i_upd" else ROW_BITS}
            for suffix, bits in sizes.items():
                got = width(getattr(unit, prefix + suffix))
                if got != n * bits:
                    raise InvariantError(f"{what} port of {unit._name}: {prefix}{suffix} has "
                                         f"{got} bits, {n * bits} expected")
            return form
        raise InvariantError(f"{what} port of {unit._name}: {prefix}_valid has {n} bits and "
                             f"{chan_port} is {'present' if hasattr(unit, chan_port) else 'absent'}, "
                             f"which is neither one port per bank with a channel field nor one "
                             f"port per channel and bank")

    def describe(self):
        return (f"update ports per {self.upd_form}, toggle ports per {self.tog_form}, "
                f"late rejection {'read' if self.late_reject is not None else 'absent'}, "
                f"flip-path idle {'read' if self.idle is not None else 'absent'}, "
                f"tail skip {'read' if self.tail_skip is not None else 'absent'}")


# -----------------------------------------------------------------------------
# Event buffers of the bound taps
# -----------------------------------------------------------------------------
STAMP_BITS     = 32
STAMP_MASK     = (1 << STAMP_BITS) - 1
LANE_BITS      = 8
WAKE_LIMIT     = 240            # cycles between wakes, inside the 256 cycles of nonzero flags
FIRST_TICKS    = 216            # restart to the first block event, at least, with a margin
LANE_HEADROOM  = 4              # lane buffer kept this many times the busiest rate seen
RATE_SPAN      = 32             # cycles a rate is taken over, at least


class Ring:
    """One buffer of the taps, written at free-running positions.

    Each record holds the cycle stamp in its low bits and the fields above it,
    listed here low field first.
    """

    def __init__(self, taps, name, fields):
        self.name = name
        self.buf = getattr(taps, f"{name}_buf")
        self.wr = getattr(taps, f"{name}_wr_r")
        self.raw = [self.buf[i]._handle for i in self.buf.range]
        self.depth = len(self.raw)
        self.fields = fields
        self.width = STAMP_BITS + sum(w for _, w in fields)
        got = len(self.raw[0].get_signal_val_binstr())
        if got != self.width:
            raise InvariantError(f"taps buffer {name} holds {got} bits per record, the checkers "
                                 f"expect {self.width}")
        self.rd = 0
        self.read_at = 0
        self.rate = 0.0
        self.most = 0

    def start(self, cycle):
        self.rd = val(self.wr)
        self.read_at = cycle

    def read(self, cycle):
        """Records written since the last read, each as (stamp, fields).

        The busiest rate of records a cycle seen between two reads sets how
        long the checkers may sleep. Reads close together take the rate over
        RATE_SPAN cycles, so that the burst of one cycle does not shorten
        every later sleep.
        """
        wr = val(self.wr)
        count = (wr - self.rd) & STAMP_MASK
        if count > self.depth:
            raise InvariantError(f"taps buffer {self.name} overran: {count} records written "
                                 f"in the {cycle - self.read_at} cycles since the last read, "
                                 f"{self.depth} kept")
        if count:
            self.rate = max(self.rate, count / max(cycle - self.read_at, RATE_SPAN))
        self.read_at = cycle
        self.most = max(self.most, count)
        out = []
        for i in range(self.rd, self.rd + count):
            word = int(self.raw[i % self.depth].get_signal_val_binstr(), 2)
            stamp = word & STAMP_MASK
            word >>= STAMP_BITS
            rec = {}
            for name, bits in self.fields:
                rec[name] = word & ((1 << bits) - 1)
                word >>= bits
            out.append((stamp, rec))
        self.rd = wr & STAMP_MASK
        return out


class Taps:
    """Records of the unit ports kept by the bound taps, cycle by cycle.

    A record stamped s holds the port values of the cycle whose read-only
    phase saw the cycle counter at s. Ports that carry nothing in a cycle
    leave no record, and the control word is recorded only where it changes
    or carries a pulse, so the levels are carried from the cycle before.
    """

    def __init__(self, dut, taps, ports, nch):
        self.taps = taps
        self.nch = nch
        self.cycle_r = taps.cycle_r
        self.nz_raw = [taps.nz_buf[i]._handle for i in taps.nz_buf.range]
        syn, pool, mem = ports.syn, ports.pool, ports.mem
        iss_w = width(pool.o_iss)
        self.rings = {
            "ctl": Ring(taps, "ctl", [
                ("sync", 1), ("rst_n", 1), ("wipe", nch), ("epoch", width(syn.o_epoch)),
                ("tick", width(syn.sy_tick)), ("arr_tick", 1), ("arr_ch", width(syn.o_arr_ch)),
                ("evt", nch), ("arr_blk", width(syn.o_arr_blk)),
                ("late_reject", width(ports.late_reject)), ("idle", width(ports.idle)),
                ("abandon", 32 * nch)]),
            "res": Ring(taps, "res", [
                ("iss", iss_w), ("lane_valid", BANKS), ("accept", BANKS), ("fail", BANKS),
                ("reject", BANKS), ("lane_hi", width(pool.o_lane_hi)),
                ("nerr", width(pool.o_nerr)), ("pos", width(pool.o_pos))]),
            "dec": Ring(taps, "dec", [
                ("iss", iss_w), ("lane_valid", BANKS), ("lane_hi", width(pool.i_lane_hi))]),
            "clr": Ring(taps, "clr", [
                ("valid", BANKS), ("ch", width(syn.i_clr_ch)), ("slot", width(syn.i_clr_slot)),
                ("hi", width(syn.i_clr_hi))]),
            "upd": Ring(taps, "upd", [("lane", LANE_BITS), ("slot", 3), ("hi", 4), ("val", 30)]),
            "tog": Ring(taps, "tog", [("lane", LANE_BITS), ("slot", 3), ("hi", 4),
                                      ("mask", ROW_BITS)]),
            "rd": Ring(taps, "rd", [
                ("ch", width(mem.o_rd_ch)), ("tag", width(mem.o_rd_tag)),
                ("valid", width(mem.o_rd_valid)), ("row", width(mem.o_rd_row)),
                ("tog", width(mem.o_rd_tog))]),
        }
        self.base_stamp = 0
        self.base_cycle = 0

    @staticmethod
    def refusal(ports):
        """Why the taps cannot stand in for the ports of this build, or None."""
        if ports.upd_form != "channel" or ports.tog_form != "channel":
            return "the taps record the lanes of ports per channel and bank"
        if ports.tail_skip is not None:
            return "the taps do not record the tail skips"
        if ports.late_reject is None or ports.idle is None:
            return "the flip path lacks its late rejection or idle port"
        return None

    def start(self, cycle):
        """Align the stamps with the checker's cycle count and drop older records."""
        self.base_stamp = val(self.cycle_r)
        self.base_cycle = cycle
        for ring in self.rings.values():
            ring.start(cycle)

    def now(self):
        """The checker's number of the cycle the simulator is in."""
        return self.base_cycle + ((val(self.cycle_r) - self.base_stamp) & STAMP_MASK)

    def cycle_of(self, stamp):
        return self.base_cycle + ((stamp - self.base_stamp) & STAMP_MASK)

    def nz(self, cycle):
        """Bit string of the nonzero flags of a recorded cycle."""
        stamp = (self.base_stamp + cycle - self.base_cycle) & STAMP_MASK
        return self.nz_raw[stamp % len(self.nz_raw)].get_signal_val_binstr()

    def nz_kept(self, now):
        """The oldest cycle whose flags the taps still hold."""
        return now - len(self.nz_raw)

    def read(self, now):
        """Every record written since the last read, as (cycle, kind, fields)."""
        out = []
        for kind, ring in self.rings.items():
            for stamp, rec in ring.read(now):
                out.append((self.cycle_of(stamp), kind, rec))
        return out

    def drained_by(self):
        """The last cycle to read the buffers in, before the busiest rate seen
        could fill a lane buffer to a quarter of its depth."""
        last = None
        for name in ("upd", "tog"):
            ring = self.rings[name]
            if ring.rate > 0:
                span = int(ring.depth / (LANE_HEADROOM * ring.rate))
                last = ring.read_at + span if last is None else min(last, ring.read_at + span)
        return last


class Replay:
    """Port values of one recorded cycle, read by the checks in place of the
    handles. Pulses are zero unless a record sets them."""

    def __init__(self, ports):
        self.syn = type("Syn", (), {})()
        self.pool = type("Pool", (), {})()
        self.mem = type("Mem", (), {})()
        self.upd_form = ports.upd_form
        self.tog_form = ports.tog_form
        self.nz_slots = ports.nz_slots
        self.tail_skip = None
        self.nch = ports.nch
        self.upd = []
        self.tog = []
        self.abandon = None

    @property
    def csr(self):
        raise InvariantError("the counter registers were read in a cycle replayed from the taps")

    def load(self, levels, recs):
        syn, pool, mem = self.syn, self.pool, self.mem
        self.rst_n, syn.o_epoch, self.idle = levels
        syn.wipe = syn.o_arr_tick = syn.o_evt = syn.i_clr_valid = 0
        self.late_reject = 0
        pool.o_valid = pool.i_valid = 0
        mem.o_rd_tick = 0
        self.upd = []
        self.tog = []
        self.abandon = None
        for kind, rec in recs:
            if kind == "ctl":
                self.rst_n, syn.o_epoch, self.idle = rec["rst_n"], rec["epoch"], rec["idle"]
                syn.wipe, syn.sy_tick = rec["wipe"], rec["tick"]
                syn.o_arr_tick, syn.o_arr_ch = rec["arr_tick"], rec["arr_ch"]
                syn.o_evt, syn.o_arr_blk = rec["evt"], rec["arr_blk"]
                self.late_reject = rec["late_reject"]
                self.abandon = rec["abandon"]
            elif kind == "res":
                pool.o_valid = 1
                pool.o_iss, pool.o_lane_valid = rec["iss"], rec["lane_valid"]
                pool.o_accept, pool.o_fail, pool.o_reject = rec["accept"], rec["fail"], rec["reject"]
                pool.o_lane_hi, pool.o_nerr, pool.o_pos = rec["lane_hi"], rec["nerr"], rec["pos"]
            elif kind == "dec":
                pool.i_valid = 1
                pool.i_iss, pool.i_lane_valid, pool.i_lane_hi = \
                    rec["iss"], rec["lane_valid"], rec["lane_hi"]
            elif kind == "clr":
                syn.i_clr_valid, syn.i_clr_ch = rec["valid"], rec["ch"]
                syn.i_clr_slot, syn.i_clr_hi = rec["slot"], rec["hi"]
            elif kind == "upd":
                self.upd.append(rec)
            elif kind == "tog":
                self.tog.append(rec)
            else:
                mem.o_rd_tick = 1
                mem.o_rd_ch, mem.o_rd_tag, mem.o_rd_valid = rec["ch"], rec["tag"], rec["valid"]
                mem.o_rd_row, mem.o_rd_tog = rec["row"], rec["tog"]
        return self.rst_n, syn.o_epoch, self.idle


# -----------------------------------------------------------------------------
# Checker
# -----------------------------------------------------------------------------
class Invariants:
    def __init__(self, dut, raise_on_error=True, max_errors=20, landing=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.invariants")
        self.raise_on_error = raise_on_error
        self.max_errors = max_errors
        self.nch = int(dut.u_syn.NUM_CH.value.to_unsigned())
        self.ports = Ports(dut, self.nch)
        # The landing rule is the admission check's guarantee, so a build
        # without the late-rejection port only has its misses counted.
        if landing is None and os.environ.get("ASB_INV_LANDING") in ("0", "1"):
            landing = os.environ["ASB_INV_LANDING"] == "1"
        self.landing = (self.ports.late_reject is not None) if landing is None else landing
        self.chs = [Channel(c) for c in range(self.nch)]
        self.errors = []
        self.cycle = 0
        self.stats = defaultdict(int)
        self.snap_due = {}
        self.verdict_due = {}
        self.abandon_due = {}
        self.nz_hist = {}
        self.nz_checked = False
        self.tog_halves = {}
        self._task = None
        # ASB_PROFILE times each step of the cycle
        self.timing = defaultdict(float) if os.environ.get("ASB_PROFILE") else None
        self.taps = self._find_taps()
        self.replay = None
        self.live = True
        self.now = 0
        self.done = 0
        self.levels = None
        self.pending = defaultdict(list)
        self.log.info("invariants: %s, landing rule %s, %s", self.ports.describe(),
                      "enforced" if self.landing else "counted only",
                      "ports read from the taps at block events" if self.buffered
                      else "ports read every cycle")

    def _find_taps(self):
        """The bound event buffers, or None in a build without them.

        ASB_INV_EVERY_CYCLE=1 reads the ports on every cycle even where the
        taps are bound, which gives the same checks at the old cost.
        """
        self.buffered = False
        try:
            handle = self.dut.u_inv_taps
        except AttributeError:
            return None
        taps = Taps(self.dut, handle, self.ports, self.nch)
        refusal = Taps.refusal(self.ports)
        if refusal is not None:
            self.log.warning("invariants: ports read every cycle, because %s", refusal)
        elif os.environ.get("ASB_INV_EVERY_CYCLE") != "1":
            self.buffered = True
        return taps

    # -------------------------------------------------------------------------
    # State read from outside, brought up to date with the taps first
    # -------------------------------------------------------------------------
    _lagging = False
    replay = None
    live = True

    @property
    def chs(self):
        if self._lagging:
            self.catch_up()
        return self._chs

    @chs.setter
    def chs(self, value):
        self._chs = value

    @property
    def stats(self):
        if self._lagging:
            self.catch_up()
        return self._stats

    @stats.setter
    def stats(self, value):
        self._stats = value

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
        stats = self.stats
        return ", ".join(f"{k} {stats[k]}" for k in sorted(stats))

    def finish(self):
        """Stop and fail on any error, or on a run in which nothing was checked."""
        self.stop()
        if self._lagging:
            self._last_cycle()
        self.log.info("invariants: %s", self.summary())
        if self.errors:
            raise InvariantError(f"{len(self.errors)} invariant errors, first: {self.errors[0]}")
        if self.stats["groups checked"] == 0:
            raise InvariantError("invariants: no group was checked")

    def program_landings(self, c):
        """(arriving block, event cycle, cycles from that event to the last
        clear, update or toggle of the program's own issues) of every program
        of channel c whose block time has ended and whose operations have all
        landed."""
        st = self.chs[c]
        busy = {r.arr for r in st.records}
        busy |= {a for src in st.upd_src.values() for a in src}
        busy |= {e[1] for src in st.tog_src.values() for e in src}
        out = []
        for a, start in sorted(st.evt_cycle.items()):
            if a + 1 not in st.evt_cycle or a in busy:
                continue
            land = st.land.get(a)
            out.append((a, start, 0 if land is None else land - start))
        return out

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
        await edge
        await ro
        self.cycle += 1
        self.edges = self.cycle
        if self.taps is not None:
            self.taps.start(self.cycle)
        self._live_cycle(self.cycle)
        if self.buffered:
            self._lagging = True
            while True:
                wake = self._next_wake()
                while self.edges < wake:
                    await edge
                    self.edges += 1
                await ro
                self._sync()
        while True:
            await edge
            await ro
            self._live_cycle(self.cycle + 1)

    def _step(self, rst_n):
        if not rst_n:
            self.chs = [Channel(c) for c in range(self.nch)]
            self.snap_due.clear()
            self.verdict_due.clear()
            self.abandon_due.clear()
            return
        if self.timing is not None:
            self._timed_cycle()
            return
        self._cycle()

    def _live_cycle(self, cycle):
        """A cycle checked from the ports themselves."""
        self.cycle = self.now = cycle
        rst_n = val(self.dut.i_rst_n)
        if self.taps is not None:
            if self.taps.now() != cycle:
                raise InvariantError(f"the taps count cycle {self.taps.now()} where the "
                                     f"checkers count {cycle}")
            self.nz_hist = {}
        if self.buffered:
            self.levels = (rst_n, val(self.ports.syn.o_epoch), val(self.ports.idle))
        self._step(rst_n)
        self.done = cycle

    # -------------------------------------------------------------------------
    # Cycles replayed from the taps
    # -------------------------------------------------------------------------
    def _next_wake(self):
        """The clock edge of the next wake.

        Ticks come one a cycle at most, over all channels, and a block event
        takes 218 ticks from the one before or 219 from a restart. The
        earliest cycle after the next event therefore follows from the ticks
        counted so far. A channel without a chain needs a restart first. An
        event checked from the ports has its memory check due in the next
        cycle. The wake also comes before the nonzero flags of the oldest cycle to
        replay are overwritten, and before the busiest lane rate seen could
        fill a quarter of a lane buffer.
        """
        ticks = FIRST_TICKS
        for st in self._chs:
            if st.chain and st.evt_tick is not None:
                ticks = min(ticks, BLOCK_TICKS[0] - (st.ticks - st.evt_tick))
            elif st.chain:
                ticks = min(ticks, FIRST_TICKS - st.ticks)
        wake = min(self.done + max(ticks, 1) + 1, self.done + WAKE_LIMIT)
        for when in self.snap_due.values():
            wake = min(wake, when)
        drained = self.taps.drained_by()
        if drained is not None:
            wake = min(wake, drained)
        return max(wake, self.edges + 1)

    def _sync(self):
        """Wake of the checkers: every recorded cycle, then this one from the
        ports where it follows a block event."""
        start = time.thread_time()
        now = self.taps.now()
        if self.timing is not None:
            self.timing["_wake"] += time.thread_time() - start
        if now != self.edges:
            raise InvariantError(f"the taps count cycle {now} where the checkers count "
                                 f"{self.edges} clock edges")
        self._lagging = False
        try:
            self._stats["taps wakes"] += 1
            self._replay(now - 1, stop_at_due=False)
            if self._memories_due(now):
                self._live_cycle(now)
            self._stats["most records of a lane buffer between wakes"] = max(
                self.taps.rings[name].most for name in ("upd", "tog"))
        finally:
            self._lagging = True

    def _last_cycle(self):
        """Every recorded cycle, and the cycle the simulator is in from the
        ports, as the checkers that read the ports every cycle had done by the
        end of a test."""
        self._lagging = False
        now = self.taps.now()
        self._replay(now - 1, stop_at_due=False)
        if self.done == now - 1:
            self.edges = now
            self._live_cycle(now)

    def catch_up(self):
        """Replay the recorded cycles up to the next wake of the taps."""
        self._lagging = False
        try:
            self._replay(self.taps.now() - 1, stop_at_due=True)
        finally:
            self._lagging = True

    def _memories_due(self, cycle):
        return any(when <= cycle for when in self.snap_due.values())

    def _replay(self, last, stop_at_due):
        """Recorded cycles up to last, checked as the ports gave them.

        A recorded cycle that follows a block event, by the taps' mark or by a
        memory check due, is a wake missed and an error, because the memories
        can no longer be read as they were.
        """
        if self.done >= last and not self.pending:
            return
        start = time.thread_time()
        for cycle, kind, rec in self.taps.read(self.taps.now()):
            if cycle > self.done:
                self.pending[cycle].append((kind, rec))
        if self.timing is not None:
            self.timing["_taps_read"] += time.thread_time() - start
        self.now = last + 1
        view = Replay(self.ports)
        ports = self.ports
        self.ports = view
        self.live = False
        try:
            for cycle in range(self.done + 1, last + 1):
                recs = self.pending.pop(cycle, ())
                marked = any(kind == "ctl" and rec["sync"] for kind, rec in recs)
                if marked or self._memories_due(cycle):
                    if stop_at_due:
                        self.pending[cycle] = recs
                        break
                    raise InvariantError(f"cycle {cycle} follows a block event, and the "
                                         f"checkers did not wake in it")
                self.cycle = cycle
                self.replay = view
                self.levels = view.load(self.levels, recs)
                self.nz_hist = {}
                self._step(view.rst_n)
                self.done = cycle
        finally:
            self.ports = ports
            self.replay = None
            self.live = True

    def _cycle(self):
        self._restarts()
        self._nz()
        self._snapshots()
        self._ticks()
        self._results()
        self._late_rejects()
        self._clears()
        self._updates()
        self._toggles()
        self._readout()
        self._verdicts()
        self._issues()
        self._tail_skips()
        self._events()
        self._abandons()
        self._held()
        self._idle()

    def _timed_cycle(self):
        for step in (self._restarts, self._nz, self._snapshots, self._ticks, self._results,
                     self._late_rejects, self._clears, self._updates, self._toggles,
                     self._readout, self._verdicts, self._issues, self._tail_skips,
                     self._events, self._abandons, self._held, self._idle):
            start = time.thread_time()
            step()
            self.timing[step.__name__] += time.thread_time() - start

    # -------------------------------------------------------------------------
    # Restarts and epochs
    # -------------------------------------------------------------------------
    def _restarts(self):
        syn = self.ports.syn
        wipe = val(syn.wipe)
        epochs = val(syn.o_epoch)
        for c, st in enumerate(self.chs):
            epoch = field(epochs, 4 * c, 4)
            if (wipe >> c) & 1:
                if st.chain:
                    self.stats["operations discarded at an epoch change"] += st.discard()
                # the epoch output follows the restart tick by one cycle
                st.restart(field(val(syn.sy_tick), SYN_TICK_EPOCH, 4), self.cycle)
                self.snap_due.pop(c, None)
                self.verdict_due.pop(c, None)
                self.abandon_due.pop(c, None)
                self.stats["restarts"] += 1
            elif st.epoch is not None and st.epoch_seen and epoch != st.epoch:
                if st.chain:
                    self.stats["operations discarded at an epoch change"] += st.discard()
                    st.drain = True
                st.chain = False
                st.epoch = epoch
                st.changed = self.cycle
                st.last_issue = -1000
                st.busy_prev = False
                st.prog = st.prog_old = None
                self.snap_due.pop(c, None)
                self.verdict_due.pop(c, None)
                self.abandon_due.pop(c, None)
                self.stats["epoch changes"] += 1
            elif st.epoch is not None:
                st.epoch_seen = epoch == st.epoch

    def in_lag(self, st):
        return st.changed is not None and self.cycle <= st.changed + EPOCH_LAG

    def _ticks(self):
        syn = self.ports.syn
        if val(syn.o_arr_tick):
            self.chs[val(syn.o_arr_ch) % self.nch].ticks += 1

    def _nz(self):
        if self.taps is not None:
            return
        self.nz_hist[self.cycle] = bits(self.ports.nz)
        self.nz_hist.pop(self.cycle - NZ_HISTORY, None)

    def nz_word(self, cycle):
        """The nonzero flags of a recent cycle, from the taps where the build
        has them, or from the history kept cycle by cycle."""
        nz = self.nz_hist.get(cycle)
        if nz is None and self.taps is not None:
            if cycle == self.now and self.live:
                nz = self.nz_hist[cycle] = bits(self.ports.nz)
            elif self.taps.nz_kept(self.now) < cycle < self.now and cycle <= self.cycle:
                nz = self.nz_hist[cycle] = self.taps.nz(cycle)
        if nz is None:
            raise InvariantError(f"no nonzero flags kept for cycle {cycle}")
        if not isinstance(nz, int):
            nz = self.nz_hist[cycle] = val_of(nz)
        return nz

    def nz_group(self, c, group, cycle):
        nz = self.nz_word(cycle)
        base = (c * self.ports.nz_slots + group % WIN) * BLK_ROWS
        return (nz >> base) & ROW_MASK

    # -------------------------------------------------------------------------
    # Pool results: the operations each accepted decode must cause
    # -------------------------------------------------------------------------
    def _results(self):
        pool = self.ports.pool
        if not val(pool.o_valid):
            return
        iss = val(pool.o_iss)
        c = field(iss, 15, 2) % self.nch
        slot = field(iss, 12, 3)
        epoch = field(iss, 5, 4)
        arr_iss = field(iss, 0, 3)
        st = self.chs[c]
        if not st.chain or epoch != st.epoch:
            self.stats["results of an old epoch"] += 1
            return
        act = val(pool.o_lane_valid) & val(pool.o_accept) & ~val(pool.o_fail) & ~val(pool.o_reject)
        if not act:
            return
        his = val(pool.o_lane_hi)
        nerr = val(pool.o_nerr)
        pos = val(pool.o_pos)
        arr_at_issue = st.arr - slot_sub(st.arr % WIN, arr_iss)
        group = arr_at_issue - slot_sub(arr_iss, slot)
        lanes = {}
        for lane in range(BANKS):
            if (act >> lane) & 1:
                cw = lane + BANKS * field(his, 4 * lane, 4)
                lanes[cw] = [field(pos, 10 * (3 * lane + k), 10)
                             for k in range(field(nerr, 2 * lane, 2))]
        rec = Record(group, self.cycle, lanes, arr_at_issue)
        st.records.append(rec)
        st.history = [r for r in st.history if r.done is None or r.done > self.cycle - 64]
        st.history.append(rec)
        for cw in lanes:
            st.pending_clear[(group, cw)] = rec

    def _late_rejects(self):
        handle = self.ports.late_reject
        if handle is not None:
            word = val(handle)
            for c, st in enumerate(self.chs):
                n = field(word, 6 * c, 6)
                if not n or not st.chain:
                    continue
                rec = next((r for r in st.records if len(r.codewords) == n), None)
                if rec is None:
                    self.error(f"ch{c}: late rejection of {n} codewords matches no pool result "
                               f"waiting for its clears")
                    continue
                self._drop_record(st, rec)
                rec.outcome, rec.done = "rejected", self.cycle
                self.stats["records rejected late"] += 1
        for st in self.chs:
            for rec in [r for r in st.records if self.cycle - r.cycle > CLEAR_LIMIT]:
                self._drop_record(st, rec)
                rec.outcome, rec.done = "lost", self.cycle
                self.error(f"ch{st.ch}: accepted decode of G({rec.group}) at cycle {rec.cycle} "
                           f"neither cleared nor rejected within {CLEAR_LIMIT} cycles")

    def _drop_record(self, st, rec):
        st.records.remove(rec)
        for cw in rec.codewords:
            st.pending_clear.pop((rec.group, cw), None)

    def _landed(self, st, arr):
        if arr is not None:
            st.land[arr] = self.cycle

    def _accept(self, st, rec):
        st.records.remove(rec)
        rec.outcome, rec.done = "accepted", self.cycle
        self._landed(st, rec.arr)
        for key, value in rec.upd.items():
            st.exp_upd[key].append(value)
            st.upd_src[key].append(rec.arr)
        for (blk, row), mask in rec.tog.items():
            if (blk, row) <= st.read_pos:
                self.error(f"ch{st.ch}: flip into block {blk} row {row} applied after its readout")
            st.exp_tog[(blk, row)].append(mask)
            st.tog_src[(blk, row)].append([mask, rec.arr])
        self.stats["flips"] += sum(bin(m).count("1") for m in rec.tog.values())

    # -------------------------------------------------------------------------
    # Store ports: own clears and crossing updates
    # -------------------------------------------------------------------------
    def _clears(self):
        syn = self.ports.syn
        valid = val(syn.i_clr_valid)
        if not valid:
            return
        c = val(syn.i_clr_ch) % self.nch
        st = self.chs[c]
        if not st.chain:
            if not self.in_lag(st):
                self.error(f"ch{c}: own clear at the store with no live chain of its epoch")
            return
        group = st.group_of_slot(val(syn.i_clr_slot))
        his = val(syn.i_clr_hi)
        accepted = set()
        for b in range(BANKS):
            if (valid >> b) & 1:
                cw = b + BANKS * field(his, 4 * b, 4)
                rec = st.pending_clear.pop((group, cw), None)
                if rec is None:
                    self.error(f"ch{c}: own clear of G({group}) codeword {cw} without an "
                               f"outstanding accepted decode")
                    continue
                accepted.add(rec)
                self.stats["clears"] += 1
        for rec in accepted:
            left = [cw for cw in rec.codewords if (rec.group, cw) in st.pending_clear]
            if left:
                self.error(f"ch{c}: G({rec.group}) record cleared without codewords {left[:4]}")
            self._accept(st, rec)

    def _updates(self):
        if self.replay is not None:
            for rec in self.replay.upd:
                k = rec["lane"]
                self._update(k // BANKS % self.nch, k % BANKS, rec["slot"], rec["hi"], rec["val"])
            return
        syn = self.ports.syn
        valid = val(syn.i_upd_valid)
        if not valid:
            return
        slots = val(syn.i_upd_slot)
        his = val(syn.i_upd_hi)
        vals = bits(syn.i_upd_val)
        chs = val(syn.i_upd_ch) if self.ports.upd_form == "bank" else None
        k = 0
        while valid:
            if valid & 1:
                b = k % BANKS
                c = field(chs, 2 * b, 2) if chs is not None else k // BANKS
                self._update(c % self.nch, b, field(slots, 3 * k, 3), field(his, 4 * k, 4),
                             field_of(vals, 30 * k, 30))
            valid >>= 1
            k += 1

    def _update(self, c, b, slot, hi, value):
        st = self.chs[c]
        cw = b + BANKS * hi
        if st.chain:
            group = st.group_of_slot(slot)
            pend = st.exp_upd.get((group, cw))
            if pend and value in pend:
                k = pend.index(value)
                pend.pop(k)
                src = st.upd_src.get((group, cw))
                if src and k < len(src):
                    self._landed(st, src.pop(k))
                if not pend:
                    del st.exp_upd[(group, cw)]
                    st.upd_src.pop((group, cw), None)
                st.upd_cycle[group] = self.cycle
                self.stats["updates"] += 1
                return
        if self.in_lag(st):
            self.stats["operations landing at an epoch change"] += 1
            return
        for other in self.chs:
            if other is st or not other.chain:
                continue
            g = other.group_of_slot(slot)
            if value in other.exp_upd.get((g, cw), []):
                self.error(f"crossing update of ch{other.ch} into G({g}) codeword {cw} applied "
                           f"on the port of ch{c}")
                return
        where = f"G({st.group_of_slot(slot)})" if st.chain else f"slot {slot}"
        self.error(f"ch{c}: crossing update {value:#010x} into {where} codeword {cw} matches no "
                   f"outstanding flip{'' if st.chain else ' (no live chain of its epoch)'}")

    # -------------------------------------------------------------------------
    # Toggle memory ports
    # -------------------------------------------------------------------------
    def _toggles(self):
        if self.replay is not None:
            for rec in self.replay.tog:
                k = rec["lane"]
                self._toggle(k // BANKS % self.nch, rec["slot"], k % BANKS + BANKS * rec["hi"],
                             rec["mask"])
            return
        mem = self.ports.mem
        acc = val(mem.i_tog_valid) & val(mem.o_tog_ready)
        if not acc:
            return
        slots = val(mem.i_tog_slot)
        his = val(mem.i_tog_hi)
        masks = bits(mem.i_tog_mask)
        chs = val(mem.i_tog_ch) if self.ports.tog_form == "bank" else None
        k = 0
        while acc:
            if acc & 1:
                b = k % BANKS
                c = field(chs, 2 * b, 2) if chs is not None else k // BANKS
                self._toggle(c % self.nch, field(slots, 3 * k, 3), b + BANKS * field(his, 4 * k, 4),
                             field_of(masks, ROW_BITS * k, ROW_BITS))
            acc >>= 1
            k += 1

    def _toggle(self, c, slot, row, mask):
        st = self.chs[c]
        if not st.chain:
            if self.in_lag(st):
                if st.drain:
                    blk = st.group_of_slot(slot)
                    st.tog[(blk, row)] = st.tog.get((blk, row), 0) ^ mask
                self.stats["operations landing at an epoch change"] += 1
                return
            self.error(f"ch{c}: toggle of slot {slot} row {row} with no live chain of its epoch")
            return
        if slot == st.arr % WIN:
            self.error(f"ch{c}: toggle into the arriving slot {slot}, row {row}")
            return
        blk = st.group_of_slot(slot)
        if not self._consume_toggle(st, blk, row, mask):
            if self.in_lag(st):
                self.stats["operations landing at an epoch change"] += 1
                return
            for other in self.chs:
                if other is st or not other.chain:
                    continue
                ob = other.group_of_slot(slot)
                if any(m & mask for m in other.exp_tog.get((ob, row), [])):
                    self.error(f"toggle of ch{other.ch} block {ob} row {row} applied on the port "
                               f"of ch{c}")
                    return
            bits = [i for i in range(ROW_BITS) if (mask >> i) & 1][:6]
            self.error(f"ch{c}: toggle of block {blk} row {row} bits {bits} taken with no "
                       f"outstanding flip of those bits")
            return
        st.tog[(blk, row)] = st.tog.get((blk, row), 0) ^ mask
        st.tog_cycle[(blk, row)] = self.cycle
        self.stats["toggle writes"] += 1

    def _consume_toggle(self, st, blk, row, mask):
        pend = st.exp_tog.get((blk, row))
        if not pend:
            return False
        if not self._take_toggle(pend, mask):
            return False
        # landing time of each issuing program, bits taken in the same order
        src = st.tog_src.get((blk, row), [])
        exact = next((e for e in src if e[0] == mask), None)
        for entry in [exact] if exact is not None else list(src):
            take = entry[0] & mask
            entry[0] &= ~take
            mask &= ~take
            if take and not entry[0]:
                self._landed(st, entry[1])
        src[:] = [e for e in src if e[0]]
        if not pend:
            del st.exp_tog[(blk, row)]
            st.tog_src.pop((blk, row), None)
        return True

    @staticmethod
    def _take_toggle(pend, mask):
        if mask in pend:
            pend.remove(mask)
        else:
            left = mask
            for k, m in enumerate(pend):
                take = m & left
                if take:
                    pend[k] = m & ~take
                    left &= ~take
            if left:
                return False
            pend[:] = [m for m in pend if m]
        return True

    # -------------------------------------------------------------------------
    # Readout: toggles read equal the flips applied, all landed in time
    # -------------------------------------------------------------------------
    def _readout(self):
        mem = self.ports.mem
        if not val(mem.o_rd_tick):
            return
        valid = val(mem.o_rd_valid)
        if not valid:
            return
        c = val(mem.o_rd_ch) % self.nch
        st = self.chs[c]
        if not (st.chain or st.drain):
            return
        tag_blk = field(val(mem.o_rd_tag), 6, 3)
        if tag_blk == st.arr % WIN:
            blk = st.arr - WIN
        elif st.chain and tag_blk == (st.arr - 1) % WIN:
            blk = st.arr - 1 - WIN
        else:
            self.error(f"ch{c}: readout of slot {tag_blk} with arriving block {st.arr}")
            return
        rows = val(mem.o_rd_row)
        togs = val(mem.o_rd_tog)
        for k in range(3):
            if not (valid >> k) & 1:
                continue
            row = field(rows, 9 * k, 9)
            got = field(togs, ROW_BITS * k, ROW_BITS)
            want = st.tog.pop((blk, row), 0)
            st.tog_cycle.pop((blk, row), None)
            pend = st.exp_tog.pop((blk, row), [])
            st.tog_src.pop((blk, row), None)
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
            self.stats["rows read" if st.chain else "rows read after an epoch change"] += 1
            self.stats["toggles read"] += bin(got).count("1")

    # -------------------------------------------------------------------------
    # Pool input: the program rebuilt from the issues and the nonzero flags
    # -------------------------------------------------------------------------
    def _issues(self):
        pool = self.ports.pool
        if not val(pool.i_valid):
            return
        iss = val(pool.i_iss)
        c = field(iss, 15, 2) % self.nch
        slot = field(iss, 12, 3)
        epoch = field(iss, 5, 4)
        arr_iss = field(iss, 0, 3)
        st = self.chs[c]
        if not st.chain or epoch != st.epoch:
            if self.cycle <= (st.changed or -1000) + POOL_IN_LAG + 1:
                self.stats["issues at an epoch change"] += 1
                return
            self.error(f"ch{c}: issue of epoch {epoch} at the pool input with no live chain of "
                       f"that epoch")
            return
        st.last_issue = self.cycle
        old = st.prog_old is not None and self.cycle <= st.old_until
        prog = st.prog_old if old else st.prog
        lanes = val(pool.i_lane_valid)
        his = val(pool.i_lane_hi)
        issued = {l: field(his, 4 * l, 4) for l in range(BANKS) if (lanes >> l) & 1}
        arr_at_issue = st.arr - slot_sub(st.arr % WIN, arr_iss)
        group = arr_at_issue - slot_sub(arr_iss, slot)
        if arr_at_issue != prog.arr:
            self.error(f"ch{c}: issue names arriving block {arr_at_issue}, the program runs for "
                       f"arriving block {prog.arr}")
            return
        role = group - (prog.arr - 6)
        self.stats["issue cycles"] += 1
        dec = prog.decode
        if dec is not None and not dec.complete() and dec.group == group:
            want = dec.expected()
            if issued != want:
                self.error(f"ch{c}: issue cycle of G({group}) takes {self._lanes(issued)}, the "
                           f"lowest remaining codewords are {self._lanes(want)}")
            dec.take(issued)
            return
        if dec is not None and not dec.complete():
            self.error(f"ch{c}: decode of G({dec.group}) left {dec.remaining()} codewords of its "
                       f"start flags unissued when G({group}) started")
        if not 1 <= role <= 5 or not prog.decodable(role):
            self.error(f"ch{c}: decode of G({group}), which is no decodable window group of "
                       f"arriving block {prog.arr}")
            return
        then = self.cycle - POOL_IN_LAG
        while prog.ptr < len(VISITS) and VISITS[prog.ptr] != role:
            passed = VISITS[prog.ptr]
            if not self._passable(st, prog, passed, then):
                count = bin(self.nz_group(c, prog.group(passed), then)).count("1")
                self.error(f"ch{c}: visit {prog.ptr} (G{passed}, G({prog.group(passed)})) passed "
                           f"over with {count} nonzero codewords")
            prog.ptr += 1
        if prog.ptr == len(VISITS):
            self.error(f"ch{c}: decode of G({group}) after the last visit of the program")
            return
        prog.ptr += 1
        flags = self.nz_group(c, group, then)
        dec = Decode(group, role, [cw for cw in range(BLK_ROWS) if (flags >> cw) & 1])
        prog.decode = dec
        want = dec.expected()
        if issued != want:
            self.error(f"ch{c}: first issue cycle of G({group}) takes {self._lanes(issued)}, the "
                       f"start flags give {self._lanes(want)}")
        dec.take(issued)
        self.stats["group decodes"] += 1

    @staticmethod
    def _lanes(lanes):
        cws = sorted(l + BANKS * h for l, h in lanes.items())
        return f"{len(cws)} codewords {cws[:5]}"

    def _passable(self, st, prog, role, cycle):
        if not prog.decodable(role):
            return True
        if role == 1 and prog.tail_skips:
            prog.tail_skips -= 1
            return True
        return self.nz_group(st.ch, prog.group(role), cycle) == 0

    def _tail_skips(self):
        handle = self.ports.tail_skip
        if handle is None:
            return
        word = val(handle)
        for c, st in enumerate(self.chs):
            if (word >> c) & 1 and st.chain and st.prog is not None:
                st.prog.tail_skips += 1
                self.stats["tail skips"] += 1

    def _quiet(self, st, group, evt):
        if st.records or st.last_issue > evt - QUIET:
            return False
        return not any(k[0] in (group, group - 1) for k in st.exp_upd)

    def _verdicts(self):
        for c, due in list(self.verdict_due.items()):
            if self.cycle < due:
                continue
            del self.verdict_due[c]
            st = self.chs[c]
            prog = st.prog_old
            st.prog_old = None
            if prog is None:
                continue
            evt = due - 2
            dec = prog.decode
            verdict = "finished"
            prog.clean = []
            prog.evt = evt
            if dec is not None and not dec.complete():
                verdict = "unfinished"
            else:
                for role in VISITS[prog.ptr:]:
                    if not prog.decodable(role):
                        continue
                    if role == 1 and prog.tail_skips:
                        prog.tail_skips -= 1
                        continue
                    if self.nz_group(c, prog.group(role), evt - 1):
                        verdict = "unfinished"
                        break
                    prog.clean.append(role)
                    if not self._quiet(st, prog.group(role), evt):
                        verdict = "undecided"
            prog.verdict = verdict
            if c in self.abandon_due:
                self.abandon_due[c] = self.abandon_due[c][:2] + (prog,)

    # -------------------------------------------------------------------------
    # Block events: landing rule and the start of the next program
    # -------------------------------------------------------------------------
    def _events(self):
        syn = self.ports.syn
        evt = val(syn.o_evt)
        if not evt:
            return
        arr_blk = val(syn.o_arr_blk)
        for c, st in enumerate(self.chs):
            if not (evt >> c) & 1:
                continue
            if not st.chain:
                self.error(f"ch{c}: block event with no live chain")
                continue
            st.arr += 1
            if st.arr % WIN != field(arr_blk, 3 * c, 3):
                self.error(f"ch{c}: arriving block index {field(arr_blk, 3 * c, 3)} after event "
                           f"{st.arr}, expected {st.arr % WIN}")
            if st.evt_tick is not None:
                span = st.ticks - st.evt_tick
                if span not in BLOCK_TICKS:
                    self.error(f"ch{c}: {span} ticks between block events")
            st.evt_tick = st.ticks
            st.evt_cycle[st.arr] = self.cycle
            st.evt_upd = defaultdict(int)
            for (group, _), pend in st.exp_upd.items():
                st.evt_upd[group] += len(pend)
            self._landing(st)
            st.prog_old = st.prog
            st.old_until = self.cycle + POOL_IN_LAG - 1
            st.prog = Program(st.arr)
            self.verdict_due[c] = self.cycle + POOL_IN_LAG
            self.abandon_due[c] = (self.cycle + 4, self._abandon_count(c), None)
            self.snap_due[c] = self.cycle + 1
            self.stats["events"] += 1

    def _landing(self, st):
        a = st.arr
        late = []
        for (blk, row), pend in st.exp_tog.items():
            if blk == a - WIN and pend:
                late.append(f"toggle of exiting block {blk} row {row} not taken")
        for g, role in ((a - 7, "FROZEN"), (a - 6, "G1")):
            for (group, cw), pend in st.exp_upd.items():
                if group == g and pend:
                    late.append(f"update into {role} G({g}) codeword {cw} not applied")
            last = st.upd_cycle.get(g)
            if last is not None:
                lead = self.cycle - last
                key = "least lead of a FROZEN or G1 update"
                self.stats[key] = min(self.stats.get(key, lead), lead)
                if lead < FLAG_LEAD:
                    late.append(f"update into {role} G({g}) applied {lead} cycles before o_evt, "
                                f"after the flag was taken")
        for key in [k for k in st.exp_upd if k[0] <= a - 7]:
            del st.exp_upd[key]
            st.upd_src.pop(key, None)
        if late:
            self.stats["landing misses"] += len(late)
            if self.landing:
                self.error(f"ch{st.ch}: block event of arriving block {a}: " + "; ".join(late[:3]))
            else:
                self.log.warning("ch%d: landing rule missed at arriving block %d: %s", st.ch, a,
                                 "; ".join(late[:3]))

    def _abandon_count(self, c):
        if self.replay is not None:
            if self.replay.abandon is None:
                raise InvariantError(f"ch{c}: the taps kept no ABANDON count for cycle "
                                     f"{self.cycle}")
            return field(self.replay.abandon, 32 * c, 32)
        narrow = val(scope(self.ports.csr, "g_ch", c).u_cnt.narrow_r)
        return field(narrow, 32 * 6, 32)

    def _abandons(self):
        for c, (when, before, prog) in list(self.abandon_due.items()):
            if self.cycle < when:
                continue
            del self.abandon_due[c]
            if prog is None:
                continue
            verdict = prog.verdict
            counted = self._abandon_count(c) - before
            if verdict == "undecided":
                if counted not in (0, 1):
                    self.error(f"ch{c}: ABANDON counted {counted} at one block event")
                self.stats["program verdicts undecided"] += 1
                if counted:
                    self.stats["programs abandoned"] += 1
                else:
                    # finished only if what was still pending for its groups is rejected
                    self.chs[c].held = (prog, prog.evt + HELD_RESOLVE)
                continue
            if counted != int(verdict == "unfinished"):
                self.error(f"ch{c}: program {verdict} at the block event by the pool input and "
                           f"the flags, ABANDON counted {counted}")
            self.stats["programs abandoned" if verdict == "unfinished" else "programs finished"] += 1

    def _held(self):
        """An undecided program counted as finished: every result of its own
        issues that was still in flight at the event for one of its remaining
        groups or their neighbours must be rejected late, and no update into
        those groups may have been outstanding."""
        for st in self.chs:
            if st.held is None or self.cycle < st.held[1]:
                continue
            prog = st.held[0]
            st.held = None
            groups = set()
            upd_groups = set()
            for role in prog.clean:
                g = prog.group(role)
                groups |= {g - 1, g, g + 1}
                upd_groups.add(g)
                # the start flags of G1 and G2 are read against the group below
                if role in (1, 2):
                    upd_groups.add(g - 1)
            held = [r for r in st.history if r.arr == prog.arr and r.group in groups
                    and (r.done is None or r.done > prog.evt)]
            accepted = [r for r in held if r.outcome != "rejected"]
            upd = sum(n for g, n in st.evt_upd.items() if g in upd_groups)
            self.stats["programs finished"] += 1
            if accepted or upd:
                self.stats["programs finished with operations pending"] += 1
                self.error(f"ch{st.ch}: program of arriving block {prog.arr} counted finished at "
                           f"its block event with operations pending for its remaining groups "
                           f"{sorted(prog.group(r) for r in prog.clean)}: {len(accepted)} results "
                           f"in flight not rejected, {upd} updates outstanding, ABANDON counted 0")
            elif held:
                self.stats["undecided programs finished, results in flight rejected"] += 1
            else:
                self.stats["undecided programs finished, nothing pending for their groups"] += 1

    # -------------------------------------------------------------------------
    # Flip-path idle flag
    # -------------------------------------------------------------------------
    def _idle(self):
        handle = self.ports.idle
        if handle is None:
            return
        word = val(handle)
        for c, st in enumerate(self.chs):
            idle = (word >> c) & 1
            busy = st.outstanding() or self.cycle - st.last_issue <= 6
            if idle and busy and st.busy_prev:
                self.error(f"ch{c}: o_idle high with {len(st.records)} results and "
                           f"{len(st.exp_upd) + len(st.exp_tog)} operations outstanding")
            st.busy_prev = busy
            if not st.chain and st.changed is not None and not idle \
                    and self.cycle > st.changed + IDLE_BOUND:
                self.error(f"ch{c}: o_idle low {self.cycle - st.changed} cycles after the epoch "
                           f"change")
            self.stats["idle cycles checked"] += 1

    # -------------------------------------------------------------------------
    # Syndrome recomputation from the memories, operations in flight included
    # -------------------------------------------------------------------------
    def _snapshots(self):
        for c, when in list(self.snap_due.items()):
            if self.cycle >= when:
                del self.snap_due[c]
                self._check_syndromes(self.chs[c])

    def _check_syndromes(self, st):
        if not st.chain:
            return
        if not self.live:
            raise InvariantError(f"ch{st.ch}: the memories were due to be read in cycle "
                                 f"{self.cycle}, replayed from the taps")
        c = st.ch
        groups = [st.arr - r for r in range(1, 7) if st.arr - r >= 0]
        if not groups:
            return
        start = time.thread_time()
        data, tog = self._read_blocks(c)
        store = self._read_store(c)
        if self.timing is not None:
            self.timing["_snapshots memory reads"] += time.thread_time() - start
        if not self.nz_checked:
            self._check_nz_layout(c, store)

        pend_tog = defaultdict(int)
        for (blk, row), masks in st.exp_tog.items():
            for m in masks:
                pend_tog[(blk, row)] ^= m
        stale = []
        recent = set()

        def block(j):
            if j < 0:
                return np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)
            s = j % WIN
            rows = []
            for r in range(BLK_ROWS):
                applied = st.tog.get((j, r), 0)
                if self.cycle - st.tog_cycle.get((j, r), -1000) <= SETTLE:
                    recent.add(j)
                    t = applied
                else:
                    t = tog[s][r]
                    if t != applied:
                        stale.append((j, r, bin(t).count("1"), bin(applied).count("1")))
                rows.append(row_bits(data[s][r] ^ t ^ pend_tog.get((j, r), 0)))
            return np.stack(rows)

        blocks = {}
        for g in groups:
            for j in (g - 1, g):
                if j not in blocks:
                    blocks[j] = block(j)
        if stale:
            j, r, got, want = stale[0]
            self.error(f"ch{c}: {len(stale)} toggle rows differ from the toggles taken, first "
                       f"block {j} row {r} holds {got} bits, the toggles taken give {want}")
        tog_blocks = {blk for (blk, _), m in pend_tog.items() if m}
        for g in groups:
            want = group_syndromes(blocks[g - 1], blocks[g])
            got = list(store[g % WIN])
            upd_in = 0
            for (group, cw), values in st.exp_upd.items():
                if group == g:
                    for v in values:
                        got[cw] ^= v
                        upd_in += 1
            bad = [cw for cw in range(BLK_ROWS) if int(want[cw]) != got[cw]]
            self.stats["groups checked"] += 1
            moving = upd_in or {g - 1, g} & (tog_blocks | recent)
            if moving:
                self.stats["groups checked with operations in flight"] += 1
                self.stats["updates in flight at a check"] += upd_in
                self.stats["toggle rows in flight at a check"] += sum(
                    1 for (blk, _), m in pend_tog.items() if m and blk in (g - 1, g))
            self.stats["nonzero syndromes"] += sum(1 for v in got if v)
            if bad:
                cw = bad[0]
                self.error(f"ch{c}: G({g}) in slot {g % WIN}: {len(bad)} stored syndromes differ "
                           f"from the memories, codeword {cw} stored {got[cw]:#010x} recomputed "
                           f"{int(want[cw]):#010x}" + (" (operations in flight included)"
                                                       if moving else ""))

    def _check_nz_layout(self, c, store):
        for s in range(WIN):
            flags = self.nz_group(c, s, self.cycle)
            for cw in range(BLK_ROWS):
                if bool((flags >> cw) & 1) != bool(store[s][cw]):
                    raise InvariantError(f"asb_syn o_nz does not follow [channel][slot][codeword]: "
                                         f"ch{c} slot {s} codeword {cw}")
        self.nz_checked = True

    def _tog_halves(self, b, c):
        key = (b, c)
        if key not in self.tog_halves:
            mem = self.ports.mem
            halves = None
            # arrays per bank and channel, or per channel and bank
            for path in (lambda: scope(scope(mem, "g_tbank", b).u_tog, "g_ch", c),
                         lambda: scope(scope(mem, "g_tch", c), "g_tbank", b).u_tog):
                try:
                    found = path()
                    halves = [scope(found, "g_half", h).u_ram for h in range(2)]
                    break
                except (AttributeError, IndexError, InvariantError):
                    continue
            if halves is None:
                halves = [find_below(mem, "u_ram", [f"[{b}]", f"[{c}]", f"g_half[{h}]"], 6)
                          for h in range(2)]
            if any(h is None for h in halves):
                raise InvariantError(f"toggle arrays of bank {b} channel {c} not found below "
                                     f"u_blk_mem")
            self.tog_halves[key] = halves
        return self.tog_halves[key]

    def _read_blocks(self, c):
        """Data and toggle rows of every slot of a channel, [slot][row]."""
        mem = self.ports.mem
        data = [[0] * BLK_ROWS for _ in range(WIN)]
        tog = [[0] * BLK_ROWS for _ in range(WIN)]
        for b in range(DATA_BANKS):
            words = ram_words(scope(scope(mem, "g_dch", c), "g_dbank", b).u_ram)
            for s in range(WIN):
                for q in range(DATA_ROWS):
                    data[s][b + DATA_BANKS * q] = words[s * DATA_ROWS + q]
        for b in range(BANKS):
            words = [ram_words(h) for h in self._tog_halves(b, c)]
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
        store_ch = scope(self.ports.syn.u_store, "g_ch", c)
        store = [[0] * BLK_ROWS for _ in range(WIN)]
        for b in range(BANKS):
            entries = scope(store_ch, "g_bank", b).u_bank.syn_r
            for s in range(WIN):
                for e, v in enumerate(array_ints(entries[s])):
                    cw = b + BANKS * e
                    if cw < BLK_ROWS:
                        store[s][cw] = v
        return store
