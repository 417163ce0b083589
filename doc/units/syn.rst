.. ============================================================================
.. syn.rst : arrival syndrome unit
.. ============================================================================

##################
asb_syn
##################

1 Design
========

``asb_syn`` assembles the 1,190 information bits of each channel cycle into
staircase rows, sends every row to the block memory, adds the arrival
syndromes of each row to the syndrome store and announces the block events
of each channel. It also holds the syndrome store itself, which the
scheduler reads, the flip path clears and updates, and whose nonzero flags
drive both.

The unit is a fixed pipeline with no stall. Every valid input cycle is a tick
of the channel named by its tag and passes through every stage, whether or
not it emits rows. The unit is built from the modules below.

.. table:: Modules

   =====================  ==============================================================
   Module                 Work
   =====================  ==============================================================
   ``asb_syn_emit``       input register, channel state, row group double buffers,
                          row emission, position syndrome lookup
   ``asb_syn_calc``       row syndromes of the emitted rows
   ``asb_syn_store``      bank instances, issue read, nonzero flags
   ``asb_syn_bank``       one channel and one bank: seven group slots and the
                          accumulator entries of that bank
   ``asb_syn_pkg``        tick record, constant tables (computed at elaboration)
   =====================  ==============================================================

The pipeline stages are listed below, counted from the cycle ``n`` in which a
tick is presented at ``i_valid``.

.. table:: Pipeline

   =====  ==========  ===========================================================
   Stage  Cycle       Work
   =====  ==========  ===========================================================
   S0     ``n``       input register, receive soft resets registered with the
                      tick; info bits permuted into group order
   S1     ``n + 1``   channel state, buffer write, row schedule, block event,
                      P(r) lookup
   S2     ``n + 2``   row select from the buffer, accumulator controls copied
                      per bank, common store operations copied per channel
   S3     ``n + 3``   ``o_arr_*`` valid; row syndromes; accumulator terms; store
                      operations and row syndromes decoded and copied per
                      channel and bank
   S4     ``n + 4``   store update at the end of the cycle
   \-     ``n + 5``   store, ``o_nz`` and channel state outputs show the tick
   =====  ==========  ===========================================================

2 Ports
=======

The ports are those of the instance in ``asb_top`` and are listed below.
``NUM_CH`` is 4, or 1 in the single-channel build. ``BUILT_BANKS`` (48 by
default) is reduced for layout only (section 6).

.. table:: Ports

   =====================  =====  ===================================  ===============================================
   Port                   Dir    Width                                Meaning
   =====================  =====  ===================================  ===============================================
   ``i_clk``              in     1                                    core clock
   ``i_rst_n``            in     1                                    synchronous reset, active low
   ``i_valid``            in     1                                    tick valid
   ``i_info``             in     1,190                                information bits of the ten inner words
   ``i_tag``              in     ``rx_tag_t``                         tag of the tick
   ``i_rx_rst``           in     ``NUM_CH``                           receive soft reset per channel
   ``o_arr_tick``         out    1                                    row operations of a tick
   ``o_arr_ch``           out    ``ch_t``                             channel of the tick
   ``o_arr_slot``         out    3                                    arriving block slot
   ``o_arr_row_valid``    out    3                                    lane carries a row, filled from lane 0
   ``o_arr_row``          out    3 x 9                                row index of each lane
   ``o_arr_data``         out    3 x 510                              row bits of each lane
   ``o_arr_wr``           out    3                                    write the row
   ``o_arr_rd``           out    3                                    read the exiting block's row
   ``o_arr_tag``          out    ``rd_tag_t``                         read tag of the tick
   ``o_evt``              out    ``NUM_CH``                           block event
   ``o_arr_blk``          out    ``NUM_CH`` x 3                       arriving block index ``a``
   ``o_sf_cnt``           out    ``NUM_CH`` x 2                       superframe count
   ``o_epoch``            out    ``NUM_CH`` x ``epoch_t``             epoch of the channel
   ``o_nblk``             out    ``NUM_CH`` x 3                       complete blocks since the restart
   ``o_evt_ticks``        out    ``NUM_CH`` x 8                       ticks up to the next block event
   ``o_nz``               out    ``NUM_CH`` x 7 x 510                 nonzero flag of every codeword
   ``i_iss_valid``        in     1                                    issue cycle
   ``i_iss``              in     ``iss_t``                            issue descriptor
   ``i_iss_lane_valid``   in     48                                   lane carries a codeword
   ``i_iss_lane_hi``      in     48 x 4                               codeword ``c = lane + 48 hi``
   ``o_rd_valid``         out    1                                    issue read valid
   ``o_rd_iss``           out    ``iss_t``                            issue descriptor
   ``o_rd_lane_valid``    out    48                                   lane valid
   ``o_rd_lane_hi``       out    48 x 4                               codeword of the lane
   ``o_rd_syn``           out    48 x 30                              syndrome ``{S5, S3, S1}`` of the codeword
   ``i_clr_valid``        in     48                                   own clear per bank
   ``i_clr_ch``           in     ``ch_t``                             channel of the clears
   ``i_clr_slot``         in     3                                    slot of the clears
   ``i_clr_hi``           in     48 x 4                               codeword of the clear per bank
   ``i_upd_valid``        in     ``NUM_CH`` x 48                      crossing update per channel and bank
   ``i_upd_slot``         in     ``NUM_CH`` x 48 x 3                  slot of the update
   ``i_upd_hi``           in     ``NUM_CH`` x 48 x 4                  codeword of the update
   ``i_upd_val``          in     ``NUM_CH`` x 48 x 30                 syndrome change, XORed into the codeword
   =====================  =====  ===================================  ===============================================

