Gate-level checks
=================

The synthesized netlist is checked in two ways. Without ``GLS_UNIT`` both
checks take the netlist that ``make synth`` writes for the whole block; with
``GLS_UNIT=<unit>`` one unit is synthesized on its own by the scripts of
``make synth``, with the parameters that ``eul_top`` gives its instance, so
the three shapes of ``eul_srt`` are three netlists. Every unit and sorter
shape has passed both checks this way, and the whole netlist of release
2.0 passes both in one build from a clean tree (see `Whole block`_).

``make gls GLS_UNIT=<unit>`` puts the unit's netlist in place of its
instance in a copy of ``eul_top``, keeps the rest in RTL, and runs the
``smoke`` test of the top-level testbench (seed 1) against the reference
model. The cell models are continuous assignments made from the Liberty
functions of the cells, so the netlist runs in two states and without
delays.

``make gls-reset GLS_UNIT=<unit>`` compiles the unit's netlist alone in
Icarus with the ASAP7 RVT cell models and the behavioural RAM models, whose
contents and read registers start unknown. Reset is held for six cycles with
every input at a known value, and the test runs 60 cycles after its release.
Every output field of the unit outside arrays whose name ends in valid,
ready, start, strobe, last, done, busy, ack, req, accept, slverr, resync,
clear, clr, copy or swap is checked for a known value before the first clock edge, in every
cycle of reset and in every cycle after it.

``make gls`` and ``make gls-reset`` without ``GLS_UNIT`` run the same two
checks on the whole netlist: the ``smoke`` test with no RTL left, and
``dv/gls/tb_reset.sv`` in Icarus. That testbench holds reset for six cycles
and runs 48 cycles after its release. At every falling clock edge it checks
that ``l1a_valid_o``, ``l1a_accept_o``, ``m_axis_tvalid_o``,
``m_axis_tlast_o``, ``pready_o`` and ``pslverr_o`` are known, in reset also
that ``pready_o``, ``m_axis_tvalid_o`` and ``l1a_valid_o`` are 0, and after
release it reads the ID register through APB and compares it. It does not
check before the first clock edge. The result line of ``make gls`` names
the netlist as ``dut=gate`` for the whole block and ``dut=gate:<unit>`` for
one unit's netlist in the RTL around it.

``make gls-units`` and ``make gls-reset-units`` run every unit in turn and
print one line each. Neither check is part of CI. Each step runs under the
address-space limit ``GLS_MEM_KB`` (6,000,000 KB unless given) and
``/usr/bin/time -v``, whose records are the ``*.time`` files beside the
results. The Icarus compile and run of the whole netlist take the limit
``GLS_RESET_MEM_KB`` (20,000,000 KB unless given) instead, because that
compile peaks at 15.2 GB. The default leaves about 5 GB above the peak and
fits a machine of 24 GB with nothing else running.

Netlist preparation
-------------------

``read_slang --keep-hierarchy`` gives every instance a module of its own, so
the 64 algorithm units of ``eul_gdl`` are 64 modules, and Verilator inlines
every module that has one instance. Before the preparation below, a unit's
netlist was therefore verilated as one flat module, and the build of
``eul_gdl`` (312,270 cells) stopped with an allocation failure at the 6 GB
limit after 38 minutes.

``gls_unit.py netlist`` writes the netlist that both checks read
(``build/gls*/netlist.v``). It gives every module a plain name under the
name of the top, keeps one copy of modules whose text is the same, and lists
every module of at least 1,000 cells, with its submodules, as a
hierarchical block in ``hier.vlt``. ``make gls GLS_UNIT=<unit>`` passes
``--hierarchical`` and that file to Verilator, which verilates and compiles
each block on its own and links the blocks into the model, and the unit's top
is a block as well. Without ``GLS_UNIT`` the same blocks are built one at a
time from a file per module (`Whole block`_), and ``eul_top`` is the
Verilator top. The cells of a module that is not a block are still
flattened into the block above it.

Two costs come with Verilator's own hierarchical build. Every block's
Verilator run reads all the sources again, and each instance of a block costs memory in the run of the
module around it: measured alone, four instances of an engine block of ``eul_gdl`` (4,284 port bits) took about 25 MB each, and 64
instances of its algorithm block (266 port bits) about 5 MB each. The top's
own Verilator run stays alive while the blocks are built, 1.8 GB for
``eul_gdl``, and at ``GLS_JOBS=2`` (the default) two block runs go side by
side, each under the limit, so a build can take up to twice ``GLS_MEM_KB``
and more.

