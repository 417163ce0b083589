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
column "Covered by" names the test or run that exercises the fix, and the
column "Status" says whether it has run.

2 Findings
==========

The findings, their fixes and their coverage are listed below.

.. table:: Review findings

   ===  ==================================================  ========  ===================================================  =====================================  ==========
   ID   Failing case                                        Severity  Fix                                                  Covered by                             Status
   ===  ==================================================  ========  ===================================================  =====================================  ==========
   R1   A saturated burst over one row gives about 255      critical  Operations merged per row and per codeword before    flip unit ``test_row_burst``;          passed
        column-half flips into one toggle bank in 11 issue            queueing; flip path partitioned per channel, banks   top-level
        cycles; a global stall takes the other channels'              served by the calendar, a full share stalls only     ``target_tests:isolation/chmap=1``
        slots, so their output depends on the burst.                  its own channel.                                     (row bursts), ``saturated_burst``
   R2   A late program is abandoned with tail corrections   critical  Admission of every result by the landing time of     flip unit ``test_drain_bound``,        passed
        queued; they land in rows already read and reused.            its operations (section 3); operations carry slot    ``test_drain_worst``,
                                                                      generations, a stale one is discarded and counted.   ``test_generation_discard``
   R3   After loss of frame or a soft reset, old toggles    critical  Toggle rows cleared by each arrival write; a         syn unit ``test_arrival``; flip unit   passed
        reach the restarted chain and in-flight operations            channel epoch travels with every operation and       ``test_epoch_discard``; top-level
        corrupt the pending counts.                                   old-epoch operations are discarded everywhere.       ``rx_reset_one_channel``,
                                                                                                                           ``build_tests:rx_soft_reset``
   R4   The egress can finish two beats of one channel in   major     Per-channel staging, beats launched only at the      egress unit                            passed
        one cycle and delay a neighbour, so a neighbour in            channel's own ticks, one per tick.                   ``test_block_phases_1x400`` and
        loss of frame changes a clean channel's latency.                                                                   ``test_map_*``; top-level
                                                                                                                           ``target_tests:isolation/chmap=1``
   R5   A transmit beat for a channel in soft reset blocks  major     Shared ingress never reset by a channel; such beats  tx unit ``soft_reset_4x100g``;         passed
        every channel or enters logic held in reset.                  are accepted, discarded and counted.                 top-level
                                                                                                                           ``build_tests:tx_soft_reset``
   R6   Parity columns were not stored, so the syndrome     major     Data and toggle memories hold whole 510-bit rows;    syn unit ``test_arrival`` (recomputed  passed
        invariant could not hold.                                     readout drops parity.                                syndromes); top-level invariant
                                                                                                                           checkers
   R7   After an abandoned program a renamed group          major     The issue rule also waits for the group's own issue  scheduler unit                         passed
        reissues codewords whose clears have not landed,              cycles and for updates into the snapshot group.      ``test_own_issue_busy``,
        so flips are applied twice.                                                                                        ``test_late_tail_abandon``
   R8   Toggles cleared at readout could erase a            major     Clear at the arrival write; the event follows the    syn unit ``test_arrival``              passed
        correction of the slot's next occupant.                       last row's write and clear.
   R9   In 1x400G superframes start in slots 0 and 2 in     minor     The slot rule holds for weights 1 and 2 only.        frm_rx unit                            passed
        turn, so a slot-0 rule breaks the rate or the                                                                      ``test_1x400_superframes``
        lock.
   R10  The 1x400G three-pass budget was optimistic.        major     Separate syndrome and toggle queues, L of at most    flip unit ``test_busy_pend_timing``    passed
                                                                      13 counted per stage.                                (L of 12); top-level
                                                                                                                           ``target_tests:sizing_1x400g``
   R11  Layout had no reduced form of the syndrome store    major     Store built as channel slot by bank instances,       ``make pnr`` of asb_syn (1 channel, 4  passed
        and the transmit column remainders.                           remainders as column slices.                         banks), asb_tx and asb_tx_rem
   S1   Without an interleaver a wrong inner decision puts  major     Row-group interleaver over three channel cycles      tx unit ``interleaver_spread``; model  passed
        a cluster of four or more errors into one row.                (Specification section 3.3); every word spreads      tests
                                                                      over all seven rows, the marker stays in place.
   S2   After a restart the incomplete first group is       major     G(0) after a restart is never decoded and the first  scheduler unit                         passed,
        decoded and the first delivered block is always               two blocks are not delivered (Specification 5.2).    ``test_epoch_restart``; model tests    K05
        flagged.
   S3   Idle clients give long runs of one symbol.          major     Per-row scrambler of the client bits, restarted by   tx unit ``idle_client_line``           passed
                                                                      superframe row (Specification section 3.5).
   S4   The fate of an open packet at a receive soft reset  major     The open packet is closed at once by a beat with     egress unit ``test_rx_reset``          passed
        was undefined.                                                TLAST, TUSER and TKEEP zero; a map write waits for
                                                                      the closing beat.
   ===  ==================================================  ========  ===================================================  =====================================  ==========

