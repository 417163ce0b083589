.. ============================================================================
.. frm_rx.rst : frame aligner unit
.. ============================================================================

##################
asb_frm_rx
##################

1 Design
========

``asb_frm_rx`` finds the superframe markers on the hard decisions of the
demapper's LLR bus, rotates the bus so that every output cycle starts at
symbol 0 of a channel cycle, runs the receive calendar and tags each output
cycle with its slot, channel, superframe position, epoch and live flag. The
line format and the alignment rules are those of the Assabet-FEC
Specification, sections 3.4, 3.7 and 4.2. Each channel has its own lock
machine.

The unit is a fixed pipeline with no stall. Every valid input cycle gives
one tagged output cycle exactly six clocks later, and a clock without
``i_valid`` gives a clock without ``o_valid``. The output cycle presented
with input cycle ``k`` is called aligned cycle ``k - 1``. It holds symbols
``o`` to 159 of input cycle ``k - 1`` followed by symbols 0 to ``o - 1`` of
input cycle ``k``, where ``o`` is the rotation. Before the first valid cycle
after a core reset the previous input cycle reads as all-zero LLRs, so the
first valid input also gives an output.

The unit is built from the four modules listed below.

.. table:: Modules

   =====================  ==============================================================
   Module                 Content
   =====================  ==============================================================
   ``asb_frm_rx``         configuration and hard-decision registers, LLR delay, output
                          tag delay
   ``asb_frm_rx_cmp``     marker mismatch counts and descriptor vote at the 160 offsets,
                          threshold, lowest candidate
   ``asb_frm_rx_lock``    search or held rotation, calendar, lock machines, position and
                          epoch counters, tag
   ``asb_frm_rx_rot``     rotation of the LLR bus in two log-shifter stages
   =====================  ==============================================================

The pipeline stages are listed below, counted from the clock ``n`` in which
input cycle ``k`` is presented at ``i_valid``.

.. table:: Pipeline

   =====  ==========  ===========================================================
   Stage  Clock       Work
   =====  ==========  ===========================================================
   S0     ``n``       window of input ``k - 1`` (registered hard decisions) and
                      the first 23 symbols of input ``k``
   C1     ``n + 1``   mismatch counts of the two marker halves, descriptor vote
   C2     ``n + 2``   threshold, candidate flag and named channel per offset
   C3     ``n + 3``   lowest candidate offset, lock decision at the end of the
                      clock
   L      ``n + 4``   rotation, tag and lock state of aligned cycle ``k - 1``
   R1     ``n + 5``   rotation by multiples of 16 symbols (175 symbols kept)
   R2     ``n + 6``   ``o_valid``, ``o_llr``, ``o_tag``, ``o_lof``, ``o_lock`` and
                      ``o_locked`` of aligned cycle ``k - 1``
   =====  ==========  ===========================================================

The LLRs wait four clocks for the decision of their own aligned cycle, and
the previous input cycle is held at the end of that delay for the rotation.
The rotation of a cycle must be known from that cycle's own compare, because
a match found by the search with a lock count of 1 restarts the chain at the
matched cycle.

2 Ports
=======

The ports are those of the instance in ``asb_top`` and are listed below.
Every configuration input is registered once before use. These registers
load in every clock, reset included, so a valid cycle in the first clock
after a reset is already compared under the configured map and threshold.

