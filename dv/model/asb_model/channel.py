# =============================================================================
# channel.py : AWGN channel and impairment helpers
# =============================================================================

import numpy as np

from .line import CHUNK_CYCLES
from .params import SYMS


# mean energy of one polarization of a Gray 16QAM symbol, in sample units
SYMBOL_ENERGY = 32 ** 2 + 96 ** 2


def noise_sigma(snr_db):
    """Noise deviation per axis for an Es/N0 per polarization, with N0 = 2 sigma^2."""
    return float(np.sqrt(SYMBOL_ENERGY / (2 * 10 ** (snr_db / 10))))


def snr_db(sigma):
    return float(10 * np.log10(SYMBOL_ENERGY / (2 * sigma ** 2)))


def awgn_float(samples, sigma, seed):
    """Received values before the ADC: samples plus white Gaussian noise."""
    rng = np.random.default_rng(seed)
    v = np.asarray(samples, dtype=np.float64)
    return v + sigma * rng.standard_normal(v.shape)


def adc(received):
    """Round and saturate received values to signed 8-bit samples."""
    return np.clip(np.rint(received), -128, 127).astype(np.int8)


def awgn(samples, sigma, seed):
    """Add white Gaussian noise of deviation sigma (sample units), round, saturate."""
    v = np.asarray(samples)
    if v.ndim < 1 or v.shape[0] <= CHUNK_CYCLES:
        return adc(awgn_float(v, sigma, seed))
    # one generator drawn in slices gives the same noise as one draw of the whole
    rng = np.random.default_rng(seed)
    out = np.empty(v.shape, dtype=np.int8)
    for a in range(0, v.shape[0], CHUNK_CYCLES):
        part = v[a:a + CHUNK_CYCLES].astype(np.float64)
        out[a:a + CHUNK_CYCLES] = adc(part + sigma * rng.standard_normal(part.shape))
    return out


def awgn_cycles(samples, sigma, seed, cycles):
    """AWGN on selected cycles only (others left clean)."""
    out = np.array(samples, dtype=np.int8, copy=True)
    sel = np.asarray(cycles)
    if sel.size:
        out[sel] = awgn(out[sel], sigma, seed)
    return out


def saturate_burst(samples, cycle, first_symbol, n_symbols, seed):
    """Replace a run of symbols by full-scale samples of random sign.

    Every label bit of the run then arrives with LLR magnitude 15, and about
    half of them in error. The run may cross into following cycles.
    """
    rng = np.random.default_rng(seed)
    out = np.array(samples, dtype=np.int8, copy=True)
    flat = out.reshape(-1, 4)
    start = cycle * SYMS + first_symbol
    stop = min(start + n_symbols, flat.shape[0])
    signs = rng.integers(0, 2, (stop - start, 4)) * 2 - 1
    flat[start:stop] = np.where(signs > 0, 127, -128).astype(np.int8)
    return out


def corrupt_marker(samples, cycle, n_bits, seed):
    """Invert the sign label of n_bits distinct marker bits of a superframe's first cycle."""
    rng = np.random.default_rng(seed)
    out = np.array(samples, dtype=np.int8, copy=True)
    # marker bit j sits in symbol j / 8, field j % 8; sign labels are even fields
    sign_bits = rng.choice(np.arange(0, 64, 2), size=n_bits, replace=False)
    for j in sign_bits:
        s, field = divmod(int(j), 8)
        axis = field // 2
        v = int(out[cycle, s, axis])
        out[cycle, s, axis] = np.int8(max(-128, min(127, -v)))
    return out


def keep_clean(noisy, clean, cycles, symbols):
    """Restore clean samples at the given cycles and symbols (for example markers)."""
    out = np.array(noisy, dtype=np.int8, copy=True)
    for c in np.atleast_1d(cycles):
        out[c, symbols] = clean[c, symbols]
    return out


def marker_symbols():
    """Symbols of a superframe's first cycle that carry marker and descriptor."""
    return np.r_[0:8, 16:24]


def line_ber(sent_bits, received_hard):
    a = np.asarray(sent_bits)
    b = np.asarray(received_hard)
    return float(np.count_nonzero(a != b)) / a.size


def invert_bits(samples, cycle, bits):
    """Invert line bits of one cycle of clean samples by moving their symbol level.

    A sign label is inverted by negating the sample, and a level label by
    swapping the outer and inner level (96 and 32) on the same side.
    """
    out = np.array(samples, dtype=np.int8, copy=True)
    for b in np.atleast_1d(bits):
        s, field = divmod(int(b), 8)
        axis, label = divmod(field, 2)
        v = int(out[cycle, s, axis])
        v = -v if label == 0 else int(np.sign(v)) * (128 - abs(v))
        out[cycle, s, axis] = np.int8(max(-128, min(127, v)))
    return out
