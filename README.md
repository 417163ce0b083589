# Assabet-FEC

## 1 Design

Assabet-FEC is the FEC and framing subsystem of a 400G-class coherent DSP,
placed between carrier recovery and the client mapper. It carries 64 GBd
DP-16QAM at 1,280 coded bits per cycle (160 symbols at 400 MHz) and serves
up to four time-sliced client channels. The inner code is a soft-decision
extended Hamming (128,119) code, and the outer code a staircase code of
triple-error-correcting BCH(1020,990) components, decoded in the syndrome
domain over a six-block window per channel. The net rate is 448 Gb/s. This
is release 1.0 of the block.

The repository also holds Assabet-PAS, a probabilistic-shaping distribution
matcher and dematcher with its own top level, documents and tests (section
10).

## 2 Block diagram

The units of `asb_top` and their data paths are drawn below. Every unit
runs on the core clock, and only the APB side of the register unit runs on
the APB clock.

```
                         core clock domain (i_clk, 400 MHz)
+------------------------------------------------------------------------------------------+
|                                                                                          |
| i_rx_sym  +-----------+  LLRs   +------------+  aligned  +-----------+                   |
| --------->| asb_demap |-------->| asb_frm_rx |---------->| asb_chase |--------+          |
| 160       | demapper  |         | framer and |  tagged   | 10 Chase  | 1,190  |          |
| symbols   +-----------+         | lock       |  cycles   | decoders  | bits   |          |
|                                 +------------+           +-----------+        |          |
|                                                                               v          |
|        clears, crossing updates                                      +-------------+     |
|      +-------------------------------------------------------------->|   asb_syn   |     |
|      |                                                               | arrival and |     |
|      |                               syndromes                       | syndrome    |     |
|      |         +--------------+<-------------------------------------| store       |     |
|      |         | asb_bch_pool |                                      +-------------+     |
|      |         | 48 component |                 issue                   ^    |   |  rows |
|      |         | decoders     |             +-----------+               |    |   |       |
|      |         +--------------+             | asb_sched |---------------+    |   |       |
|      |                | results             | scheduler |<-------------------+   |       |
|      |                v                     +-----------+  nonzero flags,        |       |
|   +--------------------------+                             block events          v       |
|   | asb_flip                 |    toggle read-modify-write               +-------------+ |
|   | admission, queues, merge |------------------------------------------>| asb_blk_mem | |
|   +--------------------------+                                           | data and    | |
|                                                                          | toggles     | |
| o_rx_t*   +------------+    readout, data XOR toggles                    +-------------+ |
| <---------| asb_egress |<------------------------------------------------------+         |
| AXI4-     +------------+  1,280-bit beats                                                |
| Stream                                                                                   |
|                                                                                          |
| i_tx_t*   +-------------------------------------------------------------+  o_tx_sym      |
| --------->| asb_tx: framer, scrambler, staircase and Hamming encoders,  |------------->  |
| AXI4-     | interleaver and 16QAM mapper                                |  160 symbols   |
| Stream    +-------------------------------------------------------------+                |
|                                                                                          |
|            +-------------------------------------------+   configuration to the units    |
| o_irq <----| asb_csr, core side: registers, counters,  |   status and events from them   |
|            | interrupts and histograms                 |                                 |
|            +-------------------------------------------+                                 |
+--------------------------------------------^---------------------------------------------+
                                             | register crossing, two-flop synchronizers
+--------------------------------------------v---------------------------------------------+
| APB4 <---> asb_csr, APB side: APB4 slave              APB clock domain (i_pclk)          |
+------------------------------------------------------------------------------------------+
```

## 3 Features

- Max-log demapper over Gray 16QAM with a scale register per polarization.
- Frame alignment on a 64-bit marker with lock and unlock hysteresis, and
  four channel maps (1x400G, 2x200G, 1x200G+2x100G, 4x100G) chosen at run
  time.
- Chase decoding of ten Hamming words per cycle with 16 test patterns.
- Row-group interleaver and per-row scrambler (see the Specification).
- Staircase decoding in the syndrome domain with a pool of 48 component
  decoders shared by deficit round robin, a flip path partitioned per
  channel with its own memory ports, and a toggle memory on SRAM macros.
- A landing check on every decode result, which rejects a result whose
  toggles or syndrome updates could not land before their block event, so
  a correction never reaches a block after its readout.
- Transmit framer, encoders and mapper for every map.
- APB4 registers with shadowed counters, interrupts and decode-slot
  histograms.

## 4 Build options

Four builds ship. Each is the default with at most one option cleared, and
each has a file list in `rtl/` that sets its parameters on `asb_top`, as
listed below. The testbenches pick a build by its name (`ASB_BUILD`), and
the BUILD register reports the options of the build.

| Build      | File list            | Parameters   | Difference from the default                            |
|------------|----------------------|--------------|--------------------------------------------------------|
| `default`  | `rtl/asb_default.f`  | all set      | none                                                   |
| `no_chase` | `rtl/asb_no_chase.f` | `CHASE_EN=0` | hard-decision SEC-DED inner decoding                   |
| `single`   | `rtl/asb_single.f`   | `SCHED_EN=0` | single 400G channel, no multi-channel scheduler        |
| `no_hist`  | `rtl/asb_no_hist.f`  | `HIST_EN=0`  | no decode-slot histograms                              |

`rtl/asb_files.f` lists the sources that every build shares, and
`rtl/asb_sim_models.f` the simulation models of the ASAP7 macros.

## 5 Building and testing

The test command is `make ci`. It runs `test`, `coverage`, `lint`,
`mutants`, `formal` and `elab`, two steps at a time on four cores or more
and one at a time on fewer (`CI_LANES`), each with `JOBS` workers (the core
count by default). Each step's log goes to `build/ci` and ends with its wall
and CPU seconds. It needs Verilator, slang, SymbiYosys with Yosys and Yices,
and Python 3.11 or later, and creates a virtual environment in `.venv` from
`dv/requirements.txt`. `.ci/run` installs what is missing and runs it with
an empty home folder. The testbenches are cocotb tests. The simulator that
runs them, the tools of elaboration, synthesis, layout and equivalence,
their versions and the steps each runs are given in `tools/README.rst`.

