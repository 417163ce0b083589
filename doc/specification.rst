.. ============================================================================
.. specification.rst : Assabet-FEC functional specification
.. ============================================================================

##############################
Assabet-FEC Specification
##############################

1 Design
========

Assabet-FEC is the forward error correction and framing subsystem of a 400G
coherent DSP. It sits between carrier recovery and the client mapper. The
line carries 160 dual-polarization 16QAM symbols per cycle at 400 MHz, which
is 64 GBd and 1,280 coded bits per cycle. The inner code is a soft-decision
extended Hamming (128,119) code. The outer code is a staircase code whose
components are triple-error-correcting BCH(1020,990) codes over GF(2^10). The
net rate after both codes is 448 Gb/s.

The line is shared by up to four client channels, time-sliced per cycle by a
calendar. Every channel carries its own superframe and its own staircase
chain. The receive path decodes each channel in the syndrome domain over a
window of six blocks, with a pool of 48 component decoders shared by all
channels. The transmit path builds the same line format from client data.

The ports and registers are given in the Assabet-FEC Interface document.
The decoding rules below fix the output bit for bit.

2 Numbers
=========

The figures below follow from the codes and the line rate.

.. table:: Fixed figures

   ================================  =========================================
   Quantity                          Value
   ================================  =========================================
   Coded bits per cycle              1,280 (160 symbols of 8 bits)
   Hamming codewords per cycle       10
   Information bits per cycle        1,190
   Staircase row                     510 bits, 480 information and 30 parity
   Staircase block                   510 rows
   Row group                         7 rows, carried by 3 channel cycles
   Superframe                        7 blocks, 3,570 rows, 1,530 channel cycles
   Superframe overhead               128 bits (marker and descriptor)
   Client bits per superframe        1,713,472
   Block time                        218 4/7 channel cycles
   ================================  =========================================

A channel cycle (also called a tick) is a valid line cycle whose calendar
slot belongs to the channel.

3 Line format
=============

3.1 Bit order on the symbol bus
-------------------------------

Bit ``b`` (0 to 1,279) of a line cycle is carried by symbol ``s = b / 8``,
field ``k = b % 8``, as listed below. Within an axis, label bit 0 is the sign
bit and label bit 1 selects the outer or inner level.

.. table:: Bits of a symbol

   ===  ============  ===  ============
   k    Field         k    Field
   ===  ============  ===  ============
   0    XI label 0    4    YI label 0
   1    XI label 1    5    YI label 1
   2    XQ label 0    6    YQ label 0
   3    XQ label 1    7    YQ label 1
   ===  ============  ===  ============

Each axis uses Gray labels on four levels. The transmitter drives the levels
given below as signed 8-bit samples, and the demapper assumes the same grid.

.. table:: Gray 16QAM labels per axis

   ==============  ===============  ================
   Label (0, 1)    Level            Sample value
   ==============  ===============  ================
   (0, 0)          +3               +96
   (0, 1)          +1               +32
   (1, 1)          -1               -32
   (1, 0)          -3               -96
   ==============  ===============  ================

Hamming word ``l`` (0 to 9) of a cycle occupies line bits ``128 l`` to
``128 l + 127``. Word bit ``t`` is line bit ``128 l + t``.

3.2 Inner code
--------------

The inner code is the extended Hamming (128,119) code, shortened from
Hamming (255,247) with an overall parity bit. Word bits 0 to 118 carry
information, bits 119 to 126 the Hamming parity and bit 127 the overall even
parity. Each bit ``t`` has an 8-bit parity-check column ``h(t)``:

* For an information bit ``j``, ``h(j)`` is the ``j``-th value, counting
  from 0, in the increasing list of 8-bit values with two or more ones
  (3, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 17, and so on up to 126).
* For parity bit ``119 + i``, ``h`` is the unit vector with bit ``i`` set.

The Hamming syndrome of a word ``z`` is the XOR of ``h(t)`` over the bits set
in ``z`` among bits 0 to 126, and the parity check is the XOR of all 128
bits. Every column is distinct and nonzero, so a single error is located.
Two errors give a nonzero syndrome with even overall parity, so they are
detected. The minimum distance is therefore 4.

SEC-DED decoding of a word ``z`` gives either a valid word or a failure, as
listed below.

.. table:: SEC-DED decoding

   ==================  ==============  ============================================
   Syndrome            Overall parity  Result
   ==================  ==============  ============================================
   zero                even            ``z``
   zero                odd             ``z`` with bit 127 inverted
   unit vector e(i)    odd             ``z`` with bit 119 + i inverted
   equal to h(j)       odd             ``z`` with bit j inverted
   any other           odd             failure
   nonzero             even            failure
   ==================  ==============  ============================================

3.3 Row group interleaver
-------------------------

