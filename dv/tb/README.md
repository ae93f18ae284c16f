# Top-level testbench

The top-level testbench is a C++ harness around a Verilator build of
`eul_top`, clocked from C++ without `--timing`. The build uses `--assert`,
`--x-assign unique` and `--x-initial unique`, and every run adds
`+verilator+rand+reset+2` and a Verilator seed taken from `+seed`, so each
test starts from a random initial state that its seed reproduces.

Every rising edge, the harness drives the inputs, steps the reference model
(`dv/model`) with exactly those pins, completes any APB access or stream beat
that the edge finishes, and then clocks the design. Outputs read after edge
`t` are taken as sampled at edge `t + 1`, which is the convention of the
interface specification for registered outputs.

## Builds

The design is built in two ways, with the same options apart from coverage.

| Build | Binary | Use |
| --- | --- | --- |
| with line, branch and cover-point coverage (`make coverage-harness`) | `build/coverage/Vtb` | `make test` and `make coverage` |
| without coverage (`make harness`) | `build/harness/Vtb` | runs by hand, `make tb-corrupt`, outside CI |

The build with coverage adds `--coverage-line --coverage-user` and the cover
points bound from `dv/cover/eul_cover.f` (Coverage, Cover points). At the end
of each run it writes the design's counters to
`build/coverage/dat/NAME.N.dat`.

Verilator compiles the design into `libVdut.a` and its runtime into
`libverilated.a`. The testbench and model sources are compiled to objects
of their own in `build/harness/tb`, which both builds share, and only
`tb_main.cpp` and `dut_rtl.cpp` are compiled once per build, because they
see the build's coverage setting. The objects are compiled in parallel
under make, through `ccache` when it is on the path. `HARNESS_JOBS` sets
the parallel jobs of the build (4 unless given) and `REGRESS_JOBS` the
parallel runs of `make test` (2 unless given).

## Running

| Command | Action |
| --- | --- |
| `make test` | builds `build/coverage/Vtb`, runs every test and seed of `dv/tests/cases/regression.txt` on it once, keeping each run's coverage data, then every unit target `test-<x>` |
| `make coverage` | merges and reports the data left by `make test`, or runs the list again first when that data is not complete for the current build |
| `make harness` | builds `build/harness/Vtb` |
| `build/harness/Vtb +test=NAME +seed=N` | runs one test; `+verbose` prints markers and resyncs |
| `build/harness/Vtb +list` | lists the tests |
| `make tb-selfrun` | runs the regression list with a second model instance in place of the design |
| `make tb-corrupt` | runs `smoke` once per kind of deliberately corrupted observation, each of which must fail |

Each run ends with one line, `PASS` or `FAIL`, with the test, the seed, the
design under test (`dut=rtl`, `dut=model` for the second model instance,
`dut=gate` for the whole netlist and `dut=gate:<unit>` for one unit's
netlist) and the counts of cycles, decisions, records and crossings
checked. A mismatch is printed as `MISMATCH test=... seed=... cycle=...
crossing=... field=... expected=... got=...`, where the crossing is counted from the last reset.
`make test` prints one line per test and seed, the known failures from
`dv/tests/known_failing.txt`, and the closing line `N passed, N failed`. A
build failure, a crash, a time-out, a missing binary or a run of the build
with coverage that leaves no data file counts as a failure.

`make test` clears `build/coverage/dat` before the runs and afterwards
writes `build/coverage/regress.json`, which holds the SHA-256 digest of the
binary and, for each test and seed, its result and the digest of its data
file. `make coverage` merges the data only if that record names the current
binary and every test and seed of the current list, every run passed or is
a known failure, and every data file is present with its recorded digest
and no other is. Otherwise it prints the reasons and runs the whole list
again on the current build, which also makes `make coverage` work alone on
a clean tree. A run of one test by hand writes its data file again, which
leaves the digest unchanged unless the run differs from the one in the
list (with `+tb_corrupt`, for example).

`+tb_corrupt=KIND` alters one observation after the first accept (an
algorithm bit, the accept, the crossing number, a missing L1A, a record bit,
an early `tlast`, a read data bit, or the harness's own copy of a tower
code). It exists only to show that the checks can fail.

The self-run checks the harness only. Its stand-in answers an APB access at
the setup edge and completes it one cycle later. It gives the register values
and the swap pending state of the completion cycle (`read_next_cycle` of the
model), schedules CTRL actions from the completion cycle and reads rate
counters as of the setup cycle, so its answers match those of a design with
no wait state.

