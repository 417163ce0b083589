# =============================================================================
# test_pas_tx_in.py : transmit length errors across soft resets
# =============================================================================

import logging
import os
import random
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))

from pas_unit import CLOCK_PS, RESET_CYCLES, Variant, build_and_run, variant_from_env  # noqa: E402

from pas_code import k_of  # noqa: E402

SEED = 20261223
VARIANTS = {
    "n16": Variant("n16", 16, 5, 2),
    "n128": Variant("n128", 128, 5, 2),
}
RANDOM_CYCLES = {"n16": 40_000, "n128": 30_000}

log = logging.getLogger("cocotb.pas_tx_in")


# -----------------------------------------------------------------------------
# Reference rule
# -----------------------------------------------------------------------------
def frame_bytes(variant, weight, groups, bypass):
    k = variant.n if bypass else k_of(variant.n, weight)
    return -(-variant.lanes * groups * k // 8)


@dataclass
class Config:
    weight: int = 32
    groups: int = 1
    bypass: bool = False


@dataclass
class Beat:
    nbytes: int
    last: bool


class LengthRule:
    """Packets of wrong length among the accepted beats, each once.

    A packet is long once a beat that is not its last brings its byte count to
    B or more, and has the wrong length if its last beat leaves the count other
    than B. A packet cut by a soft reset before either is not counted.
    """

    def __init__(self, variant):
        self.variant = variant
        self.errors = 0
        self.packets = 0
        self.limit = None
        self.count = 0
        self.flagged = False

    def accept(self, beat, config):
        if self.limit is None:
            self.limit = frame_bytes(self.variant, config.weight, config.groups, config.bypass)
            self.count = 0
            self.flagged = False
        self.count += beat.nbytes
        wrong = (self.count != self.limit) if beat.last else (self.count >= self.limit)
        if wrong and not self.flagged:
            self.errors += 1
            self.flagged = True
        if beat.last:
            self.packets += 1
            self.limit = None

    def cut(self):
        self.limit = None


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    """Drives the intake at the falling edge and reads TREADY once the inputs
    have settled, so the handshake of each rising edge is known to the bench.
    The output FIFO is a count of groups that returns one credit a cycle while
    the line is open."""

    def __init__(self, dut, variant, rng):
        self.dut = dut
        self.variant = variant
        self.rng = rng
        self.bytes = variant.n * variant.lanes // 8
        self.rule = LengthRule(variant)
        self.config = Config(weight=variant.n // 4)
        self.soft_reset = False
        self.line_open = True
        self.credit_rate = 1.0
        self.stored = 0
        self.events = 0
        self.cleared = False
        self.clear_checks = 0
        self.cycle = 0
        self.beats = []
        self.presented = None
        self.ready = False
        self.gap_rate = 0.0

    async def start(self):
        d = self.dut
        d.i_rst_n.value = 0
        d.i_tvalid.value = 0
        d.i_tdata.value = 0
        d.i_tkeep.value = 0
        d.i_tlast.value = 0
        d.i_credit.value = 0
        d.i_enable.value = 1
        self.drive_config()

        # the reset settles before the first edge of this test's clock
        await Timer(1, unit="ns")
        Clock(d.i_clk, CLOCK_PS, unit="ps").start()
        for _ in range(RESET_CYCLES):
            await FallingEdge(d.i_clk)
        d.i_rst_n.value = 1

    def drive_config(self):
        d, c = self.dut, self.config
        d.i_soft_reset.value = int(self.soft_reset)
        d.i_bypass.value = int(c.bypass)
        d.i_weight.value = c.weight
        d.i_frame_groups.value = c.groups
        d.i_k.value = self.variant.n if c.bypass else k_of(self.variant.n, c.weight)

    def push(self, nbytes):
        """Queues a packet of nbytes, full beats then its TLAST beat."""
        beats = []
        while nbytes > self.bytes:
            beats.append(Beat(self.bytes, False))
            nbytes -= self.bytes
        beats.append(Beat(nbytes, True))
        self.beats.extend(beats)

    def cut(self):
        """Drops the rest of the packet in flight, as its source must."""
        if self.presented is not None:
            in_packet = not self.presented.last
        else:
            in_packet = self.rule.limit is not None
        while in_packet and self.beats:
            in_packet = not self.beats.pop(0).last
        self.presented = None
        self.rule.cut()

    async def step(self):
        d = self.dut
        await FallingEdge(d.i_clk)
        self.cycle += 1

        # outputs of the last rising edge
        self.events += int(d.o_evt_len_error.value)
        self.stored += int(d.o_valid.value)
        self.cleared = bool(int(d.o_cleared.value))
        if self.cleared:
            self.check_counted("path cleared")

        # handshake at that edge
        if self.presented is not None and self.ready:
            self.rule.accept(self.presented, self.config)
            self.presented = None

        # credits
        credit = self.line_open and self.stored > 0 and self.rng.random() < self.credit_rate
        d.i_credit.value = int(credit)
        self.stored -= int(credit)

    def present(self):
        """Inputs for the next edge."""
        d = self.dut
        if self.presented is None and self.beats and not self.soft_reset \
                and self.rng.random() >= self.gap_rate:
            self.presented = self.beats.pop(0)
            beat = self.presented
            d.i_tdata.value = self.rng.getrandbits(self.variant.n * self.variant.lanes)
            d.i_tkeep.value = (1 << beat.nbytes) - 1 if beat.last else self.rng.getrandbits(self.bytes)
            d.i_tlast.value = int(beat.last)
        d.i_tvalid.value = int(self.presented is not None)
        self.drive_config()

    async def cycle_end(self):
        """TREADY once the inputs of the cycle have settled."""
        await Timer(1, unit="ps")
        self.ready = bool(int(self.dut.o_tready.value))

    async def run(self, cycles=1, each=None):
        for _ in range(cycles):
            await self.step()
            if each is not None:
                each()
            self.present()
            await self.cycle_end()

    def check_counted(self, where):
        self.clear_checks += 1
        if self.events != self.rule.errors:
            raise AssertionError(f"cycle {self.cycle}, {where}: {self.events} length error events, "
                                 f"{self.rule.errors} packets of wrong length accepted")

    async def soft_reset_cycle(self, hold_after=0, open_after=0):
        """Sets SOFT_RESET, opens the line after open_after cycles, waits for
        the path to clear and holds the bit hold_after cycles more."""
        await self.step()
        self.soft_reset = True
        self.cut()
        self.present()
        await self.cycle_end()
        waited = 0
        limit = open_after + 20 * (2 * self.variant.n + 64) + 200
        while True:
            await self.run()
            waited += 1
            if waited >= open_after:
                self.line_open = True
            if self.cleared:
                break
            if waited > limit:
                raise AssertionError(f"cycle {self.cycle}: path not cleared {waited} cycles after SOFT_RESET")
        await self.run(hold_after)
        self.soft_reset = False

    async def drain(self):
        self.line_open = True
        self.credit_rate = 1.0
        self.gap_rate = 0.0
        quiet = 0
        limit = self.cycle + 20 * self.variant.n + 5_000
        while quiet < 4 * self.variant.n + 64:
            await self.run()
            busy = self.beats or self.presented is not None or self.stored or int(self.dut.o_valid.value)
            quiet = 0 if busy else quiet + 1
            if self.cycle > limit:
                raise AssertionError(f"cycle {self.cycle}: intake does not drain")
        self.check_counted("drained")


def bench_of(dut, salt):
    variant = variant_from_env()
    seed = int(os.environ.get("ASB_PAS_SEED", SEED)) + salt
    return Bench(dut, variant, random.Random(seed))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def stalled_short_packets(dut):
    """One-beat short packets fill the FIFO and the intake with the line held,
    and a soft reset then drops the beats waiting in the intake."""
    bench = bench_of(dut, 1)
    await bench.start()
    bench.config = Config(weight=1, groups=13)
    limit = frame_bytes(bench.variant, 1, 13, False)
    nbytes = min(20, bench.bytes, limit - 1)
    bench.line_open = False
    for _ in range(4 * bench.variant.n + 100):
        bench.push(nbytes)

    # fill until TREADY has stayed low for a while
    low = 0
    while low < 40:
        await bench.run()
        low = low + 1 if not bench.ready else 0
    accepted = bench.rule.packets
    log.info(f"{accepted} packets of {nbytes} bytes accepted against B = {limit}, line held")

    bench.beats.clear()
    await bench.soft_reset_cycle(hold_after=3, open_after=5)
    assert bench.rule.errors == accepted

    # the path runs again after the soft reset
    for _ in range(6):
        bench.push(nbytes)
        bench.push(limit)
    await bench.drain()
    log.info(f"{bench.rule.errors} length errors counted over {bench.rule.packets} packets")


@cocotb.test()
async def soft_resets_random(dut):
    """Packets short, exact and long, one beat or many, with the line held and
    released and soft resets at random points, also in mid-packet."""
    bench = bench_of(dut, 2)
    rng = bench.rng
    variant = bench.variant
    await bench.start()
    weights = range(1, variant.n // 2 + 1)

    def new_config():
        groups = rng.choice([1, 1, 2, 3, rng.randint(1, 8), rng.randint(1, 40)])
        bypass = rng.random() < 0.2
        bench.config = Config(weight=rng.choice(weights), groups=groups, bypass=bypass)

    def new_packet():
        limit = frame_bytes(variant, bench.config.weight, bench.config.groups, bench.config.bypass)
        kind = rng.random()
        if kind < 0.3:
            nbytes = limit
        elif kind < 0.45:
            nbytes = limit + rng.choice([-1, 1])
        elif kind < 0.75:
            nbytes = rng.randint(1, max(1, limit - 1))
        else:
            nbytes = limit + rng.randint(1, 3 * bench.bytes)
        bench.push(max(1, nbytes))

    def each():
        if rng.random() < 0.01:
            new_config()
        if len(bench.beats) < 4:
            new_packet()
        if rng.random() < 0.004:
            bench.line_open = not bench.line_open
        if rng.random() < 0.02:
            bench.credit_rate = rng.choice([1.0, 0.5, 0.1])
            bench.gap_rate = rng.choice([0.0, 0.0, 0.2, 0.6])

    new_config()
    resets = 0
    stalled_resets = 0
    fifo_depth = 2 * variant.n + 64
    while bench.cycle < RANDOM_CYCLES[variant.name]:
        bench.line_open = rng.random() < 0.5
        await bench.run(rng.randint(50, 3 * fifo_depth), each)
        stalled = bench.presented is not None and not bench.ready
        resets += 1
        stalled_resets += stalled
        await bench.soft_reset_cycle(hold_after=rng.choice([0, 0, 1, 5]), open_after=rng.randint(0, 60))
    await bench.drain()
    log.info(f"{resets} soft resets ({stalled_resets} on a stalled beat), {bench.rule.packets} packets, "
             f"{bench.rule.errors} length errors, {bench.clear_checks} checks")
    assert stalled_resets > 0, "no soft reset met a stalled beat"


# -----------------------------------------------------------------------------
# pytest entry
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("variant", list(VARIANTS))
def test_pas_tx_in(variant):
    v = VARIANTS[variant]
    build_and_run("tx_in", v, "test_pas_tx_in", SEED,
                  parameters={"N": v.n, "GROUP_BITS": v.n * v.lanes}, wrapper="tb_pas_tx_in")