Three consecutive channel cycles with ``sf_pos`` equal to ``3g``, ``3g+1``
and ``3g+2`` form row group ``g`` (0 to 509 in a superframe). They carry 30
Hamming words, numbered ``w = 10 c + l`` for cycle ``c`` of the group and
word ``l`` of the cycle, and their 3,570 information bits are the seven rows
``7g`` to ``7g+6`` of the superframe. Information bit ``j`` of word ``w``
carries group position ``p = 30 j + w``. A position below 3,360 is
information column ``p % 480`` of row ``p / 480`` of the group. A position
``p`` of 3,360 or more is parity column ``480 + (p - 3360) % 30`` of row
``(p - 3360) / 30``.

Every word thus spreads 16 information bits and one parity bit over each of
the seven rows, so an inner decoding error adds at most a few bits to any
one staircase row. The interleaver is a fixed wiring and costs a double
buffer of one row group per channel at each end.

3.4 Superframe and overhead
---------------------------

Superframe row ``R`` (0 to 3,569) is row ``R % 510`` of block ``R / 510``.
The overhead is 128 information bits in rows 0 to 3 of block 0, at
information columns ``30 m`` and ``30 m + 1`` for ``m`` from 0 to 15. By the
interleaver these are bits 0 to 63 of words 0 and 1 of the first cycle of
the superframe. The marker is bit ``j`` of word 0 and the descriptor is bit
``j`` of word 1, for ``j`` from 0 to 63, so both appear uncoded in symbols 0
to 7 and 16 to 23 of that cycle.

* The marker is the constant ``3B5F9C06A1E472D8`` (hexadecimal), bit ``j``
  being bit ``j`` of the constant.
* Descriptor bit ``d`` carries field ``f = d % 8``. Fields 0 and 1 are bits
  0 and 1 of the channel map, fields 2 and 3 are bits 0 and 1 of the channel
  number, and fields 4 to 7 are the inverses of fields 0 to 3.

A receiver decodes each of the four descriptor bits by a vote of its 16
copies (8 direct, 8 inverted). Nine or more votes decide the bit, and a tie
makes the descriptor invalid.

Overhead bits are written at the framer, are not scrambled and are removed
by the egress. All other information bits are client data. The client bit
stream of a channel fills the information columns of each row in increasing
order, row by row, skipping overhead positions.

3.5 Scrambler
-------------

Every client bit is scrambled before staircase encoding. The scrambler
sequence of superframe row ``R`` is the 480 output bits of a Fibonacci
generator of x^31 + x^28 + 1 with a 31-bit state ``s``, started at
``s = {7'h55, R[11:0], 12'hA5C}``. At each step the output is ``s[30] ^
s[27]``, and ``s`` becomes ``{s[29:0], output}``. Output ``k`` (from 0) is
XORed onto information column ``k``. Overhead columns are left clear. Every
row therefore starts from a state that depends only on its place in the
superframe, so an idle client or a client sending constant bytes still
gives a random-looking line. The same generator makes the transmit fill of
section 6.1.

3.6 Staircase code
------------------

Blocks ``B(j)`` of 510 by 510 bits are numbered per channel from a restart.
Group ``G(j)`` is the 510 codewords formed by the rows of
``[B(j-1) transposed | B(j)]``. Codeword ``c`` of ``G(j)`` holds bit
``B(j-1)[i][c]`` at bit index ``i`` for ``i`` below 510, and bit
``B(j)[c][i-510]`` at bit index ``i`` from 510 to 1,019. Bit index ``i``
stands for the polynomial term ``x^(1019 - i)``, so the 30 parity bits of
row ``c`` of ``B(j)`` (columns 480 to 509) are the coefficients of
``x^29`` down to ``x^0``.

The field GF(2^10) is built on the primitive polynomial x^10 + x^3 + 1 with
``alpha`` a root. The generator is ``g(x) = m1(x) m3(x) m5(x)``, the product
of the minimal polynomials of ``alpha``, ``alpha^3`` and ``alpha^5``:
``g(x) = 0x50A91113`` in hexadecimal, bit ``k`` being the coefficient of
``x^k``. It is BCH(1023,993) shortened by three. The parity of row ``c`` of
``B(j)`` is the remainder of ``x^30 m(x)`` divided by ``g(x)``, where
``m(x)`` holds the 990 information bits of codeword ``c``.

The syndrome of a codeword is ``S = {S5, S3, S1}`` with ``Sk`` the sum over
its set bits of ``alpha^(k (1019 - i))``. The position syndrome ``P(i)`` is
the syndrome of a single one at bit index ``i``.

3.7 Channel maps and calendar
-----------------------------

The calendar has four slots. The channel map assigns each slot to a channel
as listed below, and the weight of a channel is its number of slots.

.. table:: Channel maps

   =====  ===============  ======  ======  ======  ======  ==========
   Code   Map              Slot 0  Slot 1  Slot 2  Slot 3  Weights
   =====  ===============  ======  ======  ======  ======  ==========
   0      1x400G           0       0       0       0       4
   1      2x200G           0       1       0       1       2, 2
   2      1x200G+2x100G    0       1       0       2       2, 1, 1
   3      4x100G           0       1       2       3       1, 1, 1, 1
   =====  ===============  ======  ======  ======  ======  ==========

