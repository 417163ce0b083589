# =============================================================================
# test_chain.py : transmit, receive front end and staircase self-tests
# =============================================================================

import numpy as np
import pytest

from asb_model import (bch, chain, channel, framing, hamming, line, params, receive,
                       scrambler, staircase, transmit)
from asb_model.chain import RxConfig, RxModel


# demapper
def test_demap_formula():
    v = np.array([96, 32, -32, -96, 0, 64, 65, 127, -128], dtype=np.int64)
    samples = np.zeros((9, 160, 4), dtype=np.int8)
    samples[:, 0, 0] = v
    llr = receive.demap(samples, 0x20, 0x20)[:, :2]
    f0 = np.where(np.abs(v) <= 64, v, 2 * v - 64 * np.sign(v))
    f1 = np.abs(v) - 64
    want0 = np.sign(f0) * np.minimum(15, (np.abs(f0) * 32 + 128) >> 8)
    want1 = np.sign(f1) * np.minimum(15, (np.abs(f1) * 32 + 128) >> 8)
    assert np.array_equal(llr[:, 0], want0) and np.array_equal(llr[:, 1], want1)
    # the Gray levels decide their own labels
    assert list(receive.hard(llr[:4]).reshape(-1)) == [0, 0, 0, 1, 1, 1, 1, 0]


def test_demap_rounds_half_away_from_zero_and_saturates():
    # f0 = v for |v| <= 64; scale 32 gives f / 8, so v = 4 is exactly one half
    samples = np.zeros((1, 160, 4), dtype=np.int8)
    samples[0, :6, 0] = [4, -4, 3, -3, 12, -12]
    samples[0, 6:8, 0] = [127, -128]
    llr = receive.demap(samples, 0x20, 0x20)[0]
    assert llr[0:48:8].tolist() == [1, -1, 0, 0, 2, -2]
    assert llr[48:64:8].tolist() == [15, -15]
    assert receive.demap(samples, 0xFF, 0xFF)[0, 0:48:8].tolist() == [4, -4, 3, -3, 12, -12]


def test_gray_levels_and_bit_order():
    # labels (0, 0), (0, 1), (1, 1), (1, 0) are +96, +32, -32, -96
    bits = np.zeros((1, 1280), dtype=np.uint8)
    bits[0, 8:16] = [0, 1, 1, 1, 1, 0, 0, 0]
    sym = line.map_bits(bits)[0]
    assert sym[0].tolist() == [96, 96, 96, 96]
    assert sym[1].tolist() == [32, -32, -96, 96]
    word = line.pack_cycles(sym[None])[0]
    assert (word >> 32) & 0xFF == 32 and (word >> 56) & 0xFF == 96
    assert (word >> 40) & 0xFF == 0xE0 and (word >> 48) & 0xFF == 0xA0


def test_demap_uses_polarization_scales():
    samples = np.zeros((1, 160, 4), dtype=np.int8)
    samples[0, 0] = [40, 40, 40, 40]
    llr = receive.demap(samples, 0x10, 0x80)[0, :8]
    assert llr[0] == (40 * 0x10 + 128) >> 8 and llr[4] == min(15, (40 * 0x80 + 128) >> 8)


# Chase
def test_chase_corrects_two_weak_errors():
    rng = np.random.default_rng(5)
    info = rng.integers(0, 2, (1, 119)).astype(np.uint8)
    word = hamming.encode(info)[0]
    llr = np.where(word == 1, -9, 9).astype(np.int64)
    llr[[3, 77]] = -llr[[3, 77]] // 9                   # two errors of reliability 1
    out, changed = receive.chase(llr[None, :])
    assert np.array_equal(out[0], info[0]) and changed[0] == 2
    out, _ = receive.chase(llr[None, :], enable=False)
    assert not np.array_equal(out[0], info[0])


