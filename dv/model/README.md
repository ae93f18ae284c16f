# Eulachon-L1T reference model

The reference model is a C++17 library (`eul_model.h`, `eul_calc.cpp`, `eul_model.cpp`) written from the
interface specification alone. It is the expected-value source of the top-level testbench. It depends on
nothing beyond the standard library.

The model has two layers. Namespace `eul::calc` holds pure stage functions, one per rule of the
specification, for unit testbenches and invariants. Class `eul::Model` is a cycle model of the whole block
at its pins. It is stepped once per rising edge with the sampled inputs and produces the expected decisions
and records, answers APB accesses, and keeps the intermediate results of the last 64 crossings.

## Stage functions

| Function | Result |
| --- | --- |
| `decode(code)` | linear ET of an 8-bit code |
| `calorimeter(em, had, cfg)` | towers after gain, masks and pile-up, and ring occupancies |
| `egc(grid, cfg)` | the 10 x 32 candidate rows (valid, eta, phi, ET) |
| `egc_seed(grid, r, c, thr)` | the seed test of one tower |
| `super_towers(grid)` | the 10 x 32 super-towers |
| `jets(grid or st, occ, cfg)` | the 10 x 16 jet slots |
| `jet_central`, `jet_window`, `jet_local_max`, `jet_et` | the parts of the jet rule at one position |
| `taus(st, cfg)` | the 10 x 16 tau slots (valid, isolation flag, row, column, ET) |
| `tau_seed`, `tau_et`, `tau_iso_energy` | the seed test, the ET `T` and the isolation energy `I` at one super-tower |
| `sums(grid, jets, cfg)` | ET, Ex, Ey, HT, HTx, HTy, MET2, MHT2 and the threshold bits |
| `muons(in, st, cfg)` | codes, duplicate removal and isolation of the 16 candidates |
| `sort_desc(key, valid, n)` | stable descending sort of the valid entries, as indices |
| `sort_egc`, `sort_jets`, `sort_muons`, `sort_taus` | the four sorted lists |
| `track_from_word(word)`, `z_bin(t)` | a track from its lane word, with `pt = decode(code)`, and its z bin `z0 + 16` |
| `vertex_histogram`, `vertex_windows`, `vertex` | the histogram `H`, the window sums `W` and the primary vertex (found, bin) |
| `associated(t, v, cfg)` | association of a track with the vertex |
| `in_match_window`, `in_iso_set` | whether a track is in the matching window or the isolation set of an e/gamma entry |
| `best_track` | index of the best matched track, -1 when there is none |
| `track_iso_sum`, `track_isolated`, `track_isolation` | `T` and `S` of an entry, its track isolation flag, and the flags of the sorted list |
| `track_category(s)` | track match categories of the sorted e/gamma list |
| `condition(s)`, `algorithm`, `prescale` | the decision logic, on 192-bit condition words (`CondWord`) |
| `bdt_features(lists)` | the 64 features of a crossing from its sorted lists (`Features`) |
| `bdt_leaf(tree, x)`, `bdt_leaves(trees, x)` | the leaf `k` that one tree reaches, and the leaf of each of the 16 trees |
| `bdt_score(trees, x)` | the signed sum of the 16 leaves reached |
| `pair_cosh`, `pair_cos` | the CH and CS tables, computed from their formulas with halves rounded away from zero |
| `pair_m2`, `pair_object`, `pair_deta`, `pair_dphi` | pair mass squared with saturation, common positions and separations |
| `crc16`, `frame_crc`, `frame_side`, `make_frame` | frame CRC, side bits and a well-formed frame |

The vertex, the categories and the track isolation flags of a crossing are computed with the bank of its tag
and kept in `Lists::vtx`, `Lists::cat` and `Lists::trk_iso`. The forms of `track_category(s)` without a vertex
find it from the same tracks and settings.

A feature is the field as the record carries it, zero-extended, and reads 0 for an invalid entry and for
indices 48 to 63. `bdt_leaf` evaluates all four levels of a tree, so a node at threshold 0 always takes
`d = 1`. `Tree` holds 15 nodes (`TreeNode`, feature index and threshold) and 16 leaves, and `Forest` the
16 trees. `bdt_score` takes the low 12 bits of each leaf as a two's complement value, which is what a
leaf word keeps. The score is kept in `Lists::score`, where the score condition (type 5) reads it.

