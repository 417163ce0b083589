.. ============================================================================
.. specification.rst : Assabet-PAS shaping code, frames and timing
.. ============================================================================

#########################
Assabet-PAS Specification
#########################

1 Design
========

Assabet-PAS is a probabilistic amplitude shaping block for DP-16QAM. Its
transmit path holds a constant-composition distribution matcher, which turns
uniform client bits into amplitude bits with a set number of ones per
block, and its receive path holds the dematcher, which turns them back. In
a shaped transmitter the block sits between the client framer and the FEC
encoder, and on the receive side after the FEC decoder. Each real dimension
of a 16QAM symbol carries one sign bit and one amplitude bit, and only the
amplitude bits pass through this block. A one selects amplitude 3 and a zero
amplitude 1.

Both paths carry one group of ``GROUP_BITS`` = 640 amplitude bits per cycle
of the 400 MHz core clock, which is the amplitude load of 160 symbols per
cycle. The block has its own top level (``asb_pas_top``), registers and
clocks, and needs no other part of Assabet-FEC. Ports, registers and resets
are given in the Assabet-PAS Interface document.

The build parameters are listed below.

.. table:: Build parameters

   ===============  =======  =========================================================
   Parameter        Default  Meaning
   ===============  =======  =========================================================
   ``N``            128      amplitude bits per block, even, 2 to 128
   ``GROUP_BITS``   640      amplitude bits per beat, a multiple of ``N`` and of 8
   ``L``            5        blocks per group, ``GROUP_BITS / N``
   ``FIFO_DEPTH``   320      groups held by each output FIFO, ``2 N + 64``
   ===============  =======  =========================================================

2 Shaping code
==============

2.1 Blocks and weight
---------------------

A block is ``N`` amplitude bits, numbered 0 to ``N - 1``. Its value is the
unsigned number with bit ``p`` at weight ``2^p``. In shaped mode every block
holds exactly ``w`` ones, where the weight ``w`` is a register from 1 to
``N / 2``. The ones then have probability ``w / N``.

Each shaped block carries an index of ``k = floor(log2 C(N, w))`` bits. The
block of index ``I`` is the block of weight ``w`` whose rank is ``I``, where
the rank of a block is the number of weight-``w`` blocks of lower value.
Index 0 is therefore the block with ones at positions 0 to ``w - 1``.

2.2 Matching
------------

The matcher finds the block of index ``I`` one position at a time, from
``p = N - 1`` down to 0, with a remaining weight ``j`` that starts at ``w``:

1. If ``I >= C(p, j)``, bit ``p`` is 1, ``I`` becomes ``I - C(p, j)`` and
   ``j`` becomes ``j - 1``.
2. Otherwise bit ``p`` is 0.

``C(p, j)`` is zero for ``j > p``. For every ``I`` below ``C(N, w)`` the
result has weight ``w``, and ``I`` ends at zero. Every index of ``k`` bits
is below ``C(N, w)``, so every index gives a valid block.

2.3 Dematching
--------------

The dematcher computes the rank of a received block with the same
coefficients. From ``p = N - 1`` down to 0, with ``j`` starting at ``w``,
every one at position ``p`` adds ``C(p, j)`` to the rank and lowers ``j`` by
one. The rank of a valid block is below ``C(N, w)``, which is at most
``C(128, 64) < 2^125``.

A shaped block is checked in the order below.

.. table:: Receive block checks

   ==============  ====================================  ==========================
   Result          Condition                             Output bits
   ==============  ====================================  ==========================
   invalid         the number of ones differs from w     ``k`` zero bits
   out of range    weight w and rank ``>= 2^k``          ``k`` zero bits
   valid           weight w and rank ``< 2^k``           the low ``k`` bits of the
                                                         rank
   ==============  ====================================  ==========================

An out-of-range block can only come from line errors, because the matcher
never sends a rank of ``2^k`` or more.

2.4 Bypass
----------

In bypass mode ``k = N``, and each block is its index, bit for bit. The
receive checks do not apply in bypass. Bypass blocks pass through the same
pipeline stages as shaped blocks, so the latency is the same in both modes
and frames of the two modes never change order.