3 Row assembly
==============

Cycle ``c = sf_pos % 3`` of row group ``g`` writes its 1,190 bits into the
group buffer at positions ``30 j + 10 c + l`` (bit ``j`` of word ``l``). Each
channel has two buffers, selected by the parity of the group count since the
restart, because rows of group ``g`` are still being emitted during the first
two cycles of group ``g + 1``. A row of the group is a fixed slice of the
buffer: information columns ``480 p`` to ``480 p + 479`` and parity columns
``3360 + 30 p`` to ``3360 + 30 p + 29`` for row ``p`` of the group.

The row schedule follows the emission rule of the specification. A count of
rows pending, the next row of the arriving block and the arriving block index
are kept per channel. Every group is emitted within three ticks, so the
pending count is zero whenever a group completes, which an assertion checks.
The pattern of rows per tick depends on where the block boundary falls in the
group, as listed below.

.. table:: Rows per tick in the ticks of cycles 2, 0 and 1 of a group

   ===============================  ====================
   First row of a new block at      Rows per tick
   ===============================  ====================
   no boundary, or position 3 or 6  3, 3, 1
   position 5                       3, 2, 2
   position 4                       3, 1, 3
   position 2                       2, 3, 2
   position 1                       1, 3, 3
   ===============================  ====================

The tick after a block event always emits row 0 of the next block.

4 Chain states
==============

A channel is in one of the three states below. It is live from a restart until a tick
arrives whose tag is not live or carries another epoch, or until its receive
soft reset. A live cycle at ``sf_pos`` 0 whose epoch differs from the chain's
epoch, or that finds no live chain, restarts the chain: the schedule and the
buffers start again at group 0, the rows of the old chain still pending are
dropped, and the store and accumulator of the channel are wiped in stage S4.

.. table:: Ticks by state

   ==========  =============================  ========  ========  =====================
   State       Rows                           Write     Read      ``deliver``
   ==========  =============================  ========  ========  =====================
   live        by the schedule                yes       yes       arriving block 9 on
   drain       by the schedule, until row     no        yes       yes
               509 of the block in delivery
   idle        none                           no        no        \-
   ==========  =============================  ========  ========  =====================

A live chain that ends while its exiting block is being delivered (arriving
block ``B(9)`` or later) drains: the schedule runs on with the flywheel
``sf_pos`` and reads the rest of that block, and the state becomes idle after
its row 509. A chain that ends earlier goes idle at once. A receive soft
reset makes the channel idle at once and holds ``o_nblk`` at 0.

Every tick drives ``o_arr_tick`` and ``o_arr_ch``. The read tag ``o_arr_tag``
names the block slot, ``deliver``, ``uncorr`` and the chain's epoch, and is
the same for every row of the tick. Blocks read during the arrival of
``B(0)`` to ``B(8)`` are stale or are ``B(0)`` and ``B(1)``, so they carry
``deliver`` clear.

5 Arrival syndromes
===================

For every written row ``r`` the unit adds the row's own syndrome, the sum of
``P(510 + k)`` over its set columns ``k``, to codeword ``r`` of the finishing
group (slot ``a``). Each syndrome bit is a fixed parity of the row, formed
in S3. The rows of a tick are consecutive, so their codewords fall in three
different banks, and each bank registers the syndrome of its own row at the
end of S3.

The column terms go to the accumulator: ``P(r)`` is added to codeword ``c``
for every set column ``c``. S3 broadcasts the three rows, and each bank forms
the terms of its own codewords from them. ``P(r)`` comes from a table of 510
entries, which is read in S1 from the next rows of the tick's channel. The
three ``P(r)`` values, the write flag of each row and the channel are
registered at the end of S2 once for every bank.