.. list-table:: Modules before and after the preparation
   :header-rows: 1

   * - Netlist
     - Cells
     - Modules
     - Kept
     - Blocks
   * - ``eul_tcs``
     - 10,382
     - 5
     - 5
     - 3
   * - ``eul_gdl``
     - 312,270
     - 86
     - 9
     - 7
   * - whole block, release 1.0
     - 1,170,860
     - 314
     - 48
     - 37
   * - whole block, release 2.0
     - 1,316,704
     - 329
     - 63
     - 49

In ``eul_gdl`` the 64 algorithm units are one module and 15 of the 16
condition engines another; the first engine differs from the others in its
text. The RAM macros are behavioural models in ``dv/gls`` in both checks.

Results
-------

Every unit and sorter shape passes ``smoke`` with its netlist built in the
blocks above, and the reset check from X. ``smoke`` checked 335 decisions
and 91 records of each run (3,450 cycles) with no mismatch and no
assertion. The twelve units other than ``eul_gdl`` and ``eul_tcs`` were
run one after another with ``make gls GLS_UNIT=<unit> GLS_JOBS=2`` and the
default ``GLS_MEM_KB``, beside two layout runs. The times are those of the
synthesis, the cell mapping and the Verilator build with its C++ compile,
and peak memory is that of the largest step, which was the Verilator build
in every unit. Linking took 1 to 2 s and the test 4 to 8 s. ``eul_gdl`` and
``eul_tcs`` were run earlier under the same rules, with one build job.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Blocks
     - ``smoke``
     - Synthesis, mapping, Verilator build
     - Peak memory
   * - ``eul_lnk``
     - 80,475
     - 9
     - pass
     - 52 s, 35 s, 141 s
     - 1.59 GB
   * - ``eul_cal``
     - 161,161
     - 2
     - pass
     - 27 s, 45 s, 413 s
     - 3.80 GB
   * - ``eul_egc``
     - 198,628
     - 2
     - pass
     - 42 s, 42 s, 352 s
     - 3.79 GB
   * - ``eul_jet``
     - 55,226
     - 1
     - pass
     - 15 s, 11 s, 208 s
     - 1.44 GB
   * - ``eul_sum``
     - 70,775
     - 4
     - pass
     - 13 s, 14 s, 256 s
     - 1.63 GB
   * - ``eul_srt`` (e/gamma)
     - 81,227
     - 4
     - pass
     - 33 s, 19 s, 399 s
     - 2.45 GB
   * - ``eul_srt`` (jet)
     - 70,095
     - 4
     - pass
     - 35 s, 20 s, 518 s
     - 2.12 GB
   * - ``eul_srt`` (muon)
     - 10,466
     - 2
     - pass
     - 3 s, 2 s, 202 s
     - 0.66 GB
   * - ``eul_trk``
     - 29,286
     - 1
     - pass
     - 8 s, 5 s, 102 s
     - 0.73 GB
   * - ``eul_muo``
     - 45,259
     - 1
     - pass
     - 15 s, 16 s, 234 s
     - 1.12 GB
   * - ``eul_gdl``
     - 312,270
     - 7
     - pass
     - 31 min 25 s in all, at ``GLS_MEM_KB=8000000``
     - 6.7 GB
   * - ``eul_tcs``
     - 10,382
     - 3
     - pass
     - 6 min in all, one job
     - 0.62 GB
   * - ``eul_daq``
     - 9,447
     - 1
     - pass
     - 2 s, 2 s, 133 s
     - 0.59 GB
   * - ``eul_csr``
     - 36,596
     - 2
     - pass
     - 5 s, 13 s, 219 s
     - 0.86 GB

