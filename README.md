# Assabet-FEC

Assabet-FEC is the FEC and framing subsystem of a 400G-class coherent DSP.
It carries 64 GBd DP-16QAM at 1,280 coded bits per cycle (160 symbols at
400 MHz) and serves up to four time-sliced client channels. The inner code is
a soft-decision extended Hamming (128,119) code, and the outer code a
staircase code of triple-error-correcting BCH(1020,990) components, decoded
in the syndrome domain over a six-block window per channel. The net rate is
448 Gb/s.

## Block diagram

```
 i_rx_sym --> asb_demap --> asb_frm_rx --> asb_chase --> asb_syn ------------> asb_blk_mem
 160 symbols  LLRs          align, tag     1,190 bits    rows, syndromes          data, toggles
                                                           ^      |                  |
                                             clears,       |      | syndromes        v
                                             updates       |      v              asb_egress --> o_rx_t*
                                      asb_flip <------ asb_bch_pool <-- asb_sched     AXI4-Stream 1,280 bits
                                      queues --> toggle read-modify-write (asb_blk_mem)
 i_tx_t* --> asb_tx (framer, scrambler, staircase and Hamming encoders, mapper) --> o_tx_sym
 APB4 <--> asb_csr (registers, counters, interrupts, histograms)
```

## Features

- Max-log demapper over Gray 16QAM with a scale register per polarization.
- Frame alignment on a 64-bit marker with lock and unlock hysteresis, four
  channel maps (1x400G, 2x200G, 1x200G+2x100G, 4x100G).
- Chase decoding of ten Hamming words per cycle, 16 test patterns.
- Row-group interleaver and per-row scrambler (see the specification).
- Staircase decoding in the syndrome domain with a pool of 48 component
  decoders shared by deficit round robin, a flip path partitioned per
  channel with its own memory ports, and a toggle memory on SRAM macros.
- A landing check on every decode result, which rejects a result whose
  toggles or syndrome updates could not land before their block event, so
  a correction never reaches a block after its readout.
- Transmit framer, encoders and mapper for every map.
- APB4 registers with shadowed counters, interrupts and decode-slot
  histograms.

## Build options

| Parameter  | Default | When cleared                                      |
|------------|---------|---------------------------------------------------|
| `CHASE_EN` | 1       | hard-decision SEC-DED inner decoding              |
| `SCHED_EN` | 1       | single 400G channel, no multi-channel scheduler   |
| `HIST_EN`  | 1       | no decode-slot histograms                         |

The file lists `rtl/asb_default.f`, `rtl/asb_no_chase.f`, `rtl/asb_single.f`
and `rtl/asb_no_hist.f` select the four shipped builds.

## Running

The test command is `make ci`. It runs `test`, `coverage`, `lint`,
`mutants`, `formal` and `elab`, two steps at a time (`CI_LANES`), each with
`JOBS` workers (the core count by default) and its log in `build/ci`. It
needs Verilator, slang, SymbiYosys with Yosys and Yices, and Python 3.11 or
later, and creates a virtual environment in `.venv` from
`dv/requirements.txt`. `.ci/run` installs what is missing and runs it with
an empty home folder. The testbenches are cocotb tests. The simulator that
runs them, the tools of elaboration, synthesis, layout and equivalence,
their versions and the steps each runs are given in `tools/README.rst`.

| Target        | Runs                                                                  |
|---------------|-----------------------------------------------------------------------|
| `lint`        | Verilator `-Wall` and slang on each shipped build                     |
| `test`        | unit, model, invariant and top-level tests with the assertion         |
|               | checkers of `dv/sva` bound in, each build with its own top-level      |
|               | list, 12 blocks per channel                                           |
| `elab`        | elaboration checks for latches, loops and drivers on each build       |
| `mutants`     | the fault-injection table against each unit's own test                |
| `formal`      | SymbiYosys proofs of the units at small sizes                         |
| `coverage`    | line and branch coverage of the unit testbenches, 90% per unit        |
| `coverage-top`| release check: the unit runs merged with the top-level tests of every |
|               | build, 90% per unit, and a count of every cover point of the test plan|
| `test-long`   | every top-level test on every build, 300 blocks per channel           |
| `synth`       | full-size synthesis unit by unit, the netlists joined at the top      |
| `synth-units` | full-size synthesis of each unit                                      |
| `pnr`         | layout of `PNR_UNITS` at the sizes of the layout table below          |
| `equiv`       | equivalence of each routed netlist of `pnr` with its RTL              |
| `gls-unit`    | each unit's netlist at its layout size in its own unit test, from X   |
| `mutants-draw`| draws the fault rows of the units that have fewer than five           |

