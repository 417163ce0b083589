.. ============================================================================
.. known_issues.rst : open issues, missed targets and features not yet built
.. ============================================================================

############
Known Issues
############

1 Design
========

Every open problem of the block is listed here with its reason: a failing
test, a missed target, a check not run, and a weakness found by reasoning or
by a probe. A release has all its features and no known data corruption or
hang. Items K01 and K02 can corrupt delivered data without TUSER and must be
closed before a release.

2 Decoder
=========

The open items of the receive path are listed below.

.. table:: Decoder issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K01   The tail deadline of 40 ticks does not bound the flip-path  Records merge in order behind a full toggle share, and a
         drain. ``test_drain_bound`` (flip unit test, expected to    toggle read-modify-write takes two bank cycles. A toggle or
         fail) lands a tail toggle 53 cycles after its issue.        FROZEN update that lands after its row has been read out
                                                                     is lost from the delivered data without TUSER.
   K02   A whole G1 decode can need about 290 ticks to drain, more   One issue cycle can put 12 read-modify-writes into one
         than a block time, at every weight. ``test_drain_worst``    toggle bank (flip unit document, section Drain bound), so no
         (flip unit test, expected to fail) lands the last toggle    start deadline, admission rule or share size covers it. The
         273 cycles after the first issue.                           fix needs a deadline checked on every G1 issue cycle with
                                                                     the flip-path backlog visible to the scheduler, or separate
                                                                     service for exiting-block operations, and a review.
   K03   A neighbour's full flip-path share raises a channel's       Merge-engine slots lent by the full channel are lost. Found
         share stalls (27 to 31 cycles in a probe of the flip unit   by a probe; the isolation target test did not show a
         test load).                                                 difference in output or latency.
   K04   A map write while old-epoch flip entries are still queued   Found by reasoning, no test.
         re-bases the flip-path partitions under them.
   K05   After a restart the first delivered blocks are flagged      ``G(0)`` is never decoded, so ``B(0)`` is covered by one
         with TUSER at the full-budget noise level (model: 58 to     component code only. The data is flagged, never silently
         939 bits in ``B(2)`` to ``B(7)`` at sigma 14.32; through    wrong. Withholding more blocks does not remove the cause.
         the whole chain from about sigma 14.2).
   K06   One uncorrectable block sets TUSER on its two neighbours    The flag of a block is the OR of its FROZEN and G1
         as well, so ``UNCORR`` counts three for one bad block.      codewords, which span the neighbours (Specification,
                                                                     Readout and egress).
   K07   The inner-decoder target (within 5% of floating-point       The LLR scale must follow the noise. At the reset scale
         Chase) is met only with the scale set from the noise.       0x20 the quantized Chase output BER is 17.6%, 33.7% and
                                                                     48.0% above the reference at the three points.
   K08   With the unlimited-iteration decoder beside the fixed       The unlimited decoder stops when the end state of a pass
         program, two top-level runs at sigma 14.2 left 3 and 4 bit  repeats, and can settle in a miscorrected state that the
         errors in the unlimited decoder where the fixed program     fixed program avoids. The requirement that it be error-free
         left none (4x100G channel 0, 2x200G channel 1, seed 1).     wherever the fixed program is, is missed there.
   K09   At sigma 14.2 the fixed program left residual errors in 3   The whole-chain full-budget point is at the edge of the
         of 9 top-level channel runs (4, 13 and 2 bits).             budget for some seeds. The zero-drop target (no lost block)
                                                                     is still met.
   K10   A false marker match while all channels search holds the    The rotation is held from PRESYNC on. The odds are about
         rotation for one superframe of that channel and delays the  1e-3 per cycle at ``SYNC.THR`` 15 and negligible at 4.
         acquisition of the other channels.
   K11   When the lowest marker candidate of a cycle names a         The aligner takes only the lowest candidate per cycle.
         channel in receive soft reset, a valid higher candidate in
         the same cycle is ignored.
   K12   After a reset a transmit channel sends unscrambled          The scrambler covers the rows of a superframe, and the
         constant symbols until its first superframe starts (42,240  cycles before the first superframe carry no row. The
         symbols with an idle client in 1x400G, measured by the tx   Specification, section Scrambler, does not cover them.
         unit test ``idle_client_line``).
   ====  ==========================================================  ============================================================

3 Verification
==============

The open items of the testbenches and checks are listed below.