The receive calendar advances on every valid receive cycle, and the transmit
calendar on every accepted transmit cycle. The transmit calendar is at slot
0 in the first accepted cycle after the core reset, and a map change does
not move it. A channel of weight 1 or 2 starts every superframe in its
lowest slot. In 1x400G, 1,530 is not a multiple of 4, so superframes start
in slots 0 and 2 in turn.

4 Receive front end
===================

4.1 Demapper
------------

For each axis sample ``v`` (signed, -128 to 127) the demapper forms the
max-log metrics of the two label bits, in sample units:

* ``f0 = v`` if ``|v| <= 64``, else ``2 v - 64 sign(v)``
* ``f1 = |v| - 64``

Each metric is scaled by the scale register of its polarization (X for XI
and XQ, Y for YI and YQ, unsigned 8 bits) and quantized with rounding half
away from zero and saturation:

``LLR = sign(f) min(15, (|f| scale + 128) >> 8)``

An LLR is a 5-bit two's complement value from -15 to +15. A positive LLR
favours a 0 bit. The hard decision of an LLR is 1 when it is negative.

4.2 Frame alignment
-------------------

The aligner works on the hard decisions of the LLRs. While every channel
is in HUNT, it compares the marker with the 64 hard decisions starting at each
of the 160 symbol offsets of every cycle, including offsets whose 24
symbols of marker and descriptor run into the next cycle. A candidate
matches when at most ``SYNC.THR`` of the 64 bits differ and its descriptor
is valid, names the configured map and names a channel of that map. A match
that names a channel in receive soft reset is ignored. The first remaining
match (lowest offset) fixes the rotation, and its cycle becomes the first
slot of the named channel. In 1x400G the phase of the calendar is not
checked.

Once any channel leaves HUNT the rotation and the calendar phase are held,
and each channel that is in HUNT checks for its marker only at symbol 0
of its own cycles.

Each channel has its own lock machine, whose transitions are given below.

.. table:: Lock machine

   ========  ===================================  ==================================
   State     Event                                Next
   ========  ===================================  ==================================
   HUNT      marker match, ``SYNC.LOCK`` above 1  PRESYNC, count 1
   HUNT      marker match, ``SYNC.LOCK`` of 1     LOCKED
   PRESYNC   match at the next superframe start   count + 1, LOCKED at ``SYNC.LOCK``
   PRESYNC   miss at the next superframe start    HUNT
   LOCKED    match                                miss count cleared
   LOCKED    miss                                 miss count + 1, HUNT at ``SYNC.UNLOCK``
   any       receive soft reset                   HUNT
   ========  ===================================  ==================================

The chain of a channel restarts at the superframe whose marker completes
the lock count. Every cycle of that superframe and after is tagged live,
with the position ``sf_pos`` counting 0 to 1,529 through the superframe.
The channel position keeps counting through loss of frame and hunt, so that
the block in delivery can finish. Each channel has a 4-bit epoch that
advances at loss of frame, at the rising edge of its receive soft reset and
at a restart. A ``SYNC.LOCK`` or ``SYNC.UNLOCK`` of 0 counts as 1.

4.3 Chase decoder
-----------------

Each of the ten words of a cycle is decoded from its 128 LLRs.

1. The hard decision ``y`` and the reliability ``r(t) = |LLR(t)|`` are formed.
2. The four least reliable positions are taken in order of increasing
   reliability, ties going to the lower bit index: ``q0`` (least reliable)
   to ``q3``.
3. Test pattern ``k`` (0 to 15) is ``y`` with bit ``q(i)`` inverted for
   every set bit ``i`` of ``k``. Each test pattern is SEC-DED decoded
   (section 3.2).
4. The metric of a valid candidate is the sum of ``r(t)`` over the bits in
   which it differs from ``y``.
5. The candidate of least metric wins, ties going to the lower ``k``. When
   every pattern fails, the output is ``y``.

The decoder outputs information bits 0 to 118 of the chosen word and the
number of its 128 bits that differ from ``y`` (0 to 5). Without Chase, only
pattern 0 is decoded, with the same failure rule.

5 Staircase decoder
===================

5.1 Window
----------

For a channel whose newest complete block is ``B(n)``, the data memory
holds ``B(n-5)`` to ``B(n)`` and the arriving block ``B(n+1)`` in seven
block slots. Block ``B(j)`` is held in slot ``j % 7``, which is its block
index in the superframe because every restart is at a superframe start. The
exiting block ``B(n-6)`` shares its slot with ``B(n+1)``.

Syndromes of groups ``G(n-5)`` to ``G(n+1)`` are held in seven group slots,
``G(j)`` in slot ``j % 7``. The column parts of ``B(n+1)`` accumulate in a
separate accumulator for ``G(n+2)``. The roles of the group slots, named by
their distance from the index ``a`` of the arriving block, are listed below.