`Bank` keeps the registers of one bank as written and decodes them on demand, apart from the tau
settings, which are held decoded in `Bank::tau` and refreshed by `Bank::set` and `Bank::reset`. A
register written any other way must be followed by `Bank::decode`.

## Cycle model

`step()` takes the pins sampled at one edge. With `rst_n` first high at edge a, the model samples its
inputs from edge a + 2. A crossing's payload is read from the lane history at cycles t_n + 14 to
t_n + 23, its stages are evaluated after the last word, and its decision is made in cycle t_n + 95, when
`daq_busy` and the records held are sampled. The decision is appended to `decisions` with
`cycle = t_n + 96`, and a record is appended to `records` for an accept. The records held for the busy
veto are counted from the model's own accepts and the calls of `record_done()`, which the caller makes
when the last of the `kRecordBeats` (29) beats of a record is transferred.

The prescale step and the rate counters run in the decision cycle t_n + 95. `RATE_PRE[a]` and
`RATE_POST[a]` count before the mask and the vetoes, and every decision is logged with its L1A cycle, so
`rate(word, setup)` and a read at `0x8000` give the count over the L1As issued before the read's setup
cycle. `apb_read(addr, setup)` takes that setup cycle and `apb_write(addr, data, strb, done)` the cycle in
which a write completes. For a CTRL write completing in cycle c, `EVENT_CNT`, `DEAD_CNT` and the rate
counters restart with the decision of cycle c + 1 (L1A in c + 2), the lane error counts are cleared in
cycle c + 2 before that cycle's frame checks, and `PS_CLEAR` zeroes the accumulators in cycle c + 13
ahead of the decision whose L1A is issued in c + 14.

`crossing(index)` returns the stored results of a crossing: tag, lanes taking part, lane errors, payloads,
towers, occupancies, candidates, super-towers, jets, taus, sums, muons, tracks, sorted lists, categories,
vertex, track isolation flags, features, the leaf of each tree, score, condition bits and algorithm bits.
The score is computed for every crossing with the trees of its own bank, also when trigger-enable is low,
and goes to beat 28 of the record as a 16-bit two's complement value. `on_crossing` is called after each
decision. `lane(l)` gives the lock state of a lane, including its skew, mask, sticky flag, error count and
phases marked bad.

## Spy and playback buffer

The model holds the buffer as 128 rows of 76 words of 35 bits and 12 status entries of 76 bits, all zero
after reset. Its state machine runs at the crossing boundary, the read of word 0 in cycle t_n + 14, in the
same step as the lanes taking part are decided, and captures or plays one row in each of the ten read
cycles that follow. Every crossing keeps the word read from each lane at its skew in
`CrossingResult::lane_word`, whether or not the lane takes part, so a test can predict a capture from
any crossing in the history.

| Member | Result |
| --- | --- |
| `spy_word(row, lane)` | the 35-bit word of a row |
| `spy_part(entry)` | a status entry as a bitset of 76 lanes |
| `spy_state()`, `spy_status()` | the state now, and state, ORBIT, MISSED and crossings taken |
| `spy_status_at(cycle)` | the same as an access set up in that cycle sees it, over the last 64 cycles |
| `spy_start()`, `spy_count()`, `spy_row()`, `spy_playback(lane)` | the control registers |
| `spy_run()` | the crossing indices taken by the latest run, in order |
| `spy_orbit_crossing()` | the marker crossing that began the run's orbit |
| `spy_clear_done_latest()`, `spy_clear_running_until()` | the last cycle in which the clear may run, and the last in which it surely runs |
| `spy_clear_seen(setup, clearing)` | narrows the clear window from what the design showed for a read set up in that cycle |
| `spy_access_bound(setup)` | 140 cycles for a window access set up while the clear may run, 8 after |

`CrossingResult::taking_part` keeps its meaning, the lanes taking part by their own receiver. A crossing
of a run has `spy_slot` set to its index in the run, `playback` marks the lanes played from the buffer,
and `part_used` holds the lanes whose payload the stages used, which is the held status bit for a
playback lane. `payload` holds the payloads used. The register and window addresses are in
`eul_model.h` (`kSpyCtrl` to `kSpyRow`, `kSpyWindow`, `kSpyPartBase`).

