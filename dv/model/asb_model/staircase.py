# =============================================================================
# staircase.py : syndrome-domain staircase decoder of one channel
# =============================================================================

import hashlib

import numpy as np

from . import bch
from .params import BLK_ROWS, PASSES, POOL_LANES, ROW_BITS

# program order within one pass, as distances back from the newest group G5
ROLE_DIST = {"G1": 4, "G3": 2, "G5": 0, "G2": 3, "G4": 1}
PASS_ORDER = ("G1", "G3", "G5", "G2", "G4")

# guard of the unlimited decoder, counted when reached
MAX_PASSES = 64


class ExitBlock:
    """A block read out of the window."""

    __slots__ = ("index", "bits", "uncorrectable", "deliver", "toggles", "row_toggles")

    def __init__(self, index, bits, uncorrectable, deliver, toggles, row_toggles=None):
        self.index = index
        self.bits = bits
        self.uncorrectable = uncorrectable
        self.deliver = deliver
        self.toggles = toggles
        self.row_toggles = row_toggles

    def corrected_rows(self):
        """Bits that CORR adds for each row as it is read out.

        CORR counts the toggles of delivered blocks only, so B(0) and B(1)
        after a restart add nothing although they are read out.
        """
        if self.deliver:
            return self.row_toggles
        return np.zeros_like(self.row_toggles)