3 Landing guarantee
===================

The flip path could not bound its drain, so a toggle into the exiting block
could land after its row had been read out and be lost from the delivered
data without TUSER. The change to per-channel service and admission at the
pool result was reviewed once more, by one reviewer with the requirements,
the architecture plan and the unit documents. The findings are listed below.

.. table:: Landing guarantee findings

   ===  ==================================================  ========  ===================================================  =====================================  ==========
   ID   Failing case                                        Severity  Fix                                                  Covered by                             Status
   ===  ==================================================  ========  ===================================================  =====================================  ==========
   A1   Strict calendar turns at a toggle bank: a           critical  Every channel has its own read-modify-write engine   flip unit ``test_port_channels``,      passed
        read-modify-write takes two cycles and a turn one,            at each toggle bank and its own update port at each  ``test_isolation_200g``,
        so in 2x200G a backlogged channel 0 loads in every            syndrome bank. Only the merge engine is shared, by   ``test_isolation_4x100g``; top-level
        turn it can use and channel 1 never loads. Readout            calendar turns.                                      ``target_tests:isolation/chmap=1``
        and clears of one channel also fall in another's
        turns, because ticks stop on invalid cycles.
   A2   A landing bound checked at issue lags the 48-bank   critical  Admission at the pool result, once per record in     flip unit ``test_drain_bound``,        passed
        maximum by three cycles, so three G1 issues see no            arrival order, with every operation ahead known. A   ``test_drain_worst``; block-event
        backlog and the last toggle lands 31 ticks after              record that cannot land in time is rejected whole.   assertions in the flip path
        the event.
   A3   Charging every result still in the pool at the      major     No worst case is charged for results in the pool.    flip unit ``test_sizing_drain`` and    passed
        worst case skips eight of the eleven G2 issue                                                                      its variants; top-level
        cycles of the 1x400G sizing program.                                                                               ``target_tests:sizing_1x400g`` at 300
                                                                                                                           blocks (``make test-long``)
   A4   A map write after an all-channel reset is refused   minor     The channel's flip-path partition is flushed at its  flip unit ``test_epoch_discard``; csr  passed
        for about 208 cycles while old-epoch entries                  epoch change, ``o_idle`` shows it, and a refused     unit ``test_map_write``
        drain, with nothing to tell software when to                  map write answers with an error.
        retry.
   ===  ==================================================  ========  ===================================================  =====================================  ==========

4 Status
========

The status column gives the result of the covering tests in the landed
design. "Passed" means every test named in the row ran in ``make test`` and
passed, except the runs named with ``make test-long``, which passed when run
alone with its settings. ``saturated_burst`` runs in ``make test-long`` only
and passed at 12 blocks per channel. R10 gives the decode loop L counted
stage by stage in the Specification, section Latency, where the admission
adds two stages and L is 12. For R11, ``make pnr`` lays out the syndrome
store at one channel slot and four banks, and the transmit remainders as
whole slices, with the sizes and figures of the README. S2 passes as
specified, and the first delivered blocks after a restart are still flagged
at the full-budget noise level (K05 of the known issues). S3 is shown by the
idle-client test of the transmit unit, where the longest run of one symbol
in a superframe is 8.
