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
accesses each toggle bank performs masked read-modify-writes for the flip
path.

.. table:: Modules

   =====================  ==============================================================
   Module                 Work
   =====================  ==============================================================
   ``asb_blk_mem``        address decode, data memory, readout selection
   ``asb_blk_mem_tog``    one toggle bank: the arrays of every channel and the
                          read-modify-write engine
   =====================  ==============================================================

2 Organisation
==============

The rows of one tick and of the tick before it are at most six consecutive
rows of one channel. The data memory is therefore banked by row modulo 15, so
the reads of a tick never meet the writes of the tick before on one array,
and because 510 is a multiple of 15 this holds across a block boundary too.
The toggle memory is banked by row modulo 48 as the flip path requires, which
has the same property. Each toggle bank keeps slots 0 to 3 and slots 4 to 6
in separate arrays so that each fits one 64-row macro.

.. table:: Arrays per channel

   ==============  ======  =========================  ====================================
   Memory          Banks   Array (rows x bits)        Address
   ==============  ======  =========================  ====================================
   data            15      238 x 510                  ``34 slot + r / 15``
   toggle          48      44 x 510 and 33 x 510      ``11 (slot mod 4) + hi``,
                                                      ``hi = r / 48``
   ==============  ======  =========================  ====================================

The divisions by 15 and 48 are exact multiply-and-shift forms for row indices
below 512. Since 15 and 48 are multiples of 3, each bank serves one row class
``r mod 3``, and the three rows of a tick are in three different classes. Row
data moves between lanes and banks through the classes: a 3:1 rotation by
the class of the first row, then a selection among the 5 data banks or 16
toggle banks of the class.

3 Arrival and readout
=====================

The stages are counted from the cycle ``t`` in which a tick is presented on
``i_arr_*``.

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

4 Toggle read-modify-write
==========================

Each toggle bank takes one request at a time on ``i_tog_valid`` and
``o_tog_ready``: channel, block slot, ``hi`` (row ``b + 48 hi``) and a 510-bit
mask. The row is read in the cycle of the transfer and written back as row
XOR mask in the next cycle in which the array is free, and the bank is ready
again in the cycle after the write. A bank therefore completes at most one
read-modify-write per two cycles, and two requests to one row are serialized,
the second reading after the first wrote.

``o_tog_ready`` is low while a read-modify-write is open and in every cycle
in which a readout read (stage A) or an arrival clear (stage B) uses the bank
for any channel. It depends on no input of the request. A request may be
withdrawn before it is taken. The ordering rules are given below.

.. table:: Ordering at a toggle bank

   ==========================================  =========================================
   Requests                                    Outcome
   ==========================================  =========================================
   read-modify-write and readout read          readout first; the caller never targets
                                               the block being read
   read-modify-write and arrival clear         clear first; a request presented from the
                                               cycle in which ``o_evt`` shows the block's
                                               event follows the block's last clear
   two read-modify-writes to one row           applied in the order taken; the result is
                                               the XOR of both masks
   ==========================================  =========================================

5 Assertions
============

The unit checks the following in simulation.

.. table:: Assertions

   ===================  ================================================================
   Assertion            Property
   ===================  ================================================================
   ``a_data_port``      no data array is read and written in one cycle
   ``a_tog_port``       no toggle bank is read and cleared for one channel in one cycle
   ``a_one_port``       each toggle array has at most one access per cycle
   ``a_rmw_done``       a taken read-modify-write is written within four cycles
   ``a_tog_range``      a request names a channel, slot and row of the build
   ``a_rows_in_block``  row indices stay below 510
   ``a_slot_range``     ticks name a slot and a channel of the build
   ===================  ================================================================

6 Verification
==============

The unit is tested with ``asb_syn`` in ``dv/unit/syn/test_syn.py`` (see the
``asb_syn`` unit document). The model keeps every row written and every mask
applied, and checks each readout row, data and toggles, against the row
written one window earlier XOR the masks taken since its arrival, including
masks into blocks about to leave, back-to-back requests to one row and
requests that meet readout reads and arrival clears in their bank. The test
ends by driving the arrival port directly with rows written without a read,
reads without a write and lanes without a valid row.