## Components

| File | Contents |
| --- | --- |
| `lanes.cpp` | frame builder: start flag, crossing number, CRC-16-CCITT, fault injection |
| `gen.cpp` | seeded generators of showers, jets, tau showers, pile-up, tracks, primary and pile-up vertices and muons, and the tau truth of an event |
| `stim.cpp` | condition words (count, sum and pair), random menus, mixed traffic, standard thresholds |
| `link.cpp` | harness lane lock, masks, link readiness and lanes taking part, from the driven words |
| `ref.cpp` | harness copy of a configuration bank, tower decode, brute-force seeds, jets and taus, the primary vertex, track association, matching and track isolation |
| `env.cpp` | lane drivers with skew, APB master, stream sink, L1A monitor, scoreboard, invariants, watchdog |
| `tests.cpp` | the named tests and the test table |
| `tests_rates.cpp`, `tests_pairs.cpp`, `tests_swap.cpp`, `tests_link.cpp` | rate counters and clears, pair conditions, the swap copy window and tau registers, the rise of trigger-enable and the lock after a marker at a crossing numbered like the one before |
| `tests_tau.cpp` | tau showers, corner cases and tau conditions against the generator's truth |
| `tests_trk.cpp` | vertex, association and track isolation against the track reference of `ref.cpp`, with the values each placed case implies |
| `tests_vertex.cpp` | primary and pile-up vertices, track isolation and e/gamma conditions with selection bit 3 |
| `bdt_tables.cpp` | harness copy of 16 trees with its own evaluation and score, the tree shapes of the specification, the node, leaf and score-condition words and their APB writes |
| `tests_bdt.cpp`, `tests_bdt_cfg.cpp` | boosted-tree score: features, tree depths, extremes and score conditions, and random tables, swaps, table access bounds and reset, each against the harness's own score as well as the model |
| `tests_cover.cpp`, `tests_mutants.cpp` | directed tests for cover points of the test plan and for mutants that survived their first test |
| `tests_spy_play.cpp` | spy and playback runs: round trip, masked and unlocked lanes, resync, swap and reset during a run |
| `tests_spy_window.cpp` | spy buffer window accesses back to back and their cycles from setup to `pready_o` |
| `tests_daq_rate.cpp` | the record rate of the derandomizer at its busy threshold and while it drains under a trigger rule |
| `dut_rtl.cpp`, `dut_model.cpp` | the design under test and its model stand-in |
| `regress.py` | the regression runner behind `make test` |

## Checks on every crossing

The scoreboard compares every decision (cycle, accept, crossing number and
algorithm bits) and every record beat with the model. Besides, the harness
checks on its own:

* exactly one decision per crossing, L = 96 cycles after the strobe that
  started it, with the crossing number the harness expects;
* no accept in a crossing that the specification guards (after reset or a
  resync, up to and including the marker crossing that ends the guard);
* every accept yields one record, in order, whose crossing number, algorithm
  bits and event number match the accept; no accept with six records held,
  with `daq_busy_i` high, or beyond a configured trigger rule;
* the stream holds `m_axis_tvalid_o`, data and last stable until a transfer;
* the lane payloads seen by the model, the tower ET after decode, gain, masks
  and pile-up subtraction, and the ring occupancies match an independent
  computation from the generated grid;
* every e/gamma and jet local maximum found by a brute-force search over the
  generated grid is reported exactly once, and nothing else is;
* every tau seed found by a brute-force search over the super-towers of the
  generated grid is reported exactly once, with its ET and isolation flag, in
  the slot of its column pair, and nothing else is;
* ET equals the harness sum, and Ex and Ey are within `1 + ET/131072` of a
  double-precision sum;
* register accesses complete with no wait state, and table and rate counter
  accesses within 32 cycles of their setup phase;
* trigger-enable of every crossing follows the rule of the specification
  applied to the harness's own lane state (`link.cpp`), which tracks the hunt,
  lock, frame checks, `LANE_EN` and `LANE_ERR` from the words the harness
  drives; where the clear after reset may still run, both values are allowed;
* the lanes taking part in every crossing, from the same lane state, match the
  model's;
* every record's event number follows the previous one, and restarts at 0 with
  the first accept whose L1A is issued two cycles or more after a `CNT_CLEAR`
  write;
* a run that stops producing decisions is failed by a cycle watchdog.

