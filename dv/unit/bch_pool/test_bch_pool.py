# =============================================================================
# test_bch_pool.py : component decoder pool against galois and a full search
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from asb_paths import build_dir, check_results, coverage_args, rtl_dir

BUILD = build_dir("bch_pool")
VECTORS = BUILD / "vectors.npz"
SOURCES = ["asb_pkg.sv", "asb_bch_pkg.sv", "asb_bch_lane.sv", "asb_bch_pool.sv"]

SEED = 20261220
LATENCY = 4
BCH_N = 1020
BCH_K = 990
GF_ORDER = 1023
HALF = 510
BCH_GEN = 0x50A91113
SYN_W = 30
NUM_CH = 4
ROLE_G5, ROLE_G4, ROLE_G3, ROLE_G2, ROLE_G1 = 1, 2, 3, 4, 5
TAIL_ROLES = (ROLE_G1, ROLE_G2)
OTHER_ROLES = (0, ROLE_G5, ROLE_G4, ROLE_G3, 6)

# vector categories
CAT_FEW = 0                                              # 1 to 3 errors anywhere
CAT_CORNER = 1                                           # 1 to 3 errors at edges, runs, clusters
CAT_FLAT = 2                                             # locators whose depressed cubic has p = 0
CAT_MANY = 3                                             # 4 to 8 errors
CAT_RANDOM = 4                                           # uniform random syndrome
CAT_ODD = 5                                              # zero, degenerate and shortened syndromes
CAT_NAMES = ("few", "corner", "flat", "many", "random", "odd")
CAT_WEIGHTS = (0.36, 0.16, 0.06, 0.24, 0.10, 0.08)

# expected outcome
IDLE, FAIL, ACCEPT = 0, 1, 2

VECTOR_COUNT = 26000
GALOIS_SAMPLE = 16                                       # galois decodes per category


# -----------------------------------------------------------------------------
# Reference code: galois builds the code, syndromes follow their definition
# -----------------------------------------------------------------------------
def galois_code():
    import galois

    # the code is built without compiled field arithmetic, which takes longer
    # to compile than to use here
    field = galois.GF(2**10, irreducible_poly="x^10+x^3+1", compile="python-calculate")
    assert int(field.primitive_element) == 2
    code = galois.BCH(1023, 993, extension_field=field)
    assert code.t == 3
    assert int(code.generator_poly) == BCH_GEN, "generator differs from BCH_GEN"
    return field, code


class Field:
    """Exponent and log tables of the galois field, for scalar work."""

    def __init__(self, field):
        alpha = field.primitive_element
        self.exp = np.asarray(alpha ** np.arange(GF_ORDER), dtype=np.int64)
        self.log = np.full(1024, -1, dtype=np.int64)
        self.log[self.exp] = np.arange(GF_ORDER)
        assert len(set(self.exp.tolist())) == GF_ORDER

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return int(self.exp[(self.log[a] + self.log[b]) % GF_ORDER])

    def power(self, e):
        return int(self.exp[e % GF_ORDER])

    def syndromes(self, exponents):
        """Packed {S5, S3, S1} of single ones at locators alpha^e."""
        e = np.asarray(exponents, dtype=np.int64)
        return ((self.exp[(5 * e) % GF_ORDER] << 20) | (self.exp[(3 * e) % GF_ORDER] << 10)
                | self.exp[e % GF_ORDER])


def bits_of(values, width):
    return ((np.asarray(values, dtype=np.int64)[..., None] >> np.arange(width)) & 1).astype(np.uint8)


def pack_bits(bits):
    return (bits.astype(np.int64) << np.arange(bits.shape[-1])).sum(axis=-1)


