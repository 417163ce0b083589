.. ============================================================================
.. sched.rst : iteration scheduler unit
.. ============================================================================

##################
asb_sched
##################

1 Design
========

``asb_sched`` runs one decode program per channel and gives each pool cycle
to one channel. A program restarts at every block event of its channel and at
every epoch change. It makes three passes over the window groups in the order
G1, G3, G5, G2, G4 and issues, one issue cycle at a time, every codeword whose
nonzero flag was set when its group decode started. The issue decision of a
cycle is registered once, so ``o_iss_*`` are register outputs and the syndrome
store reads the issued codewords in the cycle that they are visible.

``asb_sched_prog`` holds one channel's program and ``asb_sched`` holds the
pool calendar, the lending and the issue register.

2 Ports
=======

The ports are those of the instance in ``asb_top``. ``NUM_CH`` is 4, or 1 in
the single-channel build, and ``SCHED_EN`` is cleared in the build without
the multi-channel scheduler. Every output is a register. The ports are
listed below.

.. table:: Ports

   ======================  =====  =============================  ==================================================
   Port                    Dir    Width                          Meaning
   ======================  =====  =============================  ==================================================
   ``i_clk``               in     1                              core clock
   ``i_rst_n``             in     1                              synchronous reset, active low
   ``i_map``               in     ``map_e``                      channel map
   ``i_evt``               in     ``NUM_CH``                     block event of the channel
   ``i_arr_blk``           in     ``NUM_CH`` x 3                 arriving block index ``a``
   ``i_sf_cnt``            in     ``NUM_CH`` x 2                 superframe count, carried into the issue
   ``i_epoch``             in     ``NUM_CH`` x ``epoch_t``       epoch of the channel
   ``i_nblk``              in     ``NUM_CH`` x 3                 complete blocks since the restart
   ``i_nz``                in     ``NUM_CH`` x 7 x 510           nonzero flag of every codeword of every slot
   ``i_busy``              in     ``NUM_CH`` x 7                 slot has an issue cycle in the flip path
   ``i_pend``              in     ``NUM_CH`` x 7                 slot has a crossing update pending
   ``i_share_ok``          in     ``NUM_CH``                     channel may take an issue cycle
   ``o_iss_valid``         out    1                              issue cycle
   ``o_iss``               out    ``iss_t``                      channel, slot, role, epoch, superframe count and
                                                                 arriving block of the issue
   ``o_iss_lane_valid``    out    48                             lane carries a codeword
   ``o_iss_lane_hi``       out    48 x 4                         codeword ``c = lane + 48 hi``
   ``o_snap_zero``         out    ``NUM_CH`` x 510               inverse flags of the snapshot slot at the last G1
                                                                 or G2 start
   ``o_used``              out    ``NUM_CH``                     the channel issued in the cycle
   ``o_lent``              out    ``NUM_CH``                     the owner could not issue and another channel did
   ``o_borrowed``          out    ``NUM_CH``                     the channel issued in a cycle that it does not own
   ``o_abandon``           out    ``NUM_CH``                     program unfinished at a block event, one cycle
   ``o_hist_valid``        out    ``NUM_CH``                     block event, one cycle
   ``o_hist_slots``        out    ``NUM_CH`` x 10                issue cycles of the past block time, saturating
                                                                 at 1,023
   ======================  =====  =============================  ==================================================

3 Program
=========

The program is a list of 15 visits. A visit names a role, and the role names
a group slot from the arriving block index ``a`` (G5 is slot ``a - 1`` and G1
slot ``a - 5``). Role G\ *k* refers to group ``G(n - 5 + k)``, where ``n`` is
the newest complete block since the restart, so it is decodable only once
``nblk`` reaches ``7 - k``.

A group decode may start only when its issue rule holds: no issue cycle of
the group or of either adjacent group is in flight (``i_busy`` of the three
slots clear), no crossing update into the group is pending, and none into the
slot whose flags it snapshots (the FROZEN slot for G1, the G1 slot for G2).
The issue now on the bus is counted as busy too, because the flip path sees
it only one cycle later. A start also needs ``i_share_ok``, and so does every
later issue cycle of the decode.

In a cycle with no decode in progress the program looks at the visits from
its current one. A visit is passed over when its group is not decodable, or
when the issue rule holds and the group has no nonzero flag. A group that is
passed over takes no cycle. The first visit that is not passed over is
the next start. It starts in this cycle if the issue rule holds, the share
allows and the channel gets the cycle, and otherwise the program waits there.

At the start the group's 510 flags become the work list, and the first issue
cycle is taken from them in the same cycle. In each issue cycle lane ``l``
takes the lowest remaining codeword ``l + 48 hi``. For G1 and G2 the start
also stores ``o_snap_zero``, the inverse of the flags of the snapshot slot,
which holds until the channel's next G1 or G2 start.

