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
updates. Before anything of a record is applied, the record is admitted: the
unit computes a conservative landing time for each of its operations from
the channel's own backlog and checks it against the block event at which the
target is used. A record that cannot land in time is rejected whole, like a
decoder failure, and its codewords are counted as late rejections.

The flips of an admitted record are merged, so that toggles into one row
become one masked read-modify-write and updates into one codeword become one
XOR value, and the merged operations travel in separate per-bank queues
towards the syndrome store (48 banks by codeword) and the toggle memory (48
banks by row). The flip path is partitioned per channel and nothing in it is
lent. Every channel has its own share of the result space, the column
vectors and every queue, its own update port at every syndrome bank and its
own toggle request port at every toggle bank. The merge engine is the one
shared stage, and it serves a channel only in the channel's own pool
calendar turns. The timing of a channel's operations is therefore a function
of its own issues alone.

The unit also keeps the pending state that the scheduler's issue rule reads.
``o_busy`` counts the issue cycles of a group slot whose own clears have not
been applied, and ``o_pend`` shows crossing updates into a slot that are known
and not yet applied. The unit is built from the modules below.

.. table:: Modules

   ==========================  =========================================================
   Module                      Work
   ==========================  =========================================================
   ``asb_flip``                result intake and key bitmaps, clears, busy and pending
                               counts, shares, idle flags, statistics
   ``asb_flip_adm``            landing-time admission, its two stages joined
   ``asb_flip_adm_a``          admission stage A: key counts, merge turns, deadlines
                               and slacks of every bank
   ``asb_flip_adm_d``          admission stage D: decision, the channels' backlog,
                               pending flags of the two stages
   ``asb_flip_merge``          result space, merge engine, column vectors
   ``asb_flip_sel`` (48)       key selection of one bank from its pending keys
   ``asb_flip_form`` (48)      toggle and update entries of one bank
   ``asb_flip_syn_bank`` (48)  update queues and per-channel update ports of one bank
   ``asb_flip_tog_bank`` (48)  toggle queues and per-channel requests of one bank
   ``asb_flip_pkg``            entry types, partitions, admission constants,
                               generation check, ``P(i)`` table
   ==========================  =========================================================

The bank modules and the entry formation are kept as modules in synthesis.
Their 48 instances have the same parameters and no constant inputs, so one
build of each serves every bank. The parameter ``BUILT_BANKS`` sets how
many syndrome and toggle banks are built. A bank left out
of a layout build shows no room, so the merge never selects one of its keys
and its entry logic drops out. Such a build serves layout and equivalence
only.

The parameters of ``asb_flip`` are given below.

.. table:: Parameters

   ===============  ==========  ==================================================
   Parameter        Default     Use
   ===============  ==========  ==================================================
   ``NUM_CH``       ``MAX_CH``  channels built (4, or 1 for the single build)
   ``BUILT_BANKS``  ``BANKS``   syndrome and toggle banks built (48, fewer only
                                for layout)
   ===============  ==========  ==================================================

2 Ports
=======

The ports of ``asb_flip`` are listed below. Channel-indexed ports carry
only the work of their channel, and every port is in the clock domain of
``i_clk`` with the synchronous active-low reset ``i_rst_n``.

