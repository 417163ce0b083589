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
slave, ``asb_csr_apb``, runs on ``i_pclk``. The slave and the core side of
the crossing form the library module ``asb_csr_crossing``, which Assabet-PAS
uses as well, and which hands each access to the register file as one
``o_exec`` cycle with the captured address and data. Each access crosses
to the core by a two-phase request and acknowledge handshake through ``asb_sync``, is
applied in one core cycle, and completes on the APB when the acknowledge
returns with an answer word that says whether it was applied. The core
side of the crossing keeps running through a core reset, and an APB reset
indication with its echo brings the two sides back in step after an APB
reset. The register map is the one of the Assabet-FEC Interface, section 4,
and ``sw/asb_regs.h`` gives it to software. The unit is split into the
modules of the following table.

.. table:: Submodules

   ======================  ===========  ==========================================
   Module                  Clock        Content
   ======================  ===========  ==========================================
   ``asb_csr_apb``         ``i_pclk``   APB4 slave, request side of the crossing
   ``asb_csr_crossing``    both         the slave and the core side of the
                                        crossing
   ``asb_csr``             ``i_clk``    registers, interrupts, decode
   ``asb_csr_cnt``         ``i_clk``    counters and shadows of one channel
   ``asb_csr_hist``        ``i_clk``    histogram and shadows of one channel
   ======================  ===========  ==========================================

2 Ports
=======

The parameters of ``asb_csr`` are listed below. The build parameters are
those of ``asb_top``.

.. table:: Parameters of asb_csr

   ==============  =========  =====================================================
   Parameter       Default    Description
   ==============  =========  =====================================================
   ``NUM_CH``      4          channels of the build, 1 in the single-400G build
   ``CHASE_EN``    1          Chase decoder built, reported in BUILD
   ``SCHED_EN``    1          scheduler built, MAP writable
   ``HIST_EN``     1          histograms built and mapped
   ==============  =========  =====================================================

``asb_csr_apb`` has two timing parameters of its own, ``GRACE`` (32 APB
cycles, the wait of an access for a ready crossing) and ``SETTLE`` (14 APB
cycles, the time after an APB reset in which the echo is ignored).

The ports of ``asb_csr`` are listed below. The APB ports are in the
``i_pclk`` domain and all others in the core clock domain.

.. table:: Ports of asb_csr

   ==================  ===  ======================  ===============================================
   Port                Dir  Width                   Description
   ==================  ===  ======================  ===============================================
   ``i_clk``           in   1                       core clock
   ``i_rst_n``         in   1                       core reset, synchronous, active low
   ``i_pclk``          in   1                       APB clock
   ``i_presetn``       in   1                       APB reset, synchronous, active low
   ``i_psel``          in   1                       APB select
   ``i_penable``       in   1                       APB enable
   ``i_pwrite``        in   1                       APB write
   ``i_paddr``         in   12                      byte address
   ``i_pwdata``        in   32                      write data
   ``i_pstrb``         in   4                       byte strobes
   ``i_pprot``         in   3                       ignored
   ``o_prdata``        out  32                      read data
   ``o_pready``        out  1                       access complete
   ``o_pslverr``       out  1                       access refused or unmapped
   ``o_cfg``           out  ``cfg_t``               map, soft resets, scales and lock settings
   ``i_stat``          in   ``stat_t`` per channel  statistics increments, section 6
   ``i_locked``        in   1 per channel           frame lock, read in STATUS
   ``i_hist_valid``    in   1 per channel           decode slot count valid, section 6
   ``i_hist_slots``    in   10 per channel          decode slots of a block time
   ``i_map_busy``      in   1                       closing beat pending or flip path busy
   ``o_irq``           out  1                       interrupt, section 7
   ==================  ===  ======================  ===============================================

3 Crossing
==========

Each access crosses to the core as a two-phase handshake. At the first
access cycle the APB side captures the address, data, strobes and direction,
holds them, and inverts ``req``. The held payload also carries ``tag``, the
new value of ``req``. The core side sees ``req`` through ``asb_sync``, and a
request is pending while ``req`` differs from ``ack``. The core copies the
payload, applies the access in the next cycle (state EXEC) and inverts
``ack``. In the same cycle it writes the answer word: the read data, the
error flag of section 5, ``applied`` and ``retry``. The APB side sees
``ack`` through ``asb_sync`` and reads the answer word in the first cycle in
which ``ack`` equals ``req``. The word was written at the edge that moved
``ack``, so it has been stable for at least one APB cycle by then. With a
7.3 ns APB clock and a 2.5 ns core clock an access ends about seven APB
cycles after its setup phase.

