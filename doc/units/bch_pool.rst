.. ============================================================================
.. bch_pool.rst : component decoder pool unit
.. ============================================================================

##################
asb_bch_pool
##################

1 Design
========

``asb_bch_pool`` decodes the staircase component code BCH(1020,990) in the
syndrome domain. It holds ``LANES`` identical lanes (48 in every shipped
build) that each take one codeword syndrome per cycle, with a fixed latency
of four cycles and no stall. One issue cycle carries a group decode of one
channel, so the issue descriptor and the reject rule are common to all lanes.
No Chien search is used. Each lane solves the locator of degree three or
less in closed form, finds its roots by a change of variable and constant
tables, and turns each root into a bit index with a log table. The unit is
built from the modules below.

.. table:: Modules

   ===================  ==========================================================
   Module               Content
   ===================  ==========================================================
   ``asb_bch_pkg``      latency constants, GF(2^10) linear maps and the constant
                        tables, built by constant functions at elaboration
   ``asb_bch_pool``     issue pipeline, snapshot register, lanes, assertions
   ``asb_bch_lane``     one four-stage decoder
   ===================  ==========================================================

The source order is ``asb_pkg.sv``, ``asb_bch_pkg.sv``, ``asb_bch_lane.sv``,
``asb_bch_pool.sv``.

2 Ports
=======

The ports are those of the instance in ``asb_top`` and are listed below.
``LANES`` may be reduced for layout only, and ``NUM_CH`` is the number of
channels of the build.

.. table:: Ports

   ==================  =====  ===================================  ===================================================
   Port                Dir    Width                                Meaning
   ==================  =====  ===================================  ===================================================
   ``i_clk``           in     1                                    core clock
   ``i_rst_n``         in     1                                    synchronous reset, active low
   ``i_valid``         in     1                                    issue cycle
   ``i_iss``           in     ``iss_t``                            group decode descriptor, common to all lanes
   ``i_lane_valid``    in     ``LANES``                            lane carries a codeword
   ``i_lane_hi``       in     ``LANES`` x 4                        codeword ``c = lane + 48 hi``, passed through
   ``i_syn``           in     ``LANES`` x 30                       ``{S5, S3, S1}`` of the codeword
   ``i_snap_zero``     in     ``NUM_CH`` x 510                     zero flags of the crossing group per channel
   ``o_valid``         out    1                                    result of the issue of four cycles before
   ``o_iss``           out    ``iss_t``                            ``i_iss`` of that issue
   ``o_lane_valid``    out    ``LANES``                            ``i_lane_valid`` of that issue, zero without
                                                                   ``o_valid``
   ``o_lane_hi``       out    ``LANES`` x 4                        ``i_lane_hi`` of the lane, defined on valid lanes
   ``o_accept``        out    ``LANES``                            decode accepted, flips to be applied
   ``o_fail``          out    ``LANES``                            decoder failure
   ``o_reject``        out    ``LANES``                            accepted decode rejected by the snapshot rule
   ``o_nerr``          out    ``LANES`` x 2                        errors found, 1 to 3 with ``o_accept``, else 0
   ``o_pos``           out    ``LANES`` x 3 x 10                   bit indices of the errors, entries from
                                                                   ``o_nerr`` on and all entries without
                                                                   ``o_accept`` zero
   ==================  =====  ===================================  ===================================================

At most one of ``o_accept``, ``o_fail`` and ``o_reject`` is set on a lane,
and only on a valid lane. A zero syndrome sets none of them. The order of the
positions in ``o_pos`` is free. The inputs are expected straight from
registers of the syndrome read, and every output is a register.

3 Decoding
==========

With ``S2 = S1^2``, ``S4 = S1^4`` and ``S6 = S3^2``, the Peterson solution
for three errors gives the locator ``z^3 + s1 z^2 + s2 z + s3``, whose roots
are the error locators ``X = alpha^e`` of bit index ``1019 - e``:

* ``D = S1^3 + S3`` and ``E = S1^5 + S5``;
* ``s1 = S1``, ``s2 = (S5 + S1^2 S3) / D``, ``s3 = D + S1 s2``.

The cases of the solution are listed below.

