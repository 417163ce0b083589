.. ============================================================================
.. csr.rst : register file unit
.. ============================================================================

##################
asb_csr
##################

1 Design
========

``asb_csr`` holds the register file, the statistics counters, the decode slot
histograms and the interrupt logic in the core clock domain. Only the APB4
slave, ``asb_csr_apb``, runs on ``i_pclk``. Each access crosses to the core by
a two-phase request and acknowledge handshake through ``asb_sync``, is
applied in one core cycle, and completes on the APB when the acknowledge
returns. The register map is the one of the Interface document, and
``sw/asb_regs.h`` gives it to software.

.. table:: Submodules

   ==================  ===========  ==========================================
   Module              Clock        Content
   ==================  ===========  ==========================================
   ``asb_csr_apb``     ``i_pclk``   APB4 slave, request side of the crossing
   ``asb_csr``         ``i_clk``    core side, registers, interrupts, decode
   ``asb_csr_cnt``     ``i_clk``    counters and shadows of one channel
   ``asb_csr_hist``    ``i_clk``    histogram and shadows of one channel
   ==================  ===========  ==========================================

2 Crossing
==========

Each access crosses to the core as a two-phase handshake. At the first
access cycle the APB side captures the address, data, strobes and direction,
holds them, and inverts ``req``. The core side sees ``req`` through two flops
in ``asb_sync``. A request is pending while ``req`` differs from ``ack``. The
core copies the payload, applies the access in the next cycle (state EXEC),
stores the read data and the error flag, and inverts ``ack``. The APB side
sees ``ack`` through two flops, and once it equals ``req`` again it drives
PREADY for one cycle with the response. A new access is taken only while no
request is pending. An access takes two synchronizer delays each way and two
core cycles, and with a 7.3 ns APB clock and a 2.5 ns core clock it ends
about six APB cycles after its setup phase.

A second level, ``rdy``, goes from the core to the APB side and is high
while the core is out of reset. The request synchronizers in the core domain
and the acknowledge and ready synchronizers in the APB domain are not reset,
so each side always sees the other's real state.

The core side has the two states below.

.. table:: Core side states

   ========  ================================================================
   State     Leaves to
   ========  ================================================================
   IDLE      EXEC when a request is pending
   EXEC      IDLE after one cycle, the access applied and ``ack`` inverted
   ========  ================================================================

The APB side has the three states below.

.. table:: APB side states

   ========  =====================================================================
   State     Meaning
   ========  =====================================================================
   IDLE      take an access once no request is pending: request it when ``rdy``
             is high, or end it with PSLVERR when ``rdy`` stays low for 16 APB
             cycles
   REQ       wait until ``ack`` equals ``req``
   DONE      the PREADY cycle of a requested access
   ========  =====================================================================

3 Resets
========

The ``req`` toggle and the request payload are not reset. The core reset
copies ``req`` into ``ack``, so during a core reset every pending request is
answered at once with PSLVERR and has no effect, and after the reset both
toggles agree whatever their value at power-up. A request that arrives after
the core reset has ended is applied. An access that starts while ``rdy`` is
low waits up to 16 APB cycles and then ends with PSLVERR without a request.
An access that starts within that wait after the reset ends is applied
normally, so an access in the first APB cycle after a core reset completes.

An APB reset alone clears only the APB state machine and its outputs. A
request already sent stays pending and is applied once by the core, whole,
because its payload is held. The next access, even one set up in the first
APB cycle after the reset, waits with PREADY low until that request has been
answered and then completes. Any number of APB resets in a row leaves at
most one request pending, so no access is applied twice or acknowledged by
the answer to another. The register file, the counters and the
configuration outputs are untouched.

Note that ``req`` has no reset value. Silicon and two-state simulation need
none, but a four-state simulation holds it at X until it is given a value.

4 Register behaviour
====================

Addresses are decoded on ``paddr[11:8]`` (page), the channel in
``paddr[7:6]`` and the word in ``paddr[5:2]``. An address with ``paddr[1:0]``
not zero, an address past MAP_CLR in page 0, a channel absent from the build,
a histogram address in a build without ``HIST_EN``, and any page above 2 end
with PSLVERR and no effect.

