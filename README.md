# Pericona-JTP

This repository holds three blocks of the level-1 calorimeter trigger, each
usable alone: the jet processor (`pjt_top`), which is described first, the
trigger classifier (`pjt_bdt_top`), which scores the jet lists of several
jet processors with boosted decision trees, and the particle-flow and
pile-up correlator (`pjt_pf_top`), which joins track-trigger tracks to the
jet processors' clusters. The two companion blocks are described in their
own sections below. All three share the build, the test command and the
tool setup.

## Repository layout

| Folder | Content |
|---|---|
| `rtl/` | RTL of the three blocks (`pjt_bdt_*` is the classifier, `pjt_pf_*` the correlator, `pjt_apb_port`, `pjt_counter`, `pjt_error_log` and `pjt_input_timer` are the APB port, counter, error log and input timer modules that the blocks share), file lists `build_cluster.f`, `build_tag.f`, `build_bdt.f` and `build_pf.f`, bound checkers in `rtl/checkers/` with `checkers.f`, `checkers_tag.f`, `checkers_bdt.f` and `checkers_pf.f`, lint waivers |
| `dv/model/` | NumPy reference models of the jet processor (`pjt_model`), the classifier (`pjt_bdt_model`) and the correlator (`pjt_pf_model`) |
| `dv/tb/` | cocotb and pyuvm testbenches of the three tops (`pjt_tb`, `pjt_bdt_tb`, `pjt_pf_tb`) |
| `dv/tests/` | model, unit, top-level, system and gate-level tests, and the trained test ensemble in `dv/tests/cases/bdt_ensemble/` |
| `dv/mutants/` | mutant table, draw and runner |
| `formal/` | SymbiYosys proofs and their simulation harnesses (see `formal/README.rst`) |
| `doc/` | interface specification, test plan and design review record |
| `syn/` | timing constraints, layout settings and the layout report check |
| `include/` | C register headers (`pjt_regs.h`, `pjt_bdt_regs.h`, `pjt_pf_regs.h`) |
| `tools/` | make includes, scripts and versions of the tools behind each step (see `tools/README.rst`) |

## Build and test

The test command is:

```
make lint test elab coverage formal mutants
```

`.ci/run` calls it as one parallel make over every core and prints the wall
and CPU time of each target. The last full run of `.ci/run`, in a clean
clone with an empty HOME, took 1,182 s (20 minutes) for the test command on
8 cores, against an aim of half an hour, while the equivalence and
gate-level steps of a `make pnr` run shared the machine. Its targets used
2,532 s (test), 1,076 s (coverage), 2,577 s (formal) and 1,940 s (mutants)
of user and system CPU time. The test command closed with 892 tests passed
and the one known failure.

`make venv` installs the pinned Python packages of `dv/requirements.txt`
into `build/venv`, and every target that needs them calls it. The targets
are listed in the following table. The tools behind each step and their
versions are listed in `tools/README.rst`.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each build of the jet processor, on the classifier at (P, E) = (4, 4), (2, 1) and (8, 8) and on the correlator at (P, T) = (2, 2), (1, 1) and (4, 4), waivers in `rtl/lint_waivers.vlt` |
| `test` | model tests, unit testbenches of the link, sort, tagger and tree engine units and of the correlator's link unit, top-level tests of both jet processor builds and of the classifier and the correlator at three sizes on the simulator, some from a random start state, the system tests of two jet processors feeding a classifier and of a jet processor and two track links feeding a correlator, and the formal properties in simulation |
| `elab` | synthesis elaboration of each build and of each classifier and correlator size, refusing latches, combinational loops, undriven or multiply driven nets and reads past the end of an array |
| `coverage` | the same cocotb tests on Verilator, line, branch and cover point counts of each block in `build/coverage/summary.md`, failing below 90 % or on an unhit cover point |
| `formal` | SymbiYosys proofs of the jet processor at 4 rings by 6 sectors, of the classifier at two inputs and one engine and of the correlator at one input and one link, and of the shared counter and error log at the widths the blocks use (`formal/README.rst`) |
| `mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL, beside the equivalence proofs of the survivors |
| `synth` | `synth-jet`, `synth-bdt` and `synth-pf`, so every block at full size |
| `synth-jet` | both jet processor builds at the ASAP7 slow corner, area per unit and worst slack in `build/synth/summary.md` |
| `synth-bdt` | the classifier at (4, 4) and (8, 8), area per unit, worst slack and the latest paths in `build/synth/bdt_summary.md` |
| `synth-pf` | the correlator at (2, 2) and (4, 4), area per unit, worst slack and the latest paths in `build/synth/pf_summary.md` |
| `pnr` | `synth`, every layout of the three blocks at both corners, equivalence of each routed netlist, a traffic test and a reset check on each block's synthesized netlist, and the classifier's tree table reset test on its routed register file (outside the test command); `pnr-bdt` and `pnr-pf` run the classifier's and the correlator's steps alone |

In a clean clone on 8 cores, `make synth` took 2 minutes and `make pnr`
then took 62 minutes, most of it in the equivalence and gate-level steps.

Test inputs written by the project go in `dv/tests/cases/` and files taken
from elsewhere in `dv/tests/fixtures/`. Test cases that fail on the design
as it stands are listed in `dv/tests/known_failures.txt` and reported
without failing the run. That list works by test name, and it cannot hold a
failed bound checker assertion. Such an assertion fails its whole target,
because the simulator exits with an error while the cocotb results file
still reports every test as passed and names none of them.

The register tests that read with a new PWDATA in every cycle of the
transfer run without traffic, so the counters and sticky registers that
they read hold zero. A read that wrongly cleared one of them would not be
seen by these tests.

## Jet processor

Pericona-JTP is a level-1 calorimeter jet trigger processor written in
SystemVerilog. Every bunch crossing it takes a 14 by 18 region map from 18
sector links, subtracts a per-ring pileup estimate, forms 3x3 window sums
with phi wrap, finds local-maximum seeds with an activity veto, and reports
the six leading jets at a fixed latency. The tag build also scores the four
leading jets with an integer network on 256 MACs. The block runs on one
560 MHz clock, 14 clocks per 25 ns crossing, and is configured over APB4.

This is release 1.1 (VERSION register 0x00010001). Every feature of the
specification is built and tested at the top level in both builds. The
checks that did not pass, and the limits of the proofs, are listed under
known issues below.

Release 1.1 changes nothing at the ports. The register file takes its APB
access control, byte lanes and read data from the shared `pjt_apb_port`,
with the weight hold window as the port's hold and the apply cut as its
cancel, and its sticky flags and counters from the shared `pjt_error_log`
and `pjt_counter`. Its own copies of that logic are removed.

```
 18 links ──► pjt_link ──► pjt_pileup ──► pjt_window ──► pjt_seed ──► pjt_sort ──┐
 marker  ──►  (CRC, framing,   (ring mean,     (3x3 and 5x5     (tie rule,    (bitonic ring  │
              elastic buffers,  subtraction)    sums, phi wrap)  veto map)     sort, top six) │
              timer, verdict)        │                                 │                      ▼
                   │                 └──► pjt_map ──► pjt_tag ─────────┼──────────────► pjt_out ──► out_valid
                   │                      (tag build: patch store,     │  veto flags         (frame     out_data
                   │                       256-MAC network)            └────────────────►   assembly)
                   └─────────────────────── verdict ─────────────────────────────────────────►
 APB4 ◄──► pjt_regs (shadows, epoch banks, weight hold, status, counters)