The brute-force checks take the set of calorimeter lanes that take part in a
crossing from the harness's own lane state. A test that plays crossings back
from the spy buffer lists them in `Env::played` with the lanes in playback,
their held status bits and the captured event. For those crossings the checks
use the captured payloads of a playback lane whose held bit is set and zero
payloads where it is clear, and the model's playback lanes and held status
must agree with the list.

Read data is compared under the mask that the model returns with each
access, which clears the bits whose value at that cycle the model leaves open
(for example `STATUS` swap pending near the end of a copy, and tables clearing
after reset).

The specification ends swap pending in cycle t_M + 119, but the model takes
the copy to end anywhere from the decision of the last crossing with the old
bank (t_M + 86) up to t_M + 146. In that window a shadow write or a table
access may end with or without `pslverr_o`. The first access that ends
without it, or a `STATUS` read with swap pending low in that window, marks the
copy done: the model ends its window there and the access is repeated on it,
and any later error or swap pending read in the same window is a mismatch.
Outside the window `pslverr_o` is compared exactly.

## Condition table layout

Every condition write goes through `Env::write_cond`, which writes the six
words of a 192-bit condition at w = 8i + j, as the specification gives them.

## Tests

| Test | Stimulus and extra checks |
| --- | --- |
| `smoke` | small menu, mixed traffic, records out, lanes locked |
| `skew_sweep` | every lane kind at skews 0 to 12 at start-up; `LANE_STAT` skew and lock per lane |
| `lane_errors` | CRC error, crossing-number slip, missing start, valid drop on one lane of each kind; only that lane flagged and masked from the next crossing, cleared again through `LANE_ERR` |
| `r11_track_crc` | CRC error on a track lane, then photons at ring 0 next to the phi seam, all category 0 in the records |
| `r4_startup_resync` | reset released and resync taken at every phase, skews 0 to 12; resync at and before a marker keeps trigger-enable low for that orbit |
| `r3_marker_phase` | marker at every phase and held for 12 cycles; lanes stay locked, `MARKER_OFF` set off the strobe |
| `false_lock` | start bit forced in a word of the frame before the marker's; lanes lock, never masked |
| `continuous_lock` | frames sent across the first marker with skews 10 to 12; all lanes locked 20 crossings later |
| `twin_marker` | about half of the lanes at skews 10 to 12, a resync, then markers at two crossings in a row, both numbered 0; `LANE_LOCK` and `STATUS` polled during the hunt, then every lane locked at its skew in `LANE_STAT` and in the harness, no lane error, count or mask in the registers or records, trigger-enable back, 40 decisions after the markers |
| `orbit_wrap_lock` | the same lanes and checks, with a resync before the crossing number wraps from 4095 to 0 and the marker at the crossing after the wrap |
| `cal_tables` | table write in the first cycle after reset; random gains, codes, masks, pile-up and occupancy; every calorimeter table word read back under traffic |
| `eg_efficiency` | showers at twice the seed threshold with 10% pile-up; at least 95% found with the right category, misses listed |
| `eg_corners` | equal towers across the seam, rings 0 and 19, seeds either side of a ring-pair boundary, 80 tracks in one window |
| `jets` | equal jets apart in phi, in eta and across the seam; 100, 1, 100 deposits; eta edges; MET2 and MHT2 exactly at a threshold, against the generator |
| `jet_extremes` | two 4x4 super-tower blocks per crossing at gains up to 255, each with its middle 2x2 above the rest and one edge row or column at most the level of the others, so that a half of the window (two columns of four rows) passes 32767 with the window below the clamp, and many windows pass the clamp; jet positions, ET after pile-up and the clamp, and HT against the generator, with algorithms on jet thresholds 16384, 32768, 49152 and 65535. Each run fails with fewer than 40 records checked, 20 jets with a half above 32767, 5 of them below the clamp, or 5 jets at the clamp |
| `muons` | duplicates at every lane boundary, grid edges, deposits next to muons |
| `menus` | count, sum, true and reserved conditions, truth tables with vetoes, prescales with exact counts, masks, rules |
| `daq` | 50% and random `tready`, long stalls, six records held, `daq_busy_i` windows |
| `daq_rate` | every algorithm true on every crossing and `tready` high throughout. Once six records are held, 300 crossings with the rules off, then after a swap at a marker 300 with rule 0 at one accept in three crossings. Each run fails with fewer than 99 records ended, or with `m_axis_tvalid_o` low in more than one cycle from the first beat of a record to that of the next where the next was held at the first of these beats, and prints its records, idle cycles and largest idle run |
| `daq_rule_rate` | the menu and stream of `daq_rate`, with rule 0 at one accept in 4, 5, 6 and 7 crossings in turn. For each, six records held with every rule off, then the rule swapped in at a marker and 300 crossings watched while the derandomizer drains. Each run fails on the idle cycles of `daq_rate`, on a record count other than the harness's, with no accept vetoed by rule 0, or with fewer records ended than were waiting at the start plus the accepts whose L1A is 360 cycles or more before the last cycle watched. A record held only after the first beat of the one before, as from an empty derandomizer, is not held to the idle rule, and the run prints how many there were and their most idle cycles before the first beat. |
| `swap` | two swaps with one field changed between them, marker at a random phase, errors while a swap is pending |
| `reset` | register reset values, `PSLVERR` on unmapped and read-only addresses, reset in mid-traffic and activity in the first cycle after it |
| `soak` | lane errors, markers at any phase, busy windows, stalls, swaps, resyncs and `LANE_EN` changes at random times |
| `rates` | random menus with prescales 1, 2, fractional, large and 0, over 2,000 crossings with rate reads at random phases, then every counter; `RATE_POST` of unmasked algorithms also against the L1A stream; read-only and swap-pending accesses; `CNT_CLEAR` and `PS_CLEAR` completing at every phase of the decision stream, the prescaler pattern of an always-true algorithm checked from the first L1A in c + 14; reset in mid-traffic with a rate read in the first cycle after it |
| `pairs` | e/gamma, muon and jet pairs placed at every window edge and one outside it for delta-eta, delta-phi and M2, pairs across the phi seam, a fifth object behind four leaders, equal-ET leaders; every pair condition against a harness evaluation |
| `pair_menus` | random menus mixing pair, count and sum conditions with vetoes, truth tables and fractional prescales under random traffic, with pair windows changed through swaps |
| `swap_window` | shadow writes, table accesses and `STATUS` reads every few cycles through the swap copy window |
| `trig_en_rise` | start-up with every largest skew from 0 to 12, a lane switched off or not, then a resync and a marker; fails unless the harness decided at least two rises of trigger-enable per start-up |
| `cover_pileup_clamp`, `cover_phase_marks`, `cover_swap_busy`, `cover_rules`, `cover_tracks_window` | jet pile-up bin at its clamp, all ten bad-phase marks of a lane, a swap at a marker with six records held, each trigger rule vetoing, all 80 tracks in one cluster's window |
| `trk_window_edges` | tracks on the last position inside and the first outside each bound of the track window, on the quality limit and, with association on, on the z distance from the vertex; random `TRK_VTX` and `TRK_ISO` |
| `trk_vertex_iso` | electrons and photons among primary and pile-up vertices, pile-up tracks in their windows, random `TRK_*` settings in both banks, e/gamma count and pair conditions with and without selection bit 3 |
| `csr_lane_words` | lane lock, error and mask words read after a fault on one lane of each word |
| `rule_swap` | the window and count of rule 0 changed at every swap while every crossing asks for an accept |
| `tau_showers` | tau showers of one or two super-towers, isolated or not, over 10% pile-up, a third of them in rows 0 and 9 or at the seam |
| `tau_corners` | equal super-towers across the seam and across a row boundary, taus in rows 0 and 9, two taus one super-tower apart, 9 to 16 equal taus, a tau and a photon from one shower, the seed threshold and the isolation cut at equality, each in every fourth crossing and accepted |
| `tau_menus` | tau count conditions with and without isolation, at eta windows 0, 9, one row and 1 to 8 and at their threshold; a count with list B coding tau, pairs naming taus, a sum condition with bit 52 and list code 5, each beside a twin without the new bits |
| `tau_swap` | `TAU_SEED_THR` and `TAU_ISO_FRAC` changed at markers of random phase, with a shower between the two thresholds and a tau isolated at one fraction only in the crossing before the marker's and in the marker's; every writable bit, and a threshold above 4096 |
| `trk_vertex` | a vertex at bin 0, tracks in bin 31 only, two equal largest windows and a second one larger by one, a track above `vtx_pt_max` that loses only through the clamp, tracks at `vtx_qmin` against larger ones one below it, no counted track; bins 2 and 28 in alternate crossings back to back, and a crossing with no vertex between two with one |
| `trk_assoc` | a pile-up track beside the associated one in the matching window and in the isolation window only, tracks at `vtx_dz` and `vtx_dz + 1`, and crossings with no vertex, under each of the four settings of `assoc_match` and `assoc_iso`, changed through swaps |
| `trk_iso` | the best track inside and outside the isolation set, equal pT in and out of it, 80 tracks in one window summing above 65536 or above 32767, `qmin` and `iso_qmin` at their cuts, `64 * S` equal to `iso_frac * E` and one above it; count and pair conditions with selection bit 3 beside twins without it |
| `trk_swap` | `assoc_match` and `assoc_iso` switched on and off at markers of random phase, with a cluster whose category and isolation follow them in the crossing before the marker's and in the marker's; every writable bit of `TRK_WINDOW`, `TRK_VTX` and `TRK_ISO` |
| `bdt_features` | one-node trees on each of the 48 features, with the feature equal to the threshold, one below and one above, over four swaps |
| `bdt_zero_features` | features 48 to 63, and every list feature with 0 to 4 objects in its list, at threshold 1 |
| `bdt_depth` | trees of depth 0 to 4 written as the specification says, steered until every leaf index is reached |
| `bdt_extremes` | the reset tables, every leaf at +2047 and at -2048 (scores 32752 and -32768) and mixtures; random words read back and partial strobes refused |
| `bdt_score_cond` | score conditions at the score minus one, equal and plus one, negative thresholds, random bits in the fields the type ignores |
| `bdt_menu` | score conditions with muon count, sum bit and true conditions, a veto, fractional prescales and a masked algorithm |
| `bdt_random` | random tables in both banks with thresholds from real crossings, score conditions at spread thresholds, every object kind, skew 0 to 12 and random `tready` |
| `bdt_swap` | the crossing before the marker and the marker crossing at five swaps, one node changed between two swaps, table accesses during a pending swap |
| `bdt_table_bound` | tree table reads and writes at every phase of a crossing under full traffic, each within 32 cycles of its setup phase |
| `bdt_reset` | resets in mid-traffic, a table write in the first cycle after reset, read-back of all 512 words and the scores after a swap |
| `spy_round_trip` | a capture of 12 crossings on every lane, then the same crossings played back on every lane over new traffic; decisions and the trigger-vector fields of the records equal crossing by crossing, buffer rows and status read back before and after |
| `spy_play_masked` | a lane masked by a CRC error, a lane switched off and a lane that never locks, each with a large deposit in every captured crossing, played back while all three take part live; the e/gamma algorithm fires only where a taking-part lane carried a deposit |
| `spy_resync` | a resync in a playback run, whose guard ends inside the run, and one in a capture run with no marker after it; held status played and written back, lanes captured as not taking part after the drop |
| `spy_swap` | a swap at a marker inside a playback run with six records held and a different mask in the new bank |
| `spy_reset` | a reset in a running capture, a window read in the first cycle after it, reset values, the buffer read back as 0, then a shorter run that leaves the rest of the buffer at 0 |
| `spy_window_timing` | window and status word accesses back to back (setup in the cycle after the previous access ends): writes and reads of one word, of neighbouring lanes, of the payload and side of one lane and of status words, with `SPY_ROW` written between; accesses in the last cycle of the clear after reset and in the first cycle after it, found to the cycle by `SPY_STATUS` polls after two earlier resets, in the first cycle of done after a run and of idle after a disarm in a run and while armed, and random sequences over three lanes, two rows and two status entries; every window read against the model, and every window access within 8 cycles of its setup phase once the clear is done and 140 before; prints the cycles seen per kind of access and fails unless every kind and every pair of accesses was met |

