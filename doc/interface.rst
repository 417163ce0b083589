.. ============================================================================
.. interface.rst : ports, registers and ordering rules of asb_top
.. ============================================================================

###########################
Assabet-FEC Interface
###########################

1 Design
========

``asb_top`` has a core clock domain (``i_clk``, 400 MHz) that holds the
whole datapath, both client streams and the register file, and an APB clock
domain (``i_pclk``) that holds only the APB4 slave. Both resets are
synchronous and active low. The line format, the codes and the decoding
rules are given in the Assabet-FEC Specification. The block described here
is release 1.0, whose VERSION register is given in section 4.

2 Parameters
============

The build parameters are listed below. Every combination of the defaults
with one option cleared is a shipped build.

.. table:: Build parameters

   ==============  =======  ==========================================================
   Parameter       Default  Effect when cleared
   ==============  =======  ==========================================================
   ``CHASE_EN``    1        inner decoding is hard-decision SEC-DED
   ``SCHED_EN``    1        one 400G channel, map fixed to 1x400G, no lending
   ``HIST_EN``     1        decode-slot histograms and their registers removed
   ==============  =======  ==========================================================

3 Ports
=======

All ports except the APB group are in the core clock domain. Inputs are
sampled at the rising edge of their clock and outputs are driven from
registers, with two exceptions. ``o_tx_tready`` also follows ``i_tx_tdest``
in the same cycle. ``o_tx_tready``, ``o_rx_tvalid`` and ``o_tx_valid`` are
gated by ``i_rst_n``, and ``o_pready`` by ``i_presetn``, so they are low in
every cycle in which that reset input is low. The ports are listed below.

.. table:: Ports of asb_top

   ====================  =====  ======  =========================================================
   Port                  Dir    Width   Description
   ====================  =====  ======  =========================================================
   ``i_clk``             in     1       core clock
   ``i_rst_n``           in     1       core reset, synchronous, active low
   ``i_pclk``            in     1       APB clock
   ``i_presetn``         in     1       APB reset, synchronous, active low
   ``i_rx_valid``        in     1       receive symbols valid (there is no ready, because the
                                        line never stalls)
   ``i_rx_sym``          in     5120    160 symbols, symbol ``s`` in bits ``32s+31:32s`` as
                                        {YQ, YI, XQ, XI}, each signed 8 bits
   ``o_rx_tvalid``       out    1       receive stream valid
   ``i_rx_tready``       in     1       receive stream ready
   ``o_rx_tdata``        out    1280    client data, byte ``i`` in bits ``8i+7:8i``
   ``o_rx_tkeep``        out    160     all ones, except on the last beat of a packet, where
                                        bytes 0 to 39 (0 to 23 for block 0) are set, and on a
                                        closing beat, where it is clear
   ``o_rx_tlast``        out    1       last beat of a block
   ``o_rx_tdest``        out    2       channel
   ``o_rx_tuser``        out    1       block uncorrectable, set on every beat of its packet
   ``i_tx_tvalid``       in     1       transmit stream valid
   ``o_tx_tready``       out    1       space for the channel named by ``i_tx_tdest``, high for
                                        a channel in transmit soft reset or absent from the
                                        map, low while ``i_rst_n`` is low
   ``i_tx_tdata``        in     1280    client data
   ``i_tx_tkeep``        in     160     null bytes allowed anywhere
   ``i_tx_tlast``        in     1       ignored
   ``i_tx_tdest``        in     2       channel
   ``o_tx_space``        out    16      free beats per channel, 4 bits each, 0 for a channel in
                                        transmit soft reset or absent from the map or the build
   ``o_tx_valid``        out    1       transmit symbols valid
   ``i_tx_ready``        in     1       transmit symbols accepted
   ``o_tx_sym``          out    5120    160 symbols, same format as ``i_rx_sym``
   ``i_psel``            in     1       APB select
   ``i_penable``         in     1       APB enable
   ``i_pwrite``          in     1       APB write
   ``i_paddr``           in     12      byte address
   ``i_pwdata``          in     32      write data
   ``i_pstrb``           in     4       write strobes
   ``i_pprot``           in     3       ignored
   ``o_prdata``          out    32      read data
   ``o_pready``          out    1       access complete
   ``o_pslverr``         out    1       error
   ``o_irq``             out    1       level interrupt, core clock domain, registered
   ====================  =====  ======  =========================================================

4 Registers
===========

