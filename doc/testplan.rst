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
assertions enabled. The long runs of ``make test-long`` run without
assertions and are replayed from their ports with them (section 17.1).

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

Each test of section 4 checks a fixed number of blocks per channel (two to
four), except ``target_zero_drops``, which checks ``ASB_TOP_BLOCKS`` (12
unless set, 300 with ``ASB_LONG``). The run lengths of the target tests are
given in section 10. The seed is ``ASB_SEED`` (1 unless set), and
``ASB_BUILD`` selects the file list of a shipped build. Each test prints its
figure and appends it to ``build/top/results.txt``.

4 Tests
=======

The tests of ``dv/top/top_tests.py`` are listed below. Each builds its line
with the model on a fixed seed and, except ``smoke_1x400g`` and
``marker_corruption``, locks at the first marker (``SYNC.LOCK`` of 1).
``make test`` runs the tests marked CI on the default build, and the other
builds run the lists of section 9. ``make test-long`` runs on every build
the tests of every build's list and the long tests, and leaves out on the
single-channel build the tests that need a map other than 1x400G. The
internal invariant checkers run in every test.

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
                                 late rejection, no egress cut; LATE_REJECT and
                                 ABANDON of every channel are reported
   ``target_isolation``          neighbour clean, in loss of frame, and at twice     long
                                 the full-budget line BER; the other channels'
                                 beats are identical in data and cycle
   ``target_fairness``           every channel of 1x200G+2x100G far beyond           long
                                 threshold; SLOT_USED shares over eight block times
                                 within 3% of the weights
   ============================  ==================================================  ======

5 Cover points
==============

The model counts the events below in every run, and the tests that aim at
them assert that they occurred. The design's own occurrences are counted in
every top-level run of ``make test`` on all four builds (section 15.4), and
``make test`` fails when a point is hit in none of its runs.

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
   loss of frame         LOCKED misses reaching the unlock count             ``target_tests:isolation``
   soft reset            receive soft reset while locked, relock             ``rx_reset_one_channel``
   rotation              symbol offset other than 0                          ``awgn_*``, ``every_map``
   idle cycles           ``i_rx_valid`` low between valid cycles             ``every_map``
   underrun              zero-filled transmit row                            ``tx_line``,
                                                                             ``fault_tests:tx_underrun``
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
                                                                          ABANDON, LATE_REJECT and EGR_DROP at zero.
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
the fixed program is. The model test ``test_unlimited_error_free_where_fixed_is``
checks this on 4 seeds in ``make test``, and its long form on 16 seeds with
``ASB_LONG=1``. Through the whole receive chain the first delivered blocks
after a restart fail from about sigma 14.2, because ``G(0)`` is never
decoded and ``B(0)`` is covered by one component code only, so the
whole-chain full-budget point of the top-level target tests is sigma 14.2.

The quantized Chase decoder is within 5% of the floating-point Chase
reference at Es/N0 13.2, 13.9 and 14.4 dB (1,071,000, 1,428,000 and
3,094,000 bits: +1.43%, +1.29% and +1.92%) with the scale set from the
noise as round(1.5 * 2^14 / sigma^2). With the reset scale 0x20 it is
17.6%, 33.7% and 48.0% above the reference.

8 Invariant checkers
====================

8.1 Design
----------

The invariant checkers (``dv/inv/asb_invariants.py``) run inside every
top-level test unless ``ASB_INV=0`` is set. They read the ports of
``asb_bch_pool``, ``asb_syn`` and ``asb_blk_mem``, the arrays of the data
memory, the toggle memory and the syndrome store, and the ABANDON counter.
They never read the state of the scheduler or of the flip path, so a unit
that reports its own work wrongly is caught by what reaches the memories.
The first violation fails the test with the cycle and the channel.

Each accepted pool result is expanded into the own clears, the merged
crossing updates and the merged toggle masks that the specification
requires. The result waits until its own clears reach the store, which
accepts it, or until the flip path reports a late rejection of the same
number of codewords, which drops it. Either must happen within 8 cycles.
From then on each update and toggle seen at a port must match exactly one
outstanding operation of the channel that owns the port.

8.2 Checks
----------

The checks are listed below with the cycle at which each is made. ``a`` is
the arriving block after the event.

.. table:: Invariant checks

   ==================  ===============================================================  ==========================
   Check               Rule                                                             When
   ==================  ===============================================================  ==========================
   syndromes           every codeword of G(a-1) to G(a-6): the stored syndrome XOR      one cycle after each
                       the updates not yet applied equals the syndrome recomputed from  block event
                       the data XOR the toggle rows XOR the toggles not yet taken
   toggle memory       every toggle row not written in the last 6 cycles equals the     same
                       XOR of the masks taken since its arrival clear
   exactly once        each clear, update and toggle mask matches one outstanding       every cycle
                       operation of an accepted decode of its channel, and one that
                       belongs to another channel fails as such. A row read out
                       carries exactly the toggles taken, with none outstanding
   landing rule        no toggle into the exiting block and no update into the          each block event
                       FROZEN or G1 group outstanding, and no such update applied
                       less than 7 cycles before ``o_evt``
   decode program      a group decode issues exactly the codewords flagged at its       every issue cycle at the
                       start, the lowest remaining one of each lane per issue cycle,    pool input
                       and a visit passed over finds its group clean or not decodable
   program finished    the program has issued all its visits, or ABANDON counts one     four cycles after each
                                                                                        block event
   held program        a program counted finished with operations pending for its       24 cycles after each
                       remaining visits had every such result rejected late             block event
   block spacing       218 or 219 ticks of the channel between block events             each block event
   epoch change        no clear, update or toggle of the channel after the first 2      from the epoch change to
                       cycles, no issue, rows of a draining block equal to the          the restart
                       toggles taken, ``o_idle`` high within 12 cycles
   flip path idle      ``o_idle`` never high for two cycles while an operation of the   every cycle
                       channel is outstanding
   ==================  ===============================================================  ==========================

The flag of an exiting block is taken from the store as it stood six cycles
before ``o_evt`` (asb_syn unit document, section Latencies), so an update
into the FROZEN or G1 group must be applied at least 7 cycles before
``o_evt``. The decode start flags are taken from ``o_nz`` two cycles before
the issue reaches the pool input (Specification, section Decode loop).

A program whose remaining visits find clean groups while operations of the
channel are still pending is undecided at the event. It passes when ABANDON
counts one. When ABANDON counts zero, the operations that could still have
changed a remaining group must come to nothing: every result of the
program's own issues that was in flight at the event for a remaining group
``G(j)`` or its neighbours ``G(j-1)`` and ``G(j+1)`` must be rejected late,
and no update into ``G(j)`` (for G1 and G2 also into ``G(j-1)``) may be
outstanding at the event. The fate of those results is known 24 cycles
after the event, and the program fails then.

The syndromes, the toggle memory and the program are not checked between
an epoch change and the restart, because the window of the old epoch is
discarded and the store is wiped at the restart. The checks of the ports and
of a draining readout go on through that time.

8.3 Port forms
--------------

The update and toggle ports have two forms, and the checkers take either.
The form is read from the port widths at the start, and a build with neither
form fails before the first clock edge.

.. table:: Port forms read by the checkers

   =====================================  ========================================  =====================================
   Port                                   One port per bank                         One port per channel and bank
   =====================================  ========================================  =====================================
   crossing updates at ``asb_syn``        ``i_upd_valid`` [48] with ``i_upd_ch``    ``i_upd_valid`` [channel][48]
   toggles at ``asb_blk_mem``             ``i_tog_valid`` [48] with ``i_tog_ch``    ``i_tog_valid`` [channel][48]
   late rejection of ``asb_flip``         absent, nothing is rejected late          ``o_late_reject``
   flip path idle of ``asb_flip``         absent, the idle checks do not run        ``o_idle``
   tail skip of ``asb_sched``             ``o_tail_skip`` excuses a G1 visit        absent
   =====================================  ========================================  =====================================

``asb_top`` connects the per-channel form, with ``o_late_reject`` and
``o_idle`` and without ``o_tail_skip``, and each run logs the form it found
at its start. Every top-level test and every simulation of section 8.4
therefore runs the per-channel form, with the landing rule enforced. The
per-bank form is exercised only by ``test_update_port_forms`` and
``test_toggle_port_forms`` on stand-in handles, and the fault
``upd_channel_swapped`` of section 8.5 applies to it alone. On a per-bank
build the landing rule is counted and not enforced, because nothing in that
form guarantees it, unless ``ASB_INV_LANDING=1`` is set, as
``test_clean_awgn_1x400g`` and the ``window_edges_inv`` run of
``test_more_scenarios`` do.

8.4 Tests
---------

The tests of ``dv/inv/test_inv.py`` are listed below. The scenarios run the
cocotb tests of ``dv/inv/inv_tests.py`` under the checkers.

.. table:: Invariant checker tests

   ===========================  ===============================================================  ==========
   Test                         Stimulus and check                                               List
   ===========================  ===============================================================  ==========
   ``test_syndrome_of_*``,      syndromes of encoded rows and of single errors, group            test
   ``test_group_syndromes_*``   syndromes against codeword syndromes
   ``test_decode_work_list``,   lane order of a group decode, groups of each role                test
   ``test_program_groups``
   ``test_operations_in_*``     a decode whose clear is applied and whose toggles and            test
                                updates are not: the check with them included holds
   ``test_update_port_forms``,  both port forms on stand-in handles: each update and toggle is   test
   ``test_toggle_port_forms``,  taken with its channel and bank, a toggle only where ready is
   ``test_port_form_refused``   high, and a port in neither form fails before the run
   ``test_held_program``        a program counted finished at cycle 100 whose last visit G4 is   test
                                clean, with a G5 result of its own issues in flight: the held
                                program check passes when that result is rejected late and
                                fails when it is accepted or when an update into G4 was
                                outstanding
   ``test_clean_awgn_1x400g``   1x400G AWGN run, landing rule enforced, on the default build     test
                                and, in ``make test-long``, also on the single-channel build
   ``test_inflight_at_event``   noiseless 1x400G line with three errors in every column of       test
                                B(3), all in the rows of toggle bank 5; the G5 decode of G(4)
                                leaves toggles and updates queued at the next event, groups
                                are checked with them included, and B(3) is read out with
                                every toggle
   ``test_epoch_change_busy``   the same burst on channel 1 of a noiseless 2x200G line, receive  test
                                soft reset of channel 1 while more than 20 of its toggle writes
                                are queued, checked through the restart and three more block
                                events
   ``test_slowdown_12_blocks``  12-block 1x400G target run at most 3 times slower with the       long
                                checkers
   ``test_more_scenarios``      other maps, idle cycles, resets, loss of frame and bursts        long
   ``test_fault_caught``        deliberate test bugs of section 8.5: ``tog_port_twice`` and      test (2),
                                ``upd_dropped`` in ``make test``, and in ``make test-long``      long
                                every fault that applies to the port form of ``asb_top``
   ===========================  ===============================================================  ==========

8.5 Deliberate test bugs
------------------------

The faults below are deliberate test bugs. Each is applied by
``test_fault_caught`` to a copy of ``rtl/`` under ``build/inv/rtl`` (the
testbench reaches the copy through ``ASB_RTL_DIR``), never to the product,
and must fail its scenario through an invariant. A port fault reroutes one
connection of ``asb_top`` through an expression or a delay line of its own.