An access sees the state as of its setup cycle, which is the cycle before completion for a write and
the `setup` argument of a read. An ARM write completing in c arms the buffer from c + 1 and clears
ORBIT, MISSED and the crossings taken then. A DISARM write is kept only when the state at its setup is
armed or running, and acts at the first boundary at or after c + 2. The clear after reset is taken to
run in the first active cycle and to end at the latest 131 cycles later, so that an access set up in the
first active cycle meets the 140-cycle bound with the 8 cycles allowed after the clear. `SPY_STATUS`
bit 4 is open in between, and an ARM write set up there is answered with an error and `err_open`. A
window access that completes shows the clear done, so the model ends its window there.

The crossings taken are counted at their boundary. Until the crossing's last row is written the bits
of the count that may differ are left out of the read mask.

Choices where the specification is open:

* Once MISSED is set the buffer stays armed and starts no run until a DISARM or a reset, even when the
  start number comes round in a later orbit.
* When the crossing with the start number is itself the marker crossing of the run's orbit (start 0),
  ORBIT is set and the run starts at the same boundary.
* A DISARM that takes effect at the boundary after the run's last crossing leaves the buffer idle,
  not done. A pending DISARM is dropped when the run ends or the buffer goes idle, so a later ARM is
  not cancelled by it.
* A DISARM leaves ORBIT, MISSED and the crossings taken as they were before its boundary.
* The specification fixes the skew at which an unlocked lane is read, the skew of its latest lock that
  `LANE_STAT` keeps after a lock drop (0 before the first lock). A lane that locks during a crossing's
  read is read at its new skew from the lock cycle.
* The specification fixes that a lane disabled in `LANE_EN` still hunts, locks and is checked. It is
  captured at its skew with a status bit of 0.
* The buffer clear does not hold trigger-enable low.
* Addresses from `0x0320` to `0x0FFF` are unmapped. A window access to an unmapped address, and one
  refused while the buffer is armed or running, tell the model nothing about the clear.

## Boosted-tree tables

`Bank::bdt_node` and `Bank::bdt_leaf` hold the 256 words of `BDT_NODE` and `BDT_LEAF` as stored, and
`Bank::forest()` decodes them. Both are cleared in both banks at reset, reached in the shadow bank only and
copied into the shadow bank with the rest of the bank after a swap. Their accesses follow the other tables.
A node word keeps bits `[21:0]`, a leaf word keeps `[11:0]`, and the words of node 15 read 0 and ignore
writes. Addresses from `0x7C00` to `0x7FFF` are unmapped. A testbench can build a `Forest` and write it
with the helpers below.

| Helper | Result |
| --- | --- |
| `bdt_node_addr(t, n)`, `bdt_leaf_addr(t, k)` | `0x7400 + 4(16t + n)` and `0x7800 + 4(16t + k)` |
| `bdt_node_word(node)` | `[21:16]` feature index, `[15:0]` threshold |
| `bdt_leaf_word(value)` | the low 12 bits of the value |
| `bdt_writes(trees)` | address and data of the 240 node words and 256 leaf words of a `Forest` |

## Register reads and open values

An APB read completing at edge t is answered from two views of the status registers. The early view holds
every change from its earliest possible cycle, the late view holds it from one cycle after its latest
possible cycle. `ApbResp.mask` has a one for every bit on which the views agree. For counters (`XING`,
`ORBIT`, `EVENT_CNT`, `DEAD_CNT`, error counts and records held) every bit at or below the highest
differing bit is open. The specification fixes the cycle that a register read shows, apart from the end
of the table clear after reset, and the windows below contain those cycles without pinning them.

| Change | Earliest | Latest |
| --- | --- | --- |
| `XING`, `ORBIT`, `STATUS` trigger-enable | t_n | t_n + 2 |
| `EVENT_CNT`, `DEAD_CNT` | t_n + 95 | t_n + 97 |
| `EVENT_CNT`, `DEAD_CNT` cleared by a CTRL write completing in c | c + 1 | c + 2 |
| sticky error, mask and error count of a frame error | last word of the frame | 4 cycles later |
| `STATUS` tables clearing low | first active cycle | 31 cycles later |
| `STATUS` swap pending low | t_M + 86 | t_M + 146 |
| lock, lock drop, lane error clear, link ready, records held | the cycle given by the specification | the same cycle |

