.. ============================================================================
.. egress.rst : client egress unit
.. ============================================================================

##################
asb_egress
##################

1 Design
========

``asb_egress`` turns the readout of the block memory into the receive client
stream. Each readout tick carries up to three rows of one exiting block. For a
delivered block the unit corrects each row (data XOR toggles), drops the 30
parity columns, descrambles the 480 information columns, removes the overhead
of block 0, places the client bits at their fixed position in the packet and
launches complete beats into a shared output FIFO. One block is one packet of
192 beats.

The unit is a fixed pipeline of five stages shared by all channels, followed
by a per-channel staging buffer and the output FIFO. Every stage takes one
tick per cycle, so a channel's beats leave at a fixed number of cycles after
its own ticks and never wait for another channel. The stages are listed in
the following table.

.. table:: Pipeline stages

   =====  ============================  ==================================================
   Stage  Module                        Work
   =====  ============================  ==================================================
   1      ``asb_egress``                input registers, channel check, soft reset sample
   2      ``asb_egress_row`` (three)    data XOR toggles XOR scrambler sequence, geometry
   3      ``asb_egress_align``          overhead removal and concatenation of the rows
   4      ``asb_egress_align``          word shift into a three-beat window
   5      ``asb_egress_align``          rotation onto the four staging slots
   5      ``asb_egress``                staging write, beat launch, FIFO push decision
   6      ``asb_egress_fifo``           RAM write, registered stream output
   =====  ============================  ==================================================

The toggle count for the statistics runs beside stages 2 to 4 in
``asb_egress_popcnt``.

2 Ports
=======

The parameters of ``asb_egress`` are listed below.

.. table:: Parameters of asb_egress

   ===============  =========  ===================================================
   Parameter        Default    Description
   ===============  =========  ===================================================
   ``NUM_CH``       4          channels of the build, 1 in the single-400G build
   ``FIFO_DEPTH``   64         entries of the output FIFO
   ===============  =========  ===================================================

All ports are in the core clock domain. The ports of ``asb_egress`` are
listed below.

.. table:: Ports of asb_egress

   ==================  ===  ===================  ==================================================
   Port                Dir  Width                Description
   ==================  ===  ===================  ==================================================
   ``i_clk``           in   1                    core clock
   ``i_rst_n``         in   1                    core reset, synchronous, active low
   ``i_map``           in   ``map_e``            channel map, unused
   ``i_rx_rst``        in   ``NUM_CH``           receive soft reset per channel
   ``i_rd_tick``       in   1                    readout tick
   ``i_rd_ch``         in   ``ch_t``             channel of the tick
   ``i_rd_valid``      in   3                    valid rows of the tick, filled from 0
   ``i_rd_row``        in   3 x 9                row index in its block
   ``i_rd_data``       in   3 x 510              stored row bits
   ``i_rd_tog``        in   3 x 510              pending toggles of the row
   ``i_rd_tag``        in   ``rd_tag_t``         block, ``deliver``, ``uncorr`` and epoch
   ``o_tvalid``        out  1                    client stream valid
   ``i_tready``        in   1                    client stream ready
   ``o_tdata``         out  1,280                client bits
   ``o_tkeep``         out  160                  byte enables of the beat
   ``o_tlast``         out  1                    last beat of a block
   ``o_tdest``         out  2                    channel
   ``o_tuser``         out  1                    block left uncorrectable or packet cut
   ``o_corrected``     out  11 per channel       toggles delivered, section 8
   ``o_uncorr_blk``    out  1 per channel        pulse, section 8
   ``o_drop``          out  1 per channel        pulse, section 8
   ``o_map_busy``      out  1                    a closing beat is pending
   ==================  ===  ===================  ==================================================

Every output is driven from a register. ``i_map`` is not used, because the
beat launch follows the ticks alone.

3 Descrambling
==============

The scrambler of superframe row ``R = 510 blk + row`` is linear in its start
state, and only the 12 bits of ``R`` vary. The 480-bit sequence is therefore
the sequence of the fixed part of the state XOR one basis sequence for each
set bit of ``R``. The 13 sequences are constants computed at elaboration by a
function that steps the generator, and each output column costs a 12-input
parity of ``R``.

4 Placement
===========

Every row adds 15 words of 32 bits to its packet, or 14 words for rows 0 to 3
of block 0, whose overhead columns ``30m`` and ``30m+1`` are removed by fixed
wiring. The word position of a row's first bit is therefore a function of the
row index alone, as the following table gives.

.. table:: Word position of row ``r`` in its packet

   ==========================  ============================
   Block and row               First word
   ==========================  ============================
   block 1 to 6                ``15 r``
   block 0, ``r`` below 4      ``14 r``
   block 0, ``r`` from 4       ``15 r - 4``
   ==========================  ============================

The beat of a word position ``w`` is ``w / 40``, computed as
``((w / 8) 205) / 1024``, which is exact below 8,192. The rows of a tick are
consecutive, so they form one run of at most 45 words that starts at a word
offset of 0 to 39 in its first beat and touches at most three beats. Beat
``i`` of a packet always uses staging slot ``i mod 4``, because 192 is a
multiple of 4, so two blocks of one channel share the slots without any base
pointer.

The last beat carries 320 bits (40 bytes) for blocks 1 to 6 and 192 bits
(24 bytes) for block 0, whose packet holds 244,672 bits.

5 Staging and launch
====================

Each channel has four staging slots of one beat. A tick writes its words into
the slots with a word mask, so a word is written once per packet and the slots
need neither clearing nor reset. A write counter (the number of complete beats
after the tick, modulo 8) and a launch counter (modulo 8) follow each channel.
A beat is complete when the rows written reach its end, or when row 509 of its
block has been written.

