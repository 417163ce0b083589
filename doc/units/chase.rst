.. ============================================================================
.. chase.rst : inner decoder unit
.. ============================================================================

##################
asb_chase
##################

1 Design
========

``asb_chase`` decodes the ten Hamming (128,119) words of a receive cycle and
delivers their 1,190 information bits, by the Chase rule of section 4.3 of
the Assabet-FEC Specification with the SEC-DED decoding of section 3.2. Word
``l`` takes LLRs ``128 l`` to ``128 l + 127`` and gives
``o_info[119 l +: 119]``. Each word has its own lane, and the lanes share
only the valid and tag pipeline and the sum of changed bits. With
``CHASE_EN`` cleared the lanes are hard-decision SEC-DED decoders with the
same ports. The unit is built from the modules below.

.. table:: Modules

   ===================  ==========================================================
   Module               Content
   ===================  ==========================================================
   ``asb_chase_pkg``    widths, latencies, parity-check columns, the correction
                        table and the list merge function
   ``asb_chase_lrp``    search of the four least reliable positions of a word
   ``asb_chase_lane``   Chase decoder of one word
   ``asb_chase_hard``   SEC-DED decoder of one word, for ``CHASE_EN = 0``
   ``asb_chase``        the ten lanes, valid and tag pipeline, ``o_prefec``
   ===================  ==========================================================

The source order is ``asb_pkg.sv``, ``asb_chase_pkg.sv``,
``asb_chase_lrp.sv``, ``asb_chase_lane.sv``, ``asb_chase_hard.sv``,
``asb_chase.sv``.

2 Ports
=======

The ports are those of the instance in ``asb_top``, with ``LANES`` at its
default of 10, and are listed below. ``LANES`` may be reduced for layout
only.

.. table:: Ports

   ===============  =====  =================  ==========================================================
   Port             Dir    Width              Meaning
   ===============  =====  =================  ==========================================================
   ``i_clk``        in     1                  core clock
   ``i_rst_n``      in     1                  synchronous reset, active low
   ``i_valid``      in     1                  LLRs valid
   ``i_llr``        in     ``128 LANES`` x 5  LLRs (``llr_t``) from -15 to +15
   ``i_tag``        in     ``rx_tag_t``       cycle tag, passed through
   ``o_valid``      out    1                  ``i_valid`` of 9 cycles before (2 without Chase)
   ``o_info``       out    ``119 LANES``      information bits of the chosen words
   ``o_tag``        out    ``rx_tag_t``       ``i_tag`` of the same cycle
   ``o_prefec``     out    6                  bits in which the chosen words differ from the hard
                                              decisions, summed over the ten words; zero while
                                              ``o_valid`` is low
   ===============  =====  =================  ==========================================================

The latency is fixed and no input stalls the unit. Only the valid pipeline
and ``o_prefec`` are reset. ``o_info`` and ``o_tag`` are undefined while
``o_valid`` is low. The inputs are expected from registers.

3 Chase lane
============

3.1 Least reliable positions
----------------------------

``asb_chase_lrp`` sorts by a tree of seven merge levels, from 128 entries to
one list. Each list holds, in order, the four least reliable entries of its
subtree as pairs of reliability and bit index. Every index of the lower
subtree is below every index of the upper one, so a tie in reliability goes
to the lower list and only the 4-bit reliabilities are compared. The place
of an entry in the merged list is its own rank plus the number of entries of
the other list ahead of it, which needs 10 comparisons per merge, and
entries placed fourth or later drop. Index bits that are fixed within a
subtree are constants and drop out in synthesis.

3.2 Test patterns and candidates
--------------------------------

The syndrome and parity of each test pattern are formed from those of the
hard decision ``y`` and the columns of the four positions. For a pattern with
odd parity, the correction table gives the bit named by its syndrome (bit
127 for a zero syndrome), and a 256-way choice indexed by the syndrome gives
the reliability of that bit. The metric is the sum of the reliabilities of
the flipped positions plus that of the corrected bit.

A correction that lands on a position flipped by its own pattern undoes the
flip, and is still costed as an added bit. Such a pattern always loses to
the pattern without that flip, which gives the same word with a metric no
larger and a lower number, so the choice is unchanged. The assertion
``a_fix_apart`` checks that a chosen word never has this case. The number of
changed bits of the chosen word is therefore the number of flips of its
pattern plus one for a correction.

The least metric is found by a tournament of two levels per cycle, in which
the lower pattern wins a tie and a valid candidate beats a failed one. When
every pattern fails, the mask is zero and the word is ``y``.

3.3 Pipeline
------------

A cycle of LLRs presented in cycle 1 is delivered at the end of cycle 9. The
stages of a lane are listed below.