class StaircaseDecoder:
    """Staircase decoding of one channel's chain from a restart.

    push_block() performs the block event of the arriving block, runs the
    program of the following block interval and returns the block that
    leaves the window at that event, if any. A block pushed with
    program=False only gives its exit block and its syndromes, for the
    block event that a stopped chain never reaches. With unlimited=True the program
    repeats passes until the state at the end of a pass has been seen before,
    which is a fixed point or, counted in stats["cycles"], a longer cycle.
    """

    def __init__(self, passes=PASSES, unlimited=False, check_invariant=False):
        self.passes = passes
        self.unlimited = unlimited
        self.check_invariant = check_invariant
        self.restart()

    def restart(self):
        self.blocks = {}          # j -> corrected bits (510, 510)
        self.raw = {}             # j -> arrival bits
        self.syn = {}             # j -> packed syndromes (510,)
        self.newest = -1
        self.flip_count = {}      # j -> number of flips per bit (510, 510)
        self.pass_no = 0
        self.stats = {"decodes": 0, "accepted": 0, "failed": 0, "rejected": 0,
                      "flips": 0, "issue_cycles": 0, "last_pass_flips": 0,
                      "passes_used": 0, "no_convergence": 0, "cycles": 0,
                      "pass_flips": [0] * self.passes}
        # cover points of the test plan
        self.cover = {"reject_g1": 0, "reject_g2": 0, "tail_flip": 0,
                      "tail_flip_last_pass": 0, "double_flip": 0, "three_errors": 0,
                      "frozen_update": 0, "fin_update": 0, "exit_uncorrectable": 0}

    # ------------------------------------------------------------------
    def push_block(self, block, program=True):
        k = self.newest + 1
        block = np.array(block, dtype=np.uint8)
        self.raw[k] = block.copy()
        self.blocks[k] = block
        self.flip_count[k] = np.zeros(block.shape, dtype=np.uint16)
        self.syn[k] = bch.group_syndromes(self.blocks.get(k - 1), block)

        # the exiting block at this event is B(k - 6)
        exit_block = None
        j = k - 6
        if j >= 0:
            flag = bool(np.any(self.syn[j] != 0) or np.any(self.syn[j + 1] != 0))
            bits = self.blocks[j]
            row_toggles = np.count_nonzero(bits != self.raw[j], axis=1)
            exit_block = ExitBlock(j, bits, flag, j >= 2, int(row_toggles.sum()), row_toggles)
            if j >= 2:
                self.cover["double_flip"] += int(np.count_nonzero(self.flip_count[j] >= 2))
                self.cover["exit_uncorrectable"] += int(flag)
            del self.blocks[j], self.raw[j], self.syn[j], self.flip_count[j]
        self.newest = k
        if program:
            self._program(k)
        if self.check_invariant:
            self.verify_syndromes()
        return exit_block

    # ------------------------------------------------------------------
    def _program(self, k):
        passes = 0
        previous = self._state_key() if self.unlimited else None
        seen = {previous}
        while True:
            changed = 0
            self.pass_no = passes
            for role in PASS_ORDER:
                j = k - ROLE_DIST[role]
                if j < 1:
                    continue
                changed += self._decode_group(j, role)
            passes += 1
            self.stats["last_pass_flips"] = changed
            pass_flips = self.stats["pass_flips"]
            if len(pass_flips) < passes:
                pass_flips.append(0)
            pass_flips[passes - 1] += changed
            if not self.unlimited:
                if passes >= self.passes:
                    break
                continue

            # A miscorrection of G5 into B(n-1) is undone by G4 in the same
            # pass, so flips alone never settle. Stop at the first pass whose
            # end state was seen before.
            if changed == 0:
                break
            key = self._state_key()
            if key in seen:
                if key != previous:
                    self.stats["cycles"] += 1
                break
            if passes >= MAX_PASSES:
                self.stats["no_convergence"] += 1
                break
            seen.add(key)
            previous = key
        self.stats["passes_used"] = max(self.stats["passes_used"], passes)

    def _state_key(self):
        digest = hashlib.blake2b(digest_size=16)
        for j in sorted(self.syn):
            digest.update(self.syn[j].tobytes())
        for j in sorted(self.blocks):
            digest.update(self.blocks[j].tobytes())
        return digest.digest()

    def _decode_group(self, j, role):
        syn = self.syn[j]
        issue = np.flatnonzero(syn)
        if not issue.size:
            return 0
        self.stats["issue_cycles"] += int(np.bincount(issue % POOL_LANES).max())
        status, positions = bch.decode(syn[issue])
        self.stats["decodes"] += issue.size
        self.stats["failed"] += int(np.count_nonzero(status < 0))
        accepted = status == 1

        # snapshot rule of G1 against FROZEN and of G2 against G1
        if role in ("G1", "G2") and (j - 1) in self.syn:
            zero = self.syn[j - 1] == 0
            low = (positions >= 0) & (positions < ROW_BITS)
            crossing_zero = low & zero[np.where(low, positions, 0)]
            rejected = accepted & crossing_zero.any(axis=1)
            accepted &= ~rejected
            count = int(np.count_nonzero(rejected))
            self.stats["rejected"] += count
            self.cover["reject_g1" if role == "G1" else "reject_g2"] += count
        self.stats["accepted"] += int(np.count_nonzero(accepted))
        if not accepted.any():
            return 0

        words = issue[accepted]
        found = positions[accepted]
        self.cover["three_errors"] += int(np.count_nonzero(found[:, 2] >= 0))
        if role == "G1":
            tail = int(np.count_nonzero(((found >= 0) & (found < ROW_BITS)).any(axis=1)))
            self.cover["tail_flip"] += tail
            if self.pass_no == self.passes - 1:
                self.cover["tail_flip_last_pass"] += tail
        syn[words] = 0

        # one flip per error; every bit of the group belongs to one codeword
        row, slot = np.nonzero(found >= 0)
        word = words[row]
        index = found[row, slot]
        high = index >= ROW_BITS
        self._flip_rows(j, word[high], index[high] - ROW_BITS)
        self._flip_columns(j, word[~high], index[~high])
        flips = int(index.size)
        self.stats["flips"] += flips
        return flips

    def _flip_rows(self, j, row, col):
        """Flips in the row half of G(j): bits of B(j), crossings into G(j+1)."""
        if not row.size:
            return
        self.blocks[j][row, col] ^= 1
        self.flip_count[j][row, col] += 1
        if (j + 1) in self.syn:
            np.bitwise_xor.at(self.syn[j + 1], col, bch.POS_SYN[row])
        else:
            self.cover["fin_update"] += int(row.size)

    def _flip_columns(self, j, word, index):
        """Flips in the column half of G(j): bits of B(j-1), crossings into G(j-1)."""
        if not word.size:
            return
        self.blocks[j - 1][index, word] ^= 1
        self.flip_count[j - 1][index, word] += 1
        if (j - 1) in self.syn:
            np.bitwise_xor.at(self.syn[j - 1], index, bch.POS_SYN[ROW_BITS + word])
        if j - 1 == self.newest - 5:
            self.cover["frozen_update"] += int(word.size)

    # ------------------------------------------------------------------
    def verify_syndromes(self):
        """Syndromes equal those recomputed from the stored bits."""
        for j, syn in self.syn.items():
            prev = self.blocks.get(j - 1)
            if j - 1 >= 0 and prev is None:
                continue
            again = bch.group_syndromes(prev if j >= 1 else None, self.blocks[j])
            assert np.array_equal(again, syn), f"syndrome invariant broken in G({j})"


def decode_chain(blocks, passes=PASSES, unlimited=False):
    """Decode a list of blocks from a restart; returns the exit blocks in order."""
    dec = StaircaseDecoder(passes=passes, unlimited=unlimited)
    out = []
    for b in blocks:
        e = dec.push_block(b)
        if e is not None:
            out.append(e)
    return out, dec


def zero_block():
    return np.zeros((BLK_ROWS, ROW_BITS), dtype=np.uint8)
