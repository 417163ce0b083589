.. ============================================================================
.. interface.rst : ports, registers and ordering rules of asb_pas_top
.. ============================================================================

#####################
Assabet-PAS Interface
#####################

1 Design
========

``asb_pas_top`` has a core clock domain (``i_clk``, 400 MHz) that holds both
paths and the register file, and an APB clock domain (``i_pclk``) that holds
only the APB4 slave. Both resets are synchronous and active low. The shaping
code, the bit order, the frames and the latencies are given in the
Assabet-PAS Specification. The register crossing is the one of Assabet-FEC,
with the same rules.

2 Ports
=======

All ports except the APB group are in the core clock domain. Inputs are
sampled at the rising edge of their clock. Every output is driven from
registers, and the TREADY and TVALID outputs and ``o_pready`` are also
gated by their domain's reset, so they are low in every cycle in which that
reset input is low. The widths below are those of the default build, with
``GROUP_BITS`` = 640. The ports are listed below.

.. table:: Ports of asb_pas_top

   ===========================  =====  =====  ========================================================
   Port                         Dir    Width  Description
   ===========================  =====  =====  ========================================================
   ``i_clk``                    in     1      core clock
   ``i_rst_n``                  in     1      core reset, synchronous, active low
   ``i_pclk``                   in     1      APB clock
   ``i_presetn``                in     1      APB reset, synchronous, active low
   ``i_tx_client_tvalid``       in     1      transmit client stream valid
   ``o_tx_client_tready``       out    1      transmit client stream ready
   ``i_tx_client_tdata``        in     640    client bits
   ``i_tx_client_tkeep``        in     80     bytes of the TLAST beat, taken as all ones on
                                              other beats
   ``i_tx_client_tlast``        in     1      last beat of a packet
   ``o_tx_line_tvalid``         out    1      transmit amplitude stream valid
   ``i_tx_line_tready``         in     1      transmit amplitude stream ready
   ``o_tx_line_tdata``          out    640    one group of ``L`` blocks
   ``o_tx_line_tlast``          out    1      last beat of a frame
   ``o_tx_line_tuser``          out    1      on the TLAST beat, the frame had a length error or
                                              was completed by a soft reset; clear on other beats
   ``i_rx_line_tvalid``         in     1      receive amplitude stream valid
   ``o_rx_line_tready``         out    1      receive amplitude stream ready
   ``i_rx_line_tdata``          in     640    one group of ``L`` blocks
   ``i_rx_line_tuser``          in     1      beat flagged uncorrectable by the FEC decoder
   ``i_rx_line_tlast``          in     1      last beat of a packet
   ``o_rx_client_tvalid``       out    1      receive client stream valid
   ``i_rx_client_tready``       in     1      receive client stream ready
   ``o_rx_client_tdata``        out    640    client bits
   ``o_rx_client_tkeep``        out    80     all ones, except on a TLAST beat, where bytes
                                              0 to ``n - 1`` are set for ``n`` bytes
   ``o_rx_client_tuser``        out    2      [0] beat holds bits of an invalid, out-of-range
                                              or flagged block, [1] on the TLAST beat, the
                                              frame had an error
   ``o_rx_client_tlast``        out    1      last beat of a frame
   ``i_psel``                   in     1      APB select
   ``i_penable``                in     1      APB enable
   ``i_pwrite``                 in     1      APB write
   ``i_paddr``                  in     12     byte address
   ``i_pwdata``                 in     32     write data
   ``i_pstrb``                  in     4      write strobes
   ``i_pprot``                  in     3      ignored
   ``o_prdata``                 out    32     read data
   ``o_pready``                 out    1      access complete
   ``o_pslverr``                out    1      error
   ``o_irq``                    out    1      level interrupt, core clock domain, registered
   ===========================  =====  =====  ========================================================

The streams follow the AXI4-Stream rules: a beat is transferred at an edge
where TVALID and TREADY are both high, and an output holds TVALID and its
data until that edge.

3 Registers
===========

Registers are 32 bits wide at word addresses. Reserved bits read as zero
and ignore writes. Byte strobes apply to RW and W1C fields. A write to an RO
register has no effect and ends without error, and a read of a WO register
returns zero. An access to an address not listed ends with PSLVERR, reads
zero and has no effect. The registers are listed below.

.. table:: Register map

   ========  ==============  ====  ======================================================
   Offset    Name            Type  Fields
   ========  ==============  ====  ======================================================
   0x000     ID              RO    0x41534250
   0x004     VERSION         RO    [15:0] minor release, [31:16] major release,
                                   reads 0x00000001 (release 0.1)
   0x008     BUILD           RO    [7:0] ``N``, [15:8] ``L``, [27:16] ``FIFO_DEPTH``
   0x00C     STATUS          RO    [0] transmit path cleared by its soft reset,
                                   [1] receive path cleared by its soft reset
   0x010     INT_RAW         W1C   event bits of the table below, set by their event
                                   whatever INT_ENABLE holds, reset 0
   0x014     INT_ENABLE      RW    same layout, reset 0
   0x018     INT_STATUS      RO    INT_RAW AND INT_ENABLE
   0x01C     SNAPSHOT        WO    write 1 to bit 0, byte 0 strobed, to capture every
                                   counter
   0x020     TX_CTRL         RW    [0] ENABLE, reset 0, [1] SOFT_RESET, reset 0
   0x024     TX_CFG          RW    [0] BYPASS, reset 0, [14:8] W, reset ``N / 4`` (32),
                                   [27:16] FRAME_GROUPS, reset 1
   0x028     TX_K            RO    [7:0] ``k`` of TX_CFG, ``N`` in bypass
   0x030     RX_CTRL         RW    as TX_CTRL, for the receive path
   0x034     RX_CFG          RW    as TX_CFG, for the receive path
   0x038     RX_K            RO    [7:0] ``k`` of RX_CFG, ``N`` in bypass
   0x100     counters        RO    table below
   ========  ==============  ====  ======================================================