.. table:: Ports

   ==================  =====  ==============  ==================================================
   Port                Dir    Width           Meaning
   ==================  =====  ==============  ==================================================
   ``i_clk``           in     1               core clock
   ``i_rst_n``         in     1               synchronous reset, active low
   ``i_valid``         in     1               LLR cycle valid
   ``i_llr``           in     ``llr_bus_t``   1,280 LLRs, line bit ``b = 8 s + k``
   ``i_map``           in     ``map_e``       channel map, taken as 1x400G when ``NUM_CH`` is 1
   ``i_rx_rst``        in     ``NUM_CH``      receive soft reset per channel
   ``i_sync_thr``      in     4               SYNC.THR, marker mismatches allowed
   ``i_lock_cnt``      in     4               SYNC.LOCK, 0 acts as 1
   ``i_unlock_cnt``    in     4               SYNC.UNLOCK, 0 acts as 1
   ``o_valid``         out    1               ``i_valid`` six clocks later
   ``o_llr``           out    ``llr_bus_t``   aligned cycle
   ``o_tag``           out    ``rx_tag_t``    slot, channel, ``sf_pos``, epoch and live flag
   ``o_locked``        out    ``NUM_CH``      channel in LOCKED
   ``o_lof``           out    ``NUM_CH``      loss of frame, one-cycle pulse with ``o_valid``
   ``o_lock``          out    ``NUM_CH``      restart, one-cycle pulse with ``o_valid``
   ==================  =====  ==============  ==================================================

``NUM_CH`` is 4, or 1 in the single-channel build. ``o_lof`` and ``o_lock``
are high only in the output cycle whose own marker caused them, and
``o_locked`` steps with the same cycle. ``o_llr`` and ``o_tag`` are
undefined while ``o_valid`` is low.

3 Marker compare
================

The window of aligned cycle ``k - 1`` is the 1,280 hard decisions of input
cycle ``k - 1`` followed by the first 184 of input cycle ``k``, so the 24
symbols of marker and descriptor are complete at every offset. At offset
``o`` the marker is window bits ``8 o`` to ``8 o + 63`` and the descriptor
is window bits ``8 o + 128`` to ``8 o + 191``. A hard decision is 1 when the
LLR is negative.

C1 counts the mismatches of the two 32-bit marker halves against
``FRAME_MARKER`` with adder trees. The copies of descriptor field ``f`` are
field ``f`` (direct) and field ``f + 4`` (inverted) of the eight descriptor
symbols. C1 therefore builds eight bit lanes of the window, one per field,
and counts 16 adjacent lane bits per field and offset. Nine or more votes
set the field, and eight votes are a tie. C2 adds the halves and marks the
offset a candidate when the sum is at most SYNC.THR, no field is tied, the
map fields equal the configured map and the channel fields name a channel
of that map. C3 drops the candidates that name a channel in receive soft
reset, takes the lowest remaining candidate offset and its channel with a
binary tree over 256 leaves, and passes the candidate flags and channels of
all 160 offsets on to the lock stage. C3 reads ``i_rx_rst`` as it comes in,
one cycle ahead of the lock stage, so both stages see the same soft reset
for one aligned cycle.

4 Search and held rotation
==========================

The lock stage works in one of the two modes below, chosen from the lock
states before the aligned cycle.

.. table:: Modes

   ==========  ==============================  ========================================================
   Mode        When                            Behaviour
   ==========  ==============================  ========================================================
   search      every channel in HUNT (a        The lowest candidate of the whole window that names a
               channel in receive soft reset   channel out of receive soft reset, if any, sets the
               counts as HUNT)                 rotation to its offset and the slot of this cycle to the
                                               first slot of the channel it names, and is a match for
                                               that channel. Candidates of channels in soft reset are
                                               ignored wherever they lie.
   held        any channel in PRESYNC or       The rotation and calendar phase are kept. The cycle
               LOCKED                          matches its owner when offset ``rotation`` (its symbol
                                               0) is a candidate naming the owner and, except in
                                               1x400G, the slot is the owner's first slot.
   ==========  ==============================  ========================================================

The rotation is held from PRESYNC on, not only from LOCKED. A channel in
PRESYNC checks its next marker at symbol 0, and a search in that time could
move the rotation away from it. A false match in random data can therefore
hold the line for one superframe of that channel. In 1x400G the first slot
of channel 0 is slot 0, so a search sets slot 0, and later superframes start
in slots 2 and 0 in turn.

The calendar slot advances by one on every valid cycle and is the slot of
the tag. The owner of the cycle is ``slot_owner(map, slot)``.

