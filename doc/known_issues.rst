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

The open items of the receive and transmit paths and of the register
crossing are listed below.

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
         the fixed program through ``make test-long`` since a        lock count, one superframe after the run and the
         testbench fault was fixed. Its earlier misses (3 and 4 bit  fixed-program model, so the two scored different blocks. A
         errors in 4x100G channel 0 and 2x200G channel 1 at sigma    model run of the same stimulus with the run's own lock shows
         14.2) came from that fault.                                 no block where the unlimited decoder misses and the fixed
                                                                     program does not.
   K09   At sigma 14.2 the fixed program leaves residual bit errors  The cause of K05. The zero-drop tests count residual errors
         in some channel runs, every one in ``B(2)`` after the       per block and fail on an error in a block delivered without
         restart and flagged with TUSER: at 300 blocks 2 bits in     TUSER that the model's fixed program does not make.
         each 2x200G channel, 6 in channel 2 of 1x200G+2x100G and 3
         in channels 1 and 2 of 4x100G, none in 1x400G; at 12
         blocks 4 bits in ``window_edges`` and 2 in channel 0 of
         2x200G. The unlimited decoder leaves the same bits. No
         silent error was found.
   K10   A false marker match while all channels search holds the    The rotation is held from PRESYNC on. The odds are about
         rotation for one superframe of that channel and delays the  1e-3 per cycle at ``SYNC.THR`` 15 and negligible at 4.
         acquisition of the other channels.
   K15   The flip-path admission is still conservative. In the flip  A record held by a full share or by the column vectors is
         unit's 4x100G program load                                  timed from the largest horizon of all banks, not from its
         (``test_program_4x100g_no_late``, marked as an expected     own banks. The bank horizons are capped by the queued
         failure) one record of 5 codewords is rejected in channel   entries, but that wait is not yet bounded per bank. A
         2, although a copy that admits every live result lands      rejected record is counted in LATE_REJECT and flagged with
         every operation of the load in time. At the full-budget     TUSER, never silently wrong.
         noise it rejects nothing in ``make test``, in
         ``fault_tests:admission_skew`` (4x100G, sigma 14.1) and in
         the 300-block 1x400G run on the earlier design.
   K94   ``fault_tests:crowded_bank`` fails (marked as an expected   A run that abandons programs or rejects records late is not
         failure). With two hard decisions of every Hamming word of  expected to match the reference model (Specification,
         1x400G at sigma 12.4 inverted in rows 13 mod 48, toggle     section Deadline and abandonment), and abandoned programs
         bank 13 is crowded. In ``make test`` the run abandons       decode less than the model's. The test still asks that every
         programs and rejects records late (ABANDON 12, LATE_REJECT  block and counter equal the model's.
         526, both raised in INT_STATUS) and no assertion fires.
         Three blocks that the design and the model both flag with
         TUSER differ in 8 to 21 bits, and the decode counts differ
         (DEC_FAIL 8,336 against 29,857, TAIL_REJECT 546 against
         2,467, CORR 5,050 against 5,179). No block delivered
         without TUSER differs from the model.
   K18   A burst of 1,530 errors into the 11 rows of one toggle      The flips of the burst need more than a block time of one
         bank abandons one program (``test_inflight_at_event``).     bank. Found by the invariant checkers' directed run.
   K54   ``TX_UNDERRUN`` is checked only to lie between one and the  The counter counts the transmit cycles with zero-filled
         number of zero-filled rows (``fault_tests:tx_underrun``:    rows, as the Interface document and the Specification say,
         527 for 923 rows).                                          and the test does not count those cycles itself.
   K67   The reopening of the register crossing after an APB reset   A late echo of an earlier APB reset could otherwise reopen
         rests on a latency bound: the APB side ignores the core's   the crossing before the core has seen the new one (found by
         echo for 14 pclk cycles after the reset. The Interface      the crossing proof with three APB resets a few cycles
         document makes the clock ratio that the bound needs a       apart). The wait holds while every change passes a
         requirement on the integrator (section Clocks).             synchronizer within three destination cycles and the core
                                                                     clock period is at most twice the pclk period.
   K68   At power-up the core side of the register crossing is set   Those flops run through a core reset, so that an access
         up by the APB reset, with the core clock running. A core    applied before the reset keeps its answer and a cleared
         reset alone does not set it up.                             acknowledge is never read as a new request. They are reset
                                                                     by the APB reset's indication.
   ====  ==========================================================  ============================================================