2.5 Input bits and rate loss
----------------------------

The number of input bits per block and its loss against the binary entropy
``H(w / N)``, in bits per amplitude bit, are given below for ``N = 128``.
The loss lies between 0.011 and 0.038 bit, and is 0.030 bit on average
over the weights.

.. include:: k_table.rst

3 Bit order
===========

3.1 Client stream
-----------------

The client side of both paths is a stream of 640-bit beats. Bit ``b`` of a
packet is bit ``b mod 640`` of TDATA in beat ``floor(b / 640)`` of the
packet, counted from 0. Byte ``i`` of a beat is TDATA bits ``8 i + 7`` to
``8 i``, and TKEEP bit ``i`` marks it.

3.2 Groups and indices
----------------------

A frame of ``m`` groups carries ``L m k`` client bits. Group ``g`` of the
frame holds client bits ``L k g`` to ``L k (g + 1) - 1``, and index ``j``
(0 to ``L - 1``) of the group holds the ``k`` bits that start at client bit
``L k g + k j``. The first of these bits is bit 0 of the index. Bypass is
the same rule with ``k = N``.

3.3 Amplitude stream
--------------------

The amplitude side of both paths carries one group per beat. Block ``j`` of
the group is TDATA bits ``N j + N - 1`` to ``N j``, and bit ``p`` of the
block is TDATA bit ``N j + p``.

4 Frames
========

4.1 Lengths
-----------

Each path works on frames of ``m`` groups, where ``m`` is the path's
FRAME_GROUPS register (1 to 4,095). The frame lengths of one frame are given
below, with 80 bytes per beat at the default ``GROUP_BITS``.

.. table:: Frame lengths

   ================================  ==============================================
   Stream                            Length of one frame
   ================================  ==============================================
   transmit client input             ``B = ceil(L m k / 8)`` bytes, one packet
   transmit amplitude output         ``m`` beats, TLAST on the last
   receive amplitude input           ``m`` beats, one packet
   receive client output             ``ceil(L q k / 8)`` bytes for ``q`` groups
                                     received, one packet
   ================================  ==============================================

The bits past ``L m k`` in the last byte of a transmit packet are ignored.
The same bits of a receive output packet are zero, and so are the bytes of
its last beat that TKEEP does not mark.

A packet's byte count is ``GROUP_BITS / 8`` for every beat before its TLAST
beat, plus the number of TKEEP bits set in its TLAST beat. TKEEP is taken
as all ones on the other beats. The TKEEP bits of a TLAST beat must be a
run of ones from byte 0, at least one byte long.

4.2 Configuration
-----------------

Each path takes its mode, ``w``, ``k`` and ``m`` from its registers at the
first beat of every frame, and keeps them for the whole frame. A register
written in mid-frame takes effect at the next frame of that path, so a
frame never mixes two settings. The first beat of a frame is the first beat
accepted after the end of the previous frame, or after a reset.

A path whose ENABLE bit is clear starts no frame, so its input TREADY is
low between frames. A frame already started runs to its end, including the
drain of a long packet. ENABLE is clear after a core reset, so a beat
presented in the first cycle after the reset is taken once ENABLE is
written.

4.3 Length errors
-----------------

A transmit packet whose byte count differs from ``B`` is a length error.

* A short packet ends the input of the frame at its TLAST beat. The rest of
  the frame is filled with zero bits, and the frame still leaves as ``m``
  beats.
* A long packet completes the frame at the beat that brings byte ``B``.
  The bytes of that beat past byte ``B`` are ignored, and every later beat
  up to TLAST is accepted and dropped.

A receive packet whose number of beats differs from ``m`` is a length
error.

* A short packet ends the frame at its TLAST beat, so the output packet
  holds the ``q < m`` groups received.
* A long packet completes the frame at beat ``m``, and every later beat up
  to TLAST is accepted and dropped.

Each length error is counted once per packet and raises its interrupt
event. On transmit it sets TUSER on the TLAST beat of the frame's output,
and on receive it sets TUSER[1] on the TLAST beat of the frame's output.
The next packet starts a new frame in both cases.

5 Transmit path
===============

