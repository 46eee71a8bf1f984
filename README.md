# Pericona-JTP

Pericona-JTP is a level-1 calorimeter jet trigger processor written in
SystemVerilog. Every bunch crossing it takes a 14 by 18 region map from 18
sector links, subtracts a per-ring pileup estimate, forms 3x3 window sums
with phi wrap, finds local-maximum seeds with an activity veto, and reports
the six leading jets at a fixed latency. The tag build also scores the four
leading jets with an integer network on 256 MACs. The block runs on one
560 MHz clock, 14 clocks per 25 ns crossing, and is configured over APB4.

This is release 1.0 (VERSION register 0x00010000). Every feature of the
specification is built and tested at the top level in both builds. The
checks that did not pass, and the limits of the proofs, are listed under
known issues below.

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

## Features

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

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists `build_cluster.f` and `build_tag.f`, bound checkers in `rtl/checkers/` with `checkers.f`, lint waivers |
| `dv/model/` | NumPy reference model of the whole crossing |
| `dv/tb/` | cocotb and pyuvm testbench of the top |
| `dv/tests/` | model, unit, top-level and gate-level tests |
| `dv/mutants/` | mutant table, draw and runner |
| `formal/` | SymbiYosys proofs and their simulation harnesses (see `formal/README.rst`) |
| `doc/` | interface specification, test plan and design review record |
| `syn/` | timing constraints, layout settings and the layout report check |
| `include/` | C register header |
| `tools/` | make includes, scripts and versions of the tools behind each step (see `tools/README.rst`) |

## Build and test

The test command is:

```
make lint test elab coverage formal mutants
```

