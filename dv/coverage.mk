# line and branch coverage of eul_top over the regression list, and the cover points

COVERAGE_DATA   := $(COVERAGE_DIR)/dat
COVERAGE_MERGED := $(COVERAGE_DIR)/merged.dat
COVERAGE_INFO   := $(COVERAGE_DIR)/coverage.info
COVERAGE_TARGET := 90
COVERAGE_JOBS   ?= 4

.PHONY: coverage

# make test leaves the build and the data of every run. The list runs again
# unless each run on the current build passed and its data is unchanged, and
# known failures run but are left out of the merge
coverage:
	$(MAKE) --no-print-directory -j $(COVERAGE_JOBS) coverage-harness HARNESS_JOBS=$(COVERAGE_JOBS)
	rm -rf $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/runs.txt $(COVERAGE_MERGED) $(COVERAGE_INFO) \
	  $(COVERAGE_DIR)/summary.txt $(COVERAGE_DIR)/report.txt
	python3 dv/tb/regress.py --binary $(COVERAGE_BIN) --check-data || \
	  python3 dv/tb/regress.py --binary $(COVERAGE_BIN) --no-units --coverage --jobs $(COVERAGE_JOBS)
	python3 dv/cover/coverage_report.py runs $(COVERAGE_DATA) dv/tests/cases/regression.txt \
	  dv/tests/known_failing.txt > $(COVERAGE_DIR)/runs.txt
	verilator_coverage --write $(COVERAGE_MERGED) $$(cat $(COVERAGE_DIR)/runs.txt)
	verilator_coverage --write-info $(COVERAGE_INFO) $(COVERAGE_MERGED)
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_MERGED) \
	  | tee $(COVERAGE_DIR)/summary.txt
	python3 dv/cover/coverage_report.py report $(COVERAGE_MERGED) $(COVERAGE_DIR)/summary.txt rtl/eul.f \
	  $(COVERAGE_TARGET) | tee $(COVERAGE_DIR)/report.txt

