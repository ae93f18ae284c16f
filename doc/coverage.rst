Coverage
========

Line and branch coverage is measured on a second Verilator build of
``eul_top``, made with the options of the top-level testbench plus
``--coverage-line`` and ``--coverage-user``. Toggle coverage is not built.
The testbench and the reference model are linked unchanged, and every test
and seed of ``dv/tests/cases/regression.txt`` runs once from random initial
state with assertions on. At the end of each run the testbench writes the
design's counters to a data file of its own, so runs can go in parallel.
``verilator_coverage`` merges the files, and the report is read from the
merged points.

The requirements set the target at 90% of the RTL's lines and of its
branches, with a written reason for every exclusion.

Running
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Action
   * - ``make coverage``
     - builds ``build/coverage/Vtb``, runs the regression list with it, merges
       the data and prints the table
   * - ``make coverage-harness``
     - builds the instrumented testbench only
   * - ``COVERAGE_JOBS=N``
     - parallel jobs of the build and of the runs, 4 unless given

``make coverage`` fails if the build fails, if any run of the list fails,
if the set of data files differs from the list's tests and seeds, if a line
of the merged data cannot be parsed, if an exclusion no longer matches its
source line, or if the totals it counts differ from the summary of
``verilator_coverage``. A figure under the target is printed as
``below target`` and does not fail the run. The target is not enforced yet,
and the run is not part of ``make test`` or CI.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``build/coverage/dat/<test>.<seed>.dat``
     - counters of one run
   * - ``build/coverage/merged.dat``
     - merged counters
   * - ``build/coverage/coverage.info``
     - the same data in lcov format
   * - ``build/coverage/annotated/``
     - sources with counts, where ``%000000`` marks a point never hit
   * - ``build/coverage/summary.txt``
     - totals from ``verilator_coverage``, before exclusions
   * - ``build/coverage/report.txt``
     - the per-unit table, the figures against the target and every
       uncovered or excluded point

What is counted
---------------

Verilator places one line point on each block of statements and one branch
point on each arm of an ``if``, a ``case`` item and a conditional operator.
Points are kept per instance, except that the copies of a generate loop
share one set (``gen_lane[*]``). A point counts as covered when any run hits
it once. A unit is one source file of ``rtl/eul.f``. The packages and
``eul_top``, which holds only instances and continuous assignments, carry no
points. Functions declared in packages are not instrumented either, so the
arms of ``sat_mag`` in ``eul_sum_pkg`` and of the bank maps in ``eul_csr_pkg``
are not measured.

``--coverage-user`` adds the design's ``cover property`` statements. The RTL
has none at present, so the report prints ``cover points: none in the
design``.

Results
-------

