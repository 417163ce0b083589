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
         as well, so ``UNCORR`` counts three for one bad block.      codewords, which span the neighbours (Specification, Readout
                                                                     and egress).
   K07   The inner-decoder target (within 5% of floating-point       The LLR scale must follow the noise. At the reset scale 0x20
         Chase) is met only with the scale set from the noise.       the quantized Chase output BER is 17.6%, 33.7% and 48.0%
                                                                     above the reference at the three points.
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
   K15   The flip-path admission is conservative. At the full-       Its bounds charge every toggle at the memory's guaranteed
         budget noise it rejects nothing in the runs of ``make       rate of 5 cycles per 2 entries, and a record held by a full
         test`` and in the 300-block 1x400G zero-drop run, but it    share or by the column vectors is timed from the release of
         was tuned on the runs of ``make test``: with eight column   the whole share. A rejected record is flagged with TUSER,
         vectors a channel, 40 codewords of a 12-block 1x400G run    never silently wrong.
         were rejected.
   K18   A burst of 1,530 errors into the 11 rows of one toggle      The flips of the burst need more than a block time of one
         bank abandons one program (``test_inflight_at_event``).     bank. Found by the invariant checkers' directed run.
   K53   An access in the first APB cycle after a core reset of one  The APB side sends a request again only when the reset
         or two cycles can end with PSLVERR if the APB side sees     indication arrives in the first cycle after the request. The
         the reset indication one cycle later than its synchronizer  decision is exact with the synchronizers of simulation and
         does in simulation.                                         of the proofs. Found by reasoning.
   K54   ``TX_UNDERRUN`` is checked only to lie between one and the  The counter counts the transmit cycles with zero-filled
         number of zero-filled rows (``fault_tests:tx_underrun``:    rows, as the Interface document and now the Specification
         527 for 923 rows).                                          say, and the test does not count those cycles itself.
   ====  ==========================================================  ============================================================

3 Verification
==============

The open items of the testbenches and checks are listed below.

.. table:: Verification issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K20   ``make test-long`` has not been run whole on this design.   A 100G channel of 300 blocks is 261,600 cycles, several
         ``target_zero_drops`` passed at 300 blocks in 1x400G (no    hours at the 6 to 20 cycles a second that a shared machine
         block dropped, LATE_REJECT 0, ABANDON 0, no residual        gave. Before the landing guarantee the 300-block zero-drop
         error). The 2x200G, 1x200G+2x100G and 4x100G zero-drop      runs passed in 1x400G, 2x200G and 4x100G.
         runs and the isolation runs of 1x200G+2x100G and 4x100G
         have not been run at 300 blocks.
   K21   The 1x400G sizing program is measured at 12 blocks only     The 300-block run was stopped for time.
         (worst program 158 cycles from the block event to the last
         landing of its operations, last issue at 140).
   K25   CORR is compared with the model in 1x400G by ``make         The multi-channel maps run in ``make test-long``, which has
         test``. The 2x200G and 1x200G+2x100G runs of                not been run whole.
         ``corr_counter`` passed when run alone, and 4x100G has not
         been run.
   K26   The last beat of every block is checked against the         Time. The last-beat figures also rest on a launch-to-output
         Specification in every map of the default build and in      offset of 33 cycles that reproduces all 21 first-beat
         1x400G of the reduced builds. The multi-channel maps of     figures but is not a stage figure of the Specification.
         the reduced builds check it only in ``make test-long``.
   K29   ``make coverage-top`` (top-level line and branch coverage   The instrumented default build took 3,913 s on a loaded
         merged with the unit runs, and the count of every cover     machine and was made with ports that cocotb could not reach.
         point) has not run to completion, so there is no merged     The fix is in and has not been run.
         figure and no cover point has been counted. ``make
         coverage`` measures the unit testbenches only.
   K30   Two faults of the fault-injection table are waived (M09,    M09 holds only from reset and was shown equal by trace
         M31).                                                       comparison, because a miter of the whole egress is beyond
                                                                     the proof engines. M31 was proved by an equivalence checker
                                                                     on the changed partition, a run that is not in the
                                                                     repository.
   K34   The flip bank proofs hold the flush input low, so the       The bound checkers restart their token counts at a flush.
         flush at an epoch change is checked only in simulation.
   K37   The core-reset proof of the register crossing exempts       A request that meets a core reset ends with PSLVERR by
         every PSLVERR answer.                                       design, and the proof does not tell those apart.
   K38   ``.ci/run`` takes 48 minutes on 8 cores, against the half-  The test step is the longest lane. Every build runs its own
         hour aim.                                                   top-level list, now with the core, receive and transmit soft
                                                                     reset tests.
   K55   The fault table has fewer than five rows in asb_blk_mem,    Their RTL changed in this design. ``make mutants-draw``
         asb_syn and the four parts of the flip path.                draws them, and their rows have not been drawn or run.
   K57   The held-program check of the invariant checkers has fired  No scenario ends a program held on a clean group, so a
         only on a state planted in the checker.                     scheduler copy that counts such a program finished was not
                                                                     caught by ``inflight_at_event_inv``.
   K58   The transmit unit test has no cycle bound on its wait for   A fault of the output queue ran it until the wall clock
         accepted symbols.                                           stopped it after 18 minutes. Such faults are run against
                                                                     ``test_tx_out.py``, which catches them in seconds.
   ====  ==========================================================  ============================================================