Registers are 32 bits wide at word addresses. Reserved bits read as zero
and ignore writes. Byte strobes apply to RW fields. A write to an RO
register has no effect and ends without error, and a read of a WO register
returns zero. An access to an address not listed ends with PSLVERR, reads
zero and has no effect. The counters and histograms of a channel that the
build does not have are not listed, so the single-channel build maps only
those of channel 0. The registers are listed below.

.. table:: Register map

   ========  ==============  ====  ======================================================
   Offset    Name            Type  Fields
   ========  ==============  ====  ======================================================
   0x000     ID              RO    0x41534246
   0x004     BUILD           RO    [0] CHASE_EN, [1] SCHED_EN, [2] HIST_EN,
                                   [10:8] number of channels, [21:16] pool lanes
   0x008     MAP             RW    [1:0] channel map, reset 0
   0x00C     STATUS          RO    [3:0] channel in LOCKED, one bit per channel,
                                   [8] map write refused
                                   (sticky, cleared through MAP_CLR), [9] map write
                                   possible (no closing beat pending and the flip
                                   path idle)
   0x010     RX_RST          RW    [3:0] receive soft reset per channel, reset 0
   0x014     TX_RST          RW    [3:0] transmit soft reset per channel, reset 0
   0x018     SCALE           RW    [7:0] scale X, [15:8] scale Y, reset 0x2020
   0x01C     SYNC            RW    [3:0] THR, reset 4, [11:8] LOCK, reset 2,
                                   [19:16] UNLOCK, reset 3
   0x020     INT_STATUS      W1C   bit ``8 ch + e`` per channel and event (table below),
                                   reset 0
   0x024     INT_ENABLE      RW    same layout, reset 0
   0x028     SNAPSHOT        WO    write 1 to bit 0, byte 0 strobed, to capture every
                                   counter and histogram
   0x02C     MAP_CLR         WO    write 1 to bit 0, byte 0 strobed, to clear STATUS[8]
   0x030     VERSION         RO    [15:0] minor release, [31:16] major release,
                                   reads 0x00010000 (release 1.0)
   0x100     counters        RO    channel ``ch`` at ``0x100 + 0x40 ch`` (table below)
   0x200     histograms      RO    channel ``ch``, bin ``b`` at ``0x200 + 0x40 ch + 4 b``
   ========  ==============  ====  ======================================================

The bits of RX_RST, TX_RST, STATUS[3:0], INT_STATUS and INT_ENABLE that
belong to a channel the build does not have read as zero and ignore writes.

A MAP write with byte 0 strobed is accepted only while every channel of the
build has its RX_RST and TX_RST bits set, no closing beat is pending and the
flip path is idle, all judged in the core cycle in which the write is
applied. A refused write has no effect, sets STATUS[8] and ends with
PSLVERR. A MAP write without byte 0 strobed has no effect and ends without
error. In a build without ``SCHED_EN``, MAP reads 0 and an accepted write
leaves it 0. Software changes the map as follows:

1. Set every channel's bit in RX_RST and TX_RST.
2. Read STATUS until bit 9 reads 1.
3. Write MAP.
4. If the write ends with PSLVERR, a closing beat or the flip path became
   busy again after the read. Clear STATUS[8] through MAP_CLR and go back
   to step 2.

The interrupt events of each channel are listed below. ``o_irq`` is
registered and is high from the core cycle after any bit of INT_STATUS AND
INT_ENABLE is set until the cycle after no such bit is set.

.. table:: Interrupt events

   ====  ==============================================
   e     Event
   ====  ==============================================
   0     loss of frame
   1     lock acquired
   2     uncorrectable block delivered
   3     program abandoned at a block event
   4     record rejected by the landing deadline
   5     egress packet cut by overflow
   6     transmit underrun
   7     operation discarded as stale
   ====  ==============================================

Counters count from core reset and wrap. Each read returns the value
captured by the last SNAPSHOT write, and 0 before the first SNAPSHOT after a
core reset. The counters of one channel are listed below by offset.

