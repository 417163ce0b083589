.. ============================================================================
.. tx.rst : transmit path unit, asb_tx
.. ============================================================================

##############################
asb_tx Transmit Path
##############################

1 Design
========

``asb_tx`` turns the client stream into line symbols. It takes one 1,280-bit
AXI4-Stream whose TDEST selects the channel, keeps a byte buffer per channel,
frames and scrambles the client bytes into staircase rows, encodes the
staircase code per channel, interleaves each row group onto ten extended
Hamming words per cycle and maps them onto 160 Gray 16QAM symbols. The line
format is the one of the Assabet-FEC Specification, sections 3 and 6.

Every channel has its own buffer, framer, encoder and row group buffer, so
its timing depends only on its own calendar slots. The ingress, the line
sequencer, the Hamming encoders, the mapper and the output queue are shared.

.. code-block:: text

   i_tdata --> ingress ---------> buffer --> framer --> encoder --> group buffer --+
               compaction,        per        overhead,  row parity, 2 slots and    |
               placement          channel    scrambler  column      a tail         |
                                                        remainders                 |
                                                                                   v
   o_sym <-- output queue <-- Gray mapper <-- 10 Hamming encoders <-- line sequencer <-- fill
                                                                    (calendar order)

The per-channel parts are sized by the largest weight the channel can take in
any map, as listed below.

.. table:: Per-channel sizing

   =======  ==========  ============  ==============  =====================
   Channel  Max weight  Rows a cycle  Buffer (beats)  Start level (bytes)
   =======  ==========  ============  ==============  =====================
   0        4           3             10              1,440
   1        2           2             9               1,280
   2, 3     1           1             8               1,120
   =======  ==========  ============  ==============  =====================

The single-400G build has channel 0 only (``NUM_CH`` = 1).

2 Ports
=======

The parameters of ``asb_tx`` are listed below.

.. table:: Parameters of asb_tx

   ================  =========  ===================================================
   Parameter         Default    Description
   ================  =========  ===================================================
   ``NUM_CH``        4          channels of the build, 1 in the single-400G build
   ``REM_SLICES``    17         remainder slices per encoder, section 7
   ================  =========  ===================================================

All ports are in the core clock domain. The ports of ``asb_tx`` are listed
below.

.. table:: Ports of asb_tx

   ==============  ===  ==============  =======================================================
   Port            Dir  Width           Description
   ==============  ===  ==============  =======================================================
   ``i_clk``       in   1               core clock
   ``i_rst_n``     in   1               core reset, synchronous, active low
   ``i_map``       in   ``map_e``       channel map
   ``i_tx_rst``    in   ``NUM_CH``      transmit soft reset per channel
   ``i_tvalid``    in   1               client beat valid
   ``o_tready``    out  1               the beat is taken (section 3.1)
   ``i_tdata``     in   1,280           byte ``i`` in bits ``8i+7:8i``
   ``i_tkeep``     in   160             null bytes anywhere are dropped
   ``i_tlast``     in   1               ignored
   ``i_tdest``     in   2               channel
   ``o_space``     out  4 per channel   free beats of each buffer, 0 in reset or absent
   ``o_valid``     out  1               line cycle valid
   ``i_ready``     in   1               line cycle accepted
   ``o_sym``       out  ``sym_bus_t``   160 symbols of {YQ, YI, XQ, XI}
   ``o_underrun``  out  1 per channel   pulse, see section 4.2
   ``o_discard``   out  1 per channel   pulse, a beat taken and dropped
   ==============  ===  ==============  =======================================================

``o_tready`` depends combinationally on ``i_tdest``, ``i_tx_rst`` and
``i_map``. Every other output is driven from a register.

3 Ingress and client buffer
===========================

3.1 Ingress
-----------

A beat is taken when its channel has room for a whole beat, or when it is
to be dropped. ``o_tready`` is low during a core reset and in the first
cycle after it, so no beat is taken, not even to be dropped, while the
buffers behind the port are held in reset. A beat presented in the first
cycle after the reset is taken in the next one.

A beat whose TDEST names a channel in transmit soft reset, a channel absent
from the map or a channel beyond ``NUM_CH`` is taken, dropped, and counted
by ``o_discard`` of that channel one cycle later (a channel beyond
``NUM_CH`` has no counter). The decision uses ``i_tx_rst`` of
the cycle in which the beat is taken, so a beat in the first cycle after a
reset ends goes to the buffer. The ingress is never reset by a channel.

A taken beat passes four pipeline stages shared by all channels. Null bytes
are removed by a logarithmic compaction network: each kept byte moves down
by the number of nulls before it, one binary digit per stage from the least
significant, and kept bytes never meet on that order. The compacted bytes
are then shifted to follow the partial line of their channel. A beat in
flight for a channel that enters soft reset is dropped without a count.

3.2 Buffer
----------

