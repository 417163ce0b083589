.. ============================================================================
.. blk_mem.rst : window data and toggle memory unit
.. ============================================================================

##################
asb_blk_mem
##################

1 Design
========

``asb_blk_mem`` holds the window of each channel as whole 510-bit rows: the
data memory with the rows as they arrived and the toggle memory with the
corrections found since. Each has seven block slots of 510 rows per channel,
and every channel has its own RAM instances. All arrays are single-port
``asb_ram_sp`` instances without write mask, so every write is a whole row.

For each arrival row the unit reads the exiting block's data and toggle row
for readout, writes the new data row and a zero toggle row one cycle later,
and returns the rows read three cycles after the arrival tick. Between these
accesses every channel has its own read-modify-write engine in each toggle
bank, which applies the masks of the flip path to that channel's arrays
only. The unit is built from the modules below.

.. table:: Modules

   =====================  ==============================================================
   Module                 Work
   =====================  ==============================================================
   ``asb_blk_mem``        address decode, data memory, readout selection, one toggle
                          instance per channel and bank
   ``asb_blk_mem_tog``    the toggle arrays of one channel in one bank and their
                          read-modify-write engine
   =====================  ==============================================================

2 Ports
=======

The ports are those of the instance in ``asb_top`` and are listed below.
``NUM_CH`` is 4, or 1 in the single-channel build. ``BUILT_DATA_BANKS`` (15
by default) and ``BUILT_TOG_BANKS`` (48 by default) are reduced for layout
only (section 3).

.. table:: Ports

   ====================  =====  ===================================  ===============================================
   Port                  Dir    Width                                Meaning
   ====================  =====  ===================================  ===============================================
   ``i_clk``             in     1                                    core clock
   ``i_rst_n``           in     1                                    synchronous reset, active low
   ``i_arr_tick``        in     1                                    row operations of a tick
   ``i_arr_ch``          in     ``ch_t``                             channel of the tick
   ``i_arr_slot``        in     3                                    arriving block slot
   ``i_arr_row_valid``   in     3                                    lane carries a row
   ``i_arr_row``         in     3 x 9                                row index of each lane
   ``i_arr_data``        in     3 x 510                              row bits to write
   ``i_arr_wr``          in     3                                    write the row and clear its toggles
   ``i_arr_rd``          in     3                                    read the row for readout
   ``i_arr_tag``         in     ``rd_tag_t``                         read tag, passed to ``o_rd_tag``
   ``o_rd_tick``         out    1                                    tick of three cycles before
   ``o_rd_ch``           out    ``ch_t``                             channel of that tick
   ``o_rd_valid``        out    3                                    lane was read
   ``o_rd_row``          out    3 x 9                                row index of each lane
   ``o_rd_data``         out    3 x 510                              data row as stored
   ``o_rd_tog``          out    3 x 510                              toggle row as stored
   ``o_rd_tag``          out    ``rd_tag_t``                         read tag of the tick
   ``i_tog_valid``       in     ``NUM_CH`` x 48                      toggle request per channel and bank
   ``o_tog_ready``       out    ``NUM_CH`` x 48                      request taken when valid
   ``i_tog_slot``        in     ``NUM_CH`` x 48 x 3                  block slot of the request
   ``i_tog_hi``          in     ``NUM_CH`` x 48 x 4                  row ``b + 48 hi`` of the request
   ``i_tog_mask``        in     ``NUM_CH`` x 48 x 510                bits to toggle
   ====================  =====  ===================================  ===============================================

3 Organisation
==============

The rows of one tick and of the tick before it are at most six consecutive
rows of one channel. The data memory is therefore banked by row modulo 15, so
the reads of a tick never meet the writes of the tick before on one array,
and because 510 is a multiple of 15 this holds across a block boundary too.
The toggle memory is banked by row modulo 48 as the flip path requires, which
has the same property. Each toggle bank keeps slots 0 to 3 and slots 4 to 6
in separate arrays so that each fits one 64-row macro. The arrays of one
channel are listed below.

.. table:: Arrays per channel

   ==============  ======  =========================  ====================================
   Memory          Banks   Array (rows x bits)        Address
   ==============  ======  =========================  ====================================
   data            15      238 x 510                  ``34 slot + r / 15``
   toggle          48      44 x 510 and 33 x 510      ``11 (slot mod 4) + hi``,
                                                      ``hi = r / 48``
   ==============  ======  =========================  ====================================