.. table:: Counters per channel

   ======  ==================  ==========================================================
   Offset  Name                Counts
   ======  ==================  ==========================================================
   0x00    PREFEC_LO           bits changed by the inner decoder in the channel's cycles
                               while it is LOCKED, low 32 bits
   0x04    PREFEC_HI           same, high 16 bits
   0x08    CORR_LO             ones of the toggle rows of delivered blocks, all 510
                               columns, low 32 bits
   0x0C    CORR_HI             same, high 16 bits
   0x10    UNCORR              delivered blocks with TUSER
   0x14    SLOT_USED           pool cycles that issued for the channel
   0x18    SLOT_LENT           own pool cycles given to another channel
   0x1C    SLOT_BORROWED       other channels' pool cycles used
   0x20    TAIL_REJECT         decodes rejected by the snapshot rule
   0x24    DEC_FAIL            decodes the component decoder failed
   0x28    ABANDON             programs abandoned at a block event
   0x2C    LATE_REJECT         codewords rejected because an operation could not land
                               before its deadline
   0x30    FLIP_STALL          cycles in which the flip-path share was full
   0x34    EGR_DROP            packets cut by egress overflow
   0x38    TX_UNDERRUN         transmit cycles in which rows were zero-filled
   0x3C    TX_DISCARD          transmit beats discarded
   ======  ==================  ==========================================================

CORR grows as the rows of a delivered block are read out, so a block in
delivery is counted in part. Blocks ``B(0)`` and ``B(1)`` after a restart are
read out but not delivered (Specification, section Arrival), and their
toggles are not counted.

UNCORR counts a block with TUSER when its first rows enter the egress
buffer, which is before its first beat leaves the port. A SNAPSHOT write
therefore captures every block with TUSER whose last beat left before the
write, and can also capture one whose packet is in delivery or has not yet
started to leave.

Histogram bin ``b`` (0 to 15) of a channel counts the channel's block events
at which it had used ``16 b`` to ``16 b + 15`` pool cycles since its
previous block event, and bin 15 also counts every larger figure. The count
of a program cut by a loss of frame thus goes into the first block event of
the next chain, and a block time without a block event is not counted.
Histograms are captured by SNAPSHOT as well. In a build without ``HIST_EN``
every address from 0x200 to 0x2FF is unmapped: a read or a write there ends
with PSLVERR, a read returns zero and a write has no effect.

5 Clocks
========

The core clock and the APB clock are asynchronous to each other, and every
signal between them passes the register crossing (section 6). The
integrator must meet the requirements below.

.. table:: Clock requirements

   ===========  ==========  ====================================================================
   Clock        Port        Requirement
   ===========  ==========  ====================================================================
   Core clock   ``i_clk``   400 MHz (2.5 ns), the frequency the block is timed at and that the
                            line rate needs
   APB clock    ``i_pclk``  period at least half the core clock period (1.25 ns or more at
                            400 MHz), so the core clock period is at most twice the pclk period
   ===========  ==========  ====================================================================

The limit on the APB clock comes from the reopening of the crossing after
an APB reset. The APB side ignores the core's echo for 14 pclk cycles after
the reset, which covers the echo only while the core clock period is at most
twice the pclk period and every change passes a synchronizer within three
destination cycles. With a faster APB clock a late echo of an earlier APB
reset could reopen the crossing before the core has seen the new one.

6 Resets
========

The core reset (``i_rst_n``) and the APB reset (``i_presetn``) are
independent, and either may be asserted alone at any time for one cycle of
its own clock or more. A reset ends at the first rising edge of its own
clock at which its input is high again. An access is set up after a reset
ends when its setup phase is sampled at a pclk edge later than the last edge
of that reset's clock at which the reset input was low.

Every APB access crosses to the core domain, is applied there in one core
cycle, and its answer crosses back. With the crossing open and the core
clock running, an access ends at most 5 core cycles plus 6 pclk cycles after
its first access cycle. Each access ends with one of the two outcomes below.
No register of section 4 has a read side effect.

1. An access answered OKAY was applied exactly once. A write changed its
   register once, and a read returned the value of its register in one core
   cycle between its setup phase and its PREADY. An application counts when
   it is made. A core reset that later returns the register to its reset
   value does not undo it, and the access is not applied again after that
   reset.
2. An access answered with PSLVERR because of a reset or a closed crossing
   was not applied: no register changed. The PSLVERR of section 4 (an
   unmapped address or a refused MAP write) is the answer of an access that
   was applied once, with the effect given there.

An access completes normally when it is applied once and ends OKAY, or ends
with the PSLVERR of section 4. The effect of each reset on accesses is listed
below.