def test_chase_ties():
    # {0, 1, 2, 127} is a codeword (h = 3, 5, 6). The zero word is received
    # with bits 0 and 2 in error. Bits 0 and 1 tie at reliability 1, so q0 = 0
    # and q1 = 1. Pattern 1 gives the zero word and pattern 2 the weight-4
    # word, both at metric 1 + 5, and the lower pattern wins.
    llr = np.full(128, 9)
    llr[[0, 1]] = [-1, 1]
    llr[[2, 127]] = [-5, 5]
    llr[[3, 4]] = 2
    out, changed = receive.chase(llr[None, :])
    assert not out.any() and changed[0] == 2
    # with bit 1 the least reliable, the weight-4 word has the lower metric
    llr[[0, 1]] = [-2, 1]
    llr[[3, 4]] = 3
    out, changed = receive.chase(llr[None, :])
    assert np.flatnonzero(out[0]).tolist() == [0, 1, 2] and changed[0] == 2


def test_chase_all_fail_returns_hard_decision():
    # y has odd parity and syndrome 0xF0; the four least reliable bits are
    # 119 to 122 (h = 1, 2, 4, 8), so every pattern leaves an odd syndrome
    # of 0xF0 to 0xFF, which is no column, or an even nonzero one
    word = np.zeros(128, dtype=np.uint8)
    word[123:128] = 1
    llr = np.where(word == 1, -9, 9)
    llr[119:123] = 1
    for enable in (True, False):
        out, changed = receive.chase(llr[None, :], enable=enable)
        assert not out.any() and changed[0] == 0


def test_chase_candidate_metric_counts_secded_bit():
    # pattern 0 corrects bit 50 (r = 3); pattern 1 flips q0 = 7 (r = 1) and
    # then needs bit 127 (r = 9), so the lower metric of pattern 0 wins
    info = np.zeros((1, 119), dtype=np.uint8)
    word = hamming.encode(info)[0]
    llr = np.where(word == 1, -9, 9)
    llr[50] = -3
    llr[[7, 8, 9, 10]] = [1, 2, 2, 2]
    out, changed = receive.chase(llr[None, :])
    assert not out.any() and changed[0] == 1


def test_chase_beats_hard_decision():
    rng = np.random.default_rng(6)
    n = 1500
    info = rng.integers(0, 2, (n, 10, 119)).astype(np.uint8)
    sym = line.map_bits(hamming.encode(info).reshape(n, 1280))
    llr = receive.demap(channel.awgn(sym, 13.0, 7), 0x80, 0x80).reshape(n, 10, 128)
    soft, _ = receive.chase(llr)
    hard, _ = receive.chase(llr, enable=False)
    assert np.mean(soft != info) < 0.5 * np.mean(hard != info)