4 Implementation
================

The open items of synthesis, layout and the formal proofs are listed below.

.. table:: Implementation issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K16   The all-bank bound of the flip-path admission misses 2.5    The bound takes the 48-bank maximum, the channel select and
         ns after synthesis at the slow corner (-70.2 ps with four   an add in one cycle. Before the restructure of the decision
         channels, -28.0 ps with one, register to register). The     the loop missed by 182.6 ps.
         decision and the per-bank horizons meet.
   K40   asb_flip is not laid out. asb_sched was not laid out again  asb_flip does not finish synthesis (K41). The scheduler
         with the sign-off that now finishes, so its equivalence is  layout takes about 48 minutes on a loaded machine.
         not checked. The layouts of the other units are at the
         reduced sizes that the README gives.
   K41   asb_flip does not finish synthesis. At one channel it was   Each channel's 16-to-1 read of the 192-bit column vectors in
         stopped after 30 minutes at about 1.3 million cells (about  the 48 toggle banks, and the per-bank selection and syndrome
         2.35 million at full size). Its merge engine misses 2.5 ns  XOR of the merge engine. The end of a merge record is known
         by about 0.8 ns. ``make synth`` therefore cannot join the   only after the 48-bank selection.
         top, and reports the units alone.
   K42   ``make gls-unit`` has passed on the netlists of asb_chase   Time, and no joined netlist (K41). The frame aligner's
         (2 lanes), asb_bch_pool (4 lanes) and asb_sched, and on     testbench holds the four-channel and one-channel aligners
         asb_csr without its tests that read internal signals.       side by side.
         asb_egress and asb_demap passed their reset check and did
         not finish, asb_tx, asb_syn and asb_flip were not run, and
         asb_frm_rx is refused. The joined top netlist has not been
         simulated.
   K56   Read back without buffers, the full-size netlists time      The paths run through nets of high fanout that only layout
         below 2.5 ns at the slow corner in asb_syn (-19,983 ps),    buffers (in asb_syn, 771 and 1,464 loads from the syndrome-
         asb_sched (-405.7 ps), asb_egress (-368.8 ps), asb_tx       stage tick register into the bank entries). The full sizes
         (-243.3 ps) and asb_bch_pool (-171.3 ps), while the         have not been laid out.
         synthesis estimates meet. The layouts of these units at
         their reduced sizes meet timing.
   K44   Hold through the A input of XOR2 and XNOR2 (x1, x2) is not  The fast-corner library has no A to Y arc for these cells
         checked at the fast corner.                                 (STA-1122).
   K45   The equivalence check compares registers free, in mode      Synthesis merges constant and duplicate registers, and a
         ``replace``, with no clock-crossing sign-off. The           one-to-one pairing ends undecided. asb_csr has two clocks,
         references of asb_csr, asb_egress, asb_syn, asb_blk_mem     so its job turns the control rule off.
         and asb_tx contain an x, taken as don't care.
   K46   The ``flip_syn`` proof is bounded at depth 16 and the       A depth-36 run reached 14 steps in 180 s, PDR had not
         ``flip_tog`` proof at depth 32, below the longest wait      finished after 20 minutes, and k-induction at depth 20
         plus queue depth of 33 cycles.                              failed its induction step without further invariants.
   K47   The register crossing's ``steady``, ``apb_reset_order``     They fail or do not finish unbounded with the two-round-trip
         and ``core_reset`` proofs are bounded at depth 128, and     link. The wait of the APB side grew from 16 to 32 cycles for
         the link-opening bound of the harness is 96 base cycles.    the same reason.
   K50   An APB access cannot complete while the core clock is       It waits with PREADY low until the clock runs or the APB
         stopped.                                                    reset is asserted (Specification, section Resets).
   K51   asb_sched meets 2.5 ns after layout with 7.7 ps of setup    Paths from the arriving block index into each program's
         slack at the slow corner.                                   state. A register on that index would change the schedule,
                                                                     and picking every role's lane beside the visit scan made the
                                                                     layout worse (-163.9 ps).
   K59   ``o_tx_tready``, ``o_rx_tvalid``, ``o_tx_valid`` and        They are gated by the reset so that no transfer is taken at
         ``o_pready`` depend combinationally on their reset inputs.  an edge that resets the logic behind the port. The unit
                                                                     constraints time them, and the top has not been laid out.
   ====  ==========================================================  ============================================================
