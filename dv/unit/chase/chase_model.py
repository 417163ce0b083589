# =============================================================================
# chase_model.py : reference Chase and SEC-DED decoders of the inner code
# =============================================================================

import numpy as np

N = 128
K = 119
R = 8
LRP = 4
PATTERNS = 1 << LRP
WORDS = 10


# -----------------------------------------------------------------------------
# Parity-check columns
# -----------------------------------------------------------------------------
def _columns():
    info = [v for v in range(1, 256) if bin(v).count("1") >= 2][:K]
    cols = info + [1 << i for i in range(R)]
    assert len(cols) == N - 1
    return cols


COLUMNS = _columns()                                     # bits 0..126
COLUMN_OF = {c: t for t, c in enumerate(COLUMNS)}
assert len(COLUMN_OF) == N - 1


# -----------------------------------------------------------------------------
# Encoder and SEC-DED decoder on Python ints (bit t of the int is word bit t)
# -----------------------------------------------------------------------------
def syndrome(word):
    syn = 0
    for t in range(N - 1):
        if (word >> t) & 1:
            syn ^= COLUMNS[t]
    return syn


def parity(word):
    return bin(word).count("1") & 1


def encode(info):
    """Codeword of the 119 information bits in the int info."""
    word = info & ((1 << K) - 1)
    syn = syndrome(word)
    word |= syn << K
    word |= parity(word) << (N - 1)
    assert syndrome(word) == 0 and parity(word) == 0
    return word


def secded(word, syn=None):
    """Decoded word, or None on failure."""
    if syn is None:
        syn = syndrome(word)
    odd = parity(word)
    if syn == 0:
        return word ^ (odd << (N - 1))
    if not odd:
        return None
    if syn in COLUMN_OF:
        return word ^ (1 << COLUMN_OF[syn])
    return None


# -----------------------------------------------------------------------------
# Word decoders on a list of 128 LLRs (positive favours 0)
# -----------------------------------------------------------------------------
def hard_word(llrs):
    word = 0
    for t, value in enumerate(llrs):
        if value < 0:
            word |= 1 << t
    return word


def least_reliable(llrs):
    """The four least reliable positions, ties to the lower index."""
    return sorted(range(N), key=lambda t: (abs(llrs[t]), t))[:LRP]


def pattern_words(llrs):
    """The 16 test patterns of a word, SEC-DED decoded (None on failure)."""
    hard = hard_word(llrs)
    flip_pos = least_reliable(llrs)
    decoded = []
    for k in range(PATTERNS):
        test = hard
        for i in range(LRP):
            if (k >> i) & 1:
                test ^= 1 << flip_pos[i]
        decoded.append(secded(test))
    return decoded


def chase_word(llrs):
    """(information bits as an int, bits changed) of one word, Chase rule."""
    hard = hard_word(llrs)
    hard_syn = syndrome(hard)
    flip_pos = least_reliable(llrs)
    best = None
    for k in range(PATTERNS):
        test = hard
        syn = hard_syn
        for i in range(LRP):
            if (k >> i) & 1:
                test ^= 1 << flip_pos[i]
                if flip_pos[i] < N - 1:
                    syn ^= COLUMNS[flip_pos[i]]
        cand = secded(test, syn)
        if cand is None:
            continue
        diff = cand ^ hard
        metric = sum(abs(llrs[t]) for t in range(N) if (diff >> t) & 1)
        if best is None or metric < best[0]:
            best = (metric, cand)
    if best is None:
        return hard & ((1 << K) - 1), 0
    cand = best[1]
    return cand & ((1 << K) - 1), bin(cand ^ hard).count("1")


def hard_decision_word(llrs):
    """(information bits, bits changed) of one word, SEC-DED of y alone."""
    hard = hard_word(llrs)
    cand = secded(hard)
    if cand is None:
        return hard & ((1 << K) - 1), 0
    return cand & ((1 << K) - 1), bin(cand ^ hard).count("1")


