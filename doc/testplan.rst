.. ============================================================================
.. testplan.rst : top-level verification plan and cover points
.. ============================================================================

##########################
Assabet-FEC Test Plan
##########################

1 Design
========

The top level of ``asb_top`` is verified against a transaction-level
reference model written from the Assabet-FEC Specification and the
Assabet-FEC Interface document alone. The model is a Python package
(``asb_model``, NumPy) that builds the line from client data and turns a
received line into the packets the receive stream must carry. The design's
packets are compared with the model's bit for bit, per channel, including
TUSER. The testbench runs in cocotb on the simulator's Verilator-compatible
flow from a random initial state (``+verilator+rand+reset+2``) with
assertions enabled.

Where the specification leaves a point open, the model takes one reading and
section 6 lists it. A mismatch is resolved against the specification, never
against the RTL.

2 Reference model
=================

The model follows the data path of the specification. Each part is a small
module with plain functions.

.. table:: Model modules

   ================  ===========================================================
   Module            Content
   ================  ===========================================================
   ``gf``            GF(2^10) on x^10 + x^3 + 1, tables and vector arithmetic
   ``bch``           generator, systematic parity, position syndromes P(i),
                     bounded-distance t = 3 decoder (Peterson, closed-form
                     roots for one and two errors, Chien search for three,
                     syndrome check)
   ``hamming``       columns h(t), encoder, syndrome, SEC-DED table
   ``line``          Gray mapping, symbol bus packing, row-group interleaver
   ``scrambler``     per-row sequences of x^31 + x^28 + 1
   ``framing``       marker, descriptor and its vote, client positions, packets
   ``transmit``      framer with the underrun rule, staircase encoder, line of
                     every map through the calendar
   ``channel``       AWGN with fixed seeds, saturated bursts, marker corruption
   ``receive``       demapper and quantizer, fixed-point and float Chase
   ``staircase``     window decoder under the fixed program, and an
                     unlimited-iteration decoder that stops when the end
                     state of a pass repeats
   ``chain``         frame alignment, lock machine, receive chain to packets
   ``calibrate``     residual errors against noise for 1, 2, 3 passes
   ================  ===========================================================

The staircase decoder works at block events. At the event of ``B(k)`` the
syndromes of ``G(k)`` are those of the stored bits of ``B(k-1)`` and the
arriving bits of ``B(k)``, the exiting block ``B(k-6)`` is flagged from
``G(k-6)`` and ``G(k-5)``, and the program of the next interval runs three
passes over G1, G3, G5, G2, G4 with the snapshot rule for G1 and G2. Codewords
of one group share no bits and every update is an XOR, so decoding a group's
codewords in any order gives the hardware's result. A self-test checks after
every event that each syndrome equals the one recomputed from the stored bits.

3 Testbench
===========

The testbench connects the components below to ``asb_top``.

.. table:: Testbench components

   =====================  ======================================================
   Component              Function
   =====================  ======================================================
   Symbol driver          drives ``i_rx_valid`` and ``i_rx_sym`` from the model's
                          line, with optional idle cycles, and records every
                          valid cycle it sent
   Receive sink           cocotbext-axi AxiStreamSink on ``o_rx_*``, one open
                          packet per TDEST, every beat kept with its cycle
   Transmit source        cocotbext-axi AxiStreamSource on ``i_tx_*``, one beat
                          per frame, channels in calendar order
   Transmit monitor       records ``o_tx_sym`` on every accepted cycle
   Register layer         cocotbext-apb ApbMaster on ``i_pclk`` (7.3 ns) against
                          ``i_clk`` (2.5 ns), registers by name, counter snapshots
   Scoreboard             per channel, in order, bit-exact data and TUSER; a
                          packet next to a loss of frame or a soft reset may be
                          absent or cut
   Watchdog               every wait has a cycle bound from the stimulus length
   =====================  ======================================================

