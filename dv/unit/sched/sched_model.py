# =============================================================================
# sched_model.py : cycle model of the decode programs and the pool calendar
# =============================================================================

LANES = 48
ROWS = 510
WIN_SLOTS = 7
ORDER = [5, 3, 1, 4, 2]            # roles of a pass: G1, G3, G5, G2, G4
VISITS = 15
ROLE_G1 = 5
ROLE_G2 = 4
ROLE_FROZEN = 6

SLOT_OWNER = {
    0: [0, 0, 0, 0],
    1: [0, 1, 0, 1],
    2: [0, 1, 0, 2],
    3: [0, 1, 2, 3],
}

LANE_BITS = [[l + LANES * h for h in range(11) if l + LANES * h < ROWS] for l in range(LANES)]


def slot_of(arr, role):
    return (arr - role) % WIN_SLOTS


def weight(map_code, ch):
    return SLOT_OWNER[map_code].count(ch)


def pick_lanes(src):
    """Lane l takes its lowest remaining codeword l + 48 hi."""
    valid = 0
    his = [0] * LANES
    taken = 0
    for l in range(LANES):
        for c in LANE_BITS[l]:
            if src >> c & 1:
                valid |= 1 << l
                his[l] = c // LANES
                taken |= 1 << c
                break
    return valid, his, src & ~taken


class ChanIn:
    """Inputs of one channel in one cycle."""

    def __init__(self, evt, arr, sf, epoch, nblk, nz, busy, pend, share_ok):
        self.evt = evt
        self.arr = arr
        self.sf = sf
        self.epoch = epoch
        self.nblk = nblk
        self.nz = nz            # list of 7 ints
        self.busy = busy        # 7-bit int
        self.pend = pend        # 7-bit int
        self.share_ok = share_ok


class Program:
    def __init__(self):
        self.visit = 0
        self.active = False
        self.role = ROLE_G1
        self.work = 0
        self.snap_zero = 0
        self.epoch = 0
        self.hist = 0
        self.out_abandon = 0
        self.out_hist_valid = 0
        self.out_hist = 0
        self.fwd_held = 0

    def scan(self, x, busy):
        """Role table and the program's next start under the given busy slots."""
        info = {}
        for r in range(1, 6):
            s = slot_of(x.arr, r)
            snap_ok = True
            if r == ROLE_G1:
                snap_ok = not (x.pend >> slot_of(x.arr, ROLE_FROZEN) & 1)
            if r == ROLE_G2:
                snap_ok = not (x.pend >> slot_of(x.arr, ROLE_G1) & 1)
            dec = x.nblk >= r + 1
            rule = (not (busy >> s & 1) and not (busy >> ((s + 1) % 7) & 1)
                    and not (busy >> ((s - 1) % 7) & 1) and not (x.pend >> s & 1) and snap_ok)
            nonempty = x.nz[s] != 0
            skip = (not dec) or (rule and not nonempty)
            info[r] = (dec, rule, nonempty, skip)
        stop = VISITS
        for v in range(self.visit, VISITS):
            if not info[ORDER[v % 5]][3]:
                stop = v
                break
        stop_role = ORDER[stop % 5] if stop < VISITS else ORDER[0]
        start_ok = stop < VISITS and info[stop_role][1]
        return stop, stop_role, start_ok

    def evaluate(self, x, en, fwd_slot):
        """Returns (can, slot, role, lane_valid, lane_hi, left, scan)."""
        restart = x.evt or x.epoch != self.epoch
        busy = x.busy
        if fwd_slot is not None:
            busy |= 1 << fwd_slot
        stop, stop_role, start_ok = self.scan(x, busy)
        # a start that only the own issue on the bus holds back
        if en and not restart and not self.active and fwd_slot is not None and x.share_ok:
            if self.scan(x, x.busy) != (stop, stop_role, start_ok):
                self.fwd_held += 1
        if self.active:
            role = self.role
            src = self.work
        else:
            role = stop_role
            src = x.nz[slot_of(x.arr, stop_role)]
        valid, his, left = pick_lanes(src)
        can = en and not restart and x.share_ok and (self.active or start_ok)
        scan = dict(restart=restart, stop=stop, stop_role=stop_role)
        return can, slot_of(x.arr, role), role, valid, his, left, scan

    def update(self, x, en, grant, ev):
        can, slot, role, valid, his, left, scan = ev
        restart = scan["restart"]
        unfinished = self.active or self.visit != VISITS
        self.out_abandon = int(en and x.evt and unfinished)
        self.out_hist_valid = int(en and x.evt)
        if x.evt:
            self.out_hist = self.hist
        if restart:
            self.visit = 0
            self.active = False
            self.work = 0
        elif self.active:
            if grant:
                self.work = left
                self.active = left != 0
        elif grant:
            self.visit = scan["stop"] + 1
            self.role = scan["stop_role"]
            self.work = left
            self.active = left != 0
            if self.role == ROLE_G1:
                self.snap_zero = ~x.nz[slot_of(x.arr, ROLE_FROZEN)] & ((1 << ROWS) - 1)
            if self.role == ROLE_G2:
                self.snap_zero = ~x.nz[slot_of(x.arr, ROLE_G1)] & ((1 << ROWS) - 1)
        elif en:
            self.visit = scan["stop"]
        if x.evt:
            self.hist = 0
        elif grant and self.hist != 1023:
            self.hist += 1
        self.epoch = x.epoch