`make venv` installs the pinned Python packages of `dv/requirements.txt`
into `build/venv`, and every target that needs them calls it. The targets
are listed in the following table. The tools behind each step and their
versions are listed in `tools/README.rst`.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each build, waivers in `rtl/lint_waivers.vlt` |
| `test` | model tests, unit testbenches of the link, sort and tagger units, top-level tests of both builds on the simulator, two of them from a random start state |
| `elab` | synthesis elaboration of each build, refusing latches, combinational loops, undriven or multiply driven nets and reads past the end of an array |
| `coverage` | the same cocotb tests on Verilator, line, branch and cover point counts in `build/coverage/summary.md`, failing below 90 % or on an unhit cover point |
| `formal` | SymbiYosys proofs at 4 rings by 6 sectors (streaming merge against a full sort, frames neither lost nor duplicated) |
| `mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL, after the equivalence proofs of the survivors |
| `synth` | both builds at the ASAP7 slow corner, area per unit and worst slack in `build/synth/summary.md` |
| `pnr` | synthesis, every unit layout at both corners, equivalence of each routed netlist, a traffic test and a reset check on the synthesized netlists of both builds (outside the test command) |

Test inputs written by the project go in `dv/tests/cases/` and files taken
from elsewhere in `dv/tests/fixtures/`. Test cases that fail on the design
as it stands are listed in `dv/tests/known_failures.txt` and reported
without failing the run.

## Measured results

The results below were measured on the current RTL. Each figure names the
make target that measured it.

| Figure | Cluster build | Tag build | Limit | Target that measured it |
|---|---|---|---|---|
| Test suite | 217 passed, 1 known failure (below) | | | `make test` |
| Latency, last input word to last output beat | 23 clocks, constant | 47 clocks, constant | 24 and 49 | `make test` (`test_top_random`) |
| Crossings in, frames out, 2,000-crossing runs | 2,000 and 2,000 | 2,000 and 2,000 | no drop | `make test` (`test_top_random`) |
| MAC array busy while crossings stream | | 88.8 % (3,184 multiply-accumulates per crossing) | at least 85 % | `make test` (`test_top_random`, tag build probe) |
| Cell area | 16,986 um2 | 40,115 um2 | tag at most 2.5 x cluster | `make synth` |
| Tag to cluster area ratio | | 2.36 | 2.50 | `make synth` |
| Worst setup slack at 1,786 ps, slow corner, before placement | +49 ps | +29 ps | 0 | `make synth` |
| Routed layouts with every net routed, no DRC violation and no negative slack at either corner | 18 of 18 | | all | `make pnr` |
| Routed netlists proved equal to their RTL | 17 of 18, the cluster block at 4 x 6 without an answer (known issues) | | all | `make pnr` (`pnr-equiv`), and `make pnr-equiv-pjt_link_r14s9` and `make pnr-equiv-pjt_top_cluster_r4s6` for the two layouts with `pjt_link_rx.sv` |
| Synthesized netlist, four orbits of traffic against the model | 44 of 44 frames | 44 of 44 frames | all | `make pnr` (`gate-sim`) |
| Synthesized netlist from unknown state, control outputs known after reset | yes | yes | yes | `make pnr` (`gate-reset-x`) |
| Line, branch and cover point coverage, over both builds and the unit testbenches | 324 of 325 lines (99.7 %), 392 of 392 branches, 69 of 69 cover points | | 90 %, every point | `make coverage` |
| Mutants | 25 killed, 4 proved equivalent (m01, m20, m24, m26), 1 waived (m15) | | at most two waived | `make mutants` |
| Streaming merge equals a full sort, 4 rings by 3 candidates, full 13-bit ET | proved by k-induction, five proofs of depth 1 to 7 (`formal/README.rst`) | | | `make formal` |
| Frames neither lost nor duplicated, one tracked crossing | bounded check, depth 96 | bounded check, depth 64 | | `make formal` |

The cell area per unit from `make synth` is listed in the following table.

| Unit | Cluster build (um2) | Tag build (um2) |
|---|---|---|
| pjt_link | 10,577 | 10,594 |
| pjt_regs | 845 | 2,302 |
| pjt_pileup | 851 | 1,090 |
| pjt_window | 1,768 | 1,801 |
| pjt_seed | 1,531 | 1,623 |
| pjt_sort | 940 | 940 |
| pjt_out | 472 | 558 |
| pjt_map | | 5,970 |
| pjt_tag | | 15,230 |
| Total | 16,986 | 40,115 |

### Layouts

The full builds have about 116,000 cells (cluster) and 280,000 cells (tag),
so the block is laid out unit by unit from one set of settings
(`syn/config.mk`) and one constraint file (`syn/pjt_top.sdc`), on ASAP7 at
1,786 ps with the slow corner (WC) and the fast corner (BC). pjt_link and
pjt_map are laid out at 14 rings by 9 sectors, and the whole cluster build
at 4 rings by 6 sectors. pjt_tag has no size parameter, because the schedule
fixes 256 MACs, so it is laid out whole and also by its submodules, with
the MAC array at 64 MACs. Units that take `TAG_BUILD` (pjt_regs, pjt_out)
are laid out in each build. Every RTL file of both builds is in at least one
routed layout. The results of `make pnr` are listed in the following table
(slack in ps, area of standard cells in um2, cells after routing with taps
and buffers). The two layouts that contain the link receiver
(`pjt_link_rx.sv`) were measured again after a lost word began to write zero
into its region word, by `make pnr-layout-pjt_link_r14s9` and
`make pnr-layout-pjt_top_cluster_r4s6`.

| Layout | Unit | Build | Size | Cells | Area | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Routed |
|---|---|---|---|---|---|---|---|---|---|---|---|
| pjt_link_r14s9 | pjt_link | both | 14 x 9 (rings x sectors) | 53,175 | 6,706 | +583 | +810 | +55 | +7 | 0 | yes |
| pjt_top_cluster_r4s6 | pjt_top | cluster | 4 x 6 (rings x sectors) | 36,646 | 4,680 | +149 | +969 | +48 | +9 | 0 | yes |
| pjt_map_r14s9 | pjt_map | tag | 14 x 9 (rings x sectors) | 32,898 | 4,001 | +784 | +1094 | +34 | +8 | 0 | yes |
| pjt_tag_mac_array_m64 | pjt_tag_mac_array | tag | 64 MACs | 21,333 | 2,348 | +179 | +820 | +29 | +8 | 0 | yes |
| pjt_regs_tag | pjt_regs | tag | full size | 21,914 | 2,846 | +368 | +951 | +23 | +8 | 0 | yes |
| pjt_window | pjt_window | both | full size | 18,704 | 2,239 | +84 | +768 | +30 | +8 | 0 | yes |
| pjt_seed | pjt_seed | both | full size | 14,004 | 1,635 | +127 | +782 | +30 | +10 | 0 | yes |
| pjt_tag_operands | pjt_tag_operands | tag | full size | 20,722 | 2,341 | +976 | +1197 | +28 | +10 | 0 | yes |
| pjt_regs_cluster | pjt_regs | cluster | full size | 9,343 | 1,046 | +717 | +1079 | +11 | +9 | 0 | yes |
| pjt_pileup | pjt_pileup | both | full size | 10,954 | 1,293 | +42 | +757 | +25 | +9 | 0 | yes |
| pjt_sort | pjt_sort | both | full size | 9,926 | 1,196 | +148 | +795 | +21 | +9 | 0 | yes |
| pjt_tag_weights | pjt_tag_weights | tag | full size | 13,389 | 1,472 | +1048 | +1222 | +30 | +12 | 0 | yes |
| pjt_out_cluster | pjt_out | cluster | full size | 5,320 | 634 | +898 | +1154 | +22 | +8 | 0 | yes |
| pjt_out_tag | pjt_out | tag | full size | 6,063 | 734 | +778 | +1097 | +21 | +9 | 0 | yes |
| pjt_tag_schedule | pjt_tag_schedule | tag | full size | 457 | 47 | +686 | +897 | +35 | +10 | 0 | yes |
| pjt_tag_combine | pjt_tag_combine | tag | full size | 648 | 67 | +71 | +754 | +63 | +10 | 0 | yes |
| pjt_tag_requant | pjt_tag_requant | tag | full size | 202 | 18 | +889 | +1145 | +65 | +10 | 0 | yes |
| pjt_tag | pjt_tag | tag | full size | 153,913 | 18,502 | +78 | +756 | +69 | +8 | 0 | yes |

### Port timing

Every unit layout and the block take the same port constraints, listed in
the following table (T is the 1,786 ps period, with 50 ps of clock
uncertainty at both corners).

| Ports | Maximum delay | Minimum delay | Reason |
|---|---|---|---|
| Every input except `clk` (a unit's `rst_n` included) | 357 ps (0.2 T) | 100 ps | The driving register and wiring take a fifth of the period. An output holds 50 ps past the edge, 100 ps with the uncertainty. |
| Every output | 357 ps (0.2 T) | -50 ps | The receiving logic and its setup take a fifth of the period. |
| `rst_n` of the block | false path | false path | It feeds only the reset synchronizer, which asserts asynchronously and releases through two flops. |

Reset pins are left untimed until clock tree synthesis, because the reset
tree is unbuffered before it. From then on recovery and removal are timed
in every unit, where `rst_n` is the synchronized reset.

## Known issues

The open test failures, missed targets, unmet checks and limits of the
verification are listed below.

| Item | Reason |
|---|---|
| `test_onnx.test_direct_u8s8_bit_exact` fails | The runtime's uint8 by int8 MatMulInteger saturates pair sums at 16 bits on hosts without VNNI. The cross-check feeds activations as two nibble planes, which is exact. |
| Equivalence of the routed cluster block at 4 rings by 6 sectors has no answer | The checker finds no partner in the RTL for the second flop of the reset synchronizer. With its control rule off it proves the layout equal, so glitches on the reset tree of that layout are not checked. With the synchronizer compared at its pins as a box, its own flops prove equal, but the block runs out of its budget without an answer (`tools/README.rst`). The check is counted as failed. |
| Mutant m15 (tag bank reset value) | Waived as equivalent by argument. A formal proof would span the register file, the timer and two taggers and was not run. |
| Mutant m25 is killed through the tagger's score output | The kill rests on the score output holding its value between valid pulses, a rule of the unit's interface that the block's ports do not show. |
| The frame proof is bounded, not a full proof | Depth 96 in the cluster build and 64 in the tag build. Reset is applied only in the first cycle. |
| Saturation of the 32-bit counters is not tested | CROSSING_COUNT, EMPTY_COUNT and MAC_OP_COUNT would need 2^32 events, so the saturation line of the MAC counter is the one line that coverage misses. The 16-bit orbit error counter is tested at saturation. The 32-bit frame counters saturate through a step of the same form, and the MAC counter through the carry of its add. |
| The merge proof reaches the ring network by instance name | The harness takes the network's output through `u_sort.u_network` with its delay of 5 clocks, so a retimed network needs the harness changed with it. |
| Jet 4's score reaches the output unit in the last allowed cycle | The tag schedule has no spare cycle, so any added pipeline stage in the tagger moves the tag latency. |
| Thin setup margin in four layouts | At the slow corner after routing, pjt_pileup has +42 ps (threshold compare and carry-save sum), pjt_tag_combine +71 ps, pjt_tag +78 ps and pjt_window +84 ps. The margin of a layout of the whole block is not known. |
| Hold buffers in the unit layouts | Unit inputs feed many registers directly, so hold repair against the 100 ps input minimum adds many buffers (pjt_tag_weights grows from 5,300 to 13,400 cells). A layout of the whole block would not need most of them. |
| Layout DRC is the router's own check | No separate DRC deck was run on the GDS. |
| Gate-level checks run without timing | The synthesized netlists run with the typical-corner cell models and no delays. |
