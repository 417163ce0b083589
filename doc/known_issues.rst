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
   K08   The unlimited-iteration decoder has not been compared with  The residual figure ran the unlimited decoder with the reset
         the fixed program through ``make test-long`` since a        lock count, one superframe after the run and the fixed-
         testbench fault was fixed. Its earlier misses (3 and 4 bit  program model, so the two scored different blocks. A model
         errors in 4x100G channel 0 and 2x200G channel 1 at sigma    run of the same stimulus with the run's own lock shows no
         14.2) came from that fault.                                 block where the unlimited decoder misses and the fixed
                                                                     program does not.
   K09   At sigma 14.2 the fixed program leaves residual errors in   The whole-chain full-budget point is at the edge of the
         some top-level channel runs (4 bits in ``window_edges``,    budget for some seeds. The zero-drop target (no lost block)
         where the unlimited decoder also leaves 4, and 2 bits in    is still met. The residual count takes every delivered
         each channel of the 300-block 2x200G zero-drop run). The    packet.
         runs do not say whether those bits lie in blocks flagged
         with TUSER.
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
         At 300 blocks the 1x400G and 2x200G zero-drop runs passed   hours at the 5 to 30 cycles a second that a shared machine
         (no block dropped, LATE_REJECT 0, ABANDON 0 in every        gave.
         channel) and so did the 1x400G sizing run. The
         1x200G+2x100G and 4x100G zero-drop runs had not finished
         at 60,000 of about 275,000 cycles. The isolation runs of
         1x200G+2x100G and 4x100G passed at 12 blocks and have not
         been run at the 100 blocks of ``make test-long``.
   K26   The last beat of every block is checked against the         Time. The last-beat figures also rest on a launch-to-output
         Specification in every map of the default build and in      offset of 33 cycles that reproduces all 21 first-beat
         1x400G of the reduced builds. The multi-channel maps of     figures but is not a stage figure of the Specification.
         the reduced builds check it only in ``make test-long``.
   K29   ``make coverage-top`` has run for the single-channel build  The instrumented default build takes 17 minutes to verilate
         only. Merged with the unit runs, every unit is above 90%    and did not finish compiling on a loaded machine. The flip
         of lines and 93% of branches there, except asb_top's        unit run was stopped by its time-out.
         branches (3 of 4, the map select that only a scheduler
         build takes). The cover points lock retry, tolerated miss
         and loss of frame count zero in that build. The default,
         no_chase and no_hist builds did not finish, and neither
         did the coverage run of the flip unit test.
   K30   Two faults of the fault-injection table are waived (M09,    M09 holds only from reset and was shown equal by trace
         M31).                                                       comparison. A miter of asb_egress with its FIFO cut away did
                                                                     not finish reading the design (over 500 s with four
                                                                     channels). M31 was proved by an equivalence checker on the
                                                                     changed partition, a run that is not in the repository, and
                                                                     a k-induction miter of asb_syn_emit did not finish its
                                                                     induction step in 800 s.
   K34   The flip bank proofs hold the flush input low, so the       The bound checkers restart their token counts at a flush.
         flush at an epoch change is checked only in simulation.
   K37   The core-reset proof of the register crossing exempts       A request that meets a core reset ends with PSLVERR by
         every PSLVERR answer.                                       design, and the proof does not tell those apart.
   K38   ``.ci/run`` took 45 minutes on 8 cores in its last          The chain beside the test step set the time: the coverage
         measured run, against the half-hour aim.                    run of the flip unit test (1,475 s, its four tests one after
                                                                     another), then lint at a lower priority (888 s), then the
                                                                     fault runs. Lint now runs at normal priority, which leaves
                                                                     an estimate of about 40 minutes.
   K57   The held-program check of the invariant checkers has fired  No scenario ends a program held on a clean group, so a
         only on a state planted in the checker.                     scheduler copy that counts such a program finished was not
                                                                     caught by ``inflight_at_event_inv``.
   K58   The transmit unit test has no cycle bound on its wait for   A fault of the output queue ran it until the wall clock
         accepted symbols.                                           stopped it after 18 minutes. Such faults are run against
                                                                     ``test_tx_out.py``, which catches them in seconds.
   K60   The top-level tests run in the simulator's slower mode,     Concurrent assertions in a build with the VPI make the
         about 16% below a build without assertions.                 simulator fall back to it. The assertions stay on.
   K62   The coverage runs of the top level turn the invariant       cocotb does not see the generate blocks of the instrumented
         checkers off, so ``target_tests:sizing_1x400g`` cannot      build as arrays, and every checker lookup of ``g_ch[c]``
         pass there.                                                 failed.
   K63   The isolation runs disturb channel 1 only. No run disturbs  The isolation test fixes one neighbour and four conditions
         the 200G channel of 1x200G+2x100G, compares a neighbour     (loss of frame, twice threshold, receive soft reset, row
         beyond threshold (sigma 24) cycle by cycle with a clean     bursts).
         run, or resets a neighbour's transmit path.
   K65   A proof of a fault row stopped by its time limit in         The proof engines run outside the process group that the
         ``scripts/mutants.py`` leaves its solver processes          script stops.
         running.
   ====  ==========================================================  ============================================================

