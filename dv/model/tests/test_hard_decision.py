# =============================================================================
# test_hard_decision.py : hard-decision inner decoding of the build without Chase
# =============================================================================

import numpy as np

from asb_model import channel, hamming, line, receive, transmit
from asb_model.chain import RxConfig, RxModel


# -----------------------------------------------------------------------------
# Reference SEC-DED, one word at a time
# -----------------------------------------------------------------------------
def spec_columns():
    info = [v for v in range(256) if bin(v).count("1") >= 2][:119]
    return info + [1 << i for i in range(8)]


COLUMNS = spec_columns()


def spec_secded(word):
    """Decoded word and failure flag of one 128-bit word, by the decoding table."""
    syndrome = 0
    for t in range(127):
        if word[t]:
            syndrome ^= COLUMNS[t]
    odd = int(np.sum(word)) & 1
    out = word.copy()
    if syndrome == 0:
        if odd:
            out[127] ^= 1
        return out, False
    if not odd or syndrome not in COLUMNS:
        return word.copy(), True
    out[COLUMNS.index(syndrome)] ^= 1
    return out, False


def llr_words(words, rng, weak=None):
    magnitude = rng.integers(2, 16, words.shape)
    if weak is not None:
        magnitude[weak] = 1
    return np.where(words == 1, -magnitude, magnitude).astype(np.int64)


# -----------------------------------------------------------------------------
# Word level
# -----------------------------------------------------------------------------
def test_hard_decision_matches_table_on_random_errors():
    rng = np.random.default_rng(31)
    n = 4000
    info = rng.integers(0, 2, (n, 119)).astype(np.uint8)
    words = hamming.encode(info)
    errors = rng.integers(0, 4, n)
    for k in range(n):
        words[k, rng.choice(128, errors[k], replace=False)] ^= 1
    llr = llr_words(words, rng)
    out, changed = receive.chase(llr, enable=False)
    for k in range(n):
        want, fail = spec_secded(words[k])
        assert np.array_equal(out[k], want[:119]), f"word {k}, {errors[k]} errors"
        assert changed[k] == (0 if fail else int(np.count_nonzero(want != words[k])))


def test_every_single_error_corrected():
    rng = np.random.default_rng(32)
    info = rng.integers(0, 2, (128, 119)).astype(np.uint8)
    words = hamming.encode(info)
    words[np.arange(128), np.arange(128)] ^= 1
    out, changed = receive.chase(llr_words(words, rng), enable=False)
    assert np.array_equal(out, info)
    assert np.all(changed == 1)


def test_double_error_returns_hard_decision():
    # two weak errors: Chase finds the codeword, pattern 0 alone fails
    rng = np.random.default_rng(33)
    n = 500
    info = rng.integers(0, 2, (n, 119)).astype(np.uint8)
    words = hamming.encode(info)
    pairs = np.stack([rng.choice(128, 2, replace=False) for _ in range(n)])
    rows = np.repeat(np.arange(n), 2)
    words[rows, pairs.ravel()] ^= 1
    weak = np.zeros(words.shape, dtype=bool)
    weak[rows, pairs.ravel()] = True
    llr = llr_words(words, rng, weak)
    out, changed = receive.chase(llr, enable=False)
    assert np.array_equal(out, words[:, :119])
    assert not changed.any()
    soft, _ = receive.chase(llr)
    assert np.array_equal(soft, info)


# -----------------------------------------------------------------------------
# Receive chain
# -----------------------------------------------------------------------------
def test_chain_single_errors_corrected():
    """One hard error in every word: the chain without Chase delivers the
    transmitted client data and counts one changed bit per word.

    The errors keep full reliability, so Chase may prefer a farther codeword
    through the weak level labels, and only the hard-decision chain is checked.
    """
    rng = np.random.default_rng(34)
    tx = transmit.LineTx(0)
    transmit.feed_random(tx, rng, 4)
    bits, meta = tx.cycles(3 * 1530 + 2)
    samples = line.map_bits(bits)
    for c in range(samples.shape[0]):
        samples = channel.invert_bits(samples, c, 128 * np.arange(10) + rng.integers(0, 128, 10))
    model = RxModel(RxConfig(chmap=0, sync_lock=1, chase=False))
    result = model.run(samples)[0]
    reference = RxModel(RxConfig(chmap=0, sync_lock=1)).run(line.map_bits(bits))[0]
    assert len(result.packets) == len(reference.packets) > 0
    for got, want in zip(result.packets, reference.packets):
        assert got.data == want.data and not got.tuser
    live = int(np.count_nonzero(meta["sf_pos"][:3 * 1530] >= 0))
    assert result.stats[0]["prefec"] == 10 * live