The outcome of an access is decided by the answer word alone, as listed
below. The APB side never infers it from the time at which a reset
indication arrives, so the latency of the synchronizers cannot change it.

.. table:: Answers

   =========  =======  ==================================================  ============================
   applied    retry    Written by the core when                            APB side
   =========  =======  ==================================================  ============================
   1          0        the access was applied (EXEC, core out of reset)    PREADY, PSLVERR if the
                                                                           error flag is set
   0          0        the core reset was asserted in the cycle in         PREADY with PSLVERR
                       which it would have taken or applied the
                       request
   0          1        the toggle was moved back by an APB reset (tag      request sent again
                       differs), or the core was realigning to the
                       APB indication
   =========  =======  ==================================================  ============================

Two indications cross besides the toggles. The APB side sends ``link_rst``,
and the core sends an echo of it (``link_echo``) and ``busy``, which is high
in every core reset cycle and the one after it. ``busy`` only holds new
requests back on the APB side. A request that crosses while the core is in
reset is answered as refused, so a late or missed ``busy`` changes no
outcome. The APB side is ready to send while its link is UP, it does not see
the echo and it does not see ``busy``. A new access is taken only while no
request is pending, and an access that finds the APB side not ready for 32
APB cycles, counted from its first access cycle, ends with PSLVERR.

The APB side of the link has the states below.

.. table:: Link states, APB side

   ========  ============  ===========  =====================================================
   State     link_rst_r    link_up_r    Leaves to
   ========  ============  ===========  =====================================================
   RESET     1             0            JOIN when the echo is seen high, ``SETTLE`` APB
                                        cycles or more after the APB reset
   JOIN      0             0            UP when the echo is seen low
   UP        0             1            RESET only through the APB reset
   ========  ============  ===========  =====================================================

The core raises the echo in every cycle in which it sees ``link_rst``, and
lowers it only once ``link_rst`` is gone and the core is idle with ``ack``
equal to the ``req`` it sees. The echo therefore falls after the core has
answered every request sent before the APB reset, and after it has seen
the toggle at its reset value.

The core side has the two states below.

.. table:: Core side states

   ========  ================================================================
   State     Leaves to
   ========  ================================================================
   IDLE      EXEC when a request is pending, its tag matches ``req``, the
             core is out of reset and ``link_rst`` is not seen
   EXEC      IDLE after one cycle, the access applied (or refused in a core
             reset), the answer written and ``ack`` inverted
   ========  ================================================================

The APB side has the three states below.

.. table:: APB side states

   ========  =====================================================================
   State     Meaning
   ========  =====================================================================
   IDLE      take an access: request it when the side is ready and no request is
             pending, or end it with PSLVERR when the side is not ready for 32
             APB cycles
   REQ       wait until ``ack`` equals ``req``, then act on the answer word
   DONE      the PREADY cycle of an answered access
   ========  =====================================================================

4 Resets
========

Every control flop of the APB side is reset by the APB reset: the toggle,
the link flops, the state machine, its synchronizer and the APB outputs.
The request payload and the answer word are data and keep their value.

The core side of the crossing is not reset by the core reset: the
synchronizer of ``req`` and ``link_rst``, ``ack``, the core state, the echo
and the answer word. A cleared ``ack`` or a cleared synchronizer would read
as a new request, and an answer already written would be lost. These flops
are reset instead by the APB reset through ``link_rst``: while the core sees
it, the core state returns to IDLE and ``ack`` copies ``req``. The
synchronizer fills from the APB side's flops, which the APB reset defines.
The APB side holds ``link_rst`` until the core has echoed it, so an APB
reset at power-up of any length defines this side once the core clock
runs.