5 Lock machines
===============

Each channel keeps its lock state, a count, a marker position and a chain
position, both counting its own cycles from 0 to 1,529, and a 4-bit epoch.
Only the owner of a cycle changes state in it. The events of one own cycle
are given below, with SYNC.LOCK and SYNC.UNLOCK taken as 1 when they are 0.

.. table:: Lock machine, per own cycle

   ========  =======================  ==================================================
   State     Condition                Action
   ========  =======================  ==================================================
   HUNT      match                    Marker position 0. A restart when SYNC.LOCK is 1,
                                      else PRESYNC with count 1.
   PRESYNC   marker position 0,       Count + 1, and a restart when it reaches
             match                    SYNC.LOCK.
   PRESYNC   marker position 0, miss  HUNT with count 0.
   LOCKED    marker position 0,       Count 0.
             match
   LOCKED    marker position 0, miss  Count + 1. At SYNC.UNLOCK a loss of frame.
   any       other positions          No change.
   ========  =======================  ==================================================

Both positions advance by one on every own cycle, so the chain position
keeps counting through loss of frame and hunt. The marker position follows
the last match in HUNT or PRESYNC and equals the chain position from a
restart on.

6 Restart and loss of frame
===========================

The tag carries the owner's state after the cycle. ``sf_pos`` is the chain
position of the cycle, the epoch is the value after any restart or loss of
frame in the cycle, and ``live`` is set when the owner is LOCKED after the
cycle. The table below gives what each event shows at the outputs in the
output cycle of the marker that caused it.

.. table:: Events at the outputs

   ===================  ==================================================================
   Event                Outputs
   ===================  ==================================================================
   restart              ``o_lock`` pulse, ``o_locked`` rises, the cycle is live with
                        ``sf_pos`` 0 and the epoch advanced by one. The chain restarts
                        at this superframe.
   loss of frame        ``o_lof`` pulse, ``o_locked`` falls, the cycle is not live and
                        carries the epoch advanced by one. ``sf_pos`` keeps counting.
   receive soft reset   No pulse. ``o_locked`` falls and the epoch advances once at the
                        rising edge of ``i_rx_rst``.
   ===================  ==================================================================

A receive soft reset holds the channel in HUNT with count 0 in every clock
while ``i_rx_rst`` is high. The channel's positions keep counting, and its
cycles are not live. Other channels are not affected, except that the
search mode resumes when no channel is left out of HUNT.

``i_rx_rst`` is registered once, and the lock stage uses the registered
value at the clock edge at which it decides. The aligned cycle completed
by the input in clock ``n`` is decided at the end of clock ``n + 3`` with
the value that ``i_rx_rst`` had in clock ``n + 2``. ``o_locked`` of a
channel falls four clocks after ``i_rx_rst`` rises, whether cycles are
valid or not.

7 Resources and timing
======================

Synthesis of the four-channel build at the slow corner of ASAP7 with the
unit constraints (2,500 ps, 30 % of the period for input and output delays)
gave the figures below.

.. table:: Synthesis estimate

   ======================  ===================
   Quantity                asb_frm_rx
   ======================  ===================
   Cells                   194,462
   Registers               50,169
   Cell area               29,228 um2
   Slack                   202 ps
   ======================  ===================

The longest path runs from the rotation register through the four levels
of the first shifter stage, whose selects each fan out to 12,800
multiplexers. Synthesis trades the spare time for area, and a build for
speed would have about 1.35 ns to spare. The registers of the RTL are counted by group below.

.. table:: Registers

   ===============================  ========  ===================================
   Group                            Flops     Note
   ===============================  ========  ===================================
   LLR delay and previous cycle     32,000    five cycles of 6,400 bits
   rotation stages                  13,400    175 and 160 symbols of 40 bits
   compare stages                   3,360     21 bits per offset
   hard decisions of last cycle     1,280
   lock stage, tag, status, config  280       approximate
   ===============================  ========  ===================================

