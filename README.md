# Eulachon-L1T

Eulachon-L1T is a single-chip Level-1 trigger decision processor in
SystemVerilog for ASAP7 at 400 MHz. Every 25 ns crossing (ten cycles) it takes
1,280 calorimeter towers, 80 tracks and 16 muons over 76 skewed lanes, finds
isolated electrons, photons, jets, tau candidates, muons and energy sums,
finds the primary vertex of the tracks, scores each crossing with 16
boosted decision trees, evaluates 64 programmable algorithms, and issues one
accept or reject at a fixed latency of 96 cycles. Accepted events leave as
29-beat records on a 64-bit AXI4-Stream master, and an APB4 slave configures
the block. A spy and playback buffer at the aligned lane read captures or
replays up to 12 crossings, started at a chosen crossing of an orbit.

```
 64 cal lanes -+              +-> eul_egc -> eul_srt(eg) -> eul_trk ---+
  8 trk lanes -+-> eul_lnk -> eul_cal -> eul_jet -> eul_srt(jet) ------+-> eul_gdl -> eul_tcs -> L1A
  4 muo lanes -+     |  |          |     |\-> eul_tau -> eul_srt(tau) --+      |           |
                     |  |          |     \--> eul_muo -> eul_srt(mu) ---+      |           |
                     |  |          |     (four lists) -> eul_bdt -------+      |           |
                     |  |          +---> eul_sum <- (jet rows) ---------+      v           v
                     |  +-> tracks to eul_trk                               eul_daq <-----+-> AXI4-Stream
                     +----> muon words to eul_muo                eul_csr <-> APB4, every unit
                 eul_spy (words and status in, played words out, at the aligned read)
```

## Features

* 76 lane receivers with 16-entry elastic buffers for 0 to 12 cycles of
  skew, crossing-number alignment, CRC-16-CCITT and frame checks, and
  masking of a bad lane from the crossing after its error.
* Calorimeter decode with per-ring gain, dead and hot masks and per-ring
  pile-up subtraction.
* E/gamma clusters at 3x3 local maxima with hadronic-fraction and 5x5
  isolation cuts, across the phi seam.
* Jets at local maxima of 2x2 super-tower sums with 4x4 window energies
  and area-scaled pile-up subtraction, tau candidates from the same
  super-towers, and ET, Ex, Ey, HT and missing-energy thresholds.
* Muons with pT codes, duplicate removal and isolation.
* Four streaming rank sorters (12 e/gamma, 12 jets, 8 muons, 8 taus) and
  track matching with good, mismatch and no-track categories.
* Primary vertex from a z histogram of the tracks, vertex association for
  the matching, and a track-isolation flag per e/gamma candidate.
* A boosted-tree score of every crossing (16 trees of depth 4 over 48
  features).
* 128 conditions on 16 engines (counts, sums, the score and pairs with
  delta-eta, delta-phi and mass windows), 64 algorithms with truth
  tables, fractional prescalers and masks.
* Four trigger rules, busy and derandomizer vetoes, orbit and crossing
  counters, and 128 rate counters readable under traffic.
* An eight-record derandomizer with busy at six and 29-beat AXI4-Stream
  records.
* Banks A and B for every register and table, swapped at an orbit marker.
* A spy and playback buffer of 128 rows of all 76 lanes, with runs of 1 to
  12 crossings and APB access to every word while idle.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, lane frames, every processing rule, registers, tables, reset |
| `doc/architecture.rst` | units, data flow, schedule, storage, configuration banks |
| `doc/design_review.rst` | review findings with their failing cases and covering tests |
| `doc/known_issues.rst` | known failures, unmet targets and features not yet built |
| `doc/timing.rst` | placed timing of the units run through the OpenROAD flow |
| `doc/gate_level.rst` | gate-level checks of the whole netlist and of each unit's netlist |
| `doc/coverage.rst` | line, branch and cover-point coverage of the regression |
| `doc/formal.rst` | SymbiYosys proofs of the derandomizer, trigger rules, lane buffer and lock, swap, table copies, counters and the spy run |
| `doc/mutants.rst` | planted RTL faults: method, operators, table and results |
| `include/eul_regs.h` | register map for software |

## Building and testing

The test command is `make lint elab test coverage formal mutants`, which
`.ci/run` calls after installing its Debian packages and checking the tools.

| Target | Action |
| --- | --- |
| `make lint` | Verilator `-Wall`, slang and a Verible format check of the RTL and of the layout top of `eul_lnk` |
| `make elab` | Yosys reads the design through slang and fails on latches, loops, undriven or multiply driven nets |
| `make test` | the top-level regression (`dv/tests/cases/regression.txt`) once, on the build with coverage and assertions, and the unit testbenches, ending with `N passed, N failed` |
| `make coverage` | line, branch and cover-point coverage from the data of that run (the list runs again if the data does not match the build); fails below 90% of lines or branches after exclusions, in total or for any unit, or on a cover point not hit |
| `make formal` | SymbiYosys proofs in `dv/formal`, side by side on `FORMAL_JOBS` cores, one `PASS` or `FAIL` line each; fails on a failed or undecided proof or a missing tool |
| `make mutants` | the one-line RTL faults of `dv/mutants/table.tsv`, each on a copy of the RTL against its test; fails on a survivor that is not waived or a row that did not run |
| `make synth` | ASAP7 synthesis with flip-flops, cell and macro area and the worst data path per unit (outside CI) |
| `make gls`, `make gls-reset` | the `smoke` test (or `GLS_TEST`) on the synthesized netlist, and reset from X in Icarus (outside CI); with `GLS_UNIT=<unit>` one unit's own netlist in place of its RTL, and `make gls-units`, `make gls-reset-units` run every unit with one result line each |
| `make synth-unit UNIT=<unit> RUN=<run> PARAMS="..."` | cells and flip-flops of one unit after synthesis with the scripts of `make synth`, whole or at a reduced size (outside CI) |
| `make pnr UNIT=<unit> RUN=<run> PARAMS="..."` | OpenROAD flow on one unit, whole or at a reduced size (outside CI) |
| `make pnr-report` | routed figures of every run under `build/pnr`, one line each; fails on a miss or a missing report (outside CI) |

