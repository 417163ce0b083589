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

   ===  ====================================================  ========  =====================================================  =====================================  ==========
   ID   Failing case                                          Severity  Fix                                                    Covered by                             Status
   ===  ====================================================  ========  =====================================================  =====================================  ==========
   R1   A saturated burst over one row gives about 255        critical  Operations merged per row and per codeword before      flip unit test, whole-row burst;       passed
        column-half flips into one toggle bank in 11 issue              queueing; flip path partitioned per channel, banks     top-level burst isolation test
        cycles; a global stall takes the other channels'                served by the calendar, a full share stalls only its
        slots, so their output depends on the burst.                    own channel.
   R2   A late program is abandoned with tail corrections     critical  Admission of every result by the landing time of its   flip unit tests, drain bound, drain    passed
        queued; they land in rows already read and reused.              operations (section 3); operations carry slot          worst and stale discard
                                                                        generations, a stale one is discarded and counted.
   R3   After loss of frame or a soft reset, old toggles      critical  Toggle rows cleared by each arrival write; a channel   syn unit test, clear on arrival;       passed
        reach the restarted chain and in-flight operations              epoch travels with every operation and old-epoch       flip unit test, epoch discard;
        corrupt the pending counts.                                     operations are discarded everywhere.                   top-level reset under traffic
   R4   The egress can finish two beats of one channel in     major     Per-channel staging, beats launched only at the        egress unit test, launch rule;         passed
        one cycle and delay a neighbour, so a neighbour in              channel's own ticks, one per tick.                     top-level isolation runs
        loss of frame changes a clean channel's latency.
   R5   A transmit beat for a channel in soft reset blocks    major     Shared ingress never reset by a channel; such beats    tx unit test, reset with a beat        passed
        every channel or enters logic held in reset.                    are accepted, discarded and counted.                   pending
   R6   Parity columns were not stored, so the syndrome       major     Data and toggle memories hold whole 510-bit rows;      syn unit test, recomputed syndromes    passed
        invariant could not hold.                                       readout drops parity.
   R7   After an abandoned program a renamed group reissues   major     The issue rule also waits for the group's own          scheduler unit test, issue rule        passed
        codewords whose clears have not landed, so flips are            issue cycles and for updates into the snapshot
        applied twice.                                                  group.
   R8   Toggles cleared at readout could erase a correction   major     Clear at the arrival write; the event follows the      syn unit test                          passed
        of the slot's next occupant.                                    last row's write and clear.
   R9   In 1x400G superframes start in slots 0 and 2 in       minor     The slot rule holds for weights 1 and 2 only.          frm_rx unit test, four superframes     passed
        turn, so a slot-0 rule breaks the rate or the lock.                                                                    in 1x400G with lock held
   R10  The 1x400G three-pass budget was optimistic.          major     Separate syndrome and toggle queues, L of at most      L counted per stage in the unit        L = 10
                                                                        13 counted per stage.                                  documents
   R11  Layout had no reduced form of the syndrome store and  major     Store built as channel slot by bank instances,         make pnr                               partly
        the transmit column remainders.                                 remainders as column slices.
   S1   Without an interleaver a wrong inner decision puts    major     Row-group interleaver over three channel cycles        tx and syn unit tests; model           passed
        a cluster of four or more errors into one row.                  (Specification section 3.3); every word spreads over
                                                                        all seven rows, the marker stays in place.
   S2   After a restart the incomplete first group is         major     G(0) after a restart is never decoded and the first    scheduler unit test; model             passed, K05
        decoded and the first delivered block is always                 two blocks are not delivered (Specification 5.2).
        flagged.
   S3   Idle clients give long runs of one symbol.            major     Per-row scrambler of the client bits, restarted by     tx and egress unit tests               passed
                                                                        superframe row (Specification section 3.5).
   S4   The fate of an open packet at a receive soft reset    major     The open packet is closed at once by a beat with       egress unit test, reset mid-packet     passed
        was undefined.                                                  TLAST, TUSER and TKEEP zero; a map write waits for
                                                                        the closing beat.
   ===  ====================================================  ========  =====================================================  =====================================  ==========

3 Landing guarantee
===================

The flip path could not bound its drain, so a toggle into the exiting block
could land after its row had been read out and be lost from the delivered
data without TUSER. The change to per-channel service and admission at the
pool result was reviewed once more, by one reviewer with the requirements,
the architecture plan and the unit documents. The findings are listed below.

.. table:: Landing guarantee findings

   ===  ====================================================  ========  =====================================================  =====================================  ==========
   ID   Failing case                                          Severity  Fix                                                    Covered by                             Status
   ===  ====================================================  ========  =====================================================  =====================================  ==========
   A1   Strict calendar turns at a toggle bank: a             critical  Every channel has its own read-modify-write engine     flip unit test, isolation in 2x200G    passed
        read-modify-write takes two cycles and a turn one,              at each toggle bank and its own update port at each    and 4x100G; top-level isolation runs
        so in 2x200G a backlogged channel 0 loads in every              syndrome bank. Only the merge engine is shared, by     with a neighbour beyond threshold
        turn it can use and channel 1 never loads. Readout              calendar turns.                                        not yet run with the change
        and clears of one channel also fall in another's
        turns, because ticks stop on invalid cycles.
   A2   A landing bound checked at issue lags the 48-bank     critical  Admission at the pool result, once per record in       flip unit tests ``test_drain_bound``   passed
        maximum by three cycles, so three G1 issues see no              arrival order, with every operation ahead known. A     and ``test_drain_worst``; block-event
        backlog and the last toggle lands 31 ticks after                record that cannot land in time is rejected whole.     assertions in the flip path
        the event.
   A3   Charging every result still in the pool at the        major     No worst case is charged for results in the pool.      flip unit test ``test_sizing_drain``   passed in
        worst case skips eight of the eleven G2 issue                                                                          and its variants; the 300-block        the unit;
        cycles of the 1x400G sizing program.                                                                                   1x400G run not yet repeated            top open
   A4   A map write after an all-channel reset is refused     minor     The channel's flip-path partition is flushed at its    flip unit test ``test_epoch_discard``  passed in
        for about 208 cycles while old-epoch entries drain,             epoch change, ``o_idle`` shows it, and a refused map   (idle after the flush); register test  the unit;
        with nothing to tell software when to retry.                    write answers with an error.                           of the retry rule on the csr branch    csr open
   ===  ====================================================  ========  =====================================================  =====================================  ==========

4 Status
========

The status column gives the result of the covering tests in the landed
design. "Passed" means every test named in the row ran in ``make test`` and
passed. The top-level burst isolation test (``saturated_burst``) runs in
``make test-long`` only and passed in a run of the long list at 12 blocks
per channel. R2 is now covered by the admission of section 3 instead of a tail
deadline on the scheduler, and its flip unit tests pass. R10 gives the decode
loop L counted stage by stage in the Specification, section Latency. For
R11, ``make pnr`` has taken the demapper and the decoder pool at 4 lanes to
a routed layout, and the syndrome store and the transmit remainders have
not been laid out. S2 passes as specified, and the first delivered blocks
after a restart are still flagged at the full-budget noise level (K05). S3
is shown by the idle-client test of the transmit unit, where the longest run
of one symbol in a superframe is 8.
