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
hang. A test that is expected to fail is marked so in its test list and
named here.

2 Decoder
=========

The open items of the receive and transmit paths are listed below.

.. table:: Decoder issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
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
         program, top-level runs at sigma 14.2 left 3 and 4 bit      repeats, and can settle in a miscorrected state that the
         errors in the unlimited decoder where the fixed program     fixed program avoids. The requirement that it be error-free
         left none (4x100G channel 0, 2x200G channel 1, seed 1),     wherever the fixed program is, is missed there.
         and 3 bits in a 300-block 4x100G run (channel 0) measured
         before the landing guarantee was built.
   K09   At sigma 14.2 the fixed program leaves residual errors in   The whole-chain full-budget point is at the edge of the
         some top-level channel runs (4 bits in ``window_edges``,    budget for some seeds. The zero-drop target (no lost block)
         where the unlimited decoder leaves none).                   is still met.
   K10   A false marker match while all channels search holds the    The rotation is held from PRESYNC on. The odds are about
         rotation for one superframe of that channel and delays the  1e-3 per cycle at ``SYNC.THR`` 15 and negligible at 4.
         acquisition of the other channels.
   K13   ``build_tests:core_reset`` fails on every build (expected   The cause has not been found. The other checks of the test
         to fail): a register access of the test ends with PSLVERR   (transfers in the first cycle after the reset, outputs held
         where the Specification, section Resets, says that it       in reset) did not run past that access.
         completes.
   K14   ``CORR`` leaves out the toggle rows of ``B(0)`` and         The Interface document counts every toggle row read out,
         ``B(1)`` after a restart (``build_tests:corr_counter``,     and the Specification reads those two blocks out without
         expected to fail: 2,117 against the model's 2,374 in       delivering them. Either the documents or the counter must
         1x400G).                                                    change.
   K15   The flip-path admission is conservative. At the             Its bounds charge every toggle at the memory's guaranteed
         full-budget noise it rejects nothing in the runs of         rate of 5 cycles per 2 entries, and a record held by a full
         ``make test``, but it was tuned on those runs: with eight   share or by the column vectors is timed from the release of
         column vectors a channel, 40 codewords of a 12-block        the whole share. A rejected record is flagged with TUSER,
         1x400G run were rejected.                                   never silently wrong.
   K16   The admission stage of the flip path has not been           Synthesis of asb_flip did not finish in the time available.
         synthesized. Its decision loop (maximum, add and maximum    The estimate of the loop is 2.0 to 2.4 ns.
         on 12-bit values, then a 96-bank AND) is not timed.
   K17   An epoch flush of the flip path is not counted in           Only old results that still arrive from the pool are
         ``o_stale``.                                                counted.
   K18   A burst of 1,530 errors into the 11 rows of one toggle      The flips of the burst need more than a block time of one
         bank abandons one program (``test_inflight_at_event``).     bank. Found by the invariant checkers' directed run.
   ====  ==========================================================  ============================================================

3 Verification
==============

The open items of the testbenches and checks are listed below.

