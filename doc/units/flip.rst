.. ============================================================================
.. flip.rst : flip path unit
.. ============================================================================

##################
asb_flip
##################

1 Design
========

``asb_flip`` takes the pool results of one issue cycle per clock and turns
every accepted decode into its own clears, its toggles and its crossing
updates. The clears go to the syndrome store one cycle after the result. The
flips of the issue cycle are merged, so that toggles into one row become one
masked read-modify-write and updates into one codeword become one XOR value,
and the merged operations travel in separate per-bank queues towards the
syndrome store (48 banks by codeword) and the toggle memory (48 banks by
row). Every queue, and the result space in front of them, is partitioned per
channel in proportion to the channel weights, so a channel that fills its
share stops only its own issue.

The unit also keeps the pending state that the scheduler's issue rule reads.
``o_busy`` counts the issue cycles of a group slot whose own clears have not
been applied, and ``o_pend`` shows crossing updates into a slot that are known
and not yet applied. Both change at the clock edge at which the store applies
the corresponding operation. The unit is built from the modules below.

.. table:: Modules

   ==========================  =========================================================
   Module                      Work
   ==========================  =========================================================
   ``asb_flip``                result intake, clears, busy and pending counts, shares,
                               statistics
   ``asb_flip_merge``          result space, merge engine, column vectors
   ``asb_flip_sel`` (48)       key selection of one bank
   ``asb_flip_form`` (48)      toggle and update entries of one bank
   ``asb_flip_syn_bank`` (48)  update queue and output of one syndrome bank
   ``asb_flip_tog_bank`` (48)  toggle queue and request of one toggle bank
   ``asb_flip_pkg``            entry types, partitions, generation check, ``P(i)`` table
   ==========================  =========================================================

2 Pipeline
==========

The result of an issue arrives ``LANE_STAGES + 1`` cycles after the issue
(six cycles with the current pool). The stages below follow it, counted from
the result cycle ``R``. The times hold when the merge engine is free and the
codeword's banks are not busy.

.. table:: Flip path stages

   =======  ===============================================================
   Cycle    Work
   =======  ===============================================================
   R        stale check, accepted lanes, error positions split into bank
            and row index, record register loaded
   R+1      ``o_clr_*`` valid, applied at the end of the cycle; busy drops
            at the same edge; record written to the result space; merge
            selection on the record (engine free)
   R+2      entry formation, XOR values and toggle payloads; queue writes
   R+3      update register valid, applied at the end of the cycle;
            pending drops at the same edge
   R+4      first toggle request valid
   =======  ===============================================================

The figures that count toward the loop latency L are given below from the
issue cycle ``t``. The update figure is the one measured by
``test_busy_pend_timing``, three cycles after the result.

.. table:: Latency from the issue

   =======================================  ==========  ======================
   Event                                    Valid       Seen by the issue rule
   =======================================  ==========  ======================
   pool result                              ``t + 6``
   own clears, busy drops                   ``t + 7``   ``t + 8``
   unqueued crossing update, pending drops  ``t + 9``   ``t + 10``
   first toggle request                     ``t + 10``
   =======================================  ==========  ======================

The loop latency L is therefore 10 cycles, below the limit of 13.

3 Merge
=======

An error position ``i`` of lane ``l`` (codeword ``c = l + 48 hi``) is split
into its half and ``q = i mod 510``, then into bank ``q mod 48`` and row index
``q / 48`` by comparisons with multiples of 48. A column-half position names
one row of the older block and one codeword of the previous group, both in
bank ``q mod 48``. A row-half position names one codeword of the next group in
bank ``q mod 48``, while its toggle lies in the lane's own row, bank ``l``.

The merge key of a bank is ``{half, q / 48}``. All flips of one issue cycle
with the same key form one entry, and the lanes that carry the key form its
lane mask. A lane's row-half toggles always share one row and form one entry
of their own.

The engine works on one record at a time. In each cycle every bank takes the
key of its first pending flip and the key of its last pending flip, each with
all flips that share it, and writes up to two toggle entries and two update
entries. A record with more keys in one bank takes more cycles, and at the
acceptance load most records take one or two. A key whose queue share is full
waits, and a record that makes no progress is set aside so that the engine
serves another channel. Records of one channel are merged in order. The
engine takes records by the pool calendar, the owner of the cycle first and
the others in turn.

The update value of a key is the XOR of ``P(c)`` (row half) or ``P(510 + c)``
(column half) over the lanes of its mask. ``P`` is a constant table built at
elaboration from the field arithmetic of ``asb_pkg``.

4 Entries
=========

Queue entries are kept small. A toggle entry names its row and carries its
bits in one of the two forms below, and it is expanded to the 510-bit mask
only when it leaves the queue.