The transmit path cuts ``L`` indices of ``k`` bits per group from the
client stream, maps each to a block and sends the group as one amplitude
beat. A group is issued into the matcher only when a place in the output
FIFO is reserved for it, so backpressure on the output stops intake and
never the matcher pipeline. The FIFO holds ``FIFO_DEPTH`` groups, more than
the pipeline and its credit loop, and TREADY held low for any time neither
hangs the path nor loses a bit.

With the input keeping up and TREADY held high, the path issues and sends
one group per cycle with no bubble, also across frames and across changes
of mode, ``w`` and ``m``.

6 Receive path
==============

The receive path splits each amplitude beat into ``L`` blocks, dematches
each and packs the ``L k`` bits of every group into the client stream. A
beat is issued in the cycle in which it is accepted. Credits count groups,
and each entry of the receive FIFO holds the bits and flags of one group, so
backpressure stops intake and never the pipeline.

The TUSER bit of an amplitude input beat marks data that the FEC decoder
could not correct. Its blocks are dematched as usual and counted as
flagged. The client output carries two TUSER bits:

* TUSER[0] is set on every beat that holds a bit of an invalid, out-of-range
  or flagged block.
* TUSER[1] is set on the TLAST beat of a frame that held such a block, had a
  length error or was completed by a soft reset, and is clear on every
  other beat.

The output packs the groups of a frame without gaps, from bit 0 of the
packet. A group adds at most 640 bits, and the TLAST beat of a frame can
follow a full beat of the same group. Each FIFO entry leaves in one cycle,
so the output also runs at one group per cycle with TREADY held high.

7 Soft reset
============

Each path has a SOFT_RESET bit. A soft reset must leave the output stream
legal, because it is not the AXI4-Stream reset. In every cycle in which the
bit is set, the path's input TREADY is low. A frame in progress, which is a
frame with at least one group issued and its last group not yet issued, is
then completed with fill groups:

* on transmit, blocks of index 0 (ones at positions 0 to ``w - 1``, or zero
  blocks in bypass), with TUSER set on the TLAST beat;
* on receive, groups of zero client bits, with TUSER[1] set on the TLAST
  beat.

Input data held for groups not yet issued is dropped. A beat already
presented at an output is held until its handshake, and the frames already
issued leave as usual. Once every issued group has left the output, the
path is cleared: its frame state, gearbox and any drain of a long packet
are dropped, the status bit of the path is set and the RESET_DONE interrupt
event is raised. The path stays cleared while SOFT_RESET is set. Once the
bit is clear and the path has been cleared, the status bit clears and the
next beat accepted starts a new frame. A packet cut by the soft reset is
not resumed, so its source must start a new packet.

8 Latency and throughput
========================

The latencies of both paths are constant and are the same in bypass. They
are given below in core cycles. A latency ``d`` counts the clock edges from
the handshake edge ``t`` of the input beat to the first edge ``t + d`` at
which the output beat is sampled with TVALID high, so a beat loaded into an
output register at the handshake edge has ``d = 1``.

.. table:: Path latencies

   ==========  =========  ==============================================================
   Path        Cycles     From and to
   ==========  =========  ==============================================================
   transmit    2 N + 7    handshake of the first input beat of a frame, on an idle path,
               (263)      to the first output beat of the frame
   receive     2 N + 8    handshake of the input beat of the last group that a client
               (264)      beat holds bits of, to that client beat
   ==========  =========  ==============================================================

While TREADY is held high, each later group of a transmit frame leaves one
cycle after the group before it, as long as the input keeps up.

A receive client beat leaves at the receive latency, or one cycle after the
client beat before it where that is later. The second case arises only
after a trailing TLAST beat, which follows a full beat of the same group: a
frame whose first beat is due in the same cycle (a bypass frame that follows
at once) leaves one cycle late, and so do the beats behind it until the
input pauses or a shaped group leaves a free cycle. The input never stops
for it.

Inside a path, the matcher gives its block ``2 N`` cycles after its index
and the dematcher its bits ``2 N + 1`` cycles after its block, on the same
count. The transmit intake drives index bits ``k`` to ``N - 1`` of every
shaped lane to zero, and the dematcher drives the same bits of its output
to zero.
