# =============================================================================
# test_staircase.py : decode program of the staircase decoder
# =============================================================================

import numpy as np

from asb_model import bch, params, staircase, transmit
from asb_model.staircase import StaircaseDecoder

P = bch.POS_SYN


class LoggingDecoder(StaircaseDecoder):
    """Decoder that records every group decode as (event, pass, role, group)."""

    def restart(self):
        super().restart()
        self.log = []

    def _decode_group(self, j, role):
        self.log.append((self.newest, self.pass_no, role, j))
        return super()._decode_group(j, role)


def zero_chain(decoder, blocks):
    for _ in range(blocks):
        decoder.push_block(staircase.zero_block())


def error_blocks(rng, count, rate):
    return [(rng.random((params.BLK_ROWS, params.ROW_BITS)) < rate).astype(np.uint8)
            for _ in range(count)]


# ---------------------------------------------------------------------------
# Program
# ---------------------------------------------------------------------------
def test_three_passes_in_group_order():
    dec = LoggingDecoder()
    for block in error_blocks(np.random.default_rng(1), 9, 2e-3):
        dec.push_block(block)
    order = (("G1", 4), ("G3", 2), ("G5", 0), ("G2", 3), ("G4", 1))
    for k in range(9):
        want = [(k, p, role, k - d) for p in range(3) for role, d in order if k - d >= 1]
        assert [entry for entry in dec.log if entry[0] == k] == want


def test_zero_syndrome_skip_and_single_error():
    dec = StaircaseDecoder(check_invariant=True)
    zero_chain(dec, 3)
    assert dec.stats["decodes"] == 0 and dec.stats["issue_cycles"] == 0
    block = staircase.zero_block()
    block[10, 20] = 1
    dec.push_block(block)
    # G(3) codeword 10 issues once, in one issue cycle, and corrects the bit
    assert dec.stats["decodes"] == 1 and dec.stats["issue_cycles"] == 1
    assert dec.stats["flips"] == 1 and not dec.blocks[3].any()
    zero_chain(dec, 3)
    assert dec.stats["decodes"] == 1
    exits = [dec.push_block(staircase.zero_block()) for _ in range(4)]
    assert exits[2].index == 3 and not exits[2].bits.any() and exits[2].toggles == 1


def test_issue_cycles_follow_lanes():
    dec = StaircaseDecoder()
    zero_chain(dec, 3)
    block = staircase.zero_block()
    # codewords 0, 48, 96 share lane 0 and codeword 1 is in lane 1: three cycles
    block[[0, 48, 96, 1], 5] = 1
    dec.push_block(block)
    assert dec.stats["decodes"] == 4 and dec.stats["issue_cycles"] == 3


# ---------------------------------------------------------------------------
# Snapshot rule
# ---------------------------------------------------------------------------
def _window():
    # after eight events: G5 = G(7), G1 = G(3), FROZEN = G(2)
    dec = StaircaseDecoder()
    zero_chain(dec, 8)
    assert sorted(dec.syn) == [2, 3, 4, 5, 6, 7]
    return dec


def test_g1_rejected_against_zero_frozen_codeword():
    dec = _window()
    dec.syn[3][40] = P[100]                 # one error at bit 100 of G(3) codeword 40
    dec._decode_group(3, "G1")
    assert dec.stats["rejected"] == 1 and dec.cover["reject_g1"] == 1
    assert dec.syn[3][40] == P[100] and not dec.blocks[2].any() and not dec.syn[2].any()

    dec.syn[2][100] = 12345                 # FROZEN codeword nonzero: accepted
    dec._decode_group(3, "G1")
    assert dec.stats["accepted"] == 1 and dec.syn[3][40] == 0
    assert dec.blocks[2][100, 40] == 1 and dec.syn[2][100] == 12345 ^ P[510 + 40]


def test_g1_row_half_not_subject_to_rule():
    dec = _window()
    dec.syn[3][40] = P[600]
    dec._decode_group(3, "G1")
    assert dec.stats["accepted"] == 1 and dec.blocks[3][40, 90] == 1
    assert dec.syn[4][90] == P[40]