The tick that emits row 509 of a live chain's arriving block makes a block
event. In S1 the uncorrectable flag of the exiting block is taken as the OR
of the nonzero flags of slots ``a + 1`` (FROZEN) and ``a + 2`` (G1), as the
store stood in cycle ``n - 1``. The flag holds for every row read until the
next event. In S4 the FROZEN slot is loaded with the accumulator, including
the terms of the event tick, the accumulator restarts from zero and ``a``
advances in ``o_arr_blk``, all at one clock edge.

6 Syndrome store
================

The store holds per channel seven group slots of 510 codewords of 30 bits and
the accumulator, in flops with a synchronous reset. It is built from one
``asb_syn_bank`` per channel and bank. Bank ``b`` holds codewords ``b + 48 hi``
with ``hi`` from 0 to 10 (banks 0 to 29) or 0 to 9 (banks 30 to 47), for all
seven slots and the accumulator.

``asb_syn_bank`` carries the ``keep_hierarchy`` attribute. Synthesis then
builds its two forms (11 and 10 entries) once each and places them 192
times, because a flat build of the four-channel store needs more memory
than the synthesis run is given. The
parameter ``BUILT_BANKS`` (48 by default) sets how many banks of each channel
are built. It serves the layout build only, in which the banks past it are
left out, read as zero and flag nothing.

The arrival syndromes, the block event load and the restart wipe of a tick
are decoded for each bank in S3 and registered in a copy of their own per
channel and bank (``ctl_r`` and ``arr_val_r`` in ``g_ch[c].g_bank[b]``), so
the channel compare, the slot decode and the row syndrome of S4 are local to
the bank instance and drive its 77 entries only. The operations that are the
same in every bank (wipe, load, channel, arriving slot and FROZEN slot) are
registered at the end of S2 once per channel (``op_r`` in
``u_emit.g_op_copy[c]``), and the 48 bank copies of a channel take them from
that channel's copy. The copies of S2 and S3 carry the ``keep`` attribute,
because synthesis would otherwise merge them back into one register that
drives the entries of all 192 banks.

The synchronous reset reaches the entries through two registered copies:
one per bank instance in ``asb_syn_store`` (``rst_n_r``) and, inside the
bank, one per group slot and one for the accumulator and the flags, each for
some 330 flops. The entries therefore enter and leave reset two cycles after
``i_rst_n``, before any operation can reach them after the reset.

Crossing updates arrive on one port per channel and bank
(``i_upd_valid[c][b]``, with ``i_upd_slot``, ``i_upd_hi`` and ``i_upd_val``
alike), and each bank instance applies its own channel's update at every
edge. The port has no ready, so an update never waits, and updates of
different channels into one bank in one cycle are all applied. Nothing is
shared between the channels of a bank.

Several operations can reach one codeword at one clock edge. Their outcome is
given below, in order of precedence.

.. table:: Operations at one edge

   ================================  ===========================================================
   Operations                        Outcome
   ================================  ===========================================================
   restart wipe with anything        every slot and the accumulator of the channel become zero
   block event load with anything    the FROZEN slot takes the accumulator; clears, updates
                                     and arrivals into that slot at the same edge are dropped
   own clear with update or arrival  clear, then XOR of the update and the arrival syndrome
   update with arrival               both are XORed
   ================================  ===========================================================

An update or a clear into a slot loaded at that edge belongs to the slot's old
occupant, because ``o_arr_blk`` changes at the same edge.

The issue read returns, one cycle later, the values that lane ``l`` found in
codeword ``l + 48 hi(l)`` of the issued channel and slot in the issue cycle,
before that cycle's own clears and updates. ``o_rd_valid``, ``o_rd_iss``,
``o_rd_lane_valid`` and ``o_rd_lane_hi`` are the issue registered. The
content of lanes that are not valid is undefined.

``o_nz[ch][slot][c]`` is the OR of codeword ``c``, taken from the store
registers, so an operation applied at an edge shows in the next cycle.

7 Channel state outputs
=======================

The outputs below are registers updated when a tick of the channel reaches
the store, at the edge that applies its syndromes, so they step with the
store contents.