3 Verification
==============

The open items of the testbenches and checks are listed below.

.. table:: Verification issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K20   ``make test-long`` has not been run whole on this design.   ``make test-long`` holds about 195 top-level runs over the
         Run alone at its settings on the RTL before its release     four builds. A 300-block 4x100G run is about 262,000 cycles
         reading and the last changes (named widths, whole-word      and an isolation run of a 100G map about 490,000, and a
         names, the single-sum stage A of the flip admission, a      replayed test runs at about 24 cycles a second on a loaded
         register on the pre-FEC count in the top), these passed:    machine (K72).
         the zero-drop runs of all four maps at 300 blocks a
         channel (no block dropped, LATE_REJECT 0 and ABANDON 0 in
         every channel), the 1x400G sizing run, fairness in 2x200G
         and 4x100G, the counter runs of the three multi-channel
         maps, the isolation runs of 1x200G+2x100G and 4x100G at
         100 blocks, ``fault_tests:late_reject``,
         ``saturated_burst`` and ``target_tests:landing/chmap=3``.
         On the design as released only ``uncorr_snapshot`` and a
         replayed 2-block 4x100G ``target_zero_drops`` ran from the
         long list. The 2x200G isolation run at 100 blocks, the
         runs ``isolation_200g``, ``isolation_beyond`` and
         ``isolation_tx_reset`` at 100 blocks (passed at 12 blocks
         on an earlier design), and the other tests of the list at
         300 blocks (``every_map``, ``latency``, ``corr_counter``,
         ``tx_line/chmap=3`` and the lists of the other builds)
         have not been run. A run of the narrowed list at nice
         10 with ``LONG_JOBS`` 2 was stopped at 52% of its tests,
         with 80 passed and none failed: the long model tests,
         the ten planted invariant faults, and the counter and
         corrected-count runs of the builds without Chase and
         without histograms in 2x200G, 1x200G+2x100G and 4x100G
         (every counter equal to the model). Its other top-level
         runs had not run. None of the 300-block runs was repeated
         after the repairs of the emitter, the egress and the
         flip-path admission.
   K26   ``make test`` checks the last beat of every block against   Time. The last-beat figures also rest on a launch-to-output
         the Specification in 1x400G and 2x200G of the default       offset of 32 cycles from the next valid input cycle, which
         build and in 1x400G of the reduced builds. The 100G maps    reproduces all 21 first-beat figures but is not a stage
         of the default build and the multi-channel maps of the      figure of the Specification. The latency runs of the 100G
         reduced builds check it only in ``make test-long``.         maps are 24,480 line cycles each, about 500 s of CPU at
                                                                     the 43 to 52 cycles per CPU second of the build with
                                                                     assertions, so they moved to ``make test-long``.
   K29   The top-level runs of the four-channel builds have no line  The instrumented default build is 3.4 to 4.15 million lines
         or branch coverage. ``make coverage-top`` runs the          of C++, because the simulator's compiler gives every bank
         single-channel build only, which last ran in an earlier     and lane instance code of its own. Narrowing the
         session (every unit above 90% of lines and 93% of branches  instrumented scope cannot fix this (3.4 million lines remain
         merged with the unit runs, asb_top's branches 3 of 4). The  without any instrumentation). Hierarchical blocks were tried
         cover points of all four builds are counted by ``make       and compiled about ten files a minute on a loaded machine.
         test`` instead (Test Plan, section 15.4).
   K30   Two faults of the fault-injection table are waived (M09,    M09 holds only from reset and was shown equal by trace
         M31).                                                       comparison. A miter of two whole asb_egress copies (one
                                                                     channel, a FIFO of four) found a difference at step 12,
                                                                     which the unreset registers starting apart in each copy can
                                                                     explain; it was not resolved. M31 was proved by an
                                                                     equivalence checker on the changed partition, a run that is
                                                                     not in the repository. A rerun on the renamed line
                                                                     (``equiv_simple`` on the whole one-channel asb_syn_emit)
                                                                     proved 18,139 of 31,241 cells and was stopped at 30 minutes,
                                                                     undecided.
   K34   The flip bank proofs hold the flush input low, so the       The bound checkers restart their token counts at a flush.
         flush at an epoch change is checked only in simulation.
   K38   The time of ``make ci`` on 2 cores has not been measured    The machine ran other work at a load average
         on an idle machine. A run pinned to 2 cores had done 27 of  of 35 to 45, and the pinned run's simulators got about 30%
         its 169 tests after 95 minutes, and the estimate for 2      of a core each. The estimate rests on the 7,140 s of CPU of
         idle cores is 65 to 70 minutes with the companion block's   an earlier idle run, less the moved runs. ``.ci/run`` took
         tests.                                                      3,479 s on 8 loaded cores before the test list changed.
   K57   The held-program check of the invariant checkers has fired  No scenario ends a program held on a clean group, so a
         only on a state planted in the checker.                     scheduler copy that counts such a program finished was not
                                                                     caught by ``inflight_at_event_inv``.
   K60   The top-level tests of ``make test`` run in the             Concurrent assertions in a build with the VPI make the
         simulator's slower program, about six times below a build   simulator step down to it. ``make test-long`` runs its
         without assertions under traffic.                           top-level tests without assertions and replays each with
                                                                     them (K72, K73). ``make test`` keeps one build with
                                                                     assertions, and the replay's effect on its short runs was
                                                                     not measured.
   K62   The coverage runs of the top level turn the invariant       The checkers now look generate blocks up by name where a
         checkers off, so ``target_tests:sizing_1x400g`` cannot      build shows no array, which was tried on small instrumented
         pass there when ``COVER_TOP_BUILDS`` names the default      builds only. The instrumented top has not been built since
         build.                                                      (K29).
   K69   The crossing sweep of the register unit test runs seed 1    Seeds 2 to 7 were run by hand with no failure. A write
         in ``make test``. It watches the SCALE register and the     applied twice with no core reset between is invisible in
         SNAPSHOT strobe only.                                       SCALE, and for SNAPSHOT the check reads the internal strobe.
   K70   Of the top-level tests only ``build_tests:core_reset`` and  The top-level builds are shared by every test, and the tests
         ``build_tests:apb_reset`` run the synchronizer model with   that compare two runs cycle by cycle have not been shown to
         random delays. Every other top-level test runs it fixed at  be indifferent to the delays.
         two cycles.
   K72   The aim of running ``make test-long`` whole in about three  The replay in its own process sets the rate. Profiled, it
         hours is missed. The replayed 4x100G ``target_zero_drops``  spends about 98% of its time in the simulator's model of
         with 2 blocks a channel took 372 s and ran at 22 to 24      the build with assertions and about 1.5% in its harness, and
         cycles a second (load average about 14), and a 300-block    it holds no Python. It took 12.7 ms of CPU a cycle in a
         4x100G run would take about three hours. In the narrowed    2x200G counter run, where its cocotb run took 5.3 to 5.6 ms
         list the isolation runs of the 100G maps hold 490,000 to    (Test Plan, section 17.9).
         588,000 line cycles each.
   K73   The replay of ``make test-long`` compares the ports of      The invariant checkers and the tests read internal signals
         asb_top only.                                               of the build without assertions. The replay shows that the
                                                                     build with assertions reaches the same port values on every
                                                                     clock edge, not that every internal signal is equal.
   K76   Two of the five deliberate faults of the bound checkers     The flip-path unit build for S1 did not finish in the time
         (Test Plan, section 11.4), S1 and S2, have not been run on  available on a loaded machine, and S2 was not started.
         the present syndrome banks. S3, S4 and S5 were run again
         and are caught (``a_error_once``, ``a_okay_once`` and
         ``a_rule``).
   K77   ``build_tests:core_reset`` starts its reset a seed-drawn 0  The earlier start waited on packet progress only and fell at
         to 1,529 cycles after its trigger (1,175, 947 and 517       the same line cycle on every seed. The other seeds were left
         cycles at seeds 1 to 3). ``make test`` runs seed 1 only,    out for time.
         where it passed in all four builds (382 cycles into the
         superframe, block 1; 375 without Chase). Seeds 2 and 3
         have not been run.
   K79   The cover point tolerated miss is never reached.            ``marker_corruption`` ends when its two blocks are out
         ``marker_corruption`` claims a missed marker in LOCKED,     (7,452 core cycles), before the corrupted marker of
         but its run ends before that marker arrives, so its check   superframe 5 (line cycle 7,650). The test needs a longer
         of no loss of frame holds without a miss.                   run; it has not been changed. ``make test`` reports the
                                                                     point as never hit without failing on it.
   K78   In the transmit unit test, ``underrun`` and both            They run a fixed number of cycles, so they are bounded, but
         soft-reset tests fail a stalled line with an empty-capture  check the capture without first testing that it is empty.
         ``ValueError`` instead of a clear message.                  The other six tests fail such a stall on their cycle
                                                                     watchdog.
   K95   The expected-failure marks (``KNOWN_FAILURES`` of the       The marks do not name the failure they expect. Inside make
         top-level and unit test lists) accept a run that fails for  test every other top-level run of the same build fails too,
         any cause, not only for the listed one. A top-level run     so a broken build is not missed there, but a changed failure
         started outside ``make test`` takes the plain Verilator on  of an expected-failure test is. Found while running
         PATH in place of the simulator wrapper and cannot reach     ``crowded_bank`` alone.
         the top's ports; ``fault_tests:crowded_bank`` then ends at
         0 ns and still counts as an expected failure.
   ====  ==========================================================  ============================================================

4 Implementation
================

The open items of synthesis, layout and the formal proofs are listed below.

.. table:: Implementation issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K42   ``make gls-unit`` passes on the netlists of asb_chase (2    The netlists simulate at 0.5 to 6 cycles a second. The
         lanes), asb_bch_pool (4 lanes), asb_sched and asb_demap     left-out flip tests put every flip into absent banks or read
         with their whole unit tests, on asb_csr without its tests   assertions. The transmit interleaver test was stopped by the
         that read internal signals, and with subsets on asb_egress  machine's memory. The joined netlist of 9.4 million cells
         (7 of 11 tests), asb_tx (1 channel, 1 of 6 tests),          would need about 75 GB in the simulator.
         asb_frm_rx (both sizes, 2 of 9 unit tests and a short lock
         test), asb_syn (a short arrival and readout test at 4
         banks, which sees the uncorrectable flag only clear) and
         asb_flip (10 of 14 one-channel tests at 4 banks). ``make
         gls-top`` is not run.
   K44   Hold through the A input of XOR2 and XNOR2 (x1, x2) is not  The fast-corner library has no A to Y arc for these cells
         checked at the fast corner.                                 (STA-1122).
   K45   The equivalence check compares registers free, in mode      Synthesis merges constant and duplicate registers, and a
         ``replace``, with no clock-crossing sign-off. The           one-to-one pairing ends undecided. asb_csr and asb_pas_top
         references of asb_csr, asb_egress, asb_syn, asb_blk_mem,    have two clocks, so their jobs turn the control rule off.
         asb_tx and asb_pas_top contain an x, taken as don't care.   The x of asb_pas_top is the default arm of the select of
                                                                     the transmit intake's packet flag, which the enclosing
                                                                     select never takes.
   K47   The register crossing's proofs (``steady``,                 Unbounded runs did not finish in 600 s. The unit test's
         ``core_reset``, ``apb_reset``) are bounded at 48 steps      reset sweep checks those cases in simulation. The bounded
         from an idle crossing with the link open (up to 24 edges    depth stands for this release as stated here, and the
         of each clock). They do not reach the 32-cycle wait of an   proofs are not deepened.
         access held in core reset, nor every access after an APB
         reset.
   K50   An APB access taken while the register crossing is open     It waits with PREADY low until the clock runs or the APB
         cannot complete while the core clock is stopped.            reset is asserted. An access that finds the crossing
                                                                     closed, because it has not reopened after a reset or
                                                                     because an APB reset came during the stop, ends with
                                                                     PSLVERR after 32 pclk cycles and is not applied
                                                                     (Specification, section Resets).
   K56   Read back with the buffer trees of the fanout limit, the    The paths run through gates of the smallest size that drive
         full-size netlists of asb_flip (-423.2 ps), asb_tx (-414.4  10 to 33 loads at 130 to 320 ps each, whose size layout's
         ps), asb_sched (-199.9 ps), asb_bch_pool (-195.7 ps),       repair sets. The estimates, which allow for that, meet 2.5
         asb_demap (-47.8 ps) and asb_syn (-43.7 ps) time below 2.5  ns, and the layouts of these units meet timing at their
         ns at the slow corner (``make synth``).                     layout sizes. The full sizes have not been laid out.
   K96   A path between units misses 2.5 ns in make synth by 479.0   Both ends are logic, about 1.2 ns in asb_flip and 1.6 ns in
         ps: from the update flags of the flip unit's merge stage    asb_sched, and 0.6 ns of it are gates of the smallest size
         (``e3_key_r`` through the entry formation to ``o_pend``)    that drive 20 to 33 loads, which layout sizes up. The stage
         through the scheduler's issue decision (``i_pend`` to       A flags and the stale bounds of the toggle banks were
         ``o_iss_lane_hi``), read back in the group of asb_syn,      registered, which took two such paths (-520.5 and -18.3 ps)
         asb_bch_pool, asb_sched, asb_flip and asb_csr. ``make       off the list. The merge flags need the formation of the
         synth`` fails on it.                                        entries one stage earlier, which has not been done. The
                                                                     full-size top has not been laid out.
   K59   ``o_tx_tready``, ``o_rx_tvalid``, ``o_tx_valid`` and        They are gated by the reset so that no transfer is taken at
         ``o_pready`` depend combinationally on their reset inputs.  an edge that resets the logic behind the port. The layouts
                                                                     of asb_csr and asb_tx time them and meet both corners, and
                                                                     the top has not been laid out.
   K66   On a loaded machine the proofs ``csr:apb_reset`` (487 s)    On a quiet machine they end within the limit. A loaded
         and ``csr:core_reset`` (818 s at a load average of about    machine can fail ``make formal`` by time-out.
         65) run close to or past the 600 s that ``make formal``
         gives a task.
   ====  ==========================================================  ============================================================