class Scheduler:
    """Programs of every channel and the pool calendar with deficit round
    robin lending."""

    def __init__(self, num_ch, sched_en=True):
        self.num_ch = num_ch
        self.sched_en = sched_en
        self.progs = [Program() for _ in range(num_ch)]
        self.cal = 0
        self.ptr = 0
        self.deficit = [0] * num_ch

    def step(self, map_code, ins, fwd):
        """One cycle: ins per channel, fwd = (ch, slot) now on the issue bus
        or None. Returns the issue registered for the next cycle and the
        statistics of this cycle."""
        n = self.num_ch
        if not self.sched_en:
            map_code = 0
        evs = []
        can = []
        for c in range(n):
            en = weight(map_code, c) > 0 if n > 1 else True
            fslot = fwd[1] if (fwd is not None and fwd[0] == c) else None
            ev = self.progs[c].evaluate(ins[c], en, fslot)
            evs.append(ev)
            can.append(ev[0])
        owner = SLOT_OWNER[map_code][self.cal] if self.sched_en else 0
        owner_ok = owner < n and can[owner]
        borrow_ok = [self.sched_en and can[c] and c != owner for c in range(n)]
        credit = [borrow_ok[c] and self.deficit[c] != 0 for c in range(n)]
        refill = not any(credit)
        lend = False
        lend_ch = 0
        if not owner_ok:
            for k in range(n):
                c = (self.ptr + k) % n
                if (borrow_ok[c] if refill else credit[c]):
                    lend = True
                    lend_ch = c
                    break
        g = owner if owner_ok else (lend_ch if lend else None)
        issue = None
        if g is not None:
            _, slot, role, valid, his, _, _ = evs[g]
            issue = dict(ch=g, slot=slot, role=role, epoch=ins[g].epoch, sf_cnt=ins[g].sf,
                         arr_blk=ins[g].arr, lane_valid=valid, lane_hi=his)
        stats = dict(used=[int(g == c) for c in range(n)],
                     lent=[int(lend and c == owner) for c in range(n)],
                     borrowed=[int(lend and c == g) for c in range(n)])
        # state
        if lend:
            if refill:
                for c in range(n):
                    self.deficit[c] = weight(map_code, c) if borrow_ok[c] else 0
                d = weight(map_code, lend_ch)
            else:
                d = self.deficit[lend_ch]
            self.deficit[lend_ch] = d - 1
            self.ptr = (lend_ch + 1) % n if d == 1 else lend_ch
        for c in range(n):
            en = weight(map_code, c) > 0 if n > 1 else True
            self.progs[c].update(ins[c], en, g == c, evs[c])
        self.cal = (self.cal + 1) % 4
        return issue, stats