`STATUS` bit 5 (derandomizer busy) is always open. A bank window read is open in the bits that differ
between the two banks in the flip cycle t_M and the cycle after it, and a shadow read is open in the bits
that the copy changes while the copy may be running.
`ApbResp.err_open` is set for shadow writes and table accesses while the swap pending clear may happen.
The model keeps the swap pending through the last cycle of that window and answers such an access with
an error. When the design shows the copy done earlier, `swap_clear_now()` ends the window in the current
cycle, and the access can be repeated on the model.
`Decision.trig_en_open` is set when trigger-enable depended on the table clear after reset, whose end is
only bounded.

The model differs from the specification in these accesses:

* An `EVENTS` flag is set in the cycle of its event, and a clear that completes in cycle c also clears
  the events of c - 1 and c. The specification shows a read set up in cycle s the events up to s - 2,
  and keeps the events of c - 1 and later set.
* `STATUS` bit 0 changes in cycle t_M, so a read set up in t_M expects the new bank. The specification
  shows the new bank from a read set up in t_M + 1.
* Where a frame error wins over a lane error clear at the word-0 read in cycle r, the model skips the
  clear, so a flag and mask that were set read as set. The specification shows them clear to reads set
  up in r and r + 1.
* A SWAP write that completes up to t_M + 146, the end of the swap pending window, is ignored unless
  `swap_clear_now()` was called. The specification takes one that completes in t_M + 119 or later.

## Choices where the specification is open

* The edge detectors of `orbit_i` and `resync_i` read low after reset, so an input high in the first
  active cycle is an edge.
* A failing candidate marks its phase in the cycle after its last word, so the next word of the same
  phase cannot start a candidate. A passing candidate is no longer in progress after its last word.
* A candidate whose lock would fall in or after the lock drop cycle is abandoned.
* Frame checks start with the frame after the lock frame. A frame error is taken in the cycle of its last
  word, which decides the tie with a lane error clear at a word-0 read.
* After a resync at crossing T, readiness observed in cycles up to t_T + 14 does not enable later
  crossings. Without this, crossing T + 1 would be enabled by the old locks.
* Link readiness depends on `LANE_EN` and the locks only, so a `LANE_ERR` write does not change it.
* Reserved bits of table words read as 0, as for registers.
* A trigger rule with count 0 and a non-zero window vetoes every crossing. Windows from 257 to 511 are
  taken as written.
* The specification fixes that a lane keeps the skew of its latest lock in `LANE_STAT` after a lock
  drop.
* The table and rate counter clear after reset is taken to end 31 cycles after the first active cycle,
  so a read in the first cycle after reset is answered within the 32-cycle bound of a table access.
* Rate counter reads never end in an error during a pending swap, writes to the rate counters always do,
  and addresses from `0x8200` up are unmapped.
* Condition words 6 and 7 read as 0 and take writes without an error, and the reserved condition bits
  `[55:54]`, `[95:94]` and `[127:126]` read as 0.
* The reserved `BDT_NODE` words of node 15 take writes without an error, like condition words 6 and 7.
  Node word bits `[31:22]` read as 0.
* Of several best tracks with equal pT on the same side of the isolation set, `best_track` returns the lowest
  index. The choice changes neither the category nor `S`.
* A candidate of the previous crossing is compared with C's number minus 1, as written. Setting
  `Model::lock_uses_previous_tag` compares it with the number of crossing C-1 instead.
* The first crossing after reset has no crossing before it, so a candidate in it never fails for a
  number shared with the crossing before. A candidate at phase 0 to 2 with the number that C shares with
  crossing C-1 fails also when `lock_uses_previous_tag` is set.

## Settings

| Member | Effect |
| --- | --- |
| `lock_uses_previous_tag` | see above |
| `read_next_cycle` | register values and the swap pending state of the next cycle decide an access; for a model standing in for the design, which answers at the setup edge |

## Self-tests