`lane_errors` also switches one lane off and on through `LANE_EN`, `menus`
clears the prescalers and counters while a resync holds the algorithms idle
and checks both halves of the run, and `r3_marker_phase` adds a strobe off
the grid and a missing strobe, which must set `STROBE_ERR` and nothing else.
`menus` and `daq` fail unless rules, `daq_busy_i` and six held records have
each vetoed at least ten accepts.

The `eg_efficiency` menu subtracts 4 from every tower once a ring has 4 or
more occupied towers, and cuts at a hadronic fraction of 16/64 and an
isolation of 32/64. The pile-up codes (5 to 8) are above `CAL_OCC_THR`, so
the 10% occupancy is the one the block counts, and the test fails unless the
measured occupancy is 9% to 13%.

The `pairs` harness evaluation takes the leading four of each list from its
own towers and jets (`ref.cpp`) and the muons it placed, sorts them by the
rule of the specification and applies the cuts and windows. Its CH and CS
tables come from power series in long double, apart from the model's, and
every M2 it forms is also checked against double precision within
`E1 * E2 / 512 + 1`. The test places no tracks, so every e/gamma candidate is
of category 0 and track-isolated, and it keeps its muons off neighbouring lanes, so no
duplicate is removed. It fails unless every condition was true and false in
at least five crossings and every window edge and the value one outside it
were placed (delta-eta and delta-phi of e/gamma pairs move in steps of four
quarter units, so their one-outside values are reached through a second
condition whose window sits one inside).