The program answers the events below.

.. table:: Program events

   =====================================  ============================================
   Event                                  Action
   =====================================  ============================================
   block event with the program           ``o_abandon`` for one cycle, program
   unfinished                             restarts
   block event                            ``o_hist_valid`` with the issue cycles of
                                          the past block time in ``o_hist_slots``
   epoch change                           program restarts, nothing counted
   =====================================  ============================================

No channel issues in the cycle of its own block event or epoch change.

The scheduler applies no deadline. A G1 decode may start however close the
next block event is, and its operations reach the memories only if the flip
path's admission check finds that every one of them lands in time. A record
that cannot is rejected there and counted as a late rejection.

4 Calendar and lending
======================

Pool cycle ``t`` belongs to the owner of calendar slot ``t mod 4`` in the
channel map. The owner issues if it can. Otherwise the cycle is lent by
deficit round robin to another channel that can issue in this cycle, either
because its decode has work left or because its next start passes the issue
rule and its share, with the group nonzero. Each channel's deficit is refilled
with its weight when no channel that can borrow has credit left, and a
borrower keeps the turn until its credit runs out. A channel with no work or
in soft reset never borrows, and lending never changes what a channel
decodes, only when.

The statistics outputs are listed below.

.. table:: Statistics outputs, one cycle after the issue decision

   ================  =============================================================
   Output            Meaning
   ================  =============================================================
   ``o_used``        the channel issued in the cycle
   ``o_lent``        the owner could not issue and another channel did
   ``o_borrowed``    the channel issued in a cycle that it does not own
   ================  =============================================================

Without the multi-channel build (``SCHED_EN`` = 0) there is one channel, the
calendar always names it and nothing is lent.

5 Verification
==============

``dv/unit/sched/test_sched.py`` runs the unit against a cycle model of the
programs and the calendar, written from the specification, and compares the
issue bus, the lanes, the statistics, the snapshot flags and the histogram
every cycle. A stand-in for the flip path sees each issue one cycle after it
reaches the bus, as the flip path does, holds it busy for nine cycles, then
clears most of its flags and sends random crossing updates that hold the
target slot pending for up to 12 cycles and change its flags when they land.
Concurrent assertions in the unit check the issue rule, the owner's priority
and lending. The unit tests are listed below.

.. table:: Unit tests

   ==========================  ======================================================
   Test                        Checks
   ==========================  ======================================================
   ``test_program_*``          4x100G, 1x200G+2x100G and 1x400G against the model,
                               with share drops and events every 120 ticks
   ``test_late_tail_abandon``  full groups in short blocks with a pending update
                               into FROZEN until 30 ticks before each event: a G1
                               decode starts in the last 40 ticks, and abandoned
                               programs are counted
   ``test_lend_idle``          idle channels lend, only channels with work borrow
   ``test_epoch_restart``      epoch change in mid-program
   ``test_own_issue_busy``     single-cycle group decodes with clean groups between
                               them, so that a start is often next to the group
                               whose issue is still on the bus; at least 20 starts
                               are held back by that issue alone
   ``test_fairness_*``         every channel saturated for eight block times, each
                               channel's share of issue cycles within 3% of its
                               weight
   ==========================  ======================================================

6 Resources and timing
======================

The scan of a program and the grant of the calendar fall in the same cycle as
the select of the start slot, so the unit keeps the select last. Each program
splits the flags of every slot into the lowest codeword of each lane and the
rest beside the scan, and the scan result stays one-hot by visit, role and
slot, so that the select of the start slot follows the scan directly. A
decode is in progress while its work register holds a codeword, so no flag
is formed from the lanes after the select. The calendar forms the grant for
each of the 16 sets of candidates from its own registers, and the
candidates of the cycle pick one.

The unit was synthesized at full size (``make synth-units
SYNTH_UNITS=asb_sched``) and laid out at full size at both corners with the
unit constraints (``make pnr-asb_sched``), with the results below.

.. table:: Synthesis and layout of the full size

   ==============================  ================================
   Quantity                        Value
   ==============================  ================================
   Cells after synthesis           83,710
   Registers                       4,306
   Slack, synthesis estimate       0 ps
   Slack, netlist read back        -147.9 ps
   Cells after layout              111,980
   Cell area after layout          11,554 um2
   Setup slack, WC / BC            +97.7 ps / +917.2 ps
   Hold slack, WC / BC             +64.3 ps / +34.9 ps
   Hold buffers                    0
   Unrouted nets, router DRC       0, 0
   Equivalence with the RTL        proved (``make equiv-asb_sched``)
   ==============================  ================================