The substitution ``z = y + S1`` gives ``y^3 + (E/D) y + D``, and
``y = sqrt(E/D) u`` gives ``u^3 + u + k`` with ``k = D^(5/2) E^(-3/2)``. The
only inversion is a table of ``Y = (DE)^(-1/2)``, from which
``sqrt(E/D) = E Y`` and ``k = D^4 sqrt(DE) Y^4``. Squares, fourth powers and
square roots are linear maps over GF(2), so they cost XOR gates only.

.. table:: Cases

   =======  =======  =======  ==========================================  ===================================
   ``D``    ``E``    ``S1``   Locators                                    Failure when
   =======  =======  =======  ==========================================  ===================================
   0        0        0        none (zero syndrome), no result             never
   0        0        not 0    ``X = S1``                                  ``S1`` is at a shortened exponent
   0        not 0    any      none                                        always (``S5`` differs from ``S1^5``)
   not 0    0        any      ``S1 + D^(1/3) w^i``, ``w = alpha^341``     ``D`` is not a cube
   not 0    not 0    any      ``S1 + E Y u_i``, ``u_i`` from the table    ``u^3 + u + k`` has fewer than three
                                                                          distinct roots in the field
   =======  =======  =======  ==========================================  ===================================

The three locators of the last two rows are distinct. When one of them is
zero, ``s3 = 0`` and the locator has degree two, so the other two are the
errors. A decode is accepted when every nonzero locator has an exponent
below 1,020, so the number of distinct valid roots equals the degree of the
locator. The solution is then consistent with ``S1``, ``S3`` and ``S5`` by
Newton's identities, and no further check is needed.

The cubic table keeps two roots ``u0`` and ``u1`` for each ``k`` with three
distinct roots (170 of the 1,024 values). The third root is ``u0 + u1``, so
the third locator is the sum of the other two and ``S1``, and needs no
multiplier. Each lane holds the constant tables below.

.. table:: Constant tables of one lane

   ===============  ==========  ====================================  ===========
   Table            Index       Entry                                 Copies
   ===============  ==========  ====================================  ===========
   ``INV_SQRT``     ``DE``      ``(DE)^(-1/2)``                       1
   ``CUBE_ROOT``    ``D``       a cube root and a found flag          1
   ``CUBIC``        ``k``       ``u0``, ``u1`` and a found flag       1
   ``LOG_INDEX``    locator     ``1019 - log X`` and a valid flag     3
   ===============  ==========  ====================================  ===========

4 Pipeline
==========

An issue presented in cycle ``t`` returns in cycle ``t + 4``. The stages are
listed below, each ending in a register.

.. table:: Lane stages

   =====  ==================================================================  ==============================
   Stage  Logic                                                               Register
   =====  ==================================================================  ==============================
   1      ``S1^3``, ``S1^5``, ``D``, ``E``, ``DE`` (three multipliers)        ``S1``, ``D``, ``E``, ``DE``
   2      ``INV_SQRT``, ``k`` and ``E Y`` (three multipliers), ``CUBIC``      scale, offset, ``u0``, ``u1``,
          on ``k``, ``CUBE_ROOT`` on ``D``, case selection                    flags
   3      locators (two multipliers), three ``LOG_INDEX``, zero tests,        indices and flags
          snapshot test
   4      acceptance, compaction of the positions, result gating              outputs
   =====  ==================================================================  ==============================

The issue descriptor, ``o_lane_valid`` and ``o_lane_hi`` follow the same
four stages. Data registers load only behind a valid lane or issue, and
only the valid bits and the results are reset.

5 Reject rule
=============

When ``i_iss.role`` is G1 or G2 and a lane accepts, the lane reports
``o_reject`` instead of ``o_accept`` when a position ``i`` below 510 has
``i_snap_zero[i_iss.ch][i]`` set. The pool takes the 510 flags of the issue's
channel into one register at the end of cycle ``t + 1``, and every lane tests
its positions against it in stage 3. The scheduler holds the flags of a
channel steady while a G1 or G2 decode of that channel is in the pool, and an
assertion checks that the flags sampled equal those of the issue cycle.

6 Area and timing
=================

Synthesis at the slow corner with the unit constraints (2,500 ps, 30 % of the
period for input and output delays) gave the figures below, from builds of
one and four lanes.

