.. ============================================================================
.. design_review.rst : findings of the design reviews and their fixes
.. ============================================================================

#####################
Design Review Record
#####################

1 Design
========

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the architecture plan. Each finding below was
shown with a failing case and led to a change of the plan. A second reading
of the plan raised four further cases (S1 to S4), which were settled in the
Assabet-FEC Specification before the affected units were written. The
column "Covered by" names the tests or runs that exercise each fix, by the
names of the test lists, and the column "Status" gives their result on the
design as it stands (section 4). A test marked "(long)" runs in
``make test-long`` only, and every other named test runs in ``make test``.

2 Findings
==========

The findings, their fixes and their coverage are listed below.

.. table:: Review findings

   ====  ==================================================  ========  ==================================================  ====================================================  ========================
   ID    Failing case                                        Severity  Fix                                                 Covered by                                            Status
   ====  ==================================================  ========  ==================================================  ====================================================  ========================
   R1    A saturated burst over one row gives about 255      critical  Operations merged per row and per codeword before   flip unit ``test_row_burst``; top level               passed; saturated_burst
         column-half flips into one toggle bank in 11 issue            queueing; flip path partitioned per channel, banks  ``target_tests:isolation/chmap=1`` (row-burst         not run
         cycles; a global stall takes the other channels'              served by the calendar, a full share stalls only    variant) and ``saturated_burst`` (long)
         slots, so their output depends on the burst.                  its own channel.
   R2    A late program is abandoned with tail corrections   critical  Admission of every result by the landing time of    flip unit ``test_drain_bound``,                       passed; late_reject not
         queued; they land in rows already read and reused.            its operations (section 3); operations carry slot   ``test_drain_worst``, ``test_generation_discard``;    run
                                                                       generations, a stale one is discarded and counted.  top level ``fault_tests:late_reject`` (long)
   R3    After loss of frame or a soft reset, old toggles    critical  Toggle rows cleared by each arrival write; a        syn unit ``test_arrival``; flip unit                  passed
         reach the restarted chain and in-flight operations            channel epoch travels with every operation and      ``test_epoch_discard``; invariant run
         corrupt the pending counts.                                   old-epoch operations are discarded everywhere.      ``test_epoch_change_busy``; top level
                                                                                                                           ``rx_reset_one_channel``,
                                                                                                                           ``build_tests:rx_soft_reset``
   R4    The egress can finish two beats of one channel in   major     Per-channel staging, beats launched only at the     egress unit ``test_block_phases_1x400``,              passed
         one cycle and delay a neighbour, so a neighbour in            channel's own ticks, one per tick.                  ``test_map_2x200``, ``test_map_1x200_2x100``,
         loss of frame changes a clean channel's latency.                                                                  ``test_map_4x100``, ``test_map_1x400_gaps``; top
                                                                                                                           level ``target_tests:isolation/chmap=1``
   R5    A transmit beat for a channel in soft reset blocks  major     Shared ingress never reset by a channel; such       tx unit ``soft_reset_4x100g``; top level              passed;
         every channel or enters logic held in reset.                  beats are accepted, discarded and counted.          ``build_tests:tx_soft_reset`` and                     isolation_tx_reset not
                                                                                                                           ``target_tests:isolation_tx_reset`` (long)            run
   R6    Parity columns were not stored, so the syndrome     major     Data and toggle memories hold whole 510-bit rows;   syn unit ``test_arrival`` (recomputed syndromes);     passed
         invariant could not hold.                                     readout drops parity.                               the syndrome check of the invariant checkers in
                                                                                                                           every top-level test
   R7    After an abandoned program a renamed group          major     The issue rule also waits for the group's own       scheduler unit ``test_own_issue_busy``,               passed
         reissues codewords whose clears have not landed,              issue cycles and for updates into the snapshot      ``test_late_tail_abandon``
         so flips are applied twice.                                   group.
   R8    Toggles cleared at readout could erase a            major     Clear at the arrival write; the event follows the   syn unit ``test_arrival``                             passed
         correction of the slot's next occupant.                       last row's write and clear.
   R9    In 1x400G superframes start in slots 0 and 2 in     minor     The slot rule holds for weights 1 and 2 only.       frm_rx unit ``test_1x400_superframes``                passed
         turn, so a slot-0 rule breaks the rate or the
         lock.
   R10   The 1x400G three-pass budget was optimistic.        major     Separate syndrome and toggle queues, L of at most   flip unit ``test_busy_pend_timing``; top level        passed
                                                                       13 counted per stage.                               ``target_tests:sizing_1x400g``
   R11   Layout had no reduced form of the syndrome store    major     Store built as channel slot by bank instances,      ``make pnr`` and ``make equiv`` of asb_syn (1         passed, not rerun
         and the transmit column remainders.                           remainders as column slices.                        channel, 4 banks), asb_tx (1 channel, 2 slices) and
                                                                                                                           asb_tx_rem (1 slice)
   S1    Without an interleaver a wrong inner decision puts  major     Row-group interleaver over three channel cycles     tx unit ``interleaver_spread``; model                 passed
         a cluster of four or more errors into one row.                (Specification section 3.3); every word spreads     ``test_interleaver_round_trip_and_overhead_place``
                                                                       over all seven rows, the marker stays in place.
   S2    After a restart the incomplete first group is       major     G(0) after a restart is never decoded and the       scheduler unit ``test_epoch_restart``; model          passed, K05
         decoded and the first delivered block is always               first two blocks are not delivered (Specification   ``test_restart_rule``
         flagged.                                                      5.2).
   S3    Idle clients give long runs of one symbol.          major     Per-row scrambler of the client bits, restarted by  tx unit ``idle_client_line``                          passed
                                                                       superframe row (Specification section 3.5).
   S4    The fate of an open packet at a receive soft reset  major     The open packet is closed at once by a beat with    egress unit ``test_rx_reset``; top level              passed
         was undefined.                                                TLAST, TUSER and TKEEP zero; a map write waits for  ``rx_reset_one_channel``
                                                                       the closing beat.
   ====  ==================================================  ========  ==================================================  ====================================================  ========================

3 Landing guarantee
===================

The flip path could not bound its drain, so a toggle into the exiting block
could land after its row had been read out and be lost from the delivered
data without TUSER. The change to per-channel service and admission at the
pool result was reviewed once more, by one reviewer with the requirements,
the architecture plan and the unit documents. The findings are listed below.

.. table:: Landing guarantee findings

   ====  ==================================================  ========  ==================================================  ====================================================  ========================
   ID    Failing case                                        Severity  Fix                                                 Covered by                                            Status
   ====  ==================================================  ========  ==================================================  ====================================================  ========================
   A1    Strict calendar turns at a toggle bank: a           critical  Every channel has its own read-modify-write engine  flip unit ``test_port_channels``,                     passed
         read-modify-write takes two cycles and a turn one,            at each toggle bank and its own update port at      ``test_isolation_200g``, ``test_isolation_4x100g``;
         so in 2x200G a backlogged channel 0 loads in every            each syndrome bank. Only the merge engine is        top level ``target_tests:isolation/chmap=1``
         turn it can use and channel 1 never loads. Readout            shared, by calendar turns.
         and clears of one channel also fall in another's
         turns, because ticks stop on invalid cycles.
   A2    A landing bound checked at issue lags the 48-bank   critical  Admission at the pool result, once per record in    flip unit ``test_drain_bound``,                       passed
         maximum by three cycles, so three G1 issues see no            arrival order, with every operation ahead known. A  ``test_drain_worst``, and ``test_evt_assertion`` for
         backlog and the last toggle lands 31 ticks after              record that cannot land in time is rejected whole.  the block-event assertion of the flip path; landing
         the event.                                                                                                        rule of the invariant checkers in every top-level
                                                                                                                           test
   A3    Charging every result still in the pool at the      major     No worst case is charged for results in the pool.   flip unit ``test_sizing_drain``,                      passed
         worst case skips eight of the eleven G2 issue                                                                     ``test_sizing_drain_rmw``,
         cycles of the 1x400G sizing program.                                                                              ``test_sizing_drain_bound``; top level
                                                                                                                           ``target_tests:sizing_1x400g``, also at 300 blocks
   A4    A map write after an all-channel reset is refused   minor     The channel's flip-path partition is flushed at     flip unit ``test_epoch_discard``; csr unit            passed
         for about 208 cycles while old-epoch entries                  its epoch change, ``o_idle`` shows it, and a        ``test_map_write``; top level
         drain, with nothing to tell software when to                  refused map write answers with an error.            ``target_tests:map_change/chmap=3``
         retry.
   ====  ==================================================  ========  ==================================================  ====================================================  ========================

4 Assabet-PAS
=============

The plan of the shaping companion block was reviewed once, before its RTL
was written, by one reviewer with the requirements and the plan only. The
reviewer worked the enumerative code through and found it a bijection. The
findings below held up and were fixed in the plan. Every covering test is a
test of ``make test`` on the block, unless it is marked "(long)". The status
of these rows comes from the block's tests of ``make test`` on seed 1, on
the design as it stands, and for P4 also from the full-size synthesis of
the matcher (+288 ps by the estimate) and dematcher (+214 ps) in ``make
synth``. The long runs of ``make test-long`` on the
block passed before its last register changes.

.. table:: Review findings of Assabet-PAS

   ====  ==================================================  ========  ==================================================  ====================================================  ========================
   ID    Failing case                                        Severity  Fix                                                 Covered by                                            Status
   ====  ==================================================  ========  ==================================================  ====================================================  ========================
   P1    Receive credits counted per group while the FIFO    critical  The receive FIFO holds whole groups, one entry per  top level ``backpressure_w1``,                        passed
         after the gearbox held beats: at w = 1 and                    group and per credit, and the gearbox after it      ``backpressure_w64`` and ``backpressure_bypass``
         m = 4,095 no beat is written, no credit returns               pops a group only when it can hold it.              (TREADY of each output held low past the FIFO
         and TREADY stays low for ever; counted the other                                                                  depth, at m = 1, 2 and a large m)
         way, beats are lost at w = 64 and m = 2.
   P2    Bypass passed around the pipeline, so a shaped      major     Bypass blocks travel through the same stages with   matcher and dematcher unit tests (bypass on any       passed
         frame followed by a bypass frame left in swapped              the same latency, and each stage's word is wide     cycle); top level ``config_mid_frame`` and
         order; carried through the stages, the narrowed               enough for the bypass bits.                         ``throughput_latency`` (latency equal in bypass)
         index lost up to 4 bits of each bypass block.
   P3    A soft reset with a beat presented and TREADY low   major     A soft reset stops intake at once, completes the    top level ``tx_soft_reset`` and ``rx_soft_reset``     passed
         dropped TVALID before the handshake and left the              frame in progress with fill groups, and only then   (a stalled beat in mid-frame, a long packet in
         packet without TLAST.                                         clears the path, with a status bit.                 its drain)
   P4    One stage of table read, 124-bit compare and        minor     Two stages per position (2 N in all) and output     full-size synthesis of the matcher and dematcher;     passed
         subtract has no margin at 2.5 ns, and a later                 FIFOs of 2 N + 64 groups.                           top level ``throughput_latency`` and
         split would cap throughput at about 58%.                                                                          ``throughput_latency_long`` (long)
   ====  ==================================================  ========  ==================================================  ====================================================  ========================

5 Status
========

The status column gives the result of the covering tests on the design as
it stands. For this record the tests below were run on seed 1, with two
pytest workers, and the results of the tables come from these runs:

* the unit tests named in the tables, through the pytest nodes that run
  them: ``test_flip``, ``test_flip_drain`` and ``test_flip_evt_assertion`` of
  the flip unit, ``test_csr.py`` of the csr unit, ``test_tx.py`` of the tx
  unit, and the whole syn, egress, scheduler and frm_rx unit tests
* the model tests ``test_interleaver_round_trip_and_overhead_place`` and
  ``test_restart_rule``
* the top-level tests of ``make test`` named in the tables, on the default
  build at 12 blocks per channel: ``target_tests:isolation/chmap=1``,
  ``rx_reset_one_channel``, ``build_tests:rx_soft_reset``,
  ``build_tests:tx_soft_reset``, ``target_tests:sizing_1x400g`` and
  ``target_tests:map_change/chmap=3``
* the invariant run ``test_epoch_change_busy``

"Passed" means that every test of the row that is named without "(long)"
passed in these runs. All 21 pytest nodes of the unit and model tests passed
(702 s), and so did the six top-level tests (1,948 s). The flip unit's
``test_evt_assertion`` is run to make the block-event assertion fire, and
its node passes when it does. In ``target_tests:isolation/chmap=1`` the
2,304 beats of channel 0 were identical in data, TLAST, TUSER and cycle to
the clean run with the neighbour in loss of frame, at twice the full-budget
line BER, in receive soft reset and hit by 9 saturated row groups, where its
FLIP_STALL reached 2,108. ``target_tests:sizing_1x400g`` gave a worst
program of 155 cycles from the block event to the last landing (last issue
at 138, block time 218 to 219 cycles) with LATE_REJECT and ABANDON at zero.
In ``target_tests:map_change/chmap=3`` a map write with channels active was
refused, and the write 45 cycles after the reset write was accepted. The
idle-client test of the transmit unit gave a longest run of one symbol of 8
in a superframe (S3). In ``test_epoch_change_busy`` (96 s) the invariant
checkers held through the epoch change, at which 139 operations of the old
epoch were discarded.

The tests marked "(long)" were not run for this record. ``saturated_burst``
and ``fault_tests:late_reject`` have no result on the design as it stands,
and ``target_tests:isolation_tx_reset`` passed at 12 blocks on the design
before the last changes of the flip path, the scheduler, the syndrome unit
and the register crossing. Row A3 also
rests on ``target_tests:sizing_1x400g`` at 300 blocks, which passed when
run alone with the settings of ``make test-long`` (worst program 155 cycles
over 302 block times, no late rejection and no abandoned program).

``make pnr`` and ``make equiv`` were not run for this record. R11 rests on
their last runs, which routed asb_syn at one channel slot and four banks,
asb_tx at one channel and two slices and asb_tx_rem at one slice of 30
columns, with no negative slack at either corner and each netlist
equivalent to its RTL.

R10 gives the decode loop L counted stage by stage in the Specification,
section Latency, where the admission adds two stages and L is 12. S2 passes
as specified, and the first delivered blocks after a restart are still
flagged at the full-budget noise level (K05 of the known issues).