The tau tests take their truth from the generator. `settle_taus` forms the
super-towers from the generated codes, which are the block's own at unity
gain with no masks and a zero pile-up table, and gives every shower placed
its seed test, T and isolation energy. Showers are placed at least three
super-towers apart and pile-up adds at most 32 to a super-tower, so with a
seed threshold above 32 the showers placed are exactly the seeds of the
grid, which `check_placed` confirms by an exhaustive search. The tests
compare the model's tau rows and sorted list, and the tau beats of every
record, with this truth. `tau_menus` places photons over its tau showers, so
it takes its taus from the exhaustive search alone, and evaluates its tau
count conditions from them. The tests fail when a calorimeter lane takes no part in a crossing they
check, or when a case, a record or a condition value they need was not seen
often enough.

The track tests compute the vertex, and the category and track isolation of
every e/gamma entry of a record, from the generated tracks of its crossing
with the settings of its bank, and compare them with beat 3 and the e/gamma
words. They take ring, column and ET from the entry, and tracks of a track
lane that takes no part are dropped. A muon is placed in every crossing to be
recorded and is the only object of the accepting condition, so these
crossings are accepted. They are at least four crossings apart, or four in a
row followed by twelve without, so no accept meets six held records while a
record leaves within 40 cycles. The crossings between them carry random
tracks and are compared with the model only. Clusters are built from
two EM towers with exact codes, so their ET is known when the tracks are
placed, and each case also checks the vertex, category and isolation that its
construction implies. `trk_iso` evaluates its conditions from the same
calculation and compares them with the algorithm bits before prescale in
beat 1. A test fails when a crossing with the muon and trigger-enable high
has no record, unless its decision falls after `Env::finish` raises the busy
pin, when a track lane takes no part, or when a case was recorded fewer times
than its minimum.