The LLR delay is the price of deciding the rotation of a cycle from its own
compare. Each rotation level shifts by a constant, so every level is one row
of 2:1 multiplexers with its select taken from a register. The popcounts add
neighbouring fields in place. The operand bits above each partial sum are
constant zero, so no carry crosses a field and each step is a row of small
independent adders. The candidate flags are padded to 256 entries before
the held rotation selects one, so that no read can pass their end.

8 Assertions
============

The assertions below run in every simulation of the unit.

.. table:: Assertions

   ======================  ========================================================
   Assertion               Property
   ======================  ========================================================
   ``a_off_range``         the chosen offset lies below 160 and holds a candidate
                           of a channel out of soft reset
   ``a_found_any``         a candidate is found exactly when any offset holds one
                           of a channel out of soft reset
   ``a_lowest``            no such candidate lies below the chosen offset
   ``a_take_not_reset``    a search match never names a channel in soft reset
   ``a_rot_range``         the rotation lies below 160 (lock and rotation stages)
   ``a_rot_held``          the rotation does not change while any channel is out
                           of HUNT
   ``a_take_search``       a search match is taken only in search mode, for the
                           channel it names
   ``a_tag_owner``         the tag channel is the owner of the tag slot
   ``a_tag_pos_range``     the tag ``sf_pos`` lies below 1,530
   ``a_live_locked``       a live output cycle belongs to a locked channel
   ``a_pulse_owner``       ``o_lof`` and ``o_lock`` come with a valid cycle and
                           only for the tag channel
   ``a_restart_tag``       a restart cycle is live with ``sf_pos`` 0
   ``a_lof_tag``           a loss-of-frame cycle is not live
   ``a_pos_range``         both positions of every channel lie below 1,530
   ``a_state_legal``       every lock state is HUNT, PRESYNC or LOCKED
   ``a_hunt_count``        the count is 0 in HUNT
   ``a_presync_count``     the count is nonzero in PRESYNC
   ``a_locked_frame``      the marker and chain positions agree in LOCKED
   ``a_state_step``        HUNT goes to LOCKED directly only with a lock count of 1
   ``a_lock_entry``        ``o_lock`` rises ``o_locked`` from HUNT or PRESYNC
   ``a_lof_exit``          ``o_lof`` drops ``o_locked`` from LOCKED
   ``a_pulse_excl``        ``o_lof`` and ``o_lock`` never fire together
   ``a_reset_hunt``        a channel in receive soft reset is in HUNT
   ``a_valid_follows``     the valid bit of each stage is that of the stage before
   ``a_data_aligned``      the LLR delay and the lock stage carry the same cycle
   ``a_latency``           every valid input gives ``o_valid`` six clocks later
   ``a_no_extra``          every ``o_valid`` has its valid input
   ``a_pulse_on_valid``    ``o_lof`` and ``o_lock`` fire only with ``o_valid``
   ======================  ========================================================

9 Verification
==============

``dv/unit/frm_rx/test_frm_rx.py`` runs the four-channel and the
single-channel build side by side in the harness
``dv/unit/frm_rx/tb_frm_rx.sv`` from a random initial state, with assertions on, and compares every output
cycle with the model in ``dv/unit/frm_rx/frm_rx_model.py``. The model is
written from the specification. It searches its own window bit by bit with
the vote rule and runs the lock machines, calendar, positions and epochs.
The checks are the valid flag, every tag field, ``o_lof``, ``o_lock`` and
``o_locked`` in every clock, and a 64-bit position-salted hash of ``o_llr``
in every output cycle. The whole bus is compared bit for bit in every cycle
at a superframe start and in one cycle in a hundred. Live cycles are also
checked against the transmit schedule alone. Their rotation must equal the
line offset, their channel and slot must be the transmitter's and their
``sf_pos`` must be the transmitter's superframe position.