The make targets are listed below.

| Target        | Runs                                                                  |
|---------------|-----------------------------------------------------------------------|
| `ci`          | `test`, `coverage`, `mutants`, `lint`, `formal` and `elab`            |
| `lint`        | Verilator `-Wall` and slang on each shipped build                     |
| `test`        | unit, model, invariant and top-level tests with the assertion         |
|               | checkers of `dv/sva` bound in, each build with its own top-level      |
|               | list, 12 blocks per channel, then the count of every cover point of   |
|               | the test plan over the top-level runs of all four builds              |
| `elab`        | elaboration checks for latches, loops and drivers on each build       |
| `mutants`     | the fault-injection table against each unit's own test                |
| `formal`      | SymbiYosys proofs of the units at small sizes                         |
| `coverage`    | line and branch coverage of the unit testbenches, 90% per unit        |
| `coverage-top`| release check: the unit runs merged with the top-level tests of the   |
|               | single-channel build, 90% per unit                                    |
| `test-long`   | the runs of the requirements' targets at 300 blocks per channel       |
|               | (isolation and landing at 100) and the other long-list tests at the   |
|               | size of `test`, each run without assertions and replayed from its     |
|               | ports with them (Test Plan, section 17)                               |
| `synth`       | full-size synthesis unit by unit, the netlists joined at the top and  |
|               | the paths between units timed, for Assabet-FEC and then Assabet-PAS   |
|               | (`synth-pas` alone)                                                   |
| `synth-units` | full-size synthesis of each unit                                      |
| `synth-module`| one module of a unit alone, timed between registers                   |
| `pnr`         | layout of `PNR_UNITS` at the sizes of section 6 (`pnr-UNIT` for one)  |
| `equiv`       | equivalence of each routed netlist of `pnr` with its RTL              |
| `gls-unit`    | each unit's netlist at its layout size in its own unit test, from X   |
| `gls-top`     | the joined netlist of `synth` through reset, from X                   |
| `mutants-draw`| draws the fault rows of the units that have fewer than five           |
| `format`      | formats `rtl/*.sv` in place with Verible at the repository's options  |
| `format-check`| lists the `rtl/` files that the formatter would change, and fails if  |
|               | there is one (not part of `ci`)                                       |
| `clean`       | removes `build/`                                                      |

The variables below set the size of a run.

| Variable      | Default     | Use                                                  |
|---------------|-------------|------------------------------------------------------|
| `JOBS`        | core count  | workers of each step                                 |
| `CI_LANES`    | 2, or 1 on  | steps of `make ci` run at once                       |
|               | 3 cores or  |                                                      |
|               | fewer       |                                                      |
| `TOP_BLOCKS`  | 12          | blocks per channel in the top-level tests of `test`  |
| `LONG_BLOCKS` | 300         | blocks per channel in `test-long`                    |
| `LONG_JOBS`   | half the    | workers of `test-long`, each running a cocotb run    |
|               | cores, 1 to | and its replay                                       |
|               | 4           |                                                      |
| `TEST_ARGS`   | empty       | further pytest arguments of `test`, which then skips |
|               |             | the cover point count                                |
| `TEST_DIRS`   | `dv`        | folders whose tests `test` collects                  |

The runs of a target that took more than 300 s in `test` run in
`test-long` only, and `test` keeps a shorter run of the same target in the
map where it runs fastest. The fairness run of 1x200G+2x100G and the latency
runs of 1x200G+2x100G and 4x100G moved this way, and `test` runs fairness in
2x200G and latency in 1x400G and 2x200G.

`test` collects every test under `dv`, so the tests of a companion block
placed under `dv/pas` run in the same step with the same workers. Each new
test that takes more than a minute should have its CPU seconds in
`RUN_SECONDS` of `dv/conftest.py`, which orders the workers' queue. Every
test adds its wall and CPU seconds to `build/test-times.txt`.

## 6 Layout sizes

`make pnr` lays out the block unit by unit, every unit from the same
configuration (`syn/pnr/config.mk`) and constraints (`syn/asb_unit.sdc`).
The largest units are laid out at the reduced sizes below, which their
layout lists in `syn/pnr/` set. The Chase array is laid out with 2 of its 10
lanes and the pool with 4 of its 48. Assabet-PAS is laid out whole at
N = 16 and GROUP_BITS = 80, the size at which its lint also runs, from the
same configuration and unit constraints, which give the APB ports the APB
clock and every other port the core clock. At that size it has 36,040
cells after synthesis (`make pnr-asb_pas_top`), below the 40,000 up to which
a block is laid out whole. `make synth` synthesizes every unit of both
blocks at full size.

| Unit           | Size                             | Parameters of the layout list                           |
|----------------|----------------------------------|---------------------------------------------------------|
| asb_frm_rx     | full                             |                                                         |
| asb_chase      | 2 lanes                          | `LANES=2`                                               |
| asb_egress     | full, 21 macros                  |                                                         |
| asb_tx         | 1 channel, 2 slices              | `NUM_CH=1`, `REM_SLICES=2`                              |
| asb_tx_rem     | 1 slice, 30 columns              | `COLS=30`, `LANES=3`                                    |
| asb_csr        | full                             |                                                         |
| asb_demap      | full                             |                                                         |
| asb_bch_pool   | 4 lanes                          | `LANES=4`                                               |
| asb_syn        | 1 channel, 4 banks               | `NUM_CH=1`, `BUILT_BANKS=4`                             |
| asb_blk_mem    | 1 channel, 3+3 banks, 18 macros  | `NUM_CH=1`, `BUILT_DATA_BANKS=3`, `BUILT_TOG_BANKS=3`   |
| asb_sched      | full                             |                                                         |
| asb_flip       | 1 channel, 4 banks, 32 macros    | `NUM_CH=1`, `BUILT_BANKS=4`                             |
| asb_pas_top    | N = 16, 80-bit groups, 8 macros  | `N=16`, `GROUP_BITS=80`                                 |