.. table:: Lane stages

   =====  ===============================================================  ==============================
   Cycle  Logic                                                            Register
   =====  ===============================================================  ==============================
   1      hard decisions, reliabilities, hard syndrome and parity,         32 lists, reliabilities,
          merge levels 1 and 2                                             information bits, syndrome
   2      merge levels 3 and 4                                             8 lists
   3      merge levels 5 and 6                                             2 lists
   4      merge level 7, columns of the four positions                     positions, reliabilities,
                                                                           columns
   5      syndrome, parity and flipped reliability of 16 patterns          per pattern
   6      SEC-DED decision, reliability of the corrected bit, metric       16 candidates
   7      tournament, 16 to 4                                              4 candidates
   8      tournament, 4 to 1, changed bits                                 winner, changed bits
   9      correction mask applied to ``y``                                 ``o_info``
   =====  ===============================================================  ==============================

The reliabilities are carried to cycle 6 and the information bits of ``y``
to cycle 9, which makes most of the 5,500 registers of a lane. The ten
changed-bit counts are added in cycle 9 into ``o_prefec``.

4 Hard-decision lane
====================

``asb_chase_hard`` forms the syndrome and parity of ``y`` and looks up the
correction in cycle 1, and applies it in cycle 2, so the unit without Chase
has a latency of 2 cycles. A word changes in at most one bit, which
``o_prefec`` counts, and a failure leaves ``y``.

5 Verification
==============

``dv/unit/chase/chase_model.py`` holds a reference written from the
specification. Its word decoder builds each test pattern, decodes it by the
SEC-DED table and counts the metric over the differing bits, and an array
form of the same rule, checked against it, serves the BER runs.
``dv/unit/chase/test_chase.py`` runs both builds, each in its own
Verilator-compatible build, from a random initial state with assertions on,
and compares ``o_info``, ``o_prefec`` and ``o_tag`` in every valid cycle, bit
for bit, with gaps of ``i_valid`` carrying random data between them. Its
phases are listed below.

.. table:: Test content of test_chase

   ===============  ==================================================================
   Phase            Words
   ===============  ==================================================================
   random           LLRs uniform over -15 to +15
   saturated        +15 or -15 in every position
   ties             LLRs from small sets of magnitudes, including 0, so that most
                    reliabilities are equal
   errors           codewords with 0 to 6 sign errors, some at low reliability
   all fail         four weak positions with columns below 64 and a hard syndrome
                    of 192 or more, so that every pattern fails
   mixed            each word from any of the above
   ===============  ==================================================================

Faults that let ties in the position search or the candidate choice go the
wrong way were each caught by this test.

``dv/unit/chase/test_chase_ber.py`` measures the target that the output BER
of the inner decoder is within 5 % of a floating-point Chase decoder. Random
codewords are mapped to the Gray levels of the specification, Gaussian noise
is added (NumPy, fixed seed), and the samples are rounded and clipped to 8
bits and demapped by the formula of the specification, with the scale set
as a receiver would from its noise estimate, ``scale = 1.5 * 2^14 /
sigma^2`` (one LLR step is then two thirds of a natural-log unit). The
reference decodes the same samples by the same rule on the unrounded
max-log metrics. The SNR is Es/N0 per polarization with Es = 10,240 and
N0 = 2 sigma^2. The results are given below.

.. table:: Inner decoder BER, Chase build

   ========  =======  =====  =========  =========  =========  ==========  =========
   Es/N0     sigma    scale  bits       pre-FEC    BER RTL    BER float   RTL vs
   (dB)                                 BER                                float
   ========  =======  =====  =========  =========  =========  ==========  =========
   13.2      15.65    100    1,071,000  1.53e-02   9.80e-03   9.52e-03    +2.91 %
   13.9      14.44    118    1,428,000  1.00e-02   3.26e-03   3.24e-03    +0.71 %
   14.4      13.63    132    3,094,000  7.04e-03   1.08e-03   1.06e-03    +2.23 %
   ========  =======  =====  =========  =========  =========  ==========  =========

The run writes the same table to ``build/chase/ber_report.txt``.

6 Area and timing
=================

Synthesis at the slow corner of ASAP7 with the unit constraints (2,500 ps,
30 % of the period for input and output delays) gave the figures below.

.. table:: Synthesis estimates

   ======================  =================  ==================
   Quantity                Chase lane         Hard lane
   ======================  =================  ==================
   Cells                   29,595             946
   Registers               5,507              246
   Cell area               3,461 um2          139 um2
   Slack                   339 ps             666 ps
   ======================  =================  ==================

The unit of ten Chase lanes is therefore about 300,000 cells, and without
Chase about 9,500. The latest Chase path runs from the inputs through merge
level 2, within the 70 % of the period that the input delay leaves. A build
for speed would have about 1.3 ns to spare, so every stage has room for the
wires of the full layout.

7 Assertions
============

The assertions below run in every simulation of the unit.

.. table:: Assertions

   =====================  ==================================================================
   Name                   Property
   =====================  ==================================================================
   ``a_llr_range``        no input LLR of -16 in a valid cycle
   ``a_prefec_range``     ``o_prefec`` at most 50
   ``a_lrp_order``        the four positions in increasing reliability, ties in increasing
                          index (lane)
   ``a_fix_apart``        the correction of a chosen word is not a position flipped by its
                          pattern (lane)
   =====================  ==================================================================