`make -f dv/model/model.mk test-model` builds the library and `test_model` in `build/model/` and runs the
self-tests. Each case prints `TEST <name> PASS` or `TEST <name> FAIL <reason>`, and the run exits non-zero
on a failure. The expected values are worked by hand from the specification or come from an independent
computation (the CRC reference and the cosine tables). `pair_m2_against_double` compares `pair_m2` with
the double-precision mass over 200,000 random pairs and the extremes of ET and separation, within
`E1 * E2 / 512 + 1`. `cnt_clear_boundary` and `ps_clear_boundary` issue the clear at all ten phases of
the decision stream and check the first counted decision and the prescaler pattern against an
independent prescaler.
`twin_markers_lock` applies markers at crossings 3 and 4 and checks the lock cycle, skew and first crossing
taking part of a lane with skew 1, one with skew 11 and a quiet lane with skew 1 whose first frame is that
of crossing 4.
The tau cases cover a seam tie between columns 31 and 0, seeds in rows 0 and 9 whose neighbours off the
grid read 0, a tie across a row boundary, isolation at `64 * I == tau_iso_frac * T` and one unit beyond,
the order of equal ET in the sorted list, the tau word of a record, the two tau registers across a swap,
and the 3-bit list codes, including bit 52 on a sum-bit condition and pair conditions that name taus.
The track cases decode a track word, and place the vertex for a lone track in bin 0, in bin 5 and in bin 31,
for two equal largest windows, without a valid track, with `vtx_pt_max` capping a track and at `vtx_qmin`.
They check association at `|b - v|` equal to `vtx_dz` and one beyond, and without a vertex, the best track
inside and outside the isolation window, the equal-pT tie in both index orders, `T` saturated by 35 and by
80 tracks, `iso_qmin` and `qmin` at the cut, and the four settings of `assoc_match` and `assoc_iso` on one
set of tracks. Selection bit 3 is checked on count conditions and on each pair leg, and the two track
registers for their reset values, defined bits, fields and copy across a swap. At the pins, a record
carries the vertex in beat 3 and a cleared bit 17 for a track-matched e/gamma entry whose isolation sum is
too large, and a crossing before and after a swap shows the association setting of its own bank.
The boosted-tree cases place every quantity of the feature table at its index, an invalid entry and indices
48 to 63, a one-node decision with the feature one below, at and one above its threshold, trees of depth 0
to 4 written with their lower levels at threshold 0, a depth-4 search that reaches each of the 16 leaves
at both ends of its range, and scores of -32768, 32752 and -8. The score condition is checked at a threshold
of -300 with scores of -301, -300 and -299, with its other fields set, and at its extreme thresholds. Through
APB they check the reserved node word, a node word with every bit set, a leaf of -5 read back as 0xFFB,
partial strobes and the unmapped range above `BDT_LEAF`. At the pins, the trees of each bank give the
score of every crossing and beat 28 of its record, before and after two swaps, and the tables are copied
into the shadow bank after the first.

The spy cases work through arming with the marker in c + 1 and in c + 2, start number 0 and 3, MISSED,
counts 1 and 12 with the row layout and the rows and entries left alone, DISARM while armed, at the run's
first boundary and in the middle of a run, every refused access while armed and while running, the
`SPY_COUNT` and `SPY_CTRL` rules, the window's side bits, reserved status words, strobes and unmapped
addresses, playback with a held status bit of 0 and 1, capture of a disabled and of an unlocked lane,
a resync and a marker during a run, the clear after reset and a reset during a run.

## Mutants

`make -f dv/model/model.mk mutants-model` applies deliberate test bugs, one at a time, to copies of the
model sources in `build/model/mutants/` and runs the self-tests on each copy. The product sources are
never changed. A mutant counts as killed only when a self-test fails, and a build error counts as a
survivor. `MUTANTS` takes a shell pattern of mutant names (for example `MUTANTS='spy_*'`) to run a subset.