.. table:: Toggle entry payloads

   ========  ==================================================================
   Form      Payload
   ========  ==================================================================
   sparse    up to three ``{hi, lane}`` pairs, bit ``lane + 48 hi`` each; used
             by a lane's own row-half toggle and by column keys of one or two
             lanes
   lanes     a 48-bit lane mask and the index of a stored column vector; bit
             ``l + 48 hi(l)`` for each lane ``l`` of the mask
   ========  ==================================================================

A column vector holds the row index ``hi`` of every lane for one issue cycle.
It is taken when a record with column-half flips starts to merge and freed,
in order per channel, once the record is merged and no lane-mask entry that
refers to it is left in any bank. An update entry carries its slot, row index
and 30-bit value. Every entry also carries the issue's epoch, superframe count
and arriving block index.

5 Shares and service
====================

The result space, the column vectors and each queue are divided among the
channels by weight, four units of depth per unit of weight. A reservation is
taken in the result space at issue and held until the record is merged, or
released at once when the result has nothing to merge. The release of a
merged record is registered and takes effect one cycle after the merge ends,
because the end of a merge is known only late in its cycle. The reservation
is one record high in that cycle, which can only delay an issue.
``o_share_ok`` is set while the channel's reservations plus two stay within
its share, which covers the issue already on the bus and the one being
decided. A full share shows as ``o_stall`` in every such cycle. The shares
are given below.

.. table:: Shares per channel

   ====================  =========  ========  ========  ========
   Resource              Total      Weight 4  Weight 2  Weight 1
   ====================  =========  ========  ========  ========
   result records        16         16        8         4
   column vectors        8          8         4         2
   toggle queue entries  16 a bank  16        8         4
   update queue entries  16 a bank  16        8         4
   ====================  =========  ========  ========  ========

Queue space is reserved by the merge engine in the cycle that selects a key
and written one cycle later, so a bank never receives an entry without room.
A syndrome bank applies one update per cycle to the channel that owns the
calendar slot, or lends the cycle to the next channel with work. An entry
that arrives in an empty share goes straight to the output register. A
toggle bank keeps its own calendar turn, advanced at every chance to load a
request, so each channel gets its weight of the read-modify-write slots
whatever the accept pattern of the memory. Nothing is dropped except stale
operations.

The channel map is registered at the input of the unit, because it steers
the partitions of every bank and the addresses of the record RAM. A map
change therefore reaches the flip path one cycle after the scheduler. The
map is written only while every channel is held in reset, so that cycle is
never seen.

6 Stale operations
==================

An operation is stale when its epoch differs from the channel's epoch or when
its target slot has been recycled. The target held distance ``d`` from the
arriving block at issue, and the channel has advanced by ``a`` blocks since
(from the superframe count and the arriving block index, modulo 28). The slot
is recycled once ``d + a`` reaches 7. Stale results are dropped at intake,
stale records before merging, and stale entries when they leave a queue. An
update or toggle request that becomes stale while it waits in its output
register is withdrawn, and a toggle request is withdrawn without a handshake
in that case. Each discard counts one in ``o_stale``, which reports up to 63
per cycle and carries the rest over. Epoch discards are expected after a
restart. A discard for a recycled slot fires an assertion, which a test that
provokes one turns off with ``+asb_flip_stale_ok``.

At an epoch change the channel's busy and pending counts restart at zero, and
operations of the old epoch neither raise nor lower them. Queue space and
result records of the old epoch stay reserved until they are discarded.

7 Drain bound
=============

Only the toggles of a tail decode into the exiting block and its updates
into the FROZEN group must land before the block event. Its row-half toggles
and its updates into G2 go to slots that stay in the window.

The worst case is counted per bank for a channel of weight ``w``. One issue
cycle puts at most 12 toggle entries into a toggle bank, one column key for
each of the 11 rows of the bank in the older block (10 for banks 30 to 47)
and the row-half toggle of the lane with the bank's index. It puts at most
22 update entries into a syndrome bank, 11 keys in each half.

A toggle bank loads a request at most once every two cycles and loses about
one cycle in ten to readout reads and arrival clears (two accesses for each
of the 10.6 rows that a bank holds per block). The bank's calendar turn gives
the channel at least ``w`` of every four loads, so the channel's entries
leave at one per 2.2 ticks of the channel at every weight. A syndrome bank
applies one update per tick of the channel. The update entries of a record
enter their queues only as the record is merged, so a full toggle share
also holds back the updates behind it.

An operation waits for every entry ahead of it in its toggle bank. These are
the channel's queue share of ``4 w`` entries and, because records of one
channel are merged in order, the entries of every record ahead of it in the
result share, which holds ``4 w`` records. With its own issue cycle this is
at most ``52 w`` entries. The bound below adds the six cycles of the pool and
the three of intake and merging.