.. table:: Access rules

   =================  ==================================================================
   Register           Behaviour
   =================  ==================================================================
   RW                 byte strobes select the bytes written; reserved bits read zero
   RO                 writes are ignored without error
   INT_STATUS         a written 1 clears its bit where its byte is strobed; an event in
                      the cycle of the clear keeps the bit set
   SNAPSHOT, MAP_CLR  act on bit 0 when byte 0 is strobed; read as zero
   MAP                applied only when every channel of the build has RX_RST and TX_RST
                      set and ``i_map_busy`` is low in the core cycle of the write;
                      otherwise refused and STATUS[8] set; a write without byte 0
                      strobed has no effect; reads 0 in a build without ``SCHED_EN``
   =================  ==================================================================

RX_RST, TX_RST, INT_STATUS and INT_ENABLE implement only the bits of the
channels of the build.

5 Counters and histograms
=========================

Each channel has two 48-bit counters (PREFEC and CORR) and twelve 32-bit
counters. The increments of ``i_stat`` are registered, then added every
cycle, a multi-bit field by its value. All counters wrap. A SNAPSHOT write
copies every counter and every histogram bin of every channel into its shadow
in one cycle, and reads return the shadows. The shadow takes the sum that
includes the registered increment, so an event sampled before the SNAPSHOT
cycle is in the snapshot and an event in that cycle goes to the next one.

Each ``i_hist_valid`` pulse of a channel adds one to bin
``min(15, i_hist_slots >> 4)`` of its 32-bit histogram.

6 Interrupts
============

INT_STATUS bit ``8 ch + e`` is set by the event of the table below, taken
from ``i_stat`` without a register, so the ordering rule with W1C holds
cycle for cycle. ``o_irq`` is registered from ``|(INT_STATUS & INT_ENABLE)``.

.. table:: Interrupt events

   ====  =======================  ==================================
   e     Event                    Field of ``stat_t``
   ====  =======================  ==================================
   0     loss of frame            ``lof``
   1     lock acquired            ``lock``
   2     uncorrectable block      ``uncorr_blk``
   3     program abandoned        ``abandon``
   4     tail decode skipped      ``tail_skip``
   5     egress packet cut        ``egr_drop``
   6     transmit underrun        ``tx_underrun``
   7     stale operation          ``stale`` not zero
   ====  =======================  ==================================

7 Verification
==============

``dv/unit/csr/test_csr.py`` runs under cocotb in a Verilator-compatible build, with an
``ApbMaster`` of cocotbext-apb, for a full build (four channels, APB clock
7.3 ns against a 2.5 ns core clock) and a single-channel build without
scheduler, Chase or histograms (APB clock 1.9 ns). Accesses whose outcome
depends on a reset use a direct bus driver in the same file.

.. table:: Unit tests

   ==========================  ===========================================================
   Test                        Checks
   ==========================  ===========================================================
   ``test_reset_values``       every register and the configuration outputs after reset
   ``test_access_types``       RW with reserved bits, byte strobes, RO and WO registers
   ``test_unmapped``           PSLVERR with no effect on every class of unmapped address
   ``test_snapshot_counting``  snapshots against random traffic, exact to the cycle of
                               the SNAPSHOT write; an event in that cycle; wrap of 32-bit
                               and 48-bit counters
   ``test_histograms``         bins and the clamp into bin 15
   ``test_map_write``          refusal for each missing reset and for a pending closing
                               beat, STATUS[8], MAP_CLR, acceptance
   ``test_interrupts``         every event of every channel, W1C, enable, ``o_irq``, an
                               event in the cycle of its clear
   ``test_core_reset``         core reset at six points of an access, accesses inside the
                               reset, an access in the first APB cycle after it
   ``test_apb_reset``          APB reset at each point of an access, the abandoned access
                               whole or absent, counters running on, an access set up in
                               the first APB cycle after the reset
   ``test_apb_reset_pair``     two APB resets a few APB cycles apart cutting an access, then
                               two SNAPSHOT writes, each applied once before its PREADY;
                               an access cut in its setup phase has no effect
   ``test_apb_reset_startup``  APB resets close together as the core leaves its reset, then
                               two SNAPSHOT writes without PSLVERR, each applied once
   ``test_regs_header``        the C header against the register map
   ==========================  ===========================================================

Run it with ``python -m pytest dv/unit/csr`` from the repository root, in
about 40 seconds.