| Mutant | Deliberate test bug |
| --- | --- |
| `seam_tie` | a seed may equal an earlier neighbour |
| `prescale` | a prescaler passes only when the accumulator exceeds P |
| `muon_dup` | equal codes remove the candidate of lane a+1 instead of a-1 |
| `occ_mask` | masked towers count as occupied |
| `crc_order` | frame bits are taken least significant first |
| `jet_window` | the jet window covers rows i-1 to i+2 |
| `error_wins` | a lane error clear beats a frame error in the same cycle |
| `guard` | readiness before a resync's lock drop enables the next crossing |
| `held` | the busy veto needs seven records held |
| `decision_cycle` | the veto inputs are sampled in t_n + 94 |
| `bad_phase` | phase marks are never cleared when all ten are bad |
| `twin_lock` | a frame with the number that C shares with crossing C-1 locks at phases 0 to 2 |
| `twin_mark` | that frame marks its phase bad |
| `rule_window` | a trigger rule counts w crossings instead of w-1 |
| `tau_seam_tie` | a tau seed may equal an earlier neighbour |
| `tau_iso_equal` | a tau with `64 * I` equal to `tau_iso_frac * T` is not isolated |
| `tau_edge` | the last edge neighbour of a tau is the diagonal `(i+1,j+1)` |
| `tau_list_bit` | list A ignores bit 52 |
| `tau_pair` | a pair condition may name taus |
| `tau_cond_mask` | condition bits 52 and 53 are not stored |
| `tau_word` | the tau row is placed one bit low in the record |
| `tau_seed_mask` | `TAU_SEED_THR` keeps 12 bits |
| `vtx_tie` | of equal largest windows, the highest bin is the vertex |
| `vtx_wrap` | the window of bin 31 takes `H[0]` |
| `vtx_pt_max` | the histogram ignores `vtx_pt_max` |
| `z0_sign` | z0 is read unsigned |
| `assoc_dz` | association needs `abs(b - v)` below `vtx_dz` |
| `assoc_found` | tracks associate with a vertex that was not found |
| `assoc_match` | matching ignores `assoc_match` |
| `assoc_iso` | the isolation set ignores `assoc_iso` |
| `best_tie` | equal pT does not prefer the isolation set |
| `iso_p` | the best track is subtracted even outside the isolation set |
| `iso_saturation` | `T` saturates at 65535 |
| `iso_qmin` | the isolation set needs quality above `iso_qmin` |
| `iso_equal` | an entry with `64 * S` equal to `iso_frac * E` is not isolated |
| `iso_sel_bit` | selection bit 4 requires track isolation |
| `iso_pair_leg` | the leading e/gamma entry counts as isolated |
| `iso_word` | the track isolation flag is placed at bit 16 of the e/gamma word |
| `vtx_beat` | the vertex bin is placed one bit low in beat 3 |
| `trk_vtx_mask` | `TRK_VTX` keeps bit 29 |
| `bdt_equal` | a feature equal to its threshold takes the `d = 0` side |
| `bdt_children` | the children of a node are swapped |
| `bdt_high_index` | feature indices 48 to 63 read features 0 to 15 |
| `bdt_invalid` | an invalid list entry gives its fields as features |
| `bdt_feature_order` | the feature index is `12e + 3L + q` |
| `bdt_leaf_sign` | leaves are added unsigned |
| `bdt_cond_equal` | the score condition needs a score above the threshold |
| `bdt_cond_unsigned` | the score condition compares the threshold unsigned |
| `bdt_reserved_node` | the words of node 15 keep their writes |
| `bdt_leaf_mask` | a leaf word keeps 16 bits |
| `bdt_copy` | the swap copy leaves the shadow `BDT_LEAF` alone |
| `bdt_bank` | the score uses the active bank instead of the crossing's |
| `bdt_trig_en` | a crossing with trigger-enable low scores 0 |
| `bdt_beat` | beat 28 carries the score sign-extended to 64 bits |
| `spy_arm_marker` | a marker crossing starting in c + 1 begins the run's orbit |
| `spy_disarm_cycle` | a DISARM acts at the first boundary at or after c + 1 |
| `spy_start_zero` | the run never starts at the marker crossing itself |
| `spy_missed` | a second marker does not set MISSED |
| `spy_count` | a run takes one crossing more than `SPY_COUNT` |
| `spy_count_range` | `SPY_COUNT` takes 13 |
| `spy_capture_part` | a lane that does not take part is captured as zero |
| `spy_playback_part` | a playback lane takes part by its receiver, not by the held status bit |
| `spy_side_mask` | `SPY_SIDE` keeps four bits |
| `spy_arm_disarm` | a `SPY_CTRL` write with ARM and DISARM arms the buffer |
| `spy_window_armed` | the window is open while the buffer is armed |
| `spy_arm_setup` | a control write sees the state of its completion cycle |
