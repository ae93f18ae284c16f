# Eulachon-L1T

Eulachon-L1T is a single-chip Level-1 trigger decision processor in
SystemVerilog for ASAP7 at 400 MHz. Every 25 ns crossing (ten cycles) it takes
1,280 calorimeter towers, 80 tracks and 16 muons over 76 skewed lanes, finds
isolated electrons, photons, jets, tau candidates, muons and energy sums,
finds the primary vertex of the tracks, scores each crossing with 16
boosted decision trees, evaluates 64 programmable algorithms, and issues one
accept or reject at a fixed latency of 96 cycles. Accepted events leave as
29-beat records on a
64-bit AXI4-Stream master, and an APB4 slave configures the block. A spy
and playback buffer at the aligned lane read captures or replays up to 12
crossings, started at a chosen crossing of an orbit.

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

## Features

* 76 lane receivers with 16-entry elastic buffers absorbing 0 to 12 cycles of
  skew, CRC-checked lock with bad-phase marks, CRC-16-CCITT and frame checks,
  per-lane masking from the crossing after an error, status and counters.
* Calorimeter decode, per-ring gain, dead and hot masks, occupancy that
  excludes masked towers, per-ring pile-up subtraction.
* E/gamma clusters at 3x3 local maxima with asymmetric ties, hadronic
  fraction and 5x5 isolation cuts, phi wraparound.
* Jets at local maxima of the central 2x2 super-tower sum, 4x4 window
  energies with area-scaled pile-up subtraction.
* ET, Ex, Ey, HT and jet vector sums, squared missing-energy thresholds.
* Tau candidates at 3x3 local maxima of the super-towers with the e/gamma
  tie rule, ET from the seed and its largest edge neighbour, and an
  isolation flag from a multiply and a compare, read from the super-tower
  line buffer of the jets.
* Muons with pT codes, duplicate removal across lane boundaries and
  isolation, in two candidate sets.
* Four streaming rank sorters (12 e/gamma, 12 jets, 8 muons, 8 taus), track
  matching with good, mismatch and no-track categories.
* Primary vertex of each crossing from a 32-bin z histogram of the track
  pT, built while the tracks arrive and kept in a register ring beside the
  track store. Association of tracks with the vertex, chosen per bank for
  the matching and for the track isolation, and a track-isolation flag for
  each sorted e/gamma candidate from a second window with the best track's
  pT taken off.
* A boosted-tree score of every crossing: 16 trees of depth 4 over 48
  features (ET, eta and phi of the four leading entries of each sorted
  list), evaluated on two tree lanes with every node compared at once, node
  and leaf tables in both banks.
* 128 conditions on 16 engines: object counts of e/gamma (with track
  isolation as a selection bit), jets, muons and taus, sum bits, the
  boosted-tree score against a signed threshold, and pairs among the four
  leading objects of two of the e/gamma, jet and muon lists with delta-eta,
  delta-phi and mass-squared windows from cosh and cos tables. 64
  algorithms with truth tables, exact fractional prescalers and masks.
* Trigger-enable guard after reset and resync, orbit and crossing counters,
  four trigger rules, DAQ-busy and derandomizer vetoes.
* 128 rate counters (before and after prescale, counted before the mask and
  the vetoes) in register-file RAM, read through APB under traffic.
* Eight-record derandomizer with busy at six, AXI4-Stream output of 29-beat
  records that carry the sorted objects of all four lists, the track-isolation
  flags, the vertex and the score.
* Banks A and B for every register and table, swap at an orbit marker and
  copy of the new active bank into the shadow bank.
* A spy and playback buffer of 128 rows of all 76 lanes' 35-bit words and
  a taking-part bit per lane and crossing, in 44 register files: runs of 1
  to 12 crossings from a start crossing number in the orbit after arming,
  a spy or playback mode per lane, playback that replaces the payloads and
  takes part as captured while the receivers keep checking the real
  frames, disarm at a crossing boundary, and APB access to every word
  while idle or done.

## Building and testing

The test command is `make lint elab test coverage formal mutants`, which
`.ci/run` calls after installing its Debian packages and checking the tools.

| Target | Action |
| --- | --- |
| `make lint` | Verilator `-Wall`, slang and a Verible format check of the RTL |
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

