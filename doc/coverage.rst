Coverage
========

Line, branch and cover-point coverage is measured on the Verilator build of
``eul_top`` that ``make test`` runs the regression on (``build/coverage/Vtb``),
made with the options of the plain testbench build plus ``--coverage-line``
and ``--coverage-user``. Toggle, expression and FSM coverage are not built.
The cover points are written in bind modules under ``dv/cover``, which are
bound into the units in this build only, so the RTL is unchanged. The testbench and the
reference model are linked unchanged, and every test and seed of
``dv/tests/cases/regression.txt`` runs once from random initial state with
assertions on. At the end of each run the testbench writes the design's
counters to a data file of its own, so runs can go in parallel.
``verilator_coverage`` merges the files, and the report is read from the
merged points.

The requirements set the target at 90% of the RTL's lines and of its
branches after exclusions, with a written reason for every exclusion, and
every cover point of the test plan hit. ``make coverage`` holds every unit
to the same 90% on its own as well as the totals, so a well-covered unit
cannot make up for a poorly covered one.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Action
   * - ``make test``
     - builds ``build/coverage/Vtb``, runs the regression list with it once
       and records the binary and every data file in
       ``build/coverage/regress.json``
   * - ``make coverage``
     - merges the data of that run, prints the tables and fails unless every
       check passes; when the record does not match the current build and
       every run of the list, it runs the whole list again first
   * - ``make coverage-harness``
     - builds the instrumented testbench only
   * - ``COVERAGE_JOBS=N``
     - parallel jobs of the build and of any run of the list, 4 unless given

``make coverage`` fails in any of these cases:

* the build fails, or a run of the list fails other than a known failure
  listed in ``dv/tests/known_failing.txt``;
* the set of data files differs from the list's tests and seeds;
* a line of the merged data cannot be parsed, or its totals differ from the
  summary of ``verilator_coverage``;
* a line or branch point comes from a file outside ``rtl/``;
* an exclusion has no reason or no longer matches exactly one source line
  with at least one point;
* the line or the branch figure after exclusions is below 90%, for the
  totals or for any unit;
* a unit has no line or branch point counted, unless every point it has is
  assertion-only code (see What is counted);
* an entry of ``rtl/eul.f`` is not a source file, or is a file with neither
  a module nor a package;
* a required cover point is not found in the data or has a count of 0, or
  the data holds a cover point that is not listed.

The data of a known failure is left out of the merge, so a point reached
only by a failing run counts as not hit. The list is empty at present.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``build/coverage/regress.json``
     - the binary's SHA-256 and every run's result and data file SHA-256,
       written by ``make test``
   * - ``build/coverage/dat/<test>.<seed>.dat``
     - counters of one run
   * - ``build/coverage/runs.txt``
     - the data files merged
   * - ``build/coverage/merged.dat``
     - merged counters
   * - ``build/coverage/coverage.info``
     - the same data in lcov format
   * - ``build/coverage/annotated/``
     - sources with counts, where ``%000000`` marks a point never hit
   * - ``build/coverage/summary.txt``
     - totals from ``verilator_coverage``, before exclusions
   * - ``build/coverage/report.txt``
     - the per-unit table, the figures against the target, the cover
       points with their counts and every uncovered or excluded point

The exclusions and the lists of required and pending cover points are kept
in ``dv/coverage.mk``. The report is made by
``dv/cover/coverage_report.py``.

What is counted
---------------