def test_g2_rejected_against_zero_g1_codeword_and_g3_not():
    dec = _window()
    dec.syn[4][7] = P[200]
    dec._decode_group(4, "G2")
    assert dec.stats["rejected"] == 1 and dec.cover["reject_g2"] == 1 and dec.syn[4][7]
    dec.syn[5][7] = P[200]
    dec._decode_group(5, "G3")
    assert dec.stats["accepted"] == 1 and dec.blocks[4][200, 7] == 1
    assert dec.syn[4][200] == P[510 + 7]


def test_snapshot_taken_when_group_starts():
    # codeword 30 clears FROZEN codeword 100, and codeword 31 still sees
    # the nonzero flag of the snapshot
    dec = _window()
    dec.syn[2][100] = P[510 + 30]
    dec.syn[3][30] = P[100]
    dec.syn[3][31] = P[100]
    dec._decode_group(3, "G1")
    assert dec.stats["accepted"] == 2 and dec.stats["rejected"] == 0
    assert dec.syn[2][100] == P[510 + 31]
    assert dec.blocks[2][100, 30] == 1 and dec.blocks[2][100, 31] == 1


def test_failed_decode_changes_nothing():
    dec = _window()
    s1 = 5
    s5 = int(bch.gf.power(s1, 5)) ^ 1
    syn = (s5 << 20) | (int(bch.gf.power(s1, 3)) << 10) | s1
    dec.syn[5][9] = syn
    dec._decode_group(5, "G3")
    assert dec.stats["failed"] == 1 and dec.syn[5][9] == syn
    assert not any(b.any() for b in dec.blocks.values())


# ---------------------------------------------------------------------------
# Restart and exit
# ---------------------------------------------------------------------------
def test_restart_rule():
    dec = LoggingDecoder(check_invariant=True)
    block = staircase.zero_block()
    block[5, 7] = 1                         # in G(0) and in G(1) codeword 7
    dec.push_block(block)
    assert dec.syn[0][5] == P[510 + 7] and dec.stats["decodes"] == 0
    exits = [dec.push_block(staircase.zero_block()) for _ in range(8)]
    assert all(j != 0 for *_, j in dec.log)
    exits = [e for e in exits if e is not None]
    assert [e.index for e in exits] == [0, 1, 2]
    assert [e.deliver for e in exits] == [False, False, True]
    # G(1) corrected the bit of B(0) before it left
    assert not exits[0].bits.any() and exits[0].toggles == 1
    # CORR leaves out the blocks that are read out but not delivered
    assert exits[0].corrected_rows().sum() == 0
    assert np.array_equal(exits[2].corrected_rows(), exits[2].row_toggles)


def test_stall_pattern_flags_blocks():
    rows, cols = [137, 260, 323, 431], [7, 83, 311, 389]
    rng = np.random.default_rng(2)
    sent = []
    prev = staircase.zero_block()
    for _ in range(12):
        prev = transmit.staircase_encode(prev, rng.integers(0, 2, (510, 480)).astype(np.uint8))
        sent.append(prev)
    dec = StaircaseDecoder(check_invariant=True)
    exits = {}
    for k, block in enumerate(sent):
        rx = block.copy()
        if k == 3:
            rx[np.ix_(rows, cols)] ^= 1
        out = dec.push_block(rx)
        if out is not None:
            exits[out.index] = out
    # every codeword of the square holds four errors and fails
    assert dec.stats["failed"] > 0 and dec.stats["accepted"] == 0
    assert exits[3].uncorrectable and np.count_nonzero(exits[3].bits != sent[3]) == 16
    # B(2) and B(4) share G(3) and G(4) with B(3), so they leave flagged but clean
    for j in (2, 4):
        assert exits[j].uncorrectable and np.array_equal(exits[j].bits, sent[j])
    assert not exits[5].uncorrectable and np.array_equal(exits[5].bits, sent[5])