.. table:: Worst-case drain of one tail operation

   ======  ===============  ===================
   Weight  Entries          Drain (ticks)
   ======  ===============  ===================
   4       208              about 467
   2       104              about 233
   1       52               about 117
   ======  ===============  ===================

A whole tail decode adds its own 11 issue cycles, up to 132 toggle entries
and 121 FROZEN updates in one bank, which take about 290 ticks by themselves.
This is more than the block time of 218 ticks at every weight. No deadline on
the start of a tail decode can therefore cover the bound. A rule on the work
queued at the start does not cover the decode's own flips, which are known
only six cycles after each issue, and a smaller share stalls the issue but
does not speed up the landing of flips already made. The deadline of 40
ticks holds only for loads that drain within it. A later operation into the
exiting block or the FROZEN group is discarded by the generation check,
counted in ``o_stale`` and asserted.

The cases below were run in both builds with the two-cycle read-modify-write
and one toggle bank cycle in ten taken by readout. The figures are cycles of
weight 4 from the first issue of the tail decode and were the same in both
builds.

.. table:: Measured drain of tail operations

   ========================================  ========  ===========  =============  ===========
   Case                                      Entries   Issue span   Last exiting   Last FROZEN
                                             ahead                  block toggle   update
   ========================================  ========  ===========  =============  ===========
   one flip behind two records of 11 keys    22        1            53             29
   G1 decode of 12 entries per issue cycle   0         11           273            242
   the same behind 16 such G4 issue cycles   192       229          641            610
   ========================================  ========  ===========  =============  ===========

The sizing load of the specification is the first decode of the newest group
at the acceptance BER (501 flips in 11 issue cycles in the unit test, with
readout taking one toggle bank cycle in ten). It issues without a stall,
and its landing times are given below for two models of the toggle memory.

.. table:: Sizing load, cycles from the last issue to the last update and the last toggle accept

   ====================================  ===========  ===========
   Toggle memory model                   Last update  Last toggle
   ====================================  ===========  ===========
   one request a cycle                   26           27
   two-cycle read-modify-write           26           36
   ====================================  ===========  ===========

8 Verification
==============

``dv/unit/flip/test_flip.py`` drives pool results into the unit with a Python
model of the merged operations and scores every toggle bit, update value and
clear, accumulated by XOR per row and codeword, so that a lost or doubled
operation shows. Busy is checked cycle by cycle against the issues in flight,
and pending is checked never to clear while an update into the slot is
outstanding. Both shipped builds (four channels and one) are run, and the
stall test, which needs a second channel, runs in the four-channel build
only. The tests with the two-cycle read-modify-write hold a bank's ready low
in the cycle after each accept, as the toggle memory does.

The service order of toggle bank 0 is checked against a model of the rule in
section 5. The bank's ready is held low while the shares of the backlogged
channels fill, and after the release the model replays the bank's turn, one
step for every cycle without a request or with ready high, and its lending
pointer. Each load is compared while the queued content alone decides it,
that is 16 loads for three backlogged channels of weights 2, 1 and 1. The
three order tests need a third channel and run in the four-channel build
only. The service order of the syndrome banks is not checked.

The unit tests are listed below.

.. table:: Unit tests

   ============================  ====================================================
   Test                          Checks
   ============================  ====================================================
   ``test_random_ops``           random results on every channel, random toggle
                                 back-pressure, decoder failures and rejections
   ``test_row_burst``            48 lanes flipping one row in each of 11 issue
                                 cycles: one RMW and one update per issue cycle
   ``test_ready_stall``          toggle ready held low on one channel's banks: that
                                 channel stalls, the other issues all its work
   ``test_epoch_discard``        old-epoch operations discarded, new epoch exact
   ``test_generation_discard``   queued tail toggles discarded at the block event
   ``test_busy_pend_timing``     single codewords, update landing 3 cycles after
                                 the result
   ``test_sizing_drain``         the sizing load within the deadline
   ``test_sizing_drain_rmw``     the sizing load against the two-cycle
                                 read-modify-write
   ``test_tog_calendar_order``   1x200G+2x100G, three channels backlogged in toggle
                                 bank 0: every load serves the owner of the bank's
                                 turn, 16 turns in the map's order
   ``test_tog_lend_order``       4x100G with channel 0 idle: its turns are lent to
                                 channels 1, 2 and 3 in ring order, one each
   ``test_tog_lend_order_200g``  1x200G+2x100G with channel 1 idle: its turns are
                                 lent to channels 0 and 2 in turn
   ``test_drain_bound``          a tail decode behind a full toggle share lands
                                 within 40 ticks (fails, 53)
   ``test_drain_worst``          the worst case of the drain bound, a whole tail
                                 decode alone and behind a full result share,
                                 lands within 40 ticks (fails, 273 and 641)
   ============================  ====================================================
