# Pericona-JTP

Pericona-JTP is a level-1 calorimeter jet trigger processor written in
SystemVerilog. Every bunch crossing it takes a 14 by 18 region map from 18
sector links, subtracts a per-ring pileup estimate, forms 3x3 window sums
with phi wrap, finds local-maximum seeds with an activity veto, and reports
the six leading jets at a fixed latency. The tag build also scores the four
leading jets with an integer network on 256 MACs. The block runs on one
560 MHz clock, 14 clocks per 25 ns crossing, and is configured over APB4.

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
specified in `doc/interface.rst`. The review record is in
`doc/design_review.rst`. The software register header is
`include/pjt_regs.h`.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists `build_cluster.f` and `build_tag.f`, bound checkers in `rtl/checkers/` with `checkers.f`, lint waivers |
| `dv/model/` | NumPy reference model of the whole crossing |
| `dv/tb/` | cocotb and pyuvm testbench of the top |
| `dv/tests/` | model, unit and top-level tests, test inputs in `dv/tests/cases/` |
| `doc/` | interface specification and design review record |
| `syn/` | timing constraints |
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
| `elab` | synthesis elaboration of each build, refusing latches, combinational loops and undriven or multiply driven nets |
| `coverage` | the same cocotb tests on Verilator, merged line and branch coverage in `build/coverage/summary.md` |
| `formal` | SymbiYosys proofs at 4 rings by 6 sectors (streaming merge against a full sort, frames neither lost nor duplicated) |
| `mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL, after the equivalence proofs of the survivors |
| `synth` | both builds at the ASAP7 slow corner, area per unit and worst slack in `build/synth/summary.md` |

Test inputs written by the project go in `dv/tests/cases/` and files taken
from elsewhere in `dv/tests/fixtures/`. Test cases that fail on the design
as it stands are listed in `dv/tests/known_failures.txt` and reported
without failing the run.

## Measured results

The results below were measured on the cluster and tag builds at the
stated targets. Timing is the synthesis estimate before placement. Place
and route has not been run.

| Figure | Cluster build | Tag build | Limit | Target that measured it |
|---|---|---|---|---|
| Latency, last input word to last output beat | 23 clocks, constant | 47 clocks, constant | 24 and 49 | `make test` (`test_top_random`) |
| Crossings in, frames out, 2,000-crossing runs | 2,000 and 2,000 | 2,000 and 2,000 | no drop | `make test` (`test_top_random`) |
| MAC array busy while crossings stream | | 88.8 % | at least 85 % | `make test` (`test_tag`) |
| Cell area | 16,864 um2 | 40,139 um2 | tag at most 2.5 x cluster | `make synth` |
| Tag to cluster area ratio | | 2.38 | 2.50 | `make synth` |
| Worst setup slack at 1,786 ps, slow corner | +48 ps | +28 ps | 0 | `make synth` |
| Line and branch coverage | 309 of 310 lines, 388 of 388 branches over both builds | | 90 % | `make coverage` |
| Mutants | 24 killed, 5 proved equivalent, 1 waived | | | `make mutants` |
| Streaming merge equals a full sort, 4 rings by 3 candidates | proved by k-induction, depth 12 | | | `make formal` |
| Frames neither lost nor duplicated, one tracked crossing | bounded check, depth 96 | bounded check, depth 64 | | `make formal` |

The cell area per unit from `make synth` is listed in the following table.

| Unit | Cluster build (um2) | Tag build (um2) |
|---|---|---|
| pjt_link | 10,511 | 10,509 |
| pjt_regs | 844 | 2,285 |
| pjt_pileup | 804 | 1,036 |
| pjt_window | 1,746 | 1,760 |
| pjt_seed | 1,547 | 1,539 |
| pjt_sort | 938 | 932 |
| pjt_out | 471 | 558 |
| pjt_map | | 5,988 |
| pjt_tag | | 15,527 |
| Total | 16,864 | 40,139 |

## Known issues

The open test failures, missed targets, unmet checks and features not yet
built are listed below.

| Item | Reason |
|---|---|
| `test_onnx.test_direct_u8s8_bit_exact` fails | The runtime's uint8 by int8 MatMulInteger saturates pair sums at 16 bits on hosts without VNNI. The cross-check feeds activations as two nibble planes, which is exact. |
| Place and route, routed timing, equivalence of the routed netlist and gate-level simulation (`make pnr`) | Not built yet. Slack figures are synthesis estimates. |
| Mutant m15 (tag bank reset value) | Waived as equivalent by argument. The formal proof would span the register file, the timer and two taggers and was not run. |
| Mutants m24 and m25 | Proved by lemmas whose last joining step is argued by hand, not checked by a tool. |
| Jet 4's score reaches the output unit in the last allowed cycle | The tag schedule has no spare cycle, so any added pipeline stage in the tagger moves the tag latency. |
| The merge proof restricts ET to 2 bits | With 3 or 13 bits the solver did not finish in about 4 minutes. Simulation covers full-width ET. The proof also leans on three proved helper properties of this merge design. |
| The frame proof is bounded, not a full proof | Depth 96 in the cluster build and 64 in the tag build. An unbounded run was undecided after about 4 minutes. Reset is applied only in the first cycle. |
| Verilator coverage counts line blocks | 310 line points over the design, so the percentages are coarse. Exclusions by line number in `dv/coverage_exclusions.txt` can go stale when a file changes. |