The harness expands each line cycle in hardware from a seed, with up to two
overlays of 24 symbols (marker, filler and descriptor) at chosen aligned
symbols, and delays the aligned stream by a line offset. The model builds the
same stream in NumPy. Every input of the aligner is registered in the
harness, because each write to a wide bus through the simulator interface
costs far more than a clock. Valid cycles have random gaps of one cycle (5
to 20 percent) and bursts of 2 to 20 empty cycles. The tests are listed
below.

.. table:: Unit tests

   ===============================  ==================================================================
   Test                             Content
   ===============================  ==================================================================
   ``test_offsets``                 acquisition at every offset from 0 to 159 in random order, maps
                                    in turn, random SYNC.THR from 0 to 7 and markers with up to that
                                    many errors, lock at the first marker (SYNC.LOCK 1)
   ``test_1x400_superframes``       1x400G: lock at the second marker with exactly SYNC.THR errors,
                                    lock held over six more superframes with one miss tolerated,
                                    superframe starts in slots 0 and 2 in turn
   ``test_2x200_hysteresis``        2x200G: a PRESYNC miss back to HUNT, lock, a single miss cleared
                                    by the next match, two misses in a row tolerated, loss of frame at
                                    the third (marker over the threshold, descriptor of the other
                                    channel, marker absent, tied map field), re-lock, epochs 1, 2 and
                                    3, the other channel locked throughout
   ``test_1x200_2x100_soft_reset``  1x200G+2x100G: all channels lock, a descriptor naming channel 3
                                    is a miss, receive soft reset of channel 1 for 3,000 cycles while
                                    channels 0 and 2 stay locked, no live cycle of channel 1 until it
                                    re-locks two markers after the release, epoch + 2
   ``test_4x100_zero_counts``       4x100G: SYNC.LOCK and SYNC.UNLOCK of 0, loss of frame at the
                                    first miss (over the threshold, wrong map) and re-lock at the
                                    next marker of that channel while the others stay locked
   ``test_false_markers``           search mode: markers one error over the threshold, a tied
                                    channel field, other maps, a channel absent from the map, a
                                    channel in soft reset, two candidates in one window with the
                                    lowest offset taken. Held mode: a marker in the second slot of a
                                    weight-2 channel, away from symbol 0, naming an absent channel or
                                    another channel, then a match
   ``test_search_past_reset``       2x200G search with channel 1 in soft reset: its candidate at
                                    offset 40 and the marker of channel 0 at offset 100 in one
                                    window, channel 0 locks at offset 100
   ``test_core_reset``              core reset with every channel of 4x100G locked and the pipeline
                                    full, no output during the reset, a valid cycle in the first
                                    clock after it, lock of both channels of 2x200G with epoch 1
   ``test_single_400g``             ``NUM_CH`` 1 with ``i_map`` at 4x100G: lock at the third marker
                                    (SYNC.LOCK 3), a line slip of 9 symbols, loss of frame after two
                                    misses, a new search at the new offset and re-lock, epochs
   ===============================  ==================================================================

The test is run with ``python -m pytest dv/unit/frm_rx`` from the repository
root. It builds with the compiler named by ``ASB_VERILATE`` (default
``verilator``), and ``ASB_COVERAGE=1`` adds line and user coverage. It fails
when any cocotb test fails or when the number of tests reported differs
from the number selected. Without ``test_search_past_reset`` the tests
simulate about 177,000 clocks. Build and run of all nine tests took 230
seconds with the team simulator and two workers, on an eight-core machine
shared with other jobs. With ``ASB_COVERAGE=1`` and Verilator itself, the
test took 136 seconds and the unit reached 231 of 233 lines (99.1 %) and 78
of 79 branch arms (98.7 %). The only arm not reached is the ``default`` arm
of the lock-state case, which no legal state takes.

The five fault rows of the unit (an inverted SYNC.UNLOCK of 0, an inverted
wrap of the marker position, an inverted owner compare in held mode, an
inverted test for a lock count of 1 and an inverted ``o_locked``) were each
applied to a copy of the RTL and caught by the test.