The number of blocks checked per channel is ``ASB_TOP_BLOCKS`` (300 with
``ASB_LONG``), the seed is ``ASB_SEED``, and ``ASB_BUILD`` selects the file
list of a shipped build. Each test prints its figure and appends it to
``build/top/results.txt``.

4 Tests
=======

The tests are listed below. Each builds its line with the model on a fixed
seed and, except ``smoke_1x400g`` and ``marker_corruption``, locks at the
first marker (``SYNC.LOCK`` of 1). ``make test`` runs the tests marked CI on
the default build and ``smoke_1x400g`` on the single-channel build;
``make test-long`` runs every test on both builds with 300 blocks per
channel. The internal invariant checkers run in every test.

.. table:: Top-level tests

   ============================  ==================================================  ======
   Test                          Stimulus and check                                  List
   ============================  ==================================================  ======
   ``smoke_1x400g``              register reset values, ID, PSLVERR on an unmapped   CI
                                 address, noiseless 1x400G line, lock, blocks
                                 bit-exact
   ``awgn_1x400g``               moderate AWGN, random symbol rotation and start     CI
   ``awgn_4x100g``               the same in 4x100G                                  CI
   ``every_map``                 each map with moderate AWGN, rotation and 3% idle   long
                                 input cycles
   ``tx_line``                   client stream through the transmit path, every      CI (1x400G),
                                 channel's cycles on ``o_tx_sym`` equal to the       long
                                 model's line
   ``loopback``                  transmit path, AWGN, receive path, 1x400G; blocks   CI
                                 without TUSER equal the transmitted client data
   ``window_edges``              full-budget AWGN; corrections into the oldest       CI
                                 block and bits flipped twice occur in the model's
                                 program
   ``backpressure``              TREADY low in short runs (no loss), then for one    CI
                                 block time: a packet cut with a closing beat, a
                                 packet dropped whole, both counted in ``EGR_DROP``
   ``marker_corruption``         a corrupted marker in PRESYNC (lock retried) and    CI
                                 one in LOCKED (tolerated, no loss of frame)
   ``saturated_burst``           bursts of 70 full-scale symbols on one channel of   long
                                 1x200G+2x100G
   ``rx_reset_one_channel``      receive soft reset of channel 1 of 2x200G under     CI
                                 traffic: one closing beat, relock, the other
                                 channel unchanged
   ``target_zero_drops``         every map at the full-budget BER, every block       CI (1x400G),
                                 delivered and bit-exact, no abandoned program, no   long
                                 skipped tail decode, no egress cut
   ``target_isolation``          neighbour clean, in loss of frame, and at twice     CI (2x200G),
                                 the full-budget line BER; the other channels'       long (4x100G)
                                 beats are identical in data and cycle
   ``target_fairness``           every channel of 1x200G+2x100G far beyond           CI
                                 threshold; SLOT_USED shares over eight block times
                                 within 3% of the weights
   ============================  ==================================================  ======

5 Cover points
==============

The model counts the events below in every run, and the tests that aim at
them assert that they occurred.

.. table:: Cover points

   ====================  ==================================================  ==========================
   Cover point           Event                                               Reached by
   ====================  ==================================================  ==========================
   ``tail_flip``         accepted G1 decode with a bit below index 510,       ``window_edges``
                         a toggle into the block that leaves at the next
                         event
   ``tail_flip_last``    the same in the third pass                          ``window_edges``
   ``double_flip``       a delivered bit toggled by two decodes              ``window_edges``
   ``reject_g1``         G1 decode rejected against a zero FROZEN codeword   ``window_edges``
   ``reject_g2``         G2 decode rejected against a zero G1 codeword       ``window_edges``
   ``three_errors``      accepted decode of three errors                     every AWGN test
   ``frozen_update``     crossing update into the FROZEN group               ``window_edges``
   ``fin_update``        crossing update into the finishing group            every AWGN test
   ``exit_uncorrect``    block delivered with TUSER                          every AWGN test (B(2))
   lock retry            PRESYNC miss back to HUNT                           ``marker_corruption``
   tolerated miss        LOCKED miss below the unlock count                  ``marker_corruption``
   loss of frame         LOCKED misses reaching the unlock count             ``target_isolation``
   soft reset            receive soft reset while locked, relock             ``rx_reset_one_channel``
   rotation              symbol offset other than 0                          ``awgn_*``, ``every_map``
   idle cycles           ``i_rx_valid`` low between valid cycles             ``every_map``
   underrun              zero-filled transmit row                            ``tx_line``
   ====================  ==================================================  ==========================