The asb_flip layout build (`BUILT_BANKS` 4) leaves out the other banks and
serves layout and equivalence only.

## 7 Measured results

### 7.1 Targets of the requirements

Each figure below was measured by the make target named with it, on seed 1.
The figures of `make test` come from runs of 12 blocks per channel. Those
marked "run alone" are tests of `make test-long` run one at a time with its
settings, on the RTL before its release reading and its last changes, which
changed comments, formatting and names, named the port widths, gave the
flip path's registered channel map a reset, registered the pre-FEC count in
the top and rewrote the slack sums of the flip admission with the same
values. `make test-long` has not been run whole on this design. Rows marked
"earlier design" were measured on the design before the last changes of the
flip path, the scheduler, the syndrome unit and the register crossing. The
results are given in the table below.

| Target of the requirements              | Result                                                                 | Make target   |
|-----------------------------------------|------------------------------------------------------------------------|---------------|
| Zero input drops at the full-budget BER | 300 blocks a channel at sigma 14.2 in 1x400G, 2x200G, 1x200G+2x100G    | `make test-long`, run alone |
|                                         | and 4x100G: none dropped, LATE_REJECT 0 and ABANDON 0 in every channel |               |
|                                         | 1x400G, 12 blocks, default and single-channel builds: the same         | `make test`   |
|                                         | After the admission repair: 1x400G, 12 blocks, as above; 4x100G at     | `make test`   |
|                                         | sigma 14.1 with superframe starts up to 71 ticks apart, 14 block times |               |
|                                         | (`fault_tests:admission_skew`): LATE_REJECT 0 in every channel, every  |               |
|                                         | block and counter equal to the model. The 300-block runs of the four   |               |
|                                         | maps were not repeated on the repaired RTL (K20)                       |               |
|                                         | After the admission repair, 12 blocks at sigma 14.2 in 2x200G,         | `make test`, run alone |
|                                         | 1x200G+2x100G and 4x100G: LATE_REJECT 0 and ABANDON 0 in every channel |               |
|                                         | Residual bit errors at 300 blocks: none in 1x400G, 2 bits in `B(2)` of | `make test-long`, run alone |
|                                         | each 2x200G channel, 6 in `B(2)` of channel 2 of 1x200G+2x100G, 3 in   |               |
|                                         | `B(2)` of channels 1 and 2 of 4x100G, all flagged with TUSER and equal |               |
|                                         | to the model and to the unlimited decoder, no silent error (K09)       |               |
|                                         | 12 blocks: 4 bits in `B(2)` in `window_edges` and 2 in 2x200G channel  | `make test`   |
|                                         | 0, all flagged, no silent error                                        |               |
| Isolation from a neighbour in loss of   | 2x200G, sigma 14.2: 2,304 beats of channel 0 identical in data, TLAST, | `make test`   |
| frame or at twice threshold BER         | TUSER and cycle to the clean run, with the neighbour in loss of frame, |               |
|                                         | at twice threshold, in receive soft reset and hit by row bursts        |               |
|                                         | 1x200G+2x100G and 4x100G, 100 blocks a channel: 38,400 and 57,600      | `make test-long`, run alone |
|                                         | beats identical in the same four variants (neighbour at sigma 16.5     |               |
|                                         | for twice threshold, 45 saturated row groups for the bursts)           |               |
|                                         | 1x200G+2x100G with the 200G channel as the neighbour, in the same four | `make test` settings, run alone, earlier design |
|                                         | variants and at sigma 24: 4,608 beats of each 100G channel identical   |               |
|                                         | Neighbour beyond threshold (sigma 24): 2,304 beats identical in        | `make test` settings, run alone, earlier design |
|                                         | 2x200G and 6,912 in 4x100G                                             |               |
|                                         | Neighbour's transmit path in soft reset for 300 cycles under traffic:  | `make test` settings, run alone, earlier design |
|                                         | 4,590, 9,180 and 13,770 line cycles of the other channels identical    |               |
|                                         | cycle for cycle in 2x200G, 1x200G+2x100G and 4x100G                    |               |
|                                         | 1x200G+2x100G, saturated-LLR bursts into channel 1: 17 blocks of every | `make test-long`, run alone |
|                                         | channel bit-exact with the model                                       |               |
| Granted slots within 3% of the weight   | 1x200G+2x100G, all saturated: worst deviation 0.76% over 65 windows of | `make test`, before the run moved to `make test-long` |
| share                                   | eight block times of the slowest channel, 1.36% over 73 windows of     |               |
|                                         | eight block times of the fastest                                       |               |
|                                         | 4x100G: 0.66%, the same over windows of the fastest channel            | `make test-long`, run alone |
|                                         | 2x200G: 0.68%, the same over windows of the fastest channel            | `make test-long`, run alone |
| Inner decoder BER within 5% of          | +2.91%, +0.71%, +2.23% at Es/N0 13.2, 13.9 and 14.4 dB (1,071,000,     | `make test`   |
| floating-point Chase                    | 1,428,000 and 3,094,000 bits, scale set from noise)                    |               |
| Latency constant to the cycle           | first beat 1,566 to 1,569 (400G), 3,099 to 3,105 (200G), 6,165 to      | `make test`, the 100G maps before their runs moved to `make test-long` |
|                                         | 6,177 (100G) cycles, last beat 1,784 to 1,786, 3,535 to 3,539 and      |               |
|                                         | 7,037 to 7,045, by block index, equal to the Specification in every    |               |
|                                         | map of the default build and in 1x400G of the others, 7 less without   |               |
|                                         | Chase                                                                  |               |
| Landing of every correction before      | 1x400G, one channel at sigma 24 and, apart, saturated row bursts:      | `make test`   |
| readout                                 | every block bit-exact with the model, no late rejection                |               |
|                                         | 2x200G, a chain of errors that leaves a tail decode in channel 1: 107  | `make test-long`, run alone |
|                                         | late rejections counted with their interrupt, 6 of 8 blocks exact and  |               |
|                                         | 2 flagged, channel 0 identical to the clean run. Saturated row bursts  |               |
|                                         | into channel 1: 8 blocks exact, no late rejection                      |               |
|                                         | 4x100G, 100 blocks a channel, channel 1 beyond threshold (sigma 24):   | `make test-long`, run alone |
|                                         | every block exact with the model, no late rejection. Saturated row     |               |
|                                         | bursts into channel 1: 72 late rejections counted there, 99 blocks     |               |
|                                         | exact and 1 flagged, none in the other channels                        |               |
| Three passes within the block time      | 1x400G, sigma 14.2: worst program 155 cycles from the block event to   | `make test`   |
|                                         | the last landing of its operations (last issue at 138, block time 218  |               |
|                                         | to 219), no abandoned program                                          |               |
|                                         | 1x400G, 300 blocks: worst program 155 cycles over 302 block times, no  | `make test-long`, run alone |
|                                         | late rejection, no abandoned program                                   |               |
| Counters against the model              | 2x200G, 1x200G+2x100G and 4x100G: PREFEC, UNCORR, DEC_FAIL,            | `make test-long`, run alone |
|                                         | TAIL_REJECT, SLOT_USED and CORR equal to the model in every channel    |               |
|                                         | 1x400G: the same                                                       | `make test`   |
| Register access across resets           | 4 clock ratios, synchronizer delays of 2 or 3 cycles at random, reads  | `make test`   |
|                                         | and writes set up in every APB cycle across core and APB resets: 3,692 |               |
|                                         | accesses at seed 1, none outside the rule of the Interface document    |               |
| Transmit underrun                       | 2x200G, client of channel 1 stopped for 800 cycles: 923 rows zero-     | `make test`   |
|                                         | filled, TX_UNDERRUN up by 527 with its interrupt, channel 0's line     |               |
|                                         | identical cycle for cycle to the run without the stop                  |               |