.. table:: Verification issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K20   ``make test-long`` has not been run with the landing        Not run in the time available. Before that change the
         guarantee in place. The isolation, fairness and landing     300-block zero-drop runs passed in 1x400G, 2x200G and
         targets are measured at 12 blocks per channel              4x100G (1x200G+2x100G not run). An earlier 300-block run
         (``make test``).                                            that ended without a message most likely ran out of
                                                                     memory. The model now peaks at 3.6 GB for four channels,
                                                                     and a simulator killed by a signal fails its test.
   K21   The 1x400G sizing program with admission has been           Not run in the time available.
         measured at 12 blocks only (worst program 140 cycles to
         its last issue, no late rejection, no abandoned program),
         not at 300.
   K23   The landing rule of the invariant checkers is enforced on   A program whose remaining groups are clean while operations
         every run of this design, but a program that ends with      are pending at the event is accepted as finished or
         operations still pending is accepted as finished.           abandoned.
   K25   PREFEC, UNCORR, DEC_FAIL, TAIL_REJECT and SLOT_USED are     CORR is compared by ``corr_counter``, which fails (K14).
         compared with the model by ``build_tests:counters``
         (1x400G in ``make test``, the other maps in
         ``make test-long``).
   K26   ``build_tests:latency`` checks the first beat of every      The Specification gives no last-beat figure.
         block against the Specification in every map of the
         default build and in 1x400G of the reduced builds. The
         last beat is checked for constancy only, and the
         multi-channel maps of the reduced builds run only in
         ``make test-long``.
   K27   The transmit underrun path is reached only in the tx unit   The top-level transmit tests keep the client ahead of the
         test.                                                       line.
   K29   Line and branch coverage is measured on the unit            The instrumented top-level build did not finish compiling
         testbenches only, and the test plan's cover points are      within the time of the per-landing checks, so
         not counted.                                                ``make coverage`` leaves the top-level runs out
                                                                     (``COVER_TOPS`` runs them). Two cover points of
                                                                     ``asb_top_cover.sv`` are narrower than the test plan.
   K30   Two faults of the fault-injection table are waived as       M09 was shown equivalent by trace comparison only, without
         equivalent (M09, M31).                                      an eqy proof. M31 was proved by eqy on the changed partition.
   K31   No top-level test has made the flip path reject a record    No stimulus is known that forces a late rejection at the
         at the landing deadline, so the rule "bit-exact or          top level of this design. The flip unit tests reject
         flagged" has not been exercised on a rejected record.       records and check that nothing lands late.
   K32   The program length of ``sizing_1x400g`` ends at the last    The figure comes from hierarchy signals.
         issue, not when the last operation lands.
   K33   The fairness windows are eight block times of the slowest   The stricter reading was not measured.
         channel of the map, not eight 400G block times.
   K34   The flip bank proofs hold the flush input low, so the       The bound checkers restart their token counts at a flush.
         flush at an epoch change is checked only in simulation.
   K35   The own-room property of the flip banks compares only the   Found by a deliberate test bug that only the flip unit
         two room bits, so a reservation count that leaks at a      test's idle check caught.
         flush shows only when the share is nearly full.
   K36   The issue rule's term for an own issue still on the bus     A deliberate test bug that removed it passed the scheduler
         is not exercised by the scheduler unit test.                test and its checker.
   K37   The register-crossing bounds are proved at clock ratios     The testbench clocks are 7.3 and 2.5 ns. The core-reset
         from 1:2 to 2:1 but simulated at about 3:1.                 proof exempts every PSLVERR answer.
   K38   ``.ci/run`` takes 38 minutes on 8 cores, against the aim    The test step is the longest lane (2,268 s). Its last
         of half an hour.                                            top-level tests ran one after another on one worker.
   ====  ==========================================================  ============================================================

4 Implementation
================

The open items of synthesis, layout and the formal proofs are listed below.

.. table:: Implementation issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K40   asb_tx as a whole, asb_flip, asb_syn and asb_blk_mem are    asb_tx has no layout-size parameter (1,108,588 cells at full
         not laid out. Only one transmit remainder slice is laid     size). The other three were not reached in the time
         out, and the sign-off of asb_sched did not finish.          available.
   K41   The full design ran out of memory at 14.4 GB after 18       Units are synthesized at full size with
         minutes of synthesis (``make synth``).                      ``make synth-units``. asb_flip was stopped after 40
                                                                     minutes, and asb_blk_mem and asb_syn were not run.
   K42   The top netlist was not built (K41), so the top-level       The demapper's netlist passes its unit test from X
         test and the reset from X have not run on it.               (``make gls-unit``).
   K44   Hold through the A input of XOR2 and XNOR2 (x1, x2) is      The fast-corner library has no A to Y arc for these cells
         not checked at the fast corner.                             (STA-1122).
   K45   The equivalence check compares registers free, in mode      Synthesis merges constant and duplicate registers, and a
         ``replace``, with no clock-crossing sign-off. The           one-to-one pairing ends undecided. asb_csr has two clocks,
         references of asb_csr and asb_egress contain an x, taken    so its job turns the control rule off.
         as don't care.
   K46   The ``flip_syn`` proof is bounded at depth 16 and the       Deeper runs did not finish in 600 s. The ``flip_tog`` proof
         ``flip_tog`` proof at depth 32.                             takes about 270 s alone.
   K47   The register crossing's ``steady``, ``apb_reset_order``     They fail or do not finish unbounded with the two-round-trip
         and ``core_reset`` proofs are bounded at depth 128, and     link. The wait of the APB side grew from 16 to 32 cycles
         the link-opening bound of the harness is 96 base cycles.    for the same reason.
   K50   An APB access cannot complete while the core clock is       It waits with PREADY low until the clock runs or the APB
         stopped.                                                    reset is asserted (Specification, section Resets).
   K51   asb_sched meets 2.5 ns after layout with 7.7 ps of setup    Paths from the arriving block index into each program's
         slack at the slow corner.                                   state.
   ====  ==========================================================  ============================================================