# line format
def test_interleaver_round_trip_and_overhead_place():
    rng = np.random.default_rng(8)
    groups = rng.integers(0, 2, (3, 7, 510)).astype(np.uint8)
    assert np.array_equal(line.deinterleave(line.interleave(groups)), groups)
    # marker bit j of word 0 lands at row j / 16, column 30 (j % 16)
    info = np.zeros((1, 3, 10, 119), dtype=np.uint8)
    info[0, 0, 0, :64] = framing.MARKER_BITS
    info[0, 0, 1, :64] = 1
    g = line.deinterleave(info)[0]
    assert np.array_equal(g[framing.OH_ROW, framing.OH_COL_MARKER], framing.MARKER_BITS)
    assert g[framing.OH_ROW, framing.OH_COL_DESC].all()
    # position p = 30 j + w: 3,359 is the last information column, 3,360 and
    # 3,569 the first and last parity columns
    for j, w, row, col in ((111, 29, 6, 479), (112, 0, 0, 480), (118, 29, 6, 509),
                           (16, 3, 1, 3)):
        info = np.zeros((1, 3, 10, 119), dtype=np.uint8)
        info[0, w // 10, w % 10, j] = 1
        assert np.argwhere(line.deinterleave(info)[0]).tolist() == [[row, col]]


def test_marker_uncoded_in_first_symbols():
    rng = np.random.default_rng(9)
    lt = transmit.LineTx(params.MAP_2X200)
    transmit.feed_random(lt, rng, 1)
    bits, meta = lt.cycles(4)
    assert meta["sf_pos"][0] == 0 and meta["ch"][1] == 1
    assert np.array_equal(bits[0, :64], framing.MARKER_BITS)
    assert np.array_equal(bits[1, 128:192], framing.descriptor_bits(params.MAP_2X200, 1))
    assert framing.descriptor_decode(bits[1, 128:192]) == (True, 1, 1)


def test_descriptor_vote_tie_is_invalid():
    bits = framing.descriptor_bits(3, 2).copy()
    # eight copies of field 0 voting each way
    bits[0::8][:4] ^= 1
    bits[4::8][:4] ^= 1
    assert framing.descriptor_decode(bits)[0] is False
    bits = framing.descriptor_bits(3, 2).copy()
    bits[0::8][:3] ^= 1
    bits[4::8][:4] ^= 1
    assert framing.descriptor_decode(bits) == (True, 3, 2)


def test_calendar_and_superframe_starts():
    lt = transmit.LineTx(params.MAP_1X400)
    transmit.feed_random(lt, np.random.default_rng(1), 3)
    _, meta = lt.cycles(2 * params.SF_TICKS + 1)
    starts = np.nonzero(meta["sf_pos"] == 0)[0]
    assert list(starts % 4) == [0, 2, 0]
    lt = transmit.LineTx(params.MAP_1X200_2X100)
    _, meta = lt.cycles(12)
    assert meta["ch"].tolist() == [0, 1, 0, 2] * 3


def test_staircase_encoder_rows_are_codewords():
    rng = np.random.default_rng(10)
    prev = rng.integers(0, 2, (510, 510)).astype(np.uint8)
    info = rng.integers(0, 2, (510, 480)).astype(np.uint8)
    block = transmit.staircase_encode(prev, info)
    assert np.all(bch.group_syndromes(prev, block) == 0)


def test_emission_schedule():
    sched = chain.emission_schedule()
    rows = [r for tick in sched for r in tick]
    assert rows == list(range(params.SF_ROWS))
    assert all(len(t) <= 3 for t in sched)
    assert all(len({r // 510 for r in t}) <= 1 for t in sched)
    events = chain.block_event_ticks()
    assert events[-1] == 1531 and events[0] == 219


# end to end
def _line(chmap, superframes, seed):
    rng = np.random.default_rng(seed)
    lt = transmit.LineTx(chmap)
    transmit.feed_random(lt, rng, superframes + 1)
    per_channel = params.SLOTS // min(params.weight(chmap, c) for c in params.channels(chmap))
    bits, meta = lt.cycles(params.SF_TICKS * superframes * per_channel)
    return lt, bits


def _check_packets(lt, result, sf_offset, allow_tuser=False):
    log = lt.client_row_log(result.ch)
    assert result.packets
    for p in result.packets:
        s = p.sf + sf_offset
        rows = log[s * 3570 + p.blk * 510:s * 3570 + (p.blk + 1) * 510]
        assert b"".join(rows) == p.data, (result.ch, p.sf, p.blk)
        assert allow_tuser or not p.tuser
        assert len(p.data) == (30584 if p.blk == 0 else 30600)


@pytest.mark.parametrize("chmap, superframes", [(0, 4), (3, 3)])
def test_noiseless_round_trip_with_rotation(chmap, superframes):
    lt, bits = _line(chmap, superframes, 20 + chmap)
    sym = line.map_bits(bits)
    flat = sym.reshape(-1, 4)[53:]
    n = flat.shape[0] // 160
    rx = flat[:n * 160].reshape(n, 160, 4)
    res = RxModel(RxConfig(chmap=chmap, sync_lock=1)).run(rx)
    for ch in params.channels(chmap):
        assert [e.kind for e in res[ch].events][:1] == ["lock"]
        # the cut start hides only channel 0's first marker
        _check_packets(lt, res[ch], 1 if ch == 0 else 0)


def test_staircase_moderate_ber_zero_residual():
    rng = np.random.default_rng(12)
    prev = staircase.zero_block()
    blocks = []
    for _ in range(16):
        b = transmit.staircase_encode(prev, rng.integers(0, 2, (510, 480)).astype(np.uint8))
        blocks.append(b)
        prev = b
    dec = staircase.StaircaseDecoder(check_invariant=True)
    unl = staircase.StaircaseDecoder(unlimited=True)
    for k, b in enumerate(blocks):
        rx = b ^ (rng.random(b.shape) < 2.5e-3).astype(np.uint8)
        for d in (dec, unl):
            e = d.push_block(rx)
            if e is not None and e.index >= 3:
                assert np.array_equal(e.bits, blocks[e.index]) and not e.uncorrectable
    assert dec.stats["accepted"] > 1000


def test_lock_machine_hysteresis():
    cfg = RxConfig(sync_lock=2, sync_unlock=3)
    n = 12 * params.SF_TICKS
    match = np.zeros(n, dtype=bool)
    sf = [s * params.SF_TICKS + 100 for s in range(12)]
    for s in (0, 1, 2, 4, 5, 8, 9, 10, 11):
        match[sf[s]] = True
    events, segments = chain.lock_machine(match, cfg)
    kinds = [(e.kind, (e.tick - 100) // params.SF_TICKS) for e in events]
    # presync at 0, lock at 1; misses at 3, 6, 7 but 4, 5 clear the count;
    # 6, 7 and a third miss would be needed; lock is held
    assert kinds[:2] == [("presync", 0), ("lock", 1)]
    assert segments[0] == (sf[1], None)
    match[sf[8]] = False
    events, segments = chain.lock_machine(match, cfg)
    assert ("lof", 8) in [(e.kind, (e.tick - 100) // params.SF_TICKS) for e in events]
    assert segments[0] == (sf[1], sf[8])


def test_lock_machine_soft_reset():
    cfg = RxConfig(sync_lock=2, sync_unlock=3)
    n = 10 * params.SF_TICKS
    match = np.zeros(n, dtype=bool)
    match[[s * params.SF_TICKS + 7 for s in range(10)]] = True
    reset = (3 * params.SF_TICKS + 700, 3 * params.SF_TICKS + 900)
    events, segments = chain.lock_machine(match, cfg, resets=[reset])
    kinds = [(e.kind, e.tick) for e in events]
    assert kinds[2] == ("reset", reset[0])
    assert segments == [(params.SF_TICKS + 7, reset[0]), (5 * params.SF_TICKS + 7, None)]


def test_sync_zero_counts_as_one():
    cfg = RxConfig(sync_lock=0, sync_unlock=0)
    match = np.zeros(3 * params.SF_TICKS, dtype=bool)
    match[5] = True
    events, segments = chain.lock_machine(match, cfg)
    assert [e.kind for e in events] == ["lock", "lof"]
    assert segments == [(5, 5 + params.SF_TICKS)]


def test_packet_beats():
    rng = np.random.default_rng(13)
    for blk, last in ((0, 24), (1, 40)):
        block = rng.integers(0, 2, (510, 510)).astype(np.uint8)
        packet = chain.ExpectedPacket(ch=2, data=framing.block_packet(block, blk), tuser=True,
                                      segment=0, index=blk + 7, sf=1, blk=blk)
        beats = chain.expected_beats(packet)
        assert len(beats) == 192
        assert [k for _, k, _ in beats] == [160] * 191 + [last]
        assert [end for *_, end in beats] == [False] * 191 + [True]
        # packet bit q is bit q % 1280 of beat q / 1280, low bit of a byte first
        bits = framing.bytes_to_bits(b"".join(d for d, _, _ in beats))
        clear = block[:, :480] ^ scrambler.table()[blk * 510:(blk + 1) * 510]
        assert np.array_equal(bits, clear[framing.CLIENT_MASK[blk]])


def test_packet_latency_matches_specification():
    # first and last beat of the specification's end-to-end latency table
    first = {4: (1566, 1569, 1568, 1568, 1567, 1567, 1567),
             2: (3099, 3105, 3103, 3103, 3101, 3101, 3101),
             1: (6165, 6177, 6173, 6173, 6169, 6169, 6169)}
    last = {4: (1784, 1786, 1786, 1785, 1785, 1785, 1784),
            2: (3535, 3539, 3539, 3537, 3537, 3537, 3535),
            1: (7037, 7045, 7045, 7041, 7041, 7041, 7037)}
    for weight in first:
        assert chain.packet_latency(weight) == (first[weight], last[weight])