.. table:: Channel state outputs

   =================  ===================================================================
   Output             Value
   =================  ===================================================================
   ``o_evt``          one-cycle pulse in the cycle after the edge that loads the FROZEN
                      slot; live chains only
   ``o_arr_blk``      arriving block index ``a``, the finishing group slot
   ``o_sf_cnt``       superframe count, zero at the restart, advancing when ``a`` wraps
                      from 6 to 0
   ``o_epoch``        epoch of the channel's latest tick (it changes at a loss of frame,
                      so old operations are seen as stale from then on)
   ``o_nblk``         complete blocks since the restart, saturating at 7; 0 when idle,
                      in drain and during a receive soft reset
   ``o_evt_ticks``    ticks of the channel from the last tick shown up to and including
                      the tick that completes the arriving block
   ``o_nz``           nonzero flag of every codeword
   =================  ===================================================================

``o_evt_ticks`` is 219 after the restart tick and counts down by one per
tick. After each event it is loaded with the length of the next block in
ticks, which is 218 for blocks 0, 3 and 6 and 219 for the others. Block 6
completes at ``sf_pos`` 1 of the next superframe. ``o_arr_blk``,
``o_sf_cnt`` and ``o_evt_ticks`` follow the flywheel count while the channel
is idle or draining and have no meaning before its first restart.

8 Latencies
===========

The fixed latencies of the unit are listed below.

.. table:: Latencies

   ============================================  =====================================
   From                                          To
   ============================================  =====================================
   tick at ``i_valid`` in cycle ``n``            ``o_arr_*`` in cycle ``n + 3``
   tick in cycle ``n``                           store, ``o_nz``, ``o_evt`` and channel
                                                 state in cycle ``n + 5``
   store state in cycle ``n - 1``                uncorrectable flag of an event tick
                                                 presented in cycle ``n``
   issue in cycle ``m``                          ``o_rd_*`` in cycle ``m + 1``
   clear or update in cycle ``m``                store and ``o_nz`` in cycle ``m + 1``
   ``i_rx_rst`` in cycle ``m``                   ``o_nblk`` 0 in cycle ``m + 1``; the
                                                 tick presented in cycle ``m`` is idle
   ============================================  =====================================

With ``asb_blk_mem`` the last rows of a block are written at the end of the
cycle in which ``o_evt`` is high.

9 Assertions
============

The unit checks the following in simulation.

.. table:: Assertions

   ===========================  ====================================================
   Assertion                    Property
   ===========================  ====================================================
   ``a_group_drained``          a group completes with no row of the previous one
                                left
   ``a_channel_range``          ticks name a channel of the build
   ``a_restart_at_sf_start``    a restart is at ``sf_pos`` 0
   ``a_event_count``            a live chain completes a block exactly when its
                                tick count runs out
   ``a_arr_bank_unique``        the rows of a tick fall in distinct banks
   ``a_arr_rows_lead``          valid rows of a tick fill lanes from 0
   ``a_arr_rows_in_block``      row indices stay below 510
   ``a_iss_ch``, ``a_clr_ch``   issue and clears name a channel and slot of the
                                build
   ``a_load_slot``              the loaded slot exists
   ``a_op_copy``                every channel copy of the common store
                                operations matches the tick of the emission
                                stage
   ``a_upd_range``              an update names a slot and codeword of its bank
   ``a_wipe_copy``              every bank copy wipes exactly the channel that
                                the tick of the syndrome stage restarts
   ``a_wipe_alone``             a restart wipe comes with no block event load and
                                no arrival in the bank
   ``a_load_apart``             the arrivals and the load of one tick go to
                                different slots
   ``a_load_range``             a load names a slot of the window
   ``a_clr_range``              a clear names a slot and codeword of the bank
   ``a_upd_in_bank``            an update names a slot and codeword of the bank
   ``a_arr_range``              an arrival names a slot and codeword of the bank
   ``a_acc_rows_lead``          the accumulator rows of a tick fill lanes from 0
   ``a_acc_add_rows``           an accumulator add carries at least one row
   ``a_reset_slot``             the reset copy of a slot empties it at the next
                                edge
   ``a_reset_acc``              the reset copy of the accumulator empties it and
                                clears the slot flags at the next edge
   ===========================  ====================================================

The operation checks of ``asb_syn_bank`` start once the bank's input reset
has been seen low, because that reset is itself a register copy with no
defined value before the first edge.

10 Verification
===============

``dv/unit/syn/test_syn.py`` tests ``asb_syn`` and ``asb_blk_mem`` together in
the harness ``dv/unit/syn/tb_syn.sv``, which registers every input once. The
model in the test is written from the specification: it fills its own group
buffers from the interleaver rule, keeps the completed rows in a queue and
emits them by the emission rule, computes syndromes from its own GF(2^10)
tables and keeps the store, the accumulator and both memories. It drives
random own clears (with whole-slot sweeps), crossing updates (with clears and
updates on one codeword in one cycle, and updates of several channels into
one bank in one cycle), issue reads and toggle read-modify-writes on every
channel and bank, and compares every output in every cycle.