A core reset clears the registers, the counters and the interrupt state.
The crossing keeps running through it. A request the core applied before
the reset keeps its answer, and the access ends OKAY, so it counts as
applied once and the reset then clears what it wrote. A request that the
core takes up while the reset is asserted is answered as refused and ends
with PSLVERR, never applied. ``busy`` keeps the APB side from sending new
requests during the reset, so an access made while the core is held in
reset waits 32 APB cycles and ends with PSLVERR. Its access phase lasts at
most 34 APB cycles, the PREADY cycle included. An access set up after the
reset ends waits at most for ``busy`` to fall and completes normally.

An APB reset clears the APB side only, and moves ``req`` back to zero.
PREADY is the registered completion gated by ``i_presetn``, so no access
completes at an edge that resets the APB side, the first one included. A
request the core has already taken is applied once, whole, because the
payload is held. A toggle that the reset moved back keeps the old tag, so
the core answers it with ``retry`` and never applies it. The link then
stays closed until the core has echoed ``link_rst`` and lowered the echo
again, which happens only after every earlier request has been answered.
The register file, the counters and the configuration outputs are
untouched.

An echo that the core launched before it saw the indication of this APB
reset can still arrive up to four core cycles plus four APB cycles after
the reset began. After APB resets in quick succession such a late echo,
high and then low, would take the APB side through RESET and JOIN before
the core has seen the new reset, and a request sent then could meet one
still in flight from before. The APB side therefore ignores the echo for
``SETTLE`` (14) APB cycles after the reset, which covers that time while the
core clock period is at most twice the APB period. This is the one place
where the crossing rests on the synchronizer latency, and only on its upper
bound of three cycles. The link then reopens
within 5 core cycles plus 20 APB cycles after the APB reset ends.

When both resets come close together, each acts as it does alone. The core
side keeps answering through the core reset, and the APB side waits for the
link as after an APB reset alone.

5 Register behaviour
====================

Addresses are decoded on ``paddr[11:8]`` (page), the channel in
``paddr[7:6]`` and the word in ``paddr[5:2]``. An address with ``paddr[1:0]``
not zero, an address past VERSION in page 0, a channel absent from the build,
a histogram address in a build without ``HIST_EN``, and any page above 2 end
with PSLVERR and no effect. The access rules are listed below.

.. table:: Access rules

   =================  ==================================================================
   Register           Behaviour
   =================  ==================================================================
   RW                 byte strobes select the bytes written, reserved bits read zero
   RO                 writes are ignored without error
   INT_STATUS         a written 1 clears its bit where its byte is strobed, an event in
                      the cycle of the clear keeps the bit set
   SNAPSHOT, MAP_CLR  act on bit 0 when byte 0 is strobed, read as zero
   MAP                applied only when every channel of the build has RX_RST and TX_RST
                      set and ``i_map_busy`` is low in the core cycle of the write,
                      otherwise refused with PSLVERR and STATUS[8] set. A write without
                      byte 0 strobed has no effect. Reads 0 in a build without
                      ``SCHED_EN``.
   STATUS             bit 9 reads ``!i_map_busy`` of the cycle of the read
   VERSION            a constant built from ``VERSION_MAJOR`` and ``VERSION_MINOR``,
                      which are changed together with the Interface document
   =================  ==================================================================

RX_RST, TX_RST, INT_STATUS and INT_ENABLE implement only the bits of the
channels of the build.

6 Counters and histograms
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

7 Interrupts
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

8 Verification
==============

``dv/unit/csr/test_csr.py`` runs under cocotb, with an ``ApbMaster`` of cocotbext-apb. The core clock is 2.5 ns in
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

Every run executes every test below but the last two, which name their own runs.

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
                               the SNAPSHOT write, an event in that cycle, wrap of 32-bit
                               and 48-bit counters, LATE_REJECT by its value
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
                               two SNAPSHOT writes, each applied once before its PREADY,
                               an access cut in its setup phase without effect
   ``test_apb_reset_startup``  APB resets close together as the core leaves its reset, then
                               two SNAPSHOT writes without PSLVERR, each applied once
   ``test_both_resets``        core and APB resets close together in both orders cutting an
                               access: at most one application, defaults restored, an
                               access in the first APB cycle after both end
   ``test_regs_header``        the C header against the register map
   ``test_clock_stop``         the core clock stopped while a write waits (OKAY once it
                               runs), and stopped 0 to 3 core edges after both resets end
                               (PSLVERR after 32 pclk cycles, not applied), with the
                               checker's bounds held only while the core clock runs; run
                               on the full build at APB periods of 7.3, 5, 10 and 1.3 ns
                               and on the single-channel build at 1.9 ns
   ``test_checker_catches``    a copy of the APB slave with PREADY held low, a deliberate
                               test bug never applied to the product, at APB periods of
                               5 and 10 ns with the core clock running: the run must stop
                               on ``a_complete``
   ==========================  ===========================================================