class Reference:
    """Syndromes of words, words of syndromes, and an exhaustive search."""

    def __init__(self, gf):
        self.pos_syn = gf.syndromes(BCH_N - 1 - np.arange(BCH_N))
        self.pos_bits = bits_of(self.pos_syn, SYN_W).astype(np.float32)

        # the 30 parity positions carry every syndrome exactly once
        parity = bits_of(self.pos_syn[BCH_K:], SYN_W).T.astype(np.uint8)
        self.parity_solve = self._gf2_inverse(parity)

        # every pair sum, sorted, and a bitmap of them over all 2^30 syndromes
        i, j = np.triu_indices(BCH_N, 1)
        keys = self.pos_syn[i] ^ self.pos_syn[j]
        order = np.argsort(keys)
        self.pair_keys = keys[order]
        self.pair_i = i[order]
        self.pair_j = j[order]
        assert np.all(np.diff(self.pair_keys) > 0), "pair syndromes collide"
        self.pair_map = np.zeros(1 << (SYN_W - 3), dtype=np.uint8)
        np.bitwise_or.at(self.pair_map, keys >> 3, (1 << (keys & 7)).astype(np.uint8))
        self.single = {int(s): n for n, s in enumerate(self.pos_syn)}

    @staticmethod
    def _gf2_inverse(matrix):
        n = matrix.shape[0]
        work = np.concatenate([matrix % 2, np.eye(n, dtype=np.uint8)], axis=1)
        for col in range(n):
            pivot = col + int(np.argmax(work[col:, col]))
            assert work[pivot, col], "parity positions are dependent"
            work[[col, pivot]] = work[[pivot, col]]
            for row in range(n):
                if row != col and work[row, col]:
                    work[row] ^= work[col]
        return work[:, n:]

    def syndromes(self, words):
        """From the definition: sum of alpha^(k (1019 - i)) over set bits i."""
        sums = np.asarray(words, dtype=np.float32) @ self.pos_bits
        return pack_bits(sums.astype(np.int64) & 1)

    def parity_word(self, syndromes):
        """Words that are zero but for the parity positions, with the given syndromes."""
        sbits = bits_of(syndromes, SYN_W).astype(np.int64)
        parity = (sbits @ self.parity_solve.T.astype(np.int64)) & 1
        words = np.zeros((len(sbits), BCH_N), dtype=np.uint8)
        words[:, BCH_K:] = parity
        return words

    def is_pair(self, syn):
        return ((self.pair_map[syn >> 3] >> (syn & 7)) & 1).astype(bool)

    def pair(self, syn):
        n = int(np.searchsorted(self.pair_keys, syn))
        return int(self.pair_i[n]), int(self.pair_j[n])

    def search(self, syndromes):
        """The error pattern of weight 3 or less of each syndrome, or None."""
        syndromes = np.asarray(syndromes, dtype=np.int64)
        found = [None] * len(syndromes)
        triple = []
        for n, syn in enumerate(syndromes.tolist()):
            if syn == 0:
                found[n] = ()
            elif syn in self.single:
                found[n] = (self.single[syn],)
            elif self.is_pair(np.int64(syn)):
                found[n] = self.pair(syn)
            else:
                triple.append(n)
        for start in range(0, len(triple), 1024):
            rows = np.array(triple[start:start + 1024])
            rest = syndromes[rows, None] ^ self.pos_syn[None, :]
            hit = self.is_pair(rest)
            for r in np.nonzero(hit.any(axis=1))[0]:
                k = int(np.argmax(hit[r]))
                found[rows[r]] = tuple(sorted((k,) + self.pair(int(rest[r, k]))))
        return found


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def corner_pattern(rng):
    corners = (0, 1, 2, 508, 509, 510, 511, 1017, 1018, 1019)
    kind = rng.integers(3)
    if kind == 0:
        return rng.choice(corners, rng.integers(1, 4), replace=False)
    if kind == 1:
        start = rng.choice((0, 507, 508, 509, 1017, int(rng.integers(BCH_N - 2))))
        return np.arange(start, start + rng.integers(2, 4))
    base = int(rng.integers(BCH_N - 8))
    return base + rng.choice(8, rng.integers(2, 4), replace=False)


