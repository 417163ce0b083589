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
  decoders shared by deficit round robin, per-channel flip-path shares and
  a toggle memory on SRAM macros.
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

The test command is `make ci`. It runs `lint`, `test`, `elab`, `mutants`,
`formal` and `coverage`, needs Verilator, slang, SymbiYosys with Yosys and
Yices, and Python 3.11 or later, and creates a virtual
environment in `.venv` from `dv/requirements.txt`. `.ci/run` installs what
is missing and runs it with an empty home folder. The testbenches are cocotb
tests; the simulator that runs them, the tools of elaboration, synthesis,
layout and equivalence, their versions and the steps each runs are given in
`tools/README.rst`.

| Target      | Runs                                                                 |
|-------------|----------------------------------------------------------------------|
| `lint`      | Verilator `-Wall` and slang on each shipped build                    |
| `test`      | unit, model, invariant and top-level tests, 12 blocks per channel    |
| `elab`      | elaboration checks for latches, loops and drivers on each build      |
| `mutants`   | the fault-injection table against each unit's own test               |
| `formal`    | SymbiYosys proofs of the units at small sizes                        |
| `coverage`  | line and branch coverage of the unit testbenches, 90% required       |
| `test-long` | every top-level test on both builds, 300 blocks per channel          |
| `synth`     | full-size synthesis                                                  |
| `pnr`       | layout of `PNR_UNITS` (the demapper, and the pool at 4 lanes)        |
| `equiv`     | equivalence of each routed netlist of `pnr` with its RTL             |

`JOBS` sets the number of parallel test workers (the core count by default).
`.ci/run` took 23 minutes on a clean clone on 8 cores.
`make test` runs the top-level tests marked CI in the test plan; the rest,
the invariant checkers' own fault and scenario runs and the long model
tests run only in `make test-long`, which has been run in part (see below).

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

| Target of the requirements                        | Result                                                           | Make target |
|---------------------------------------------------|------------------------------------------------------------------|-------------|
| Zero input drops at the full-budget BER           | 1x400G: 12 blocks, none dropped, none abandoned, sigma 14.2      | `make test` |
|                                                   | 1x400G: 300 blocks; 2x200G: 300 blocks per channel; none         | `make test-long`, |
|                                                   | dropped or abandoned, every block bit-exact, sigma 14.2          | these tests only |
| Isolation from a neighbour in loss of frame and   | 2x200G: 470 beats of channel 0 identical in data and cycle       | `make test` |
| at twice threshold BER                            |                                                                  |             |
| Granted slots within 3% of the weight share       | 1x200G+2x100G, all saturated: worst deviation 0.23% over eight   | `make test` |
|                                                   | block times                                                      |             |
| Inner decoder BER within 5% of floating-point     | +2.91%, +0.71%, +2.23% at Es/N0 13.2, 13.9 and 14.4 dB           | `make test` |
| Chase                                             | (1,071,000, 1,428,000 and 3,094,000 bits, scale set from noise)  |             |
| Layout at 400 MHz, slow and fast corners          | asb_demap: setup +563.0 ps, hold +43.2 ps worst, no DRC          | `make pnr`  |
|                                                   | asb_bch_pool (4 lanes): setup +364.7 ps, hold +33.5 ps, no DRC   | `make pnr`  |
| Routed netlist equal to its RTL                   | asb_demap and asb_bch_pool (4 lanes): equivalent                 | `make equiv` |
| Fault injection, 30 one-line faults               | 28 killed by their unit tests, 2 waived as equivalent            | `make mutants` |
| Formal proofs                                     | 5 proved unbounded or by induction, 3 bounded (depths 16 to 128) | `make formal` |
| Line and branch coverage of the unit testbenches  | 96.2% of lines, 97.8% of branches                                | `make coverage` |

The 300-block figures come from the zero-drop tests of `make test-long` run
alone (`ASB_TOP_TESTS=target_zero_drops/chmap=0,target_zero_drops/chmap=1`);
the rest of `make test-long` has not been run. Open items are in
`doc/known_issues.rst`.