6 Readings of the specification
===============================

The model takes the readings below where the specification is open or
inconsistent.

.. table:: Readings

   ====  ===============================================================  ================================================
   No.   Point                                                            Reading
   ====  ===============================================================  ================================================
   1     The Hamming column list is said to run up to 175, but the 119th  The rule decides: h(118) = 126.
         value of weight two or more is 126.
   2     The single-error case of the component decoder (S3 = S1^3)       A decode is accepted only when its error
         does not say whether S5 is checked.                              pattern reproduces S1, S3 and S5 (bounded
                                                                          distance); S5 != S1^5 is a failure.
   3     SYNC.LOCK of 1: whether the first match locks.                   A count reaching SYNC.LOCK locks, so the first
                                                                          match locks and that superframe restarts.
   4     Whether the search at every offset goes on while the first       The first match holds rotation and phase while
         matched channel is in PRESYNC.                                   any channel is out of HUNT.
   5     The block in delivery at a loss of frame.                        The block being read out when the missed marker
                                                                          arrives is delivered; the next one may be.
   6     Bit order of a client byte on the transmit stream.               Byte i of TDATA, bit k is client bit 8 i + k,
                                                                          as on the receive stream.
   7     "Zero input drops".                                              Every block delivered and bit-exact, with
                                                                          ABANDON, TAIL_SKIP and EGR_DROP at zero.
   8     "Within 3% of its weight share".                                 Relative: share / (weight / 4) within 0.97 to
                                                                          1.03, shares taken over the pool cycles used.
   9     The transmit calendar after a soft reset or a map change.        Checked from the line itself: each channel's
                                                                          superframes start in its lowest slot.
   ====  ===============================================================  ================================================

7 Model figures
===============

The figures below were measured with the model alone (1x400G, scale 0x20,
markers noiseless) by ``python -m asb_model.calibrate`` in ``dv/model``.
Residual errors are counted from ``B(4)`` after a restart, over 8 seeds of
four superframes (35,251,200 bits at sigma 14.32, 62,668,800 at 14.30).

.. table:: Residual bit errors near the full budget

   ======  ========  ========  ========  =========
   Sigma   1 pass    2 passes  3 passes  Unlimited
   ======  ========  ========  ========  =========
   14.26   --        0         0         --
   14.30   --        39        5         --
   14.32   16,745    94        14        3
   ======  ========  ========  ========  =========

A dash marks a figure that was not measured. At sigma 14.32 the line BER is
1.117e-2 and the Chase output BER 3.653e-3.

The steady-state full-budget point is sigma 14.32 (Es/N0 13.98 dB), where
the third pass is needed and the unlimited decoder is error-free wherever
the fixed program is (``test_budget.py``: 4 seeds in ``make test``, 16 with
``ASB_LONG=1``). Through the whole receive chain the first delivered blocks
after a restart fail from about sigma 14.2, because ``G(0)`` is never
decoded and ``B(0)`` is covered by one component code only, so the
whole-chain full-budget point of the top-level target tests is sigma 14.2.

The quantized Chase decoder is within 5% of the floating-point Chase
reference at Es/N0 13.2, 13.9 and 14.4 dB (1,071,000, 1,428,000 and
3,094,000 bits: +1.43%, +1.29% and +1.92%) with the scale set from the
noise as round(1.5 * 2^14 / sigma^2). With the reset scale 0x20 it is
17.6%, 33.7% and 48.0% above the reference.

8 Target tests
==============