4 Implementation
================

The open items of synthesis, layout and the formal proofs are listed below.

.. table:: Implementation issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K41   The merge loop of asb_flip misses 2.5 ns at full size. The  Both paths still follow the compare of every pending flip
         synthesis estimate of the whole unit misses by 586 ps,      against the two keys that the 48-bank selection picks, and
         from the epoch input through the flush across the borders   the flush of an epoch change acts in its own cycle. The
         of the entry modules (built once for all banks) into the    record pointer has left the loop. Carrying each record's key
         pending counts. Synthesized alone, register to register,    count per bank from admission stage A would take the end of
         the merge module misses by 333.1 ps with four channels and  a record off the compare.
         395.5 ps with one, on the end of a record and the cleared
         flip vector. The layout of one channel and four banks
         meets. ``make synth`` (the units joined at the top) has
         not been run.
   K42   ``make gls-unit`` passes on the netlists of asb_chase (2    The netlists simulate at 1 to 2 cycles a second. The frame
         lanes), asb_bch_pool (4 lanes), asb_sched and asb_demap     aligner's testbench holds the four-channel and one-channel
         with their whole unit tests, on asb_csr without its tests   aligners side by side, which needs two netlists. There is no
         that read internal signals, and on subsets of the unit      joined netlist (K41).
         tests of asb_egress (4 of 11 tests) and asb_tx (1 channel,
         2 of 6 tests). asb_syn runs its reset check only, asb_flip
         was not run, and asb_frm_rx is refused. The joined top
         netlist has not been simulated.
   K44   Hold through the A input of XOR2 and XNOR2 (x1, x2) is not  The fast-corner library has no A to Y arc for these cells
         checked at the fast corner.                                 (STA-1122).
   K45   The equivalence check compares registers free, in mode      Synthesis merges constant and duplicate registers, and a
         ``replace``, with no clock-crossing sign-off. The           one-to-one pairing ends undecided. asb_csr has two clocks,
         references of asb_csr, asb_egress, asb_syn, asb_blk_mem     so its job turns the control rule off.
         and asb_tx contain an x, taken as don't care.
   K46   The ``flip_tog`` proof is bounded at depth 32, one cycle    The invariants that made the ``flip_syn`` proof inductive
         below the longest wait plus queue depth of 33 cycles.       have not been written for the toggle bank harness. A
                                                                     depth-36 run did not finish.
   K47   The register crossing's ``steady``, ``apb_reset_order``     They fail or do not finish unbounded with the two-round-trip
         and ``core_reset`` proofs are bounded at depth 128, and     link. The wait of the APB side grew from 16 to 32 cycles for
         the link-opening bound of the harness is 96 base cycles.    the same reason.
   K50   An APB access cannot complete while the core clock is       It waits with PREADY low until the clock runs or the APB
         stopped.                                                    reset is asserted (Specification, section Resets).
   K51   asb_sched misses 2.5 ns after layout at the slow corner by  A 510-bit select and a lane priority search follow the scan
         110.5 ps (TNS -2,281.0 ps), from ``i_nz`` through the stop  in one cycle. A one-bit flag per slot (a lane holds two or
         scan and the start-slot select into a program's             more codewords), formed beside the scan and selected by the
         ``active_r``. An earlier layout of the same RTL met with    start slot, would take them off the path.
         7.7 ps, and its sign-off did not finish.
   K56   Read back without buffers, the full-size netlists time      The paths run through nets of high fanout that only layout
         below 2.5 ns at the slow corner in asb_flip (-10,503.0      buffers: in asb_flip the registered channel map (1,588
         ps), asb_syn (-5,641.8 ps), asb_sched (-405.7 ps),          loads), in asb_syn the synchronous reset (10,398 loads) and
         asb_egress (-368.8 ps), asb_tx (-353.6 ps) and              the row syndrome broadcast to the bank entries (308 loads).
         asb_bch_pool (-171.3 ps). The layouts of these units at     The asb_tx path (ingress group count to element select, 25
         their reduced sizes meet timing, except asb_sched (K51).    cells) may also need a stage. The full sizes have not been
                                                                     laid out.
   K59   ``o_tx_tready``, ``o_rx_tvalid``, ``o_tx_valid`` and        They are gated by the reset so that no transfer is taken at
         ``o_pready`` depend combinationally on their reset inputs.  an edge that resets the logic behind the port. The layouts
                                                                     of asb_csr and asb_tx time them and meet both corners, and
                                                                     the top has not been laid out.
   K61   The synthesis estimate of asb_syn misses 2.5 ns by 26 ps    An input path under the unit's input delay. It met with 21
         from ``i_rx_rst`` into the channel state of the first       ps to spare before the store controls were registered per
         stage.                                                      bank.
   K66   On a machine under a load average of about 30, the proofs   On a quiet machine all proofs end within the limit (238 to
         ``csr:steady`` (715 s), ``csr:apb_reset_order`` (1,661 s),  271 s in all). A loaded machine can fail ``make formal`` by
         ``csr:core_reset`` (893 s) and ``flip_tog`` (726 s) ran     time-out.
         past the 600 s that ``make formal`` gives a task.
   ====  ==========================================================  ============================================================