def flat_pattern(rng, gf):
    """Errors X with X1 = w X2, or X(i) = a + c w^i, for w a cube root of unity."""
    omega = gf.power(GF_ORDER // 3)
    while True:
        c = gf.power(int(rng.integers(GF_ORDER)))
        if rng.integers(2):
            locators = [c, gf.mul(c, omega)]
        else:
            a = int(rng.integers(1024)) if rng.integers(4) else 0
            locators = [a ^ c, a ^ gf.mul(c, omega), a ^ gf.mul(c, gf.mul(omega, omega))]
        exps = [int(gf.log[x]) for x in locators]
        if min(exps) >= 0 and max(exps) < BCH_N:
            return np.array([BCH_N - 1 - e for e in exps])


def odd_syndrome(rng, gf):
    kind = rng.integers(8)
    e1 = int(rng.integers(GF_ORDER))
    s1 = gf.power(e1)
    if kind == 0:
        return 0
    if kind == 1:                                        # S1 = S3 = 0
        return int(rng.integers(1, 1024)) << 20
    if kind == 2:                                        # S3 = S1^3, S5 != S1^5
        s5 = gf.power(5 * e1) ^ gf.power(int(rng.integers(GF_ORDER)))
        return (s5 << 20) | (gf.power(3 * e1) << 10) | s1
    if kind == 3:                                        # one error in a shortened position
        return int(gf.syndromes([int(rng.integers(BCH_N, GF_ORDER))])[0])
    if kind == 4:                                        # two or three, one of them shortened
        count = rng.integers(2, 4)
        exps = [int(rng.integers(BCH_N, GF_ORDER))]
        exps += list(rng.choice(BCH_N, count - 1, replace=False))
        return int(np.bitwise_xor.reduce(gf.syndromes(exps)))
    if kind == 5:                                        # S1 alone
        return s1
    if kind == 6:                                        # S5 = S1^5, D mostly not a cube
        return (gf.power(5 * e1) << 20) | (int(rng.integers(1024)) << 10) | s1
    return (int(rng.integers(1, 1024)) << 10) | (int(rng.integers(1, 1024)) << 20)


def make_vectors(count, seed):
    """Syndromes, categories, expected outcomes and positions of count words."""
    import galois

    rng = np.random.default_rng(seed)
    field, code = galois_code()
    gf = Field(field)
    ref = Reference(gf)

    messages = galois.GF2.Random((32, BCH_K), seed=seed)
    codewords = np.asarray(code.encode(messages), dtype=np.uint8)
    assert codewords.shape == (32, BCH_N)
    assert np.all(ref.syndromes(codewords) == 0), "codeword with nonzero syndrome"

    # a shortened codeword is a full codeword with three leading zeros
    full = np.asarray(code.encode(galois.GF2(np.concatenate([np.zeros(3, dtype=np.uint8),
                                                           np.asarray(messages[0])]))))
    assert not full[:3].any() and np.array_equal(full[3:], codewords[0])

    cats = rng.choice(len(CAT_WEIGHTS), count, p=CAT_WEIGHTS)
    errors = np.zeros((count, BCH_N), dtype=np.uint8)
    injected = [None] * count
    target = np.zeros(count, dtype=np.int64)
    for n, cat in enumerate(cats):
        if cat == CAT_FEW:
            pos = rng.choice(BCH_N, rng.integers(1, 4), replace=False)
        elif cat == CAT_CORNER:
            pos = corner_pattern(rng)
        elif cat == CAT_FLAT:
            pos = flat_pattern(rng, gf)
        elif cat == CAT_MANY:
            width = BCH_N if rng.integers(3) else 24
            base = int(rng.integers(BCH_N - width + 1))
            pos = base + rng.choice(width, rng.integers(4, 9), replace=False)
        elif cat == CAT_RANDOM:
            target[n] = int(rng.integers(1 << SYN_W))
            continue
        else:
            target[n] = odd_syndrome(rng, gf)
            continue
        errors[n, pos] = 1
        injected[n] = tuple(sorted(int(p) for p in pos))

    by_syndrome = np.isin(cats, (CAT_RANDOM, CAT_ODD))
    errors[by_syndrome] = ref.parity_word(target[by_syndrome])
    words = codewords[rng.integers(len(codewords), size=count)] ^ errors
    syn = ref.syndromes(words)
    assert np.all(syn[by_syndrome] == target[by_syndrome])

    outcome = np.zeros(count, dtype=np.int64)
    positions = np.full((count, 3), -1, dtype=np.int64)
    for n, found in enumerate(ref.search(syn)):
        if injected[n] is not None and len(injected[n]) <= 3:
            assert found == injected[n], f"search misses injected errors {injected[n]}"
        if found is None:
            outcome[n] = FAIL
        elif len(found) == 0:
            outcome[n] = IDLE
        else:
            outcome[n] = ACCEPT
            positions[n, :len(found)] = found

    # galois's own bounded-distance decoder agrees on a sample of every
    # category, and on words of four or more errors that it decodes
    field.compile("jit-lookup")
    sample = [np.nonzero(cats == c)[0][:GALOIS_SAMPLE] for c in range(len(CAT_NAMES))]
    for c in (CAT_MANY, CAT_RANDOM):
        sample.append(np.nonzero((cats == c) & (outcome == ACCEPT))[0][:GALOIS_SAMPLE // 2])
    sample = np.unique(np.concatenate(sample))
    decoded, nerr = code.decode(galois.GF2(words[sample]), output="codeword", return_errors=True)
    decoded = np.asarray(decoded, dtype=np.uint8)
    for k, n in enumerate(sample):
        if nerr[k] < 0:
            assert outcome[n] == FAIL, f"galois fails vector {n}, search does not"
        else:
            flips = tuple(int(p) for p in np.nonzero(decoded[k] != words[n])[0])
            assert len(flips) == nerr[k]
            want = tuple(int(p) for p in positions[n] if p >= 0)
            assert flips == want, f"galois {flips}, search {want}"

    return syn, cats, outcome, positions


# -----------------------------------------------------------------------------
# Bus packing
# -----------------------------------------------------------------------------
def pack_iss(ch, slot, role, epoch, sf_cnt, arr_blk):
    return (ch << 15) | (slot << 12) | (role << 9) | (epoch << 5) | (sf_cnt << 3) | arr_blk


def field_of(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Expect:
    """One issue cycle as the pool must return it."""

    def __init__(self, iss, mask, hi, results):
        self.iss = iss
        self.mask = mask
        self.hi = hi
        self.results = results                           # lane -> (accept, fail, reject, positions)


def tail_hit(positions, snap):
    return any(p < HALF and (snap >> p) & 1 for p in positions)


# -----------------------------------------------------------------------------
# Test
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, lanes, vectors, rng):
        self.dut = dut
        self.lanes = lanes
        self.syn, self.cats, self.outcome, self.positions = vectors
        self.rng = rng
        self.next_vector = 0
        self.step = 0
        self.expect = {}
        self.snap = [0] * NUM_CH
        self.tail_busy = [-LATENCY] * NUM_CH             # last tail issue per channel
        self.group = None
        self.counts = {}
        self.checked = 0

    def count(self, key):
        self.counts[key] = self.counts.get(key, 0) + 1

    def vectors_left(self):
        return len(self.syn) - self.next_vector

    # --- snapshot of each channel, changed only while no tail decode of the
    # channel is in the pool
    def move_snapshots(self, rate):
        for c in range(NUM_CH):
            if self.step - self.tail_busy[c] > LATENCY and self.rng.random() < rate:
                density = self.rng.choice((0.02, 0.3, 0.7, 0.98))
                bits = [int(self.rng.random() < density) for _ in range(HALF)]
                self.snap[c] = sum(b << p for p, b in enumerate(bits))
        self.dut.i_snap_zero.value = sum(s << (HALF * c) for c, s in enumerate(self.snap))

    # --- a group decode: one channel and role for a burst of issue cycles
    def pick_group(self, roles):
        ch = self.rng.randrange(NUM_CH)
        iss = pack_iss(ch, self.rng.randrange(7), self.rng.choice(roles), self.rng.randrange(16),
                       self.rng.randrange(4), self.rng.randrange(7))
        self.group = [ch, iss, self.rng.randint(1, 11)]

    def drive(self, p_valid, p_lane, roles, in_reset=False):
        dut = self.dut
        rng = self.rng
        if self.group is None or self.group[2] == 0:
            self.pick_group(roles)
        if rng.random() >= p_valid or self.vectors_left() == 0:
            dut.i_valid.value = 0
            dut.i_iss.value = rng.getrandbits(17)
            dut.i_lane_valid.value = rng.getrandbits(self.lanes)
            dut.i_lane_hi.value = rng.getrandbits(4 * self.lanes)
            dut.i_syn.value = rng.getrandbits(SYN_W * self.lanes)
            return
        ch, iss, _ = self.group
        self.group[2] -= 1
        role = (iss >> 9) & 7
        mask = 0
        hi = [0] * self.lanes
        syn_bus = 0
        hi_bus = 0
        results = {}
        for lane in range(self.lanes):
            hi[lane] = rng.randrange(11)
            hi_bus |= hi[lane] << (4 * lane)
            if rng.random() >= p_lane or self.vectors_left() == 0:
                syn_bus |= rng.getrandbits(SYN_W) << (SYN_W * lane)
                continue
            n = self.next_vector
            self.next_vector += 1
            mask |= 1 << lane
            syn_bus |= int(self.syn[n]) << (SYN_W * lane)
            outcome = int(self.outcome[n])
            pos = [int(p) for p in self.positions[n] if p >= 0]
            cat = CAT_NAMES[int(self.cats[n])]
            if outcome == ACCEPT and role in TAIL_ROLES and tail_hit(pos, self.snap[ch]):
                results[lane] = (0, 0, 1, [])
                self.count("reject")
            elif outcome == ACCEPT:
                results[lane] = (1, 0, 0, pos)
                self.count(f"accept{len(pos)}")
                self.count(f"accept {cat}")
                if role in TAIL_ROLES:
                    self.count("accept tail")
            else:
                results[lane] = (0, int(outcome == FAIL), 0, [])
                self.count("fail" if outcome == FAIL else "idle")
                self.count(f"{'fail' if outcome == FAIL else 'idle'} {cat}")
        dut.i_valid.value = 1
        dut.i_iss.value = iss
        dut.i_lane_valid.value = mask
        dut.i_lane_hi.value = hi_bus
        dut.i_syn.value = syn_bus
        if role in TAIL_ROLES:
            self.tail_busy[ch] = self.step
        if not in_reset:
            self.expect[self.step + LATENCY] = Expect(iss, mask, hi, results)

    def check(self):
        dut = self.dut
        want = self.expect.pop(self.step, None)
        valid = int(dut.o_valid.value)
        lane_valid = dut.o_lane_valid.value.to_unsigned()
        accept = dut.o_accept.value.to_unsigned()
        fail = dut.o_fail.value.to_unsigned()
        reject = dut.o_reject.value.to_unsigned()
        where = f"cycle {self.step}"
        if want is None:
            assert valid == 0 and lane_valid == 0, f"{where}: output without issue"
            assert accept == 0 and fail == 0 and reject == 0, f"{where}: result without issue"
            return
        assert valid == 1, f"{where}: o_valid missing"
        assert dut.o_iss.value.to_unsigned() == want.iss, f"{where}: o_iss"
        assert lane_valid == want.mask, f"{where}: o_lane_valid {lane_valid:x} != {want.mask:x}"
        assert (accept | fail | reject) & ~want.mask == 0, f"{where}: result on an idle lane"
        nerr = dut.o_nerr.value.to_unsigned()
        pos = dut.o_pos.value.to_unsigned()
        hi = dut.o_lane_hi.value.to_unsigned()
        for lane, (w_acc, w_fail, w_rej, w_pos) in want.results.items():
            at = f"{where} lane {lane}"
            got = (field_of(accept, lane, 1), field_of(fail, lane, 1), field_of(reject, lane, 1))
            assert got == (w_acc, w_fail, w_rej), f"{at}: accept/fail/reject {got}, want {(w_acc, w_fail, w_rej)}"
            assert field_of(hi, lane, 4) == want.hi[lane], f"{at}: o_lane_hi"
            lane_pos = [field_of(pos, 3 * lane + j, 10) for j in range(3)]
            lane_nerr = field_of(nerr, lane, 2)
            assert lane_nerr == len(w_pos), f"{at}: o_nerr {lane_nerr}, want {len(w_pos)}"
            assert sorted(lane_pos[:lane_nerr]) == w_pos, f"{at}: o_pos {lane_pos}, want {w_pos}"
            assert all(p == 0 for p in lane_pos[lane_nerr:]), f"{at}: o_pos beyond o_nerr"
            self.checked += 1

    async def cycle(self, p_valid, p_lane, roles, snap_rate=0.05, reset=False):
        await FallingEdge(self.dut.i_clk)
        self.check()
        if reset:
            # pipeline contents are lost, and nothing issued under reset returns
            self.dut.i_rst_n.value = 0
            self.expect = {k: v for k, v in self.expect.items() if k <= self.step}
        else:
            self.dut.i_rst_n.value = 1
        self.move_snapshots(snap_rate)
        self.drive(p_valid, p_lane, roles, in_reset=reset)
        self.step += 1


def load_vectors():
    data = np.load(os.environ.get("BCH_VECTORS", VECTORS))
    return data["syn"], data["cats"], data["outcome"], data["positions"]


@cocotb.test()
async def pool_decode(dut):
    lanes = len(dut.i_lane_valid)
    smoke = int(os.environ.get("BCH_SMOKE", "0"))
    rng = random.Random(SEED + lanes)
    bench = Bench(dut, lanes, load_vectors(), rng)
    cocotb.start_soon(Clock(dut.i_clk, 2500, unit="ps").start())

    dut.i_rst_n.value = 0
    dut.i_valid.value = 0
    dut.i_iss.value = 0
    dut.i_lane_valid.value = 0
    dut.i_lane_hi.value = 0
    dut.i_syn.value = 0
    dut.i_snap_zero.value = 0
    for _ in range(3):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    every = OTHER_ROLES + TAIL_ROLES
    if smoke:
        phases = [(120, 1.0, 1.0, every), (60, 1.0, 0.9, TAIL_ROLES), (40, 0.6, 0.5, every)]
    else:
        phases = [(700, 1.0, 1.0, every),                # full throughput
                  (400, 0.6, 0.5, every),                # gaps in issue and lanes
                  (300, 0.8, 1.5 / lanes, every),        # about one lane at a time
                  (700, 0.9, 0.9, TAIL_ROLES),           # rejection rule
                  (400, 1.0, 1.0, OTHER_ROLES),          # no rejection
                  (None, 0.9, 0.9, every)]               # the rest of the vectors

    for cycles, p_valid, p_lane, roles in phases:
        n = 0
        while bench.vectors_left() and (cycles is None or n < cycles):
            await bench.cycle(p_valid, p_lane, roles, snap_rate=0.2 if roles == TAIL_ROLES else 0.05)
            n += 1
        if not smoke and cycles == 400 and roles == OTHER_ROLES:
            # reset under full traffic
            for _ in range(2):
                await bench.cycle(1.0, 1.0, every, reset=True)

    for _ in range(LATENCY + 3):
        await bench.cycle(0.0, 0.0, every)
    assert not bench.expect

    for key in sorted(bench.counts):
        dut._log.info("%-16s %d", key, bench.counts[key])
    dut._log.info("checked %d lane results in %d cycles", bench.checked, bench.step)

    # every kind of outcome was seen
    needed = ["accept1", "accept2", "accept3", "fail", "reject", "accept tail", "accept flat"]
    if not smoke:
        needed += ["idle", "accept many", "accept random", "fail odd", "fail many"]
    for key in needed:
        assert bench.counts.get(key, 0) > 0, f"no {key} seen"


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
# The vectors are made once, in a second process that runs while the first
# simulation model compiles.
_vector_job = []


# Both lane counts write the same vectors, and each write is renamed into
# place so that a parallel worker never reads a half-written file.
def write_vectors():
    BUILD.mkdir(parents=True, exist_ok=True)
    syn, cats, outcome, positions = make_vectors(VECTOR_COUNT, SEED)
    partial = VECTORS.with_name(f"vectors_{os.getpid()}.npz")
    np.savez(partial, syn=syn, cats=cats, outcome=outcome, positions=positions)
    os.replace(partial, VECTORS)


def vector_job():
    if not _vector_job:
        from concurrent.futures import ProcessPoolExecutor
        from multiprocessing import get_context

        executor = ProcessPoolExecutor(1, mp_context=get_context("fork"))
        _vector_job.append(executor.submit(write_vectors))
        executor.shutdown(wait=False)
    return _vector_job[0]


def run_pool(lanes, smoke):
    from cocotb_tools.runner import get_runner

    job = vector_job()
    work = BUILD / f"lanes{lanes}"
    runner = get_runner("verilator")
    runner.build(
        sources=[Path(__file__).parent / "hier.vlt"] + [rtl_dir() / s for s in SOURCES],
        hdl_toplevel="asb_bch_pool",
        parameters={"LANES": lanes},
        build_dir=work,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O2",
                    "--hierarchical"] + coverage_args(),
    )
    job.result()
    results = runner.test(
        hdl_toplevel="asb_bch_pool",
        test_module="test_bch_pool",
        build_dir=work,
        test_dir=work,
        extra_env={"BCH_VECTORS": str(VECTORS), "BCH_SMOKE": str(int(smoke))},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED % 1000}",
                  f"+verilator+coverage+file+{work / 'coverage_bch_pool.dat'}"],
    )
    check_results(results, f"bch_pool LANES={lanes}")


def test_bch_pool_8_lanes():
    """Every vector through eight lanes, with gaps, the tail rule and a reset."""
    run_pool(8, smoke=False)


def test_bch_pool_48_lanes():
    """The shipped lane count, full throughput, for a short run."""
    run_pool(48, smoke=True)