### 7.2 Synthesis

Synthesis at the slow corner gave the figures below for each unit at full
size, from one run of `make synth`, which reused the netlists of every unit
but asb_flip from a run of the same sources before the last change of that
unit. Each unit is synthesized under the unit
constraints and the fanout limit of 32 loads in `syn/asb_synth.sdc`, whose
buffer trees stay in the netlist. The estimate is the synthesis tool's own,
which allows for the wires, the clock tree and the gate sizes of layout. The
slack is that of the netlist read back with ideal clocks, wires by fanout
and the gate sizes that synthesis chose. A unit passes when its estimate
meets 2.5 ns, and a unit above 4 million cells, whose estimate leaves out
the paths across the modules that are built apart, also needs its read-back
to meet it. The bank and entry modules of asb_flip and the bank of asb_syn
are each built once and used in all 48 places.

| Unit         | Cells     | Area, um2 | Flops     | Macros                                       | Slack, ps  | Estimate, ps |
|--------------|-----------|-----------|-----------|----------------------------------------------|------------|--------------|
| asb_demap    | 147,332   | 18,933    | 11,552    |                                              | -47.8      | +19          |
| asb_frm_rx   | 197,352   | 29,211    | 50,169    |                                              | +15.5      | +109         |
| asb_chase    | 277,975   | 38,603    | 55,265    |                                              | +613.7     | +903         |
| asb_syn      | 3,907,827 | 527,554   | 539,520   |                                              | -43.7      | +441         |
| asb_blk_mem  | 877,525   | 1,611,052 | 106,420   | 768 fakeram7_64x256, 120 fakeram7_256x256,   | +53.1      | +217         |
|              |           |           |           | 1,495,598 um2 of the area                    |            |              |
| asb_bch_pool | 498,586   | 52,303    | 9,175     |                                              | -195.7     | +3           |
| asb_sched    | 85,152    | 9,162     | 4,306     |                                              | -199.9     | +4           |
| asb_flip     | 2,149,470 | 286,600   | 194,540   | 49 fakeregfile_64x64, 11,237 um2             | -423.2     | +16          |
| asb_egress   | 133,003   | 26,003    | 39,670    | 21 fakeregfile_64x64, 4,816 um2              | +225.0     | +11          |
| asb_tx       | 1,132,726 | 163,222   | 238,682   |                                              | -414.4     | +11          |
| asb_csr      | 32,311    | 4,754     | 8,433     |                                              | +204.6     | +20          |
| top logic    | 94        | 11        | 24        |                                              |            | +165         |
| Total        | 9,439,353 | 2,767,411 | 1,257,756 | 958 macros, 1,511,650 um2                    | -479.0     |              |

Every estimate meets 2.5 ns. The worst, +3 ps in asb_bch_pool and +4 ps in
asb_sched, leave little room for a change of their logic. The negative
read-back slacks run through gates of the smallest size that drive 10 to
33 loads at 130 to 320 ps each, which layout sizes up (K56). The syndrome
store (489,600 bits) takes most of asb_syn's flop area, and the transmit
column remainders (122,400 bits) about a fifth of asb_tx.

The joined netlist is too large to be read back whole, because a read ran
out of 16 GB while still parsing. `make synth` therefore times the paths
between units in four groups of units, each read back with the other units
as black boxes under the top constraints. Every pair of units that an
output links to an input, directly or through the top's gates, and the
top's own registers, are timed together in one group at least. The Total
row gives the worst slack of those paths. Three groups meet 2.5 ns (+552.1,
+470.3 and +263.1 ps), and the group of asb_syn, asb_bch_pool, asb_sched,
asb_flip and asb_csr misses by 479.0 ps, from the update flags of the flip
unit's merge stage (`e3_key_r` through the entry formation to `o_pend`)
through the scheduler's issue decision (`i_pend` to `o_iss_lane_hi`), so
`make synth` fails (K96). Both ends of that path are logic, about 1.2 ns in
asb_flip and 1.6 ns in asb_sched, and 0.6 ns of it are gates of the
smallest size that drive 20 to 33 loads. The paths within a unit are those
of its own row.