.. table:: Ports

   ======================  ===  ==========================  ==================================================
   Port                    Dir  Width                       Use
   ======================  ===  ==========================  ==================================================
   ``i_map``               in   ``map_e``                   channel map, written only while every channel
                                                            is idle
   ``i_epoch``             in   ``NUM_CH`` x ``epoch_t``    epoch of each channel
   ``i_arr_blk``           in   ``NUM_CH`` x 3              arriving block slot of each channel
   ``i_sf_cnt``            in   ``NUM_CH`` x 2              superframe count of each channel
   ``i_evt_ticks``         in   ``NUM_CH`` x 8              ticks of each channel to its next block event,
                                                            as shown by the syndrome store
   ``i_iss_valid``         in   1                           issue at the scheduler output
   ``i_iss``               in   ``iss_t``                   the issue (channel, slot and epoch are used)
   ``i_res_valid``         in   1                           pool result of one issue cycle
   ``i_res_iss``           in   ``iss_t``                   the issue of the result
   ``i_res_lane_valid``    in   48                          lanes that carry a codeword
   ``i_res_lane_hi``       in   48 x 4                      row index of the codeword of each lane
   ``i_res_accept``        in   48                          lanes whose decode is accepted
   ``i_res_fail``          in   48                          lanes whose decode failed
   ``i_res_reject``        in   48                          lanes rejected by the tail check
   ``i_res_nerr``          in   48 x 2                      error count of each lane
   ``i_res_pos``           in   48 x 3 x 10                 error positions of each lane
   ``o_clr_valid``         out  48                          own clear of each lane
   ``o_clr_ch``            out  ``ch_t``                    channel of the clears
   ``o_clr_slot``          out  3                           group slot of the clears
   ``o_clr_hi``            out  48 x 4                      row index of each cleared codeword
   ``o_upd_valid``         out  ``NUM_CH`` x 48             one crossing update per channel, syndrome bank
                                                            and cycle
   ``o_upd_slot``          out  ``NUM_CH`` x 48 x 3         group slot of the update
   ``o_upd_hi``            out  ``NUM_CH`` x 48 x 4         row index of the updated codeword
   ``o_upd_val``           out  ``NUM_CH`` x 48 x 30        XOR value of the update
   ``o_tog_valid``         out  ``NUM_CH`` x 48             one masked read-modify-write request per
                                                            channel and toggle bank
   ``i_tog_ready``         in   ``NUM_CH`` x 48             acceptance of each request by its own engine
   ``o_tog_slot``          out  ``NUM_CH`` x 48 x 3         block slot of the request
   ``o_tog_hi``            out  ``NUM_CH`` x 48 x 4         row index of the request
   ``o_tog_mask``          out  ``NUM_CH`` x 48 x 510       bits to toggle in the row
   ``o_busy``              out  ``NUM_CH`` x 7              group slots with own clears not yet applied
   ``o_pend``              out  ``NUM_CH`` x 7              slots with crossing updates not yet applied
   ``o_share_ok``          out  ``NUM_CH``                  room in the result share (section 6)
   ``o_idle``              out  ``NUM_CH``                  nothing of the channel's epoch in the pool,
                                                            the admission stages, the result space, the
                                                            column vectors or the queues
   ``o_stall``             out  ``NUM_CH``                  a full result share in this cycle
   ``o_stale``             out  ``NUM_CH`` x 6              stale discards reported in this cycle
   ``o_tail_reject``       out  ``NUM_CH`` x 6              lanes rejected by the tail check in this cycle
   ``o_late_reject``       out  ``NUM_CH`` x 6              codewords of a record rejected by the landing
                                                            check in this cycle
   ``o_dec_fail``          out  ``NUM_CH`` x 6              failed lanes in this cycle
   ======================  ===  ==========================  ==================================================

3 Pipeline
==========

The result of an issue arrives ``LANE_STAGES + 1`` cycles after the issue
(six cycles with the pool as built). The stages below follow it, counted from
the result cycle ``R``.

.. table:: Flip path stages

   =======  ===============================================================
   Cycle    Work
   =======  ===============================================================
   R        stale check, accepted lanes, error positions split into bank
            and row index, key bitmaps of every bank; share class of the
            channel, distance of the target slot and event deadlines
   R+1      admission stage A: key counts, merge turns and service cycles
            of every bank, slacks against the deadlines
   R+2      admission stage D: the bounds of every bank picked, the
            decision against the backlog, which is updated at the end of
            the cycle
   R+3      ``o_clr_*`` of an admitted record valid, applied at the end of
            the cycle; busy drops at the same edge; record written to the
            result space; merge selection on the record in an own turn
   R+4      entry formation, XOR values and toggle payloads; queue writes
   R+5      update register valid, applied at the end of the cycle;
            pending drops at the same edge
   R+6      first toggle request valid
   =======  ===============================================================

The figures that count toward the loop latency L are given below from the
issue cycle ``t``. The update figure is the one measured by
``test_busy_pend_timing``, five cycles after the result.

.. table:: Latency from the issue

   =======================================  ==========  ======================
   Event                                    Valid       Seen by the issue rule
   =======================================  ==========  ======================
   pool result                              ``t + 6``
   own clears, busy drops                   ``t + 9``   ``t + 10``
   unqueued crossing update, pending drops  ``t + 11``  ``t + 12``
   first toggle request                     ``t + 12``
   =======================================  ==========  ======================

The loop latency L is therefore 12 cycles, within the specification's limit
of 13 (Specification, section Decode loop). Two of the cycles are the
admission stages. The decision cannot come earlier because it needs the
key counts of all 48 banks of the record, and those follow from the decoded
error positions.

4 Merge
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

Cycle ``t`` belongs to the channel of calendar slot ``t mod 4`` under the map,
and the engine works only on that channel's oldest record. In each turn every
bank takes its lowest and its highest pending key, each with all flips that
carry it, and writes up to two toggle entries and two update entries. A
bank with ``u`` update keys and its own row toggle ``r`` (0 or 1) therefore
needs at most ``ceil((u + r) / 2)`` turns, since only
its first turn can hold a second column key back for lack of a third toggle
write. A key whose queue share is full waits. Records of one channel are
merged in order, each keeping its progress between the channel's turns. The
engine reads the next turn's record one cycle ahead, so a record that arrives
in a cycle that is not an own turn is merged from the third cycle after its
arrival on.

