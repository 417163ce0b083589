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
returns. A reset indication in each direction keeps the two sides in step
through a reset of either clock domain. The register map is the one of the Interface document, and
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
sees ``ack`` through two flops, and once it has equalled ``req`` for two
cycles it drives PREADY for one cycle with the response. A new access is
taken only while no request is pending. With a 7.3 ns APB clock and a
2.5 ns core clock an access ends about seven APB cycles after its setup
phase.

The second agreement cycle is a guard against a core reset. A core reset
clears ``ack``, which can make the toggles agree, and its reset indication
travels through another synchronizer flop that may resolve one cycle later.

Besides the toggles, each side sends a reset indication (``link_rst``) and
an echo of the other side's indication (``link_echo``), and the core also
sends ``link_up``. Both travel with the
toggles in the same synchronizers. The state of each side's link is held in
two flops, ``link_rst_r`` and ``link_up_r``, because each crosses to the
other clock and must change one bit at a time. The link states of each side
are listed below.

.. table:: Link states, each side

   ========  ============  ===========  =====================================================
   State     link_rst_r    link_up_r    Leaves to
   ========  ============  ===========  =====================================================
   RESET     1             0            JOIN when the other side's echo is seen high
   JOIN      0             0            UP when the other side's echo is seen low
   UP        0             1            RESET only through this side's own reset
   ========  ============  ===========  =====================================================

Each side echoes the indication it sees from the other side. A side leaves
RESET only once its indication has been echoed, and opens only once the
echo has fallen again, so an echo left from an earlier reset never opens
the link. The synchronizers reset to zero, which reads as no echo, so the
first echo seen after a reset is a real one.

Besides the indication and the echo, the core sends the state of its own
link (``link_up``). The core takes requests while its link is UP, it does
not see the APB indication and its own echo register is low, which puts
one core cycle between the fall of the APB indication and the first request
it can see. The APB side is ready while its link is UP, it sees the core
link UP and it does not see the core indication. Waiting for the core link
to be UP, rather than for its indication to fall, matters when a second
core reset cuts the core's JOIN step: the indication then falls and rises
again, and a request sent in that gap would be withdrawn after the core had
already taken it, which the toggles would read as a second request.

The core side has the two states below.

.. table:: Core side states

   ========  ================================================================
   State     Leaves to
   ========  ================================================================
   IDLE      EXEC when a request is pending and the link is open
   EXEC      IDLE after one cycle, the access applied and ``ack`` inverted
   ========  ================================================================

The APB side has the three states below.

.. table:: APB side states

   ========  =====================================================================
   State     Meaning
   ========  =====================================================================
   IDLE      take an access: request it when the side is ready and no request is
             pending, or end it with PSLVERR when the side is not ready for 32
             APB cycles
   REQ       wait until ``ack`` has equalled ``req`` for two cycles, or end the
             access with PSLVERR at once when the core indication is seen
   DONE      the PREADY cycle of a requested access
   ========  =====================================================================

3 Resets
========

Every control flop is reset: both toggles, the link flops, the echo
registers, the state machines, the synchronizers and the APB outputs. The
request payload and the response registers are data and keep their value.
While the core link is not open, or the core sees the APB indication, the
core copies ``req`` into ``ack`` every cycle and loads an error into the
response whenever that answers a pending request. Such a request is never
applied, and the toggles agree whenever the link opens.

A core reset clears the registers, the counters and ``ack``. When the APB
side sees the core indication, it ends a waiting access with PSLVERR and
leaves ``req`` as it is, because a toggle moved back would read as a new
request at a core that had already taken the old one. The core answers the
request with an error when it arrives. If ``ack`` was one and its request
pending at the reset, clearing ``ack`` answers that request, so the core
loads an error into the response in the same cycle and the access ends with
PSLVERR either way. The next access waits until the toggles agree. An access that begins while the core indication is seen waits up to
32 APB cycles, counted from its first access cycle, and then ends with
PSLVERR, so its access phase lasts at most 34 APB cycles, the PREADY cycle
included. An access that begins in the first APB cycle after the core reset
ends waits for the link and completes normally.