At every tick of a channel, and only then, the head beat is launched if it is
complete, including the words of the tick itself. At most one beat leaves per
tick. With the fixed row schedule the backlog never exceeds three beats before
a launch, which an assertion checks.

Rows are accepted from row 0 of a block whose tag has ``deliver`` set until
row 509. Rows of a block whose row 0 was not seen, such as after a core reset,
are ignored.

6 Output FIFO
=============

The FIFO holds 64 entries in ``asb_ram_1r1w`` (one-read one-write register file
macros) and two registered output entries. An entry holds the 1,280 data bits,
a two-bit TKEEP code, TLAST, TDEST and TUSER. TKEEP is expanded, and the bytes
that TKEEP leaves out are cleared, when an entry enters the output registers.
With TREADY high the stream runs at one beat per cycle and every beat leaves
nine cycles after the tick that launched it.

The occupancy counted by the launch logic includes every entry from the push
decision to the handshake. Data beats are pushed only while fewer than
``64 - NUM_CH`` entries are used, so one entry per channel stays free for a
closing beat. The outcome of each launch is given in the following table.

.. table:: Launch outcomes

   ================================  ====================================================
   Condition at the launch           Outcome
   ================================  ====================================================
   room for data                     beat pushed, packet open until its last beat
   packet already cut                beat dropped
   no room, packet open              closing beat pushed, rest of packet cut, drop counted
   no room, nothing pushed yet       whole packet dropped, drop counted
   ================================  ====================================================

A closing beat has TLAST and TUSER set, TKEEP clear and zero data. A packet
is counted once in ``o_drop`` whether it was cut or dropped whole.

7 Receive soft reset
====================

A channel whose ``i_rx_rst`` bit is high in a cycle loses its staged beats and
its block in progress, and any tick of it that entered the pipeline while the
bit was high is discarded at the launch stage. If its packet is open, a
closing beat (TLAST, TUSER, TKEEP clear) becomes pending and is pushed in the
first cycle with no launch push. When such a cycle is the channel's own launch
cycle, the closing beat goes first and the launch waits for the next tick.
``o_map_busy`` is registered high from the cycle after the reset is seen
until the closing beat is pushed. After the reset the channel starts again at
the next row 0 of a delivered block.

8 Statistics
============

The statistics outputs are registered pulses or values per channel, as
listed below.

.. table:: Statistics outputs

   ==================  ==========================================================
   Port                Value
   ==================  ==========================================================
   ``o_corrected``     toggle count over all 510 columns of the accepted rows of
                       the tick, six cycles after the tick
   ``o_uncorr_blk``    one pulse at row 0 of each accepted block with ``uncorr``
   ``o_drop``          one pulse per packet cut or dropped by the FIFO rule
   ``o_map_busy``      a closing beat is pending
   ==================  ==========================================================

Rows discarded by a receive soft reset are not counted as corrected.

9 Assertions
============

The unit checks the following in simulation.

.. table:: Assertions

   ==============================  ==================================================
   Assertion                       Property
   ==============================  ==================================================
   ``a_rows_prefix``               valid rows of a tick fill slots from 0
   ``a_rows_consecutive``          rows of a tick are consecutive
   ``a_rows_only_on_tick``         no row without a tick
   ``a_channel_in_build``          ticks name a channel of the build
   ``a_staging_room``              the backlog fits the four slots
   ``a_block_order``               a block starts only after the previous one ended
   ``a_fifo_room``                 no push into a full FIFO
   ``a_reserve``                   used entries plus open packets never exceed 64
   ``a_no_overflow``               the RAM is never written when full
   ``a_valid_stable``              TVALID holds until the handshake
   ``a_payload_stable``            the payload holds while stalled
   ==============================  ==================================================

10 Verification
===============

``dv/unit/egress/test_egress.py`` runs under cocotb for the four-channel and
the single-channel builds. ``egress_model.py`` holds a model
written from the specification: the row emission schedule, the scrambler as
a stepped generator, overhead removal, packet assembly and the launch rule.
The output is taken by an ``AxiStreamSink`` of cocotbext-axi. The tests are
listed below.

.. table:: Unit tests

   ===========================  =============================================================
   Test                         Checks
   ===========================  =============================================================
   ``test_block_phases_1x400``  one superframe, every block phase and both TKEEP lengths,
                                launch timing, toggle counts, uncorrectable pulses
   ``test_map_*``               the four maps, with invalid line cycles and blocks left
                                undelivered: packets, per-tick launch at a fixed latency
   ``test_backpressure``        random TREADY with bursts, no loss
   ``test_overflow``            a long stall: cut packets with closing beats, whole drops,
                                drop count, recovery
   ``test_rx_reset``            reset mid-packet: one closing beat, rest of block
                                discarded, other channels bit- and cycle-exact,
                                ``o_map_busy``, row 0 in the first cycle after the reset
   ``test_core_reset``          core reset in mid-traffic, row 0 in the first cycle after
   ``test_reset_quiet``         core reset with random readout fields: quiet outputs, a
                                block joined part way is ignored, the next one delivered
   ``test_cut_block``           a block that starts before the open packet reached row 509:
                                the open packet closed by a closing beat, the new block in a
                                packet of its own, no beat launched at the cutting tick
   ===========================  =============================================================

Run it with ``python -m pytest dv/unit/egress`` from the repository root. The
two builds took 41 s together on a shared 8-core machine, most of it
compilation.