.. table:: Deliberate test bugs

   ========================  ====================================================  ========================  ======================
   Fault                     Change in the copy                                    Scenario                  Caught by
   ========================  ====================================================  ========================  ======================
   ``abandon_inverted``      the scheduler reports a finished program as           ``awgn_1x400g_inv``       program finished
                             abandoned and the reverse
   ``upd_dropped``           a store bank ignores updates of codeword row 5        ``awgn_1x400g_inv``       syndromes
   ``rd_tog_lost``           readout drops the toggles of some rows                ``awgn_1x400g_inv``       exactly once (readout)
   ``tog_port_twice``        a toggle bank presents some masks twice               ``awgn_1x400g_inv``       exactly once
   ``tog_twice``             the toggle memory applies some masks twice            ``awgn_1x400g_inv``       toggle memory
   ``upd_channel_swapped``   the channel field of the updates inverted at the      ``awgn_4x100g_inv``       exactly once (other
                             store                                                                           channel's port)
   ``upd_ports_swapped``     the update ports of channels 0 and 1 exchanged at     ``awgn_4x100g_inv``       exactly once (other
                             the store                                                                       channel's port)
   ``upd_late``              every update reaches the store 240 cycles late, so a  ``awgn_1x400g_inv``       syndromes
                             decode can read a syndrome that misses one
   ``upd_land_late``         the same, with the pending flags of the scheduler     ``window_edges_inv``      landing rule
                             held 250 cycles, so no decode reads a stale syndrome
                             and only the landing time is wrong
   ``nz_codeword0_masked``   the scheduler never sees codeword 0 of any group      ``awgn_1x400g_inv``       decode program
                             as nonzero
   ``flip_epoch_late``       the flip path sees each epoch change 40 cycles late   ``rx_reset_busy_inv``     epoch change
   ========================  ====================================================  ========================  ======================

``upd_channel_swapped`` applies to the per-bank port form and
``upd_ports_swapped`` to the per-channel form, and ``test_fault_caught`` takes
the one that matches the connections of ``asb_top``. A copy in which a
connection is not found once fails the run before it builds. On the
per-channel build ``upd_late`` and ``upd_land_late`` are caught first by the
flip path idle check, because their delayed updates are still outstanding
while ``o_idle`` is high. ``upd_land_late`` runs with the landing rule
enforced, as ``test_more_scenarios`` does on the clean ``window_edges_inv``.

9 Build, latency, counter and reset tests
=========================================

Every shipped build runs a top-level test list of its own, and the tests of
this section stand in ``dv/top/build_tests.py``. ``make test`` runs the
lists below, and ``make test-long`` runs on every build the union of the
lists with the long tests, leaving out on the single-channel build the tests
that need a map other than 1x400G.

.. table:: Top-level tests by build in make test

   ============  ===================================================================
   Build         Tests
   ============  ===================================================================
   default       the CI tests of section 4, the CI target tests of section 10,
                 ``fault_tests:tx_underrun``, ``registers_build``, ``latency`` in
                 every map, ``counters`` and ``corr_counter`` in 1x400G, the
                 reset tests
   no_chase      ``smoke_1x400g``, ``awgn_hard_1x400g``, ``registers_build``,
                 ``latency`` and ``counters`` in 1x400G, the reset tests
   no_hist       ``smoke_1x400g``, ``registers_build``, ``latency`` in 1x400G,
                 the reset tests
   single        ``smoke_1x400g``, ``awgn_1x400g``, ``target_zero_drops`` in
                 1x400G, ``registers_build``, ``latency`` in 1x400G, the reset
                 tests
   ============  ===================================================================

The reset tests are ``core_reset``, ``apb_reset``, ``rx_soft_reset`` and
``tx_soft_reset``. Every build also runs the stopped-clock tests of section
16.5. In the test lists the tests of this section carry the
prefix ``build_tests:`` and a map the suffix ``/chmap=N`` (0 for 1x400G, 1
for 2x200G, 2 for 1x200G+2x100G, 3 for 4x100G).

The tests of this section are described below.

.. table:: Build, latency, counter and reset tests

   =====================  ============================================================  ==========
   Test                   Stimulus and check                                            List
   =====================  ============================================================  ==========
   ``registers_build``    BUILD against the build under test, VERSION 1.0, reset        CI
                          values, RW fields with reserved bits and byte strobes, RO
                          and WO registers, counters and histograms of every channel
                          read after a snapshot with no line, PSLVERR for the
                          histograms of a build without them, for the registers of
                          absent channels and for unmapped and misaligned addresses
   ``awgn_hard_1x400g``   1x400G at sigma 11.5 with rotation, random start and 3%       CI
                          idle cycles, bit-exact against the model of the build
                          (hard-decision SEC-DED without Chase)
   ``latency``            16 blocks per channel at moderate noise with clean markers;   CI, long
                          the cycles from the first input cycle of a block's first
                          row group to the first and the last beat of its packet
                          are the same for every block of one index and equal the
                          figures of its rate
   ``counters``           a line of three superframes of the slowest channel and 100    CI, long
                          ticks more, which stops before the next block event; after
                          a snapshot, PREFEC, UNCORR, DEC_FAIL, TAIL_REJECT and
                          SLOT_USED of every channel equal the model's
   ``corr_counter``       the same line; CORR of every channel equals the model's       CI, long
                          toggles of the rows of delivered blocks read out
   ``core_reset``         core reset of 320 cycles with the line, the client stream     CI
                          and APB accesses running, driven 0 to 1,529 cycles (drawn
                          from the seed) after the 40th beat of the second packet,
                          so that each seed places it at another point of the
                          superframe; ``o_rx_tvalid``, ``o_tx_tready`` and
                          ``o_tx_valid`` low from the cycle in which the reset is
                          driven; then a line whose first marker cycle, a client
                          beat taken and the transmit ready come in the first
                          cycle after the reset, and an APB write in the first
                          APB cycle after it
   ``apb_reset``          eight APB resets, each cutting a write of INT_ENABLE at a     CI
                          later APB cycle, under line and client traffic and STATUS
                          polling, each followed by a read in the first APB cycle
                          after the reset
   ``rx_soft_reset``      2x200G (1x400G in the single-channel build), receive soft     CI
                          reset of the last channel in its first superframe under
                          the line, released a few line cycles ahead of its next
                          marker; a read in the first APB cycle after the release;
                          the channel's lock event comes before the marker after
                          that one, and every other channel delivers the blocks of
                          its first superframe bit-exact
   ``tx_soft_reset``      2x200G (1x400G in the single-channel build), client beats     CI
                          of every channel in calendar order, transmit soft reset
                          of the last channel for about 200 cycles; its beats are
                          discarded and counted in TX_DISCARD, a beat of the first
                          cycle after the release (read from ``o_tx_space``) is
                          taken and starts the client bytes of its next superframe,
                          which equals the model's; a read in the first APB cycle
                          after the release; every other channel's line carries its
                          stream whole and equal to the model's
   =====================  ============================================================  ==========

The expected end-to-end latency of the first and the last beat is the
specification's pair of tables for the default build. The build without
Chase expects seven cycles less, the difference of the two inner decoders in
the stage table, and the other builds expect the figures of the default
build, because the latency of a channel depends only on its rate. The
last-beat figures are derived from the specification's row schedule and
launch rule by the model (``packet_latency``), and a model test checks that
the same rules give the first-beat table.

The egress launches beats only at the channel's ticks, so the counter test
runs the line on past the last whole superframe until the last whole block
has left, and stops it before the next block event so that the design has
run no program that the model has not. CORR counts the toggles of delivered
blocks only, so the model counts nothing for the rows of ``B(0)`` and
``B(1)``, which are read out but not delivered. The test needs the model's
count of every row read out, including the first rows of the block that
leaves after the last whole superframe. The rows read out are taken from the
arrival schedule of the channel's ticks. CORR is expected to count no row of
the slots read out before ``B(0)`` replaces them. PREFEC is taken over every
tick of the channel from its first marker, because the line starts at that
marker and locks at it. An aligned cycle is presented with the input cycle
that follows it (Specification, Stages), so the last input cycle of the line
stays in the aligner and is left out of both figures. UNCORR counts a
block with TUSER when its rows enter the egress buffer (Interface document,
Registers), so a block in delivery at the snapshot may count either way.
``uncorr_snapshot`` (2x200G, in the long list) writes SNAPSHOT back to back
while blocks with TUSER leave and checks each UNCORR against those bounds.

The reset tests expect the outcomes below.

.. table:: Reset outcomes

   ====================  =======================================  =======================================
   Port                  Core reset alone                         APB reset alone
   ====================  =======================================  =======================================
   APB                   every access started in the reset ends   a cut write is applied once or not at
                         with PSLVERR within 35 APB cycles of     all; a read in the first APB cycle
                         its setup phase and has no effect; a     after the reset completes without
                         write in the first APB cycle after the   PSLVERR; the registers keep their
                         reset is applied                         values and the counters run on
   Receive symbols       a line from the first cycle locks at     the line is never disturbed; every
                         its second marker (reset SYNC) and is    block is bit-exact
                         bit-exact
   Receive stream        ``o_rx_tvalid`` low in the reset; the    every block delivered in order
                         packets of the new line bit-exact
   Transmit stream       ``o_tx_tready`` low in the reset; the    the client stream reaches the line
                         beat held in the first cycle is taken    whole
                         and is the first client beat on the
                         line
   Transmit symbols      ``o_tx_valid`` low in the reset; the     the line equals the model's
                         line from the first cycle equals the
                         model's
   ====================  =======================================  =======================================

The bound of 35 APB cycles is the setup cycle and the access phase of at
most 34 cycles that the specification's reset section gives.


10 Target tests
===============

The tests of the requirement targets and of the landing guarantee stand in
their own cocotb module, ``target_tests``, and are named
``target_tests:<test>`` in the test lists. The zero-drop target is tested by
``target_zero_drops`` of section 4, which also reads LATE_REJECT (counter
offset 0x2C) and interrupt event 4. The block counts below are per
channel. A test runs its variants one after another on one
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
   ``isolation_200g``            1x200G+2x100G with the 200G channel 0 as the        long
                                 neighbour, in the five runs of ``isolation`` and
                                 a sixth at sigma 24; both 100G channels are
                                 checked as in ``isolation``
   ``isolation_beyond``          2x200G and 4x100G with channel 1 clean and then     long
                                 at sigma 24, markers noiseless; every beat of the
                                 other channels equals the clean run in data,
                                 TLAST, TUSER and cycle, and UNCORR of channel 1
                                 is above zero
   ``isolation_tx_reset``        every map of more than one channel, client          long
                                 traffic on every channel; channel 1 (channel 0 in
                                 1x200G+2x100G) is put in transmit soft reset for
                                 300 cycles at mid-run and its beats are offered
                                 without space; every cycle of the other channels
                                 on ``o_tx_sym`` and every client beat they take
                                 equal a run without the reset, cycle for cycle,
                                 and their lines equal the model's
   ``fairness``                  every channel at sigma 24; SLOT_USED snapshots      CI
                                 every half block time of the slowest channel; the   (1x200G+2x100G),
                                 share of every window of eight of its block times   long (2x200G,
                                 over 40 is within 3% of the weight share; the       4x100G)
                                 worst deviation over windows of eight block times
                                 of the fastest channel is reported
   ``landing``                   in 1x400G channel 0, in 4x100G channel 1, first at  CI (1x400G),
                                 sigma 24, then at sigma 14.2 with saturated row     long (4x100G)
                                 groups; every delivered block of that channel is
                                 bit-exact with the model or carries TUSER, the
                                 other channels are bit-exact, no stale operation,
                                 and LATE_REJECT of every channel is reported
   ``sizing_1x400g``             1x400G at sigma 14.2; the cycles from each block    CI
                                 event to the last landing of the program's
                                 operations, from the invariant checkers, within
                                 the block time; the last issue and the issue
                                 cycles per block time, from the scheduler's issue
                                 register; LATE_REJECT and ABANDON at zero, every
                                 block bit-exact
   ``map_change``                2x200G traffic at sigma 13; a MAP write with        CI
                                 channels active ends with PSLVERR and STATUS[8];
                                 every channel is put in soft reset, STATUS is
                                 read and MAP written at once: the write must be
                                 accepted if STATUS[9] read 1 and refused with
                                 PSLVERR and STATUS[8] if it read 0, and after a
                                 refusal it is accepted once STATUS[9] reads 1;
                                 4x100G traffic is then bit-exact with the model
   ============================  ==================================================  ==============

The run lengths are given below, without ``ASB_LONG`` (the settings of
``make test``, also for a long-only test run alone) and with it.

.. table:: Run lengths of the target tests

   ========================  ===============  ==================
   Test                      Without          ``ASB_LONG``
                             ``ASB_LONG``     (``make test-long``)
   ========================  ===============  ==================
   ``isolation``             12 blocks        100 blocks
   ``isolation_200g``        12 blocks        100 blocks
   ``isolation_beyond``      12 blocks        100 blocks
   ``isolation_tx_reset``    12 blocks        100 blocks
   ``landing``               12 blocks        100 blocks
   ``sizing_1x400g``         12 blocks        300 blocks
   ``fairness``              40 block times   40 block times
   ``map_change``            3 blocks         3 blocks
   ========================  ===============  ==================

The block counts of ``isolation_tx_reset`` are those of the slowest channel's
line, which runs one superframe longer for the channels' first superframes.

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

An isolation test runs every variant to its end, each from a core reset,
and fails with the list of the variants that failed. The two runs of
``isolation_tx_reset`` start their core reset at the same phase of the core
and APB clocks, which meet every 146 core cycles, because a register write
reaches the core through the crossing and would otherwise be applied in
another core cycle. The clients of the other channels are served ahead of
the neighbour's, so their beats are taken in the same cycles whatever the
neighbour does. The line cycles of a channel are found from the calendar
phase of its first marker.

The residual figure of ``target_zero_drops`` and ``window_edges`` counts the
bit errors of every delivered block against the client data that the
transmitter put into it, for the design, the model's fixed program and the
unlimited-iteration decoder. A block delivered without TUSER that holds
residual errors is a silent error. Every silent error is counted and printed
with its block. One in a block that the model's fixed program delivers
error-free is a design fault and fails the test. One that the model makes
too is a miscorrection under the fixed program and is reported for the
known-issues list.

The program length of ``sizing_1x400g`` counts the cycles from a block event
to the last landing of an operation of the program, that is, the last own
clear, crossing update or toggle accepted by the memory that comes from an
issue of channel 0 in that block time. The invariant checkers attribute each
operation to its issue, so the test fails when they are turned off. The
program must land before the next block event. The first six block times
after the restart decode fewer groups and are left out.

The model maps, demaps and adds noise to long lines in slices of 4,096
cycles. A 300-block run of four channels then peaks at about 3.6 GB in the
simulator process (``target_zero_drops`` in 4x100G), and ``make test-long``
runs ``LONG_JOBS`` workers (4 by default) for that reason.

11 Bound assertion checkers
===========================

11.1 Design
-----------

The checkers of ``dv/sva`` restate the formal properties of the units as
concurrent assertions and are bound into the RTL modules. Every unit test of
the egress FIFO, flip path, scheduler and register crossing runs them, and so
does every top-level test of ``make test`` unless ``ASB_BINDS=0`` is set. A
failed assertion stops the simulation and fails the test. Each property
follows the proof harness of its unit. Where the simulation allows a case
that the harness excludes, the property is restated to cover that case
(section 11.3), and where the harness assumes a behaviour of a neighbouring
unit, that assumption is asserted as well.

11.2 Properties
---------------

The properties of the flip path, scheduler and register crossing are listed
below with the proof property that each one restates.

.. table:: Bound properties

   ==================================  ======================  ================  ========================================
   Property                            Checker                 Proof property    Check
   ==================================  ======================  ================  ========================================
   ``a_busy``                          ``asb_flip_sva``        ``f_busy``        busy count of every slot at most the
                                                                                 issues in flight plus three admission
                                                                                 stages
   ``a_busy_exact``                    ``asb_flip_sva``        ``f_busy_exact``  busy count equal to the issues of the
                                                                                 current epoch in the pool, in stages A
                                                                                 and D and in the count stage
   ``a_epoch_seen``                    ``asb_flip_sva``        ``f_epoch_seen``  registered epoch one cycle behind the
                                                                                 input
   ``a_pool_room``, ``a_pool_order``   ``asb_flip_sva``        pool model        results in issue order, at most 32 in
                                                                                 flight
   ``a_tokens``                        ``asb_flip_bank_sva``   ``f_tokens_*``    entries written equal entries taken or
                                                                                 reported stale plus entries held, per
                                                                                 channel, in both bank types
   ``a_fits``                          ``asb_flip_bank_sva``   ``f_fits_*``      count and use within the channel's share
   ``a_room``                          ``asb_flip_bank_sva``   ``f_room_*``      the reservation count equals the
                                                                                 entries reserved less those taken from
                                                                                 the queue, and the room shown follows
                                                                                 from it
   ``a_live``                          ``asb_flip_bank_sva``   ``f_live``        an update or toggle request leaves with
                                                                                 a current epoch and an unrecycled slot
   ``a_rsv_room``, ``a_wr_rsv``        ``asb_flip_bank_sva``   merge model       reservations within the room shown,
                                                                                 writes exactly as reserved one cycle
                                                                                 later
   ``a_own``                           ``asb_flip_syn_sva``    ``f_own``         every update is the next entry written
                                                                                 for its own channel, with the same slot,
                                                                                 row index and value
   ``a_own_live``                      ``asb_flip_syn_sva``    ``f_live``        the stamp of that entry as written is
                                                                                 live
   ``a_shadow_room``                   ``asb_flip_syn_sva``    entry model       the checker's copy of the entries of
                                                                                 each channel never overflows
   ``a_rule``                          ``asb_sched_prog_sva``  ``f_rule_*``      a group start meets the issue rule, with
                                                                                 the own issue on the bus counted as busy
   ``a_progress``                      ``asb_sched_prog_sva``  ``f_progress_*``  a channel that is ready with work left
                                                                                 is granted within 6 cycles
   ``a_owner``                         ``asb_sched_sva``       ``f_owner_*``     the calendar owner is granted whenever
                                                                                 it can issue
   ``a_complete``                      ``asb_csr_sva``         ``f_complete``    PREADY within 48 APB cycles of an access
   ``a_not_hung``                      ``asb_csr_sva``         ``f_not_hung``    the crossing, once closed, opens again
                                                                                 within 48 APB cycles outside the resets
   ``a_at_most``                       ``asb_csr_sva``         ``f_at_most``     a request is applied at most once
   ``a_okay_once``                     ``asb_csr_sva``         ``f_okay_once``   an access that ends without PSLVERR
                                                                                 sent its request, which was applied
                                                                                 exactly once
   ``a_error_none``                    ``asb_csr_sva``         ``f_err_none``    an access that ends with PSLVERR and
                                                                                 without a served answer was not applied
   ``a_error_once``                    ``asb_csr_sva``         ``f_err_once``    an access that ends with PSLVERR after
                                                                                 a served answer was applied exactly once
   ``a_clean_ok``                      ``asb_csr_sva``         ``f_clean_ok``    an access with no reset from its setup
                                                                                 phase on ends with a served answer
   ``a_reset_wait``                    ``asb_csr_sva``         ``f_reset_wait``  an access held in core reset ends within
                                                                                 34 APB cycles
   ``a_reset_err``                     ``asb_csr_sva``         ``f_reset_err``   such an access ends with PSLVERR and
                                                                                 without a served answer
   ==================================  ======================  ================  ========================================

11.3 Differences from the proofs
--------------------------------

The flip proof drives the pool as a pipeline of six cycles, while the checker
keeps its own in-order model of up to 32 issues, so the busy bound is 35. The
bank proofs hold the flush input low. In simulation an epoch change flushes
the channel's share, so the token counts of the channel restart with the
flush, and a reservation whose channel is flushed in the write cycle is
expected to write nothing. The proofs count the register crossing bounds in
cycles of a base clock at clock ratios between 1:2 and 2:1. The checker counts
APB cycles, because the testbenches run the APB clock at 7.3 ns (1.9 ns in the
single-channel build) against a core clock of 2.5 ns.

11.4 Deliberate test bugs
-------------------------

The faults below are deliberate test bugs. Each is a one-line change to a
copy of the RTL, never to the product, and is run with the unit test of its
module, with ``ASB_RTL_DIR`` pointing the testbench at the copy. A failed
assertion stops the simulation, so the table gives the assertion that fired
first, with the cocotb test and the simulated time at which it fired. S3,
S4 and S5 were run on the design as it stands.

.. table:: Deliberate test bugs for the bound checkers

   ====  ==========================================  ====================  ================================  ==========
   ID    Fault                                       Caught by             Test, time                        Unit test
   ====  ==========================================  ====================  ================================  ==========
   S1    syndrome bank update value inverted in      not known             not finished                      not known
         bit 0 for row index 3
   S2    syndrome bank flush leaves the use count    not known             not run                           not known
         as it was
   S3    the core answers a request refused in       ``a_error_once``      ``test_core_reset``, 48,914 ns    fails
         core reset as applied
   S4    an access ended by the grace time or        ``a_okay_once``       ``test_core_reset``, 48,914 ns    fails
         refused in core reset answers without
         PSLVERR
   S5    own issue on the bus not counted as busy    ``a_rule``            ``test_program_4x100``,           fails
         by the issue rule                                                 1,275 ns
   ====  ==========================================  ====================  ================================  ==========

The flip path unit test of S1 did not finish its four-channel build in the
time of the run, and S2 was not started, so neither is known to be caught on
the design as it stands. On the earlier syndrome banks S1 was caught by
``a_own`` and S2 by ``a_room``.

The earlier runs of S3 and S4 were made on the former register crossing,
whose checker had the outcome property ``a_exactly``. In the present crossing
the outcome of an access is decided by the answer word alone. S3 sets
``applied`` in the answer to a request that the core refused in reset, so
the access ends with the PSLVERR of a served access although the request was
never applied, and ``a_error_once`` fires. S4 removes PSLVERR from every
access that ends without a served answer. The first such access of the unit
test ends OKAY without having sent a request, and ``a_okay_once`` fires in
the same cycle in which ``a_reset_err`` would. The register unit test ran its
full build (APB clock 7.3 ns). The seven cocotb tests ahead of
``test_core_reset`` passed, and the tests after it did not run.

The room property compares the whole reservation count with the entries
reserved and not yet taken from the queue, so a count that leaks one entry at
a flush fails it at the next cycle, as S2 did on the earlier banks. The scheduler unit test shows each issue
to its flip path stand-in one cycle after it reaches the bus, as the flip path
sees it, and ``test_own_issue_busy`` runs single-cycle group decodes with clean
groups between them, so that the next start is often next to the group whose
issue is still on the bus. The model counts the starts that only that issue
holds back, and the test requires at least 20. S5 is row M54 of the fault
table. Run with every test of the four-channel scheduler build, it fires
``a_rule`` in ``test_program_4x100``, the first test, which stops the run.
``test_own_issue_busy`` was not run alone against S5 on this design.

12 Underrun and late rejection
==============================

The tests of this section stand in ``dv/top/fault_tests.py`` and are named
``fault_tests:<test>`` in the test lists. They need a map of two channels,
so the single-channel build leaves them out. ``tx_underrun`` runs in the
default build of ``make test`` (about 10 minutes), and ``late_reject``
(about 26 minutes on a shared machine) in ``make test-long`` only.

.. table:: Underrun and late-rejection tests

   ===================  ==========================================================  ======
   Test                 Stimulus and check                                          List
   ===================  ==========================================================  ======
   ``tx_underrun``      2x200G, both clients on ``i_tx_*`` with channel 0 first     CI
                        whenever ``o_tx_space`` shows room, and the transmit line
                        looped back to the receive input without noise; one run in
                        which both clients keep up and one in which the client of
                        channel 1 stops for 800 cycles; every whole superframe of
                        each channel on ``o_tx_sym`` equals the model's line with
                        the rows that carry no client byte zero-filled; with the
                        lag, channel 1 has zero-filled rows, TX_UNDERRUN grows
                        and its event and ``o_irq`` are raised, while channel 0
                        keeps its counter, its event and, cycle for cycle from
                        its first marker, the line of the other run; the
                        loopback delivers every block of both channels
                        bit-exact with the model of the received line and none
                        with TUSER
   ``late_reject``      2x200G, channel 0 at sigma 14.2 and channel 1 clean, then   long
                        carrying the drain chain, then at sigma 14.2 with a
                        saturated row group in every block; every delivered
                        block of channel 1 is bit-exact with the model or
                        flagged, channel 0 is bit-exact and identical in data,
                        TLAST, TUSER and cycle to the clean run, no stale
                        operation, LATE_REJECT of channel 1 is above zero in a
                        loaded run and agrees with its event and ``o_irq``, and
                        channel 0 has no late rejection or abandoned program
   ``admission_skew``   4x100G at sigma 14.1, SCALE 0x235F, SYNC THR 5, LOCK 1      CI
                        and UNLOCK 3, rotation 150, superframe starts drawn up to
                        120 ticks apart, two superframes; LATE_REJECT of every
                        channel is zero, as in the model, with no event, and
                        SLOT_USED and the other counters, every block and every
                        beat's cycle equal the model's
   ``relock_drain``     1x400G noiseless, SYNC LOCK 1 and UNLOCK 1, one cycle of    CI
                        random levels inserted at channel position 1,490 to
                        1,499 of the fourth superframe, so the next marker is
                        missed and found in the following cycle; the block in
                        delivery ends bit-exact, each beat in its launch cycle,
                        and the new chain's first block follows as a packet of
                        its own
   ``crowded_bank``     1x400G at sigma 12.4, SYNC LOCK 1; from the second          CI
                        superframe, two hard decisions of every Hamming word
                        inverted among its information bits in rows ``r`` with
                        ``r mod 48 = 13``, in every row group but group 0; no
                        assertion fires, and blocks, beat cycles and counters
                        equal the model's
   ===================  ==========================================================  ======

Both runs of ``tx_underrun`` start from a core reset. Zero-filled rows are
counted only after 1.3 superframes of the line, once the clients are ahead,
so the rows filled before the first client beat do not count. The
specification counts an underrun for every zero-filled row, and the
Interface document counts the transmit cycles in which rows were
zero-filled, so the test expects TX_UNDERRUN to grow by at least one and by
no more than the number of zero-filled rows. The counters and INT_STATUS are
read while the clients still run, because the buffers run dry, and count
underruns, once the clients stop. The loop adds no noise, so a block with
TUSER on the receive side can only come from the transmit line.

The drain chain reproduces the drain case of the flip unit through the line.
The errors are added to the staircase rows of channel 1 after encoding, so
they sit in valid Hamming words and reach the outer decoder unchanged. In
superframe 1, block 1 holds three errors in each of 486 columns, all in the
11 rows of toggle bank 0, and block 2 holds one error in the row of each of
those columns, so each of the 486 codewords of the group of blocks 1 and 2
starts with four errors. Blocks 3 to 5 each hold one error in a codeword of
the next group for every three blocked codewords of the group before, and
six codewords of the group of blocks 5 and 6 decode with three errors. The
program that follows the event of block 6 then unblocks two groups in each
of its first two passes, and the group of blocks 1 and 2, now the tail
group, decodes in the third pass with about eleven toggle rows per issue
cycle into bank 0 of the block that leaves at the next event. About one
blocked codeword in six is miscorrected instead of failing, which the model
follows. The drain chain forces late rejections on seed 1. The saturated row
groups fill the flip-path share of channel 1 but have forced none, so the
test requires a late rejection from either stimulus and not from each.

``admission_skew``, ``relock_drain`` and ``crowded_bank`` end their lines a
few ticks past whole superframes of every channel, after the event of block
6 and before that of block 0, so the design has run the same programs as the
model, and their counters are compared with the model's after the flip path
has settled. Each beat of a packet equal to the model's must leave 33 cycles
after the input cycle of the tick that launches it (Specification, End to
end). PREFEC may count the ticks of a channel ahead of its first lock or
not, because the Interface document leaves that open. ``relock_drain`` also
follows the block in delivery beat by beat. The model runs no decode program
after a block event that a chain stopped by a loss of frame never reaches.
The three tests fail on release 1.0 and are listed as known
failures.

13 Fault injection
==================

13.1 Design
-----------

The fault table (``dv/mutants/mutants.csv``) holds one-line faults of the
RTL. Every row is a deliberate test bug, applied only to a copy of ``rtl/``
under ``build/mutants``, never to the product. A row gives the unit, the
kind of line (control or data), the file and line, the old and the new
text, the test that must catch the fault and its status. ``make mutants``
applies each row to its own copy and runs its test there, after checking
that the old text still stands on its line and that every named test passes
on the unchanged RTL.

A row's test is a pytest node, optionally followed by ``@`` and the name of
one cocotb test of that node, which is then the only test run. The test is
the unit's own test or a named top-level test. A fault is killed when that
test fails in its test body. A copy that does not build, a test stopped by
the wall clock, a test that does not run and a named cocotb test that is
missing from the run log are no kill, and a survivor fails the run unless it
is proved equivalent (section 13.3) or waived with a reason. At most two rows
may be waived.

13.2 Drawing
------------

``scripts/mutants.py draw`` picks lines with ``shuf`` on a fixed seed until
each named unit has five rows, counting the rows already on its files, and
keeps each unit's rows half in control logic. Only lines of product logic
are drawn. Comments, declarations, lines that assign a constant and nothing
else (reset values, defaults and table entries), assertions and the blocks
compiled for simulation only are left out. The fault of a drawn line is the
first operator of the list below that applies to it.

.. table:: Fault operators, in the order they are tried

   ====================  ================
   Old text              New text
   ====================  ================
   ``==``, ``!=``        ``!=``, ``==``
   ``&&``, ``||``        ``||``, ``&&``
   ``<``, ``>=``         ``>=``, ``<``
   ``+ 1``, ``- 1``      ``- 1``, ``+ 1``
   ``1'b1``, ``1'b0``    ``1'b0``, ``1'b1``
   ``^``, ``&``          ``|``
   ``~``, ``!``          removed
   ====================  ================

A line is control logic when it holds a condition, a handshake or a count
(``if``, ``case``, valid, ready, state, count, busy, pending and the like).
The table is committed before its new rows are run. A row leaves it only when
its copy does not build or its line is gone, and later draws only add rows.
``scripts/mutants.py add UNIT FILE:LINE`` adds a row for a line that a new
test was written against, with its fault taken from the same operator list.

The units of the draw and their sources are listed below. asb_blk_mem has no
testbench of its own, and its faults are run against the syndrome unit test,
which drives its arrival, readout and toggle ports, or against a named
top-level test. The flip path is drawn in four parts. The rows drawn before
that split keep the unit name ``flip``.

.. table:: Units of the fault table

   ==============  =================================================  ===========================
   Unit            Sources                                            Default test
   ==============  =================================================  ===========================
   ``demap``       ``asb_demap``                                      ``dv/unit/demap``
   ``chase``       ``asb_chase*``                                     ``dv/unit/chase/test_chase.py``
   ``frm_rx``      ``asb_frm_rx*``                                    ``dv/unit/frm_rx``
   ``bch_pool``    ``asb_bch_*``                                      ``dv/unit/bch_pool``
   ``syn``         ``asb_syn*``                                       ``dv/unit/syn``
   ``blk_mem``     ``asb_blk_mem*``                                   ``dv/unit/syn``
   ``flip_adm``    ``asb_flip``, ``asb_flip_adm*``                    ``dv/unit/flip``
   ``flip_tog``    ``asb_flip_tog_bank``                              ``dv/unit/flip``
   ``flip_syn``    ``asb_flip_syn_bank``                              ``dv/unit/flip``
   ``flip_merge``  ``asb_flip_merge``, ``asb_flip_sel``,              ``dv/unit/flip``
                   ``asb_flip_form``
   ``sched``       ``asb_sched*``                                     ``dv/unit/sched``
   ``egress``      ``asb_egress*``                                    ``dv/unit/egress``
   ``csr``         ``asb_csr*``                                       ``dv/unit/csr``
   ``tx``          ``asb_tx*``                                        ``dv/unit/tx``
   ==============  =================================================  ===========================

``make mutants-draw`` draws the units of ``DRAW_UNITS`` up to five rows each
(asb_blk_mem, asb_syn and the four parts of the flip path by default).

13.3 Survivors
--------------

A fault that its test does not kill gets a new test written from the
specification, or a proof that the faulty copy is equivalent to the product.
The proofs stand in ``dv/mutants/equiv``. Each holds a miter of the product
and a copy of the changed files with the fault applied and every module and
package renamed, and proves by k-induction that their ports agree after a
common reset. Where the unit document leaves an order free, the miter
compares the values as a set. The proofs also assert that the state of the
two copies stays related, which makes them inductive. ``make mutants`` runs
each proof in place of the row's test, and a proof that does not pass fails
the row.

.. table:: Faults shown equivalent by proof

   ====  ==================================================  ==================================================
   Row   Fault                                               Reason
   ====  ==================================================  ==================================================
   M38   the padding of the scheduler's busy vector cleared  slot 7 of the vector is never read
   M40   the cubic root table keeps the third root in place  the set of error positions is unchanged, and the
         of the first                                        order of ``o_pos`` is free (asb_bch_pool unit
                                                             document, section Ports)
   M41   the pool's snapshot register also loaded without a  the lanes read the snapshot only in the cycle after
         valid G1 or G2 issue                                a valid G1 or G2 issue loaded it
   ====  ==================================================  ==================================================

M41 is proved on a pool of one lane and two channels, because the snapshot
logic does not depend on the number of lanes and every lane is the same
module. At most two rows may be waived without a proof. M09 and M31 are
waived. M09 changes the reset value of the stage-2 tick of the egress. Its
extra tick reaches stage 5 without rows while the state of every channel is
still at its reset value, and the output traces of product and fault are
identical over 6,000 cycles on 3 seeds in both builds. The fault holds only
from reset, so the partitions of an equivalence checker cannot show it, and
a miter must hold two whole copies of the egress. No proof of M09 stands.
The proof runs made on it are listed below.

* A miter with the output FIFO cut away at its input registers: the
  frontend did not finish reading asb_egress. With four channels its process
  lowering was still running after 500 s. With one channel and the row,
  placement and count modules black-boxed, one copy took four minutes to
  read, and the optimization before the proof did not finish in 400 s.
* A miter of two whole copies with one channel and an output FIFO of four
  entries took 40 minutes and 4.4 GB to prepare on a loaded machine, and the
  property-directed engine found a counterexample at step 12. In it the
  control of both copies is identical and one data bit of a full beat
  differs. The registers without reset start from independent values in the
  two copies, which alone can give such a difference. This is not resolved.

M31 was shown equal by an equivalence checker on the changed partition, but
that run is not part of the repository.

13.4 Results
------------

The results of the fault table by unit are given below, from ``make mutants``
on the design as it stands.

.. table:: Fault injection results

   ==============  =====  =======  ======  ======  ======
   Unit            Rows   Control  Killed  Proved  Waived
   ==============  =====  =======  ======  ======  ======
   ``demap``       5      2        5       0       0
   ``chase``       5      3        5       0       0
   ``frm_rx``      5      3        5       0       0
   ``bch_pool``    5      3        3       2       0
   ``syn``         6      4        5       0       1
   ``blk_mem``     3      1        3       0       0
   ``flip``        3      2        3       0       0
   ``flip_adm``    4      2        4       0       0
   ``flip_tog``    5      3        5       0       0
   ``flip_syn``    3      2        3       0       0
   ``flip_merge``  5      3        5       0       0
   ``sched``       5      4        4       1       0
   ``egress``      5      3        4       0       1
   ``csr``         5      3        5       0       0
   ``tx``          5      3        5       0       0
   Total           69     41       64      3       2
   ==============  =====  =======  ======  ======  ======

The table has no rows M18 (the lane mask of the scheduler's program), M58
(the channel decode of the syndrome store's load) and M77 (a column compare
of the merge), because their lines are gone from the RTL. The rows of the
flip-path admission stand in the files of its two stages with their text
unchanged.

Rows M26 and M34 lie in asb_blk_mem and are counted under the syndrome unit,
of which asb_blk_mem was part when they were drawn. The files of asb_blk_mem
therefore hold five rows, and asb_syn holds four rows of its own, the waived
M31 among them. The rows of the four parts of the flip path are M62 to M79,
and the rows of the flip path as a whole count toward their files. M65 (the
compare of the column-vector wait in the admission) and M74 (the pending
flag of the entry cycle in the merge) are killed by ``test_cv_wait``, which
makes records wait for the channel's column vectors with no block event near
and checks that the next group is never flagged pending. No other flip test
kills them.

M56 moves slots 0 to 3 of a toggle bank into the array of 33 rows and slots
4 to 6 into the array of 44 rows. The macros under both arrays have 64 rows,
so the moved rows are stored and read back unchanged, and the data checks
of the syndrome unit test do not see the fault. The unit test also binds a
check to every toggle instance that each access stays within the rows of its
array as the asb_blk_mem unit document gives them (section Organisation),
and that check kills M56.

M19 and M50 are run against ``test_tx_out.py``, which checks the output queue
against a queue model in every cycle of a fixed run of 4,000 cycles. The
transmit unit test has no cycle bound on its wait for accepted symbols, and
on M50 it ran until the wall clock stopped it after 18 minutes, which is no
kill. Every other row names the pytest node and, where the runner allows it,
the cocotb test that failed first on its fault, so that only that test runs.
The runners of ``frm_rx`` and ``flip`` count their own selection of cocotb
tests and run whole.

``make mutants`` took 717 s with ``JOBS=8`` on an 8-core machine that also
ran the test step of ``make ci``, over the first 68 rows, all passing. M79,
drawn after that run, is killed by the flip unit test. The proofs start
first, because the proof of M40 is among the longest jobs (389 s with
``JOBS=1``), and the flip rows that need the whole flip unit test take up
to 344 s each.

14 Formal proofs
================

The proofs of ``formal/`` are run by ``make formal`` with SymbiYosys, each
task with a limit of 600 s. Each property is also written as a concurrent
assertion in the checkers of section 11. A bounded proof states its depth
and the reason that the depth covers the behaviour in its proof file. The
proofs are listed below.

.. table:: Proofs

   =======================  ====================================  ==================  ==============================
   Proof                    Properties                            Engine              Scope
   =======================  ====================================  ==================  ==============================
   ``asb_csr`` (3 tasks)    register crossing, see the asb_csr    BMC                 depth 48 from an idle
                            unit document                                             crossing with the link open
   ``asb_egress_fifo``      order, bytes, count, hold, overflow   PDR                 unbounded
   ``asb_flip``             busy counts, epoch seen               k-induction         unbounded, depth 10
   ``asb_flip_syn``         tokens, share bounds, reservation     k-induction         unbounded, depth 4
                            count and room, live and own updates
   ``asb_flip_tog``         tokens, share bounds, reservation     k-induction         unbounded, depth 4
                            count and room, live requests
   ``asb_sched``            issue rule, owner, progress           PDR                 unbounded
   =======================  ====================================  ==================  ==============================

A share of one channel holds at most 16 entries of a bank. The two bank
proofs are unbounded. Their harnesses also assert the invariants below,
which make the induction step hold. They are lemmas of the harnesses rather
than properties of the unit and have no bound checker.

- The entries reserved and not yet written are the difference between the
  reservation count and the write count, and between the use count and the
  entry count of each share.
- The read pointer of each share lies inside the share, and its write
  pointer is the read pointer plus the entry count, wrapped at the share
  size.
- In the syndrome bank, every queued entry and the output register hold the
  entry's stamp in the low bits of the value and its channel above them.

The toggle bank needs no invariant on its entries, because its request
register keeps the stamp of the entry it holds, and the live request check
reads that stamp.

The register crossing proofs take the synchronizer of the harness, whose
delay of two or three cycles is chosen for each bit and each change by a
free input. Their depth of 48 steps holds up to 24 edges of each clock.
That covers an access with its answer and a reset across it, but neither
the whole 32-cycle wait of an access held in core reset nor, in every case,
the access after an APB reset, whose crossing reopens within 5 core and 20
pclk cycles. The reset sweep of the register unit test checks those cases
in simulation. Unbounded runs did not finish within 600 s.

The results below are from the ``make formal`` step of one ``.ci/run`` on
an 8-core machine that also ran two long simulations (157 s in all, the
tasks side by side).

.. table:: Proof results

   =============================  ===============================  ======
   Proof                          Result                           Time
   =============================  ===============================  ======
   ``asb_csr:steady``             bounded, depth 48                85 s
   ``asb_csr:core_reset``         bounded, depth 48                126 s
   ``asb_csr:apb_reset``          bounded, depth 48                157 s
   ``asb_egress_fifo``            proved, unbounded                54 s
   ``asb_flip``                   proved, k-induction at depth 10  49 s
   ``asb_flip_syn``               proved, k-induction at depth 4   23 s
   ``asb_flip_tog``               proved, k-induction at depth 4   13 s
   ``asb_sched``                  proved, unbounded                35 s
   =============================  ===============================  ======

15 Coverage
===========

15.1 Targets
------------

Line and branch coverage is measured with Verilator, because the simulator
of ``make test`` counts none. Every testbench is therefore built a second
time with instrumentation. The two targets below measure it.

.. table:: Coverage targets

   =======================  ============================================  ==================================  ===========
   Target                   Runs                                          Pass rule                           Run by
   =======================  ============================================  ==================================  ===========
   ``make coverage``        the unit testbenches of the ten units         90% of lines and of branches in     ``make ci``
                                                                          every unit
   ``make coverage-top``    the unit testbenches, then the top-level      90% of lines and of branches in     release
                            tests of ``make test`` on each build of       every unit of the merged figure
                            ``COVER_TOP_BUILDS`` (the single-channel
                            build by default)
   =======================  ============================================  ==================================  ===========

The top-level runs do not fit the time of the per-landing checks, so only
``make coverage-top`` has them. The tests of a unit that build into folders of
their own run side by side (two for asb_syn, three for asb_tx). The four
tests of the flip unit share the models of its two channel counts, so the
block event test builds both first, and the other three then run side by
side on them. Its report gives the merged figure of each
unit and, beside it, the figure of the unit testbenches alone. Both targets
write the uncovered lines and branch arms of every file to
``build/coverage/summary.txt`` and annotated sources to
``build/coverage/annotated``.

15.2 Instrumented top-level build
---------------------------------

Each build variant is verilated once, and every top-level test of the
variant reuses that build. ``make coverage-top`` runs the unit testbenches
first, then builds the variants ``COVER_BUILD_LANES`` at a time (one by
default, because a build of the default variant takes about 4 GB to
verilate), and then runs the top-level tests of every variant in one pass of
``JOBS`` workers, the longest first. A failed step does not stop the later
ones, so the report shows all that ran, and the target fails at its end.
The report merges the top-level runs of the builds named in
``COVER_TOP_BUILDS`` only. Three settings keep the build small:

* Only the signals of ``asb_top`` are writable, because the tests drive its
  ports alone. Every other signal is readable.
* No module is inlined. Inlined into the top, the default build came to 4.6
  million lines of C++.
* ``SYNTHESIS`` is defined, which leaves out the assertion regions of the
  RTL as in the netlist. Those regions are excluded from the figures, and
  ``make test`` runs them.

The generated C++ is compiled file by file, ``COVER_BUILD_JOBS`` files at a
time, with the construction and coverage tables unoptimised and the
evaluation code at ``-O1``.

Modules that are not inlined still do not share their code between
instances. Verilator substitutes the signals that instances share across
module boundaries, and its dataflow optimizer shares subexpressions across
them, so every bank and lane instance gets functions of its own. Without
instrumentation the default build came to 3.4 million lines of C++. With
instrumentation and the dataflow optimizer turned off (``-fno-dfg``) it came
to 4.1 million lines in 749 files, of which the syndrome banks took 1.2
million and the toggle queue banks 0.5 million. With the per-instance leaves
also marked as hierarchical blocks (``--hierarchical``), the pool lanes,
Chase lanes, marker comparators and flip entry formers were verilated once
each, but the syndrome banks, toggle queue banks and flip path banks stayed
in the top, which came to 3.4 million lines in 716 files. These two options
are not used, because the test runner does not pass them and a hierarchical
block hides its signals from the invariant checkers.

The leaves instantiated per lane, bank or channel (the pool lanes, Chase
lanes, marker comparators, syndrome banks, toggle memory banks, flip path
banks and transmit remainder slices) are not instrumented in this build, so
their merged figures are those of their unit testbenches. The macro models
are never counted. The build carries the cover properties of
``dv/linecov/asb_top_cover.sv`` but not the bound checkers of ``dv/sva``,
which ``make test`` runs. The invariant checkers of section 8 are turned off
(``ASB_INV=0``), because cocotb does not see the generate blocks of this
build as arrays and the checkers index them (``g_ch[c]``). The top-level
tests still check every output against the model. ``sizing_1x400g`` asserts
that the checkers are on, so it cannot pass in this run.

15.3 Exclusions
---------------

Code is excluded only where it cannot be reached, and every entry of
``dv/linecov/exclusions.txt`` gives its reason. The entries are the
assertion regions (```ifndef SYNTHESIS``) and the functions evaluated only
at elaboration. Cover points are never excluded.

15.4 Cover points
-----------------

Each cover point of section 5 is a cover property bound into ``asb_top`` by
``dv/linecov/asb_top_cover.sv``, named ``c_`` followed by the point's name,
and counted in cycles. The simulator of ``make test`` counts no cover
property, so the same module also counts every point in a counter of its
own, from the same condition, and prints the counts from its final block.
The counters start at zero and are never reset, because several tests
reset the core between their runs.

The module is bound into the builds with assertions, which serve ``make
test``, and into the replay builds of ``make test-long``. It is left out of
the build without assertions that records a replayed run, because a cover
property would step that build down to the slower program. Each top-level
run keeps its counts in ``cover_points.txt`` beside its results, and
``dv/linecov/points.py`` adds them up by build at the end of ``make test``
and of ``make test-long``. A point hit in no run fails ``make test``, and
``make test-long``, whose list leaves out the framing tests, only lists
them. A run of ``make test`` that selects tests with ``TEST_ARGS`` skips
the count. The
instrumented single-channel build of ``make coverage-top`` counts the
properties with Verilator as well, and reports them without a pass rule.

The pass of a G1 decode for ``tail_flip_last`` is inferred from the issue
stream. A decode starts a new pass when its role comes no later in the pass
order than the previous decode of the channel, or when it repeats the role
and a lane goes back to a lower or equal codeword, which a decode in
progress never does. A pass without any decode is not seen, so the count can
be low but never high. ``rotation`` counts a symbol offset other than 0 once
any channel has left HUNT, because the offset is held from then on.

15.5 Measured figures
---------------------

``make coverage-top`` has not run to its end. The figures below were
measured by ``make coverage-report COVER_UNITS="demap chase frm_rx bch_pool
syn egress csr sched tx" COVER_TOPS=single`` on the unit runs of
``make coverage`` and the nine top-level tests of the single build. The flip
path's unit run was stopped unfinished by the time limit of the run, so its
figures come from the top-level runs alone.

.. table:: Merged coverage, single build and unit runs

   ==========  ===================  ===================  ===============
   Unit        Lines                Branches             Unit runs alone
   ==========  ===================  ===================  ===============
   asb_demap   47 / 47 (100%)       14 / 14 (100%)       100% / 100%
   asb_chase   154 / 154 (100%)     32 / 32 (100%)       100% / 100%
   asb_frm_rx  231 / 233 (99.1%)    78 / 79 (98.7%)      99.1% / 98.7%
   asb_syn     442 / 452 (97.8%)    143 / 144 (99.3%)    97.8% / 99.3%
   asb_bch     143 / 143 (100%)     42 / 42 (100%)       100% / 100%
   asb_flip    878 / 885 (99.2%)    226 / 243 (93.0%)    not run
   asb_sched   167 / 167 (100%)     77 / 77 (100%)       100% / 100%
   asb_egress  346 / 348 (99.4%)    115 / 116 (99.1%)    99.4% / 99.1%
   asb_tx      430 / 430 (100%)     161 / 162 (99.4%)    100% / 99.4%
   asb_csr     232 / 234 (99.1%)    126 / 127 (99.2%)    99.1% / 99.2%
   asb_top     24 / 24 (100%)       3 / 4 (75.0%)        no unit run
   shared      31 / 31 (100%)       12 / 12 (100%)       100% / 100%
   Total       3125 / 3148 (99.3%)  1029 / 1052 (97.8%)  99.3% / 99.4%
   ==========  ===================  ===================  ===============

The missed branch of ``asb_top`` selects the programmed channel map, which
only a build with the scheduler takes. The cover points counted in the same
run are listed below. The three framing points are reached by
``marker_corruption`` and the isolation tests, which the single build does
not run.

.. table:: Cover point counts, single build

   ==================  ======
   Cover point         Cycles
   ==================  ======
   ``tail_flip``       4
   ``tail_flip_last``  2
   ``double_flip``     1557
   ``reject_g1``       27
   ``reject_g2``       24
   ``three_errors``    933
   ``frozen_update``   4
   ``fin_update``      1686
   ``exit_uncorrect``  576
   lock retry          0
   tolerated miss      0
   loss of frame       0
   soft reset          1
   rotation            3003
   idle cycles         417
   underrun            2519
   ==================  ======

The unit runs took 179 s (demap), 689 s (chase), 588 s (frm_rx), 463 s
(bch_pool), 335 s (egress), 512 s (csr), 2,106 s (syn), 469 s (sched) and
1,070 s (tx) with ``JOBS=2``. The instrumented single build took 581 s with
``JOBS=3`` (98 s of it verilating), and the report 4 s. The default build
verilated in 1,043 s, and its compile was stopped unfinished.

A later set of unit runs, with the side-by-side runs of section 15.1, ran
every unit to its end with ``JOBS=2`` on a machine under a load average of
30 to 60. The flip unit run took 2,598 s (1,547 s for the block event test
with both builds, then 928 s for the other three side by side) and reached
1,179 of 1,191 lines (99.0%) and 308 of 320 branches (96.2%) alone. The other
runs took 286 s (demap), 416 s (chase), 341 s (frm_rx), 330 s (bch_pool),
1,067 s (syn), 359 s (egress), 181 s (csr), 324 s (sched) and 962 s (tx).
``make coverage-report`` over them gave 99.2% of lines and 98.5% of
branches, every unit at 96.2% or more of both. In that session the default
build with the hierarchical blocks of section 15.2 compiled about ten of its
716 files a minute with two jobs, and it and the single build were stopped
unfinished, so no top-level run and no cover point count belongs to it.

The cover points were counted in the session of this change in the runs
below, each with the settings of its make target: ``window_edges``,
``awgn_1x400g``, ``marker_corruption`` and ``tx_line/chmap=0`` of ``make
test`` on the default build, ``fault_tests:tx_underrun`` of a pinned run
of ``make test``, and the three counter runs of the build without Chase in
``make test-long`` (replays). No run of ``make test`` ended whole in the
session.

.. table:: Cover point counts, session runs

   ======================  ==========  ===========  ==============
   Cover point             make test   tx_underrun  make test-long
   ======================  ==========  ===========  ==============
   ``tail_flip``           5           0            0
   ``tail_flip_last``      1           0            0
   ``double_flip``         794         0            157
   ``reject_g1``           23          0            18
   ``reject_g2``           24          0            18
   ``three_errors``        474         0            934
   ``frozen_update``       59          0            30
   ``fin_update``          723         0            1,604
   ``exit_uncorrect``      576         0            960
   lock retry              1           0            0
   tolerated miss          0           0            0
   loss of frame           0           0            0
   soft reset              0           0            0
   rotation                2,974       0            0
   idle cycles             185         0            7,194
   underrun                1,555       527          0
   ======================  ==========  ===========  ==============

Three points stayed at zero. ``marker_corruption`` ends once its two blocks
are out (7,452 core cycles in this run), before the line reaches the
corrupted marker of superframe 5 (line cycle 7,650), so no marker is missed
while locked and tolerated miss is not reached (K79). Loss of frame and
soft reset are reached by ``target_tests:isolation/chmap=1`` and
``rx_reset_one_channel``, which had not ended in the session.

16 Register crossing
====================

16.1 Synchronizer model
-----------------------

The register crossing is verified with a simulation model of the
synchronizer wrapper in place of its RTL (``dv/sim/asb_sync.sv``). The model
has the module name, parameters and ports of the wrapper. It keeps one
sample of its input more than the wrapper's flops, and each bit is taken
from either of the last two, so that a change of a bit leaves after
``STAGES`` or ``STAGES + 1`` destination cycles. With ``STAGES = 2`` a change
therefore takes two or three cycles, as in a two-flop synchronizer, and
bits changed in one cycle can leave a cycle apart. A bit stays on the longer
path while moving back would skip a pulse of one cycle, so the changes of a
bit are never lost and never reordered.

The delays are drawn only when the run gives ``+asb_sync_random=SEED``.
Each instance seeds its own generator from the seed and a hash of its
instance path and draws one choice per bit and cycle, so two runs with the
same seed, clocks and inputs give the same delays. Without the plusarg every
change leaves after ``STAGES`` cycles, and from the first clock edge on the
output equals the wrapper's in every cycle.
The self-check ``test_sync_model`` drives 3,000 cycles of random input with
pulses of one cycle into an 8-bit instance and checks, for every change,
the value, the order and the delay in both modes, that launches are split
in the random mode, and that the same seed repeats the output and another
seed does not. It runs the wrapper's RTL on the same input as well and
requires the fixed mode to match it in every cycle. That run is the one that
counts the wrapper's lines in the coverage figures, because every other
instrumented build takes the model.

16.2 Where the model is used
----------------------------

The model replaces the wrapper in every build of the register unit test,
and every run there turns the random delays on with ``ASB_SEED`` (1 unless
set). Every top-level build also takes the model, with the delays fixed at
two cycles, so the other top-level tests, and the isolation tests that
compare two runs cycle by cycle, see the cycles of the wrapper. The tests
that reset one domain alone (``build_tests:core_reset`` and
``build_tests:apb_reset``) turn the random delays on with the run's seed in
every build. The delays are random in these two tests only, because the
top-level builds are shared by all tests, and showing that every top-level
test and comparison is indifferent to the delays would cost a full
top-level run per change of the model. The four-state start test of
the crossing (``tb_csr_x``) keeps the wrapper, because it checks the
wrapper's own flops from unknown values.

16.3 Reset sweep
----------------

``test_crossing`` runs the sweep below on the full build at each clock
ratio of the unit test, with the APB clock at 7.3, 4.9, 2.7 and 1.3 ns
against the 2.5 ns core clock.

.. table:: Reset sweep

   ===================  ==============================================================
   Item                 Values
   ===================  ==============================================================
   Core reset alone     1, 2 and 24 core cycles, driven at a core clock falling edge
   APB reset alone      1 and 4 pclk cycles, driven at a pclk falling edge
   APB reset pair       two resets of 1 pclk cycle, 1, 2, 4, 8, 12 and 16 pclk cycles
                        apart, which spans the time for which the APB side ignores
                        the core's echo of an APB reset
   Access               a read and a write of SCALE, and for the APB resets also a
                        SNAPSHOT write
   Setup edge           every pclk edge from twice the idle access time before the
                        first reset starts to the third pclk edge after the last one
                        ends; no access is set up during an APB reset, which also
                        resets the master
   Phase                each trial starts a random 0 to 7 core cycles later, so the
                        clocks meet at other phases from trial to trial
   ===================  ==============================================================

Each trial writes a new value to SCALE, lays out the reset and the setup edge
of the access in time, drives both, and then waits 24 core and 24 pclk
cycles and reads SCALE back. After an APB reset that cut an access, a read
of SCALE is also set up in the first pclk cycle after the last reset ends. The
written values change from trial to trial and never equal the reset value.
The core side is watched at ``o_cfg`` (SCALE) and at the SNAPSHOT strobe,
at every core clock edge.

16.4 Rule check
---------------

Every access is checked against the access rule of the Interface document,
section Resets, whose window after a reset is empty (the constant
``WINDOW`` of the test). The checks are listed below.

.. table:: Rule check of one access

   =====================================  ==================================================
   Case                                   Check
   =====================================  ==================================================
   every access                           PREADY within 200 pclk cycles; a write applied at
                                          most once, where an application is a change of
                                          SCALE to the new value at ``o_cfg`` or a SNAPSHOT
                                          strobe
   OKAY                                   a write applied once; a read returns a value that
                                          SCALE held within one core cycle of the access
   PSLVERR                                nothing applied, even where a core reset later
                                          returns the register to its reset value
   core reset low at every core edge      PSLVERR, with at most 35 pclk cycles from the
   from setup to PREADY                   setup phase to PREADY
   set up during a core reset             a write is not applied inside the reset
   set up after the reset ends            OKAY
   cut by an APB reset                    abandoned or OKAY; a write applied lands before
                                          the read set up in the first pclk cycle after the
                                          reset, which completes OKAY with the final value
   afterwards                             SCALE at ``o_cfg`` and the read-back equal the
                                          value the rule gives: the reset value after a
                                          core reset unless the write was applied after it,
                                          otherwise the last value applied
   =====================================  ==================================================

A trial that breaks the rule is logged with its seed, clock ratio, reset,
offset and times, both resets are then applied, and the sweep goes on, so a
run lists every failing access. The cases of a run are written to
``cases.json`` in its build folder.

16.5 Stopped core clock
-----------------------

The Interface document lets the core clock stop. An access then waits with
PREADY low until the clock runs again, and an access that finds the
crossing closed ends with PSLVERR after 32 pclk cycles and is not applied.
The tests below drive ``asb_top`` with a core clock that the testbench can
stop and restart low, at the pclk period of 7.3 ns, with the checkers of
``asb_csr`` bound as in ``make test``. They stand in
``dv/top/clock_tests.py``, carry the prefix ``clock_tests:`` in the test
lists, and run in every build.

.. table:: Stopped-clock tests

   ==========================  ============================================================  ====
   Test                        Stimulus and check                                            List
   ==========================  ============================================================  ====
   ``stopped_clock_wait``      a read of SCALE completes, then the core clock stops for      CI
                               100 pclk cycles while a write of SCALE waits; PREADY stays
                               low through the stop, and the write then ends OKAY and
                               SCALE reads the written value
   ``stopped_clock_reset``     both resets for 4 core cycles, the core clock stopped 0 to    CI
                               3 core edges after their release (``/delay=N``, one run
                               each) and a write of SCALE set up once the APB reset has
                               ended, with the clock stopped for 100 pclk cycles; the
                               write either ends with PSLVERR in access cycle 32 to 34
                               while the clock is stopped and SCALE keeps its reset
                               value, or waits, ends OKAY after the clock runs again and
                               is applied
   ==========================  ============================================================  ====

In both tests a write and a read of SCALE and of SYNC follow once the clock
runs again, and each must end OKAY with the written value. An access is
applied exactly once where it ends OKAY, which the ports cannot show for a
write of SCALE, so that part of the rule is left to ``a_okay_once`` and
``a_at_most``.

16.6 Results
------------

The runs below were made with the RTL assertions and the bound checkers of
``asb_csr`` on.

.. table:: Register crossing runs

   ====================================================  ===========================================
   Run                                                   Result
   ====================================================  ===========================================
   ``test_crossing``, seed 1, pclk 7.3, 4.9, 2.7 and     727, 797, 937 and 1,231 accesses, none
   1.3 ns, simulator of ``make test``                    against the rule; 12, 14, 21 and 69 of them
                                                         ended with PSLVERR
   the same sweep with seeds 5, 6 and 7                  none against the rule
   the sweep run twice over with seeds 2, 3 and 4, on    none against the rule
   an earlier form of the APB side's wait for the
   core's echo
   ``test_csr`` (six runs) and ``test_sync_model``,      pass
   seed 1, simulator of ``make test``
   ``pytest -n 2 dv/unit/csr`` on a loaded machine       176 s
   ``make coverage-csr`` (Verilator), on a sweep         every run passes; ``asb_csr`` lines
   without the pairs of APB resets                       230 / 233, branches 124 / 126
   ``build_tests:core_reset`` and ``apb_reset`` with     pass in the default, no_chase, no_hist
   random delays, seed 1                                 and single builds
   ``build_tests:registers_build``, and                  pass in both builds on both seeds; the
   ``build_tests:core_reset`` with random delays, on     three accesses set up in the 320-cycle
   seeds 2 and 3, no_chase and no_hist builds            core reset end with PSLVERR within 34
                                                         APB cycles, the first access after the
                                                         reset completes in 7 or 8 APB cycles,
                                                         and 4 blocks after it are bit-exact
   ====================================================  ===========================================

Every other top-level test runs the model in its fixed mode, which
``test_sync_model`` checks against the wrapper cycle by cycle. Of these,
``rx_reset_one_channel``, ``build_tests:rx_soft_reset``,
``build_tests:tx_soft_reset``, ``target_tests:isolation/chmap=1``,
``target_tests:sizing_1x400g`` and ``target_tests:map_change/chmap=3``
passed with it on the default build at seed 1.

17 Testbench throughput
=======================

17.1 Replay of the long runs
----------------------------

The simulator runs a build that holds concurrent assertions and the VPI in
its slower program (section 17.3). A test of ``make test-long`` is
therefore run twice at once from one stimulus. The cocotb run uses a build
without assertions, which keeps the fast program, and a recorder bound into
``asb_top`` writes the top's ports into a named pipe. A second build of the
same variant, with assertions on and the checkers of ``dv/sva`` bound in,
is driven from that pipe by a C++ harness without the VPI, and it keeps
the fast program too. The test passes only when the cocotb test and the
replay both pass. The builds of a variant are listed below by their folder
under ``build/top``.

.. table:: Builds of a variant

   ==================  ==========  =========================  ================
   Folder              Assertions  Bound files                Driven by
   ==================  ==========  =========================  ================
   ``VARIANT``         on          ``dv/sva`` checkers,       cocotb (VPI)
                                   delay taps
   ``VARIANT_run``     off         delay taps, port recorder  cocotb (VPI)
   ``VARIANT_replay``  on          ``dv/sva`` checkers,       replay harness
                                   delay taps
   ==================  ==========  =========================  ================

The first serves ``make test`` and the runs of ``dv/inv``, and the other two
serve the replayed tests.

The recorder (``dv/replay/asb_replay_rec.sv``) wakes on every change of
``i_clk`` or ``i_pclk`` and writes one line that holds each port changed
since the line before, in hexadecimal. Inputs and outputs are both written,
with the values the registers see at that edge. A header names each port
with its direction and width, and the recorder's final block closes the
record with the count of its lines. The recorder uses no assertion, no
sampled-value function, no ``$time`` and no string at module scope, each of
which steps the build down to the slower program.

The harness (``dv/replay/asb_replay_main.cpp``) takes its port table from
the header of the model it is built with, so a port missing from the
recorder fails the replay. At an edge where a clock rises, the new data
inputs are settled first, every output is compared with the record, and
the clocks then change. Where clocks only fall, data and clocks are settled
together before the compare. The replay fails on:

* an assertion or ``$error``, in the design or in a bound checker;
* any output that differs from the record, at any edge;
* a record whose ports differ from the model's, or an unreadable line;
* a line that changes no clock;
* a record that ends without its closing line, or whose count differs.

After a failure the harness reads the record to its end, so that the cocotb
run is never held up, and reports at most ten failures. Its verdict line
gives the edges and the clock cycles played, and goes to ``replay.log``
beside ``sim.log``.

Both builds start from the random state of the same seed
(``+verilator+rand+reset+2`` and ``+verilator+seed``), and the harness
gives the model the empty name that the cocotb runner gives it, because
the simulator draws the start state from the hierarchical names. With the
default name the replay failed at its first edge on eleven outputs. A
start state that differs between the builds therefore fails the replay, and
is never skipped.

``ASB_LONG`` turns the replay on, and ``ASB_REPLAY`` (1 or 0) sets it for
any run. ``make test`` keeps one build with assertions per variant, as do
the invariant runs of ``dv/inv``. The replay doubles the builds and the
processes of a test and raised the CPU time of a cycle (section 17.6),
while the workers of ``make test`` already fill the cores. Its effect on
``make test`` was not measured.

The replay checks the ports only. The testbench's invariant checkers read
internal signals of the build without assertions, and the replay shows
that it reaches the same ports on every edge, not that every internal
signal is equal.

17.2 Profile of a run
---------------------

A cocotb run spends its time in one process, in which the simulator and
the Python testbench take turns on one thread. ``ASB_PROFILE=1`` counts the
CPU time of that thread in each testbench component and logs it with the
progress line, which also gives cycles per second and per CPU second. The
simulator's own share is what remains of the thread's time.

The split below was measured on ``target_zero_drops`` in 4x100G with one
block per channel, the testbench before and after the changes of section
17.4 running side by side on the shared machine (load average 30 to 35 on
8 cores). Times are CPU milliseconds per cycle over the first 6,599 cycles
(before) and 7,199 cycles (after), which cover lock, the first decodes and
the first block events of every channel.

.. table:: CPU time per cycle of a 4x100G run

   ==================================  ===========  ===========
   Component                           Before (ms)  After (ms)
   ==================================  ===========  ===========
   Simulator and its clock callbacks   18.0         17.9
   Invariant checkers, all             4.9          3.3
   of which memory snapshots           2.6          1.9
   of which toggle ports               1.0          0.8
   of which nonzero flags              0.5          0.0
   Symbol driver                       0.1          0.1
   Receive sink                        0.0          0.0
   Register polling                    0.0          0.0
   Whole thread                        23.9         22.0
   ==================================  ===========  ===========

The model and the line took 5.2 s of CPU before the first cycle and are
left out of the table. The receive sink saw no beat in this span, and in
the 1x400G runs of section 17.5 it took 0.02 ms a cycle. The register
master is idle between accesses, and a Python profile of a 4x100G run with
two blocks per channel found 0.02 s in it.

17.3 The simulator
------------------

The simulator has a fast program and a slower one, and a build's log says
when it steps down to the slower one. In small builds, a build with the VPI
or public signals that held any concurrent assertion stepped down, as did
one with ``$past`` or ``$stable`` in procedural code, one with a ``string``
variable at module scope and one with ``$time`` in a block woken by a
clock. Immediate assertions in a clocked block and ``unique case`` checks
did not. The RTL of ``asb_top`` with its assertions and the bound
checkers, driven by a C++ harness without the VPI, keeps the fast
program. Before the replay, every top-level build of ``asb_top`` held its
assertions and ran in the slower program. The table below gives the cost
of an idle ``asb_top`` after reset in that program and of the callbacks a
testbench adds to each cycle, measured in one process (load average about
30).

.. table:: Simulator costs per cycle in the slower program

   ==============================================  ==========
   Item                                            CPU (ms)
   ==============================================  ==========
   Idle cycle, assertions on                       4.9
   Wake on the rising clock edge                   0.6
   Read-only phase after the edge                  0.7
   Read of a 1-bit port                            0.006
   Read of ``o_nz`` (14,280 bits)                  0.28
   Write of ``i_rx_sym`` (5,120 bits)              0.08
   ==============================================  ==========

Under traffic a cycle costs 15 to 18 ms there, three to four times an idle
one. A build without assertions ran idle cycles at 738 cycles per CPU
second, against 116 with assertions on, measured side by side. A plain
SystemVerilog bench without the VPI, assertions on, ran at 104 cycles per
CPU second. Its build log was not read for a step-down, and in a small
build a bench that calls ``$urandom_range`` stepped down. Four
simulator threads instead of one, and public access limited to the ports
instead of every signal, changed the rate of a 4x100G run by less than
the spread between runs (25.8 to 29.3 cycles per CPU second against 26.4).

17.4 Changes to the testbench
-----------------------------

The invariant checkers look up the element handles of each memory and of
the syndrome store once, and read each element as a bit string, where a
typed read built a typed array of typed values. They read the wide ports
(toggle masks and update values) as bit strings and parse only the lanes
that carry an operation. The nonzero flags of one to three cycles back come
from delay taps bound into ``asb_top`` (``dv/inv/asb_inv_taps.sv``), read
only at the start of a group decode and at a program verdict, instead of a
read of all 14,280 bits on every cycle. The taps check nothing. Builds
without them, such as the instrumented coverage build, fall back to the
read on every cycle.

Generate blocks are looked up by name where the build shows no array. The
instrumented coverage build shows ``g_ch[2]`` as a scope of its own and
answers a name past the last instance with an empty array object, so only a
scope is taken. The lookup was run in a Verilator build with line coverage
and in one with public signals.

The symbol driver sleeps while its queue is empty and wakes on a load or
on a rise of ``i_rx_valid`` driven by a test. The transmit monitor runs
only while it is enabled, and the transmit source starts its clocked
process with its first frame. The receive sink reads its ports as bit
strings.

A line player that plays the receive symbols from memory images was
written and dropped. It needs a wrapper around ``asb_top``, and the
simulator draws the random start state from the hierarchical names, which
the wrapper changes. Under the wrapper, seed 1 started ``asb_csr_apb`` in a
state that fails its assertion ``a_toggle_source`` at the first APB clock
edge, as seeds 4 and 5 do without it. A module bound into ``asb_top``
keeps the names, and seeds 1, 4 and 5 behaved as before with the delay
taps bound in. The player would have saved the driver's 0.1 ms a cycle.

17.5 Rates of the testbench changes
-----------------------------------

The table below gives the rate of ``target_zero_drops`` in each map before
and after the changes of section 17.4, in the build with assertions, each
pair run side by side with the same settings (``ASB_TOP_BLOCKS`` 1, 3 in
1x400G) while the machine ran at a load average of 33 to 37 on 8 cores,
with the other jobs of the team. The wall
rate is the mean of the progress lines, and the CPU rate is taken over the
whole span, model time excluded.

.. table:: Cycles per second of target_zero_drops

   ==============  ===============  ======  =====  ============  ============
   Map             Cycles before    Before  After  Before        After
                   and after        (per    (per   (per CPU s)   (per CPU s)
                                    s)      s)
   ==============  ===============  ======  =====  ============  ============
   1x400G          2,799 and 2,799  7.8     8.4    43.4          46.3
   2x200G          1,399 and 1,799  7.8     7.6    42.1          42.8
   1x200G+2x100G   2,399 and 2,799  9.2     9.4    44.7          47.3
   4x100G          6,599 and 7,199  9.4     10.4   43.3          46.9
   ==============  ===============  ======  =====  ============  ============

The changes save 2 to 7% of the CPU time of a cycle. A 300-block run of
4x100G or 1x200G+2x100G is about 262,000 cycles, which takes 1.6 hours of
CPU at 47 cycles per CPU second, and 7 hours at the 10 cycles a second of
this load. The isolation test of those maps runs five variants of 100
blocks, about 490,000 cycles. In one build with the assertions on, the
time of a run is set by the simulator's slower program, which led to the
replay of section 17.1.

17.6 Rates with the replay
--------------------------

The table below gives ``target_zero_drops`` in each map with
``ASB_BUILD=default``, ``ASB_PROFILE=1`` and ``ASB_TOP_BLOCKS`` 1, or 3 in
1x400G. Before is the build with assertions, run two tests at a time, and
after is the replayed test, cocotb run and replay together, one test at a
time. Both ran on the shared machine at a load average of 15 to 19 on 8
cores, not side by side. The cycles are the clock cycles the replay played,
the wall time is that of the whole test, and the CPU time per cycle is that
of the cocotb thread without the model, plus that of the replay.

.. table:: target_zero_drops before and after the replay

   ==============  ======  =======  =======  =========  =========  =========
   Map             Cycles  Before   After    Before     After      After,
                           (s)      (s)      (ms CPU    (ms CPU    replay
                                             a cycle)   a cycle)   alone
   ==============  ======  =======  =======  =========  =========  =========
   1x400G          3,194   252      98       20.7       30.3       11.4
   2x200G          4,932   325      172      21.0       27.0       9.9
   1x200G+2x100G   9,154   823      340      23.9       28.5       11.1
   4x100G          9,645   693      319      21.7       30.1       12.9
   ==============  ======  =======  =======  =========  =========  =========

The wall time of a test falls to 39 to 53% of what it was, because the two
programs run on two cores. The CPU time of a cycle rises by 19 to 46%.
In the cocotb thread the simulator's share fell from 17.4 to 20.7 ms a
cycle to 2.9 to 4.0 ms, but the invariant checkers rose from 2.7 to 3.2 ms
to 13.9 to 14.8 ms. In the fast program the first read of an internal
signal after a clock edge costs about 11 ms, where a read of a port costs
0.03 ms. This was measured over 100 idle cycles for each of
``u_syn.wipe``, ``u_syn.o_epoch``, ``u_syn.sy_tick``, ``u_syn.o_arr_tick``
and a register of the delay taps, and the checkers read ``u_syn`` on every
cycle. Those reads, not the
simulator, now set the pace of the cocotb run, and the replay takes 10 to
13 ms a cycle. The outcomes matched. 2x200G and 1x200G+2x100G failed at
one block per channel in both builds, at the same simulation time and with
the same message (``UNCORR 2``), and the other two maps passed in both.

At the 30 cycles a second seen here, a 300-block run of 4x100G (about
262,000 cycles) takes 2.4 hours and the isolation test of that map (about
490,000 cycles) 4.5 hours, so ``make test-long`` still cannot end in three
hours on this machine. Without the per-cycle internal reads, the cocotb
thread would take 6 to 7 ms a cycle, and the replay would set the pace.

17.7 Planted faults
-------------------

Two faults were planted, each in a copy of the repository made for it, and
``smoke_1x400g`` was run there with ``ASB_REPLAY=1``. In both, the cocotb
test passed in the build without assertions, and the replay failed the
test, as the table below gives.

.. table:: Planted faults and the replay's report

   ============================  =====================================  ===========
   Fault                         Replay's first report                  Clock cycle
   ============================  =====================================  ===========
   Condition of ``a_llr_range``  ``u_demap.a_llr_range`` failed, then   356
   in ``asb_demap.sv``           "assertion or $error at event 948"
   inverted (``!llr_low`` to
   ``llr_low``)
   Recorder writes ``o_irq``     "output o_irq at event 3000: recorded  1,129
   inverted at its 3,000th line  1, replayed 0"
   ============================  =====================================  ===========

Without a planted fault, the replay passed in every test it was run on:
the four maps of section 17.6 and the tests below, with
``ASB_TOP_BLOCKS`` 2 (1 for the last two).

.. table:: Other tests run with the replay

   ===================================  ========  ===========  ========
   Test                                 Variant   Clock        cocotb
                                                  cycles       result
   ===================================  ========  ===========  ========
   ``smoke_1x400g``                     single    4,780        passed
   ``build_tests:registers_build``      single    5,198        passed
   ``build_tests:core_reset``           default   7,587        passed
   ``build_tests:apb_reset``            default   3,416        passed
   ``rx_reset_one_channel``             default   10,916       passed
   ``backpressure``                     default   4,170        passed
   ``fault_tests:late_reject``          default   24,414       passed
   ``target_tests:landing/chmap=3``     default   19,412       passed
   ===================================  ========  ===========  ========

The two reset tests run with random synchronizer delays, and their replays
drew the same delays from the same seed.

17.8 Taps of the invariant checkers
-----------------------------------

The invariant checkers take the unit ports from taps bound into
``asb_top`` (``dv/inv/asb_inv_taps.sv``), which keep each cycle's pool
results and inputs, clears, updates, toggles, readouts, control word,
ABANDON counters and a history of 256 cycles of the nonzero flags, each
stamped with its cycle. The checkers wake from time to time and replay
every recorded cycle through the same checks. ``ASB_INV_EVERY_CYCLE=1``
reads the ports on every cycle instead. The taps hold no assertion and no
sampled-value function, so that a build with them and without assertions
keeps the fast program.

Between wakes the checkers count rising edges of ``i_clk`` and read no
signal below the top ports, because in the fast program the first such
read after a clock edge costs about 11 ms. The memory check of a block
event must read the memories in the cycle after the event, so a wake is
placed no later than the earliest cycle in which that can fall. Ticks
arrive one a cycle at most over all channels, and the checkers already
require 218 or 219 ticks between two events of a channel. The next event
of a channel is therefore at least as many cycles away as the ticks it
still lacks. For the first event after a restart, 216 ticks are assumed,
three fewer than the design's 219, as a margin. The table below gives the
rules, and the earliest of them sets each wake.

.. table:: Latest wake of the invariant checkers

   ==========================  ==============================================
   Rule                        Latest wake
   ==========================  ==============================================
   Block event                 Cycle after the earliest next event that the
                               tick counts allow
   Memory check due            The cycle in which it is due
   Nonzero flags               240 cycles after the last cycle checked
   Update and toggle buffers   Before the busiest rate seen between two
                               wakes could write a quarter of their 4,096
                               records
   ==========================  ==============================================

A wake in the cycle after a block event checks that cycle from the ports,
memories included, and any other wake only replays the recorded cycles.
The taps mark the cycle after each event. A replayed cycle that carries
the mark, or in which a memory check falls due, is a missed wake and
raises an invariant error. So does a buffer written more than its depth
since its last read, and no record is ever dropped unnoticed. A cycle
count that differs between the taps and the checkers is also an error. The summary line
gives the number of wakes and the most records that one lane buffer held
at a wake.

The table below gives the CPU time of ``target_zero_drops`` with one block
per channel, in ms a cycle with the model and line left out, before and
after the taps, which first replaced the reads of every cycle (before /
after). The first pair ran side by side, and the others ran apart at a
load average of 4 to 18.

.. table:: CPU time per cycle with the checker taps

   ===================================  ===============  ===============  ===============
   Run                                  Whole (ms)       Checkers (ms)    Rest (ms)
   ===================================  ===============  ===============  ===============
   4x100G, assertions on, side by side  24.59 / 23.43    3.42 / 1.88      21.07 / 21.44
   4x100G, assertions on                22.64 / 21.79    2.99 / 1.96      19.56 / 19.73
   1x400G, assertions on                22.89 / 19.25    3.29 / 1.69      19.50 / 17.46
   4x100G, assertions off               14.21 / 16.33    11.64 / 1.80     2.49 / 14.43
   1x400G, assertions off               17.95 / 17.98    14.00 / 1.77     3.86 / 16.11
   ===================================  ===============  ===============  ===============

Without assertions the whole did not fall then, because the checkers still
read one flag of the taps on every clock edge, and in the fast program
that read costs about 11 ms. Before the taps the same cost fell on the
read of ``wipe`` in asb_syn. A value-change callback on a signal below the
top ports was slower still (14 to 17 cycles per CPU second in 1x400G
against 56), which is why the checkers count clock edges instead.

The wake from tick counts replaced that read. Its rule, a missed wake and
a buffer overrun are covered by unit tests of ``dv/inv`` that need no
simulator. With it, the 4x100G run of ``target_zero_drops`` with one block
per channel and without assertions took 33.6 s of CPU for 5,200 cycles, or
5.40 ms a cycle with the model and line left out (16.33 ms with the taps
alone), and ran at 169 cycles a second. At most 29 records stood in one lane
buffer at a wake. The build log of that build holds no step-down report.
With assertions on, ``target_tests:sizing_1x400g`` passed at 51 to 54 cycles
a second, and the tests of ``dv/inv`` in ``make test`` passed with both of
their planted faults caught. The ten planted faults of the long list
(``ASB_LONG=1``) were all caught with the new wake.

17.9 Profile of the replay
--------------------------

The replay of ``smoke_1x400g`` on the single-channel build (4,780 clock
cycles, 12,705 events) took 15.1 s of CPU, 3.2 ms a cycle, while the cocotb
run beside it logged 270 to 910 cycles per CPU second, so the replay set
the pace. In ``make test-long`` on the build without Chase, the replay of
``build_tests:counters`` in 2x200G took 153.5 s of CPU for 12,100 clock
cycles (12.7 ms a cycle, 79 cycles per CPU second), and its cocotb run
logged 178 to 188 cycles per CPU second, so there too the replay takes more
than twice the CPU of a cycle. Both ran at a load average of about 45. A CPU sample of the replay over 45 s with the Linux profiler put
about 98% of the samples in the simulator's model and runtime, and about
1.5% in the harness (reading the record, setting the ports and comparing
the outputs) and the C library. The replay holds no Python, and its own
work is too small to matter, so its rate is that of the build with
assertions in the simulator's fast program. The per-cycle work that stays
in Python is in the cocotb run (the symbol driver and the edge count of the
invariant checkers), which waits on the replay through the pipe and does
not set the rate.

18 Assabet-PAS
==============

18.1 Design
-----------

The matcher, the dematcher and the credit loops of Assabet-PAS are proved
at small sizes with the flow of section 14. Sizes, rules and register
behaviour are those of the Assabet-PAS Specification and the Assabet-PAS
Interface document. The restatement of these properties as concurrent
assertions in simulation, and the line and branch coverage of the block,
are not in place yet (Known Issues, K93).

18.2 Formal proofs
------------------

The proofs read copies of the Assabet-PAS units that ``formal/formal.mk``
writes without the few concurrent checks that stand outside their
``SYNTHESIS`` region (``$isunknown`` and ``disable iff`` are not read by
the proof frontend). Those checks run in simulation. The harness of each
proof gives the weight in 1 to ``N / 2``, the frame length in 1 to 3 and
``k`` from the table of the specification, and leaves every other input
free in every cycle, including ENABLE, SOFT_RESET, the mode and TREADY.

.. table:: Assabet-PAS proofs

   ========================  ==============================================  ===============  ========================
   Proof                     Properties                                      Sizes            Scope
   ========================  ==============================================  ===============  ========================
   ``asb_pas_round_trip``    every shaped block has weight ``w``, a bypass   ``N`` = 8,       k-induction, depth 36
                             block is its index, the dematcher returns the   one lane
                             index of every ``w`` in 1 to 4 and every
                             index below ``2^k``, with no block flagged
   ``asb_pas_tx:credit``     credits plus the groups in the index register,  ``N`` = 4,       k-induction, depth 24
                             the matcher, the FIFO and the credit register   ``GROUP_BITS``
                             equal ``FIFO_DEPTH``, groups issued equal the   = 8,
                             groups written plus those in the pipeline,      ``FIFO_DEPTH``
                             the FIFO count never passes ``FIFO_DEPTH``, no  = 4
                             write finds it full, no credit returns to a
                             full count
   ``asb_pas_rx``            the same counts for the receive path, with the  as above         k-induction, depth 24
                             FIFO write two registers after the dematcher
                             and the credit returned at the FIFO read
   ``asb_pas_tx:order``      every group issued carries the mode and         as above,        bounded, depth 22
                             weight of its frame and TLAST on its ``m``-th   matcher cut to
                             group, beats leave in issue order with their    a delay of 2
                             TLAST, each TLAST closes exactly ``m`` beats    cycles
                             of its frame, TUSER only with TLAST
   ========================  ==============================================  ===============  ========================

The round trip at ``N`` = 8 covers the weights 1 to 4, whose ``k`` are 3, 4,
5 and 6. Its depth exceeds the 33 cycles of the matcher and the dematcher,
and the pipelines hold no state that outlives a group, so the induction
closes and the proof is unbounded. The credit proofs run the real matcher
and dematcher at ``N`` = 4 and also close by induction.

The order proof cuts the matcher to a plain delay of two cycles, so that
each block is its index and every beat can be told from the others. The
matcher itself is covered by the round trip proof, and the credit proof
keeps its real latency. A scoreboard of the harness takes each frame's
settings where the transmit intake loads them, counts the groups at the
index register and holds every group and frame length until its beat
leaves. The first beat of a frame leaves about 9 cycles after its first
client beat (three intake stages, the gearbox, the index register, the
delay and the FIFO read), so 22 steps hold a run of short frames of both
modes leaving back to back. The induction step fails on scoreboard states
that no run reaches.

18.3 Proof results
------------------

The runs below were made task by task with ``formal/sby_run.sh``, as
``make formal`` calls it, on an 8-core machine with a load average of 20
to 50. CPU times are user seconds of the task and its children.

.. table:: Assabet-PAS proof results

   ========================  =====================================  ====================================
   Proof                     Result                                 Time
   ========================  =====================================  ====================================
   ``asb_pas_round_trip``    proved, k-induction at depth 36        23 s wall, 8.7 s CPU
   ``asb_pas_tx:credit``     proved, k-induction at depth 24        12 s wall, 2.7 s CPU
   ``asb_pas_rx``            proved, k-induction at depth 24        14 s wall, 3.5 s CPU
   ``asb_pas_tx:order``      bounded, depth 22                      126 s wall, 106 s CPU
   ========================  =====================================  ====================================

A change of a checked index showed that the round trip proof is not
vacuous (a planted error at ``w`` = 3, index 5 failed in the base case and
the induction). The credit proofs first ran with PDR, which did not finish
within 600 s. The order proof was first run with the matcher cut to its own
latency of 8 cycles, where ABC reached depth 22 without a failure in 80 s
of engine time, and depth 26 did not fit within 600 s. An earlier pass of
the three unbounded tasks at a load average near 70 timed out after 1,185
s of wall time with 2 to 3 s of user CPU, because the machine was short of
memory. The four tasks add about 121 s of CPU to ``make formal``. They
have not yet been run within a whole ``make formal`` or ``make ci``.

18.4 Length errors cut by a soft reset
--------------------------------------

The tests below check that TX_LEN_ERR counts every transmit packet of wrong
length that was accepted, also where a soft reset drops the packet before
its frame issues a group. They stand in ``dv/pas/top/pas_tests.py``. Every
packet is one client beat, so it is accepted whole or not at all, and the
settings keep ``B`` below 80 bytes so that a long packet fits one beat. A
round queues the packets, clears the TX_LEN_ERR event, takes a snapshot,
sets SOFT_RESET and releases the line output. Once STATUS shows the path
cleared, the frames that left are compared in order with the model for the
number of groups each issued, the last one possibly completed with fill.
The counts of the round must equal the model's counts for those frames plus
one TX_LEN_ERR for each dropped packet of wrong length. INT_RAW must hold
TX_RESET_DONE and, where length errors were due after the snapshot,
TX_LEN_ERR, and ``o_irq`` must be high with that event enabled. A beat
presented when SOFT_RESET is set stays presented and starts the first frame
after the soft reset.

.. table:: Length-error tests with a soft reset

   ==========================  ============================================================  ====
   Test                        Stimulus and check                                            List
   ==========================  ============================================================  ====
   ``tx_len_err_cut_short``    W 1, FRAME_GROUPS 13 (``B`` = 57), 20-byte packets with the   CI
                               line output held until the client beat has waited 1,052
                               cycles (four transmit latencies), then one round as above;
                               two more packets after the soft reset
   ``tx_len_err_cut_long``     the same with 70-byte packets                                 CI
   ``tx_len_err_cut_mixed``    ten rounds at settings drawn from the seed among six with     CI
                               ``B`` from 50 to 79 bytes, packets of the right length,
                               short or long, drawn in the ratio 4 to 3 to 3; every third
                               round holds the output and queues ``FIFO_DEPTH / m`` plus
                               2 to 12 packets, the others run 4 to 60 packets under
                               random TREADY and set SOFT_RESET 0 to 1,500 cycles after
                               queueing them
   ==========================  ============================================================  ====