The table above was taken before the taus were added. With the taus, the
two new units and the units whose RTL changed were run again one after
another with ``GLS_JOBS=1``, beside layout runs and ``make mutants``:
``make gls`` and ``make gls-reset`` with ``GLS_UNIT`` set to ``eul_tau``,
``eul_srt_tau`` (the tau sorter), ``eul_jet``, ``eul_daq``, ``eul_csr`` and
``eul_gdl`` (with ``GLS_MEM_KB=8000000``, as before). ``smoke`` checked 339
decisions and 79 records of each run (3,487 cycles), whose records carry the
tau beats, with no mismatch and no assertion, and the reset check passed on
each.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Blocks
     - ``smoke``, reset check
     - Synthesis, mapping, Verilator build
     - Peak memory
   * - ``eul_tau``
     - 34,053
     - 1
     - pass, pass
     - 7 s, 8 s, 186 s
     - 0.85 GB
   * - ``eul_srt`` (tau)
     - 36,795
     - 4
     - pass, pass
     - 19 s, 11 s, 457 s
     - 1.12 GB
   * - ``eul_jet``
     - 55,240
     - 1
     - pass, pass
     - 14 s, 12 s, 311 s
     - 1.44 GB
   * - ``eul_daq``
     - 9,625
     - 1
     - pass, pass
     - 2 s, 2 s, 181 s
     - 0.62 GB
   * - ``eul_csr``
     - 37,289
     - 2
     - pass, pass
     - 4 s, 13 s, 331 s
     - 0.87 GB
   * - ``eul_gdl``
     - 317,826
     - 7
     - pass, pass
     - 127 s, 130 s, 1,517 s
     - 6.46 GB

The reset checks took under 15 s each at 0.1 to 0.7 GB, and 86 s at 3.6 GB
for ``eul_gdl``.

With the track vertex, association and isolation, ``eul_trk`` and the two
other units whose netlists changed beyond a field or two were run again one
after another with ``GLS_JOBS=1``, beside a layout, a synthesis run and
``make mutants``: ``make gls`` and ``make gls-reset`` with ``GLS_UNIT`` set
to ``eul_trk``, ``eul_daq`` and ``eul_csr``. ``smoke`` checked 339
decisions and 79 records of each run, with no mismatch and no assertion,
and the reset check passed on each. ``eul_gdl``, whose change is the
track-isolation term of the e/gamma selection and the vertex field of the
trigger vector, was not run again at gate level.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Blocks
     - ``smoke``, reset check
     - ``make gls`` in all, reset check
     - Peak memory
   * - ``eul_trk``
     - 61,139
     - 1
     - pass, pass
     - 4 min 35 s, 19 s
     - 1.60 GB
   * - ``eul_daq``
     - 9,749
     - 1
     - pass, pass
     - 1 min 46 s, 6 s
     - 0.67 GB
   * - ``eul_csr``
     - 37,979
     - 2
     - pass, pass
     - 3 min 34 s, 17 s
     - 0.94 GB

With the boosted-tree score, the new unit and the two units whose
netlists changed beyond a field or two were run again one after another
with ``GLS_JOBS=2``, beside layouts and a synthesis run: ``make gls`` and
``make gls-reset`` with ``GLS_UNIT`` set to ``eul_bdt``, ``eul_daq`` and
``eul_csr``. ``smoke`` passed on each with no mismatch and no assertion,
and the reset check passed on each. The ``eul_bdt`` run was made before the
three-word output buffer of ``eul_daq``, whose RTL it kept around the
netlist, and ``smoke`` runs with the tree tables as cleared at reset, so it
checks the netlist's score of 0 and its table clear, not a trained tree.
A run of ``bdt_random`` on the same netlist was started and then stopped
to free memory for the layouts, and has not been made. ``eul_gdl``, whose
change is the score in its trigger vector and the score compare of its
engines, was not run again at gate level: its build needs 6.7 GB and 31
minutes, which did not fit beside the layouts.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - ``smoke``, reset check
     - ``make gls`` in all, reset check
     - Peak memory
   * - ``eul_bdt``
     - 26,370
     - pass (342 decisions, 70 records), pass
     - 10 min 22 s, 16 s
     - 0.80 GB
   * - ``eul_daq``
     - 10,570
     - pass (336 decisions, 82 records), pass
     - 4 min 0 s, 17 s
     - 0.67 GB
   * - ``eul_csr``
     - 38,698
     - pass (336 decisions, 82 records), pass
     - 6 min 58 s, 30 s
     - 0.96 GB

