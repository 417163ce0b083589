# =============================================================================
# receive.py : demapper, quantizer and Chase decoder
# =============================================================================

import numpy as np

from . import framing, hamming
from .line import CHUNK_CYCLES
from .params import HAM_K, HAM_N, LINE_BITS, LLR_MAX

N_TEST = 4
PATTERNS = np.array([[(k >> i) & 1 for i in range(N_TEST)] for k in range(1 << N_TEST)],
                    dtype=np.int64)                     # (16, 4)


# ---------------------------------------------------------------------------
# Demapper
# ---------------------------------------------------------------------------
def metrics(samples):
    """Max-log metrics f0, f1 of every axis sample, as (..., 160, 4, 2) int."""
    v = np.asarray(samples, dtype=np.int64)
    f0 = np.where(np.abs(v) <= 64, v, 2 * v - 64 * np.sign(v))
    f1 = np.abs(v) - 64
    return np.stack([f0, f1], axis=-1)


def _scales(scale_x, scale_y):
    # axes XI XQ YI YQ use scale X, X, Y, Y
    return np.array([scale_x, scale_x, scale_y, scale_y], dtype=np.int64)[:, None]


def demap(samples, scale_x=0x20, scale_y=0x20):
    """Fixed-point LLRs (..., 1280) int8, exactly as the demapper."""
    samples = np.asarray(samples)
    if samples.ndim == 3 and samples.shape[0] > CHUNK_CYCLES:
        out = np.empty((samples.shape[0], LINE_BITS), dtype=np.int8)
        for a in range(0, samples.shape[0], CHUNK_CYCLES):
            out[a:a + CHUNK_CYCLES] = demap(samples[a:a + CHUNK_CYCLES], scale_x, scale_y)
        return out
    f = metrics(samples)
    scaled = (np.abs(f) * _scales(scale_x, scale_y) + 128) >> 8
    llr = np.sign(f) * np.minimum(LLR_MAX, scaled)
    return llr.reshape(llr.shape[:-3] + (LINE_BITS,)).astype(np.int8)


def demap_float(samples, scale_x=0x20, scale_y=0x20):
    """Unquantized, unsaturated LLRs (..., 1280) in the same units."""
    f = metrics(samples).astype(np.float64) * _scales(scale_x, scale_y) / 256.0
    return f.reshape(f.shape[:-3] + (LINE_BITS,))


def llr_float(received, sigma):
    """Max-log LLRs (..., 1280) in natural units of received values before the ADC."""
    v = np.asarray(received, dtype=np.float64)
    f0 = np.where(np.abs(v) <= 64, v, 2 * v - 64 * np.sign(v))
    f1 = np.abs(v) - 64
    llr = 64.0 * np.stack([f0, f1], axis=-1) / sigma ** 2
    return llr.reshape(llr.shape[:-3] + (LINE_BITS,))


def hard(llr):
    return (np.asarray(llr) < 0).astype(np.uint8)


# ---------------------------------------------------------------------------
# Chase decoder
# ---------------------------------------------------------------------------
def least_reliable(rel):
    """Four least reliable positions of rows (n, 128), ties to the lower index."""
    rel = np.asarray(rel)
    if np.issubdtype(rel.dtype, np.floating):
        return np.argsort(rel, axis=1, kind="stable")[:, :N_TEST]
    key = rel.astype(np.int64) * HAM_N + np.arange(HAM_N)
    part = np.argpartition(key, N_TEST - 1, axis=1)[:, :N_TEST]
    order = np.argsort(np.take_along_axis(key, part, axis=1), axis=1)
    return np.take_along_axis(part, order, axis=1)


def chase(llr, enable=True):
    """Chase decoding of words (..., 128) of LLRs.

    Returns (information bits (..., 119), number of changed bits (...)).
    Works on fixed-point or float LLRs; ties follow the specification.
    """
    llr = np.asarray(llr)
    shape = llr.shape[:-1]
    llr = llr.reshape(-1, HAM_N)
    n = llr.shape[0]
    y = hard(llr)
    rel = np.abs(llr)
    syn_y, par_y = hamming.syndrome(y)
    rows = np.arange(n)

    if not enable:
        pos, fail = hamming.secded_position(syn_y, par_y)
        out = y.copy()
        sel = pos >= 0
        out[rows[sel], pos[sel]] ^= 1
        changed = sel.astype(np.int64)
        return out[:, :HAM_K].reshape(shape + (HAM_K,)), changed.reshape(shape)

    q = least_reliable(rel)                                          # (n, 4)
    hq = hamming.COLUMNS[q]                                          # h(127) = 0
    syn_k = syn_y[:, None].copy() * np.ones((1, 16), dtype=np.int64)
    for i in range(N_TEST):
        syn_k ^= PATTERNS[None, :, i] * hq[:, i:i + 1]
    par_k = par_y[:, None] ^ (PATTERNS.sum(axis=1)[None, :] & 1)
    pos, fail = hamming.secded_position(syn_k, par_k)               # (n, 16)

    rq = rel[rows[:, None], q]                                       # (n, 4)
    flipped = PATTERNS[None, :, :] == 1                              # (1, 16, 4)
    metric = (rq[:, None, :] * flipped).sum(axis=2)
    # the SEC-DED correction may hit a test position (undo) or a new one
    hit = (pos[:, :, None] == q[:, None, :]) & flipped               # (n, 16, 4)
    undo = hit.any(axis=2)
    rpos = rel[rows[:, None], np.where(pos >= 0, pos, 0)]
    has_pos = pos >= 0
    metric = metric + np.where(has_pos & ~undo, rpos, 0) - np.where(undo, rpos, 0)
    count = PATTERNS.sum(axis=1)[None, :] + np.where(has_pos & ~undo, 1, 0) \
        - np.where(undo, 1, 0)

    big = np.inf if np.issubdtype(metric.dtype, np.floating) else np.iinfo(np.int64).max
    metric = np.where(fail, big, metric)
    best = np.argmin(metric, axis=1)                                 # ties to lower k
    none = fail.all(axis=1)

    out = y.copy()
    bp = PATTERNS[best]                                              # (n, 4)
    for i in range(N_TEST):
        sel = bp[:, i] == 1
        out[rows[sel], q[sel, i]] ^= 1
    bpos = pos[rows, best]
    sel = bpos >= 0
    out[rows[sel], bpos[sel]] ^= 1
    out[none] = y[none]
    changed = np.where(none, 0, count[rows, best])
    return out[:, :HAM_K].reshape(shape + (HAM_K,)), changed.reshape(shape)


# ---------------------------------------------------------------------------
# Frame marker
# ---------------------------------------------------------------------------
def marker_check(hard_line, chmap, threshold):
    """Marker test of one aligned cycle from its line hard decisions (1280).

    Returns the channel named by a matching candidate, or None.
    """
    hard_line = np.asarray(hard_line)
    errors = int(np.count_nonzero(hard_line[:64] != framing.MARKER_BITS))
    if errors > threshold:
        return None
    return framing.descriptor_matches(hard_line[128:192], chmap)
