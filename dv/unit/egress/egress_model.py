# =============================================================================
# egress_model.py : reference model of the client egress
# =============================================================================

from collections import deque

ROW_BITS = 510
ROW_INFO = 480
BLK_ROWS = 510
SF_BLOCKS = 7
SF_TICKS = 1530
BEAT_BITS = 1280
PKT_BEATS = 192
INFO_MASK = (1 << ROW_INFO) - 1

# calendar owner of each slot, per channel map
SLOT_OWNER = {
    0: (0, 0, 0, 0),
    1: (0, 1, 0, 1),
    2: (0, 1, 0, 2),
    3: (0, 1, 2, 3),
}


def map_channels(map_code):
    return sorted(set(SLOT_OWNER[map_code]))


# -----------------------------------------------------------------------------
# Scrambler and overhead
# -----------------------------------------------------------------------------
_scr_cache = {}


def scrambler(sf_row):
    """480-bit sequence of superframe row sf_row, bit k for column k."""
    seq = _scr_cache.get(sf_row)
    if seq is None:
        state = (0x55 << 24) | ((sf_row & 0xFFF) << 12) | 0xA5C
        seq = 0
        for k in range(ROW_INFO):
            out = ((state >> 30) ^ (state >> 27)) & 1
            seq |= out << k
            state = ((state << 1) | out) & 0x7FFFFFFF
        _scr_cache[sf_row] = seq
    return seq


def is_overhead(blk, row, col):
    return blk == 0 and row < 4 and col % 30 <= 1


def client_bits(blk, row, data, tog):
    """Client bits of one readout row as (value, count), first bit in bit 0."""
    info = ((data ^ tog) & INFO_MASK) ^ scrambler(510 * blk + row)
    if blk == 0 and row < 4:
        value = 0
        count = 0
        for col in range(ROW_INFO):
            if not is_overhead(blk, row, col):
                value |= ((info >> col) & 1) << count
                count += 1
        return value, count
    return info, ROW_INFO


def packet_beats(blk, rows, uncorr):
    """Beats (data, keep, last, user) of the packet of one delivered block."""
    value = 0
    nbits = 0
    for row, (data, tog) in enumerate(rows):
        bits, count = client_bits(blk, row, data, tog)
        value |= bits << nbits
        nbits += count
    beats = []
    nbeats = (nbits + BEAT_BITS - 1) // BEAT_BITS
    for i in range(nbeats):
        width = min(BEAT_BITS, nbits - i * BEAT_BITS)
        keep = (1 << (width // 8)) - 1
        data = (value >> (i * BEAT_BITS)) & ((1 << width) - 1)
        beats.append((data, keep, int(i == nbeats - 1), int(uncorr)))
    return beats


# -----------------------------------------------------------------------------
# Row emission schedule of one channel
# -----------------------------------------------------------------------------
class Emitter:
    """Rows read out at each tick: the oldest rows whose row group is complete,
    at most three, never of two blocks. Rows are numbered over all superframes."""

    def __init__(self, sf_pos=0):
        self.tick_no = 0
        self.pending = deque()
        for _ in range(sf_pos):
            self.next()

    def next(self):
        sf_pos = self.tick_no % SF_TICKS
        sf_cnt = self.tick_no // SF_TICKS
        self.tick_no += 1
        if sf_pos % 3 == 2:
            group = sf_pos // 3
            base = sf_cnt * SF_BLOCKS * BLK_ROWS + 7 * group
            self.pending.extend(range(base, base + 7))
        rows = []
        while self.pending and len(rows) < 3:
            row = self.pending[0]
            if rows and row // BLK_ROWS != rows[0] // BLK_ROWS:
                break
            rows.append(self.pending.popleft())
        return rows

    def find_block_start(self, blk):
        """Advance until the next tick emits row 0 of block index blk, and stop
        just before that tick."""
        while True:
            probe = Emitter()
            probe.tick_no = self.tick_no
            probe.pending = deque(self.pending)
            rows = probe.next()
            if rows and rows[0] % BLK_ROWS == 0 and (rows[0] // BLK_ROWS) % SF_BLOCKS == blk:
                return
            self.next()


# -----------------------------------------------------------------------------
# Egress behaviour per channel
# -----------------------------------------------------------------------------
class ChannelModel:
    """Packets and launch ticks of one channel, from its readout ticks."""

    def __init__(self, ch):
        self.ch = ch
        self.active = None          # block being staged
        self.launch_q = deque()     # packets with beats not yet launched
        self.packets = []           # finished expected packets, in order
        self.launches = []          # (tick cycle, packet index, beat index)
        self.corrected = []         # (tick cycle, count)
        self.uncorr_blocks = 0
        self.next_pkt = 0
        self.stream = []            # finished and cut packets, in output order
        self.hold = False           # no launch at the tick that cuts a packet

    def tick(self, cycle, blk, rows, deliver, uncorr):
        """rows: list of (row, data, tog) of one block."""
        count = 0
        if rows:
            if rows[0][0] == 0:
                if self.active is not None:
                    self.cut_active()
                self.active = None
                if deliver:
                    self.active = {"blk": blk, "rows": [], "uncorr": uncorr,
                                   "bits": 0, "index": self.next_pkt, "launched": 0,
                                   "done": False}
                    self.next_pkt += 1
                    self.launch_q.append(self.active)
                    if uncorr:
                        self.uncorr_blocks += 1
            if self.active is not None:
                for row, data, tog in rows:
                    assert row == len(self.active["rows"])
                    self.active["rows"].append((data, tog))
                    self.active["bits"] += 448 if (blk == 0 and row < 4) else ROW_INFO
                    count += bin(tog).count("1")
                if rows[-1][0] == BLK_ROWS - 1:
                    self.active["done"] = True
                    pkt = self.active
                    pkt["beats"] = packet_beats(pkt["blk"], pkt["rows"], pkt["uncorr"])
                    self.packets.append(pkt)
                    self.stream.append(pkt)
                    self.active = None
        self.corrected.append((cycle, count))

        # launch of at most one complete beat
        hold = self.hold
        self.hold = False
        if self.launch_q and not hold:
            pkt = self.launch_q[0]
            complete = PKT_BEATS if pkt["done"] else pkt["bits"] // BEAT_BITS
            if pkt["launched"] < complete:
                self.launches.append((cycle, pkt["index"], pkt["launched"]))
                pkt["launched"] += 1
                if pkt["launched"] == PKT_BEATS:
                    self.launch_q.popleft()

    def cut_active(self):
        """A block that starts before the last one ended: the open packet keeps
        its launched beats and gets a closing beat, the rest is dropped."""
        pkt = self.active
        self.launch_q = deque(p for p in self.launch_q if p is not pkt)
        pkt["cut"] = True
        self.hold = True
        if pkt["launched"]:
            self.stream.append(pkt)

    def flush(self):
        """Receive soft reset: the staged block and unlaunched beats leave."""
        self.active = None
        self.launch_q.clear()