```

### Features

* 18 link receivers with CRC-16 framing, hunting with one-word slip, and
  four-crossing elastic buffers that accept a 42-cycle link skew.
* Crossing timer locked to the orbit marker, with a programmable alignment
  delay, orbit checks and resync.
* Per-ring pileup subtraction through a reciprocal table, separable 3x3 and
  5x5 window sums, local maximum with an asymmetric tie rule, a 5x5 border
  activity veto, and a streaming top-six sort.
* Tag build: a 3x3 convolution, dense and output layer per jet on 256 8x8
  MACs with 24-bit accumulators, with per-layer weight loading.
* Shadowed configuration that takes effect at an accepted orbit marker,
  through a configuration epoch carried by every crossing.
* Two builds with identical ports and frames, selected by `TAG_BUILD`.

The interface (ports, frames, registers, timing and error handling) is
specified in `doc/interface.rst`. The test plan with its cover points is
`doc/test_plan.rst`, and the review record is `doc/design_review.rst`. The
software register header is `include/pjt_regs.h`.

### Measured results

The results below were measured on the current RTL. Each figure names the
make target that measured it.

| Figure | Cluster build | Tag build | Limit | Target that measured it |
|---|---|---|---|---|
| Jet processor tests | 249 passed, 1 known failure (below) | | | `make test` |
| Latency, last input word to last output beat | 23 clocks, constant | 47 clocks, constant | 24 and 49 | `make test` (`test_top_random`) |
| Crossings in, frames out, 2,000-crossing runs | 2,000 and 2,000 | 2,000 and 2,000 | no drop | `make test` (`test_top_random`) |
| MAC array busy while crossings stream | | 88.8 % (3,184 multiply-accumulates per crossing) | at least 85 % | `make test` (`test_top_random`, tag build probe) |
| Cell area | 17,075 um2 | 40,189 um2 | tag at most 2.5 x cluster | `make synth` |
| Tag to cluster area ratio | | 2.35 | 2.50 | `make synth` |
| Worst setup slack at 1,785.714 ps, slow corner, before placement | +26 ps | +32 ps | 0 | `make synth` |
| Routed layouts with every net routed, no DRC violation and no negative slack at either corner | 18 of 18 | | all | `make pnr` (`pnr-layout`) |
| Routed netlists proved equal to their RTL, control rule on | 18 of 18 | | all | `make pnr` (`pnr-equiv`) |
| Synthesized netlist, four orbits of traffic against the model | 44 of 44 frames, latency 23 | 44 of 44 frames, latency 47 | all | `make gate-sim` |
| Synthesized netlist from unknown state, control outputs known after reset | yes | yes | yes | `make gate-reset-x` |
| Line, branch and cover point coverage, over both builds and the unit testbenches, with the shared modules | 319 of 319 lines, 402 of 402 branches, 70 of 70 cover points | | 90 %, every point | `make coverage` |
| Mutants (m01 to m30 and m92 to m95, with m13, m16, m18 and m19 removed because their lines are gone) | 25 killed, 4 proved equivalent (m01, m20, m24, m26), 1 waived (m15) | | at most two waived | `make mutants` |
| Shared counters saturate at all ones, hold there and lose a step to a clear, at 16 and 32 bits and the steps the blocks use | proved by k-induction, depth 5, with the error log's sticky flags at two sources | | | `make formal` (`counter`, `error_log`) |
| Streaming merge equals a full sort, 4 rings by 3 candidates, full 13-bit ET | proved by k-induction, five proofs of depth 1 to 7 (`formal/README.rst`) | | | `make formal` |
| Frames neither lost nor duplicated, one tracked crossing | bounded check, depth 96 | bounded check, depth 64 | | `make formal` |

The cell area per unit from `make synth` is listed in the following table.

| Unit | Cluster build (um2) | Tag build (um2) |
|---|---|---|
| pjt_link | 10,601 | 10,625 |
| pjt_regs | 907 | 2,474 |
| pjt_pileup | 850 | 1,091 |
| pjt_window | 1,768 | 1,800 |
| pjt_seed | 1,545 | 1,649 |
| pjt_sort | 932 | 930 |
| pjt_out | 471 | 558 |
| pjt_map | | 5,952 |
| pjt_tag | | 15,102 |
| Total | 17,075 | 40,189 |

#### Layouts

The full builds have about 116,000 cells (cluster) and 280,000 cells (tag),
so the block is laid out unit by unit from one set of settings
(`syn/config.mk`) and one constraint file (`syn/pjt_top.sdc`), on ASAP7 at
1,785.714 ps (25 ns over 14 clocks) with the slow corner (WC) and the fast
corner (BC). pjt_link and pjt_map are laid out at 14 rings by 9 sectors, and
the whole cluster build at 4 rings by 6 sectors. pjt_tag has no size
parameter, because the schedule fixes 256 MACs, so it is laid out whole and
also by its submodules. The MAC array is laid out alone at 64 MACs, and it
and pjt_tag_combine alone take their default partial sum width of 18 bits,
against 24 and 25 bits inside pjt_tag. Units that take `TAG_BUILD`
(pjt_regs, pjt_out) are laid out in each build. In the tag build the top
adds only the instances of pjt_map and pjt_tag and their wiring, so that
build is laid out by its units alone. Every RTL module of both builds is in
at least one routed layout.

Before the floorplan, `syn/reset_sync_polarity.tcl` rebuilds the two flops
of the reset synchronizer in the whole-block layouts so that each holds its
RTL value. The library's only flop with a clear holds the complement of its
data, and the equivalence checker pairs a register that drives clears only
with an RTL register of the same held value. Each flop gets an inverter at
its data pin and one at its output, and its set and clear nets are swapped.
That keeps its function, because one of the two pins is tied high, and the
hook stops the layout otherwise. The routed netlist is then proved equal to
the RTL with the checker's control rule on (`tools/README.rst`).

The results of `make pnr` are listed in the following table (slack in ps,
area of standard cells in um2, cells after routing with taps and buffers).

| Layout | Unit | Build | Size | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| pjt_link_r14s9 | pjt_link | both | 14 x 9 (rings x sectors) | 53,016 | 6,699 | +603 | +821 | +64 | +8 | 0 | yes | pass |
| pjt_top_cluster_r4s6 | pjt_top | cluster | 4 x 6 (rings x sectors) | 36,987 | 4,718 | +130 | +963 | +57 | +8 | 0 | yes | pass |
| pjt_map_r14s9 | pjt_map | tag | 14 x 9 (rings x sectors) | 32,831 | 3,994 | +790 | +1100 | +36 | +8 | 0 | yes | pass |
| pjt_tag_mac_array_m64 | pjt_tag_mac_array | tag | 64 MACs, 18-bit partial sums | 21,352 | 2,348 | +184 | +820 | +33 | +10 | 0 | yes | pass |
| pjt_regs_tag | pjt_regs | tag | full size | 23,486 | 2,959 | +247 | +936 | +20 | +8 | 0 | yes | pass |
| pjt_window | pjt_window | both | full size | 18,733 | 2,241 | +117 | +785 | +33 | +8 | 0 | yes | pass |
| pjt_seed | pjt_seed | both | full size | 13,973 | 1,617 | +40 | +742 | +25 | +9 | 0 | yes | pass |
| pjt_tag_operands | pjt_tag_operands | tag | full size | 21,202 | 2,390 | +953 | +1188 | +31 | +10 | 0 | yes | pass |
| pjt_regs_cluster | pjt_regs | cluster | full size | 9,909 | 1,111 | +632 | +1049 | +19 | +9 | 0 | yes | pass |
| pjt_pileup | pjt_pileup | both | full size | 10,710 | 1,280 | +52 | +756 | +19 | +10 | 0 | yes | pass |
| pjt_sort | pjt_sort | both | full size | 9,941 | 1,196 | +157 | +798 | +22 | +9 | 0 | yes | pass |
| pjt_tag_weights | pjt_tag_weights | tag | full size | 13,377 | 1,471 | +1037 | +1219 | +32 | +13 | 0 | yes | pass |
| pjt_out_cluster | pjt_out | cluster | full size | 5,322 | 634 | +897 | +1159 | +18 | +9 | 0 | yes | pass |
| pjt_out_tag | pjt_out | tag | full size | 6,065 | 736 | +791 | +1100 | +20 | +9 | 0 | yes | pass |
| pjt_tag_schedule | pjt_tag_schedule | tag | full size | 454 | 47 | +686 | +899 | +35 | +10 | 0 | yes | pass |
| pjt_tag_combine | pjt_tag_combine | tag | 18-bit partial sums | 657 | 68 | +70 | +751 | +68 | +9 | 0 | yes | pass |
| pjt_tag_requant | pjt_tag_requant | tag | full size | 202 | 18 | +889 | +1144 | +65 | +10 | 0 | yes | pass |
| pjt_tag | pjt_tag | tag | full size | 154,590 | 18,551 | +26 | +678 | +68 | +8 | 0 | yes | pass |

#### Port timing

Every unit layout and the block take the same port constraints, listed in
the following table (T is the 1,785.714 ps period, with 50 ps of clock
uncertainty at both corners).

| Ports | Maximum delay | Minimum delay | Reason |
|---|---|---|---|
| Every input except `clk`, `rst_n` included | 357 ps (0.2 T) | 100 ps | The driving register and wiring take a fifth of the period. An output holds 50 ps past the edge, 100 ps with the uncertainty. |
| Every output | 357 ps (0.2 T) | -50 ps | The receiving logic and its setup take a fifth of the period. |

Reset pins are left untimed until clock tree synthesis, because the reset
tree is unbuffered before it. From then on recovery and removal are timed
in every layout, at the reset synchronizer of a block and at every flop of
a unit, where `rst_n` stands for the synchronized reset. `make pnr` fails a
layout in which a port other than `clk` lacks a minimum or a maximum delay.

### Known issues

The open test failures, missed targets, unmet checks and limits of the
jet processor's verification are listed below.

| Item | Reason |
|---|---|
| `test_onnx.test_direct_u8s8_bit_exact` fails | The runtime's uint8 by int8 MatMulInteger saturates pair sums at 16 bits on hosts without VNNI. The cross-check feeds activations as two nibble planes, which is exact. |
| The tag build is laid out only by its units | Its top adds only the wiring to pjt_map and pjt_tag, and pjt_tag alone has about 155,000 cells after routing, so no reduced size of the tag build stays small. The wiring between the tag units is therefore not in any layout. |
| Mutant m15 (tag bank reset value) | Waived as equivalent by argument. A formal proof would span the register file, the timer and two taggers and was not run. |
| Mutant m25 is killed through the tagger's score output | The kill rests on the score output holding its value between valid pulses, a rule of the unit's interface that the block's ports do not show. |
| The frame proof is bounded, not a full proof | Depth 96 in the cluster build and 64 in the tag build. Reset is applied only in the first cycle. |
| The merge proof reaches the ring network by instance name | The harness takes the network's output through `u_sort.u_network` with its delay of 5 clocks, so a retimed network needs the harness changed with it. |
| Jet 4's score reaches the output unit in the last allowed cycle | The tag schedule has no spare cycle, so any added pipeline stage in the tagger moves the tag latency. |
| Thin setup margin in four layouts | At the slow corner after routing, pjt_tag has +26 ps (MAC partial sum to the output combine sum), pjt_seed +40 ps, pjt_pileup +52 ps (port to the carry-save sum) and pjt_tag_combine +70 ps. The cluster build laid out whole at 4 x 6 has +130 ps. |
| Hold buffers in the unit layouts | Unit inputs feed many registers directly, so hold repair against the 100 ps input minimum adds many buffers (pjt_tag_weights grows from 5,300 to 13,400 cells). A layout of the whole block would not need most of them. |
| Layout DRC is the router's own check | No separate DRC deck was run on the GDS. |
| Gate-level checks run without timing | The synthesized netlists run with the typical-corner cell models and no delays. They are the netlists of `make synth`, so the rebuilt synchronizer flops of the whole-block layouts are covered by the equivalence check alone. |

## Trigger classifier

The trigger classifier (`pjt_bdt_top`) is the first companion block of the
jet processor, and it is usable alone. Every crossing it takes the output
frames of several jet processors, aligns them by bunch counter in
four-crossing buffers, merges their jets into one list in global eta,
computes 32 event features, evaluates an ensemble of depth-4 boosted
decision trees on them, and emits one 64-bit decision beat with the score
and four threshold bits at a fixed latency. It runs on the same 560 MHz
clock, 14 clocks per crossing, with its own APB4 port and orbit marker
input. The number of inputs (`NUM_INPUTS`, 2 to 8, default 4) and of tree
engines (`NUM_ENGINES`, 1 to 8, default 4) are parameters, and the ensemble
holds up to 14 trees per engine.

This is release 1.2 of the classifier (VERSION register 0x00010002). Every
feature of its specification is built and tested at its top level, and no
data corruption or hang is known. The checks that did not pass and the
limits of the proofs are listed under its known issues below.

The register file takes its APB access control from the shared
`pjt_apb_port`, with a tree table read as a late read of two more cycles,
its sticky flags and counters from the shared `pjt_error_log` and
`pjt_counter`, and the input unit's crossing timer and drain flush from the
shared `pjt_input_timer`. A tree table write updates its word at the end of
its completion cycle. Release 1.2 keeps the table write's address and data
out of the reset, so a reset in that cycle can only drop the write and
never moves it to another word (specification 8.4). Nothing else changes
at the ports.

```
 in_valid/in_data ──► pjt_bdt_input ──► pjt_bdt_merge ──► pjt_bdt_feature ──► pjt_bdt_engine x E ──► pjt_bdt_score ──► pjt_bdt_out ──► out_valid
 (P frames)           (framing, four-   (global eta,       (32 features,       (one tree a clock,    (leaf sums,      (decision    out_data
 orbit_marker ──►      slot buffers,     sort network,      mass table,         level-pipelined       bias, four       beat)
                       timer, verdict)   top four, HT/MHT)  level copies)       walk, tables)         thresholds)        ▲
                           │                                                                                              │
                           └──────────────────────────────────── verdict ─────────────────────────────────────────────────┘
 APB4 ◄──► pjt_bdt_regs (shadows, epoch banks, tree table port, status, counters)