.. table:: Verification issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K20   The isolation and fairness targets are measured at 12       ``make test-long`` has been run only for the zero-drop test
         blocks per channel, and the zero-drop target at 300 blocks  in 1x400G and 2x200G (300 blocks per channel, none dropped).
         in 1x400G and 2x200G only.                                  The 300-block runs of 1x200G+2x100G and 4x100G take about
                                                                     45 minutes each and were stopped; one attempt of the
                                                                     1x200G+2x100G run ended early without a message, and a
                                                                     second attempt was stopped while passing block 30.
   K22   The invariant checkers never met a group with an operation  No run had an operation in flight at a block event, so that
         in flight at a block event.                                 exclusion is tested in Python only.
   K23   The program-finished invariant reads the scheduler's own    A scheduler that marks itself finished early is not caught.
         state, and the tail-deadline invariant infers decode
         starts from gaps between issues.
   K24   The invariant checkers pause for a channel from an epoch    Checking restarts at the next restart of the chain.
         change until its next restart.
   K25   The ``CORR`` counter is printed but not compared with the   The model's toggle count per delivered block and the
         model at the top level.                                     counter's readout count were not reconciled.
   K26   The end-to-end latency of the Specification, section        The figures were measured by a probe that is not part of
         Latency, is checked by no committed test, and the builds    the suite.
         without Chase and without the scheduler were not measured.
   K27   The transmit underrun path is reached only in the tx unit   The top-level transmit tests keep the client ahead of the
         test.                                                       line.
   K28   The service order of the syndrome banks is not checked by   A syndrome bank has no ready input, so the backlog that
         a unit test (the toggle banks' order is).                   makes the expected order certain cannot be set up.
   K29   Coverage is measured on the unit testbenches only, the      The real Verilator's build of the whole block takes over 30
         decoder pool reaches 71.1% of its lines (its lanes are      minutes. A hierarchical block is instrumented only in part.
         hierarchical blocks), and the coverage report does not      The cover points are asserted by the top-level tests that
         count the test plan's cover points.                         aim at them, not counted by ``make coverage``.
   K30   Two faults of the fault-injection table are waived as       M09 was shown equivalent by trace comparison only, without
         equivalent (M09, M31).                                      an eqy proof. M31 was proved by eqy on the changed partition.
   ====  ==========================================================  ============================================================

4 Implementation
================

The open items of synthesis, layout and the formal proofs are listed below.

.. table:: Implementation issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K40   ``make pnr`` lays out the demapper and the decoder pool at  The other units were not taken through layout in the time
         4 lanes only.                                               available. Their timing figures are synthesis estimates of
                                                                     unit runs outside the make targets (asb_flip +4 ps, asb_sched
                                                                     +20 to +40 ps, asb_frm_rx +202 ps at the slow corner).
   K41   ``make synth`` of the full-size design has not been run.    Not run in the time available.
   K42   The synthesized netlist has not passed a top-level test,    Gate-level simulation was not run.
         and leaving reset from X has not been checked on it.
   K43   The demapper layout adds 80,247 hold-repair buffers (7,351  The minimum input and output delays are measured from the
         of 26,757 um2 of cell area).                                ideal clock, which gives 5,152 hold violations at clock
                                                                     tree synthesis (worst -259.7 ps) before repair.
   K44   Hold through the A input of XOR2 and XNOR2 (x1, x2) is      The fast-corner library has no A to Y arc for these cells
         not checked at the fast corner (5,098 demapper and 580      (STA-1122).
         pool cells).
   K45   The equivalence check compares registers free, in mode      Synthesis merges constant and duplicate registers, and a
         ``replace``, with no clock-crossing sign-off.               one-to-one pairing ends undecided.
   K46   The ``flip_syn`` proof is bounded at depth 16.              Depth 20 did not finish in 600 s with any engine tried.
   K47   The access completion bound of the register crossing is     It fails unbounded, and the specification gives no bound.
         proved only to depth 128 (csr ``steady``).
   K48   The formal properties are not also run as concurrent SVA    Not done in the time available.
         in the simulator.
   K49   The APB request toggle of the register crossing has no      Neither reset can set it safely while the other domain
         reset, so a four-state or gate-level simulation stalls the  runs. Silicon and two-state simulation are not affected.
         crossing at X.
   K50   An APB access waits with PREADY low while an earlier        If the core clock is stopped it never completes.
         request is unanswered.
   K51   The single-channel build of asb_flip meets 2.5 ns with +6   Synthesis estimate of the unit before the queue banks' index
         ps, down from +17 ps.                                       mapping; the four-channel build is unchanged at +4 ps.
   ====  ==========================================================  ============================================================