Only the paths into the first flop of each synchronizer wrapper are left
untimed between the core and APB clocks. The request payload and the
answer word of the register crossing, which cross without a synchronizer,
are held to one period of the capturing clock without clock latency and
have no hold check. The router and the synthesis tool take no
`-datapath_only` option, so `-ignore_clock_latency` stands for it.

### 7.3 Layout

The layout figures below are worst slacks in ps at the slow (WC) and fast
(BC) corners, each unit at its size of section 6 from the same
configuration and constraints, with every net routed and no router DRC
violation (`make pnr`, `make equiv`). After the last changes of the RTL,
asb_frm_rx, asb_chase, asb_egress, asb_tx, asb_tx_rem, asb_csr and asb_flip
were laid out again in one run of `make pnr`, stopped after asb_csr to
free the machine, and asb_flip then alone (`make pnr-asb_flip`, `make
equiv-asb_flip`). asb_syn was laid out alone after its last change. The
rows of asb_demap, asb_bch_pool, asb_sched and asb_blk_mem come from the
runs before, on the RTL and constraints that they have now, and were not
repeated. The repeated layouts gave the same figures as before for every
unit whose RTL had not changed. The routed netlists of asb_flip and
asb_syn were proved equivalent to their RTL after their last changes, and
those of the other units on the runs before. The asb_csr figures cover both clocks, the APB clock at 1.25 ns.

| Unit                    | Cells   | WC setup / hold | BC setup / hold | Hold buffers | Equivalence |
|-------------------------|---------|-----------------|-----------------|--------------|-------------|
| asb_frm_rx              | 221,166 | +637.3 / +23.5  | +1194.4 / +18.6 | 1,379        | equivalent  |
| asb_chase               | 58,631  | +856.4 / +29.0  | +1314.9 / +18.9 | 21           | equivalent  |
| asb_egress              | 144,826 | +822.2 / +22.3  | +1292.6 / +3.8  | 2,302        | equivalent  |
| asb_tx                  | 255,018 | +607.7 / +47.6  | +812.4 / +21.2  | 164          | equivalent  |
| asb_tx_rem              | 12,781  | +1284.0 / +67.3 | +1521.1 / +33.5 | 0            | equivalent  |
| asb_csr                 | 33,543  | +420.5 / +52.9  | +459.0 / +25.2  | 0            | equivalent  |
| asb_demap               | 164,397 | +536.7 / +26.6  | +1530.9 / +34.3 | 136          | equivalent  |
| asb_bch_pool            | 47,684  | +373.0 / +59.5  | +1098.3 / +33.7 | 0            | equivalent  |
| asb_syn                 | 145,507 | +1059.7 / +22.8 | +1402.7 / +20.0 | 308          | equivalent  |
| asb_blk_mem             | 40,413  | +851.0 / +21.7  | +1314.8 / +19.1 | 1,008        | equivalent  |
| asb_sched               | 111,980 | +97.7 / +64.3   | +917.2 / +34.9  | 0            | equivalent  |
| asb_flip                | 214,079 | +177.7 / +42.1  | +608.6 / +13.4  | 3,040        | equivalent  |

Each equivalence takes an x of the RTL as don't care where the RTL has one
(K45). The layouts of the last runs took 85 s (asb_tx_rem) to 1,465 s
(asb_egress) on three threads beside other work, asb_flip 620 s and its
equivalence 138 s. In the runs before, asb_demap took 5,126 s on two
threads.

### 7.4 Gate-level simulation

The gate-level runs of `make gls-unit` start from X and check that every
control output is known after reset. On the release every unit of the list
passed. The whole unit tests ran on the netlists of asb_chase (2 lanes),
asb_bch_pool (4 lanes), asb_sched and asb_demap, and asb_csr ran without
its tests that read internal signals. The others ran subsets: asb_egress
(7 of 11 tests, 1,839 s), asb_tx (1 channel, the 1x400G map test, 959 s),
asb_frm_rx (both sizes, 2 of 9 unit tests and a short lock test, 893 s),
asb_syn (1 channel, 4 banks, a short arrival and readout test, 271 s) and
asb_flip (1 channel, 4 banks, 10 of 14 one-channel tests, 198 s).

After the repairs `make gls-unit` was run again on the netlists of the
repeated layouts: asb_egress (8 tests, 3,507 s, without the new
`test_cut_block`) and asb_csr (6 tests) passed. After the last changes of
their RTL it passed again on asb_syn (2 tests, 151 s) and asb_flip (11
tests, 307 s), each on the netlist of its last layout.

### 7.5 Checks of make ci

The checks of `make ci` gave the figures below, from one run of `.ci/run`
on a clean clone on 8 cores, with Assabet-PAS in every step, on the RTL and
tests of this repository. The test step took 2,106 s (8,107 s of CPU) and
the second lane ran coverage (1,225 s), the fault runs (508 s), lint (343
s) and elaboration (33 s). In that run the toggle bank proof failed its
induction step, because its harness did not yet hold the registered stale
bounds of a held request to their stamp. The invariant was added to the
harness and `make formal` then passed alone. Only documents changed after
that.