A write to TX_CFG or RX_CFG is checked on the value that the register would
take after its byte strobes. If W would lie outside 1 to ``N / 2``, or
FRAME_GROUPS would be 0, the write ends with PSLVERR and changes nothing.
W is checked in bypass as well. TX_K and RX_K follow their CFG register in
the cycle after a write, and each path takes its settings at the first beat
of its next frame (Specification, section Configuration).

The interrupt events are listed below. ``o_irq`` is registered and is high
from the core cycle after any bit of INT_STATUS is set until the cycle after
no such bit is set.

.. table:: Interrupt events

   ====  ==============  ==========================================================
   Bit   Name            Event
   ====  ==============  ==========================================================
   0     TX_LEN_ERR      transmit packet of wrong length
   1     TX_RESET_DONE   transmit path cleared by its soft reset
   8     RX_LEN_ERR      receive packet of wrong length
   9     RX_RESET_DONE   receive path cleared by its soft reset
   10    RX_INVALID      receive block of wrong weight
   11    RX_RANGE        receive block of weight w and out of range
   12    RX_FLAGGED      receive beat with TUSER set
   ====  ==============  ==========================================================

Counters count from core reset and wrap at 32 bits. Each read returns the
value captured by the last SNAPSHOT write, and 0 before the first SNAPSHOT
after a core reset. The counters are listed below.

.. table:: Counters

   ======  ==============  ================================================================
   Offset  Name            Counts
   ======  ==============  ================================================================
   0x100   TX_FRAMES       transmit frames whose last group was issued
   0x104   TX_GROUPS       transmit groups issued, fill groups included
   0x108   TX_LEN_ERR      transmit packets of wrong length
   0x110   RX_FRAMES       receive frames whose last group was issued
   0x114   RX_GROUPS       receive groups issued, fill groups included
   0x118   RX_LEN_ERR      receive packets of wrong length
   0x11C   RX_INVALID      receive blocks of wrong weight, when they leave the dematcher
   0x120   RX_RANGE        receive blocks of weight w out of range, when they leave the
                           dematcher
   0x124   RX_FLAGGED      blocks of receive beats with TUSER set, ``L`` per beat, when the
                           beat is accepted as a group
   ======  ==============  ================================================================

Beats dropped from a long packet are not groups and are not counted as
flagged. Fill groups of a soft reset are never invalid, out of range or
flagged.

4 Resets
========

The core reset (``i_rst_n``) and the APB reset (``i_presetn``) are
independent, and either may be asserted alone at any time for one cycle of
its own clock or more. A reset ends at the first rising edge of its own
clock at which its input is high again. The core clock period must be at
most twice the APB clock period, which the reopening of the register
crossing after an APB reset rests on. The effect of each reset is listed
below.

.. table:: Resets

   ===================  ============================================================================
   Event                Effect
   ===================  ============================================================================
   Core reset           Both paths, the registers and the counters return to their reset values,
                        as the AXI4-Stream reset does. Every TVALID and TREADY of the streams is
                        low from the first cycle of the reset, so no beat is taken or sent, and a
                        packet in flight on any stream is cut. The sources must start new packets
                        after the reset. An APB access that meets the reset ends as in
                        Assabet-FEC: applied once with OKAY, or not applied with PSLVERR.
   APB reset alone      The APB slave returns to idle with PREADY low from the first cycle of the
                        reset, and the access in flight is abandoned. If its request had already
                        been sent to the core, it is applied at most once, and before any access
                        set up after the reset. Both paths, the registers and the counters keep
                        running.
   Soft reset of a      The path stops intake, completes its frame in progress and is then cleared
   path                 (Specification, section Soft reset). Registers, counters and the other
                        path are not changed.
   Both resets          Each acts as it does alone, in either order and at any distance.
   End of a reset       An access set up after every reset has ended, with the core clock running
                        and neither reset asserted until its PREADY, completes normally. It waits
                        with PREADY low while the crossing reopens. The streams accept and send
                        beats from the first cycle after the core reset ends.
   ===================  ============================================================================

5 Ordering rules
================

Where two requests meet on one address or resource, the outcome is given
below.

.. table:: Ordering rules

   ===============================================  =========================================================
   Requests                                         Outcome
   ===============================================  =========================================================
   counter event and SNAPSHOT in the same cycle     the event counts towards the next snapshot
   interrupt event and W1C of its bit, same cycle   the bit stays set
   CFG write in mid-frame                           applied to the register at once, taken by the path at
                                                    the first beat of its next frame
   CFG write and the first beat of a frame, same    the frame takes the value held before the write
   core cycle
   SOFT_RESET set and a beat presented, same cycle  the beat is not accepted
   SOFT_RESET cleared before the path is cleared    the path completes its soft reset, and then runs
   ENABLE cleared in mid-frame                      the frame completes, and no further frame starts
   APB access during core reset                     applied once with OKAY, or not applied with PSLVERR
   APB reset during an access                       abandoned on the APB side, applied at most once and
                                                    before any access set up after the reset
   ===============================================  =========================================================
