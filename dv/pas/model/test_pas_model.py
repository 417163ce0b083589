# =============================================================================
# test_pas_model.py : transaction-level model self-checks
# =============================================================================

import pathlib
import random
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from pas_code import k_of, rank, unrank, weight_of  # noqa: E402
from pas_model import (ClientBeat, LineBeat, PasConfig, mask, packet_beats,  # noqa: E402
                       packet_bytes, rx_frame, tx_frame, tx_payload, unpack_blocks)

SEED = 20261221


def line_beats_of(frame):
    return [LineBeat(beat.tdata, beat.tlast) for beat in frame.beats]


def check_client_packet(config, frame, groups):
    total_bytes = -(-config.group_client_bits * groups // 8)
    assert len(frame.data) == total_bytes
    assert packet_bytes(frame.beats, config.group_bits) == frame.data
    assert [beat.tlast for beat in frame.beats] == [False] * (len(frame.beats) - 1) + [True]
    assert all(beat.tkeep == mask(config.beat_bytes) for beat in frame.beats[:-1])
    assert all(beat.tuser >> 1 == 0 for beat in frame.beats[:-1])


# -----------------------------------------------------------------------------
# Round trip
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("n,group_bits", [(128, 640), (16, 64), (32, 96)])
def test_round_trip_every_weight(n, group_bits):
    rng = random.Random(SEED + n)
    modes = [(w, False) for w in range(1, n // 2 + 1)] + [(n // 2, True), (1, True)]
    for w, bypass in modes:
        m = rng.choice([1, 2, 3, 7])
        config = PasConfig(n, group_bits, w, m, bypass)
        bits = rng.getrandbits(config.frame_bits)
        # bits past L m k in the last byte are ignored
        noise = rng.getrandbits(8 * config.frame_bytes - config.frame_bits) << config.frame_bits
        tx = tx_frame(config, tx_payload(config, bits | noise))

        assert len(tx.beats) == m and not tx.length_error
        assert [beat.tlast for beat in tx.beats] == [False] * (m - 1) + [True]
        assert all(beat.tuser == 0 for beat in tx.beats)
        assert tx.counters == {"TX_FRAMES": 1, "TX_GROUPS": m, "TX_LEN_ERR": 0}
        for beat in tx.beats:
            assert beat.tdata >> group_bits == 0
            for block in unpack_blocks(config, beat.tdata):
                assert bypass or weight_of(block) == w

        rx = rx_frame(config, line_beats_of(tx))
        check_client_packet(config, rx, m)
        assert int.from_bytes(rx.data, "little") == bits
        assert all(beat.tuser == 0 for beat in rx.beats)
        assert rx.counters == {"RX_FRAMES": 1, "RX_GROUPS": m, "RX_LEN_ERR": 0,
                               "RX_INVALID": 0, "RX_RANGE": 0, "RX_FLAGGED": 0}


def test_bit_order_first_group():
    config = PasConfig(128, 640, 1, 1, False)
    assert config.k == 7
    # index j holds client bits 7 j to 7 j + 6, bit 0 first
    bits = sum(j << (7 * j) for j in range(5))
    tx = tx_frame(config, tx_payload(config, bits))
    blocks = unpack_blocks(config, tx.beats[0].tdata)
    assert blocks == [unrank(j, 128, 1) for j in range(5)]
    assert blocks[0] == 1 and blocks[1] == 2

    bypass = PasConfig(128, 640, 32, 1, True)
    value = random.Random(SEED).getrandbits(640)
    assert tx_frame(bypass, tx_payload(bypass, value)).beats[0].tdata == value


def test_packet_beats_and_bytes():
    data = bytes(range(200))
    beats = packet_beats(data)
    assert len(beats) == 3 and beats[-1].tkeep == mask(40) and beats[-1].tlast
    assert packet_bytes(beats) == data
    with pytest.raises(ValueError):
        packet_bytes([ClientBeat(0, 0b110, True)])


# -----------------------------------------------------------------------------
# Length errors
# -----------------------------------------------------------------------------
def test_tx_short_packet_fills_zero():
    config = PasConfig(128, 640, 20, 4, False)
    bits = random.Random(1).getrandbits(config.frame_bits)
    data = bits.to_bytes(config.frame_bytes, "little")
    for cut in (1, 79, 80, 81, config.frame_bytes - 1):
        tx = tx_frame(config, packet_beats(data[:cut]))
        assert tx.length_error and len(tx.beats) == 4
        assert [beat.tuser for beat in tx.beats] == [0, 0, 0, 1]
        assert tx.counters["TX_LEN_ERR"] == 1 and tx.counters["TX_GROUPS"] == 4
        rx = rx_frame(config, line_beats_of(tx))
        assert int.from_bytes(rx.data, "little") == bits & mask(8 * cut)


def test_tx_long_packet_is_cut():
    config = PasConfig(128, 640, 20, 4, False)
    rng = random.Random(2)
    bits = rng.getrandbits(config.frame_bits)
    data = bits.to_bytes(config.frame_bytes, "little")
    for extra in (1, 40, 300):
        tx = tx_frame(config, packet_beats(data + bytes(rng.getrandbits(8) for _ in range(extra))))
        assert tx.length_error and tx.beats[-1].tuser == 1
        rx = rx_frame(config, line_beats_of(tx))
        assert int.from_bytes(rx.data, "little") == bits


def test_rx_short_and_long_packets():
    config = PasConfig(128, 640, 9, 5, False)
    rng = random.Random(3)
    bits = rng.getrandbits(config.frame_bits)
    tx = tx_frame(config, tx_payload(config, bits))
    beats = line_beats_of(tx)

    short = beats[:2]
    short[-1].tlast = True
    rx = rx_frame(config, short)
    assert rx.groups == 2 and rx.length_error
    check_client_packet(config, rx, 2)
    assert int.from_bytes(rx.data, "little") == bits & mask(2 * config.group_client_bits)
    assert rx.beats[-1].tuser == 0b10
    assert rx.counters["RX_GROUPS"] == 2 and rx.counters["RX_LEN_ERR"] == 1

    extra = [LineBeat(rng.getrandbits(640), False, 1) for _ in range(3)]
    long = [LineBeat(b.tdata) for b in beats] + extra
    long[-1].tlast = True
    rx = rx_frame(config, long)
    assert rx.groups == 5 and int.from_bytes(rx.data, "little") == bits
    assert rx.counters["RX_FLAGGED"] == 0 and rx.counters["RX_LEN_ERR"] == 1
    assert rx.beats[-1].tuser == 0b10


# -----------------------------------------------------------------------------
# Receive block checks
# -----------------------------------------------------------------------------
def test_rx_flags_and_counters():
    config = PasConfig(128, 640, 40, 3, False)
    k = config.k
    rng = random.Random(4)
    tx = tx_frame(config, tx_payload(config, rng.getrandbits(config.frame_bits)))
    beats = line_beats_of(tx)

    # group 0 lane 4 invalid, group 2 lane 0 out of range, group 1 flagged
    beats[0].tdata ^= 1 << (4 * 128 + 3)
    high = 1 << k
    block = unrank(high, 128, 40)
    assert rank(block, 128, 40) >= 1 << k
    beats[2].tdata = (beats[2].tdata & ~mask(128)) | block
    beats[1].tuser = 1

    rx = rx_frame(config, beats)
    assert rx.counters == {"RX_FRAMES": 1, "RX_GROUPS": 3, "RX_LEN_ERR": 0,
                           "RX_INVALID": 1, "RX_RANGE": 1, "RX_FLAGGED": 5}
    bits = int.from_bytes(rx.data, "little")
    assert (bits >> (4 * k)) & mask(k) == 0
    assert (bits >> (2 * 5 * k)) & mask(k) == 0
    # bad bits end at 1209, so beat 2 (bits 1280 to 1649) is clean
    assert [beat.tuser & 1 for beat in rx.beats] == [1, 1, 0]
    assert rx.beats[-1].tuser == 0b10


def test_rx_tuser0_per_beat():
    config = PasConfig(128, 640, 1, 8, False)
    k = k_of(128, 1)
    tx = tx_frame(config, tx_payload(config, 0))
    beats = line_beats_of(tx)
    beats[7].tdata = 0
    rx = rx_frame(config, beats)
    # 35 bits a group, 280 bits in one beat
    assert len(rx.beats) == 1 and rx.beats[0].tuser == 0b11
    assert rx.beats[0].tkeep == mask(35)
    assert rx.counters["RX_INVALID"] == 5 and k == 7

    wide = PasConfig(128, 640, 64, 3, False)
    tx = tx_frame(wide, tx_payload(wide, 0))
    beats = line_beats_of(tx)
    beats[2].tuser = 1
    rx = rx_frame(wide, beats)
    # 620 bits a group: group 2 holds bits 1240 to 1859
    assert [beat.tuser for beat in rx.beats] == [0, 1, 0b11]


def test_bypass_has_no_checks():
    config = PasConfig(128, 640, 5, 2, True)
    beats = [LineBeat(0), LineBeat(mask(640), True)]
    rx = rx_frame(config, beats)
    assert rx.counters["RX_INVALID"] == 0 and rx.counters["RX_RANGE"] == 0
    assert int.from_bytes(rx.data, "little") == mask(640) << 640
    assert len(rx.beats) == 2 and rx.beats[-1].tuser == 0


# -----------------------------------------------------------------------------
# Soft reset
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("bypass", [False, True])
def test_soft_reset_fill(bypass):
    config = PasConfig(128, 640, 7, 8, bypass)
    rng = random.Random(5)
    bits = rng.getrandbits(config.frame_bits)
    beats = tx_payload(config, bits)
    partial = [ClientBeat(beats[0].tdata, beats[0].tkeep)]

    tx = tx_frame(config, partial, complete=False, issued=1)
    fill = 0 if bypass else pack_fill(config)
    assert len(tx.beats) == 8 and not tx.length_error
    assert [beat.tdata for beat in tx.beats[1:]] == [fill] * 7
    assert [beat.tuser for beat in tx.beats] == [0] * 7 + [1]
    assert tx.counters == {"TX_FRAMES": 1, "TX_GROUPS": 8, "TX_LEN_ERR": 0}
    full = tx_frame(config, beats)
    assert tx.beats[0].tdata == full.beats[0].tdata

    assert tx_frame(config, partial, complete=False, issued=0).beats == []

    rx = rx_frame(config, line_beats_of(full)[:2], complete=False, issued=2)
    check_client_packet(config, rx, 8)
    assert int.from_bytes(rx.data, "little") == bits & mask(2 * config.group_client_bits)
    assert rx.beats[-1].tuser == 0b10
    assert all(beat.tuser & 1 == 0 for beat in rx.beats)
    assert rx.counters["RX_GROUPS"] == 8 and rx.counters["RX_LEN_ERR"] == 0


@pytest.mark.parametrize("w, m, nbytes, complete, error", [
    (1, 13, 20, True, True),
    (1, 13, 70, True, True),
    (1, 13, 57, True, False),
    (1, 13, 80, False, True),
    (7, 8, 160, False, False),
    (7, 8, 240, False, True),
])
def test_soft_reset_drops_packet(w, m, nbytes, complete, error):
    config = PasConfig(128, 640, w, m)
    rng = random.Random(SEED + nbytes)
    beats = packet_beats(bytes(rng.getrandbits(8) for _ in range(nbytes)))

    # a cut packet has no TLAST, so each of its beats is whole
    if not complete:
        beats[-1] = ClientBeat(beats[-1].tdata, mask(config.beat_bytes))

    tx = tx_frame(config, beats, complete=complete, issued=0)
    assert tx.beats == [] and tx.length_error == error
    assert tx.counters == {"TX_FRAMES": 0, "TX_GROUPS": 0, "TX_LEN_ERR": int(error)}
    assert tx.events == ({"TX_LEN_ERR"} if error else set())

    # counted once, whether or not the frame issued a group
    issued = tx_frame(config, beats, complete=complete, issued=1)
    assert issued.counters["TX_LEN_ERR"] == int(error) and issued.events == tx.events


def test_soft_reset_with_nothing_accepted():
    config = PasConfig(128, 640, 1, 13)
    for complete in (True, False):
        tx = tx_frame(config, [], complete=complete, issued=0)
        assert tx.counters == {"TX_FRAMES": 0, "TX_GROUPS": 0, "TX_LEN_ERR": 0} and not tx.events


def pack_fill(config):
    return sum(((1 << config.w) - 1) << (config.n * lane) for lane in range(config.lanes))


def test_config_limits():
    for bad in (dict(w=0), dict(w=65), dict(m=0), dict(m=4096), dict(n=100)):
        with pytest.raises(ValueError):
            PasConfig(**bad)