The bank and index of each row, for both memories, are read from a constant
table of the 512 values of the row index, because the row index arrives late
in the cycle of the decode. Since 15 and 48 are multiples of 3, each bank serves one row class
``r mod 3``, and the three rows of a tick are in three different classes. Row
data moves between lanes and banks through the classes: a 3:1 rotation by
the class of the first row, then a selection among the 5 data banks or 16
toggle banks of the class.

The parameters ``BUILT_DATA_BANKS`` (15 by default) and ``BUILT_TOG_BANKS``
(48 by default) set how many banks of each memory are built per channel. They
serve the layout build only. A bank left out reads as zero and never takes a
toggle request.

4 Arrival and readout
=====================

The stages are listed below, counted from the cycle ``t`` in which a tick
is presented on ``i_arr_*``.

.. table:: Pipeline

   =====  ==========  ===========================================================
   Stage  Cycle       Work
   =====  ==========  ===========================================================
   \-     ``t``       decode of banks, addresses and classes
   A      ``t + 1``   data and toggle reads of the rows with ``i_arr_rd``
   B      ``t + 2``   data writes and zero toggle writes of the rows with
                      ``i_arr_wr``; readout selection
   C      ``t + 3``   ``o_rd_*`` valid
   =====  ==========  ===========================================================

``o_rd_tick``, ``o_rd_ch`` and ``o_rd_tag`` follow every tick, and
``o_rd_valid`` marks the rows that were read. ``o_rd_data`` and ``o_rd_tog``
are the rows as stored, so the corrected row is their XOR. A row is always
read before the arriving block overwrites it. The content of a row never
written since power-up is undefined.

5 Toggle read-modify-write
==========================

Each channel has one request port per toggle bank (``i_tog_*[c][b]``). The
port takes one request at a time on ``i_tog_valid`` and ``o_tog_ready``:
block slot, ``hi`` (row ``b + 48 hi``) and a 510-bit mask. The row is read in
the cycle of the transfer and written back as row XOR mask in the next cycle
in which its array is free, and the port is ready again in the cycle after
the write. Two requests to one row are serialized, the second reading after
the first wrote. The engine keeps the mask, and then the modified row, in one
510-bit register, so the 192 engines of a four-channel build hold about
100,000 flops.

``o_tog_ready[c][b]`` is low while the engine of channel ``c`` has a
read-modify-write open, and in every cycle in which a readout read (stage A)
or an arrival clear (stage B) of channel ``c`` uses bank ``b``. It depends on
nothing else, in particular on no input of the request and on no access of
another channel. A request may be withdrawn before it is taken. The ordering
rules are given below.

.. table:: Ordering at a toggle bank

   ===============================================  ===========================================
   Requests                                         Outcome
   ===============================================  ===========================================
   read-modify-write and readout read, one channel  readout first; the caller never targets
                                                    the block being read
   read-modify-write and arrival clear, one         clear first; a request presented from the
   channel                                          cycle in which ``o_evt`` shows the block's
                                                    event follows the block's last clear
   two read-modify-writes to one row                applied in the order taken; the result is
                                                    the XOR of both masks
   accesses of two channels                         independent; each channel's arrays and
                                                    engine serve it alone
   ===============================================  ===========================================

5.1 Service guarantee
---------------------

The flip path's admission check relies on the bound below, which holds for
every channel and bank while the channel's chain runs.

.. table:: Service guarantee of one channel at one toggle bank

   ======  =====  ==================================================================
   Symbol  Value  Meaning
   ======  =====  ==================================================================
   A       2      a request presented continuously is taken within A cycles of the
                  previous take, plus one cycle for every cycle in between in which
                  the channel's own readout or clear uses the bank
   K       2      the channel's own readout and clear accesses of the bank take at
                  most K cycles in any window of W cycles
   W       10     window of the bound on K (in 16 cycles there are at most 4)
   L       3      a taken request is written within L cycles of its take
   ======  =====  ==================================================================

In general, a request presented from cycle ``p`` is taken by cycle
``max(p, t0 + 2) + N``, where ``t0`` is the previous take of the port and
``N`` counts the cycles after ``t0`` in which the channel's own readout or
clear uses the bank.

A follows from the engine. A take at ``t`` reads the row in ``t``, the write
needs one cycle in which its array is free and the next take one cycle in
which the bank is free of the channel's readout and clears. Every cycle lost
on the way is a cycle of such an access.

K and W follow from the arrival rate. Each row costs its bank a readout read
and, one cycle later, a clear, so the accesses of one row are two
consecutive cycles. Rows of one bank are 48 rows apart within a block and 30
rows apart across a block boundary (510 is 10 times 48 plus 30). A tick
carries at most three rows and a channel has at most one tick per cycle, so
two rows of one bank are at least 10 cycles apart. A write therefore waits at
most the two cycles of one row, which gives the bound of 3 cycles.