This is release 1.0 of the block with all five later features of the
requirements: the tau candidates, the z-vertex association of tracks, the
track-based isolation, the boosted-tree score and the spy and playback
buffers. The track word was revised for the track features, and the record
grew to 29 beats for the score. Every feature above is built and tested at
the top level against the reference model, and `doc/known_issues.rst` lists
no data corruption and no hang. Release 2.0 is not stated yet, because
these sign-off runs have no passing result on the present RTL: the layout
of `eul_spy` (two runs of its changed window stopped in clock tree
synthesis on hold at the write data of its row tiles, and the last routed
run, on the RTL before, missed setup at WC by 8.33 ps), the condition table
of `eul_gdl` at 65 register files, the reduced whole `eul_gdl` with the
taus and the score, `eul_csr` and `eul_trk` as changed by the review of the
RTL, and `smoke` on the whole netlist.

## Measured results

| Figure | Result | Target | Measured by |
| --- | --- | --- | --- |
| L1A latency | 96 cycles on every crossing of every test, also asserted at the pins | at most 100, constant | `make test` |
| regression | 219 passed, 0 failed: 212 top-level runs of 63 tests on the build with coverage, the harness build, 5 unit testbenches and the model's self-test | all pass | `make test` |
| e/gamma efficiency at twice threshold, 10% pile-up | above 95% on every seed of `eg_efficiency` | 95% | `make test` |
| line and branch coverage after exclusions | 99.9% of lines (1,025/1,026) and 100.0% of branches (1,214/1,214), every unit at 90% or above (`doc/coverage.rst`) | 90%, in total and per unit | `make coverage` |
| cover points of the test plan | 147 of 147 hit | all hit | `make coverage` |
| formal proofs | 14 of 14 pass, 13 by k-induction, among them the spy run at two lanes (`spy_run`), and the covers of `daq_order_cover` (`doc/formal.rst`) | all pass | `make formal` |
| mutants (deliberate test bugs on copies of the RTL) | of 52 active rows, 8 of them drawn from the changed lines of `eul_trk`, `eul_bdt`, `eul_gdl` and `eul_csr`: 46 killed, 4 proved equivalent (`m16` by `eqy`, `m09` and `m33` under the input rules of `eul_muo`, `m44` under the list rule of `eul_bdt`), 2 waived (`m14`, `m41`), 0 survived, in 1,278 s of the two-core `.ci/run` (`doc/mutants.rst`) | 30 faults, each survivor tested or proved, at most two waived | `make mutants` |
| CI run | 222 passed, 0 failed on a clean clone with an empty HOME on two cores (`taskset -c 0,1`); its 54 min 21 s is not a measure, because another CI run shared those cores for its first 22 minutes. The same run on two other cores took 40 min 26 s before the one reduction of release 2.0 and 39 min 58 s after it, beside other work (`doc/known_issues.rst`) | under an hour on two cores, aim half an hour | `.ci/run` |
| flip-flops outside RAM macros | 138,270, 50 of them added by the copy of the window request in `eul_spy` | under 150,000 | `make synth` |
| area | 206,862 µm² (171,296 µm² of standard cells and 35,566 µm² in 282 RAM macros) | least area | `make synth` |
| later features against their shares | taus 8,659 flip-flops and 9,441 µm², track vertex and isolation 1,767 and 5,700 µm² (over its area share, listed), `eul_bdt` 2,147 and 5,048 µm², `eul_spy` 157 and 13,012 µm² (12 µm² over its area share, listed) (`doc/architecture.rst`, Area) | the shares of the architecture | `make synth` |
| setup at 2.5 ns before placement, data pins only | met by every unit, least slack 889.8 ps (`eul_csr`, `paddr_i` into the access register) | 400 MHz | `make synth` |
| setup and hold at 2.5 ns, routed | every unit and sorter shape routed clean at both corners, whole or at the reduced sizes of `doc/timing.rst` (the reduced `eul_lnk` through a layout top that brings out its built lanes), `eul_daq` and `eul_bdt` on their final text, except the runs listed under Release | 400 MHz, hold met at BC and WC, every unit | `make pnr`, `make pnr-report` |
| gate level, one unit's netlist at a time | `smoke` or a test of the latest change and the reset check from X pass with each unit's netlist in place of its RTL, on the RTL that last changed it: `eul_bdt` and `eul_daq` with `bdt_random`, `eul_csr` with `csr_map` (before its request targets were named, which Yosys proved equivalent), `eul_trk` with `trk_vertex`, `eul_spy` with `spy_round_trip` and `spy_window_timing`, `eul_gdl` with `smoke`, `tau_menus`, `bdt_score_cond`, `pairs` and `csr_map` (`doc/gate_level.rst`) | pass | `make gls GLS_UNIT=<unit>`, `make gls-reset GLS_UNIT=<unit>` |
| gate level, whole netlist | reset from X passes on the netlist of release 1.0; `smoke` on the whole netlist has not finished (`doc/gate_level.rst`) | one top-level test passes and reset from X leaves every control output known | `make gls-reset`, `make gls` |