The merge state of a record is kept as keys, not as flips. The key bitmaps
that the intake forms for the admission (22 bits a bank, one bit for each
column and row key) travel with the record through stages A and D and are
written beside it in a second record RAM. Each channel keeps the bitmaps
of its head record still to be merged. A turn in a bank is then a pick over
22 bits: the one-hot lowest and highest pending keys, whether two or three
keys are pending, and whether a column or a row key is pending, which gives
the halves of the two picks. The bank is drained when its pushes take its
last keys, so the end of a record follows the counts and the pushes of the
48 banks and never a compare of the flips. The flips are compared with the
picked key values only to form the lane masks, which go to the entry stage
and not back into the loop.

The end of a record is known only after the selection of all 48 banks, so it
is registered, and the channel's head pointer, record flags and merge state
are updated one cycle later. In that cycle the engine reads them through
selects between values formed ahead, so a channel of weight 4 starts its
next record in the cycle after the last turn of the one before and no turn
is lost. The selects of the work record (the record in progress, the
prefetched head or the arrival, and the owner's kept keys) drive every bit
of the record and its keys, so they are formed one cycle ahead from the end
of the turn and registered, as is the owner as a one-hot vector. Assertions
check them against their definitions from the state. A prefetched record is
the owner's head by construction, which an assertion checks, and an epoch
change takes no part in the choice, because a record of the old epoch is
not live and nothing of it is kept.

The update value of a key is the XOR of ``P(c)`` (row half) or ``P(510 + c)``
(column half) over the lanes of its mask. ``P`` is a constant table built at
elaboration from the field arithmetic of ``asb_pkg``.

The slowest register-to-register paths of ``asb_flip_merge`` are given
below. Each figure comes from ``make synth-module MODULE=asb_flip_merge``
(with ``MODULE_PARAMS=-GNUM_CH=1`` for one channel) under the conditions of
section 7.4, with the worst endpoint of each register read from the same
netlist. The merge also has paths through its ports (the queue room in, the
reservations out), which only the synthesis of the whole unit times.

.. table:: Merge loop timing after synthesis (slow corner, 2.5 ns)

   ==========  ==============================  =======
   Build       Slack                           Cells
   ==========  ==============================  =======
   4 channels  ``end_r`` +696.6 ps,            537,149
               ``pkey_r`` +764.7 ps, selects
               +627.5 ps, lane masks
               ``e3_lm_r`` +409.6 ps
   1 channel   ``end_r`` +519.5 ps,            510,715
               ``pkey_r`` +562.7 ps, selects
               +515.9 ps, lane masks
               ``e3_lm_r`` +247.6 ps
   ==========  ==============================  =======

Every register of the merge loop meets 2.5 ns with more than 500 ps to
spare, and so do the lane masks. The paths between registers that still
miss each run through one net that synthesis leaves without buffers. Those
are the addresses and the read enable of the 49 record macros (one gate
drives about 50 macro pins of 266 fF) and the entry-stage registers that
feed all 48 entry formations (``e3_slot_r`` and ``e3_hi_r``, fanout about
340). With four channels they give -8,062.0 ps (the write address into the
record flags beside the RAM), -700.0 ps (the read enable into ``pref_r``),
-680.0 ps (``e3_hi_r``) and -386.0 ps (``e3_slot_r``). With one channel they
give -924.1 ps (``e3_slot_r``), -538.9 ps (``pref_r``) and -256.4 ps (the
read address). Synthesis estimates the module with buffers at -36 ps with
four channels and -6 ps with one, on paths from its ports to the
reservations, which are internal paths of the unit. The four-channel
figures predate the live check on the epoch of the last cycle and were not
repeated with it.

5 Entries
=========

Queue entries are kept small. A toggle entry names its row and carries its
bits in one of the two forms below. The 510-bit mask is decoded only at the
port, from the channel's request register.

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

When an entry leaves the queue, its request register takes the form flag and
48 fields of 4 bits (193 bits in place of the mask). A lane entry writes the
row index from its column vector into the field of every lane of its mask.
A sparse entry writes its pairs into the low 30 bits. Every other field is
all ones, an index past the last row index, so it sets no mask bit. The
register holds the request until it is taken, so a column vector can be
freed as soon as its last entry leaves the queue.

A channel's entries and column vectors always lie in its own share, so each
channel reads its head entry and its column vector only from the indices
that its share can hold under some map. The ranges are given below. The
head reads of the update queues are limited in the same way.

.. table:: Indices read by each channel (four-channel build)

   =======  =========================================
   Channel  Queue entries and column vectors
   =======  =========================================
   0        0 to 15
   1        4 to 15
   2        8 to 15
   3        12 to 15
   =======  =========================================

6 Shares and service
====================

The result space, the column vectors and each queue are divided among the
channels by weight, four units of depth per unit of weight. A reservation is
taken in the result space at issue and held until the record is merged, or
released as soon as the result has nothing to merge or the record is
rejected. The release of a merged record takes effect two cycles after its
last merge turn, because the end of a merge is registered in the engine
(section 4) and the release is registered again. ``o_share_ok`` is set while
the channel's reservations plus two stay within its share, which covers the
issue already on the bus and the one being decided. A full share shows as
``o_stall`` in every such cycle. The shares are given below.

.. table:: Shares per channel

   ====================  =========  ========  ========  ========
   Resource              Total      Weight 4  Weight 2  Weight 1
   ====================  =========  ========  ========  ========
   result records        16         16        8         4
   column vectors        16         16        8         4
   toggle queue entries  16 a bank  16        8         4
   update queue entries  16 a bank  16        8         4
   ====================  =========  ========  ========  ========

Queue space is reserved by the merge engine in the cycle that selects a key
and written one cycle later, so a bank never receives an entry without room.
Every channel takes its own head entry at every syndrome bank in every cycle
and presents it on its own update port. An entry that arrives in an empty
share goes straight to the output register. At every toggle bank each
channel has its own request register, loaded whenever it is empty or its
request is taken, so the channel's requests follow only the accept pattern
of its own engine. Nothing is dropped except stale operations, and no port
ever carries another channel's work.

The channel map is registered at the input of the unit, because it steers
the partitions of every bank and the addresses of the record RAM. A map
change therefore reaches the flip path one cycle after the scheduler. The
map is written only while ``o_idle`` is high for every channel. The intake
takes the share class of a result's channel (weight 4, 2, 1 or none) from
the registered map and passes it down the admission stages with the record,
so the stages read no map of their own.

7 Admission
===========

7.1 Deadlines
-------------

Every toggle must land before its block is read out, and every crossing
update before the uncorrectable flag of its group is taken. The deadline of
an operation follows from the distance ``d`` of its target slot from the
arriving block, counted at the decision (the issue's distance plus the block
events since the issue). The rules below restate the deadlines of the
Specification, section Deadline and abandonment, by class and are exact for
every operation.

.. table:: Deadline of an operation

   ==========================  ==============================  ===================
   Operation                   Due at                          Example
   ==========================  ==============================  ===================
   toggle into block ``d``     event ``E(7 - d)``              G1 column half: E1
   update into group ``d``     event ``E(max(1, 6 - d))``      G1 to FROZEN: E1
   ==========================  ==============================  ===================

Events from E3 on are checked as E3. A record with an operation whose event
has already passed (a target recycled since the issue) is rejected.

The check converts ticks to cycles conservatively. The deadlines of the
events and the distance of the target slot are formed in the result cycle
from ``i_evt_ticks`` and the block counters, two cycles before the decision,
and registered with the record, so that the slack arithmetic of stage A
starts at registers. With ``T`` ticks shown in that cycle, a channel of
weight ``w`` gets its ticks at least ``4 / w`` cycles apart, and the store shows a tick
five cycles after it arrives, so the event tick of ``E(k)`` arrives no
earlier than ``(T - 1 + 218 (k - 1)) × 4 / w - 4`` cycles after that cycle.
An update must be applied two cycles before the event tick, and a toggle
must be accepted before the readout of row 0 starts. The latest landing
cycle counted from the decision is therefore taken as
``(T - 1 + 218 (k - 1)) × 4 / w - 9``, which leaves one cycle for updates and
three for toggles. The distance of the target slot is taken from the same
snapshot, so a block event in the cycle after it is covered by the tick
count, which is then at most 1.

7.2 Service figures
-------------------

The admission relies on the service figures below. The toggle figures
follow from the memory's guarantee that a request presented continuously
is accepted within 2 cycles of the previous accept, plus the cycles that the
channel's own readout and clear accesses take in between, and that those
take at most 2 cycles of a bank in any window of 10 (asb_blk_mem unit
document, section Service guarantee). Then ``n`` accepts that start a window ``L`` take no more than
``2n + 2 ceil(L / 10)`` cycles, so ``0.8 L`` stays below ``2n + 2`` and
``L`` below ``ceil(5n / 2) + 3``. Accepts of one engine are never closer than
two cycles.

.. table:: Service figures of one channel

   ===========================  ================================================
   Stage                        Guarantee
   ===========================  ================================================
   merge engine                 one turn every ``4 / w`` cycles; bank of ``u``
                                update keys and own row toggle ``r`` written
                                within ``ceil((u + r) / 2)`` turns
   syndrome bank                one update a cycle, in order
   toggle bank                  ``n`` requests accepted within ``ceil(5n / 2)``
                                cycles of the start of a backlog, plus the five
                                cycles from a merge turn to the request, in
                                order
   ===========================  ================================================

7.3 Landing bound
-----------------

For every channel and bank the unit keeps the toggle horizon ``Ht`` and the
update horizon ``Hu`` (the cycle by which every admitted entry of the bank has
been accepted or presented), the number of admitted entries that have not
left the queue, the last merge turn ``M`` of the admitted records, and bounds
``G`` and ``U`` on the horizons of all banks. All are counted in cycles from
the present and count down by one every cycle. A record of ``nt`` toggle and
``nu`` update entries in bank ``b`` (``turns`` merge turns there, and the
channel's turn period ``P = 4 / w``) is timed as follows.

* Its first merge turn is no later than ``F + P - 1`` with ``F = max(M + 1, 3)``,
  because records of a channel merge in order and a record is available to
  the engine from the third cycle after the decision.
* Its entries in bank ``b`` are written by ``F + turns P``. The toggles land
  by ``max(Ht, F + turns P + 5) + ceil(5 nt / 2)`` and the updates by
  ``max(Hu, F + turns P) + nu``, because the bank serves the channel's queue in
  order at the rates of section 7.2.
* Where the entries admitted into a bank and the record's own would exceed
  the channel's toggle share ``St``, the merge may wait until all but the last
  ``St - nt`` admitted entries of that bank have left. Accepts of one engine
  are at least two cycles apart, so that moment is no later than
  ``G - 2 (St - ntmax)``, where ``G`` bounds every bank's toggle horizon and
  ``ntmax`` is the record's largest toggle count in one bank. For the update
  share ``Su`` the moment is ``U - (Su - numax)``, because updates leave one a
  cycle. Where every column vector of the channel may be taken, the wait runs
  to ``G`` plus the channel's vector share, by which every earlier vector is
  free. ``F`` is then the latest of these and ``M``. A bank that holds more
  entries than its share adds the time for its first entries to leave,
  ``P + 5 + ceil(5 (nt - St) / 2)`` for toggles and ``P + 1 + (nu - Su)`` for
  updates.
* ``G`` and ``U`` are rebuilt every cycle from the largest bank horizon of the
  channel and not summed over records, because a sum of each record's
  largest bank would charge a group decode as if all of its entries sat in
  one bank. The largest horizon is registered, so it is one cycle old when
  it is used. Where the channel admitted a record in that cycle, the
  record's own bound on the banks it changed stands in for them, which is
  the larger of the old maximum plus its largest toggle cost less one and
  its first turn plus its largest bank term. A record admitted in the cycle
  after another is therefore charged for at most one record more than the
  banks hold.

The record is admitted when every bound is within its deadline. The horizons
then take the new bounds. A record is never charged for results still in
the pool, and nothing of another channel and no other bank of the channel
can hold its entries, except through the two waits above. The check runs
once per record in arrival order, so its state is never stale. Section 7.4
gives its timing.

A horizon counts down from the bound of the record that set it, so after a
backlog drains through an engine faster than its guaranteed rate it would
keep the old charge. Where a bank holds no admitted entry, or every admitted
record of the channel has been merged (the merge reports an empty result
space per channel), the toggle horizon of the bank is therefore capped at
5 + ceil(5 (n + 1) / 2) for the n entries in its queue, and its update
horizon at n + 1. The merge horizon is then zero. A record held by a full
share or by the column vectors is still timed from the largest toggle
horizon of all banks.

A tail record with one bank of 12 toggle entries at weight 4 needs about 45
cycles before the event on an empty flip path. The whole G1 decode of the
drain case (11 such records) needs more than 300 toggle cycles in one bank,
more than a block time, so most of it is rejected. At the acceptance BER the
first decode of the newest group makes one or two entries per bank and
record, and nothing is rejected (section 9).

7.4 Decision timing
-------------------

The decision and the update of the horizons form a loop of one cycle,
because records of one channel can arrive in consecutive cycles. Stage A
therefore forms everything that does not depend on the backlog: the counts,
turns and service cycles of every bank, and for each bound the toggle and
the update slack together with the pick of the smaller one and whether it is
below 3. Stage D picks the bounds of every bank from these registers, which
settle long before the state they are compared with. A waiting record
starts after the latest of three times (``G`` less twice the toggle share
plus ``2 ntmax``, ``U`` less the update share plus ``numax``, and ``G`` plus the
vector share). Stage D forms these times for its candidates in any case, so
the check of a waiting record is the AND of one compare per time against
the waiting slack of every bank. Stage D holds these compares of the state,
the AND over the banks, taken once for a record that starts at ``M`` and once
for one that waits, and a select by the waits.

Stage A runs from the registered key bitmaps to the registered bank checks
in one cycle. The share class of the record's channel, the distance of its
target slot and the deadlines of the events come from registers of the
result cycle, so neither the map nor the block counters take part in it.
The deadlines are formed once for the record in the two classes that a bank
can take (column and row). A bank picks its class by whether it holds a
column key and subtracts its service cycles from the picked deadline. The
service cycles fit in nine bits, so only the low nine bits of a deadline are
subtracted, and the borrow picks between its high bits and the same less
one, which are formed once for the record. The picks between the toggle and
the update slack are compares of the service cycles against the gap of the
class deadlines and run beside the subtractions. The checks keep the values
of their definitions above.

The new horizons are the maximum of the bank's own term and the record's
term. The cycle that passes is taken off the record's counts in stage A and
off ``F`` before the add, so that nothing follows the maximum. The inputs of
``F`` are selected by a one-hot copy of the channel, the shares come from the
record's share class, and the waits are formed for every channel and then
picked, which keeps the wide bank multiplexers off that path. The entry
counts of the banks are formed with and without the record, and the
decision picks one.

``G`` and ``U`` are bounded over two cycles (section 7.3). The largest bank
horizon comes from a tournament of three rounds of four, each round with its
six compares side by side, and ends in a register. In the next cycle a bound
on the largest horizon is formed from that register and from the bound
terms of a record admitted in the cycle between, which are registered too.
It is a compare, an add beside it and a select. The new ``G`` compares this
bound against ``F`` plus a constant of stage A, beside the add of the
record's toggle cost, and selects. The bound is formed for every channel
and picked by the one-hot channel. No stage is added, so the loop latency
of section 3 stands. An assertion checks that ``G`` and ``U`` are never
below a bank horizon while the channel has admitted entries queued.

The slowest register-to-register paths of ``asb_flip_adm`` are given below.
Each figure comes from the module synthesized alone with
``make synth-module MODULE=asb_flip_adm`` (with ``MODULE_PARAMS=-GNUM_CH=1``
for one channel), which uses the libraries, cells and constraints of
``make synth-units`` and times the netlist at the slow corner with the paths
restricted to start and end at registers, because every input of the module
is registered in ``asb_flip``.

.. table:: Admission timing after synthesis (slow corner, 2.5 ns)

   ==========  ===============================  =======
   Build       Slack                            Cells
   ==========  ===============================  =======
   4 channels  +100.3 ps, ``blt`` from the      164,847
               channel select (``G`` +132.2
               ps)
   1 channel   +151.1 ps, ``hu`` from the       87,750
               channel select (``G`` +162.0
               ps)
   ==========  ===============================  =======

Every path between registers of the module meets 2.5 ns in both builds, and
the largest horizon reaches its register with more than 200 ps to spare.
The figures were taken on the module as one, before its logic was placed
in ``asb_flip_adm_a`` and ``asb_flip_adm_d`` in the form described above,
and were not repeated on the two stages.

8 Epochs and stale operations
=============================

An epoch change flushes the channel's partition in the same cycle: the
records in the admission stages, the result space and the merge engine, the
column vectors, the queue pointers and the held requests and updates, and
the admission backlog. Entries of the channel formed in that cycle are
written and dropped at the same edge with the queue pointers, so the flush
stays off the entry formation and the pending counts. Old-epoch results
still in the pool are discarded at intake and counted in ``o_stale``. The flush is counted as the
Specification's section on epochs and generations states. The live results
in stages A and D count one each, and so does every held toggle request and
update. The admission keeps a running count of the admitted entries that
have not left their queues, which equals the sum of ``blt`` and ``blu`` over
the banks (an assertion checks this), and reports it at the change. All
three reach ``o_stale`` together, two cycles after the change. The
channel's busy and pending counts and its reservations restart at zero, so
``o_idle`` rises one or two cycles after the change when no result of the new
epoch is in flight.

Every record in the admission stages and the result space, and every entry
write of the merge, carries the epoch of the last cycle, because results of
another epoch are dropped at intake and an epoch change clears or stops the
rest. Their pending and busy flags are therefore formed from registers and
cleared by the channel's epoch change alone, which assertions check against
a compare of each epoch. For the same reason the merge takes an arriving
record as work before the epoch check of its channel. In the cycle of that
channel's change the record is merged like an old one in progress, and the
flush drops what it does.

An operation is stale when its epoch differs from the channel's epoch or when
its target slot has been recycled. The target held distance ``d`` from the
arriving block at issue, and the channel has advanced by ``a`` blocks since
(from the superframe count and the arriving block index, modulo 28). The slot
is recycled once ``d + a`` reaches 7. The check forms the first recycled
position from the issue alone and compares the present position with it, so
the block counters at the ports enter last. Stale results are dropped at intake and
stale entries when they leave a queue. An update or toggle request that
becomes stale while it waits in its output register is withdrawn, and a
toggle request is withdrawn without a handshake in that case. Each discard
counts one in ``o_stale``, which reports up to 63 per cycle and carries the
rest over. No stale discard of a recycled slot occurs in normal operation,
so each fires an assertion, which a test that provokes one
turns off with ``+asb_flip_stale_ok``.

The assertions at the end of the modules check the guarantee in every
simulation. At each block event of a channel no entry, held request or
waiting record of the channel targets the exiting block slot, and no update
targets the FROZEN or G1 slot whose flag is taken. No toggle request is ever
presented for the slot whose readout has started.

9 Verification
==============

The flip unit testbench drives pool results into the unit with a Python
model of the merged operations and scores every toggle bit, update value and
clear, accumulated by XOR per row and codeword, so that a lost or doubled
operation shows. Records that the unit rejects are read from
``o_late_reject`` three cycles after their result, must count exactly their
active codewords and must leave nothing behind. The testbench keeps the time
of each channel (ticks in its own calendar slots, block events) and checks
that every toggle and update that lands does so before its deadline, taken
from the events themselves (section 7.1) and not from the unit's bound. It
models a toggle engine per channel and bank: ready low in the cycle after
each accept and, in the tests named with the readout model, in two cycles of
every eight for the channel's own readout and clears. Busy is checked cycle by
cycle against the issues in flight, and pending is checked never to clear
while an update into the slot is outstanding. Both shipped builds (four
channels and one) are run. The tests that need a second channel run in the
four-channel build only. The random load of ``test_random_ops`` and
``test_random_no_late`` is drawn from seed 11, and ``ASB_FLIP_SEED`` sets
another.

The scoreboard is keyed by the port's channel, so an operation on another
channel's port fails it. ``test_port_channels`` checks that each channel's
engine is served at its own rate whatever the others do, and the isolation
tests compare a channel's landing times cycle by cycle with and without a
backlogged neighbour.

The unit tests are listed below.

.. table:: Unit tests

   ===============================  ====================================================
   Test                             Checks
   ===============================  ====================================================
   ``test_random_ops``              random results on every channel, random toggle
                                    back-pressure, decoder failures and rejections
   ``test_random_no_late``          the same load draws no late rejection
   ``test_cv_wait``                 back-to-back records of the slowest channel, each
                                    with a six-lane column key in bank 5, whose engine
                                    accepts one request in eight cycles: records
                                    wait for a column vector and none is rejected,
                                    and the next group is never flagged pending
   ``test_row_burst``               48 lanes flipping one row in each of 11 issue
                                    cycles: one RMW and one update per issue cycle
   ``test_ready_stall``             channel 0's engines never ready on half the banks:
                                    that channel stalls, channel 1 issues all its work
   ``test_epoch_discard``           flush at an epoch change, every discarded result
                                    and operation counted against the model, new
                                    epoch exact, idle within two cycles
   ``test_generation_discard``      queued tail toggles discarded at a forced block
                                    event
   ``test_busy_pend_timing``        single codewords, update landing 5 cycles after
                                    the result
   ``test_sizing_drain``            the sizing load, readout one bank cycle in ten
   ``test_sizing_drain_rmw``        the same with the two-cycle read-modify-write
   ``test_sizing_drain_bound``      the same against the slowest guaranteed engine
   ``test_drain_bound``             a tail record behind 22 toggle entries of its
                                    bank, 45 ticks before the event: rejected whole
   ``test_drain_worst``             a whole G1 decode of 12 entries per record in one
                                    bank, alone and behind 16 G4 records: the records
                                    that cannot land are rejected, the rest land in time
   ``test_port_channels``           1x200G+2x100G, three channels backlogged in bank
                                    0: own ports only, each engine at its own rate
   ``test_isolation_200g``          2x200G, channel 0's backlog at its maximum:
                                    channel 1's updates, toggles and clears at the
                                    same cycles as with channel 0 idle
   ``test_isolation_4x100g``        the same in 4x100G, channel 2 backlogged,
                                    channel 1 compared
   ``test_upd_order``               1x400G, three records into syndrome bank 0: the
                                    port applies them in merge order, one a cycle
   ``test_upd_order_200g``          the same for both channels of 2x200G at once
   ``test_evt_assertion``           a block event forced with G1 updates queued: the
                                    block-event assertion must stop the run
   ``test_bound_crowded``           records of eleven column and three row keys in
                                    bank 13 admitted in consecutive cycles, the
                                    second of each pair waiting for the shares: the
                                    bounds over all banks never below a bank horizon
   ``test_bound_crowded_random``    random crowded bursts on every channel of 4x100G,
                                    the same check
   ``test_drain_settled``           a tail decode 20 cycles of deadline before its
                                    event, after two records of twelve toggle entries
                                    in bank 0 have drained: admitted, lands in time
   ``test_program_4x100g``          every channel decodes a newest group at the
                                    acceptance BER, three smaller groups and a tail
                                    decode, the four events within 18 ticks: every
                                    admitted operation lands in time
   ``test_program_4x100g_no_late``  the same load with no late rejection (expected
                                    failure, one record rejected)
   ===============================  ====================================================

The measured figures are given in the table below. They were read from the
logs of the flip unit tests (``make test`` with ``TEST_ARGS="-k flip"``) in
both builds, where the two agree. The sizing load is the unit test's form
of the first decode of the newest group at the acceptance BER (501 flips in
11 issue cycles, 1x400G), issued with a whole block time to the next event.
The random-load row comes from ``test_random_no_late``, run once for each
seed with ``ASB_FLIP_SEED`` set.

.. table:: Measured figures

   ==========================================  =============================================
   Case                                        Result
   ==========================================  =============================================
   sizing load, one request a cycle, readout   no late rejection; last update 28 cycles and
   one bank cycle in ten                       last toggle accept 29 cycles after the last
                                               issue
   sizing load, two-cycle read-modify-write,   no late rejection; 28 and 39 cycles
   readout one bank cycle in ten
   sizing load, two-cycle read-modify-write,   no late rejection; 28 and 52 cycles
   readout four cycles in sixteen
   tail record behind 22 entries of its bank,  rejected whole, 1 codeword counted; the two
   53 ticks before the event                   records ahead land in time
   whole G1 decode, 12 entries per record in   5 records admitted and landed in time, 6
   bank 0, a block time before the event       rejected
   the same behind 16 G4 records               all 11 rejected; no operation late
   single codewords                            update 5 cycles after the result
   update order, 1x400G and 2x200G             18 updates of bank 0 per channel in merge
                                               order, one a cycle
   epoch change with 11 records of channel 0   3 old results counted at intake and 684
   queued or in the pool                       operations counted by the flush, as the model
                                               has them
   random load of ``test_random_no_late``,     no late rejection in any channel on seeds 1
   4x100G, no event near                       to 31, and none in the one-channel build on
                                               seeds 1 to 20
   ==========================================  =============================================

10 Synthesis
============

The unit is synthesized at full size (four channels, 48 banks) by
``make synth-units SYNTH_UNITS=asb_flip``. The toggle bank, the update bank
and the entry formation are each built once with the ports of their text and
instantiated 48 times, and the rest is built flat. A flat build of all 48
banks did not finish synthesis. The figures below were taken with two
threads on a shared machine.

.. table:: Full-size synthesis (``make synth``)

   ==========================  ==============================
   Figure                      Value
   ==========================  ==============================
   run time                    239 s on three threads
   cells                       2,149,470
   area                        286,600 um2, of which 11,237
                               um2 in 49 macros
   flops                       194,540
   setup slack, synthesis      +16 ps, from ``i_res_pos``
   estimate                    to ``a_keys_r``
   setup slack, read back      -423.2 ps
   ==========================  ==============================

Of the 49 macros, 17 hold the key bitmaps beside the records. The read-back
slack runs through gates of the smallest size that drive many loads, which
layout sizes up. The paths from the unit to the scheduler and to the block
memory are timed with those units by ``make synth``. To keep them short,
the pending flags of a record in stage A are formed as it enters the stage
and registered, and a toggle bank forms the stale bounds of a request when
it loads it (``stale_bound`` of the package), so that only the present
position is compared on the way to ``o_tog_valid``.

The module figures below were taken before the deadlines and the share
class moved to the result cycle and before the registered flags and bounds
above, and have not been taken again. Each module was synthesized alone at
the parameters of the default build, with the libraries, cells and constraints of ``make synth-units``
(``make synth-module MODULE=...`` with ``MODULE_BOXES``, two threads on a
shared machine). ``asb_flip_merge`` was built with its 48 selections and 48
entry formations as black boxes, and the ``asb_flip`` row holds the module's
own logic with every submodule a black box. Run times vary with the load of
the machine. The figures are given below.

.. table:: Modules synthesized alone (slow corner, 2.5 ns)

   ======================  =====  =======  ========  ===
   Module                  Count  Cells    um2       s
   ======================  =====  =======  ========  ===
   ``asb_flip_tog_bank``   48     20,322   2,692.1   11
   ``asb_flip_syn_bank``   48     4,959    712.0     2
   ``asb_flip_form``       48     6,698    870.7     4
   ``asb_flip_sel``        48     5,488    690.8     8
   ``asb_flip_merge``      1      77,559   18,148.3  92
   ``asb_flip_adm``        1      164,228  20,483.8  293
   ``asb_flip`` own logic  1      124,665  16,644.6  306
   ======================  =====  =======  ========  ===

These module figures predate the merge on pending keys and were not
repeated with it. Summed over the instances, the unit comes to about
2,165,000 cells and 294,000 um2. Each bank module alone takes seconds. The
toggle bank is the largest part, with 2,060 flops. Its requests are held in
the compact form of section 5.

The layout build (one channel, four banks, ``make pnr-asb_flip``) gave the
figures below for the merge on pending keys. Every net was routed with no
router violation, setup and hold are met at both corners, and the sign-off
passed.

.. table:: Layout at one channel and four banks

   ====================  =========================================
   Figure                Value
   ====================  =========================================
   cells                 209,460, 24,755 um2, and 32 macros of
                         7,491 um2
   hold buffers          398
   WC setup / hold       +216.1 ps / +49.1 ps
   BC setup / hold       +602.1 ps / +17.7 ps
   run time              1,273 s on two threads
   equivalence           routed netlist equivalent to the RTL
                         (``make equiv-asb_flip``, 274 s)
   ====================  =========================================