The tests of the requirement targets and of the landing guarantee stand in
their own cocotb module, ``target_tests``, and are named
``target_tests:<test>`` in the test lists. The zero-drop target keeps its
test ``target_zero_drops`` of section 4, which reads the counter at offset
0x2C (LATE_REJECT) and interrupt event 4 as well. The block counts below
are per channel. A test runs its variants one after another on one
simulator, with a core reset and a new configuration between them.

.. table:: Target tests

   ============================  ==================================================  ==============
   Test                          Stimulus and check                                  List
   ============================  ==================================================  ==============
   ``isolation``                 every channel at sigma 14.2 except channel 1,       CI (2x200G),
                                 which is clean, in loss of frame, at twice the      long (the
                                 full-budget line BER, in a receive soft reset of    other maps)
                                 300 cycles at mid-run, or hit by saturated row
                                 groups; every beat of the other channels equals
                                 the clean run in data, TLAST, TUSER and cycle,
                                 and the model's packets bit for bit; with the row
                                 groups, FLIP_STALL of channel 1 is above zero
   ``fairness``                  every channel at sigma 24; SLOT_USED snapshots      CI
                                 every half block time of the slowest channel; the   (1x200G+2x100G),
                                 share of every window of eight of its block times   long (2x200G,
                                 over 40 is within 3% of the weight share            4x100G)
   ``landing``                   in 1x400G channel 0, in 4x100G channel 1, first at  CI (1x400G),
                                 sigma 24, then at sigma 14.2 with saturated row     long (4x100G)
                                 groups; every delivered block of that channel is
                                 bit-exact with the model or carries TUSER, the
                                 other channels are bit-exact, no stale operation,
                                 and LATE_REJECT of every channel is reported
   ``sizing_1x400g``             1x400G at sigma 14.2; the cycles from each block    CI
                                 event to the last issue of the program, and the
                                 issue cycles per block time, from the scheduler's
                                 issue register; LATE_REJECT and ABANDON at zero,
                                 every block bit-exact
   ``map_change``                2x200G traffic at sigma 13; a MAP write with        CI
                                 channels active ends with PSLVERR and STATUS[8];
                                 every channel is put in soft reset, STATUS is
                                 read and MAP written at once: the write must be
                                 accepted if STATUS[9] read 1 and refused with
                                 PSLVERR and STATUS[8] if it read 0, and after a
                                 refusal it is accepted once STATUS[9] reads 1;
                                 4x100G traffic is then bit-exact with the model
   ============================  ==================================================  ==============

The run lengths are given below.

.. table:: Run lengths of the target tests

   ===================  ===============  ==================
   Test                 ``make test``    ``make test-long``
   ===================  ===============  ==================
   ``isolation``        12 blocks        100 blocks
   ``landing``          12 blocks        100 blocks
   ``sizing_1x400g``    12 blocks        300 blocks
   ``fairness``         40 block times   40 block times
   ``map_change``       3 blocks         3 blocks
   ===================  ===============  ==================

A saturated row group replaces every symbol of the three channel cycles of
one row group by a full-scale sample of random sign. Its seven rows then
arrive at LLR magnitude 15 with about half of the bits wrong, so every
column codeword of the next group carries about 3.5 errors and about half
of them decode, which is the heaviest flip load that one burst makes. One
row group is hit in blocks 1, 3 and 5 of every superframe after the first,
away from the marker.

The model does not implement late rejections. A run in which records are
rejected therefore cannot be expected to match it, and ``landing`` checks
each delivered block of the overloaded channel as bit-exact with the model
or flagged with TUSER. Every other check of the target tests is bit-exact.

The program length of ``sizing_1x400g`` counts the cycles from a block event
to the last issue of channel 0 before the next event. The first six block
times after the restart decode fewer groups and are left out.

The model maps, demaps and adds noise to long lines in slices of 4,096
cycles. A 300-block run of four channels then peaks at about 3.6 GB in the
simulator process (``target_zero_drops`` in 4x100G), and ``make test-long``
runs ``LONG_JOBS`` workers (4 by default) for that reason.