```

### Features

* P frame receivers with a framing check (runs of exactly seven beats,
  VALID prefix and JET_COUNT), four-slot buffers by bunch counter whose
  flags are cleared on read, and an arrival window of 48 cycles of skew.
* The jet processor's crossing timer with an 8-bit alignment delay, orbit
  checks, resync and drain.
* A global top four by ET, eta, phi and input, merged beat by beat through
  a pipelined sort network, and HT, jet counts and MHT through a COS and SIN
  table on 2P multipliers.
* 32 features with pair distances, a mass feature through a generated 32 by
  10 table (`rtl/pjt_bdt_mass_table.py`), MHT magnitude and saturation.
* E tree engines of 14 trees each, one tree a clock through a
  level-pipelined walk, with a feature copy per level and the tables as
  flop arrays behind the RAM wrapper.
* Shadowed configuration in two epoch banks, and a tree table that can be
  written only while the ensemble is disabled in the shadow and both banks.

The interface is specified in `doc/bdt_interface.rst`, the software
register header is `include/pjt_bdt_regs.h`, and the test plan and review
record have classifier sections in `doc/test_plan.rst` and
`doc/design_review.rst`. The file list is `rtl/build_bdt.f` with the bound
checkers in `rtl/checkers_bdt.f`, and the make targets are in `bdt.mk`.

### Measured results

The results below were measured on the current RTL. Each figure names the
make target that measured it. P is the number of inputs and E the number of
engines.

| Figure | Result | Limit | Target that measured it |
|---|---|---|---|
| Classifier tests | 240 passed, 0 failed | | `make test` (targets `bdt-*` and `formal-sim-bdt-*`) |
| Latency, last jet beat of the latest input to the decision beat | 41 clocks at (4, 4), 39 at (2, 1), 44 at (8, 8), constant | 49 | `make test` (`test_bdt_random`, `test_bdt_throughput`, `test_bdt_timer`) |
| Crossings in, decision beats out, 2,000-crossing runs with 56 and 112 trees | 2,000 and 2,000 at (4, 4) and at (8, 8), one beat every 14 clocks | no drop | `make test` (`test_bdt_throughput`, `test_bdt_timer.test_long_random_run`) |
| Trained ensemble of 56 trees on 420 held-apart events | 420 of 420 beats equal to the offline quantized ensemble, at (4, 4) and (8, 8) | all | `make test` (`test_bdt_ensemble`) |
| Tree ensemble against the ONNX runtime's tree ensemble operator | score equal bit for bit on about 8,000 feature vectors | all | `make test` (`bdt-model`) |
| Two jet processors (cluster and tag builds) feeding a two-input classifier | every decision beat equal to the two models chained, two runs of three orbits | all | `make test` (`bdt-system`) |
| Cell area, slow corner | 23,894 um2 at (4, 4), 45,920 um2 at (8, 8) | | `make synth-bdt` |
| Worst setup slack at 1,785.714 ps before placement, by the synthesis estimate of the routed layout, 100 ps kept free for routing | +100 ps at (4, 4), +94 ps at (8, 8) | 0 | `make synth-bdt` |
| Routed layouts with every net routed, no DRC violation and no negative slack at either corner | 8 of 8 | all | `make pnr` (`pnr-layout`) |
| Routed netlists proved equal to their RTL, control rule on | 8 of 8 | all | `make pnr` (`pnr-equiv`) |
| Synthesized netlist at (4, 4), `test_bdt_jets` against the model | 2 of 2 tests passed, 51 and 55 decision beats equal to the model, latency 41 | all | `make gate-sim-bdt` |
| Synthesized netlist from unknown state, control outputs known after reset | yes | yes | `make gate-reset-x-bdt` |
| Routed register file at (8, 8) with its layout delays and the RTL engines behind it, reset at 152 instants in the completion cycle of a tree table write, the whole table read back after each | no other word changed and the written word old or new, at the slow and the fast corner | all | `make gate-reset-table-bdt` (`BDT_TABLE_CORNER=fast` for the fast corner) |
| Line, branch and cover point coverage of the classifier RTL at (4, 4) and of the engine testbench | 478 of 478 lines, 255 of 255 branches, 79 of 79 cover points | 90 %, every point | `make coverage` |
| Mutants of the classifier (m31 to m61 and m96 to m101, m59 taken out because it does not build, m47, m48 and m53 to m56 because their lines are gone) | 25 killed, 5 proved equivalent (m33, m37, m42, m44, m60), none waived | at most two waived | `make mutants` |
| Decision beats neither lost nor duplicated, at their latency, P = 2, E = 1 | bounded check, depth 150 | | `make formal` (`bdt_beats`) |
| Streaming merge equals a full sort of the twelve jets, full width, P = 2 | proved by k-induction, five proofs of depth 1 to 8 | | `make formal` (`bdt_merge*`) |
| Engine sum equals a reference walk, E = 1 | proved by k-induction, three proofs of depth 2 | | `make formal` (`bdt_engine`) |

The cell area per unit from `make synth-bdt` is listed in the following
table. The tree tables are flop arrays and make up most of the engines.

| Unit | (4, 4) (um2) | (8, 8) (um2) |
|---|---|---|
| pjt_bdt_input | 2,066 | 4,062 |
| pjt_bdt_merge | 1,270 | 2,629 |
| pjt_bdt_feature | 1,289 | 1,285 |
| pjt_bdt_engine, all engines | 18,332 | 36,666 |
| pjt_bdt_score | 182 | 270 |
| pjt_bdt_out | 48 | 69 |
| pjt_bdt_regs | 705 | 935 |
| Total | 23,894 | 45,920 |

#### Layouts

The classifier has about 164,000 cells at (4, 4) and 315,000 at (8, 8), so
it is laid out unit by unit, each unit at its largest size, and as a whole
block at two inputs and one engine, from the jet processor's settings
(`syn/config.mk`) and constraint file (`syn/pjt_top.sdc`), with the same
port timing and the same rebuilt synchronizer flops. The engines differ
only in the index of their first tree, so engine 0 stands for all of them.
Every RTL file of the classifier is in at least one routed layout. The
results of `make pnr` are listed in the following table (slack in ps, area
of standard cells in um2, cells after routing with taps and buffers).

| Layout | Unit | Size | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| pjt_bdt_engine | pjt_bdt_engine | engine 0 | 48,288 | 5,958 | +436 | +984 | +62 | +9 | 0 | yes | pass |
| pjt_bdt_input_p8 | pjt_bdt_input | P = 8 | 40,409 | 5,142 | +491 | +771 | +60 | +6 | 0 | yes | pass |
| pjt_bdt_merge_p8 | pjt_bdt_merge | P = 8 | 24,630 | 3,122 | +124 | +888 | +25 | +8 | 0 | yes | pass |
| pjt_bdt_feature | pjt_bdt_feature | full size | 14,525 | 1,650 | +77 | +760 | +22 | +8 | 0 | yes | pass |
| pjt_bdt_score_e8 | pjt_bdt_score | E = 8 | 2,852 | 352 | +302 | +854 | +19 | +9 | 0 | yes | pass |
| pjt_bdt_out | pjt_bdt_out | full size | 919 | 104 | +1103 | +1243 | +12 | +8 | 0 | yes | pass |
| pjt_bdt_regs_p8e8 | pjt_bdt_regs | P = 8, E = 8 | 8,700 | 1,117 | +350 | +970 | +16 | +9 | 0 | yes | pass |
| pjt_bdt_top_p2e1 | pjt_bdt_top | P = 2, E = 1 | 75,875 | 9,758 | +122 | +897 | +74 | +9 | 0 | yes | pass |

### Known issues

The open checks and limits of the classifier's verification are listed
below. None of them is a known data corruption or hang.

| Item | Reason |
|---|---|
| The decision beat proof is bounded | Depth 150 from reset, which covers a lock, a resync with crossings in flight, the drain and a second lock. The unbounded proof did not converge. |
| Some mutant proofs cover less than the whole unit | m42 is proved on the valid flag and the crossing context of the changed register only, because the proof of its jets and sums did not finish. m37 and m42 are proved at four inputs and m33 at engine 0, and m33 uses a model of the RAM wrapper. |
| Coverage is measured at (4, 4) only | The large size adds one branch, an arm of the merge output taken only with five or more inputs, which is excluded with that reason and checked by the simulator tests at (8, 8). |
| Thinnest layout margin | The feature unit's mass product has +77 ps at the slow corner in its unit layout, on the path from its input port (357 ps input delay). The MHT multipliers are the latest paths of the merge unit layout at eight inputs (+124 ps). An ideal-clock check of the synthesized netlist had shown them up to 42 ps short at (8, 8), but that check charges about twice the routed wire load, and the merge module of the same netlist routes with +162 ps (`tools/README.rst`), so the flow now reports the synthesis estimate alone. The block has not been laid out whole at (4, 4). |
| Gate-level checks run mostly without timing | The synthesized netlist of `gate-sim-bdt` and `gate-reset-x-bdt` runs with the typical-corner cell models and no delays. The tree table reset test runs the routed register file with its own delays, but the engines behind it are RTL, so the delays inside the engines between the request and the table flops are not included. |
| Some expected values in directed tests come from the testbench's own feature estimate | The score checks of the value tests compute the features with the testbench's estimate, not with an independent model. Every beat is also compared with the reference model. |
| Repeated code | The CONTROL and ALIGN_DELAY registers, the shadow to bank load and the read mux of the register file follow the same form in all three register files, and the merge's sort network follows the jet processor's ring network. They were left as they are in release 1.1. |

## Particle-flow correlator

The particle-flow and pile-up correlator (`pjt_pf_top`) is the second
companion block of the jet processor, and it is usable alone. Every crossing
it takes the output frames of one or more jet processors and the frames of
one or more track-trigger links, aligns them by bunch counter in
four-crossing buffers, finds the primary vertex from a pT-weighted z0
histogram, links every track to its nearest cluster, and forms particle-flow
candidates. Every track from the primary vertex is a charged candidate, and
the calorimeter energy of a cluster that its tracks do not explain becomes a
neutral candidate, weighted against pile-up by a PUPPI-style weight from the
nearby primary-vertex tracks. One frame of 14 beats with the event sums and
the 13 leading candidates leaves at a fixed latency. The block runs on the
same 560 MHz clock, 14 clocks per crossing, with its own APB4 port and orbit
marker input. The number of calorimeter inputs (`NUM_CALO`, 1 to 4,
default 2) and of track links (`NUM_TRACK`, 1 to 4, default 2) are
parameters.

This is release 1.1 of the correlator (VERSION register 0x00010001). Every
feature of its specification is built and tested at its top level, and no
data corruption or hang is known. The checks that did not pass and the
limits of the proofs are listed under its known issues below.

Release 1.1 takes the sticky flags and error counters from the shared
`pjt_error_log` and the input unit's crossing timer and drain flush from the
shared `pjt_input_timer`, which the classifier now uses too. Nothing changes
at the ports.

```
 calo_valid/data ──► pjt_pf_input ──► pjt_pf_vertex ──► pjt_pf_link ──► pjt_pf_puppi ──► pjt_pf_sort ──► pjt_pf_out ──► out_valid
 track_valid/data    (receivers,      (histogram,       (T x C pairs,   (energy,         (charged and    (14-beat     out_data
 orbit_marker ──►     CRC, buffers,    three-bin sums,   link, track     remainder,       neutral top 13, frame)         ▲
                      timer, cuts,     vertex, replay)   and PUPPI sums, alpha code,      HT, counts)                    │
                      verdict)                           charged cands)  weights)                                        │
                          │                                                                                              │
                          └──────────────────────────────────── verdict ─────────────────────────────────────────────────┘
 APB4 ◄──► pjt_pf_regs (shared APB port and counters, shadows, epoch banks, weight table, status)