.. table:: Group roles

   =========  ==============  ==================  =========================================
   Role       Group           Slot                Use
   =========  ==============  ==================  =========================================
   FIN        G(n+1)          a                   row syndromes added as B(n+1) arrives
   G5         G(n)            a - 1               newest window group
   G4 to G2   G(n-1)..G(n-3)  a - 2 to a - 4      window groups
   G1         G(n-4)          a - 5               tail group
   FROZEN     G(n-5)          a - 6               updated by crossings, never decoded
   =========  ==============  ==================  =========================================

5.2 Arrival
-----------

Row emission follows the tick of the channel. At each tick the emitter takes
the oldest rows not yet emitted whose row group is complete, at most three,
and never rows of two blocks. A row group is complete at the tick of its
third cycle. The schedule depends only on ``sf_pos``.

For each emitted row ``r`` of ``B(n+1)``:

* The row is read from its slot for readout (it holds row ``r`` of the
  exiting block), then the new row is written and its toggle row cleared.
  The read and the clear use the channel's own toggle arrays, so they delay
  only that channel's toggles.
* Its own syndrome is added to codeword ``r`` of the finishing group.
* ``P(r)`` is added to codeword ``c`` of the accumulator for every set
  column ``c``.

The block event of ``B(n+1)`` follows the tick that emits its row 509. At
the event the steps below are taken.

1. The uncorrectable flag of the exiting block ``B(n-5)`` is the OR of the
   nonzero flags of the FROZEN and G1 groups.
2. The FROZEN slot is loaded with the accumulator, which becomes the
   finishing group of the next block, and the accumulator is cleared.
3. ``a`` advances, so every role moves one slot.

Syndromes are never recomputed after arrival. On a restart every group slot
and the accumulator of the channel are cleared. Group ``G(0)`` after a
restart lacks the columns of its missing predecessor and is never decoded.
Blocks ``B(0)`` and ``B(1)`` after a restart are read out but not
delivered, so the first delivered block is ``B(2)``.

5.3 Decode program
------------------

Between two block events each channel runs one program of three passes.
Each pass visits G1, G3, G5, G2, G4 in that order and skips a group that is
not decodable (``G(0)`` or a group older than the restart). A group decode
takes a snapshot of the nonzero flags of the group when it starts and
issues every codeword whose flag is set. Lane ``l`` of the pool takes the
codewords ``c`` with ``c % 48 = l`` in increasing order, one per issue
cycle, so a group decode lasts as many issue cycles as the largest count
over the lanes, at most 11. A group with no nonzero codeword takes no
cycle.

A group decode of a channel may start only when all of the following hold
for that channel:

* No issue cycle of the same group or of an adjacent group is in the pool
  or in the flip path before its own clears are applied.
* No crossing update into the group is pending.
* No crossing update is pending into the group whose zero flags it
  snapshots (FROZEN for G1, G1 for G2).

A decode is accepted when the decoder finds one to three errors at
distinct bit indices below 1,020 and the number of roots equals the degree
of the locator. A single error (``S3 = S1^3``) is accepted only when also
``S5 = S1^5``. Otherwise it is a failure and nothing changes. An accepted
decode of G1 is rejected when one of its bits below index 510 crosses into
a FROZEN codeword whose syndrome was zero when the group decode started.
The same rule holds for G2 against G1. A rejected decode changes nothing.
Every other accepted decode clears its own syndrome and sends one flip per
error.

A flip at bit index ``i`` of codeword ``c`` of ``G(j)`` acts as follows.

* For ``i`` from 510 it toggles bit ``i - 510`` of row ``c`` of ``B(j)``
  and adds ``P(c)`` to codeword ``i - 510`` of ``G(j+1)``.
* For ``i`` below 510 it toggles bit ``c`` of row ``i`` of ``B(j-1)`` and
  adds ``P(510 + c)`` to codeword ``i`` of ``G(j-1)``.

The outcome of a program depends only on the channel's own syndromes, so
lending and the timing of other channels never change what a channel
decodes.

5.4 Deadline and abandonment
----------------------------

Every toggle must land before its block is read out, and every crossing
update before the uncorrectable flag of its group is taken. A toggle into
the block slot at distance ``d`` from the arriving block is due at block
event ``E(7 - d)``, and an update into the group slot at distance ``d`` at
``E(max(1, 6 - d))``, where E1 is the next event of the channel. A G1 decode
thus toggles the exiting block and updates FROZEN by E1.

The flip path admits the pool result of each issue cycle only when every
operation it makes can land before its deadline at the channel's own
service rate (flip unit document, section Admission), and rejects it whole
otherwise: no clear, no toggle and no update. The codewords of a rejected
result are counted as late rejections and raise an interrupt. With ``T``
ticks to the next event shown by the syndrome store, a channel of weight
``w`` is taken to have ``(T - 1 + 218 (k - 1)) × 4 / w - 9`` cycles left to
event ``E(k)``, counted from the decision. An operation due at a later event
than ``E(3)`` is checked against ``E(3)``. The scheduler places no deadline
on the start of a decode.

