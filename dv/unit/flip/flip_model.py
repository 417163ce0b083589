# =============================================================================
# flip_model.py : reference model of the flip path operations
# =============================================================================

LANES = 48
BANKS = 48
ROW_BITS = 510
BCH_N = 1020
WIN_SLOTS = 7
GF_POLY = 0x409

SLOT_OWNER = {
    0: [0, 0, 0, 0],
    1: [0, 1, 0, 1],
    2: [0, 1, 0, 2],
    3: [0, 1, 2, 3],
}


# -----------------------------------------------------------------------------
# Position syndromes
# -----------------------------------------------------------------------------
def gf_mul(a, b):
    p = 0
    while b:
        if b & 1:
            p ^= a
        b >>= 1
        a <<= 1
        if a & 0x400:
            a ^= GF_POLY
    return p


def _psyn_table():
    table = []
    alpha = [1]
    for _ in range(1, 1023):
        alpha.append(gf_mul(alpha[-1], 2))
    for i in range(BCH_N):
        x = alpha[(BCH_N - 1 - i) % 1023]
        x2 = gf_mul(x, x)
        x3 = gf_mul(x2, x)
        x5 = gf_mul(x2, x3)
        table.append((x5 << 20) | (x3 << 10) | x)
    return table


PSYN = _psyn_table()


def slot_add(a, d):
    return (a + d) % WIN_SLOTS


def slot_sub(a, d):
    return (a - d) % WIN_SLOTS


# -----------------------------------------------------------------------------
# Issue and result records
# -----------------------------------------------------------------------------
class Iss:
    """Fields of asb_pkg::iss_t."""

    def __init__(self, ch, slot, role, epoch, sf_cnt, arr_blk):
        self.ch = ch
        self.slot = slot
        self.role = role
        self.epoch = epoch
        self.sf_cnt = sf_cnt
        self.arr_blk = arr_blk

    def pack(self):
        return ((self.ch << 15) | (self.slot << 12) | (self.role << 9)
                | (self.epoch << 5) | (self.sf_cnt << 3) | self.arr_blk)


class Lane:
    def __init__(self, hi, accept=True, fail=False, reject=False, pos=()):
        self.hi = hi
        self.accept = accept
        self.fail = fail
        self.reject = reject
        self.pos = list(pos)

    @property
    def active(self):
        return self.accept and not self.fail and not self.reject

    def codeword(self, lane):
        return lane + LANES * self.hi


class Result:
    """One pool result: the issue and up to 48 lanes."""

    def __init__(self, iss, lanes):
        self.iss = iss
        self.lanes = lanes          # dict lane -> Lane
        self._ops = None

    def clears(self):
        return {(l, ln.hi) for l, ln in self.lanes.items() if ln.active}

    def operations(self):
        """Expected toggles {(block slot, row): mask} and updates
        {(group slot, codeword): value}, merged as the hardware merges them."""
        if self._ops is None:
            self._ops = self._operations()
        return self._ops

    def _operations(self):
        s = self.iss.slot
        tog = {}
        upd = {}
        for l, ln in self.lanes.items():
            if not ln.active:
                continue
            c = ln.codeword(l)
            for i in ln.pos:
                if i >= ROW_BITS:
                    key = (s, c)
                    tog[key] = tog.get(key, 0) ^ (1 << (i - ROW_BITS))
                    ukey = (slot_add(s, 1), i - ROW_BITS)
                    upd[ukey] = upd.get(ukey, 0) ^ PSYN[c]
                else:
                    key = (slot_sub(s, 1), i)
                    tog[key] = tog.get(key, 0) ^ (1 << c)
                    ukey = (slot_sub(s, 1), i)
                    upd[ukey] = upd.get(ukey, 0) ^ PSYN[ROW_BITS + c]
        return tog, upd

    def fail_count(self):
        return sum(1 for ln in self.lanes.values() if ln.fail)

    def reject_count(self):
        return sum(1 for ln in self.lanes.values() if ln.reject)


def gen_stale(sf_iss, arr_iss, target, sf_now, arr_now):
    """True when the target slot has been recycled since the issue."""
    now = sf_now * 7 + arr_now
    then = sf_iss * 7 + arr_iss
    adv = (now - then) % 28
    dist = slot_sub(arr_iss, target) + adv
    return adv >= WIN_SLOTS or dist >= WIN_SLOTS


def weights(map_code, num_ch):
    if num_ch == 1:
        return [4]
    owners = SLOT_OWNER[map_code]
    return [owners.count(c) for c in range(num_ch)]


# -----------------------------------------------------------------------------
# Service order of one syndrome bank
# -----------------------------------------------------------------------------
def bank_key_order(res, bank):
    """Update keys of one result in one syndrome bank in queue order. Each
    merge turn takes the lowest and the highest pending key {half, hi} of the
    bank, column half below row half, lowest first, when the queue has room."""
    s = res.iss.slot
    rank = {}
    for l in sorted(res.lanes):
        ln = res.lanes[l]
        if not ln.active:
            continue
        for i in ln.pos:
            if i >= ROW_BITS:
                cw = i - ROW_BITS
                key = (slot_add(s, 1), cw)
                half = 1
            else:
                cw = i
                key = (slot_sub(s, 1), cw)
                half = 0
            if cw % LANES == bank:
                rank[key] = (half, cw // LANES)
    pending = sorted(rank, key=lambda k: rank[k])
    order = []
    while pending:
        order.append(pending[0])
        if len(pending) > 1:
            order.append(pending[-1])
        pending = pending[1:-1]
    return order


# -----------------------------------------------------------------------------
# Deadlines: the block event at which each target is used
# -----------------------------------------------------------------------------
def toggle_due(slot, new_arr):
    """A toggle into block slot slot is due at the event after which the
    arriving block takes that slot and its old block is read out."""
    return new_arr == slot


def update_due(slot, new_arr):
    """An update is due at the event whose uncorrectable flag reads its group,
    the FROZEN or the G1 slot before the event."""
    return new_arr == slot or slot_add(new_arr, 1) == slot


# cycles between the shown event and the last landing that the store and the
# readout still see (the event tick reaches the store five cycles before it
# is shown)
UPD_LEAD = 7
TOG_LEAD = 5