Run it with ``python -m pytest dv/unit/csr`` from the repository root, in
about two and a half minutes.

``tb_csr_x.sv`` starts the full and the single-channel builds with every
flop unknown, releases the two resets apart, resets each domain alone, and
fails if an output or a control flop of the crossing is unknown after its
domain leaves reset or if an access returns a wrong value. ``make test``
runs it in a four-state simulator (Tools of the Flow, section 1).

The crossing proof (``formal/asb_csr.sby``) runs on the smallest build. It
replaces ``asb_sync`` by a model (``formal/asb_sync_fv.sv``) in which each
change of each bit leaves after two or three destination edges, chosen by a
free input at every edge, with no change lost or overtaken. The two clocks
are free inputs, with at most three core edges between two APB edges and
at most two APB edges between two core edges, which every APB period from
1.3 ns to 7.3 ns meets against 2.5 ns. The payload is narrowed to SCALE or
an unmapped address and one data bit. Each task starts from an idle
crossing with the link open and holds one reset high throughout. The
properties are single expressions over harness flags and counters, listed
below.

.. table:: Crossing properties

   ================  ==================================================================
   Property          Check
   ================  ==================================================================
   ``f_at_most``     a request is applied at most once
   ``f_okay_once``   an access answered OKAY was applied exactly once
   ``f_err_none``    an access that ends with PSLVERR without an applied answer was
                     not applied
   ``f_err_once``    an access that ends with the PSLVERR of the register map was
                     applied once
   ``f_clean_ok``    an access set up after every reset edge and with no reset until
                     PREADY is applied and answered (window of 0 cycles)
   ``f_not_hung``    with both resets high, the APB side is ready again within 30 APB
                     cycles
   ``f_complete``    an access ends within 48 APB cycles (``steady`` only)
   ``f_reset_err``   an access with the core reset low at every core edge from its
                     setup phase ends with PSLVERR, not applied (``core_reset`` only)
   ``f_reset_wait``  such an access has at most 33 access cycles (``core_reset`` only)
   ================  ==================================================================

The tasks are bounded model checks of 48 steps. Each clock needs two steps
per edge and both may rise in one step, so 48 steps hold up to 24 edges of
each clock. An access from the idle state takes 7 APB and 5 core edges, so
the depth covers an access that meets a core reset at any of its cycles, at
every interleaving whose trace fits in 48 steps. An APB reset takes at least 14 APB edges to reopen the link, so the
``apb_reset`` task covers an access cut by one or more APB resets and the
reopening, but not always the access after it. The depth does not reach
the 32-cycle wait of an access held in core reset, so ``f_reset_wait`` and
the ready bound of ``f_not_hung`` are checked here only as far as the depth
goes, and in full only by the same properties in ``dv/sva/asb_csr_sva.sv``,
which the unit tests run. At depth 60 the ``apb_reset`` task passed in
470 s, too close to the limit of ``make formal``. Unbounded proofs by PDR did
not finish within 600 s on this model. Start-up from unknown flops is
covered by ``tb_csr_x.sv``, not by the proof. The results are listed below.

.. table:: Crossing proof results

   ===============  ========================  =====================================  =======
   Task             Resets                    Result                                 Time
   ===============  ========================  =====================================  =======
   ``steady``       none                      bounded, depth 48                      208 s
   ``core_reset``   core reset at any time    bounded, depth 48                      310 s
   ``apb_reset``    APB reset at any time     bounded, depth 48                      487 s
   ===============  ========================  =====================================  =======

Each run was made by ``formal/sby_run.sh`` with its 600 s limit, one or two
tasks at a time on a shared 8-core machine at load averages between about
25 and 70. An earlier run of ``core_reset`` at a load average of about 65 timed
out (818 s), and ``apb_reset`` ends close to the limit, so a loaded machine
can fail ``make formal`` by time-out.