5 Assabet-PAS
=============

The open items of the shaping companion block are listed below.

.. table:: Assabet-PAS issues

   ====  ==========================================================  ============================================================
   ID    Issue                                                       Reason
   ====  ==========================================================  ============================================================
   K90   A receive frame that follows a shaped frame ending in a     The trailing TLAST beat and the first beat of a bypass frame
         trailing TLAST beat, with no gap, leaves one cycle late,    fall due in the same cycle, and the client stream sends one
         and so do the frames behind it until the input pauses or a  beat a cycle. The input never stops for it. The Assabet-PAS
         shaped group leaves a free cycle (throughput_latency        Specification, section Latency and throughput, states the
         checks every beat against this rule).                       rule.
   K91   Assabet-PAS has no gate-level target yet.                   No gate-level target was added with those of synthesis and
                                                                     layout.
   K92   Read back with the buffer trees of the fanout limit, the    The paths from the reset input run through its tree, which
         full-size netlist of asb_pas_rx_in misses 2.5 ns by 89.9    layout builds, and the others through gates of the smallest
         ps, and the joined top by 460.6 ps from the reset input     size that drive many loads, which layout sizes up. The unit
         and by 251.3 ps from registers within asb_pas_tx_in         estimates meet the clock, every path between units has
         (``make synth``).                                           +146.9 ps or more, and the layout at N = 16 meets both
                                                                     corners.
   K93   The proofs of Assabet-PAS are not yet restated as           The checkers and the coverage builds were written but did
         concurrent assertions in its simulations, and its line and  not finish a run on the loaded machine, so they are not in
         branch coverage is not measured (not in make coverage).     the repository yet. The real Verilator build of the matcher
         The transmit order proof is bounded at depth 22.            at N = 16 did not finish in 10 minutes. Depth 26 of the
                                                                     order proof did not fit in the 600 s of a task.
   ====  ==========================================================  ============================================================