def decode_cycle(llrs, chase=True):
    """(1,190 information bits as an int, bits changed) of one cycle."""
    decode = chase_word if chase else hard_decision_word
    info = 0
    changed = 0
    for w in range(len(llrs) // N):
        bits, count = decode(llrs[N * w:N * (w + 1)])
        info |= bits << (K * w)
        changed += count
    return info, changed


# -----------------------------------------------------------------------------
# Array decoders for bulk runs: llrs of shape (words, 128), int or float
# -----------------------------------------------------------------------------
COLUMN_BITS = np.array([[(c >> b) & 1 for b in range(R)] for c in COLUMNS], dtype=np.int64)
_FIX_OK = np.zeros(1 << R, dtype=bool)
_FIX_POS = np.zeros(1 << R, dtype=np.int64)
_FIX_OK[0] = True
_FIX_POS[0] = N - 1
for _t, _c in enumerate(COLUMNS):
    _FIX_OK[_c] = True
    _FIX_POS[_c] = _t
_COLUMN_ALL = np.array(COLUMNS + [0], dtype=np.int64)
_PACK = 1 << np.arange(R)


def encode_array(info_bits):
    """Codewords (words, 128) of information bits (words, 119), uint8."""
    info_bits = np.asarray(info_bits, dtype=np.int64)
    syn = (info_bits @ COLUMN_BITS[:K]) & 1
    word = np.concatenate([info_bits, syn], axis=1)
    overall = word.sum(axis=1, keepdims=True) & 1
    return np.concatenate([word, overall], axis=1).astype(np.uint8)


def chase_array(llrs, chase=True):
    """Decoded words (words, 128) uint8 and bits changed (words,)."""
    llrs = np.asarray(llrs)
    words = llrs.shape[0]
    rows = np.arange(words)
    hard = (llrs < 0).astype(np.int64)
    rel = np.abs(llrs)
    hard_syn = ((hard[:, :N - 1] @ COLUMN_BITS) & 1) @ _PACK
    hard_par = hard.sum(axis=1) & 1
    # a stable sort keeps equal reliabilities in index order
    flip_pos = np.argsort(rel, axis=1, kind="stable")[:, :LRP]
    flip_rel = rel[rows[:, None], flip_pos]
    flip_col = _COLUMN_ALL[flip_pos]

    best_metric = np.full(words, np.inf)
    best_k = np.full(words, -1)
    best_fix = np.full(words, -1)
    for k in range(PATTERNS if chase else 1):
        syn = hard_syn.copy()
        par = hard_par.copy()
        flipped = np.zeros(words)
        in_pattern = np.zeros((words, N), dtype=bool)
        for i in range(LRP):
            if (k >> i) & 1:
                syn ^= flip_col[:, i]
                par ^= 1
                flipped = flipped + flip_rel[:, i]
                in_pattern[rows, flip_pos[:, i]] = True
        valid = np.where(par == 1, _FIX_OK[syn], syn == 0)
        fix = np.where(par == 1, _FIX_POS[syn], -1)
        fix_rel = np.where(fix >= 0, rel[rows, np.maximum(fix, 0)], 0)
        undo = (fix >= 0) & in_pattern[rows, np.maximum(fix, 0)]
        metric = np.where(undo, flipped - fix_rel, flipped + fix_rel)
        better = valid & (metric < best_metric)
        best_metric = np.where(better, metric, best_metric)
        best_k = np.where(better, k, best_k)
        best_fix = np.where(better, fix, best_fix)

    flips = np.zeros((words, N), dtype=np.int64)
    for i in range(LRP):
        take = (best_k >= 0) & (((np.maximum(best_k, 0) >> i) & 1) == 1)
        flips[rows[take], flip_pos[take, i]] ^= 1
    take = best_fix >= 0
    flips[rows[take], best_fix[take]] ^= 1
    decoded = (hard ^ flips).astype(np.uint8)
    return decoded, flips.sum(axis=1)