Verilator places one line point on each block of statements and one branch
point on each arm of an ``if``, a ``case`` item and a conditional operator.
Points are kept per instance, except that the copies of a generate loop
share one set (``gen_lane[*]``). A point counts as covered when any run hits
it once. A unit is one module file of ``rtl/eul.f``, and the packages are
not units. A unit whose lines or branches fall below 90% fails the run, and
a unit without branch points is judged on its lines alone. A unit with no
point counted at all also fails, because its figure cannot be measured.
The one accepted case is a unit whose only points are assertion-only code,
which the report lists as not measured. That is ``eul_top``, whose
procedural code all sits inside ```ifndef SYNTHESIS`` and whose other
contents are instances and continuous assignments without conditional
operators. Functions declared in packages are not instrumented, so the arms
of ``sat_mag`` in ``eul_sum_pkg`` and of the bank maps in ``eul_csr_pkg``
are not measured.

Verilator 5.052 leaves the counter of an ``if`` arm that ends in ``return``
at zero, although the arm runs. A function declared in a module must
therefore assign a result variable in each arm and return it once at the
end, as ``decode`` and ``gain_et`` in ``eul_cal``, ``pair_class`` in
``eul_gdl_eng`` and ``order_pair`` and ``pair_obj`` in ``eul_gdl_pair`` do.
The early returns of the package functions do not matter, because those are
not measured.

A function called only from a constant expression, such as a parameter or
a generate condition, runs during elaboration, and its points stay at zero.
Such functions are excluded. A function with constant arguments that is
also called from procedural code is counted, because Verilator runs its
body, with its counters, in the model. The lane and slot placement of
``eul_gdl_pair`` (``order_pair``, ``slot_pair`` and ``pair_obj``) is such a
case and is counted, while ``list_slot``, which only the schedule checks
call, is excluded.

A cover point is a ``cover property`` whose count is the number of clock
cycles in which its expression held. A point bound into a module with
several instances (``eul_gdl_eng``) is counted as the sum over the
instances. The bind modules are compiled with ``coverage_off``, so they add
no line or branch points of their own.

Cover points
------------

Each bind module takes the signals of its unit by name. The lane-error
kinds are told apart in the bind module of ``eul_lnk``, which keeps the
start flag and crossing-number result of word 3 of each lane's frame until
the frame ends. The counts are those of the run given under Results.

.. list-table::
   :header-rows: 1
   :widths: 22 12 46 20

   * - Cover point
     - Unit
     - Event
     - Count
   * - ``EgSeamTie``
     - ``eul_egc``
     - seed at column 63 beside an equal EM tower at column 0 of its ring
     - 637
   * - ``JetSeamTie``
     - ``eul_jet``
     - peak at super-tower column 31 beside an equal central sum at column 0
     - 17820
   * - ``EgRingFirst``
     - ``eul_egc``
     - e/gamma candidate in ring 0
     - 8755
   * - ``EgRingLast``
     - ``eul_egc``
     - e/gamma candidate in ring 19
     - 4574
   * - ``MarkerSwapBusy``
     - ``eul_top``
     - bank swap applied at a marker crossing while the derandomizer holds
       six records
     - 75
   * - ``AllTracksInWindow``
     - ``eul_trk``
     - all 80 tracks of a crossing pass the quality cut and lie in the
       window of one valid cluster
     - 243
   * - ``ResyncMidOrbit``
     - ``eul_tcs``
     - resync applied at a crossing other than a marker crossing while
       trigger-enable is high
     - 115
   * - ``CalCrcError``, ``TrkCrcError``, ``MuoCrcError``
     - ``eul_lnk``
     - locked frame with a CRC error on a calorimeter, track or muon lane
     - 16, 11, 10
   * - ``CalSlipError``, ``TrkSlipError``, ``MuoSlipError``
     - ``eul_lnk``
     - locked frame with a crossing number other than the expected one
     - 14, 7, 7
   * - ``CalStartError``, ``TrkStartError``, ``MuoStartError``
     - ``eul_lnk``
     - locked frame without its start flag
     - 12, 9, 7
   * - ``CalValidError``, ``TrkValidError``, ``MuoValidError``
     - ``eul_lnk``
     - locked frame with a word sent with valid low
     - 12, 6, 6
   * - ``RuleVeto0`` to ``RuleVeto3``
     - ``eul_tcs``
     - wanted accept at a decision while the rule is broken
     - 9756, 2726, 1706, 614
   * - ``CondCountHolds``
     - ``eul_gdl_eng``
     - count condition (type 1) true
     - 217301
   * - ``CondSumBitHolds``
     - ``eul_gdl_eng``
     - sum-bit condition (type 2) true
     - 54205
   * - ``CondTrueHolds``
     - ``eul_gdl_eng``
     - true condition (type 3) true
     - 105924
   * - ``CondPairHolds``
     - ``eul_gdl_eng``
     - pair condition (type 4) true
     - 56025
   * - ``StallFirstBeat``
     - ``eul_daq``
     - ``m_axis_tvalid_o`` high and ``m_axis_tready_i`` low at the first beat
       of a record
     - 3057
   * - ``StallLastBeat``
     - ``eul_daq``
     - the same at the last beat
     - 1234
   * - ``JetPileupClamp``
     - ``eul_jet``
     - window occupancy of 512, so the pile-up bin is clamped at 15
     - 588
   * - ``AllPhasesMarked``
     - ``eul_lnk``
     - failed candidate frame of a hunting lane that sets its tenth
       bad-phase mark, which clears all ten
     - 16
   * - ``TauIsolated``, ``TauNotIsolated``
     - ``eul_tau``
     - valid tau in a tau row with its isolation flag set, and with it clear
     - 144112, 24390
   * - ``TauSeamTie``
     - ``eul_tau``
     - tau seed at super-tower column 31 beside an equal super-tower at
       column 0
     - 256
   * - ``TauListFullTie``
     - ``eul_top``
     - sorted tau list of eight valid taus with equal ETs in two neighbouring
       entries
     - 279
   * - ``CondTauHolds``
     - ``eul_gdl_eng``
     - count condition (type 1) on the tau list true
     - 7789
   * - ``VtxAtBinZero``
     - ``eul_trk``
     - vertex found at z bin 0
     - 2253
   * - ``VtxUpperEdge``
     - ``eul_trk``
     - vertex at bin 30 from tracks only in bin 31
     - 149
   * - ``VtxWindowTie``
     - ``eul_trk``
     - two equal largest vertex windows, the lower bin taken
     - 36013
   * - ``VtxNoneWithTracks``
     - ``eul_trk``
     - crossing with valid tracks and no vertex
     - 457
   * - ``VtxJump``
     - ``eul_trk``
     - back-to-back crossings whose vertex bins differ by 16 or more
     - 15347
   * - ``MatchAssocOnly``
     - ``eul_trk``
     - track kept out of a matching window by association alone
     - 866
   * - ``IsoAssocOnly``
     - ``eul_trk``
     - track kept out of an isolation window by association alone
     - 1622
   * - ``QualityAtQmin``
     - ``eul_trk``
     - track with quality at a matching cut above 0 in a window
     - 4860
   * - ``QualityAtIsoQmin``
     - ``eul_trk``
     - track with quality at an isolation cut above 0 in a window
     - 1431
   * - ``QualityAtVtxQmin``
     - ``eul_trk``
     - track with quality at a vertex cut above 0 weighed
     - 30029
   * - ``AssocAtVtxDz``
     - ``eul_trk``
     - track associated at exactly ``vtx_dz`` bins from the vertex
     - 24166
   * - ``AssocMatchSwap``
     - ``eul_trk``
     - ``assoc_match`` differing between two consecutive crossings
     - 34
   * - ``IsoSumSaturated``
     - ``eul_trk``
     - isolation sum saturated at 32,767
     - 90
   * - ``IsoBestInside``
     - ``eul_trk``
     - best matched track inside the isolation set of a valid entry
     - 31706
   * - ``IsoBestOutside``
     - ``eul_trk``
     - best matched track outside the isolation set of a valid entry
     - 688
   * - ``CondTrkIsoHolds``
     - ``eul_gdl_eng``
     - e/gamma count condition with track isolation required true
     - 4559
   * - ``PairTrkIsoHolds``
     - ``eul_gdl_eng``
     - pair condition with track isolation required on an e/gamma leg true
     - 33825
   * - ``RecordVertexFound``
     - ``eul_daq``
     - record written with a vertex found
     - 15673
   * - ``CondScoreHolds``, ``CondScoreFails``, ``CondScoreNegThrHolds``
     - ``eul_gdl_eng``
     - score condition true, false, and true with a negative threshold
     - 740920, 671125, 551003
   * - ``ScoreVectorNegative``, ``ScoreVectorPositive``
     - ``eul_gdl``
     - negative and positive score entering the trigger vector
     - 20847, 20453
   * - ``RecordScoreNegative``
     - ``eul_daq``
     - record written with a negative score
     - 3294
   * - ``BdtErrorWhilePending``
     - ``eul_csr``
     - tree-table access answered with PSLVERR while a swap is pending
     - 187
   * - ``BdtAccessInClear``
     - ``eul_csr``
     - tree-table access set up while the clear after reset runs, which
       ``eul_csr`` holds back until every clear is over
     - 6
   * - ``CopyBdtFirst``
     - ``eul_csr``
     - tree-table copy after a swap done before the other tables' copies
     - 5040
   * - ``BdtLane0Leaf0`` to ``BdtLane1Leaf15``
     - ``eul_bdt``
     - each of the 16 leaf indices reached in each of the two tree lanes
     - 6621 to 1072731
   * - ``BdtFeatAtThreshold``, ``BdtFeatIndexHigh``, ``BdtThresholdZero``
     - ``eul_bdt``
     - node whose feature equals its threshold above 0, node on a feature
       index from 48 to 63 with a threshold above 0, node at threshold 0 in
       a tree with a node above 0
     - 99459, 154754, 220421
   * - ``BdtEgLeadInvalid``, ``BdtJetLeadInvalid``, ``BdtMuLeadInvalid``,
       ``BdtTauLeadInvalid``
     - ``eul_bdt``
     - valid and invalid entries among the leading four of a list
     - 77442, 23666, 50590, 66586
   * - ``BdtScoreLowest``, ``BdtScoreHighest``, ``BdtScoreNegative``,
       ``BdtScorePositive``
     - ``eul_bdt``
     - score of -32768, of 32752, below 0 and above 0
     - 2651, 2987, 20847, 20453
   * - ``BdtAccessWaited``, ``BdtCopyDone``
     - ``eul_bdt``
     - tree-table access waiting behind a pipeline read, copy done
     - 122699, 504
   * - ``BdtNodeWrite``, ``BdtLeafWrite``, ``BdtNodeRead``, ``BdtLeafRead``
     - ``eul_bdt``
     - node and leaf words written and read
     - 12114, 20179, 4097, 4118


The spy and playback buffer adds 35 required points, with the counts of the
run given under Results:

.. list-table::
   :header-rows: 1

   * - Points
     - Unit
     - Event
     - Count
   * - ``SpyArmFromIdle``, ``SpyArmFromDone``
     - ``eul_spy``
     - armed from idle and again from done
     - 33, 21
   * - ``SpyOrbitBegins``, ``SpyMissed``
     - ``eul_spy``
     - the run's orbit begun at a marker after arming, and a later marker before the start crossing (MISSED)
     - 49, 8
   * - ``SpyRunStarts``, ``SpyRunStartsAtMarker``, ``SpyRunDone``
     - ``eul_spy``
     - run started, started at the marker crossing itself (start number 0), finished after its count
     - 46, 5, 38
   * - ``SpyDisarmedArmed``, ``SpyDisarmedRunning``, ``SpyDisarmedInOrbit``
     - ``eul_spy``
     - disarm taking effect while armed, in the middle of a run, and after the orbit began
     - 8, 6, 8
   * - ``SpyRunOfOne``, ``SpyRunOfTwelve``
     - ``eul_spy``
     - runs of one and of twelve crossings finished
     - 5, 28
   * - ``SpyCaptureOnly``, ``SpyPlaybackOnly``, ``SpyMixedModes``
     - ``eul_spy``
     - run crossing with every lane in spy mode, every lane in playback, and both
     - 293, 96, 33
   * - ``SpyPlayTakingPart``, ``SpyPlayNotTakingPart``, ``SpyCaptureNotTakingPart``
     - ``eul_spy``
     - lane playing back a crossing it took part in and one it did not, spy lane captured as not taking part
     - 129, 37, 97
   * - ``SpyPartReserved``
     - ``eul_spy``
     - reserved ``SPY_PART`` word accessed
     - 512
   * - ``SpyCtrlRefusedArmed``, ``SpyCtrlRefusedRunning``, ``SpyWindowRefusedArmed``, ``SpyWindowRefusedRunning``
     - ``eul_csr``
     - control write or ARM, and window access, refused while armed and while running
     - 24, 24, 20, 18
   * - ``SpyArmAndDisarm``, ``SpyArmInClear``, ``SpyCountRefused``
     - ``eul_csr``
     - ARM with DISARM, ARM during the clear after reset, a count outside 1 to 12, each refused
     - 12, 2, 12
   * - ``SpyWordRead``, ``SpyWordWrite``, ``SpySideRead``, ``SpySideWrite``, ``SpyPartRead``, ``SpyPartWrite``
     - ``eul_csr``
     - each window word kind read and written
     - 141153, 23106, 141137, 23104, 2258, 368
   * - ``SpyWindowInClear``, ``SpyDisarmArmed``, ``SpyDisarmRunning``
     - ``eul_csr``
     - window access held back during the clear, DISARM accepted while armed and while running
     - 8, 8, 6

``SpyWindowWaitsForRow`` (a window request held back by ``eul_spy`` while a
run's last row is still to be written) is measured but not required. The
state leaves armed or running at the boundary in which that row is
written, and ``eul_csr`` passes a request on a cycle after its setup, so
with this schedule no request meets a row write.

``CopyWaitsForBdt`` (the other tables' copies done before the tree table's)
is measured but not required. The copy request comes a fixed number of
cycles after the marker crossing starts, so the copies end in the same
order in every swap, and with this schedule the tree table ends first.
The counts of the boosted-tree points other than ``BdtAccessInClear`` are
those of the first ``.ci/run`` with the score. That run failed on
``BdtAccessInClear``, which then sat in ``eul_bdt``, where ``eul_csr`` never
lets an access arrive during the clear. The point moved to ``eul_csr``, and
its count is that of the second run, whose line, branch and other cover
figures are the same.

A condition of type 0 can never be true, so it has no point.
``CondPairHolds`` (a pair condition of type 4 true) is a required point
like the others, with a count of 56025.

The tests ``cover_pileup_clamp``, ``cover_phase_marks``, ``cover_swap_busy``,
``cover_rules`` and ``cover_tracks_window`` (``dv/tb/tests_cover.cpp``) give
the stimulus that the other tests of the list do not. They are checked by
the model and the testbench's own checks in the same way as every other
test.

Results
-------

Measured by the ``make coverage`` of ``.ci/run`` on two cores, on the 180
runs of the regression list, all of which passed, with the boosted-tree
score. After the exclusions below, 962 of 963 line points (99.9%) and 1,168
of 1,168 branch points (100.0%) were hit, and all 112 required cover points.
With the spy and playback buffer, ``make coverage`` after a ``make test``
(210 passed, 0 failed, three runs at a time on the build machine) gave 1,007 of 1,008 line
points (99.9%) and 1,266 of 1,266 branch points (100.0%), with all 147
required cover points hit. After the split of ``eul_csr`` and ``eul_trk``,
the shared table-access answer (``eul_gdl_word``), the removal of the
feature holds of ``eul_bdt`` and the tests ``csr_map`` and ``spy_run``,
``make coverage`` after a ``make test`` (216 passed, 0 failed, three runs at
a time) gives 1,020 of 1,021 line points (99.9%) and 1,212 of 1,212 branch
points (100.0%), with all 147 required cover points hit. The table is that
run. The new units ``eul_trk_vtx``, ``eul_gdl_word`` and ``eul_csr_regs``
are at 100% of their lines and branches. With the copy of the window
request in ``eul_spy`` and the test ``spy_window_timing``, the two-core
``.ci/run`` gave 1,025 of 1,026 line points and 1,214 of 1,214 branch
points, with all 147 required cover points hit. With the five-word output
buffer of ``eul_daq``, the lock rule for a shared crossing number and the
tests ``daq_rate``, ``daq_rule_rate``, ``twin_marker`` and
``orbit_wrap_lock``, the two-core ``.ci/run`` gave 1,025 of 1,026 line
points and 1,216 of 1,216 branch points (``eul_lnk_lane`` 24 of 24 and 66 of 66, ``eul_lnk_time`` 3 of 3 and
8 of 8, ``eul_daq`` 43 of 43 and 83 of 83), with all 147 required cover
points hit. The per-unit table below was not written again from those runs.
Every unit meets 90% of its lines and of its branches. ``eul_top`` is not
measured, for the reason given under What is counted.

.. list-table::
   :header-rows: 1
   :widths: 22 20 12 20 12 14

   * - Unit
     - Line points
     - Lines
     - Branch points
     - Branches
     - Excluded
   * - ``eul_rst_sync``
     - 1/1
     - 100.0%
     - 2/2
     - 100.0%
     - 0
   * - ``eul_ram_1r1w``
     - 30/30
     - 100.0%
     - 78/78
     - 100.0%
     - 2
   * - ``eul_ram_1rw``
     - 2/2
     - 100.0%
     - 8/8
     - 100.0%
     - 0
   * - ``eul_lnk_time``
     - 3/3
     - 100.0%
     - 8/8
     - 100.0%
     - 0
   * - ``eul_lnk_lane``
     - 24/24
     - 100.0%
     - 64/64
     - 100.0%
     - 11
   * - ``eul_lnk``
     - 10/10
     - 100.0%
     - 12/12
     - 100.0%
     - 4
   * - ``eul_spy``
     - 31/31
     - 100.0%
     - 56/56
     - 100.0%
     - 0
   * - ``eul_cal_tbl``
     - 23/23
     - 100.0%
     - 26/26
     - 100.0%
     - 3
   * - ``eul_cal``
     - 27/27
     - 100.0%
     - 16/16
     - 100.0%
     - 4
   * - ``eul_egc_blk``
     - 18/18
     - 100.0%
     - 0/0
     - -
     - 0
   * - ``eul_egc``
     - 16/16
     - 100.0%
     - 22/22
     - 100.0%
     - 4
   * - ``eul_jet``
     - 43/43
     - 100.0%
     - 28/28
     - 100.0%
     - 4
   * - ``eul_sum_dot``
     - 32/32
     - 100.0%
     - 40/40
     - 100.0%
     - 0
   * - ``eul_sum_ht``
     - 28/28
     - 100.0%
     - 44/44
     - 100.0%
     - 1
   * - ``eul_sum``
     - 26/26
     - 100.0%
     - 35/35
     - 100.0%
     - 5
   * - ``eul_tau``
     - 30/30
     - 100.0%
     - 30/30
     - 100.0%
     - 5
   * - ``eul_muo``
     - 29/29
     - 100.0%
     - 44/44
     - 100.0%
     - 6
   * - ``eul_srt_row``
     - 68/68
     - 100.0%
     - 40/40
     - 100.0%
     - 0
   * - ``eul_srt_merge``
     - 66/66
     - 100.0%
     - 30/30
     - 100.0%
     - 0
   * - ``eul_srt_final``
     - 72/72
     - 100.0%
     - 42/42
     - 100.0%
     - 0
   * - ``eul_srt``
     - 5/5
     - 100.0%
     - 12/12
     - 100.0%
     - 0
   * - ``eul_trk_vtx``
     - 25/25
     - 100.0%
     - 16/16
     - 100.0%
     - 10
   * - ``eul_trk``
     - 52/52
     - 100.0%
     - 52/52
     - 100.0%
     - 4
   * - ``eul_gdl_tbl``
     - 54/54
     - 100.0%
     - 96/96
     - 100.0%
     - 21
   * - ``eul_gdl_word``
     - 8/8
     - 100.0%
     - 16/16
     - 100.0%
     - 0
   * - ``eul_gdl_pair``
     - 30/30
     - 100.0%
     - 46/46
     - 100.0%
     - 17
   * - ``eul_gdl_eng``
     - 41/42
     - 97.6%
     - 32/32
     - 100.0%
     - 2
   * - ``eul_gdl_algo``
     - 8/8
     - 100.0%
     - 16/16
     - 100.0%
     - 0
   * - ``eul_gdl``
     - 36/36
     - 100.0%
     - 36/36
     - 100.0%
     - 5
   * - ``eul_bdt``
     - 44/44
     - 100.0%
     - 36/36
     - 100.0%
     - 4
   * - ``eul_tcs_rules``
     - 14/14
     - 100.0%
     - 22/22
     - 100.0%
     - 8
   * - ``eul_tcs_rate``
     - 15/15
     - 100.0%
     - 32/32
     - 100.0%
     - 0
   * - ``eul_tcs``
     - 22/22
     - 100.0%
     - 44/44
     - 100.0%
     - 9
   * - ``eul_daq``
     - 43/43
     - 100.0%
     - 83/83
     - 100.0%
     - 29
   * - ``eul_csr_bank``
     - 12/12
     - 100.0%
     - 2/2
     - 100.0%
     - 0
   * - ``eul_csr_regs``
     - 16/16
     - 100.0%
     - 20/20
     - 100.0%
     - 4
   * - ``eul_csr``
     - 14/14
     - 100.0%
     - 24/24
     - 100.0%
     - 14
   * - ``eul_top``
     - 0/0
     - -
     - 0/0
     - -
     - 15
   * - ``eul_pkg``
     - 2/2
     - 100.0%
     - 2/2
     - 100.0%
     - 0
   * - total
     - 1,020/1,021
     - 99.9%
     - 1,212/1,212
     - 100.0%
     - 191

The unit testbenches under ``dv/<unit>/`` are not part of the measurement.
Only the top-level regression list is run.

Exclusions
----------

An excluded point is left out of both the hit and the total counts. Each
exclusion in ``dv/coverage.mk`` names its source line by text, not by
number, and ``make coverage`` fails when that text no longer matches exactly
one line.

.. list-table::
   :header-rows: 1
   :widths: 22 30 8 40

   * - Unit
     - Code
     - Points
     - Reason
   * - every unit
     - lines inside ```ifndef SYNTHESIS`` and uses of the macros of
       ``eul_assert.svh``
     - 140
     - Assertion-only code, compiled out of the netlist. Two of these points
       are not hit, the saturation arms of the 32-bit ``EUL_SINCE_RESET``
       counters in ``eul_trk`` and ``eul_gdl``.
   * - ``eul_csr``, ``eul_cal_tbl``
     - ``default`` arm of the swap and table-access state machines
     - 2
     - The four states fill the 2-bit encoding, so no value reaches the
       default arm.
   * - ``eul_gdl``
     - the shift loop of ``sums_q``
     - 1
     - ``SumHold`` is 1 with the package timing, so the loop body is empty.
   * - ``eul_sum``
     - the zero arm of ``col_lat_q[c] <= ColBuilt[c] ? ...``
     - 1
     - Every column is built at the default ``NumBuiltGroups``, so the zero
       of a column not built is never taken.
   * - ``eul_sum_ht``
     - the loop over the jet slots not built
     - 1
     - Every jet slot is built at the default ``NumBuiltJets``, so the loop
       body is empty.
   * - ``eul_muo``
     - the loop over the muon lanes not built, and its loop over the two
       candidate sets
     - 2
     - Every muon lane is built at the default ``NumBuiltMuoLanes``, so the
       loop body is empty.
   * - ``eul_gdl_eng``
     - ``else`` of ``i < NumEgSorted`` and ``i < NumJetSorted``
     - 2
     - ``NumObjSlots`` equals both list lengths, so the bound always holds.
   * - ``eul_gdl_pair``
     - ``list_slot()``
     - 13
     - A constant function, called only by the schedule checks of the
       generate conditions, so it runs during elaboration and never at run
       time.
   * - ``eul_daq``
     - empty-queue arm of the ``err_lo_q`` load
     - 1
     - A trigger vector always finds its lane-error entry queued, as
       assertion ``VectorHasLaneErrors`` checks.
   * - ``eul_ram_1r1w``
     - ``else`` of ``we_i`` and of ``re_i`` in the lane buffer instance
     - 2
     - The lane buffer ties both enables high. The other instances are
       counted.