The core indication reaches the APB side two APB edges after the reset
starts. A request can therefore be sent after a core reset has begun, or
even after a reset of one or two core cycles has already ended, before the
APB side has seen it. The core answers such a request unapplied, because
its link is not open. When the indication is seen in the first REQ cycle,
the reset began before the request was sent, so the access is not ended.
It goes back to IDLE, waits for the link within the same 32-cycle budget,
and is sent again. An indication seen later belongs to a reset that began
while the request was in flight, and that access ends with PSLVERR as
before. The split is exact with the ideal synchronizers of simulation and
of the proofs. With a real synchronizer that resolves one cycle late, an
access in the first APB cycle after a very short core reset can end with
PSLVERR.

An APB reset clears the APB side only. PREADY is the registered completion
gated by ``i_presetn``, so no access completes at an edge that resets the
APB side, the first one included. A request already seen by the core
before the APB indication is applied once, whole, because the payload is
held. The core then sees the indication, clears ``ack`` and waits for the
link to reopen, and nothing is applied until the APB side sends a new
request. The register file, the counters and the configuration outputs
are untouched.

When both resets come close together, each link waits for the other side's
echo, so the crossing reopens only when both sides are out of reset, and no
request survives from before either reset.

Note that core resets that follow each other faster than the link
handshake can let the core open its link on an echo left from an earlier
reset. An access that the APB side ends with PSLVERR at the last of these
resets can then still be applied once after it. No request is applied
twice. This was found from a counterexample of the crossing proof before
the fix that keeps ``req`` in place, and is not covered by a property.

4 Register behaviour
====================

Addresses are decoded on ``paddr[11:8]`` (page), the channel in
``paddr[7:6]`` and the word in ``paddr[5:2]``. An address with ``paddr[1:0]``
not zero, an address past VERSION in page 0, a channel absent from the build,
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
                      otherwise refused with PSLVERR and STATUS[8] set; a write without
                      byte 0 strobed has no effect; reads 0 in a build without
                      ``SCHED_EN``
   STATUS             bit 9 reads ``!i_map_busy`` of the cycle of the read
   VERSION            a constant built from ``VERSION_MAJOR`` and ``VERSION_MINOR``,
                      which are changed together with the Interface document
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
   4     late rejection           ``late_reject`` not zero
   5     egress packet cut        ``egr_drop``
   6     transmit underrun        ``tx_underrun``
   7     stale operation          ``stale`` not zero
   ====  =======================  ==================================

7 Verification
==============

``dv/unit/csr/test_csr.py`` runs under cocotb in a Verilator-compatible
build, with an ``ApbMaster`` of cocotbext-apb. The core clock is 2.5 ns in
every run, and the runs are listed below. The APB periods are not multiples
of the core period, so the phase of the two clocks drifts through each run.
Accesses whose outcome depends on a reset use a direct bus driver in the
same file.

.. table:: Unit test runs

   =============  ======================================  ==========  ===============
   Run            Build                                   APB clock   Core to APB
   =============  ======================================  ==========  ===============
   ``full``       four channels, Chase, scheduler,        7.3 ns      about 3:1
                  histograms
   ``full_2to1``  same                                    4.9 ns      about 2:1
   ``full_1to1``  same                                    2.7 ns      about 1:1
   ``full_1to2``  same                                    1.3 ns      about 1:2
   ``no_hist``    four channels without histograms        7.3 ns      about 3:1
   ``single``     one channel without scheduler, Chase    1.9 ns      about 1:1.3
                  or histograms
   =============  ======================================  ==========  ===============

Every run executes every test below.