Each channel holds a queue of full 160-byte lines and one partial line. A
beat adds at most one full line. ``o_space`` shows the number of lines not
yet committed, where every beat between acceptance and its write counts as
one line, so ``o_tready`` for a channel is high exactly when its
``o_space`` is nonzero. The buffer gives the framer the next 15, 30 or 45
words of the stream from a word offset, because rows take 56 or 60 bytes.

4 Framer and encoder
====================

4.1 Row chunks
--------------

The framer builds up to 3, 2 or 1 rows per cycle (a chunk). A chunk never
crosses a row group or a block, so every row group takes exactly three
chunks on channel 0 and four on channel 1, whatever the position of the
block boundary in it. The row group buffer write is the only stall: the
whole pipeline of a channel holds while the slot of the chunk at its end is
still waiting to be read.

4.2 Underrun
------------

When a chunk is built, each row takes its whole size (56 or 60 bytes) or,
if fewer bytes are buffered, zero bytes, and the buffered bytes wait. Rows
of a chunk are filled in order, so only its last rows can be zero filled.
``o_underrun`` pulses once for each chunk with a zero-filled row, from the
chunk that builds the channel's first row with client bytes on, that chunk
included. On channel 0 one pulse therefore stands for up to three rows, on
channel 1 for up to two.

4.3 Overhead and scrambler
--------------------------

Rows 0 to 3 of a superframe carry the marker and the descriptor in
information columns ``30 m`` and ``30 m + 1``, and client bits in the other
28 columns of each group of 30. Client bits of row ``R`` are XORed with the
scrambler sequence of ``R``. The sequence is linear in the generator state,
so the design holds a 480-bit base and twelve 480-bit basis rows built at
elaboration, and XORs the basis rows of the set bits of ``R``.

4.4 Staircase encoder
---------------------

The parity of a row is the remainder of its 480 information bits, a fixed
XOR matrix built at elaboration, XOR the column remainder of the previous
block for that row. Column remainders are kept in 17 slices of 30 columns
(``asb_tx_rem``). Each slice holds the sums of the current block, to which
every row adds its column term ``x^(1019 - r) mod g(x)`` on each set bit,
and the finished sums of the previous block. The previous-block register
shifts by one column per row, so the row being encoded always reads the
head of slice 0 and no wide multiplexer is needed. At the end of a block the
current sums move to the previous-block register and the next block starts
from zero. The column term of the next row is the current one divided by
``x``, which is one conditional XOR. After a restart the previous block is
taken as zero by a flag, so the remainder registers need no reset.

5 Row group buffer and line cycles
==================================

Each channel has two row group slots and a tail register. The first cycle
of a row group reads the whole slot, sends its own ten words and keeps the
words of the next two cycles in the tail, so the slot is free three channel
cycles earlier than with the double buffer alone. This is the slack that
lets channel 0 keep up in 1x400G, where its encoder writes one row group
every three cycles, exactly the line rate.

The line sequencer builds line cycles in calendar order ahead of the output
handshake, as far as the four-entry output queue allows. The calendar slot
advances with every built cycle, which is the same as advancing on every
accepted cycle because the queue keeps order. The owner of the slot sends
its next cycle. A channel that has not started or is in soft reset sends
fill in its slots, and its slots are never skipped. The fill generator
(``asb_tx_fill``) holds the 31-bit state of the scrambler generator and
steps it by 1,190 outputs for every cycle built, fill or not, so the fill
of a cycle depends only on its place in the line since the core reset. The
1,190 outputs and the next state are parities of the state over masks
built at elaboration (Assabet-FEC Specification, section 6.1).

After the Hamming encoders the mapper keeps, per axis, the sign bit and the
level bit, and the constant bits of the samples are tied.

6 Resets and start
==================

A core reset or an active transmit soft reset clears the channel's buffer
counts, framer position, pipeline valid bits, slot flags and the previous
block flag. A channel becomes active when it is out of soft reset and
present in the map. It then waits until its buffer holds the start level
(section 1) or for 255 cycles. The start level covers what the framer runs
ahead at the start (two row groups and the pipeline), so a client that
fills the buffer before the first row is not underrun by the first burst.
The framer then builds from superframe row 0 with a zero previous block,
and the superframe starts at the channel's first slot
(``ch_first_slot``, slot 0 in 1x400G) once its first row group is ready.
Until then the channel's slots carry fill. Rows zero filled before the chunk
that builds the channel's first row with client bytes, which only happen
after the 255-cycle wait, do not pulse ``o_underrun``.

7 Storage and timing
====================

The flops of one channel are listed below.

.. table:: Flops per channel

   ==========================  ===============================
   Item                        Flops
   ==========================  ===============================
   Column remainders           2 x 510 x 30 = 30,600
   Row group slots             2 x 7 x 510 = 7,140
   Tail                        2 x 1,190 = 2,380
   Buffer                      (beats + 1) x 1,280
   Framer and encoder stages   about 1,500 per row a cycle
   ==========================  ===============================