.. table:: Resets

   ===================  ============================================================================
   Event                Effect
   ===================  ============================================================================
   Core reset           The datapath, the calendars, the registers and the counters return to their
                        reset values. An access that meets the reset (its access phase under way
                        when the reset is asserted, or its setup phase while the reset is
                        asserted) ends with outcome 1 or outcome 2. If ``i_rst_n`` is low at
                        every core clock edge from its setup phase to its PREADY, it ends with
                        PSLVERR and its access phase lasts at most 34 pclk cycles, the PREADY
                        cycle included. The APB slave keeps running.
   APB reset alone      The APB slave returns to idle with PREADY low from the first cycle of the
                        reset, and the access in flight is abandoned. If its request had already
                        been sent to the core, it is applied at most once, and before any access
                        set up after the reset. The core keeps its registers and counters
                        running.
   Both resets          Each acts as it does alone, in either order and at any distance.
   End of a reset       The window after either reset is empty (0 core cycles plus 0 pclk
                        cycles). An access set up after every reset has ended, with the core
                        clock running and neither reset asserted until its PREADY, completes
                        normally. It waits with PREADY low while the crossing reopens, which
                        takes at most 5 core cycles plus 20 pclk cycles after the later reset
                        ends.
   Crossing closed      An access that finds the crossing closed for 32 pclk cycles, counted from
                        its first access cycle, ends with PSLVERR and is not applied, even while
                        the core clock is stopped. For pclk periods from 1.3 ns to 7.3 ns with
                        the 2.5 ns core clock running, the crossing reopens within this limit,
                        so only an access that meets a core reset can end this way.
   ===================  ============================================================================

The core reset is synchronous, so both the reset and its PSLVERR bound need
a running core clock. While the core clock is stopped, an access that finds
the crossing closed, because it has not reopened after a reset or because an
APB reset came during the stop, ends with PSLVERR after 32 pclk cycles and
is not applied. Only an access taken while the crossing is open waits with
PREADY low until the core clock runs again or the APB reset is asserted.

Every signal between the two clock domains passes the register crossing
through two-flop synchronizers. The configuration, status, counter and
histogram registers and ``o_irq`` are in the core domain, and APB accesses
reach them only through the crossing, so the crossing is the only place
where a synchronizer's latency can matter. No outcome above depends on
whether a synchronizer passes a change in two or in three destination
cycles, or on bits launched together arriving a cycle apart. The one
dependence that stays, in the reopening after an APB reset, sets the clock
requirement of section 5.

7 Ordering rules
================

Where two requests meet on one address or resource, the outcome is given
below.

.. table:: Ordering rules

   ===============================================  =========================================================
   Requests                                         Outcome
   ===============================================  =========================================================
   counter event and SNAPSHOT in the same cycle     the event counts towards the next snapshot. A transmit
                                                    beat discarded at the handshake of core cycle ``t`` is a
                                                    counter event in cycle ``t + 1``.
   interrupt event and W1C of its bit, same cycle   the bit stays set
   MAP write and a soft reset release               the write is checked against the resets in force in the
                                                    core cycle in which it is applied
   MAP write while a closing beat is pending or     refused with PSLVERR and no effect, STATUS[8] set
   the flip path is busy
   two flips on one bit                             both applied, in any order, and the result is their XOR
   marker candidates of a channel in soft reset     the candidate of the channel in soft reset is ignored, and
   and of a searching channel, one cycle            the lowest remaining candidate is taken
   toggle read-modify-write and readout of one      readout first, and a write never targets the block being
   channel, one bank                                read
   toggle read-modify-write and arrival clear of    clear first, and the two never target the same block
   one channel, one bank
   toggle traffic of two channels, one bank         independent, because each channel has its own arrays and
                                                    engine, and another channel's readout or clears never
                                                    delay it
   crossing updates of two channels, one syndrome   both applied in the same cycle, each through the channel's
   bank                                             own update port
   crossing update and own clear, one codeword      clear, then XOR (the issue rule keeps them apart)
   lending and the owner, one pool cycle            the owner issues if it can
   APB access during core reset                     outcome 1 or 2 of section 6, or PSLVERR and no effect if
                                                    the core reset is held through the whole access
   core reset and the answer to an access           OKAY if the core applied the access before the reset, the
                                                    application counted once, and otherwise outcome 1 or 2
                                                    of section 6
   APB reset during an access                       abandoned on the APB side, applied at most once and
                                                    before any access set up after the reset
   APB access before the crossing has reopened      PREADY waits for the crossing, and an access that still
                                                    finds it closed after 32 pclk cycles ends with PSLVERR
                                                    and no effect (section 6)
   ===============================================  =========================================================