```

### Features

* P cluster-frame receivers (the classifier's receiver, unchanged) and T
  track-frame receivers with beat types, back-to-back frames and a CRC-16
  trailer, four-slot buffers by bunch counter, and arrival windows of 49
  cycles (clusters) and 42 cycles (tracks) with the same latency whichever
  kind of input is latest.
* The jet processor's crossing timer with an 8-bit alignment delay, orbit
  checks, resync and drain, and late or early frames counted as alignment
  errors.
* Track cuts, a 32-bin pT-weighted z0 histogram with three-bin sums and a
  pipelined compare tree, and a 12-clock replay of the track stream once the
  vertex is known.
* T x C pair units with clamped eta and wrapped phi distances, the nearest
  cluster link, saturating track sums, and PUPPI sums through a generated
  reciprocal table (`rtl/pjt_pf_recip_table.py`) and pipelined 16 by 13
  products.
* Neutral finish of four clusters a clock: calibration, remainder, alpha
  code and a 64-entry weight table in the configuration bank.
* Two chained top-13 registers (charged, then neutral), HT and candidate
  counts, and a 14-beat output frame every crossing, back to back at full
  rate.
* Shadowed configuration in two epoch banks, including the weight table, with
  range checks answered by PSLVERR, and the APB access logic, error logs
  and saturating counters as shared modules (`pjt_apb_port`,
  `pjt_error_log`, `pjt_counter`).

The interface is specified in `doc/pf_interface.rst`, the software register
header is `include/pjt_pf_regs.h`, and the test plan and review record have
correlator sections in `doc/test_plan.rst` and `doc/design_review.rst`. The
file list is `rtl/build_pf.f` with the bound checkers in
`rtl/checkers_pf.f`, and the make targets are in `pf.mk`.

### Measured results

The results below were measured on the current RTL. Each figure names the
make target that measured it. P is the number of calorimeter inputs and T
the number of track links.

| Figure | Result | Limit | Target that measured it |
|---|---|---|---|
| Correlator tests | 401 passed, 0 failed | | `make test` (targets `pf-*` and `formal-sim-pf-*`) |
| Latency, last beat of the latest input to the last output beat | 44 clocks at (1, 1), 45 at (2, 2), 47 at (3, 3), 48 at (4, 4), constant, equal with a calorimeter input latest and with a track link latest | 49 | `make test` (`test_pf_latency`, `test_pf_random`) |
| Crossings in, frames out, 2,000-crossing runs with 12 tracks on every link and six clusters on every input | 2,000 and 2,000 at (2, 2) and at (4, 4), one frame every 14 clocks, every frame equal to the model | no drop | `make test` (`test_pf_throughput`) |
| A jet processor (cluster build) and two track links feeding a one-input correlator | every frame equal to the two models chained, two runs of 36 and 48 crossings | all | `make test` (`pf-system`) |
| Cell area, slow corner | 16,880 um2 at (2, 2), 35,800 um2 at (4, 4) | | `make synth-pf` |
| Worst setup slack at 1,785.714 ps before placement, by the synthesis estimate of the routed layout, 100 ps kept free for routing | +135 ps at (2, 2), +103 ps at (4, 4) | 0 | `make synth-pf` |
| Routed layouts with every net routed, no DRC violation and no negative slack at either corner | 8 of 8 | all | `make pnr` (`pnr-layout`) |
| Routed netlists proved equal to their RTL, control rule on | 8 of 8 | all | `make pnr` (`pnr-equiv`) |
| Synthesized netlist at (2, 2), `test_pf_random` against the model | 4 of 4 tests passed, 184 frames equal to the model, latency 45 | all | `make gate-sim-pf` |
| Synthesized netlist from unknown state, control outputs known after reset | yes | yes | `make gate-reset-x-pf` |
| Line, branch and cover point coverage of the correlator at (2, 2) and of the link testbench at (4, 4) | 489 of 489 lines, 336 of 336 branches, 89 of 89 cover points | 90 %, every point | `make coverage` |
| Mutants of the correlator (m62 to m91 and m102, m85 taken out because its line is gone) | 28 killed, 2 proved equivalent (m72, m91), none waived | at most two waived | `make mutants` |
| Frames neither lost nor duplicated, at their latency, with their crossing's header, P = 1, T = 1 | bounded check, depth 170 | | `make formal` (`pf_frames`) |
| Shared counters saturate at all ones, hold there and lose a step to a clear, at 16 and 32 bits and the steps the blocks use | proved by k-induction, depth 5, with the error log's sticky flags at two sources | | `make formal` (`counter`, `error_log`) |
| Chained top-13 registers equal to a full sort, T = 1 | proved by k-induction, nine proofs of depth 1 to 3, the reference lists on their key fields (`formal/README.rst`) | | `make formal` (`pf_sort*`) |
| Link equal to a reference nearest-cluster search, P = 1, T = 1 | proved by k-induction, depth 10 | | `make formal` (`pf_link`) |

The cell area per unit from `make synth-pf` is listed in the following
table. The pair units of the link grow with P x T and make up most of the
block at (4, 4).

| Unit | (2, 2) (um2) | (4, 4) (um2) |
|---|---|---|
| pjt_pf_input | 3,460 | 6,864 |
| pjt_pf_vertex | 2,690 | 3,435 |
| pjt_pf_link | 5,655 | 19,651 |
| pjt_pf_puppi | 1,015 | 1,110 |
| pjt_pf_sort | 2,300 | 2,770 |
| pjt_pf_out | 117 | 126 |
| pjt_pf_regs | 1,639 | 1,842 |
| Total | 16,880 | 35,800 |

#### Layouts

The correlator has about 117,000 cells at (2, 2) and 256,000 at (4, 4), so
it is laid out unit by unit, each unit at its largest size, and as a whole
block at one input of each kind, from the jet processor's settings
(`syn/config.mk`) and constraint file (`syn/pjt_top.sdc`), with the same
port timing and the same rebuilt synchronizer flops. Every RTL file of the
correlator is in at least one routed layout. The results of `make pnr` are
listed in the following table (slack in ps, area of standard cells in um2,
cells after routing with taps and buffers).

| Layout | Unit | Size | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed | Equivalence |
|---|---|---|---|---|---|---|---|---|---|---|---|
| pjt_pf_link_p4t4 | pjt_pf_link | P = 4, T = 4 | 191,674 | 22,952 | +52 | +788 | +49 | +5 | 0 | yes | pass |
| pjt_pf_input_p4t4 | pjt_pf_input | P = 4, T = 4 | 67,362 | 8,572 | +263 | +664 | +69 | +7 | 0 | yes | pass |
| pjt_pf_vertex_t4 | pjt_pf_vertex | T = 4 | 36,636 | 4,457 | +109 | +779 | +29 | +8 | 0 | yes | pass |
| pjt_pf_sort_t4 | pjt_pf_sort | T = 4 | 27,105 | 3,429 | +186 | +813 | +34 | +8 | 0 | yes | pass |
| pjt_pf_regs_p4t4 | pjt_pf_regs | P = 4, T = 4 | 17,163 | 2,293 | +282 | +874 | +18 | +8 | 0 | yes | pass |
| pjt_pf_puppi_p4 | pjt_pf_puppi | P = 4 | 14,088 | 1,568 | +218 | +835 | +26 | +8 | 0 | yes | pass |
| pjt_pf_out | pjt_pf_out | full size | 2,186 | 225 | +1072 | +1227 | +24 | +8 | 0 | yes | pass |
| pjt_pf_top_p1t1 | pjt_pf_top | P = 1, T = 1 | 95,993 | 12,440 | +136 | +817 | +70 | +7 | 0 | yes | pass |

### Known issues

The open checks and limits of the correlator's verification are listed
below. None of them is a known data corruption or hang.

| Item | Reason |
|---|---|
| The frame proof is bounded | Depth 170 from reset. That the depth reaches a lock, a resync with crossings in flight, the drain and a second lock follows from the cycle numbers of the specification and was not shown by a cover trace. The sort's held candidate list is left free in that proof. |
| The sort reference proofs work on the key fields | The reference lists of the two reference proofs and their two lemmas keep only the valid bit, the weighted pT and the index. The other fields follow the index by the argument of `formal/README.rst`, and the full-width lists are compared in simulation (`formal-sim-pf-sort`). All correlator proofs run at one input and one link. |
| Two mutant proofs assume whole crossings | m72 and m91 are proved for track streams that arrive as whole crossings, which the crossing timer guarantees. m91 is proved equal only in the cycles in which the link reads the vertex. |
| Some mutants are killed by a bound checker alone | m62, m89 and m90 make a checker assertion fail, which fails the run, while the cocotb checks of their test pass. m79 is killed by one seeded case whose energy lands on the threshold. |
| Thinnest layout margin | The link unit layout at four inputs has +52 ps at the slow corner, from the PUPPI gate stage to the pair stage. The whole block at one input of each kind has +136 ps. |
| Gate-level checks run without timing | The synthesized netlist runs with the typical-corner cell models and no delays. Layout DRC is the router's own check. |
| Repeated code | The register file's CONTROL and ALIGN_DELAY registers, shadow to bank load and read mux follow the form of the other two register files. The correlator's testbench agents and gate-level and formal wrappers repeat the classifier's in form. |