A program that has not finished at the block event is abandoned there and
counted. Both late rejection and abandonment raise an interrupt, and a run
in which either happens is not expected to match the reference model.

5.5 Epochs and generations
--------------------------

Every issue carries the channel epoch and the channel's superframe count
and arriving block index at issue. An operation whose epoch differs from
the channel's current epoch, or whose target slot has been recycled since
its issue, is discarded and counted. A recycled slot also fires an
assertion, because in normal operation only an epoch change discards
anything.

Every discard counts one in the channel's stale count. A pool result that
is discarded whole before its admission decision counts one, and so does
every toggle and every crossing update of an admitted result that is
discarded before it lands. An epoch change discards at once the channel's
results in the admission stages and the operations in its records, queues
and output registers, and all of them are counted together. The own clears
of a result decided in the cycle before the change are withheld with it and
are not counted.

5.6 Pool
--------

The pool has 48 lanes, each accepting one codeword per cycle with a fixed
latency and no stall. A lane derives ``S2``, ``S4`` and ``S6`` from ``S1``
and ``S3``, solves the locator of degree up to three in closed form
(Peterson), finds the roots of the cubic by a change of variable and
constant tables, and checks the positions.

5.7 Flip path
-------------

Each accepted decode makes a toggle and a crossing update per error, and
the own clear. Toggles of one issue cycle into one row become one masked
read-modify-write, and crossing updates of one issue cycle into one
codeword become one XOR-combined update. The toggle memory has 48 banks by
row modulo 48, and the syndrome store 48 banks by codeword modulo 48.
Syndrome updates and toggles travel in separate per-bank queues. Each
channel has its own update port at every syndrome bank, which applies one
update per cycle and never waits. Each channel also has its own
read-modify-write engine at every toggle bank, working on its own arrays,
which completes one read-modify-write per two cycles with the channel's own
readout and arrival clears first. A channel's readout and clears take at
most two cycles of a toggle bank in any ten, and nothing at the memories is
shared or lent between channels.

The flip path is partitioned per channel and nothing in it is lent. Each
channel has its own share of the result space and of every queue, reserved
when its codewords issue, its own update port at every syndrome bank and its
own toggle request port at every toggle bank. The merge engine serves
channel ``c`` only in the pool cycles ``t`` whose calendar slot ``t % 4``
belongs to ``c``. A full share stops only that channel's issue. No admitted
operation is ever dropped. An epoch change flushes the channel's partition
at once, and ``o_idle`` of the flip path shows when a channel holds nothing
in it or in the pool.

5.8 Scheduler
-------------

Pool cycle ``t`` belongs to the channel of calendar slot ``t % 4``. The
owner issues if it can. Otherwise the cycle goes by deficit round robin,
with quanta equal to the weights, to a channel whose program is unfinished,
whose current group still has codewords to issue and whose issue rule and
share allow it. The scheduler counts used, lent and borrowed cycles per
channel. Without the multi-channel scheduler there is one channel and no
lending.

The scheduler applies no deadline of its own. A tail decode may start at any
time before the block event, and the flip path's admission check rejects
every record whose operations cannot land before their deadlines.

5.9 Readout and egress
----------------------

The exiting block is read row by row as the arriving block replaces it,
data XOR toggles, and the 30 parity columns are dropped. The egress removes
the overhead, descrambles, and packs the client bits of each block into
1,280-bit beats, one packet per block. Bit ``q`` of a packet is bit ``q %
1280`` of beat ``q / 1280``. A packet holds 244,800 bits (192 beats, 40
bytes in the last) or, for block 0, 244,672 bits (192 beats, 24 bytes in
the last). Each channel has a staging buffer of four beats, and its beats
are launched only at its own ticks, at most one per tick, so that its
latency depends on its own block events alone. A shared output FIFO of 64
beats absorbs back-pressure, and one of its entries is kept for each channel
to hold a closing beat. When a packet would overflow the FIFO, the rest of
that packet is dropped, the packet is closed by a beat with TLAST and TUSER
set, TKEEP clear and zero data, and the drop is counted. A packet none of
whose beats has entered the FIFO when it meets a full FIFO is dropped whole,
with no beat, and counted the same way. The client then finds the missing
block in ``EGR_DROP``, not in the stream.

6 Transmit path
===============

The transmit path takes one client stream whose TDEST selects the channel.
Null bytes are dropped and TLAST is ignored, so each channel's input is a
byte stream. Byte ``i`` of TDATA carries client bits ``8i`` to ``8i+7``, low
bit first, and the egress packs them the same way. The buffer of channel 0
holds 10 beats, that of channel 1 holds 9 and those of channels 2 and 3
hold 8. TREADY follows the space of the addressed channel, and a sideband
(``o_tx_space``) shows the space of every channel. When the framer builds a
row and fewer bytes are buffered than the row takes (60, or 56 in an
overhead row), the whole row gets zero client bytes and the buffered bytes
wait for the next row. The framer of channel 0 builds up to three rows a
cycle, that of channel 1 two and those of channels 2 and 3 one, never across
a row group or a block. An underrun is counted once for each such cycle with
a zero-filled row, from the cycle that builds the channel's first row with
client bytes since the core reset or its transmit soft reset. The zero
bytes are scrambled like any other client bytes. A beat for a channel in
transmit soft reset or absent from the map is accepted, discarded and
counted.