Each block event of the model also checks the settled group against its
definition, ``[B(j-1) transposed | B(j)]`` computed from the rows written,
less the operations driven into the slot. After every event of the design the
test reads the settled slot back through the issue port. The unit tests are
listed below.

.. table:: Unit tests

   =======================  =================================================================
   Test                     Covers
   =======================  =================================================================
   ``test_syn_ch1``         one channel, ticks in 9 of 10 cycles: ten blocks, delivered
                            readout with toggles, loss of frame in mid-block with a drain,
                            restart at a new marker reading stale blocks, ``B(0)`` and
                            ``B(1)`` undelivered, ``B(9)`` delivered, receive soft reset
   ``test_syn_ch4``         four channels with random interleaving (weights 6, 2, 2, 2):
                            channel 0 to delivery, restarts and a loss of frame on channel 1,
                            a receive soft reset on channel 2 while the others run, store
                            and memory isolation between channels
   ``test_relock_drain``    one and four channels, a restart at the channel tick that owes
                            row 509 of the block in delivery: every delivered block read from
                            row 0 to row 509 in order, the restart tick reading the last row
   =======================  =================================================================

Both tests check the uncorrectable flag set and clear (the test clears the
FROZEN and G1 slots before some events), the event timing and
``o_evt_ticks``, and back-to-back read-modify-writes to one row. Both start
from a random state of every register and array, and use seed 7 unless
``SYN_SEED`` names another.

The test is run with ``python -m pytest dv/unit/syn`` from the repository
root. It builds with the Verilator-compatible compiler named by
``ASB_VERILATE`` (default ``verilator``), with the extra options in
``VERILATOR_ARGS`` (``--coverage`` for a coverage run). The tools folder
names the team simulator's compiler, with which both builds and runs take
about one minute in all. With Verilator the single-channel test takes about
two and a half minutes and the four-channel test about four, most of it C++
compilation.

11 Resources and timing
=======================

The four-channel build was synthesized at full size for the slow ASAP7
corner with the unit constraints and the fanout limit of full-size
synthesis (``make synth``). The figures are given below.

.. table:: Full-size synthesis

   ==============================  ================================
   Quantity                        asb_syn
   ==============================  ================================
   Run time                        43 s on 5 threads
   Cells                           3,907,827
   Registers                       539,520
   Cell area                       527,554 um2
   Macros                          none
   Slack, synthesis estimate       +441 ps
   Slack, netlist read back        -43.7 ps
   Same, from registers            -43.7 ps
   Same, from the other inputs     +10.2 ps
   ==============================  ================================

The syndrome store holds 489,600 of the registers. The copies of the
accumulator controls take 96 bits per bank, those of the common store
operations 10 bits per channel, and each of the 192 bank instances holds 46
bits of store operations, row syndrome and reset, and eight reset copies of
its own. The netlist read back carries the buffer trees of the fanout limit
but the gate sizes of synthesis, so its worst paths are listed below by
their start.

.. table:: Worst paths of the netlist read back

   ========================  ==========================================================
   Start                     Path
   ========================  ==========================================================
   ``i_iss``                 the issue slot and channel decode, through buffer trees
                             into the read select of every bank, met by 10.2 ps
   register ``in_tag_r``     the channel of the input tick, through the channel
                             state select (gates of the smallest size driving 25
                             to 33 loads) into the next row, missed by 43.7 ps
   ========================  ==========================================================

Layout sizes these gates up. The reset of the store reaches the entries
through the registered copies of section 6, each row syndrome and store
operation drives the 77 entries of one bank instance, and each channel copy
of the common operations drives the 48 bank copies of its channel, so none of
them heads the list. The issue read has no register ahead of its select,
because the read must reach the pool in the cycle after the issue.

The layout build has one channel and four store banks (``syn/pnr/asb_syn.f``).
It was placed and routed at both corners with the unit constraints
(``make pnr-asb_syn``), with the results below.

.. table:: Layout of one channel and four banks

   ==============================  ================================
   Quantity                        Value
   ==============================  ================================
   Cells                           145,507
   Cell area                       19,479 um2
   Setup slack, WC / BC            +1,059.7 ps / +1,402.7 ps
   Hold slack, WC / BC             +22.8 ps / +20.0 ps
   Hold buffers                    308
   Unrouted nets, router DRC       0, 0
   Equivalence with the RTL        proved, an x of the RTL taken as
                                   don't care (``make equiv-asb_syn``)
   ==============================  ================================