The testbench is a C++ Verilator harness (`dv/tb`) linked with one C++
reference model of the chip (`dv/model`), written from the interface
specification. Every decision, record and register response is compared with
the model on every crossing. `eul_lnk`, `eul_srt`, `eul_egc`, `eul_gdl` and
the rate counter pipeline of `eul_tcs` have testbenches of their own
(`dv/lnk`, `dv/srt`, `dv/egc`, `dv/gdl`, `dv/tcs`). The one of `eul_lnk` checks
all 76 lanes against its own lane reference, written from the specification.

## Release

This is release 2.0 of the block. It holds release 1.0 and all five later
features of the requirements (taus, track vertex with association and
isolation, the boosted-tree score, spy and playback), with the 29-beat
record and the revised track word. Every feature is built and tested at the
top level against the reference model, and `doc/known_issues.rst` lists no
data corruption and no hang. Every unit and sorter shape is routed clean at
both corners, whole or at a reduced size, the units that the review of the
RTL and later fixes changed on their final text. The whole netlist passes `smoke` and the
reset check from X, built in one go from a clean tree.
These targets are missed or not yet measured (`doc/known_issues.rst`):

* 400 MHz is shown unit by unit, several units only at a reduced size, and
  not for the whole block placed as one design.
* No layout run times a path that crosses a unit boundary with logic on
  both sides, because every unit run gives its ports 750 ps of input and
  output delay and no driving cell or load. These paths are `lane_part_o`
  of `eul_lnk` into `eul_spy`, `ready_o` and `lane_status_o` of `eul_lnk`
  into `eul_csr`, `play_o` and `play_part_o` of `eul_spy` into `eul_lnk`,
  `clear_done_o` of `eul_cal` through the tables-ready AND of `eul_top`
  into `eul_tcs` and `eul_csr`, and four port groups between `eul_gdl` and
  its two tables. `make synth` times them before placement only.
* `.ci/run` took 53 minutes on two cores of an idle machine, over the aim
  of half an hour.
* `eul_egc` and `eul_sum` exceed their flip-flop budgets and `eul_spy` its
  area share by 12 µm², within the block's limit of 150,000 flip-flops.
* The window and isolation sums of `eul_trk`, the pair lanes of `eul_gdl`
  and the rate counters of `eul_tcs` hold more logic in one stage than the
  architecture's stage rule, and meet timing routed.
* The drop of the supply on the rails is not analysed.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| L1A latency | 96 cycles on every crossing of every test, also asserted at the pins. | at most 100, constant | `make test` |
| regression | 232 passed and 0 failed, 225 of them top-level runs of 68 tests. | all pass | `make test` |
| e/gamma efficiency at twice threshold, 10% pile-up | Above 95% on every seed of `eg_efficiency`. | 95% | `make test` |
| line and branch coverage | 99.9% of lines and 100.0% of branches after exclusions, every unit at 90% or above (`doc/coverage.rst`). | 90%, in total and per unit | `make coverage` |
| cover points | 147 of 147 hit. | all hit | `make coverage` |
| formal proofs | 14 of 14 pass (`doc/formal.rst`). | all pass | `make formal` |
| mutants (deliberate test bugs on copies of the RTL) | Of 53 rows, 47 killed, 4 proved equivalent, 2 waived and none survived (`doc/mutants.rst`). | each survivor tested or proved, at most two waived | `make mutants` |
| CI run | 235 passed and 0 failed on two cores of an idle machine with an empty HOME in 53 minutes (`doc/known_issues.rst`). | under an hour on two cores, aim half an hour | `.ci/run` |
| flip-flops outside RAM macros | 138,869. | under 150,000 | `make synth` |
| area | 207,232 µm², of which 35,566 µm² are 282 RAM macros (`doc/architecture.rst`). | least area | `make synth` |
| setup before placement | Met by every unit at 2.5 ns, least slack 878.0 ps. | 400 MHz | `make synth` |
| setup and hold, routed | Every unit and sorter shape is routed clean at both corners, whole or reduced, the units changed by the review of the RTL and since on their final text (`doc/timing.rst`). | 400 MHz, hold met at BC and WC | `make pnr`, `make pnr-report` |
| gate level, each unit | Each unit's netlist passes `smoke` or a test of its last change, and the reset check from X (`doc/gate_level.rst`). | pass | `make gls GLS_UNIT=<unit>`, `make gls-reset GLS_UNIT=<unit>` |
| gate level, whole netlist | `smoke` passes on the whole netlist with no RTL left, and the reset check from X passes, both from one build of a clean tree (`doc/gate_level.rst`). | one top-level test passes, reset from X leaves every control output known | `make gls`, `make gls-reset` |