With the spy and playback buffer, the new unit and the two units whose
RTL changed were run with a test that drives the buffer instead of
``smoke``, one after another with ``GLS_JOBS=2`` beside layouts and a
synthesis run: ``make gls GLS_UNIT=<unit> GLS_TEST=<test> GLS_SEED=1`` and
``make gls-reset GLS_UNIT=<unit>``. ``spy_mixed`` captures, plays back in
mixed modes and writes the buffer through APB, ``spy_limits`` makes every
refused control and window access of ``eul_csr``, and ``spy_round_trip``
plays a captured run back through the playback select of every lane. Each
passed with no mismatch and no assertion. These runs were made before a
cleanup of ``eul_spy`` that removed a flip-flop which copied another and
left its behaviour unchanged, and were not made again after it. The reset
check of ``eul_spy``
checks one control field, the window answer, because its other outputs are
the buffer's read data, which is unknown until a row is read, and the
playback selects, which follow the mode register of ``eul_csr`` around it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Test, reset check
     - Verilator build, test run
     - Peak memory
   * - ``eul_spy``
     - 10,515 and 44 register files
     - ``spy_mixed`` pass (10,020 decisions, 2,999 records), pass
     - 1 min 47 s, 3 min 49 s
     - 0.69 GB
   * - ``eul_csr``
     - 38,929
     - ``spy_limits`` pass (6,867 decisions, 2,053 records), pass
     - 6 min 22 s, 3 min 53 s
     - 0.96 GB
   * - ``eul_lnk``
     - 84,115 and 76 register files
     - ``spy_round_trip`` pass (5,400 decisions, 16 records), pass
     - 2 min 30 s, 1 min 30 s
     - 1.75 GB

After the review of the RTL, the four units whose netlists it changed were
run with a test that exercises the change, one after another beside a
layout and a two-core ``.ci/run``: ``make gls GLS_UNIT=<unit>
GLS_TEST=<test>`` (seed 1) and ``make gls-reset GLS_UNIT=<unit>``.
``bdt_random`` loads random tree tables, so the netlist of ``eul_bdt`` now
computes scores from -32,768 to 32,752 instead of the 0 of the cleared
tables in ``smoke``. ``csr_map`` walks the register map in both banks and
the table words, ``trk_vertex`` places vertices and pile-up tracks, and
``bdt_random`` runs the 29-beat records through ``eul_daq``. Each passed
with no mismatch and no assertion, and each reset check passed. The peak
memory is that of the whole ``make`` step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Test, reset check
     - Build and test, reset check
     - Peak memory
   * - ``eul_bdt``
     - ``bdt_random`` pass (3,475 decisions, 410 records), pass
     - 4 min 12 s, 9 s
     - 0.79 GB
   * - ``eul_csr``
     - ``csr_map`` pass (6,237 decisions), pass
     - 5 min 4 s, 11 s
     - 0.70 GB
   * - ``eul_trk``
     - ``trk_vertex`` pass (671 decisions, 164 records), pass
     - 4 min 4 s, 16 s
     - 1.61 GB
   * - ``eul_daq``
     - ``bdt_random`` pass (3,475 decisions, 410 records), pass
     - 2 min 34 s, 7 s
     - 0.72 GB

The five-word output buffer of ``eul_daq`` and the lock rule of the lanes
of ``eul_lnk`` for a crossing number shared by two crossings are in the
netlists below, each run with the tests of its change (seed 1) and the reset
check beside layouts and synthesis runs. ``daq_rule_rate`` drains the
derandomizer under rules of one accept in four to seven crossings and
``daq_rate`` holds it at its busy threshold, both checking the record rate,
and ``twin_marker`` applies markers at two consecutive crossings with lanes
of every skew. The ``eul_daq`` netlist also passed ``daq`` (796 decisions,
134 records) and the ``eul_lnk`` netlist ``smoke`` (337 decisions, 91
records). The times include the synthesis of the unit for its first
target.

.. list-table::
   :header-rows: 1

   * - Unit
     - Test, reset check
     - Build and test, reset check
     - Peak memory
   * - ``eul_daq``
     - ``daq_rule_rate`` pass (1,592 decisions, 275 records), ``daq_rate``
       pass (908 decisions, 211 records), pass
     - 4 min 20 s to build and run a first test, then 39 s and 27 s, 9 s
     - 0.73 GB
   * - ``eul_lnk``
     - ``twin_marker`` pass (129 decisions, 33 records), pass
     - 2 min 16 s after ``smoke``, 3 min 25 s
     - 1.72 GB