.. table:: Synthesis estimates

   ======================  =================  ==================
   Quantity                One lane           Pool overhead
   ======================  =================  ==================
   Cells                   10,260             2,340
   Registers               179                583
   Cell area               1,076 um2          381 um2
   ======================  =================  ==================

The full pool of 48 lanes is therefore about 495,000 cells and
52,000 um2. Every stage meets a 1,500 ps clock in the estimate, stage 2 being
the longest, so the stages keep about 1 ns of the 2.5 ns period for the
wires of the full layout. A three-stage split would also fit the estimate,
and the fourth stage is kept for that margin.

7 Assertions
============

The assertions below run in every simulation of the unit.

.. table:: Assertions

   ==========================  ============================================================
   Name                        Property
   ==========================  ============================================================
   ``a_latency``               ``o_valid`` only four cycles after ``i_valid``
   ``a_lane_in_issue``         no valid lane without ``o_valid``
   ``a_reject_role``           ``o_reject`` only for G1 and G2
   ``a_snap_steady``           the zero flags of a G1 or G2 issue unchanged when sampled
   ``a_one_result``            accept, fail and reject mutually exclusive per lane
   ``a_result_valid``          a result only on a valid lane
   ``a_nerr``                  ``o_nerr`` nonzero with ``o_accept``
   ``a_no_pos``                ``o_nerr`` and ``o_pos`` zero without ``o_accept``
   ``a_pos_range``             positions below 1,020, entries from ``o_nerr`` on zero
   ``a_pos_distinct``          positions distinct
   ``a_roots_distinct``        the three locators of a lane distinct (lane)
   ``a_one_zero_root``         at most one zero locator (lane)
   ``a_idle_not_ok``           a zero syndrome never decodes (lane)
   ==========================  ============================================================

8 Verification
==============

``dv/unit/bch_pool/test_bch_pool.py`` runs under cocotb in a
Verilator-compatible build. galois
builds BCH(1023,993) over GF(2^10) with ``x^10 + x^3 + 1``, and the test
checks that its generator equals ``BCH_GEN``. Shortened codewords come from
the galois encoder, errors are added to them, and the syndromes are computed
from their definition. The expected outcome of every word comes from an
exhaustive search over all error patterns of weight three or less, which
agrees with the injected errors wherever there are three or fewer, and with
the bounded-distance decoder of galois on a sample of 16 words of every
category (galois takes about 45 ms a word). The vectors fall in the
categories below.

.. table:: Vector categories (26,000 words)

   ==========  =======================================================================
   Category    Words
   ==========  =======================================================================
   few         one to three errors at random
   corner      errors at indices 0, 1, 2, 508 to 511 and 1,017 to 1,019, runs of
               adjacent errors, clusters within eight bits
   flat        errors with ``E = 0`` (``X1 = w X2``, or ``X = a + c w^i``)
   many        four to eight errors, spread or within 24 bits
   random      uniform random syndromes, about one in six within distance three
   odd         zero syndrome, ``S1 = S3 = 0``, ``S3 = S1^3`` with ``S5`` wrong, one to
               three errors with one at a shortened exponent, ``S1`` alone, ``S1 = 0``
   ==========  =======================================================================

The unit tests are listed below.

.. table:: Unit tests

   ==========================  ==============================================================
   Test                        Checks
   ==========================  ==============================================================
   ``test_bch_pool_8_lanes``   every vector through eight lanes: full throughput, gaps in
                               issue and lanes, single lanes, G1 and G2 with random
                               snapshots of 2 % to 98 % density, other roles, and a reset
                               under full traffic; results, positions, pass-through fields
                               and the latency, cycle by cycle
   ``test_bch_pool_48_lanes``  the shipped lane count at full throughput and with the
                               reject rule, about 9,000 words
   ==========================  ==============================================================

The simulation model verilates the lane once and instantiates it ``LANES``
times (``dv/unit/bch_pool/hier.vlt``), which keeps the 48-lane build short.
The tests run with ``python -m pytest dv/unit/bch_pool`` from the repository
root, with ``dv`` on ``PYTHONPATH``, in about two minutes on two cores. Ten
one-line faults of the decision, compaction, log table, cube-root, snapshot and
pass-through logic were each caught by the 8-lane test. A fault that loads
the first issue register without ``i_valid`` survives, and is equivalent,
because the next register loads only behind a valid issue.