`.ci/run` took 48 minutes (2,876 s) on a clean clone on 8 cores, against
the half-hour aim (K38 of the known issues), with another test run sharing
the machine for its first ten minutes. The test step took all of it, and
the other five steps ran one after another beside it in 33 minutes
(coverage 1,134 s, lint 246 s, mutants 334 s, formal 238 s, elab 26 s).

## Documents

- `doc/specification.rst`: line format, codes, decoding rules, latency.
- `doc/interface.rst`: ports, registers and ordering rules.
- `doc/units/`: one description per unit.
- `doc/design_review.rst`: review findings and their coverage.
- `doc/testplan.rst`: test plan, cover points and model figures.
- `doc/known_issues.rst`: open issues, missed targets and checks not run.
- `sw/asb_regs.h`: register header for software.

## Measured results

Each figure below was measured by the make target named with it, on seed 1.
The figures of `make test` come from runs of 12 blocks per channel. Those
marked "run alone" are tests of `make test-long` run one at a time with its
settings. `make test-long` has not been run whole on this design.

| Target of the requirements              | Result                                                                 | Make target   |
|-----------------------------------------|------------------------------------------------------------------------|---------------|
| Zero input drops at the full-budget BER | 1x400G, sigma 14.2, 300 blocks: none dropped, LATE_REJECT 0, ABANDON   | `make test-long`, run alone |
|                                         | 0, no residual bit error                                               |               |
|                                         | 1x400G, 12 blocks, default and single-channel builds: the same         | `make test`   |
|                                         | 2x200G, 1x200G+2x100G and 4x100G at 300 blocks: not run on this design |               |
| Isolation from a neighbour in loss of   | 2x200G, sigma 14.2: 2,304 beats of channel 0 identical in data, TLAST, | `make test`   |
| frame or at twice threshold BER         | TUSER and cycle to the clean run, with the neighbour in loss of frame, |               |
|                                         | at twice threshold, in receive soft reset and hit by row bursts        |               |
| Granted slots within 3% of the weight   | 1x200G+2x100G, all saturated: worst deviation 0.57% over 65 windows of | `make test`   |
| share                                   | eight block times of the slowest channel, 1.02% over 73 windows of     |               |
|                                         | eight block times of the fastest                                       |               |
|                                         | 2x200G: 0.61%, 4x100G: 0.91%                                           | `make test-long`, run alone |
| Inner decoder BER within 5% of          | +2.91%, +0.71%, +2.23% at Es/N0 13.2, 13.9 and 14.4 dB (1,071,000,     | `make test`   |
| floating-point Chase                    | 1,428,000 and 3,094,000 bits, scale set from noise)                    |               |
| Latency constant to the cycle           | first beat 1,566 to 1,569 (400G), 3,099 to 3,105 (200G), 6,165 to      | `make test`   |
|                                         | 6,177 (100G) cycles, last beat 1,784 to 1,786, 3,535 to 3,539 and      |               |
|                                         | 7,037 to 7,045, by block index, equal to the Specification in every    |               |
|                                         | map of the default build and in 1x400G of the others; 7 less without   |               |
|                                         | Chase                                                                  |               |
| Landing of every correction before      | 1x400G, one channel at sigma 24 and, apart, saturated row bursts:      | `make test`   |
| readout                                 | every block bit-exact with the model, no late rejection                |               |
|                                         | 2x200G, a chain of errors that leaves a 486-codeword tail decode in    | `make test-long`, run alone |
|                                         | channel 1: 106 late rejections counted with their interrupt, every     |               |
|                                         | delivered block exact or flagged, channel 0 identical to the clean run |               |
| Three passes within the block time      | 1x400G, sigma 14.2: worst program 158 cycles from the block event to   | `make test`   |
|                                         | the last landing of its operations (last issue at 140, block time 218  |               |
|                                         | to 219), no abandoned program                                          |               |
| Transmit underrun                       | 2x200G, client of channel 1 stopped for 800 cycles: 923 rows zero-     | `make test`   |
|                                         | filled, TX_UNDERRUN up by 527 with its interrupt, channel 0's line     |               |
|                                         | identical cycle for cycle to the run without the stop                  |               |

Synthesis at the slow corner gave the figures below for each unit at full
size (`make synth-units`). The slack is that of the netlist read back
without the buffers that layout adds. asb_flip does not finish synthesis,
so `make synth` cannot join the top (K41 of the known issues).

