.. ============================================================================
.. demap.rst : LLR demapper unit
.. ============================================================================

##################
asb_demap
##################

1 Design
========

``asb_demap`` turns the 160 symbols of a receive cycle into 1,280 LLRs by
the max-log rule over Gray 16QAM labels, as defined in section 4.1 of the
Assabet-FEC Specification. Each of the 640 axis samples gives the two LLRs
of its labels. LLR ``b = 8 s + k`` belongs to symbol ``s`` and field ``k``
of the bit order of section 3.1 (even ``k`` the sign label, odd ``k`` the
level label), and the scale X applies to XI and XQ, the scale Y to YI and
YQ.

Both LLRs of an axis come from one 7 by 8 bit multiplier. With ``d`` the
distance of ``|v|`` from 0 or from 64, whichever lies below it (0 to 64),
and ``rail = 64 scale + 128``, the scaled metrics plus the rounding half are
listed below.

.. table:: Scaled metrics of one axis

   ==============  ==========================  ==========================
   Sample          ``|f0| scale + 128``        ``|f1| scale + 128``
   ==============  ==========================  ==========================
   ``|v| <= 64``   ``d scale + 128``           ``rail - d scale``
   ``|v| > 64``    ``2 d scale + rail``        ``d scale + 128``
   ==============  ==========================  ==========================

Each sum is cut at bit 8 and clipped to 15, and the sign is that of ``f``.
The two rails are formed from the scale inputs in the input register, so the
LLRs of a cycle always use the scale presented in that cycle. This form
takes 640 multipliers rather than 1,280.

2 Ports
=======

The ports are those of the instance in ``asb_top``, with ``SYMBOLS`` at its
default of 160, and are listed below. ``SYMBOLS`` may be reduced for layout
only.

.. table:: Ports

   ===============  =====  ===================  =============================================
   Port             Dir    Width                Meaning
   ===============  =====  ===================  =============================================
   ``i_clk``        in     1                    core clock
   ``i_rst_n``      in     1                    synchronous reset, active low
   ``i_valid``      in     1                    symbols valid
   ``i_sym``        in     ``SYMBOLS`` x 32     symbols (``sym_t``), ``{YQ, YI, XQ, XI}`` each
   ``i_scale_x``    in     8                    scale of XI and XQ, unsigned
   ``i_scale_y``    in     8                    scale of YI and YQ, unsigned
   ``o_valid``      out    1                    ``i_valid`` two cycles later
   ``o_llr``        out    ``8 SYMBOLS`` x 5    LLRs (``llr_t``), two's complement
   ===============  =====  ===================  =============================================

3 Timing
========

The unit has a fixed latency of two cycles. The inputs, scales included, are
registered in the first cycle, and the LLRs are formed and registered in the
second. A cycle without ``i_valid`` gives a cycle without ``o_valid``. Only
the two valid bits are reset, and ``o_llr`` is undefined while ``o_valid``
is low.

4 Verification
==============

``dv/unit/demap/test_demap.py`` drives the unit under cocotb in a
Verilator-compatible build from a random initial state, with assertions on,
and compares every LLR of every valid cycle with a Python implementation of
the formula. Its content is listed below.

.. table:: Test content

   ===========================  ==================================================================
   Part                         Content
   ===========================  ==================================================================
   Exhaustive fields            256 cycles per scale pair in which every axis field takes every
                                value from -128 to 127, for the pairs (0, 0xFF), (1, 0x55),
                                (0x20, 0x20), (0x55, 1), (0xFF, 0), (0x55, 0x20) and three
                                random pairs
   Random buses                 400 cycles of random samples with new random scales each cycle
   Gaps                         invalid cycles with random symbols and scales between the above
   ===========================  ==================================================================

The test checks the latency and ``o_valid`` in every cycle, and ``o_valid``
low in reset with valid input and in the two cycles after it. The assertions
``a_llr_range`` (no LLR of -16) and ``a_valid_follows`` (``o_valid`` is
``i_valid`` of two cycles before) run in the same simulation.

5 Area and timing
=================

Synthesis at the slow corner of ASAP7 with the unit constraints (2,500 ps,
30 % of the period for input and output delays) gave the figures below.

.. table:: Synthesis estimate

   ======================  ===================
   Quantity                asb_demap
   ======================  ===================
   Cells                   156,767
   Registers               11,552
   Cell area               17,960 um2
   Slack                   2 ps
   ======================  ===================

The path from the rail through the sum of twice the product is the longest.
Synthesis trades the spare time for area, and a build for speed would have
about 1.3 ns to spare, so the single stage of logic leaves room for the
wires of the full layout.