Measured by ``make coverage`` on the 85 runs of the regression list, all of
which passed. Before exclusions ``verilator_coverage`` reports 682 of 687 line
points (99.3%) and 819 of 830 branch points (98.7%). After the exclusions
below, both figures meet the target.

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
     - 15/15
     - 100.0%
     - 38/38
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
     - 59/60
     - 98.3%
     - 0
   * - ``eul_lnk``
     - 10/10
     - 100.0%
     - 12/12
     - 100.0%
     - 4
   * - ``eul_cal_tbl``
     - 23/23
     - 100.0%
     - 26/26
     - 100.0%
     - 1
   * - ``eul_cal``
     - 28/28
     - 100.0%
     - 16/18
     - 88.9%
     - 4
   * - ``eul_egc_blk``
     - 18/18
     - 100.0%
     - 0/0
     - none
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
     - 27/28
     - 96.4%
     - 4
   * - ``eul_sum_dot``
     - 32/32
     - 100.0%
     - 40/40
     - 100.0%
     - 0
   * - ``eul_sum_ht``
     - 27/27
     - 100.0%
     - 44/44
     - 100.0%
     - 0
   * - ``eul_sum``
     - 26/26
     - 100.0%
     - 34/34
     - 100.0%
     - 4
   * - ``eul_muo``
     - 29/29
     - 100.0%
     - 42/42
     - 100.0%
     - 4
   * - ``eul_srt_row``
     - 51/51
     - 100.0%
     - 30/30
     - 100.0%
     - 0
   * - ``eul_srt_merge``
     - 44/44
     - 100.0%
     - 20/20
     - 100.0%
     - 0
   * - ``eul_srt_final``
     - 48/48
     - 100.0%
     - 28/28
     - 100.0%
     - 0
   * - ``eul_srt``
     - 4/4
     - 100.0%
     - 10/10
     - 100.0%
     - 0
   * - ``eul_trk``
     - 38/38
     - 100.0%
     - 42/42
     - 100.0%
     - 4
   * - ``eul_gdl_tbl``
     - 20/20
     - 100.0%
     - 40/40
     - 100.0%
     - 0
   * - ``eul_gdl_eng``
     - 18/18
     - 100.0%
     - 14/14
     - 100.0%
     - 2
   * - ``eul_gdl_algo``
     - 8/8
     - 100.0%
     - 16/16
     - 100.0%
     - 0
   * - ``eul_gdl``
     - 27/27
     - 100.0%
     - 36/36
     - 100.0%
     - 5
   * - ``eul_tcs_rules``
     - 14/14
     - 100.0%
     - 22/22
     - 100.0%
     - 0
   * - ``eul_tcs``
     - 22/22
     - 100.0%
     - 42/42
     - 100.0%
     - 0
   * - ``eul_daq``
     - 41/41
     - 100.0%
     - 75/75
     - 100.0%
     - 13
   * - ``eul_csr_bank``
     - 10/10
     - 100.0%
     - 2/2
     - 100.0%
     - 0
   * - ``eul_csr``
     - 20/20
     - 100.0%
     - 42/42
     - 100.0%
     - 3
   * - Total
     - 662/662
     - 100.0%
     - 797/801
     - 99.5%
     - 54

Branch coverage of ``eul_cal`` is below target, for the tool reason given
under the uncovered points. The unit testbenches under ``dv/<unit>/`` are not
part of the measurement. Only the top-level regression list is run.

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
     - 44
     - Assertion-only code, compiled out of the netlist. Two of these points
       are not hit, the saturation arms of the 32-bit ``EUL_SINCE_RESET``
       counters in ``eul_trk`` and ``eul_gdl``.
   * - ``eul_csr``
     - ``mapped_words()``
     - 2
     - A constant function, run during elaboration for ``BankMapped`` and
       never at run time.
   * - ``eul_csr``, ``eul_cal_tbl``
     - ``default`` arm of the swap and table-access state machines
     - 2
     - The four states fill the 2-bit encoding, so no value reaches the
       default arm.
   * - ``eul_gdl``
     - the shift loop of ``sums_q``
     - 1
     - ``SumHold`` is 1 with the package timing, so the loop body is empty.
   * - ``eul_gdl_eng``
     - ``else`` of ``i < NumEgSorted`` and ``i < NumJetSorted``
     - 2
     - ``NumObjSlots`` equals both list lengths, so the bound always holds.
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

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Unit
     - Point
     - Reason
   * - ``eul_cal``
     - ``seg == 0`` arm of ``decode``
     - Not counted by the tool. Verilator 5.052 leaves the counter of an
       ``if`` arm that ends in ``return`` at zero, as a small function of the
       same shape, run outside the project, also showed. The arm does run,
       on 103,780,652 of the 105,106,944 calls, that is every call minus
       those counted on the ``else`` arm.
   * - ``eul_cal``
     - saturation arm of ``gain_et``
     - The same tool limit. By the same count the arm runs on 431,667 calls.
   * - ``eul_jet``
     - clamp of the pile-up bin to 15 in ``peak_bin_q``
     - The clamp acts only at a window occupancy of 512 or more. No test
       generates that much occupancy.
   * - ``eul_lnk_lane``
     - clearing of the bad-phase marks when all ten are set
     - No test makes a hunting lane fail candidate frames at all ten start
       phases between two marker crossings.

The two ``eul_cal`` points are left in the figure as uncovered, because an
exclusion is kept for code that cannot run, and these arms do run.
