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
| `test-long`   | every top-level test on every build, 300 blocks per channel           |
| `synth`       | full-size synthesis of the top                                        |
| `synth-units` | full-size synthesis of each unit                                      |
| `pnr`         | layout of `PNR_UNITS`: asb_frm_rx, asb_csr, asb_demap, asb_egress and |
|               | asb_sched at full size, the Chase array at 2 lanes, the pool at 4     |
|               | lanes and one transmit remainder slice (30 columns, 3 lanes)          |
| `equiv`       | equivalence of each routed netlist of `pnr` with its RTL              |
| `gls-unit`    | the demapper's synthesized netlist in its unit test, from X           |

`.ci/run` took 38 minutes (2,268 s) on a clean clone on 8 cores. The test
step took all of it, and the other five steps ran one after another beside
it in 27 minutes (coverage 1,057 s, lint 185 s, mutants 161 s, formal 195 s,
elab 24 s).

## Documents

- `doc/specification.rst`: line format, codes, decoding rules, latency.
- `doc/interface.rst`: ports, registers and ordering rules.
- `doc/units/`: one description per unit.
- `doc/design_review.rst`: review findings and their coverage.
- `doc/testplan.rst`: test plan, cover points and model figures.
- `doc/known_issues.rst`: open issues, missed targets and checks not run.
- `sw/asb_regs.h`: register header for software.

## Measured results

Each figure below was measured on the design as it stands by the make
target named with it, on seed 1. The top-level figures come from runs of 12
blocks per channel. `make test-long` has not been run on this design.

| Target of the requirements              | Result                                                                 | Make target   |
|-----------------------------------------|------------------------------------------------------------------------|---------------|
| Zero input drops at the full-budget BER | 1x400G, sigma 14.2: 12 blocks, none dropped or abandoned, no result    | `make test`   |
|                                         | rejected by the landing check, default and single-channel builds      |               |
| Isolation from a neighbour in loss of   | 2x200G, sigma 14.2: 2,304 beats of channel 0 identical in data, TLAST, | `make test`   |
| frame or at twice threshold BER         | TUSER and cycle to the clean run, with the neighbour in loss of frame, |               |
|                                         | at twice threshold, in receive soft reset and hit by row bursts        |               |
| Granted slots within 3% of the weight   | 1x200G+2x100G, all saturated: worst deviation 0.57% over 65 windows of | `make test`   |
| share                                   | eight block times, sliding by half a block time over 40 block times    |               |
| Inner decoder BER within 5% of          | +2.91%, +0.71%, +2.23% at Es/N0 13.2, 13.9 and 14.4 dB (1,071,000,     | `make test`   |
| floating-point Chase                    | 1,428,000 and 3,094,000 bits, scale set from noise)                    |               |
| Latency constant to the cycle           | first beat 1,566 to 1,569 (400G), 3,099 to 3,105 (200G), 6,165 to      | `make test`   |
|                                         | 6,177 (100G) cycles by block index, the same for every block of one    |               |
|                                         | index, in every map; 7 less without Chase                              |               |
| Landing of every correction before      | 1x400G, one channel at sigma 24 and, apart, saturated row bursts:      | `make test`   |
| readout                                 | every block bit-exact with the model, no late rejection                |               |
| Three passes within the block time      | 1x400G, sigma 14.2: worst program 140 cycles from the block event to   | `make test`   |
|                                         | its last issue (block time 218 to 219), no abandoned program           |               |

The layout figures below are worst slacks in ps at the slow (WC) and fast
(BC) corners, each unit from the same configuration and constraints, with
every net routed and no router DRC violation.

| Unit                    | Size                  | Cells   | WC setup / hold | BC setup / hold | Hold buffers | Equivalence |
|-------------------------|-----------------------|---------|-----------------|-----------------|--------------|-------------|
| asb_frm_rx              | full                  | 219,028 | +744.6 / +26.5  | +1247.5 / +17.2 | 418          | equivalent  |
| asb_chase               | 2 lanes               | 58,631  | +856.4 / +29.0  | +1314.9 / +18.9 | 21           | equivalent  |
| asb_egress              | full, 21 macros       | 142,483 | +832.6 / +27.3  | +1312.2 / +5.4  | 1,466        | equivalent  |
| asb_tx_rem              | 1 slice, 30 columns   | 12,781  | +1284.0 / +67.3 | +1521.1 / +33.5 | 0            | equivalent  |
| asb_csr                 | full                  | 32,773  | +647.8 / +51.4  | +1287.8 / +28.5 | 0            | equivalent  |
| asb_demap               | full                  | 164,397 | +536.7 / +26.6  | +1530.9 / +34.3 | 136          | equivalent  |
| asb_bch_pool            | 4 lanes               | 47,684  | +373.0 / +59.5  | +1098.3 / +33.7 | 0            | equivalent  |

These were measured by `make pnr` and `make equiv`. asb_sched met timing
at both corners (+7.7 ps setup at WC) but its sign-off did not finish, and
asb_flip, asb_syn, asb_blk_mem and the whole of asb_tx are not laid out.
`make synth` of the whole top ran out of memory. `make synth-units`
synthesized eight units at full size (2,443,145 cells in all), and the
demapper's netlist passes its unit test from an unknown start
(`make gls-unit`).

The checks of `make ci` gave the figures below.

| Check                                   | Result                                                                 | Make target     |
|-----------------------------------------|------------------------------------------------------------------------|-----------------|
| Fault injection, 30 one-line faults     | 28 killed by their unit tests, 2 waived as equivalent                  | `make mutants`  |
| Formal proofs                           | 4 proved unbounded or by induction, 5 bounded (depths 16 to 128)       | `make formal`   |
| Line and branch coverage of the unit    | 99.8% of lines and 98.5% of branches, every unit at 96.3% or more of   | `make coverage` |
| testbenches                             | both                                                                   |                 |

Open items are in `doc/known_issues.rst`.