| Check                                   | Result                                                                 | Make target     |
|-----------------------------------------|------------------------------------------------------------------------|-----------------|
| Unit, model, invariant and top-level    | 251 passed, 11 skipped, 2 expected failures (K15, K94), every cover    | `make test`     |
| tests of both blocks                    | point of the test plan hit but tolerated miss (K79)                    |                 |
| Fault injection, 99 one-line faults     | 94 killed by their tests, 3 proved equivalent, 2 waived                | `make mutants`  |
| Formal proofs                           | 8 proved unbounded or by induction, 3 bounded at depth 48 (K47), the   | `make formal`   |
|                                         | transmit frame order of Assabet-PAS bounded at depth 22                |                 |
| Line and branch coverage of the unit    | 99.3% of lines and 98.6% of branches, every unit of Assabet-FEC at     | `make coverage` |
| testbenches                             | 96.7% or more of both, the shared library 33 of 33 lines and 14 of 14  |                 |
|                                         | branches                                                               |                 |
| Lint and elaboration                    | no warning or finding in any of the four builds or in Assabet-PAS at   | `make lint`,    |
|                                         | either size                                                            | `make elab`     |

### 7.6 Time of make ci

Before the changes of this section, `make ci` took 969 s on a clean clone
on 8 idle cores (7,140 s of CPU), and `.ci/run` 3,479 s on 8 cores that
also ran layouts, synthesis and gate-level runs (K38). A landing must pass
`.ci/run` within 120 minutes on a machine that may have 2 cores, and the
tests of the companion block (10 to 15 CPU minutes) will join the test
step. The aims are well under 100 minutes on 2 cores and about 30 minutes
on 8.

The test step lost 72,566 cycles of its top-level runs: the fairness run of
1x200G+2x100G (47,211 cycles) gave way to the one of 2x200G (23,605), and
the latency runs of the two 100G maps (24,480 line cycles each) moved to
`make test-long`. At the 43 to 52 cycles per CPU second that the build
with assertions gave under load, that is 1,400 to 1,700 s of CPU. On 2 cores
`make ci` runs its steps one after another (`CI_LANES` 1), each with 2
workers, so no two steps hold their builds in memory at once.

The FEC part of `make ci` was run on a clean clone pinned to
2 cores (`taskset -c 0,1`, nice 5, `JOBS=2`, one lane) while the machine ran
other work at a load average of 35 to 45. The lint step,
which needs about 5 GB with two builds at once, was run apart and the other
steps in sequence, which is the order of one lane. The table below gives
each step's wall and CPU seconds in that run. CPU seconds on the loaded
machine are up to twice those of an idle one, because the cores are shared
with other work.

The state of each step when the run was stopped is given in the table
below. No step of the pinned run ended.

| Step                  | Cores   | State at 02:10                                                          |
|-----------------------|---------|-------------------------------------------------------------------------|
| `test`                | 0 and 1 | 95 minutes in, 27 of 169 tests done, `fault_tests:tx_underrun` among    |
|                       |         | them (2,085 s, 604 s of CPU); isolation in 2x200G in its last variant   |
|                       |         | at about 10 cycles a second                                             |
| `coverage`            | 2 and 3 | 6 of 10 units done (demap 150 s, chase 571 s, frm_rx 666 s, bch_pool    |
|                       |         | 413 s, egress 599 s, csr 1,414 s); flip, sched, syn and tx not done     |
| `mutants`, `formal`,  | 2 and 3 | not started, behind `coverage`                                          |
| `elab`                |         |                                                                         |
| `lint`                | 4 and 5 | not started, waiting for the machine's lock on jobs above 4 GB          |

The time on 2 idle cores is therefore an estimate. Before these changes
`make ci` used 7,140 s of CPU on idle cores. The runs moved out of the test
step took 1,400 to 1,700 s of CPU under load, and at least 700 s on idle
cores if those run the same cycles twice as fast. The companion block adds
600 to 900 s. That gives at most (7,140 - 700 + 900) / 2 = 3,670 s on 2
cores, about 61 minutes. The longest run of the test step (isolation in
2x200G, 61,200 line cycles) is shorter than half the step, so both workers
stay busy to near its end. With the tails of the other steps and the set-up
of `.ci/run`, about 65 to 70 minutes is expected, against the limit of 120.
On 8 cores the CPU is below that of the earlier 969 s run and the longest
run is unchanged, so the half-hour aim stays met on an idle machine.

### 7.7 Run of make test-long

`make test-long` holds 58 top-level runs after the narrowing, besides its
model and invariant tests. One run of it was started on a
clean clone (nice 10, `LONG_JOBS=2`, cores 2 to 7), shortest runs first.
It was stopped at 52% of its tests, with 80 passed and none failed: the
long model tests, the ten planted faults of the invariant checkers, and the
counter and corrected-count runs of the builds without Chase and without
histograms in 2x200G, 1x200G+2x100G and 4x100G, where the counters of every
channel equal the model. The other top-level runs,
among them every zero-drop, isolation and fairness run at its long size,
had not run (K20). Each run's log is `build/top/runs/*_run/*/sim.log`, with
`replay.log` beside it.

### 7.8 Coverage of the top level

`make coverage-top` ran for the single-channel build only, on an earlier
design (K29). Merged with the unit runs, every unit reached at least 97.8%
of lines and 93.0% of branches there, and the top's own branches 3 of 4
(the map select that only a scheduler build takes). Three cover points of
the framing (lock retry, tolerated miss, loss of frame) counted zero,
because their tests are not in that build's list.

## 8 Misses

The targets below are missed, and the runs below have not been made in
full. Each has its line and reason in the Known Issues document, which
lists every open item of the block.

- The time of `make ci` on 2 cores has not been measured on an idle
  machine, and the run pinned to 2 cores beside other work was stopped before
  it ended (section 7.6, K38).
- A path between units, from the flip unit's merge stage through the
  scheduler's issue decision, misses 2.5 ns by 479.0 ps in `make synth`,
  which fails on it (section 7.2, K96).
- The flip-path admission still rejects one record of the flip unit's
  4x100G program load that would have landed in time (K15).
- With corrections crowded into one toggle bank, three flagged blocks and
  the decode counts differ from the model: the run abandons programs and
  rejects records late, which the Specification exempts from matching the
  model, and the test still asks for the model's figures
  (`fault_tests:crowded_bank`, K94).
- The 300-block runs of `make test-long` were not repeated after the
  repairs of the emitter, the egress and the flip-path admission (K20).