The shared ingress holds about 10,200 flops and the line path (two stages
and the output queue) about 7,600.

Every stage was written for 400 MHz. The parameter ``REM_SLICES`` (17 by
default) sets the number of remainder slices built in each channel's
encoder. It exists for layout only, and every shipped build keeps the
default. The full four-channel unit was synthesized by ``make synth-units``
into 1,104,832 cells (163,450.8 um2, 238,683 flops). Its 122,400 column
remainder flops take 35,692 um2 (21.8% of the area), and about 55% with
their XOR logic. The synthesis estimate meets 2.5 ns at the slow corner,
and the netlist read back without buffers times at -243.3 ps, in the
compaction stage of the ingress.

The layout of ``make pnr-asb_tx`` is one channel with two remainder slices
(254,993 cells, 35,464.3 um2, 159 hold buffers). Every net is routed with no
router violation, and the worst slacks are +605.2 ps setup and +53.8 ps hold
at the slow corner and +810.7 ps and +23.3 ps at the fast one. ``make
equiv-asb_tx`` proves the routed netlist equal to its RTL, with an x of the
RTL taken as don't care.

The latencies are listed below.

.. table:: Latencies

   ===============================================  ===========
   Step                                             Cycles
   ===============================================  ===========
   beat taken to its bytes in the buffer            5
   chunk built to its rows in a slot (no stall)     3
   line cycle built to ``o_valid``                  3
   ===============================================  ===========

8 Verification
==============

The unit testbench (``dv/unit/tx``) runs under cocotb, with a cocotbext-axi
stream source driving the client stream, assertions on and every register
started from a random value. ``run_tx.py`` builds the testbench into
``build/tx`` and runs the tests (``--num-ch 1`` for the single-400G build),
and pytest reaches both builds through ``test_tx_4ch`` and ``test_tx_1ch``.
Only the ports of the testbench top are visible to cocotb, because full
visibility slows the simulation by an order of magnitude.

The reference model ``txmodel.py`` is written from the specification. It
frames, scrambles, encodes the staircase by polynomial long division,
interleaves, Hamming-encodes and maps, and it makes the fill of every line
cycle. The client drives beats by ``o_space`` and checks that ``o_tready``
follows it.

Each test decodes every channel of the captured line. The channel cycles
before a channel's start must equal the model's fill of the same line
cycles, and the start is the first cycle that differs. From there the test
checks symbols on the grid, every Hamming word valid, zero remainders for
every staircase codeword of every complete block pair (the first block
against the zero block), and the marker and descriptor in symbols 0 to 7
and 16 to 23 of every superframe start. It then recovers which rows carry
client bytes and which are zero filled (any other row fails), rebuilds the
channel with the model from the client bytes and that row plan, and
compares every sample.

The tests are listed below with what they cover.

.. table:: Unit tests

   =============================  ==============================================================
   Test                           Covers
   =============================  ==============================================================
   ``map_1x400g``                 a superframe and a half, second superframe in slot 2, no gap
                                  on the line at full rate, beats to absent channels
   ``map_2x200g_discard``         both channels past a superframe, 90 % ready, 40 beats to the
                                  absent channels discarded and counted
   ``map_1x200g_2x100g_nulls``    the 100G channels past a superframe, null bytes in 30 % of
                                  the beats
   ``map_4x100g_backpressure``    all channels past a superframe, 75 % ready, null bytes
   ``underrun``                   a client that stops twice: zero rows, pulse count, recovery
   ``soft_reset_4x100g``          channel 2 reset with its beat held at the ingress, the beat
                                  discarded, channels 0, 1 and 3 equal to a run without the
                                  reset, a beat in the first cycle after the reset, new chain
   ``soft_reset_1x400g``          the same for the 400G channel, line never stops
   ``idle_client_line``           idle and zero-byte client in 1x400G from the end of the core
                                  reset: fill before the superframe equal to the model, lines
                                  equal from the superframe start, longest run of one symbol
                                  over the whole line at most 16 (8 measured, section 8)
   ``interleaver_spread``         17 bits of each word in each row of its group, RTL words
                                  against model rows
   =============================  ==============================================================

The four-channel build passes all nine tests and the single-400G build the
five that apply to it. On a shared 8-core machine the four-channel run took
290 s and the single-400G run 76 s, each after a build of a few minutes.

In ``idle_client_line`` the longest run of one symbol over the whole line
from the end of the core reset is 8 symbols for both the idle and the
zero-byte client (3,069 line cycles each), and it lies in the descriptor.
The 264 fill cycles of the idle client before its first superframe have a
longest run of 3 symbols.

9 Known limitations
===================

* ``o_underrun`` counts chunks, not rows, on channels 0 and 1.
* Beats to a channel beyond ``NUM_CH``, and beats in flight when a channel
  enters soft reset, are dropped without a count.
