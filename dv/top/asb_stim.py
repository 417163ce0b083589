# =============================================================================
# asb_stim.py : receive line stimulus built with the model
# =============================================================================

import math
import time
from dataclasses import dataclass, field

import numpy as np

from asb_model import channel, line, transmit
from asb_model.chain import RxConfig, RxModel
from asb_model.params import SF_BLOCKS, SF_TICKS, SLOTS, channels, weight

# Noise deviations in sample units, from the model's calibration (default
# scale 0x20). At 14.2 the line BER is 1.07e-2 and the Chase output BER
# 3.2e-3: one pass leaves errors, the third pass still corrects bits, and
# three passes are error-free; at 14.25 they are not.
SIGMA_MODERATE = 13.0          # line BER 6.4e-3, Chase output BER 6e-4
SIGMA_FULL_BUDGET = 14.2
SIGMA_TWICE_THRESHOLD = 16.5   # line BER 2.1e-2, twice that of the full-budget point
SIGMA_SATURATE = 24.0          # far beyond threshold, every group decodes every pass

# CPU seconds spent in the model and in building lines, for the run profile
CPU = {"model": 0.0, "line": 0.0}


@dataclass
class LineStimulus:
    chmap: int
    samples: np.ndarray                       # (n, 160, 4) of valid cycles
    clean: np.ndarray
    meta: dict
    tx: transmit.LineTx
    packed: list = field(default_factory=list)
    valid: list = None                        # per-clock pattern, None for no gaps
    rotation: int = 0
    start_cycle: int = 0


def cycles_for(chmap, superframes):
    per = SLOTS // min(weight(chmap, c) for c in channels(chmap))
    return SF_TICKS * superframes * per


def superframes_needed(blocks, lock=1, margin_blocks=1):
    """Superframes of line for a lock and `blocks` delivered blocks per channel.

    The chain restarts at the lock-th marker, B(k) is read out while B(k + 7)
    arrives, and the model decodes whole superframes only.
    """
    return lock - 1 + math.ceil((9 + blocks + margin_blocks) / SF_BLOCKS)


def build_line(chmap, superframes, seed, sigma=None, rotation=0, start_cycle=0,
               clean_markers=False, noisy_channels=None, sigma_per_channel=None):
    """Model line of a map with random client data.

    start_cycle cycles and then rotation symbols of random levels go ahead of
    the first superframe, so the design must find the symbol offset. sigma adds
    AWGN to every channel, or sigma_per_channel sets it channel by channel.
    """
    start = time.thread_time()
    rng = np.random.default_rng(seed)
    tx = transmit.LineTx(chmap)
    transmit.feed_random(tx, rng, superframes + 1)
    n = cycles_for(chmap, superframes) + 2
    bits, meta = tx.cycles(n)
    clean = line.map_bits(bits)
    noisy = clean.copy()
    per = dict(sigma_per_channel or {})
    if sigma is not None:
        for ch in channels(chmap):
            per.setdefault(ch, sigma)
    for k, (ch, s) in enumerate(sorted(per.items())):
        if s is None or s <= 0:
            continue
        sel = np.nonzero(meta["ch"] == ch)[0]
        noisy[sel] = channel.awgn(clean[sel], s, seed * 100 + 7 + k)
    if clean_markers:
        starts = np.nonzero(meta["sf_pos"] == 0)[0]
        noisy = channel.keep_clean(noisy, clean, starts, channel.marker_symbols())
    stim = LineStimulus(chmap, noisy, clean, meta, tx)
    stim = offset(stim, start_cycle, rotation, seed)
    CPU["line"] += time.thread_time() - start
    return stim


def offset(stim, start_cycle, rotation, seed):
    """Put start_cycle cycles and rotation symbols of random levels ahead of a line.

    The line is extended rather than cut, so its first marker is kept. Line
    cycle c of the model transmitter starts at symbol 160 (start_cycle + c) +
    rotation of the stimulus.
    """
    rng = np.random.default_rng(seed + 55)
    flat = stim.samples.reshape(-1, 4)
    lead = start_cycle * 160 + rotation
    levels = np.array([-96, -32, 32, 96], dtype=np.int8)
    pad = levels[rng.integers(0, 4, (lead, 4))]
    flat = np.concatenate([pad, flat])
    n = flat.shape[0] // 160
    stim.samples = np.ascontiguousarray(flat[:n * 160].reshape(n, 160, 4))
    stim.rotation = rotation
    stim.start_cycle = start_cycle
    stim.packed = line.pack_cycles(stim.samples)
    return stim


def gaps(n_valid, fraction, seed):
    """A per-clock valid pattern with about `fraction` idle clocks."""
    rng = np.random.default_rng(seed)
    pattern = []
    for _ in range(n_valid):
        while rng.random() < fraction:
            pattern.append(False)
        pattern.append(True)
    return pattern


def model_expect(samples, chmap, build, scale=0x20, sync=(4, 2, 3), resets=None,
                 max_packets=None):
    """Model packets of every channel; max_packets bounds each lock segment."""
    cfg = RxConfig(chmap=chmap, scale_x=scale, scale_y=scale, sync_thr=sync[0],
                   sync_lock=sync[1], sync_unlock=sync[2], chase=build.get("chase", True))
    start = time.thread_time()
    model = RxModel(cfg, max_packets=max_packets)
    results = model.run(samples, resets=resets)
    CPU["model"] += time.thread_time() - start
    return results, model


def client_block(stimulus, ch, sf, blk):
    """Client bytes the transmitter put into block blk of superframe sf."""
    log = stimulus.tx.client_row_log(ch)
    rows = log[sf * 3570 + blk * 510:sf * 3570 + (blk + 1) * 510]
    return b"".join(rows) if len(rows) == 510 else None


def residual_errors(stimulus, packets, ch):
    """Bit errors of model packets against the transmitted client data.

    The model counts superframes from the first marker it found, so the
    offset to the transmitter's count is taken as the one that explains the
    most packets.
    """
    best = None
    for offset in range(3):
        errors = 0
        exact = 0
        for p in packets:
            ref = client_block(stimulus, ch, p.sf + offset, p.blk)
            if ref is None or len(ref) != len(p.data):
                errors = None
                break
            diff = int.from_bytes(ref, "little") ^ int.from_bytes(p.data, "little")
            errors += bin(diff).count("1")
            exact += diff == 0
        if errors is not None and (best is None or exact > best[1]):
            best = (errors, exact)
    return None if best is None else best[0]


def unlimited_check(stimulus, chmap, build, results, sync=(4, 2, 3), max_packets=None):
    """Residual errors of the fixed program and of the unlimited decoder per channel.

    Returns {ch: (fixed errors, unlimited errors)}; the unlimited decoder must
    be error-free wherever the fixed program is.
    """
    cfg = RxConfig(chmap=chmap, sync_thr=sync[0], sync_lock=sync[1], sync_unlock=sync[2],
                   chase=build.get("chase", True), unlimited=True)
    unl = RxModel(cfg, max_packets=max_packets).run(stimulus.samples)
    out = {}
    for ch in results:
        n = len(results[ch].packets)
        out[ch] = (residual_errors(stimulus, results[ch].packets, ch),
                   residual_errors(stimulus, unl[ch].packets[:n], ch))
    return out