- The joined netlist is not simulated, because it would need about 75 GB
  (K42). Several units ran subsets of their tests at gate level (section
  7.4).
- The inner-decoder target is met only with the scale set from the noise
  (K07).
- `make test-long` has not been run whole on this design (K20), and the
  aim of running it in about three hours is missed (K72).
- The top-level runs of the four-channel builds have no line or branch
  coverage, because the simulator's compiler gives every bank and lane
  instance code of its own (3.4 to 4.15 million lines of C++) (K29). Their
  cover points are counted by `make test`.
- Three formal proofs are bounded at depth 48, and that bound stands for
  this release (K47).

## 9 Documents

The documents of the block are listed below.

| Document                          | File                    | Content                                          |
|-----------------------------------|-------------------------|--------------------------------------------------|
| Assabet-FEC Specification         | `doc/specification.rst` | line format, codes, decoding rules, latency      |
| Assabet-FEC Interface             | `doc/interface.rst`     | ports, registers and ordering rules              |
| Unit descriptions                 | `doc/units/`            | one description per unit                         |
| Design Review Record              | `doc/design_review.rst` | review findings and their coverage               |
| Assabet-FEC Test Plan             | `doc/testplan.rst`      | test plan, cover points and model figures        |
| Known Issues                      | `doc/known_issues.rst`  | open issues, missed targets and checks not run   |
| Register header                   | `sw/asb_regs.h`         | register map for software                        |
| Assabet-PAS Specification         | `doc/pas/specification.rst` | shaping code, bit order, frames, latency     |
| Assabet-PAS Interface             | `doc/pas/interface.rst` | ports, registers, resets and ordering rules      |
| Assabet-PAS register header       | `sw/asb_pas_regs.h`     | register map of Assabet-PAS for software         |
| Tools of the Flow                 | `tools/README.rst`      | the tool of each step and its version            |

## 10 Assabet-PAS

### 10.1 Design

Assabet-PAS is the probabilistic amplitude shaping companion of
Assabet-FEC, with its own top level (`asb_pas_top`), file list
(`rtl/pas/asb_pas.f`), registers (`sw/asb_pas_regs.h`), documents and
tests. It shares only the library modules of `rtl/lib` with Assabet-FEC:
the RAM wrapper, the synchronizer and the register crossing. Its transmit
path is a constant-composition distribution matcher of block length
N = 128, which turns `5 k` client bits per cycle into five blocks of 128
amplitude bits, each with exactly `w` ones. Its receive path is the
dematcher, which checks the weight and range of every block and turns the
blocks back into client bits. Both paths carry 640 amplitude bits per
cycle of the 400 MHz core clock, for every `w` from 1 to 64 and in bypass.

```
 client bits                                                        640 amplitude bits
 i_tx_client_*  +---------------+  L x k  +---------------+  L x N  +----------------+  o_tx_line_*
 -------------->| asb_pas_tx_in |-------->| asb_pas_match |-------->| asb_pas_tx_out |------------->
 TKEEP, TLAST   | frame check,  |         | 2 N stages    |         | group FIFO on  |  TLAST, TUSER
                | gearbox,      |<--------+---------------+---------| macros,        |
                | credits       |   credits                         | stream master  |
                +---------------+                                   +----------------+

 640 amplitude bits                                                 client bits
 i_rx_line_*    +---------------+  L x N  +-----------------+ L x k +----------------+  o_rx_client_*
 -------------->| asb_pas_rx_in |-------->| asb_pas_dematch |------>| asb_pas_rx_out |------------->
 TUSER, TLAST   | frame check,  |         | 2 N + 1 stages, |       | group FIFO,    |  TKEEP, TUSER,
                | credits       |<--------| weight, range   |-------| gearbox        |  TLAST
                +---------------+  credits+-----------------+       +----------------+

 APB4 <--> asb_pas_csr: configuration per path, counters, interrupts (register crossing of rtl/lib)
```

### 10.2 Features

- Constant-composition distribution matcher and dematcher of block length
  128, five blocks a cycle, weight `w` from 1 to 64 set per path, and a
  bypass mode that passes 128 bits per block through the same stages.
- Frames of 1 to 4,095 groups per path, with the mode, `w` and frame length
  taken at the first beat of each frame, so a frame never mixes settings.
- Length checks on both client and line inputs (short packets zero-filled
  or ended, long packets cut and drained), weight and range checks of every
  received block, and a TUSER flag from the FEC decoder carried to the
  client beats.
- Output FIFOs of 320 groups on SRAM macros behind credits, so backpressure
  stops intake and never the pipelines.
- A soft reset per path that completes the frame in progress and keeps the
  output streams legal.
- APB4 registers with checked configuration writes, shadowed counters and
  interrupts.

The shaping code, bit order, frames and latencies are given in the
Assabet-PAS Specification (`doc/pas/specification.rst`), and the ports,
registers and resets in the Assabet-PAS Interface (`doc/pas/interface.rst`).

### 10.3 Building and testing

`rtl/pas/asb_pas.f` lists the sources of `asb_pas_top`, with the simulation
models of `rtl/asb_sim_models.f`. The layout list `syn/pnr/asb_pas_top.f`
names the same sources from the repository root with the layout size, and
synthesis and layout read it. The joined top is timed under
`syn/asb_pas_top.sdc`, and the units and the layout under the unit
constraints `syn/asb_unit.sdc`. `scripts/pas_tables.py` generates the
binomial table `rtl/pas/asb_pas_binom_pkg.sv` and the table of `k` in the
Specification, and `make lint` checks that both are current. The block's
checks run within the targets of section 5:

| Target        | Assabet-PAS part                                                       |
|---------------|------------------------------------------------------------------------|
| `lint`        | Verilator `-Wall` and slang at the default size (N = 128) and the      |
|               | layout size (N = 16, GROUP_BITS = 80), and the generated tables        |
| `elab`        | elaboration checks of `asb_pas_top`                                    |
| `test`        | the reference model's own tests (`dv/pas/model`), the matcher and      |
|               | dematcher unit tests (exhaustive at N = 16, random at N = 128 for      |
|               | every `w` and bypass) and 16 top-level tests (`dv/pas/top`)            |
| `test-long`   | the throughput and latency run over 195 frames and a long round trip   |
| `mutants`     | the block's 30 rows of the fault-injection table                      |
| `formal`      | the round trip of a matcher and dematcher pair at N = 8, the credit    |
|               | counts of both paths and the transmit frame order, at small sizes      |
| `synth`       | every unit at full size (N = 128), the top's own logic with the units  |
|               | as black boxes, and the netlists joined after a port check and timed   |
|               | as a whole (`synth-pas` alone)                                         |
| `pnr`         | layout and sign-off of the whole `asb_pas_top` at the layout size      |
|               | (`pnr-asb_pas_top` alone)                                              |
| `equiv`       | equivalence of the routed netlist with the RTL                         |

### 10.4 Measured results

Each figure below was measured by the make target named with it, on seed 1.

| Target                                   | Result                                                        | Make target   |
|------------------------------------------|---------------------------------------------------------------|---------------|
| 640 amplitude bits per cycle, no bubble  | 8,225 groups in 8,225 cycles over 65 back-to-back frames at   | `make test`   |
|                                          | every `w` and in bypass, input keeping up and TREADY held     |               |
|                                          | 24,675 groups in 24,675 cycles over 195 frames, before the    | `make test-long` list, run alone |
|                                          | last changes of the intake and output registers               |               |
| Matcher and dematcher exact inverses,    | every index at every `w` at N = 16 (91,728 groups), every     | `make test`   |
| every block of weight `w`                | 16-bit block at every `w` through the dematcher (589,824      |               |
|                                          | groups), 13,000 random groups each at N = 128; round trip     |               |
|                                          | through both paths at every `w` and in bypass, bit-exact      |               |
| Constant latency, the same in bypass     | transmit 263 cycles (2 N + 7), receive 264 cycles (2 N + 8)   | `make test`   |
|                                          | at every `w` and in bypass, with the receive rule of K90      |               |
| Fault injection, 30 rows                 | 30 killed by their tests                                      | `make mutants`|
| Formal proofs                            | round trip at N = 8 over every `w` and index and both credit  | `make formal` |
|                                          | counts proved by induction, transmit frame order bounded at   |               |
|                                          | depth 22 (K93)                                                |               |

The top-level tests also cover backpressure held past the FIFO depth at
w = 1, w = 64 and bypass with m = 1, 2 and a large m, mid-frame
configuration changes, length, weight, range and flag errors on each input,
a soft reset of each path on a stalled beat, a core reset and an APB reset
alone in mid-traffic with an access on every port in the first cycle after
each, and the registers.

Synthesis at the slow corner gave the figures below for each unit at full
size (N = 128), from one run of `make synth`, under the unit constraints and
the fanout limit of section 7.2. The slack is that of the netlist read back
with the gate sizes of synthesis, and the estimate is the synthesis tool's
own, which allows for layout.

| Unit            | Cells     | Area, um2 | Flops   | Macros                           | Slack, ps | Estimate, ps |
|-----------------|-----------|-----------|---------|----------------------------------|-----------|--------------|
| asb_pas_match   | 879,308   | 123,383   | 216,613 |                                  | +11.2     | +288         |
| asb_pas_dematch | 778,578   | 114,420   | 222,130 |                                  | +100.1    | +214         |
| asb_pas_tx_in   | 40,706    | 5,091     | 4,225   |                                  | +62.7     | +13          |
| asb_pas_tx_out  | 5,601     | 13,455    | 1,318   | 55 fakeregfile_64x64, 12,613 um2 | +16.4     | +349         |
| asb_pas_rx_in   | 2,465     | 372       | 718     |                                  | -89.9     | +4           |
| asb_pas_rx_out  | 30,163    | 16,554    | 4,164   | 55 fakeregfile_64x64, 12,613 um2 | +144.4    | +46          |
| asb_pas_csr     | 3,654     | 478       | 828     |                                  | +288.3    | +266         |
| asb_pas_top     | 1,740,475 | 273,753   | 449,996 | 110 macros, 25,226 um2           | -460.6    |              |

The estimates meet 2.5 ns in every unit. The matcher and the dematcher
split their index compare and rank sum into parts across their existing
stages, so that no carry runs the whole word in one cycle. The top has no
logic of its own, and its joined netlist is timed as a whole under its own
constraints. Its worst paths start at the reset input, whose tree layout
builds, and, from registers, run within asb_pas_tx_in (-251.3 ps), through
gates of the smallest size that drive many loads (K92). The worst path from
one unit into another has +146.9 ps, into the ready register of
asb_pas_rx_in.

The whole top was laid out at N = 16 (`make pnr-asb_pas_top`) and its
routed netlist checked against the RTL (`make equiv-asb_pas_top`), which
gave the figures below. Every net is routed, the router left no DRC
violation, and every port read by a cell has a minimum and a maximum delay
path. The 14 input bits that no cell reads are PPROT and the write data
bits that no register field holds.

| Layout              | Cells  | Macros              | WC setup / hold | BC setup / hold | Hold buffers | Equivalence |
|---------------------|--------|---------------------|-----------------|-----------------|--------------|-------------|
| asb_pas_top, N = 16 | 38,164 | 8 fakeregfile_64x64 | +425.7 / +43.6  | +462.2 / +13.6  | 295          | equivalent  |

The equivalence takes the one x of the RTL as don't care (K45). The layout
took 106 s on four threads, after the last changes of the matcher and the
dematcher.

### 10.5 Misses

The open items of the block are listed in the Known Issues document, K90
to K93. The block has no gate-level target yet, its proofs are not yet
restated as assertions in simulation, and its coverage is not measured. The long runs of `make test-long` passed on
the design before its last register changes and have not been run since.