``eul_gdl``, last run at gate level before the taus, was run on the final
RTL, with the tau list, the score condition and the shared table-access
answer, in the same way with ``GLS_MEM_KB=9000000``. Its build in blocks
and ``smoke`` took 14 min 16 s at a peak of 6.9 GB. On that build
``smoke`` (336 decisions, 82 records), ``tau_menus`` (619 decisions, 127
records, tau count conditions), ``bdt_score_cond`` (2,488 decisions, 395
records, score conditions), ``pairs`` (1,304 decisions, 336 records) and
``csr_map`` (6,237 decisions, the condition and algorithm table words read
and written through the shared answer) pass with no mismatch and no
assertion, and the reset check passes (69 s, 3.8 GB).

For release 2.0 ``eul_spy``, which now copies the window request into
registers of its own, was run on its final RTL with
``make gls GLS_UNIT=eul_spy GLS_TEST=spy_round_trip GLS_SEED=1`` (6,316
decisions, 16 records, every lane captured and played back and the buffer
read through the window) and ``make gls-reset GLS_UNIT=eul_spy``, beside a
layout and a two-core ``.ci/run``. Both passed with no mismatch and no
assertion. ``make gls GLS_UNIT=eul_spy GLS_TEST=spy_window_timing
GLS_SEED=1`` then passed on the same netlist (579 decisions, every window
access within its bound and every window read equal to the model's).

The reset check from X (``make gls-reset GLS_UNIT=<unit>``) passed on every
unit, on all but ``eul_tcs`` with the netlist as Yosys wrote it before the
preparation above, and has not been run again on the units that the taus
left unchanged. Each of those runs took
under five minutes at 0.2 to 3.9 GB.

``eul_gdl`` passes ``smoke`` when built in blocks, with ``GLS_MEM_KB`` at
8,000,000. The Verilator runs of its six blocks below the unit's top take up
to 4 min 23 s (the pair unit, 55,835 cells). The run of the unit's own top,
22,488 cells around 64 instances of the algorithm block, 16 of the two engine
blocks, the pair unit and the two tables, stops with an allocation failure
at the default limit of 6 GB. At 8 GB it ended, and with its C++ compile
took 31 min 25 s at a peak of 6.7 GB. Neither the cell count nor the block
instances measured alone account for that memory. Linking took 4 s and the
test 30 s.

The reset check fails on a netlist whose flop has its reset tied off: with
the reset of one flop of the decision output removed from a copy of the
``eul_tcs`` netlist, it reported ``decision_o.valid`` and ``l1a_valid_o``
unknown before the first edge.

Whole block
-----------

Without ``GLS_UNIT``, ``make gls`` builds the whole netlist block by block
instead of through Verilator's ``--hierarchical``. ``gls_unit.py netlist``
also writes every kept module to a file of its own in
``build/gls/modules`` (the blocks in ``modules/blocks``) and lists the
blocks so that every block comes after the blocks below it. Each block is
verilated alone with ``--lib-create``, and its C++ is then compiled into a
library in a step of its own. Verilator writes a wrapper module of the
block's name for the library, and the parent finds that wrapper through
``-y`` in the same way as the modules that are not blocks. A run therefore
reads only the modules it instantiates, and one Verilator or compile step
runs at a time, each under ``GLS_MEM_KB``. ``eul_top`` is verilated last,
and the testbench links its model with every block library. A block whose
step fails is listed when the loop ends, its parents fail because a block's
own text is not on the search path, and a second run starts from the blocks
that were not built. A unit's netlist can be built the same way with
``GLS_BUILD=blocks``, into ``build/gls_<unit>_blocks``.

Both checks were run on the netlist of the present RTL from a clean
checkout of the sources, at the defaults of every target: ``make synth``,
then ``make gls`` and ``make gls-reset``. A layout, unit gate-level runs and
top-level regressions shared the build machine. The netlist has 138,869
flip-flops outside the RAM macros, 207,232 µm² of area (171,666 µm² of
standard cells) and a least setup slack of 878.0 ps. The preparation keeps
63 of its 329 modules, 49 of them as blocks, and counts 1,319,186 cells,
and the prepared netlist is 105 MB.

``smoke`` (seed 1) passes on the whole netlist with no RTL left, with
``dut=gate`` in its result line. It checked 336 decisions and 91 records in
3,465 cycles against the reference model with no mismatch and no assertion.
As a deliberate test bug, the inverter that drives bit 0 of ``decision_o``
in ``eul_tcs`` was replaced by a buffer in a copy of the prepared netlist
of an earlier build, and that block and ``eul_top`` were built again with
the same commands. ``smoke`` then failed with 20 mismatches by cycle 1,064.

The reset check passes. The six control outputs are known in every cycle of
reset and of the 48 cycles after it, and the ID register reads back through
APB without an error. At least one bit of the data outputs
(``l1a_xnum_o``, ``l1a_algo_o``, ``m_axis_tdata_o``, ``prdata_o``) was
unknown in each of those 48 cycles, which the check allows.

.. list-table:: Steps of the run from a clean checkout
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - ``make synth``
     - 24 min, from its log, without a ``/usr/bin/time`` record
     - not measured
   * - ``make gls``, Verilator runs of the 49 blocks
     - 17 min 11 s in all
     - 3.80 GB (``eul_cal``, 184 s)
   * - ``make gls``, C++ compile of the 49 blocks
     - 14 min 8 s in all
     - 1.05 GB
   * - ``make gls``, ``eul_top`` Verilator run and compile
     - 8 s
     - 0.30 GB
   * - ``make gls``, link
     - 3 s
     - 0.24 GB
   * - ``make gls``, ``smoke``
     - 52 s
     - 0.12 GB
   * - ``make gls`` in all
     - 33 min 57 s
     - 3.80 GB
   * - ``make gls-reset``, Icarus compile
     - 3 min 15 s
     - 15.2 GB
   * - ``make gls-reset``, run
     - 2 min 33 s
     - 6.17 GB
   * - ``make gls-reset`` in all
     - 5 min 54 s
     - 15.2 GB

Each figure of a whole target comes from a ``/usr/bin/time -v`` record of
its ``make`` command, and the figures of its steps from the records that
the targets write
(``build/gls/blocks/*.time`` for the blocks). The preparation and the
harness objects have no record and are not listed. The Verilator run of the block of ``eul_cal``, one
module of about 154,000 cells, is the largest step of ``make gls``. In an
earlier build under a limit of 2.9 GB it stopped with an allocation
failure, also with ``-fno-gate -fno-dfg`` and with ``-O0``.

The same arrangement was tried on two units first. Each passed ``smoke``
with the same 336 decisions and 82 records as its hierarchical build. The
``eul_gdl`` run used an earlier form of the loop that compiled inside the
Verilator run.

.. list-table:: Units built block by block
   :header-rows: 1

   * - Unit
     - Blocks
     - ``make gls GLS_UNIT=<unit> GLS_BUILD=blocks``
     - Peak memory
   * - ``eul_tcs``
     - 3
     - blocks 5 to 15 s each, the RTL around them 68 s
     - 1.17 GB (the RTL around the unit)
   * - ``eul_gdl``
     - 8
     - 13 min 9 s in all with synthesis, at ``GLS_MEM_KB=2900000``
     - 1.60 GB (the pair unit)

Verilator's hierarchical build of the whole netlist was tried twice on
release 1.0 (1,170,860 cells, 37 blocks) and did not finish. Every block run
read all sources again (844 MB with the cell models), the first Verilator
run stayed alive at 9.1 GB while the blocks were built, and the run of the
top model reached 13.9 GB and had not ended after 63 minutes. With
``GLS_JOBS=4`` the kernel stopped runs for memory.

The reset check of the whole netlist of release 1.0 had passed with a
compile peak of 13.5 GB, after a first attempt stopped with an allocation
failure at an 11 GB limit. The compile of release 2.0, run by hand with the
files of ``make gls-reset`` under the unit default of 6,000,000 KB, stopped
with ``std::bad_alloc`` after 27 s, which is why the whole netlist has a
limit of its own.

The limits of both checks are listed in ``doc/known_issues.rst``.