After a restart the first rows of the new chain can follow the last rows
read by a drain more closely. The bound is not needed there, because the flip
path holds no operation of the channel from its epoch change until decoding
starts two block times later.

6 Assertions
============

The unit checks the following in simulation.

.. table:: Assertions

   =======================  ============================================================
   Assertion                Property
   =======================  ============================================================
   ``a_data_port``          no data array is read and written in one cycle
   ``a_tog_port``           no toggle bank is read and cleared for one channel in one
                            cycle
   ``a_one_port``           each toggle array has at most one access per cycle
   ``a_tog_not_readout``    no toggle write of a channel targets the slot that the
                            channel reads out in the same cycle, in any bank
   ``a_tog_not_cleared``    no toggle write of a channel targets the slot that the
                            channel clears in the same cycle, in any bank
   ``a_rmw_not_cleared``    no row with a read-modify-write open is cleared
   ``a_rmw_done``           a taken read-modify-write is written within three cycles
   ``a_tog_range``          a request names a slot and row of the build
   ``a_rows_in_block``      row indices stay below 510
   ``a_slot_range``         ticks name a slot and a channel of the build
   =======================  ============================================================

7 Verification
==============

The unit is tested with ``asb_syn`` in ``dv/unit/syn/test_syn.py``
(asb_syn unit document, section Verification). The model keeps every row written and every mask
applied, and checks each readout row, data and toggles, against the row
written one window earlier XOR the masks taken since its arrival, including
masks into blocks about to leave, back-to-back requests to one row and
requests that meet readout reads and arrival clears in their bank.

Requests come on every channel and bank at random, and now and then as runs
of 10 to 60 requests presented back to back. Every take is checked against
the service guarantee of section 5.1, counting only the channel's own
accesses, and the run fails if it is late. The run also checks that no
channel's readout and clears take more than two cycles of a bank in any ten
cycles, and that requests were taken in cycles in which another channel read
or cleared the same bank. The test ends by driving the arrival port directly
with rows written without a read, reads without a write and lanes without a
valid row.

The results of the last run are given below (``python -m pytest
dv/unit/syn``, seed 7).

.. table:: Toggle service in the unit test

   ==========================================  =========  ==========
   Figure                                      One        Four
                                               channel    channels
   ==========================================  =========  ==========
   read-modify-writes taken                    9,509      41,212
   takes presented back to back                4,997      22,465
   longest take to take, back to back          4          4
   taken while another channel used the bank   0          2,667
   own access cycles in 10 cycles, worst       2          2
   own access cycles in 16 cycles, worst       4          2
   ==========================================  =========  ==========

8 Resources and timing
======================

The four-channel build was synthesized at full size for the slow ASAP7
corner with the unit constraints (``make synth-units``), with the figures
below.

.. table:: Full-size synthesis

   ==============================  ===================================
   Quantity                        asb_blk_mem
   ==============================  ===================================
   Run time                        163 s on 3 threads
   Cells                           846,891
   Registers                       106,420
   Area, macros included           1,610,385 um2
   Macros                          768 fakeram7_64x256 (1,165,372 um2)
                                   and 120 fakeram7_256x256
                                   (330,226 um2)
   Slack, synthesis estimate       +309 ps
   Slack, netlist read back        +46.1 ps
   ==============================  ===================================

The worst path read back runs from ``i_arr_row`` through the table and the
data address sum into ``a_cls_daddr_r``.

The layout build has one channel, three data banks and three toggle banks,
so it keeps 18 macros (``syn/pnr/asb_blk_mem.f``). It keeps every toggle
request port, about 29,600 pins, so its core is drawn at 25 % utilization.
It was placed and routed at both corners with the unit constraints
(``make pnr-asb_blk_mem``), with the results below.

.. table:: Layout of one channel and three banks of each memory

   ==============================  ===================================
   Quantity                        Value
   ==============================  ===================================
   Cells                           40,413
   Cell area                       5,443 um2
   Macros                          6 fakeram7_256x256 and 12
                                   fakeram7_64x256 (35,431 um2)
   Setup slack, WC / BC            +851.0 ps / +1,314.8 ps
   Hold slack, WC / BC             +21.7 ps / +19.1 ps
   Hold buffers                    1,008
   Unrouted nets, router DRC       0, 0
   Equivalence with the RTL        proved, macros compared at their
                                   pins and an x of the RTL taken as
                                   don't care (``make equiv-asb_blk_mem``)
   ==============================  ===================================