# points left out of the figure: file | source line | arm | instance | reason
define COVERAGE_EXCLUDE
rtl/eul_csr.sv | default: swap_state_q <= SwapIdle; | * | * | the four states fill the 2-bit encoding, so no value reaches the default arm
rtl/eul_cal_tbl.sv | default: acc_state_q <= AccIdle; | * | * | the four states fill the 2-bit encoding, so no value reaches the default arm
rtl/eul_gdl.sv | for (int k = 1; k < SumHold; k++) begin | * | * | SumHold is 1 with the package timing, so the loop body is empty
rtl/eul_tau.sv | for (int d = 1; d < PadDepth; d++) begin | * | * | PadDepth is 1 with the package timing, so the pad holds one stage and the loop body is empty
rtl/eul_sum.sv | col_lat_q[c] <= ColBuilt[c] ? col_next[c] : '0; | cond_else | * | every column is built at the default NumBuiltGroups, so the zero of a column not built is never taken
rtl/eul_sum_ht.sv | for (int k = 1; k < JetStride; k++) begin | * | * | every jet slot is built at the default NumBuiltJets, so the loop over the slots not built is empty
rtl/eul_muo.sv | for (int m = NumBuiltMuoLanes; m < NumMuoLanes; m++) begin | * | * | every muon lane is built at the default NumBuiltMuoLanes, so the loop over the lanes not built is empty
rtl/eul_muo.sv | for (int k = 0; k < NumSets; k++) begin | * | * | every muon lane is built at the default NumBuiltMuoLanes, so the loop over the candidate sets of the lanes not built is never entered
rtl/eul_gdl_eng.sv | if (i < NumEgSorted) begin | else | * | NumObjSlots equals NumEgSorted, so the bound always holds
rtl/eul_gdl_eng.sv | if (i < NumJetSorted) begin | else | * | NumObjSlots equals NumJetSorted, so the bound always holds
rtl/eul_gdl_pair.sv | function automatic int list_slot(int list, bit latest); | * | * | constant function, run during elaboration for the schedule checks and never at run time
rtl/eul_gdl_pair.sv | found = latest ? -1 : int'(PairSlots); | * | * | constant function, run during elaboration for the schedule checks and never at run time
rtl/eul_gdl_pair.sv | for (int k = 0; k < int'(PairSlots); k++) begin | * | * | constant function, run during elaboration for the schedule checks and never at run time
rtl/eul_gdl_pair.sv | for (int l = 0; l < int'(PairLanes); l++) begin | * | * | constant function, run during elaboration for the schedule checks and never at run time
rtl/eul_gdl_pair.sv | if (p >= 0 && (pair_obj( | * | * | constant function, run during elaboration for the schedule checks and never at run time
rtl/eul_gdl_pair.sv | found = latest ? ((k > found) ? k : found) : ((k < found) ? k : found); | * | * | constant function, run during elaboration for the schedule checks and never at run time
rtl/eul_daq.sv | err_lo_q <= (err_cnt_q != '0) ? err_head.err[NumCalLanes-1:0] : '0; | cond_else | * | a vector always finds its lane-error entry queued, as assertion VectorHasLaneErrors checks
rtl/eul_ram_1r1w.sv | if (we_i) begin | else | u_lane.u_buf | the lane buffer ties we_i high
rtl/eul_ram_1r1w.sv | if (re_i) begin | else | u_lane.u_buf | the lane buffer ties re_i high
endef
export COVERAGE_EXCLUDE

# cover points that every sign-off run must hit: name | event
define COVERAGE_COVERS
CondPairHolds | a pair condition (type 4) true
EgSeamTie | e/gamma seed at column 63 beside an equal tower at column 0
JetSeamTie | jet peak at super-tower column 31 beside an equal central sum at column 0
EgRingFirst | e/gamma candidate in ring 0
EgRingLast | e/gamma candidate in ring 19
MarkerSwapBusy | bank swap at a marker with six records held
AllTracksInWindow | all 80 tracks of a crossing in the window of one cluster
ResyncMidOrbit | resync taken while trigger-enable is high, off a marker crossing
CalCrcError | CRC error on a calorimeter lane
CalSlipError | crossing-number slip on a calorimeter lane
CalStartError | missing start flag on a calorimeter lane
CalValidError | valid dropped on a calorimeter lane
TrkCrcError | CRC error on a track lane
TrkSlipError | crossing-number slip on a track lane
TrkStartError | missing start flag on a track lane
TrkValidError | valid dropped on a track lane
MuoCrcError | CRC error on a muon lane
MuoSlipError | crossing-number slip on a muon lane
MuoStartError | missing start flag on a muon lane
MuoValidError | valid dropped on a muon lane
RuleVeto0 | wanted accept refused by trigger rule 0
RuleVeto1 | wanted accept refused by trigger rule 1
RuleVeto2 | wanted accept refused by trigger rule 2
RuleVeto3 | wanted accept refused by trigger rule 3
CondCountHolds | count condition (type 1) true
CondSumBitHolds | sum-bit condition (type 2) true
CondTrueHolds | true condition (type 3) true
StallFirstBeat | record held by tready low at its first beat
StallLastBeat | record held by tready low at its last beat
JetPileupClamp | jet pile-up bin clamped at 15
AllPhasesMarked | hunting lane with all ten bad-phase marks set
TauIsolated | isolated tau in a tau row
TauNotIsolated | tau that is not isolated in a tau row
TauSeamTie | tau seed at super-tower column 31 beside an equal super-tower at column 0
TauListFullTie | sorted tau list of eight valid taus with equal ETs in neighbouring entries
CondTauHolds | count condition (type 1) on the tau list true
VtxAtBinZero | vertex found at z bin 0
VtxUpperEdge | vertex at bin 30 from tracks only in bin 31
VtxWindowTie | two equal largest vertex windows, the lower bin taken
VtxNoneWithTracks | crossing with valid tracks and no vertex
VtxJump | back-to-back crossings whose vertex bins differ by 16 or more
MatchAssocOnly | track kept out of a matching window by association alone
IsoAssocOnly | track kept out of an isolation window by association alone
QualityAtQmin | track at a matching quality cut above 0 taking part
QualityAtIsoQmin | track at an isolation quality cut above 0 taking part
QualityAtVtxQmin | track at a vertex quality cut above 0 taking part
AssocAtVtxDz | track associated at exactly vtx_dz bins from the vertex
AssocMatchSwap | assoc_match differing between two consecutive crossings
IsoSumSaturated | isolation sum saturated at 32,767
IsoBestInside | best matched track inside the isolation set of a valid entry
IsoBestOutside | best matched track outside the isolation set of a valid entry
CondTrkIsoHolds | e/gamma count condition with track isolation required true
PairTrkIsoHolds | pair condition with track isolation required on an e/gamma leg true
RecordVertexFound | record written with a vertex found
CondScoreHolds | score condition (type 5) true
CondScoreFails | score condition (type 5) false
CondScoreNegThrHolds | score condition with a negative threshold true
ScoreVectorNegative | negative score entering the trigger vector
ScoreVectorPositive | positive score entering the trigger vector
RecordScoreNegative | record sent with a negative score beat
BdtErrorWhilePending | tree table access answered with PSLVERR while a swap is pending
CopyBdtFirst | tree tables copied before the other tables are done
BdtLane0Leaf0 | tree lane 0 reaching leaf 0
BdtLane0Leaf1 | tree lane 0 reaching leaf 1
BdtLane0Leaf2 | tree lane 0 reaching leaf 2
BdtLane0Leaf3 | tree lane 0 reaching leaf 3
BdtLane0Leaf4 | tree lane 0 reaching leaf 4
BdtLane0Leaf5 | tree lane 0 reaching leaf 5
BdtLane0Leaf6 | tree lane 0 reaching leaf 6
BdtLane0Leaf7 | tree lane 0 reaching leaf 7
BdtLane0Leaf8 | tree lane 0 reaching leaf 8
BdtLane0Leaf9 | tree lane 0 reaching leaf 9
BdtLane0Leaf10 | tree lane 0 reaching leaf 10
BdtLane0Leaf11 | tree lane 0 reaching leaf 11
BdtLane0Leaf12 | tree lane 0 reaching leaf 12
BdtLane0Leaf13 | tree lane 0 reaching leaf 13
BdtLane0Leaf14 | tree lane 0 reaching leaf 14
BdtLane0Leaf15 | tree lane 0 reaching leaf 15
BdtLane1Leaf0 | tree lane 1 reaching leaf 0
BdtLane1Leaf1 | tree lane 1 reaching leaf 1
BdtLane1Leaf2 | tree lane 1 reaching leaf 2
BdtLane1Leaf3 | tree lane 1 reaching leaf 3
BdtLane1Leaf4 | tree lane 1 reaching leaf 4
BdtLane1Leaf5 | tree lane 1 reaching leaf 5
BdtLane1Leaf6 | tree lane 1 reaching leaf 6
BdtLane1Leaf7 | tree lane 1 reaching leaf 7
BdtLane1Leaf8 | tree lane 1 reaching leaf 8
BdtLane1Leaf9 | tree lane 1 reaching leaf 9
BdtLane1Leaf10 | tree lane 1 reaching leaf 10
BdtLane1Leaf11 | tree lane 1 reaching leaf 11
BdtLane1Leaf12 | tree lane 1 reaching leaf 12
BdtLane1Leaf13 | tree lane 1 reaching leaf 13
BdtLane1Leaf14 | tree lane 1 reaching leaf 14
BdtLane1Leaf15 | tree lane 1 reaching leaf 15
BdtFeatAtThreshold | node whose feature equals its threshold above 0
BdtFeatIndexHigh | node with a feature index from 48 to 63 and a threshold above 0
BdtThresholdZero | node at threshold 0 in a tree with a node above 0
BdtEgLeadInvalid | leading four e/gamma entries with both valid and invalid entries
BdtJetLeadInvalid | leading four jets with both valid and invalid entries
BdtMuLeadInvalid | leading four muons with both valid and invalid entries
BdtTauLeadInvalid | leading four taus with both valid and invalid entries
BdtScoreLowest | score of -32768
BdtScoreHighest | score of 32752
BdtScoreNegative | negative score
BdtScorePositive | positive score
BdtAccessWaited | tree table access waiting behind a pipeline read
BdtAccessInClear | tree table access set up while the clear after reset runs, held back by eul_csr
BdtCopyDone | tree table copy done
BdtNodeWrite | BDT_NODE word written
BdtLeafWrite | BDT_LEAF word written
BdtNodeRead | BDT_NODE word read
BdtLeafRead | BDT_LEAF word read
SpyCtrlRefusedArmed | spy register write or ARM refused with PSLVERR while the buffer is armed
SpyCtrlRefusedRunning | spy register write or ARM refused with PSLVERR while the buffer is running
SpyWindowRefusedArmed | spy buffer window access refused with PSLVERR while the buffer is armed
SpyWindowRefusedRunning | spy buffer window access refused with PSLVERR while the buffer is running
SpyArmAndDisarm | SPY_CTRL write with both ARM and DISARM set
SpyArmInClear | ARM written while the spy buffer clears after reset
SpyCountRefused | SPY_COUNT write that would leave the count outside 1 to 12
SpyWordRead | SPY_WORD read
SpyWordWrite | SPY_WORD written
SpySideRead | SPY_SIDE read
SpySideWrite | SPY_SIDE written
SpyPartRead | SPY_PART read
SpyPartWrite | SPY_PART written
SpyWindowInClear | spy buffer window access set up while the buffer clears after reset, held back by eul_csr
SpyDisarmArmed | DISARM accepted while the buffer is armed
SpyDisarmRunning | DISARM accepted while the buffer is running
SpyArmFromIdle | spy buffer armed from idle
SpyArmFromDone | spy buffer armed again after a run
SpyOrbitBegins | run's orbit begins at a marker crossing after arming
SpyMissed | marker applied before the start crossing, run missed
SpyRunStarts | run started
SpyRunStartsAtMarker | run started at the marker crossing that begins its orbit (start number 0)
SpyRunDone | run finished after its count
SpyDisarmedArmed | disarm taking effect while armed
SpyDisarmedRunning | disarm taking effect in the middle of a run
SpyDisarmedInOrbit | disarm taking effect after the run's orbit began, before its start
SpyRunOfOne | run of one crossing finished
SpyRunOfTwelve | run of twelve crossings finished
SpyCaptureOnly | run crossing with every lane in spy mode
SpyPlaybackOnly | run crossing with every lane in playback
SpyMixedModes | run crossing with lanes in both modes
SpyPlayTakingPart | lane playing back a crossing in which it took part
SpyPlayNotTakingPart | lane playing back a crossing in which it did not take part
SpyCaptureNotTakingPart | spy lane captured as not taking part
SpyPartReserved | reserved SPY_PART word accessed
endef
export COVERAGE_COVERS

# cover points measured but not yet required: name | reason
define COVERAGE_COVERS_PENDING
CopyWaitsForBdt | the copy request comes a fixed number of cycles after the marker crossing starts and every table copies from its next row-0 read, so the copies end in the same order in every swap, and with this schedule the tree table ends first
SpyWindowWaitsForRow | the state leaves armed or running at the boundary in which the last row of a run is written, and eul_csr passes a window request on a cycle after its setup, so with this schedule no request meets a row write; eul_spy still holds a request back while one is due
endef
export COVERAGE_COVERS_PENDING