Per channel the framer inserts the overhead, the scrambler runs, and the
staircase encoder forms the parity of each row from the column remainders
of the previous block and the row's own bits. After a transmit soft reset
or a map change, a channel starts at a superframe start with a zero
previous block. The interleaver, the ten Hamming encoders and the Gray
mapper produce 160 symbols per accepted cycle.

6.1 Fill
--------

A line cycle whose calendar slot belongs to a channel with no superframe
under way carries fill in place of a row group. This holds from the end of
the core reset until the channel's first superframe starts, during a
transmit soft reset and until the next superframe after it, and for a slot
whose channel is not in the build. The fill keeps the line free of the
constant symbols that an all-zero cycle would give.

The fill comes from the scrambler generator of section 3.5, started at the
end of the core reset from ``s = {7'h55, 12'hFFF, 12'hA5C}``, the state of
row 4095, which no superframe uses. For every line cycle, fill or not, the
generator makes 1,190 outputs. Transmit line cycles are counted from 0 at
the end of the core reset, one for each accepted cycle, and in a fill cycle
``n`` output ``1190 n + k`` of the generator (from 0) is word bit
``k % 119`` of Hamming word ``k / 119``. The words are
encoded and mapped like those of any other cycle, so every fill cycle is a
valid line cycle. A soft reset or a map change does not restart the
generator.

With an idle client in 1x400G the first superframe starts 264 line cycles
after the core reset (42,240 symbols), and fill covers them. The longest
run of one symbol measured from the end of the core reset is given in the
description of the transmit unit.

7 Latency
=========

Every stage on the receive data path has a fixed latency and no ready input,
so on a line without invalid input cycles the latency of a channel depends
only on its rate and on the index of the block in the superframe, never on
the data or on another channel. The figures count clock cycles. A stage
whose input is presented in cycle ``a`` and whose output is presented in
cycle ``b`` has a latency of ``b - a``. The source column says how each
figure was obtained: read from the RTL (RTL), checked cycle by cycle by the
unit testbench (unit), or measured in a simulation of the top level in which
TREADY stays high (top). The top-level figures were taken from the default
build.

7.1 Stages
----------

The latency of each stage is given below.

.. table:: Stage latency

   ==========================  ==============================  ==============================  ======  ==================
   Stage                       From                            To                              Cycles  Source
   ==========================  ==============================  ==============================  ======  ==================
   Demapper                    symbols at the receive input    LLRs                            2       unit, top
   Frame alignment and         first input cycle of an         tagged aligned cycle            7       unit, top
   rotation                    aligned cycle
   Chase decoder               aligned cycle                   information bits                9       unit, top
   Hard-decision decoder       aligned cycle                   information bits                2       unit
   (build without Chase)
   Arrival                     tick at ``asb_syn``             rows of the tick at the         3       RTL, unit, top
                                                               memories
   Syndrome store              tick at ``asb_syn``             syndromes, nonzero flags and    5       unit, top
                                                               block event
   Block memory                arrival tick                    rows read out to the egress     3       RTL, top
   Syndrome read               issue register                  syndromes at the pool           1       unit, top
   Pool                        syndromes                       results                         4       unit, top
   Flip path, clear            decode issue                    own clear seen by the issue     10      unit
                                                               rule
   Flip path, update           decode issue                    crossing update seen by the     12      unit
                                                               issue rule
   Egress                      launching tick                  beat at the output              9       top
   Egress                      block event                     first beat of the exiting       12-22   top
                                                               block (section 7.3)
   Transmit ingress            beat taken                      bytes in the channel buffer     5       RTL
   Transmit framer and         row chunk built                 rows in a row group slot        3       RTL
   encoder
   Transmit line               line cycle built                ``o_tx_valid``                  3       RTL
   ==========================  ==============================  ==============================  ======  ==================

The aligner forms every aligned cycle, offset 0 included, from two input
cycles. The aligned cycle is presented with the next valid input cycle,
which completes its rotation, and the frame aligner takes six cycles from
that input cycle. Its 7 cycles therefore count from the first input cycle
only when the next one is valid. The counts of a tick (PREFEC, CORR) also
wait for that input cycle, and a stopped line holds them. Rows are emitted
from the tick of the third cycle of their row group on, so the first rows of
a group reach the memories two ticks of the channel after its first cycle,
plus the three cycles of arrival. The transmit path builds rows and line
cycles only when the calendar asks for them, so the time a client byte waits
in the channel buffer depends on the buffer level and is not a fixed figure.

7.2 Decode loop
---------------

The loop latency L runs from the issue of a codeword until its own clear
and its crossing updates are seen by the issue rule. The steps of the loop
are given below for an issue decided in cycle ``t`` and a syndrome bank
whose queue is empty.

.. table:: Decode loop

   ==========  ===================================================================
   Cycle       Step
   ==========  ===================================================================
   ``t``       issue rule and grant in the scheduler
   ``t + 1``   issue register, syndrome store read
   ``t + 2``   syndromes at the pool input
   ``t + 6``   pool results at the flip path, stale check, key bitmaps
   ``t + 7``   admission: key counts, deadlines and slacks
   ``t + 8``   admission decision
   ``t + 9``   own clears applied at the end of the cycle, busy flag cleared
   ``t + 10``  own clears seen by the issue rule
   ``t + 11``  crossing updates applied at the end of the cycle, pending flag
               cleared
   ``t + 12``  crossing updates seen by the issue rule
   ==========  ===================================================================

L is therefore 12 cycles, within the limit of 13. The clear and update
cycles are measured by the flip unit test for isolated issues, and L is not
measured at the top level. An update that waits in a busy bank queue is seen
later by its time in the queue.

7.3 End to end
--------------

The end-to-end latency of a block runs from the first input cycle of the
row group that holds row 0 of the block to the cycle in which the first or
the last beat of its packet is transferred. Rows and beats do not align, so
the figure depends on the block index in the superframe. It repeats in every
superframe and is the same for every channel of one rate, whatever the map.
The table below gives the first-beat figures measured at the top level for
the four maps on a noiseless line, where ``Bk`` is the block of index ``k``
in the superframe. The last column is the block event to first beat figure
of section 7.1 for the exiting block.

.. table:: End-to-end latency by channel rate, first beat

   ======  ======================================  =====  =====  =====  =====  =====  =====  =====  ==============
   Rate    Channels                                B0     B1     B2     B3     B4     B5     B6     Event to beat
   ======  ======================================  =====  =====  =====  =====  =====  =====  =====  ==============
   400G    channel 0 of 1x400G                     1,566  1,569  1,568  1,568  1,567  1,567  1,567  12 (13 for B1)
   200G    channels 0 and 1 of 2x200G, channel 0   3,099  3,105  3,103  3,103  3,101  3,101  3,101  14 (16 for B1)
           of 1x200G+2x100G
   100G    channels 1 and 2 of 1x200G+2x100G,      6,165  6,177  6,173  6,173  6,169  6,169  6,169  18 (22 for B1)
           channels 0 to 3 of 4x100G
   ======  ======================================  =====  =====  =====  =====  =====  =====  =====  ==============

The window accounts for most of the figure. A block leaves at the event of
the block six places later, so about seven block times (1,530, 3,060 and
6,120 cycles at 400G, 200G and 100G) pass between its first row group and
its first beat, and the stages and the row phase add 36 to 57 cycles.

The last beat follows from the row schedule and the launch rule, so its
figure is derived rather than measured. A block is read out while the block
seven places later arrives, at the ticks that emit the same rows (section
5.2). A beat is launched at the first own tick at which the rows that fill
it have been read out, or row 509 for the last beat, at most one beat per
tick and in packet order (section 5.9). Every beat then reaches the output
32 cycles after the first valid input cycle that follows the input cycle of
its launching tick. This offset is not a stage figure of section 7.1, but it
is the one value with which these rules give every first-beat figure of the
table above. The same rules give the last-beat figures below, and the
reference model computes both tables from them. Both tables hold for a line
without invalid input cycles.

After a loss of frame the block in delivery keeps its row schedule, counted
in ticks of its channel, whatever the lock machine does meanwhile. Loss of
frame is taken at superframe position 0, whose tick reads rows 506 to 508 of
that block, and row 509 is read at the next tick of the channel, which is
the restart tick when the channel locks again there. When a global match has
moved the rotation and the calendar phase, the ticks of the channel are
those of the new calendar. Beat 190 is launched at that next tick and beat
191 at the tick after it, and each leaves at the offset given above. The
first block that the new chain delivers is a packet of its own.

.. table:: End-to-end latency by channel rate, last beat

   ======  =====  =====  =====  =====  =====  =====  =====
   Rate    B0     B1     B2     B3     B4     B5     B6
   ======  =====  =====  =====  =====  =====  =====  =====
   400G    1,784  1,786  1,786  1,785  1,785  1,785  1,784
   200G    3,535  3,539  3,539  3,537  3,537  3,537  3,535
   100G    7,037  7,045  7,045  7,041  7,041  7,041  7,037
   ======  =====  =====  =====  =====  =====  =====  =====

Readout paces the packet, so the last beat leaves 217 or 218 ticks after
the first. Without Chase only the inner decoder changes, and every figure of
both tables is seven cycles shorter. The builds without histograms and with
one channel have the figures of the default build. The first-beat figures of
the reduced builds were measured in 1x400G, and those of the build without
Chase also in 2x200G and 4x100G. The top-level latency test checks both
tables (``make test``). On seed 1 every last beat matched its derived figure
in the four maps of the default build and in 1x400G of each reduced build.
The multi-channel maps of the reduced builds run only in ``make test-long``,
which has not been run with the last-beat check.

8 Resets
========

The core reset and the APB reset are synchronous and independent, and each
may be asserted alone at any time. A domain is in reset at every rising
edge of its clock at which its reset input is low. No port accepts a
transfer while the logic behind it is in reset. ``o_tx_tready``,
``o_rx_tvalid`` and ``o_tx_valid`` are low whenever ``i_rst_n`` is low, and
``o_pready`` is low whenever ``i_presetn`` is low, from the first cycle of
the reset on, so no transfer completes at an edge that resets its logic.
The line input ignores symbols during a core reset. Every port takes a
transfer again at the first edge at which its reset input is high: the
line input takes the symbols of that cycle, the transmit client port takes
a beat of that cycle when the addressed channel has space, and an APB
access set up then completes once the register crossing has reopened.
Every APB access is applied in the core domain, and its outcome under
either reset is the rule of the Interface document, section Resets: an
access answered OKAY was applied exactly once, and an access that a reset
ends with PSLVERR was not applied. Neither outcome depends on the latency
of the crossing's synchronizers. Each event is listed below.

.. table:: Reset behaviour

   ===========================  =================================================================
   Event                        Action
   ===========================  =================================================================
   Core reset                   Datapath, calendars, registers and counters return to their
                                reset values, and the transmit fill restarts. An APB access
                                that meets the reset ends OKAY, applied once, or with PSLVERR
                                and no effect, and one held entirely inside the reset ends with
                                PSLVERR. The APB slave keeps running.
   APB reset alone              The APB slave goes idle and the access in flight is abandoned.
                                A request it had already sent is applied at most once. The core
                                keeps running.
   End of either reset          No window follows either reset. The register crossing reopens
                                within the time given in the Interface document, and an access
                                set up after the reset ends waits for it and completes
                                normally.
   Core clock stopped           An access taken while the register crossing is open waits with
                                PREADY low until the core clock runs again or the APB reset is
                                asserted. An access that finds the crossing closed, because it
                                has not reopened after a reset or because an APB reset came
                                during the stop, ends with PSLVERR after 32 pclk cycles and is
                                not applied.
   Receive soft reset           The channel goes to HUNT and its epoch advances. Its open
                                packet is closed at once by a closing beat (TLAST and TUSER
                                set, TKEEP clear, zero data) and the rest of its block is
                                discarded. Other channels are unaffected. The channel searches
                                its line cycles from the first one after the core cycle in which
                                the write that clears its RX_RST bit is applied.
   Transmit soft reset          The channel's buffer and framer clear. Its beats are accepted
                                and discarded, and its slots carry fill until its next
                                superframe. A beat for the channel in the first cycle after the
                                write that clears its TX_RST bit is applied is buffered, and
                                its bytes are the first client bytes of that superframe. Other
                                channels are unaffected.
   Loss of frame                The block in delivery finishes, the window is discarded and the
                                channel restarts at its next lock.
   Map change                   Accepted only while every channel is in receive and transmit
                                soft reset, no closing beat is pending and the flip path is
                                idle, and refused with PSLVERR otherwise.
   ===========================  =================================================================

9 Errors
========

Every error that the block detects, and the action it takes, is listed
below.

.. table:: Errors and actions

   ===========================================  ===============================================
   Event                                        Action
   ===========================================  ===============================================
   Invalid input cycle                          ignored, calendar does not advance
   Saturated LLRs                               clipped at plus or minus 15
   Marker missing in lock                       tolerated up to the unlock count
   Loss of frame                                interrupt, restart at the next lock
   Decoder failure or tail rejection            codeword unchanged, counted
   Program not finished at a block event        rest abandoned, counted, interrupt
   Result whose operations cannot land before   rejected whole, codewords counted, interrupt
   their deadlines
   Epoch change                                 the channel's flip-path partition flushed,
                                                its results and operations discarded and
                                                counted (section 5.5)
   Operation of a recycled slot                 discarded, counted, assertion
   Flip-path share full                         that channel stops issuing, others continue
   Block leaves with a nonzero syndrome         TUSER set, counted, interrupt
   Egress FIFO overflow                         rest of packet dropped, packet closed, counted
   Transmit underrun                            zero fill, counted, interrupt
   TDEST names an unused or reset channel       beat accepted, discarded, counted
   Map write while a channel is active, a       refused: no effect, STATUS[8], PSLVERR
   closing beat is pending or the flip path
   is busy
   APB access to an unmapped address            PSLVERR, no effect
   APB access during a core reset               PSLVERR and no effect, or applied once and
                                                OKAY (section 8)
   ===========================================  ===============================================