The simulation model of the RAM read port (the ```else`` of ```ifdef
SYNTHESIS`` in ``eul_ram_1r1w`` and ``eul_ram_1rw``) is counted, because it
stands in for the macro's behaviour rather than checking it.

Uncovered points
----------------

One line point is left uncovered after the exclusions, the ``default``
arm of ``pair_class`` in ``eul_gdl_eng``. It cannot be reached. The case
is evaluated only when the larger of the two object codes is below
``ObjNone``, so both codes are e/gamma, jet or muon with the smaller first,
and the six listed items take every such value. The point is counted rather
than excluded. Two excluded assertion-only points are not
hit, as listed under Exclusions.

The arms of ``decode`` and ``gain_et`` in ``eul_cal``, of ``pair_class`` in
``eul_gdl_eng`` and of ``order_pair`` and ``pair_obj`` in ``eul_gdl_pair``,
which the tool had counted as zero while they ended in ``return``, are
counted and hit since those functions were given a single ``return``.

Run time
--------

The figures below were measured while ``make coverage`` still built its own
harness and ran the list a second time after ``make test``. Since the two
targets share one run, ``make coverage`` takes seconds after ``make test``,
and the time of the build and the runs is counted in ``make test`` (see the
README for the CI figure).

On the final design, with pair conditions and rate counters,
``make coverage COVERAGE_JOBS=8`` took 9 min 20 s of wall time, beside a
mutant run on the same machine. Before that, ``make coverage
COVERAGE_JOBS=2`` from an empty ``build/coverage`` took 18 min 26 s of wall
time and 14 min 51 s of user CPU time, on an 8-core
machine that other jobs kept at a load average of about 24. The same
target before the cover points and the five ``cover_`` tests were added
took 11 min 55 s at a load average below 5.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Wall time, loaded
     - Wall time, before
   * - Verilator and C++ compile of ``eul_top``
     - 843 s
     - 386 s
   * - testbench compile and link
     - 61 s
     - about 65 s
   * - runs of the list (sum of the runs' own times)
     - 96 runs, about 200 s (390 s)
     - 85 runs, about 260 s (512 s)
   * - merge, annotation and report
     - under 10 s
     - under 10 s

The compile of the Verilated model takes most of the time, and it depends
strongly on the load of the machine. At the same load the plain build of
``make harness`` took 475 s in Verilator and its C++ compile, and the 96
runs of the list took 327 s summed on it, so an instrumented run takes about
a fifth longer.