`trk_vertex_iso` and `trk_window_edges` compare the model's vertex,
categories and track-isolation flags with the reference of `ref.cpp`, which
reads the tracks of the lanes taking part and the settings of the crossing's
bank from the harness copy. `trk_vertex_iso` does so for every crossing and
every list entry, and evaluates its e/gamma conditions from the model's
sorted lists with the reference's categories and flags. A
seventh of its crossings carry no tracks, so no vertex is found there. The
others hold a primary vertex in nine of ten crossings, up to five pile-up
vertices with softer tracks, and soft tracks of any vertex within 4 to 16
quarter units of each shower. Most electron tracks lie within one bin of the
primary vertex. Before each of four swaps the shadow bank takes a fresh draw of
`TRK_WINDOW`, `TRK_RATIO`, `TRK_VTX` and `TRK_ISO`, so the two banks differ. The
test fails unless the model found a vertex in at least 30 crossings and none
in at least 30, at least 50 valid entries were track-isolated and 50 were
not, each bank served 100 crossings, and every condition except the one with
bit 3 and no category bit was true and false in at least five crossings. That
condition must never be true.
Random traffic seldom puts an entry exactly at `64 * S = iso_frac * E`, so
`trk_vertex_iso` does not test the equality of the isolation compare. With
the harness reference changed to a strict compare, it still passed. The
equality is placed by `trk_iso`.

`trk_window_edges` sets `assoc_match` on odd seeds and clears it on even
ones. With `assoc_match` set, a second track 40 quarter rings
from the photon sets the vertex, and the z0 of the probe track is chosen
among those that leave it associated, or, for the z bound, at exactly
`vtx_dz` or `vtx_dz + 1` bins from the vertex that results. `vtx_pt_max` is
drawn above 0 there, so the anchor always makes a vertex. The test fails
unless every bound in use was placed in at least 20 crossings checked.