.. table:: Unit tests

   ==========================  ===========================================================
   Test                        Checks
   ==========================  ===========================================================
   ``test_reset_values``       every register, VERSION included, and the configuration
                               outputs after reset
   ``test_access_types``       RW with reserved bits, byte strobes, RO and WO registers
   ``test_unmapped``           PSLVERR with no effect on every class of unmapped address,
                               every histogram address of a build without histograms
   ``test_snapshot_counting``  snapshots against random traffic, exact to the cycle of
                               the SNAPSHOT write; an event in that cycle; wrap of 32-bit
                               and 48-bit counters; LATE_REJECT by its value
   ``test_histograms``         bins and the clamp into bin 15
   ``test_map_write``          refusal with PSLVERR for each missing reset, a pending
                               closing beat and a busy flip path, STATUS[8] and STATUS[9],
                               the busy input of the write's own cycle, MAP_CLR, the retry
                               rule, acceptance
   ``test_interrupts``         every event of every channel, W1C, enable, ``o_irq``, an
                               event in the cycle of its clear
   ``test_core_reset``         core reset at six points of an access, accesses inside the
                               reset with PSLVERR at most 35 APB cycles after their setup
                               phase, one set up as the reset starts, an access in the
                               first APB cycle after the reset
   ``test_short_core_reset``   core resets of one to four core cycles alone at six phases,
                               each followed by a SNAPSHOT write set up in the first APB
                               cycle after it, which completes without PSLVERR and is
                               applied once
   ``test_apb_reset``          APB reset at each point of an access, the abandoned access
                               whole or absent, counters running on, an access set up in
                               the first APB cycle after the reset
   ``test_apb_reset_pair``     two APB resets a few APB cycles apart cutting an access, then
                               two SNAPSHOT writes, each applied once before its PREADY;
                               an access cut in its setup phase has no effect
   ``test_apb_reset_startup``  APB resets close together as the core leaves its reset, then
                               two SNAPSHOT writes without PSLVERR, each applied once
   ``test_both_resets``        core and APB resets close together in both orders cutting an
                               access: at most one application, defaults restored, an
                               access in the first APB cycle after both end
   ``test_regs_header``        the C header against the register map
   ==========================  ===========================================================

Run it with ``python -m pytest dv/unit/csr`` from the repository root, in
about two and a half minutes.

``tb_csr_x.sv`` starts the full and the single-channel builds with every
flop unknown, releases the two resets apart, resets each domain alone, and
fails if an output or a control flop of the crossing is unknown after its
domain leaves reset or if an access returns a wrong value. ``make test``
runs it in a four-state simulator (``tools/README.rst``).

The crossing proof (``formal/asb_csr.sby``) has the tasks below, all on the
smallest build with the two clocks derived from one base clock at any ratio
from 1:2 to 2:1 and ideal synchronizers. Each property is a single
expression over harness counters, and the depths are in base cycles.

.. table:: Crossing proofs

   ===================  ===========================  =============================================
   Task                 Resets                       Properties
   ===================  ===========================  =============================================
   ``steady``           both at start-up only; no    an access ends within 48 base cycles
                        access before the link
                        opens
   ``apb_reset``        APB reset at any time        the link opens within 96 base cycles of both
                                                     resets being high
   ``apb_reset_order``  APB reset at any time        a request is applied at most once, and a
                                                     completed access exactly once
   ``core_reset``       core reset at any time       at most once; an access completed without
                                                     PSLVERR exactly once; an access made while
                                                     the core reset is held ends with PSLVERR,
                                                     its access phase at most 34 APB cycles long
   ===================  ===========================  =============================================

The results of these tasks on the design as it stands are listed below.
They were run by the recipe of ``make formal`` with ``FORMAL_TIMEOUT=2400``,
two tasks at a time, on a shared 8-core machine with a load average between
30 and 37. Under that load ``steady``, ``apb_reset_order`` and
``core_reset`` ran past the default limit of 600 s, which ``make formal``
reports as a failure.

.. table:: Crossing proof results

   ===================  ==========================  =========
   Task                 Result                      Time
   ===================  ==========================  =========
   ``steady``           bounded, depth 128          715 s
   ``apb_reset``        proved, unbounded (PDR)     201 s
   ``apb_reset_order``  bounded, depth 128          1,661 s
   ``core_reset``       bounded, depth 128          893 s
   ===================  ==========================  =========

The link bound grew from 48 to 96 base cycles and the steady task makes no
access before the link has opened, because the link now needs two round
trips through the synchronizers after a reset. ``apb_reset_order`` was
proved unbounded before the link was added. With the link, PDR had finished
neither it nor ``core_reset`` after 20 minutes, so both are bounded at the
depth of the steady task. The link bound is left out of them, because
``apb_reset`` proves it under the same resets.