| Unit         | Cells     | Area, um2 | Flops   | Macros                                       | Slack, ps |
|--------------|-----------|-----------|---------|----------------------------------------------|-----------|
| asb_demap    | 144,849   | 18,924    | 11,552  |                                              | +29.6     |
| asb_frm_rx   | 194,474   | 29,275    | 50,169  |                                              | +147.0    |
| asb_chase    | 277,811   | 38,588    | 55,265  |                                              | +613.8    |
| asb_syn      | 3,738,586 | 520,570   | 525,075 |                                              | -19,983   |
| asb_blk_mem  | 846,891   | 1,610,385 | 106,420 | 768 fakeram7_64x256, 120 fakeram7_256x256,   | +46.1     |
|              |           |           |         | 1,495,598 um2 of the area                    |           |
| asb_bch_pool | 494,493   | 52,214    | 9,175   |                                              | -171.3    |
| asb_sched    | 65,964    | 8,018     | 4,310   |                                              | -405.7    |
| asb_egress   | 127,408   | 25,934    | 39,670  | 21 fakeregfile_64x64, 4,816 um2              | -368.8    |
| asb_tx       | 1,104,832 | 163,451   | 238,683 |                                              | -243.3    |
| asb_csr      | 31,132    | 4,667     | 8,433   |                                              | +207.6    |

The syndrome store (489,600 bits) takes 142,767 um2 of asb_syn's flop area
(27%), and 96% with its bank logic. The transmit column remainders
(122,400 bits) take 35,692 um2 of asb_tx (21.8%), and about 55% with their
XOR logic. The synthesis estimates meet 2.5 ns in every unit above, and the
negative read-back slacks run through nets of high fanout (K56).

The layout figures below are worst slacks in ps at the slow (WC) and fast
(BC) corners, each unit from the same configuration and constraints, with
every net routed and no router DRC violation (`make pnr`, `make equiv`).

| Unit                    | Size                  | Cells   | WC setup / hold | BC setup / hold | Hold buffers | Equivalence |
|-------------------------|-----------------------|---------|-----------------|-----------------|--------------|-------------|
| asb_frm_rx              | full                  | 219,028 | +744.6 / +26.5  | +1247.5 / +17.2 | 418          | equivalent  |
| asb_chase               | 2 lanes               | 58,631  | +856.4 / +29.0  | +1314.9 / +18.9 | 21           | equivalent  |
| asb_egress              | full, 21 macros       | 142,483 | +832.6 / +27.3  | +1312.2 / +5.4  | 1,466        | equivalent  |
| asb_tx                  | 1 channel, 2 slices   | 254,993 | +605.2 / +53.8  | +810.7 / +23.3  | 159          | equivalent  |
| asb_tx_rem              | 1 slice, 30 columns   | 12,781  | +1284.0 / +67.3 | +1521.1 / +33.5 | 0            | equivalent  |
| asb_csr                 | full                  | 32,773  | +647.8 / +51.4  | +1287.8 / +28.5 | 0            | equivalent  |
| asb_demap               | full                  | 164,397 | +536.7 / +26.6  | +1530.9 / +34.3 | 136          | equivalent  |
| asb_bch_pool            | 4 lanes               | 47,684  | +373.0 / +59.5  | +1098.3 / +33.7 | 0            | equivalent  |
| asb_syn                 | 1 channel, 4 banks    | 140,934 | +938.8 / +22.7  | +1394.3 / +24.6 | 436          | equivalent  |
| asb_blk_mem             | 1 channel, 3+3 banks, | 40,413  | +851.0 / +21.7  | +1314.8 / +19.1 | 1,008        | equivalent  |
|                         | 18 macros             |         |                 |                 |              |             |

asb_csr and asb_tx were laid out before the reset gating of their ready
outputs and the resend of a register request that meets a core reset, and
have not been laid out since. asb_sched met timing at both corners (+7.7 ps
setup at WC) in an earlier layout of the same RTL, whose sign-off did not
finish, and asb_flip is not laid out (K40). Each equivalence takes an x of
the RTL as don't care where the RTL has one (K45). The gate-level runs of
`make gls-unit` passed from X for the netlists of asb_chase, asb_bch_pool
and asb_sched (K42).

The checks of `make ci` gave the figures below.

| Check                                   | Result                                                                 | Make target     |
|-----------------------------------------|------------------------------------------------------------------------|-----------------|
| Fault injection, 47 one-line faults     | 42 killed by their tests, 3 proved equivalent, 2 waived                | `make mutants`  |
| Formal proofs                           | 4 proved unbounded or by induction, 5 bounded (depths 16 to 128)       | `make formal`   |
| Line and branch coverage of the unit    | 99.5% of lines and 98.7% of branches, every unit at 96.8% or more of   | `make coverage` |
| testbenches                             | both                                                                   |                 |

`make coverage-top` has not run to completion, so no merged figure or cover
point count is given (K29).

Open items are in `doc/known_issues.rst`.
