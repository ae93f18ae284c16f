Placed and routed timing
========================

Every unit is built for ASAP7 at 400 MHz (2,500 ps). The timing in this page
comes from the OpenROAD flow run on one unit at a time, with the unit as the
top level, ``syn/config.mk`` as the flow configuration and
``syn/constraints.sdc`` as the constraints. The constraints are the same for
every unit:

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock period (``clk_i``)
     - 2,500 ps
   * - clock uncertainty, for setup and hold
     - 50 ps
   * - input delay, maximum and minimum
     - 750 ps and 300 ps
   * - output delay, maximum and minimum
     - 750 ps and 0 ps
   * - setup corner
     - WC (slow-slow cell libraries)
   * - hold corners
     - BC (fast-fast cell libraries) and WC

The RAM macros have one timing view, which is read for both corners.

Method
------

A unit is taken through the whole flow, to detailed route and the final
database, by the ``pnr`` target of the Makefile::

   make pnr UNIT=<unit> RUN=<run> PARAMS="<parameter> <value> ..."

``RUN`` names the run folder ``build/pnr/<run>`` and defaults to the unit.
``PARAMS`` gives top-level parameters as name and value pairs, which
``syn/config.mk`` hands to the flow as ``VERILOG_TOP_PARAMS``, so a reduced
run uses the same configuration and constraints as a full one. The runs in
this page were made with ``NUM_CORES=3``, ``TMPDIR=/tmp`` and, unless
their section says otherwise, ``SKIP_REPORT_METRICS=1``. The last setting
leaves out the flow's own report
files, whose power report alone took over 20 minutes per stage on
``eul_sum``, and changes nothing in the design.

The routed figures are printed by ``make pnr-report``, which runs
``syn/pnr_report.py`` over every folder under ``build/pnr``. For each run it
opens the final database (``6_final.odb``) in OpenROAD through the flow's
own load script, with the final constraints, propagated clocks and the
parasitics that the flow extracted from the routed wires (``6_final.spef``),
and reads the worst setup slack at WC and the worst hold slack at BC and at
WC. A signal net with two or more pins and no wire counts as unrouted. The
router DRC count is the last violation count of the detailed route log. The
script fails on a missing file or figure, on negative slack, on a DRC
violation and on an unrouted net.

Two settings of ``syn/config.mk`` concern hold:

* Hold is repaired with a margin of 15 ps (``HOLD_SLACK_MARGIN``), after
  clock tree synthesis and again after global routing, because detailed
  routing moves the hold slack of paths that the repair left at zero. The
  reduced ``eul_lnk``, the reduced ``eul_cal`` and the tables of
  ``eul_gdl`` are repaired with 45 ps and ``eul_daq`` with 25 ps
  (``HOLD_MARGIN_<unit>``, Unit settings). The algorithm table was routed with 15 ps, before its unit was
  given the wider margin.
* The hold buffers of the library (``HB1xp67`` to ``HB4xp67``) can be used.
  The platform keeps every cell with ``xp`` in its name out of the flow, so
  the configuration names those families one by one and leaves the hold
  buffers out of the list (see Hold repair).

Routed results
--------------

``make pnr-report`` on the run folders of ``make pnr`` with the settings
above. Instances are every instance of the final database except fill cells.
Areas are in square micrometres and slacks in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Instances
     - Standard cells
     - Macros
     - Setup at WC
     - Hold at BC
     - Hold at WC
     - DRC
     - Unrouted nets
   * - ``eul_tcs``
     - full, with the rate counters
     - 16,838
     - 1,869.8
     - 2,349.3
     - +838.1
     - +6.9
     - +70.0
     - 0
     - 0
   * - ``eul_bdt``
     - full
     - 36,212
     - 3,873.8
     - 2,349.3
     - +1,005.4
     - +12.2
     - +84.8
     - 0
     - 0
   * - ``eul_daq``
     - full, 29-beat records, five-word output buffer
     - 20,959
     - 2,464.6
     - 3,112.2
     - +1,057.4
     - +7.4
     - +102.9
     - 0
     - 0
   * - ``eul_spy``
     - full, own floorplan, clock pin at the middle of its long edge
     - 39,755
     - 2,895.8
     - 12,001.9
     - +492.9
     - +11.5
     - +51.1
     - 0
     - 0
   * - ``eul_tau``
     - full
     - 46,660
     - 5,884.4
     - 0
     - +582.8
     - +6.5
     - +79.2
     - 0
     - 0
   * - ``eul_srt``
     - muon shape (``NumIn 16 NumOut 8 NumInRows 1 ItemW 34 KeyW 9 OutCycle 8``)
     - 13,242
     - 1,736.7
     - 0
     - +1,169.2
     - +10.3
     - +81.6
     - 0
     - 0
   * - ``eul_srt``
     - tau shape, full (``NumIn 16 NumOut 8 NumInRows 10 ItemW 25 KeyW 14 OutCycle 23``)
     - 45,928
     - 5,760.9
     - 0
     - +1,036.8
     - +4.0
     - +75.3
     - 0
     - 0
   * - ``eul_gdl_algo``
     - full, one of the 64 algorithm units of ``eul_gdl``
     - 2,458
     - 252.0
     - 0
     - +1,033.9
     - +11.2
     - +85.0
     - 0
     - 0
   * - ``eul_gdl_eng``
     - full, one of the 16 condition engines of ``eul_gdl`` (``Copies 8``), with the tau list, the track-isolation bit and the score condition
     - 16,383
     - 1,641.6
     - 0
     - +945.5
     - +13.1
     - +89.0
     - 0
     - 0
   * - ``eul_gdl_tbl``
     - algorithm table of ``eul_gdl`` (``Width 728``)
     - 6,985
     - 508.0
     - 1,634.3
     - +1,018.9
     - +8.1
     - +73.7
     - 0
     - 0
   * - ``eul_jet``
     - reduced (``NumBuiltStCols 12``)
     - 30,076
     - 4,056.8
     - 0
     - +883.2
     - +3.5
     - +68.6
     - 0
     - 0
   * - ``eul_trk``
     - full, with the track vertex and isolation
     - 80,325
     - 9,478.7
     - 936.3
     - +557.6
     - +10.2
     - +82.4
     - 0
     - 0
   * - ``eul_gdl_pair``
     - reduced (``NumBuiltLanes 3``)
     - 39,293
     - 4,565.5
     - 0
     - +727.9
     - +7.0
     - +74.8
     - 0
     - 0
   * - ``eul_muo``
     - reduced (``NumBuiltMuoLanes 2``)
     - 29,033
     - 3,068.4
     - 0
     - +213.0
     - +9.7
     - +89.8
     - 0
     - 0
   * - ``eul_srt``
     - jet shape, reduced (``NumIn 16 NumOut 6 NumInRows 10 ItemW 26 KeyW 16 OutCycle 23``)
     - 33,356
     - 4,223.9
     - 0
     - +1,052.9
     - +8.6
     - +78.3
     - 0
     - 0
   * - ``eul_srt``
     - e/gamma shape, reduced (``NumIn 20 NumOut 6 NumInRows 10 ItemW 24 KeyW 12 OutCycle 22``)
     - 33,686
     - 4,318.9
     - 0
     - +1,069.3
     - +9.8
     - +73.4
     - 0
     - 0
   * - ``eul_egc``
     - reduced (``NumBuiltBlocks 4``)
     - 32,913
     - 4,463.1
     - 0
     - +1,045.7
     - +7.1
     - +75.4
     - 0
     - 0
   * - ``eul_sum``
     - reduced (``NumBuiltGroups 4 NumBuiltJets 4 NumBuiltAxes 1``)
     - 38,659
     - 4,459.8
     - 0
     - +481.5
     - +6.7
     - +68.6
     - 0
     - 0
   * - ``eul_csr``
     - full, after the review of the RTL, named request targets
     - 47,068
     - 5,264.5
     - 0
     - +438.7
     - +8.7
     - +71.3
     - 0
     - 0
   * - ``eul_gdl``
     - reduced (``NumBuiltEngines 2 NumBuiltAlgos 8 NumBuiltPairLanes 1``)
     - 68,983
     - 7,917.7
     - 2,553.6
     - +777.1
     - +1.7
     - +25.7
     - 0
     - 0
   * - ``eul_lnk``
     - 16 built lanes, layout top ``eul_lnk_layout``
     - 32,574
     - 3,779.1
     - 1,634.3
     - +53.2
     - +35.1
     - +104.1
     - 0
     - 0
   * - ``eul_cal``
     - reduced (``NumBuiltCols 4``)
     - 30,558
     - 3,124.9
     - 3,677.2
     - +621.8
     - +37.7
     - +86.4
     - 0
     - 0
   * - ``eul_gdl_tbl``
     - condition table of ``eul_gdl`` (``Width 2976``), own floorplan
     - 34,052
     - 2,287.2
     - 6,639.4
     - +902.4
     - +40.5
     - +70.3
     - 0
     - 0
   * - ``eul_gdl_tbl``
     - condition table of ``eul_gdl`` at half width (``Width 1472``)
     - 19,474
     - 1,276.8
     - 3,268.6
     - +954.4
     - +43.7
     - +106.9
     - 0
     - 0

Tau units
~~~~~~~~~

With the taus, the two new units and the units whose RTL changed were taken
through the flow again at their full size on the RTL with the taus:

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Wall time, peak memory
   * - ``eul_tau``
     - ``make pnr UNIT=eul_tau``
     - 57 min, 13.1 GB
   * - tau sorter
     - ``make pnr UNIT=eul_srt RUN=eul_srt_tau PARAMS="NumIn 16 NumOut 8 NumInRows 10 ItemW 25 KeyW 14 OutCycle 23"``
     - 35 min to its first detailed route, which the kernel stopped, and 3 h 49 min from its global-route database, 2 h 32 min of it held, 14.6 GB
   * - ``eul_daq``
     - ``make pnr UNIT=eul_daq``
     - 1 h 4 min, 6.7 GB
   * - condition engine
     - ``make pnr UNIT=eul_gdl_eng PARAMS="Copies 8"``
     - 15 min up to its first detailed route, which was ended by hand, and
       41 min from its global-route database, 9.6 GB
   * - ``eul_csr``
     - ``make pnr UNIT=eul_csr``
     - 2 h 55 min, of which its detailed route was held for 65 min, 10.5 GB

All five are routed clean at both corners (Routed results). ``eul_tau`` is
46,660 instances, past the 40,000 cells at which a unit may be run reduced,
and it was run whole. The tau sorter has the shape of its instance in
``eul_top`` and leaves nothing out. The rows of ``eul_daq``, the condition
engine and ``eul_csr`` replace the runs on the RTL before the taus, which
were also routed clean: ``eul_daq`` at +1,092.2 ps, +3.1 ps and +82.6 ps,
the engine at +844.2 ps, +7.9 ps and +86.1 ps, and ``eul_csr`` at +220.0
ps, +6.7 ps and +72.5 ps (setup at WC, hold at BC and at WC). The runs were
made with ``NUM_CORES`` of 2 or 3 beside each other, and detailed routing
was held back, with the process stopped, until the memory of the machine
could take it. The first detailed route of the tau sorter was stopped by
the kernel for memory at 13 GB, at 80 percent of its first pass, beside the
route of ``eul_tau``, and the first route of the engine was ended by hand
to make room. Both were started again from their global-route databases.

Track vertex and isolation
~~~~~~~~~~~~~~~~~~~~~~~~~~

With the track vertex, association and isolation, ``eul_trk`` and the
condition engine, whose e/gamma selection gained the track-isolation bit,
were taken through the flow again on that RTL:

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Wall time, peak memory
   * - ``eul_trk``
     - ``make pnr UNIT=eul_trk``
     - 1 h 39 min, 21.9 GB
   * - condition engine
     - ``make pnr UNIT=eul_gdl_eng PARAMS="Copies 8"``
     - 47 min 41 s, 8.9 GB

``eul_trk`` is routed clean at both corners at +566.5 ps, +2.3 ps and
+72.5 ps (setup at WC, hold at BC and at WC), with 78,795 instances, 9,322.2
µm² of standard cells and its four register-file tiles. It is past the
40,000 cells at which a unit may be run reduced, and it was run whole with
``NUM_CORES=3``. Detailed routing took 1 h 14 min at the peak of 21.9 GB,
with the rest of the machine kept to one simulation run at a time. A first
run on an earlier version of the RTL, before the window and isolation sums
were made smaller, was stopped in detailed routing and is not counted.
The engine is routed clean at both corners (Routed results), at +821.5 ps,
+11.6 ps and +87.8 ps (setup at WC, hold at BC and at WC), with 16,508
instances. It ran with ``NUM_CORES=2`` beside the ``eul_trk`` run, a
synthesis run and simulation builds. ``eul_cal`` takes its code decode from
``eul_pkg`` now, the same function moved from the unit, and its reduced
layout was not run again.

Boosted-tree score
~~~~~~~~~~~~~~~~~~

With the boosted-tree score, the new unit and the units whose RTL changed
were taken through the flow on that RTL, on the eight cores of the build
machine, with up to four layouts, a synthesis run and simulation builds
beside each other:

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Result
   * - condition engine
     - ``make pnr UNIT=eul_gdl_eng PARAMS="Copies 8"``
     - routed clean, 56 min, 10.8 GB
   * - ``eul_daq``
     - ``make pnr UNIT=eul_daq``
     - routed clean, 56 min of which its detailed route was held for 8,
       9.0 GB
   * - ``eul_bdt``
     - ``make pnr UNIT=eul_bdt``
     - routed clean in its third start from the global-route database, 36 min
       for that start, 13.9 GB
   * - condition table
     - ``make pnr UNIT=eul_gdl_tbl RUN=eul_gdl_tbl_cond PARAMS="Width 2976"``
     - not routed in two runs (below), routed clean on its own floorplan
       for release 2.0
   * - ``eul_gdl``, reduced
     - ``make pnr UNIT=eul_gdl RUN=eul_gdl_reduced PARAMS="NumBuiltEngines 2 NumBuiltAlgos 8 NumBuiltPairLanes 1"``
     - held before detailed routing, not finished
   * - ``eul_csr``
     - ``make pnr UNIT=eul_csr``
     - stopped in detailed routing, not finished

The engine (16,383 instances, +945.5 ps of setup slack at WC, +13.1 ps of
hold slack at BC and +89.0 ps at WC) carries the signed compare of the score
with the condition's threshold. The routed figures of ``eul_daq`` are
those of its run with the five-word output buffer (Release 2.0).

``eul_bdt`` is routed whole: 37,819 instances, 4,090.4 µm² of standard
cells and its 23 register-file tiles, +1,058.5 ps of setup slack at WC,
+4.4 ps of hold slack at BC and +73.1 ps at WC, no DRC violation and no
unrouted net. Its first two detailed routes were stopped by the kernel for
memory (below), and the third, from the same global-route database, took
five passes of the router.

The condition table with its 65th tile did not reach a routed result. With
the settings that routed it at 64 tiles (15 percent utilization, 6 um
halos, 45 ps hold margin), global routing ended after its 30 extra
iterations with 405 overflowing cells (at most 7 in one direction), in 41
minutes at 1.6 GB. A second run at 12 percent utilization stopped in clock
tree synthesis, whose hold repair reached its buffer limit after 7,729
buffers with -146 ps of hold slack left at the write data of the register
files of the larger die. The condition table was routed for release 2.0
on a floorplan of its own (Release 2.0), and the row of Routed results
is that run. At 64 tiles (``Width 2944``) it had been routed clean with
43,361 instances, +583.0 ps of setup slack at WC, +28.1 ps of hold slack at
BC and +91.7 ps at WC.

Memory decided the rest. Detailed routing of ``eul_bdt`` took 10 to 14 GB,
of ``eul_csr`` 13 GB and of the reduced ``eul_gdl`` 14 GB in its run before
the taus, and two of them do not fit in the 24 GB of the machine. The first
detailed route of ``eul_bdt`` was stopped by the kernel at 70 percent of its
first pass beside the route of ``eul_daq`` and a synthesis run, and the
second in its second pass when a gate-level build started beside it. The
route of ``eul_csr`` was ended by hand in its second pass (11,179
violations left at 30 percent of it, after 14,332 at the end of the first)
to give ``eul_bdt`` the memory, and the reduced ``eul_gdl`` was held,
stopped, from the start of its detailed routing. Neither was started again.
The reduced ``eul_gdl`` was routed on its final text for release 2.0, and
``eul_csr`` was routed again with the spy buffer (Spy and playback buffer). The change to ``eul_csr`` is
the address decode and answer of the tree tables and the wait for their
copy, and the change to ``eul_gdl`` is the score in the held trigger vector,
whose compare the engine run above contains.

The muon sorter (``u_srt_mu``) is small enough to run at the product's
shape, so its run leaves nothing out. It was run with ``RUN=eul_srt_mu`` on
the RTL of the current tree and took 45 minutes with a peak of 4.8 GB. The
algorithm unit of ``eul_gdl`` (truth table, fractional prescaler and mask
of one algorithm) took 11 minutes. The run leaves out the other 63
algorithm units and the wiring from the condition engines and the tables.

The condition engine, the algorithm table, the reduced ``eul_jet`` and
``eul_trk`` were run on the RTL before ``eul_gdl`` and ``eul_gdl_pair`` were given their size
parameters, which leave the engine and the table unchanged. The engine run
keeps every port of one engine, so its die is set by the pins (see Unit
settings), and detailed routing of that die peaked at 8.9 GB on three
cores. Its first run was stopped by the kernel for lack of memory in the
first optimization pass of detailed routing, with two other layouts and a
simulation build beside it, and the flow was started again from the
global-route database. The second start took 61 minutes. The algorithm
table (``eul_gdl_tbl`` with ``Width 728``, 6,985 instances of which 16 are
register files) took 88 minutes at a peak of 4.7 GB, most of it in
detailed routing. It has 2,205 pins, and its die comes from the 15 percent
core utilization that ``syn/config.mk`` sets for ``eul_gdl_tbl`` because of
the condition table's pins. The reduced ``eul_jet``
(23,861 cells after synthesis) took 1 h 43 min at a peak of 8.8 GB. The
full ``eul_trk`` of release 1.0 (30,176 cells after synthesis) took 2 h 37 min of running
time at a peak of 9.9 GB, of which detailed routing took 1 h 40 min. It was
held for 21 minutes during global routing to keep the machine's memory
free for the other runs. Each of these runs used ``NUM_CORES=3`` (the table
and ``eul_trk`` ``NUM_CORES=2``) on a machine shared with two other layouts.
The hold slack left at BC after detailed routing was 3.5 to 8.1 ps of the
15 ps margin.

The reduced pair unit (``eul_gdl_pair`` with ``NumBuiltLanes 3``, 23,888
cells after synthesis) was run on the RTL of the current tree with
``RUN=eul_gdl_pair_reduced``. It took 53 minutes of wall time at a peak of
11.1 GB, 39 minutes of it in detailed routing, on three cores beside two
other layouts. Its core utilization of 30 percent, set for its 4,039 pins,
placed every pin. Its worst setup path runs from the low product register
of lane 2 (``low4_q``) to the output stage register (``stage_q``).

The reduced ``eul_muo`` (``NumBuiltMuoLanes 2``, 21,059 cells after
synthesis) was run in the same way with ``RUN=eul_muo_reduced``, on the RTL
with the area savings, in which the pair closeness compares and the three
super-towers of a muon each share one stage. It took 1 h 18 min at a peak of
9.0 GB, 63 minutes of it in detailed routing. Its core utilization of 30
percent placed its 3,588 pins. Its worst setup path, +213.0 ps at WC, runs
from the input ``st_row_i`` through the three-column super-tower select and
the isolation add into ``sum_q``, and starts 750 ps into the cycle by the
input delay of the constraints. Of the units routed clean, only ``eul_lnk``
has less (+87.9 ps reduced before the spy, +53.2 ps through its layout
top).

The jet sorter at six list entries (``RUN=eul_srt_jet_reduced``, 28,258
cells after synthesis) took 1 h 26 min at a peak of 10.7 GB, 70 minutes of
it in detailed routing. Its worst setup path runs from the row register
(``u_row.row_o``) into the first compare stage of the merge
(``m1_above_q``).

The e/gamma sorter at 20 inputs and six list entries
(``RUN=eul_srt_eg_reduced``, 27,773 cells after synthesis) took 1 h 30 min
at a peak of 10.7 GB, 74 minutes of it in detailed routing. Its worst setup
path runs from the input ``in_item_i`` through the all-pairs compare of the
row stage into ``u_row.s1_above_q``. The two sorters ran side by side
with the condition table of ``eul_gdl`` and the reduced ``eul_egc``, and
the pre-route stages of those two were paused for memory while the sorters
were in detailed routing.

The reduced ``eul_egc`` (``RUN=eul_egc_reduced``, 28,363 cells after
synthesis) reached detailed routing in 16 minutes. Its first detailed route
was held for 40 minutes for memory and then stopped by the kernel for lack
of memory 15 minutes in, beside the detailed route of the condition table of
``eul_gdl`` (Unit settings). The flow was started again from the
global-route database, and that start took 38 minutes, 35 of them in
detailed routing at a peak of 9.7 GB. Its worst setup path runs from the
control register ``ctl_q`` into a product register of block 0
(``had_prod3_q``).

The first two units are routed clean: every net routed, no router DRC violation, and
setup and hold met at both corners. Detailed routing took 8.1 ps (``eul_tcs``)
and 11.9 ps (``eul_daq``) of the 15 ps hold margin at BC, so a margin of 15
ps is about the least that holds. The flop-to-macro write data of ``eul_daq``,
which missed hold by 15.6 ps in the earlier routed run, now meets it. The
whole flow took 1 h 42 min (``eul_tcs``) and 1 h 54 min (``eul_daq``) of
wall time on three cores of a machine shared with other builds, with a peak
of 6.0 GB and 6.6 GB in detailed routing. Both runs were made on the RTL
before ``eul_daq`` was given its size parameters, which leave its logic
unchanged at the product's values.

Spy and playback buffer
~~~~~~~~~~~~~~~~~~~~~~~

With the spy and playback buffer, the new unit and the two units whose RTL
changed were taken through the flow, on the eight cores of the build
machine with up to three layouts, a synthesis run, the regression and
gate-level builds beside each other:

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Result
   * - ``eul_csr``
     - ``make pnr UNIT=eul_csr``
     - routed clean, 1 h 33 min, of which detailed routing 1 h 17 min,
       12.2 GB
   * - ``eul_spy``
     - ``make pnr UNIT=eul_spy``
     - routed with no DRC violation and no unrouted net in its fifth run,
       on its own floorplan (below); setup at WC misses by 8.33 ps
   * - ``eul_lnk``, reduced
     - ``make pnr UNIT=eul_lnk RUN=eul_lnk_reduced PARAMS="NumBuiltLanes 16"``
     - global routing did not converge in four pin settings (below)
   * - ``eul_lnk``, layout top
     - ``make pnr UNIT=eul_lnk_layout RUN=eul_lnk_layout``
     - routed clean, 39 min, of which detailed routing 30 min, 6.5 GB

``eul_csr`` with the spy registers and the window is routed clean at both
corners: 49,018 instances, 5,504.9 µm² of standard cells, +353.2 ps of
setup slack at WC, +8.0 ps of hold slack at BC and +80.7 ps at WC.

``eul_spy`` is one unit of 42 ``fakeregfile_128x64`` tiles, 8.36 by 33.6 um
each with every pin on one long side, two ``fakeregfile_32x46`` tiles and
about 10,500 cells, most of them the write-data select of the 2,660 row
bits and the word select of the window. Its ports are the 2,660 lane words
in, the 2,432 played words and the playback selects out, and the control
of ``eul_csr``. The read data of every tile goes both to the playback
outputs and back to the write-data select, so the wires of the rows cross
the channels between the tiles in both directions. Global routing decided
its settings:

.. list-table::
   :header-rows: 1

   * - Run
     - Settings
     - Global routing (overflowing cells at the flow's reports)
   * - 1
     - 40 percent, 2 um halos, the platform's rails, first RTL
     - 12,339, 10,393 and 12,038 after 5, 10 and 15 extra iterations;
       stopped
   * - 2
     - 25 percent, 4 um halos, first RTL
     - 4,868 and 2,793 after 5 and 10; stopped when the RTL changed
   * - 3
     - 20 percent, 4 um halos, sparse rail cuts, second RTL
     - 4,073, 2,360, 1,423, 1,257, 1,364 and 734 after 5 to 30; ended
       with GRT-0116
   * - 4
     - 20 percent, 10 um halos across the pin sides (``HALO_eul_spy 10
       4``), sparse rail cuts, second RTL
     - 164 and 8 after 5 and 10, then none
   * - 5
     - own floorplan, row tiles in facing pairs with 28 um channels, die of
       530.5 by 125.3 um, sparse rail cuts, RTL before the assertions of
       the spy proof, whose netlist is the same
     - converged

The congestion of the first three runs sat in the channels beside the pin
sides of the tiles, where each tile's 200 pins on M4 leave horizontally,
and 20 um channels give those wires room to turn. The first RTL of runs
1 and 2 chose the write data per bit among the clear, the run and the
window, with 1,680 µm² of cells instead of 1,226 µm², and read the rows a
cycle late. The second RTL differs from the one on main only by a
cleanup that removed a flip-flop which copied another.

The detailed route of run 4 ended its first pass with 16,453 violations
and its second with 4,831, at a peak of 14.9 GB, and did not finish. It
was in its third pass after 1 h 28 min, beside the last run of the reduced
``eul_lnk``, gate-level builds and a two-core ``.ci/run``. There is
therefore no routed result of ``eul_spy`` from run 4. Its worst path
in ``make synth``, from the lane timebase through a lane's taking-part bit
into the write data of the status tiles, has 821 ps of slack before
placement. Run 4 has 39,097 instances after placement resizing.

Run 5 places the tiles by its own floorplan (``syn/eul_spy_floorplan.tcl``,
with ``DIE_AREA`` and ``CORE_AREA`` in ``syn/config.mk`` instead of a
utilization). The 42 row tiles stand in two rows of facing pairs, the left
tile of each pair mirrored, so that the pins of both tiles open onto one
28 um channel that runs from the die edge to a 27 um band between the rows,
where the control logic and the two status tiles sit. The die is 530.5 by
125.3 um. Global routing converged, and detailed routing ended its passes
with 16,078, 4,602, 4,206, 733, 161, 44, 9, 8, 8 and 0 violations, in 1 h 40 min at a
peak of 13.7 GB on three cores, beside simulation, synthesis and gate-level
builds. The whole flow took about 2 h.

``make pnr-report`` on run 5 gives 50,017 instances, 4,171.1 µm² of standard
cells and 12,001.9 µm² of macros, no DRC violation and no unrouted net, hold
slack of +13.55 ps at BC and +90.07 ps at WC, and setup slack of -8.33 ps
at WC, so the report fails on setup. The failing path starts at the window
request ``req_i`` (750 ps of input delay by the constraints) and reaches the
write data of row tile 38 through the window decode and the keep-or-fresh
select. Hold repair put six ``HB4xp67`` buffers (about 650 ps at WC) on the
same path, because the minimum input delay of 300 ps is short against the
50 ps hold time of the tiles' write data pins and the clock latency at BC.
It is the only failing endpoint, and the next has +21.8 ps. The fix belongs
in the RTL: the window request (its select and write data) can be
registered inside ``eul_spy`` before it fans out to the lane selects,
because a window access waits several cycles for its row anyway. The
change and its runs are under Release 2.0.

The reduced ``eul_lnk`` keeps every port of the full unit, now 12,521 with
the lane words out and the playback inputs, and 5,460 of them are the
constant outputs of the 60 lanes not built. At 15 percent utilization its
die of 33,422 µm² holds them only closer together than before, and the pin
placer gathers the pins of the built lanes and the constant outputs, whose
tie cells sit beside the built lanes, at the edges nearest the logic:

.. list-table::
   :header-rows: 1

   * - Run
     - Pin settings
     - Global routing (overflowing cells at the flow's reports)
   * - 1
     - one track apart on M4 and M5 (15,288 positions)
     - 1,364, 1,269, 1,455, 1,287 and 1,727; stopped
   * - 2
     - two tracks apart on M4 and M6 and on M5 and M7 (13,356 positions)
     - 604, 500, 515 and 486; stopped
   * - 3
     - one track apart on M4 and M5, the constant outputs (found through
       their tie cells) held to the top and right edges by
       ``set_io_pin_constraint`` before pin placement
     - 2,543 after 5, the congestion now at both the left and the right
       edge; stopped
   * - 4
     - two tracks apart on two layers each way, the constant outputs on
       the top and right edges
     - 1,364, 1,293 and 1,390; stopped

Random pin placement (``place_pins -random``) is not offered by the
OpenROAD of the flow, which skips it and then fails on unplaced pins
(PPL-0014), so it was not a run. The runs were stopped when their
overflow had stopped falling, to keep the machine's time for the others.
``syn/config.mk`` keeps the settings of run 2, which left the least
overflow. The reduced ``eul_lnk`` therefore has no routed result with the
spy ports. Its logic change is the playback select in the payload register
of each lane and the register that keeps it for the crossing. ``make synth``
times ``eul_lnk`` before placement with 876 ps of slack at the least, from
the lane timebase into a lane's phase marks. The built lanes are routed
with the spy ports through a layout top that leaves the ports of the lanes
not built off the die (below), and a larger die has not been tried.

Layout top of ``eul_lnk``
~~~~~~~~~~~~~~~~~~~~~~~~~

The layout top ``eul_lnk_layout`` (``syn/eul_lnk_layout.sv``) contains
``eul_lnk`` with ``NumBuiltLanes`` set from its own parameter of the same
name, 16 by default, and brings out the ports of the built lanes and the
shared ports alone. ``eul_lnk`` itself and its typed ports are unchanged.
The per-lane ports keep the names and package types of ``eul_lnk`` with
``NumBuiltLanes`` entries, and the clock, reset, ``xing_i``,
``cnt_clear_i`` and ``ready_o`` are those of ``eul_lnk``. The package types
of the row and the lane errors hold all 76 lanes, so the layout top defines
two types of its own from package types:

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Fields
   * - ``row_o``
     - ``built_row_t``
     - ``hdr`` (``row_hdr_t``) and ``lane``, the ``payload_t`` words of the
       built lanes in lane order
   * - ``lane_err_o``
     - ``built_err_t``
     - ``valid``, ``tag`` (``tag_t``) and ``err``, one bit per built lane

At 76 lanes the two types are ``lnk_row_t`` and ``lane_err_t`` bit for bit.
A lane not built is tied off inside the layout top as disabled and idle.
Its enable is low, so its term in the link-ready AND is one, and its other
inputs are zero, which ``eul_lnk`` does not read. The layout top has 2,681
ports in place of 12,521.

The run uses the same ``syn/config.mk`` and ``syn/constraints.sdc`` as every
other unit::

   make pnr UNIT=eul_lnk_layout RUN=eul_lnk_layout

A unit named after a file under ``syn/`` adds that file to the Verilog
files of the flow. ``eul_lnk_layout`` takes the sparse rail cuts and the
45 ps hold margin of ``eul_lnk`` and a utilization of 40 percent, because
its die of 107.1 by 107.1 um has 4,396 pin slots for its 2,681 ports. The
pin layers of ``eul_lnk`` are not used, because the platform's M4 and M5
two tracks apart held the 7,201 pins of ``eul_lnk`` before the spy.
``make lint`` and ``make synth-unit`` read a layout top through
``syn/layout.f``. The Verilator run of lint adds the waivers of
``syn/layout_lint.vlt`` for the unused constants of the packages of the
other units and the unread inputs of the lanes not built. The two netlists
have these cells and flip-flops:

.. list-table::
   :header-rows: 1

   * - Netlist
     - ``eul_lnk`` (``NumBuiltLanes 16``)
     - ``eul_lnk_layout``
   * - ``make synth-unit``, hierarchy kept
     - 18,615 cells, 2,936 flip-flops
     - 18,612 cells, 2,936 flip-flops
   * - ``make synth-unit FLAT=1``, read flat as by the flow
     - 18,226 cells, 2,919 flip-flops
     - 17,593 cells, 2,739 flip-flops

With the hierarchy kept, the generic netlists of ``eul_lnk`` and of every
lane are the same in both. The mapped ones differ by four cells in one
lane, inside the spread of 1,066 to 1,080 cells that the identical lanes
of one run show after mapping, and the layout top adds one tie cell. Read
flat, the layout top has 180 flip-flops fewer. They are the two error
accumulator bits and the error output bit of each of the 60 lanes not
built, which stay zero after reset but are kept in ``eul_lnk`` because they
drive ``lane_err_o``. The other 453 cells are their next-state logic and
the 60 enables of those lanes in the link-ready AND.

On the text with the lock rule for a crossing number shared by two
crossings, ``make pnr-report`` gives 32,574 instances, 3,779.1 µm² of
standard cells and 1,634.3 µm² of macros, no DRC violation and no unrouted
net, +53.2 ps of setup slack at WC, +35.1 ps of hold slack at BC and +104.1
ps at WC. The whole flow took 1 h 33 min with ``NUM_CORES=3`` beside the
run of ``eul_daq`` and a synthesis run, at a peak of 6.9 GB. The worst setup
path runs from the lane timebase through the frame check of lane 10 to its
taking-part output ``lane_part_o[10]``, which the check selects without a
register in the cycle of a cancelled clear, into the 750 ps output delay.
That output feeds logic in ``eul_spy`` (Eulachon-L1T known issues, Targets
not yet met or not yet measured). The run on the text before the rule had
+76.9 ps on the same path. ``ready_o`` has its AND of the 16 built lanes
alone, so the 76-lane path from ``lane_en_i`` to ``ready_o`` (+87.9 ps in
the reduced ``eul_lnk`` before the spy) is not timed by this run. The worst
hold path at BC ends in the timebase register of the first lane group.

Review of the RTL
~~~~~~~~~~~~~~~~~

The review of the RTL before the last release changed ``eul_csr`` (split
into ``eul_csr`` and ``eul_csr_regs``, bank words of implemented bits only,
one request register set), ``eul_trk`` (vertex finder in ``eul_trk_vtx``,
peak compare written once), ``eul_bdt`` (no e/gamma, tau and second muon
holds), the table-access answer of ``eul_gdl`` and ``eul_bdt`` (now
``eul_gdl_word``) and a constant of ``eul_daq``. ``eul_daq``,
``eul_bdt``, ``eul_csr``, ``eul_trk`` and the reduced whole ``eul_gdl``
have been taken through the flow again on their new text (Release 2.0). ``eul_gdl_tbl`` is
unchanged. ``eul_srt`` and ``eul_spy`` gained assertions and ``eul_spy`` a
size parameter for its proof, and ``make synth-unit UNIT=eul_spy`` gives
the same netlist as before.

Release 2.0
~~~~~~~~~~~

For release 2.0 the units changed by the review of the RTL were taken
through the flow again on their final text, with ``NUM_CORES=3``, two
runs beside each other on six cores of the build machine:

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Result
   * - ``eul_bdt``
     - ``make pnr UNIT=eul_bdt``
     - routed clean, 1 h 4 min, 12.0 GB

``eul_bdt`` without its three feature holds has 36,212
instances, 3,873.8 µm² of standard cells and its 23 register-file tiles,
+1,005.4 ps of setup slack at WC, +12.2 ps of hold slack at BC and +84.8
ps at WC, no DRC violation and no unrouted net. Its row of Routed results
is this run. The sorters changed only by an assertion (``OutHeld``),
which synthesis leaves out, so no sorter shape was routed again.

The output buffer of ``eul_daq`` holds five words, and a read may start
in the cycle in which the last beat of the word being sent leaves, so that
a read starts in every RAM cycle that the writes of a crossing leave free.
The lanes of ``eul_lnk`` have the lock rule for a crossing number shared by
two crossings. Both units were taken through the flow on that text with
``NUM_CORES=3`` and with the flow's report stage (``SKIP_REPORT_METRICS``
not set), ``eul_daq`` beside a run of ``make synth`` and the whole-netlist
gate-level build:

.. list-table::
   :header-rows: 1

   * - Run
     - Command
     - Result
   * - ``eul_daq``, hold margin 15 ps
     - ``make pnr UNIT=eul_daq``
     - routed, hold at BC missed by 1.7 ps at the write data of a RAM
       macro, 40 min
   * - ``eul_daq``, hold margin 45 ps
     - ``make pnr UNIT=eul_daq``
     - stopped in clock tree synthesis, hold repair at its limit of 3,587
       buffers
   * - ``eul_daq``, hold margin 25 ps
     - ``make pnr UNIT=eul_daq``
     - routed clean, 38 min, 7.6 GB
   * - ``eul_lnk``, layout top
     - ``make pnr UNIT=eul_lnk_layout RUN=eul_lnk_layout``
     - routed clean, 1 h 33 min, 6.9 GB

``eul_daq`` has 20,959 instances, 2,464.6 µm² of standard cells and its two
RAM macros, +1,057.4 ps of setup slack at WC, +7.4 ps of hold slack at BC
and +102.9 ps at WC, no DRC violation and no unrouted net. Its hold repair
inserted 2,944 buffers after clock tree synthesis and 83 after global
routing. The layout top of ``eul_lnk`` is described in Layout top of
``eul_lnk``. Their rows of Routed results are the clean runs.

``eul_spy`` now copies the window request and its row into registers of
its own when an access starts, so the decode and the merge of a window
write start from flip-flops of the unit. Three runs were made on its own
floorplan (``make pnr UNIT=eul_spy``, ``NUM_CORES=4``, run 8 with
``NUM_CORES=2`` up to its detailed route):

.. list-table::
   :header-rows: 1

   * - Run
     - RTL
     - Result
   * - 6
     - request copy, and the tile write ports (enable, address and the
       merged row of 2,660 bits) from registers
     - stopped in clock tree synthesis: 5,727 endpoints with hold
       violations, the worst -559 ps, and hold repair reached its buffer
       limit (RSZ-0060) after 8,268 buffers with -335 ps left at
       ``row_wdata_q``
   * - 7
     - request copy, tile write ports from the merge as in run 5
     - stopped in clock tree synthesis: 3,154 endpoints with hold
       violations, the worst -378 ps at the write data of a row tile, and
       hold repair reached its buffer limit after 7,192 buffers with -281
       ps left
   * - 8
     - as run 7, with the clock pin at the middle of the top edge and clock
       buffers every 40 um
     - routed clean: 39,755 instances, +492.9 ps of setup slack at WC,
       +11.5 ps of hold slack at BC and +51.1 ps at WC

Run 6 failed because the clock reaches the flip-flops of the wide die
through eight buffers and the tiles through four. The read data of a tile
then reaches the merged-row registers far ahead of their clock, and the
window request, an input with 300 ps of minimum delay, reaches the copy
registers 516 ps early. The final RTL keeps the copy of the request and
writes the tiles from the merge of the read data as run 5 did, so the
failing path of run 5 now starts at ``win_q`` instead of ``req_i``.

Run 7 was taken again through clock tree synthesis without its timing
repair, and the hold paths were read at WC with placement parasitics. The
pin placer had put ``clk_i`` 23 um from the right end of the top edge, so
the clock crossed half the die before its first branch (290 ps), and one
buffer of the second level drove eleven leaf buffers spread over 230 um.
The tiles had 741 ps of insertion delay at WC, the flip-flops 379 ps plus
delay buffers that the tree added to balance them, and the worst hold path
ran from the input ``lane_word_i`` through the keep-or-fresh select into the
write data of the tile of column 21, at -378 ps. With ``clk_i`` moved to the
middle of the top edge on the same placement, the tree gave the tiles 473
ps and the worst hold slack was -127 ps, and with clock buffers every 40 um
as well 468 ps and -103 ps. Run 8 holds the clock pin to the middle of the
top edge (``syn/eul_spy_pins.tcl``) and sets ``CTS_BUF_DISTANCE`` to 40 for
``eul_spy`` alone. Its hold repair after clock tree synthesis fixed 2,337
endpoints with 3,801 buffers, and global routing converged. Detailed
routing ended its passes with 7,809, 938, 537, 11, 7, 4, 3, 3 and 0
violations. Run 8 is routed clean at both corners, with no DRC violation
and no unrouted net (Routed results), and its worst setup path has 492.9 ps
of slack, against the -8.33 ps of run 5. Its first detailed route was ended
for memory beside the route of the condition table and started again from
the global-route database with ``NUM_CORES=4``, and that start was held for
32 minutes until the other route had ended. It took 1 h 20 min, held time
included, at a peak of 12.9 GB, after 35 min for the stages before.
``make synth`` gives ``eul_spy`` 878.0 ps of slack before placement (the
lane timebase into the status tiles).

The condition table at the row width of 2,976 bits has a floorplan of its
own (``syn/eul_gdl_tbl_floorplan.tcl``), which ``syn/config.mk`` selects
for ``Width 2976`` with a die of 229.8 by 229.0 um, the die of the 15
percent utilization, whose perimeter holds the 8,949 ports in 9,493 pin
slots. The 65 register files stand in a grid of five columns and seven rows
of slots, 144 um wide and 146 um high, centred across the die and 12 um
above its lower edge. Every slot holds a facing pair, the left file
mirrored, so that the pins of both open onto one 16 um channel, and the
rows of slots are 4.8 um apart. The last file stands alone, and two free
slots in the middle of the grid hold the control logic. The clock pin is
fixed at the middle of the lower edge, below the grid. A first run with
the pairs spread over the whole die and the clock pin where the pin placer
put it stopped in clock tree synthesis at the hold buffer limit, because
the clock reached the files 418 ps after the pin at BC, later than the
write data from the input ports. With the compact grid, clock tree
synthesis repaired hold at 1,822 endpoints with 1,464 buffers, global
routing ended without overflow after six extra iterations, and detailed
routing went from 6,472 violations after its first pass to none after its
fifth. The table is routed clean
(``make pnr UNIT=eul_gdl_tbl RUN=eul_gdl_tbl_cond PARAMS="Width 2976"``):
34,052 instances, 2,287.2 µm² of standard cells, +902.4 ps of setup slack
at WC, +40.5 ps of hold slack at BC and +70.3 ps at WC, no DRC violation,
no unrouted net and every rail connected. The run took 2 h 8 min on two
cores at a peak of 11.9 GB, 21 minutes of its detailed route held for
memory.

``eul_csr`` changed again for release 2.0, by named request targets in
place of bit numbers. Yosys proved the new text equivalent to the old at
every register and output (``equiv_make`` and ``equiv_simple`` on both
texts read flat, 56,227 matched signals, none unproven). Its layout on the
final text (``make pnr UNIT=eul_csr``) first stopped at pin placement,
because the review had made its logic smaller, and at 18 percent the die
held 6,044 pin slots for its 6,258 ports. ``syn/config.mk`` now gives it 16
percent. That run was ended by hand in the second pass of its detailed
route, and a start from its global-route database with ``NUM_CORES=4`` was
stopped when the machine ran short of memory beside the route of the
condition table, so that the routes above could finish. A third start from the same database,
with ``NUM_CORES=6`` and the machine to itself but for a ``.ci/run`` on two
cores, took 40 min at a peak of 12.4 GB. Detailed routing ended its passes
with 12,246, 1,997, 1,642, 25, 1, 1 and 0 violations. ``eul_csr`` is routed
clean at both corners: 47,068 instances, 5,264.5 µm² of standard cells,
+438.7 ps of setup slack at WC, +8.7 ps of hold slack at BC and +71.3 ps
at WC, no DRC violation and no unrouted net. Clock tree synthesis repaired
hold at 3,932 endpoints with 5,383 buffers. Before the review it was routed
with the spy registers at 49,018 instances, +353.2 ps, +8.0 ps and +80.7 ps.

``eul_trk`` with ``eul_trk_vtx`` was routed on its final text
(``make pnr UNIT=eul_trk``, ``NUM_CORES=4``) with its rail cuts 432 nm
apart, as for the other large dies. It is routed clean at both corners:
80,325 instances, 9,478.7 µm² of standard cells and its four register-file
tiles, +557.6 ps of setup slack at WC, +10.2 ps of hold slack at BC and
+82.4 ps at WC, no DRC violation and no unrouted net. The run took 1 h 40
min, of which its detailed route took 68 minutes after it had been held for
5, and it peaked at 15.0 GB against the 21.9 GB of its run with the
platform's rail cuts. Detailed routing ended its passes with 17,629, 2,469,
1,765, 34, 5, 5 and 0 violations. Before the review of the RTL, which moved
the vertex finder into ``eul_trk_vtx``, it was routed at +566.5 ps, +2.3 ps
and +72.5 ps with 78,795 instances.

The reduced whole ``eul_gdl``, with the taus, the score and the review's
table-access answer, was taken through the flow on its final text with the
settings of its earlier run (``make pnr UNIT=eul_gdl RUN=eul_gdl_reduced
PARAMS="NumBuiltEngines 2 NumBuiltAlgos 8 NumBuiltPairLanes 1"``). The
stages up to global routing took 25 minutes with ``NUM_CORES=2``, and its
detailed route was started 73 minutes later, when that of ``eul_trk`` had
ended, because two routes of about 15 GB do not fit in the machine's
memory. Detailed routing with ``NUM_CORES=4`` then took 64
minutes at a peak of 15.8 GB and ended its passes with 17,183, 2,243,
1,658, 66, 20, 20, 10, 10 and 0 violations. It is routed clean at both
corners: 68,983 instances, 7,917.7 µm² of standard cells and 2,553.6 µm²
of register files, +777.1 ps of setup slack at WC, +1.7 ps of hold slack
at BC and +25.7 ps at WC, no DRC violation and no unrouted net. Its run
before the taus, on the row of Routed results until now, had 62,839
instances and +797.4 ps, +7.8 ps and +7.2 ps.

Results after global route
--------------------------

``make pnr UNIT=eul_tcs`` and ``make pnr UNIT=eul_daq`` have been run with
these settings through clock tree synthesis and global route, including the
flow's repair after global route. Their detailed route is not part of the
figures below, so ``make pnr-report`` does not yet pass for them. The slacks
were read by hand in OpenROAD from ``5_1_grt.odb`` and ``5_1_grt.sdc`` of
each run, with propagated clocks and global-route parasitics
(``estimate_parasitics -global_routing``), using ``worst_slack -corner``.
Instances are every instance in that database. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Instances
     - Setup at WC
     - Hold at BC
     - Hold at WC
     - Hold buffers (clock tree, global route)
   * - ``eul_tcs``
     - full, with the rate counters
     - 16,838
     - +822.1
     - +15.9
     - +46.5
     - 1,648 and 0
   * - ``eul_daq``
     - full
     - 15,208
     - +1,082.8
     - +15.4
     - +68.7
     - 2,121 and 92

Both units meet setup and hold at both corners after global route, with the
hold margin of 15 ps held at BC. The worst setup path of ``eul_tcs`` ends in
the orbit ring of the rate counters (``ring_orbit_q``), and that of
``eul_daq`` is the output ``m_axis_tdata_o``. The worst hold endpoints at BC
are the write data of a register file of ``u_rules.u_history`` in
``eul_tcs`` and the write data (``wd_in``) of the RAM in ``eul_daq``, which
missed by 15.6 ps in the earlier routed run of ``eul_daq``. Detailed routing
adds coupling and detours, so the routed slacks will differ from these.

Hold repair
-----------

The 50 ps clock uncertainty applies to hold as well as to setup, and the RAM
macros have a hold time of 50 ps on every input. A register that loads
another register's output through one or two gates, and a macro input
driven from a register, therefore need 20 to 70 ps of added delay at BC.
``eul_tcs`` and ``eul_daq`` each have about 2,000 such endpoints after clock
tree synthesis. The flow's hold repair inserts at most 20 percent of the
instance count as buffers and stops with RSZ-0060 when it reaches that
limit. Without the library's hold buffers it can only use ``BUFx2`` and
larger buffers, which add little delay each, and both units reached the
limit before the margin.

The effect of the hold buffers was measured by hand. The placed database
of an earlier ``make pnr UNIT=eul_tcs``, made with the margin but without
the hold buffers, was taken through the flow's ``cts`` target again without
its timing repair (``SKIP_CTS_REPAIR_TIMING=1``), and ``repair_timing -hold
-hold_margin 15`` was run on the result in OpenROAD with placement
parasitics:

.. list-table::
   :header-rows: 1

   * - Cells allowed for hold
     - Buffers inserted
     - Hold at BC
     - Hold at WC
     - Result
   * - ``BUFx2`` and larger
     - 3,051
     - +0.18
     - +10.42
     - RSZ-0060, buffer limit reached
   * - with ``HB1xp67`` to ``HB4xp67``
     - 1,871
     - +15.08
     - +15.14
     - margin met

The same repair with the hold buffers on a database of ``eul_daq`` made in
the same way inserted
1,967 buffers and left +15.03 ps at BC and +15.16 ps at WC. The earlier
routed result of ``eul_daq``, −15.6 ps at BC on the write data of its RAM,
was made with neither the margin nor the hold buffers, and a repeat with a
30 ps margin stopped at the buffer limit.

Results after clock tree synthesis, earlier settings
----------------------------------------------------

Every figure from here to the end of ``eul_gdl`` by sub-units was taken
before the hold settings above, with a hold margin of zero, without the
hold buffers and with ``DFFHQx4`` still in use. They stop after clock tree synthesis, which
is the flow's ``cts`` target called with the settings of the ``pnr``
recipe::

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk EUL_ROOT=$PWD \
     UNIT=<unit> WORK_HOME=$PWD/build/pnr/<unit> NUM_CORES=3 cts

The earlier runs used ``NUM_CORES=2`` and the ``eul_sum`` run
``NUM_CORES=4``, and the reduced runs set their parameters with
``VERILOG_TOP_PARAMS`` directly. At that point the design is placed,
buffered and resized by ``repair_design``, the clock tree is built, and
``repair_timing`` has run for setup and hold. The slacks were read in
OpenROAD from ``4_cts.odb`` and ``4_cts.sdc`` with propagated clocks and
placement parasitics (``estimate_parasitics -placement``), using
``worst_slack -corner`` and ``report_checks`` per corner. These are not
routed figures.

Instances are every instance in the database after clock tree synthesis,
including tap cells, buffers, hold buffers and clock buffers. Slacks are in
picoseconds, and the worst setup slack is taken over all path groups. A unit
marked "reduced" was run at the size given under Reduced runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Setup at WC
     - Hold at BC
     - Hold at WC
     - Result
   * - ``eul_tcs``
     - 10,611
     - +1,158.3
     - −0.06
     - +15.6
     - setup met, hold missed by 0.06 ps
   * - ``eul_trk``
     - 38,827
     - +925.5
     - −0.34
     - −7.2
     - setup met, hold missed at both corners
   * - ``eul_csr``
     - 42,807
     - +434.5
     - +0.01
     - +0.26
     - met
   * - ``eul_muo``
     - 59,233
     - +146.6
     - −18.4
     - +18.9
     - after global placement only, setup met, hold not yet repaired
   * - ``eul_srt`` (muon shape)
     - 12,304
     - +1,290.2
     - +0.01
     - +27.0
     - met
   * - ``eul_sum``
     - 88,832
     - +647.0
     - −0.04
     - −0.4
     - setup met, hold missed by 0.4 ps
   * - ``eul_lnk`` (reduced)
     - 37,743
     - +233.5
     - −1.26
     - −10.8
     - setup met, hold missed by 10.8 ps at WC
   * - ``eul_cal`` (reduced)
     - 30,372
     - +775.1
     - +0.02
     - −13.0
     - setup met, hold missed by 13 ps at WC
   * - ``eul_jet`` (reduced)
     - 29,635
     - +1,072.7
     - −0.10
     - +2.0
     - setup met, hold missed by 0.1 ps
   * - ``eul_egc`` (reduced)
     - 32,831
     - +1,086.1
     - 0.00
     - −0.37
     - setup met, hold missed by 0.4 ps at WC
   * - ``eul_srt`` (jet shape, reduced)
     - 31,353
     - +1,230.1
     - +0.01
     - +0.38
     - met

Every unit in the table meets setup at 2,500 ps. The misses are all hold. In
the runs added here they are 1.3 ps or less at BC. At WC, ``eul_lnk`` and
``eul_cal`` miss by up to 10.8 ps and 13.0 ps on paths from their input
ports into the first registers (and, in ``eul_cal``, from the reset input
into the table's bank register). Hold is repaired by the flow, not in the
RTL.

The worst path of each check:

.. list-table::
   :header-rows: 1

   * - Unit
     - Check
     - Startpoint
     - Endpoint
   * - ``eul_tcs``
     - setup, WC
     - ``decision_o[208]`` flop
     - output ``decision_o[208]``
   * - ``eul_tcs``
     - hold, BC
     - ``u_rules.recent_q[3]``
     - ``u_rules.recent_q[3]``
   * - ``eul_trk``
     - setup, WC
     - ``hold_ratio_hi_q[0]``
     - ``prod_hi_q[159]``
   * - ``eul_trk``
     - hold, BC
     - ``ratio_lo_q[7]``
     - ``ratio_lo_q[7]``
   * - ``eul_trk``
     - hold, WC
     - input ``lnk_row_i[2111]``
     - ``u_store`` register file, ``wdata_in[63]``
   * - ``eul_csr``
     - setup, WC
     - input ``paddr_i[6]``
     - ``prdata_o[4]`` flop
   * - ``eul_csr``
     - hold, BC
     - ``gen_bank[1].u_bank.sum_cfg_o[1016]``
     - ``gen_bank[1].u_bank.sum_cfg_o[1016]``
   * - ``eul_srt``
     - setup, WC
     - input ``in_item_i[510]``
     - ``u_row.s1_above_q[83]``
   * - ``eul_srt``
     - hold, BC
     - ``u_row.s1_item_q[17]``
     - ``u_row.s2_item_q[17]``
   * - ``eul_muo``
     - setup, WC
     - input ``st_row_i[431]``
     - ``pick_pair_q[139]``
   * - ``eul_muo``
     - hold, BC
     - ``dist_valid_q``
     - ``near_valid_q``
   * - ``eul_sum``
     - setup, WC
     - ``u_ht.tag_o[1]`` (bank of the held tag)
     - ``sums_o[157]`` (ET threshold bit 1)
   * - ``eul_sum``
     - hold, BC
     - ``u_dot_ey.sq_o[46]``
     - ``u_dot_ey.cmb_frac_q[30]``
   * - ``eul_sum``
     - hold, WC
     - input ``tower_row_i[1758]``
     - ``col_sum_q[285]``
   * - ``eul_lnk``
     - setup, WC
     - input ``lane_en_i[8]``
     - output ``ready_o``
   * - ``eul_lnk``
     - hold, BC
     - ``gen_lane[15].gen_built.u_lane.word_q[15]``
     - ``u_buf`` register file of lane 15
   * - ``eul_lnk``
     - hold, WC
     - input ``lane_data_i[189]``
     - ``gen_lane[5].gen_built.u_lane.word_q[14]``
   * - ``eul_cal``
     - setup, WC
     - ``row_o[158]`` flop
     - output ``row_o[539]``
   * - ``eul_cal``
     - hold, BC
     - ``code1_q[59]``
     - ``code2_q[59]``
   * - ``eul_cal``
     - hold, WC
     - input ``row_i[56]``
     - ``code0_q[1048]``
   * - ``eul_jet``
     - setup, WC
     - input ``row_i[141]``
     - ``col_sum_q[94]``
   * - ``eul_jet``
     - hold, BC
     - ``out_q[1717]``
     - ``out_q[1281]``
   * - ``eul_jet``
     - hold, WC
     - input ``row_i[2593]``
     - ``col_hdr_q[19]``
   * - ``eul_egc``
     - setup, WC
     - ``last_q[0]``
     - ``em_pair_q[1495]``
   * - ``eul_egc``
     - hold, BC
     - ``gen_blk[0].gen_built.u_blk.outer_last1_q[9]``
     - ``gen_blk[0].gen_built.u_blk.outer_last2_q[9]``
   * - ``eul_egc``
     - hold, WC
     - input ``row_i[1300]``
     - ``em[1290]``
   * - ``eul_srt`` (jet)
     - setup, WC
     - ``gen_merge.u_final.tag_o[13]`` flop
     - output ``out_tag_o[13]``
   * - ``eul_srt`` (jet)
     - hold, BC
     - ``gen_merge.u_final.item_o[132]``
     - ``gen_merge.u_final.item_o[132]``
   * - ``eul_srt`` (jet)
     - hold, WC
     - input ``in_item_i[331]``
     - ``u_row.s1_item_q[331]``

The ``eul_muo`` run was stopped during the resizing step that follows global
placement, so its figures were read from ``3_3_place_gp.odb`` with
``2_floorplan.sdc``. That database has been buffered by ``repair_design``
during timing-driven placement, but it is not legalized, its clock is ideal
and no hold repair has run, so its hold slack is not comparable with the
other rows. The setup path is 24 cells deep (the input buffer, five
placement buffers on a net of about 230 loads and 18 logic cells): the
column select of ``st_row_i`` by ``col[i]`` and the pair add that loads
``pick_pair_q``. It meets with 146.6 ps before a clock tree is added.

``eul_sum`` was run in full. Its worst setup path runs from the bank bit of
the held tag through three levels of placement buffers, the bank
select of a threshold and a 32-bit compare built as a ripple of 20 majority
cells. Hold repair inserted 6,648 hold buffers, most of them on paths from
the input ports into the first registers, where the clock reaches the
registers 270 ps (BC) to 420 ps (WC) after the edge against the 300 ps
minimum input delay. The run took two hours, of which 22 minutes were hold
repair.

Reduced runs
------------

A unit of more than 40,000 cells after synthesis is too large for a run in
the time and memory available, so it is run with fewer copies of its
repeated slice. Each such unit has parameters for this, whose defaults
build the full unit, so simulation and ``make synth`` are not affected. The
ports keep their full width, and the slices not built read their inputs as
zero or drive zero, so synthesis removes them. Every stage
of a built slice is the same logic as in the full unit. What a reduced run
leaves out is the area of the other slices and the longer wires and larger
buffer trees of the full floorplan. Nets shared by all slices (a bank
select, a row flag, a timebase field) drive fewer loads than in the full
unit, so their paths read somewhat optimistic.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis, full unit
     - Reduced run (``PARAMS``)
     - Cells after synthesis, reduced
     - Left out
   * - ``eul_lnk``
     - 87,155
     - ``NumBuiltLanes 16``
     - 24,141
     - lanes 16 to 75 and the second timebase copy, so the first copy drives 16 lanes instead of 38, and the lock registers of 60 of the 76 terms of the link-ready AND
   * - ``eul_cal``
     - 56,182 with 16 of 64 columns
     - ``NumBuiltCols 4``
     - 25,236
     - columns 4 to 63 (their codes read as zero), while the mask and pile-up tables and their access logic are kept in full
   * - ``eul_jet``
     - 55,454
     - ``NumBuiltStCols 12``
     - 23,059
     - super-tower columns 12 to 31 (towers of columns 24 to 63)
   * - ``eul_egc``
     - 52,102 with 8 of 32 blocks
     - ``NumBuiltBlocks 4``
     - 28,363
     - blocks 4 to 31 and the column logic that only they use
   * - ``eul_srt`` (jet shape)
     - 73,411
     - ``NumIn 16 NumOut 6 NumInRows 10 ItemW 26 KeyW 16 OutCycle 23``
     - 28,258
     - list entries 6 to 11 of the three running lists and of the final merge, so the merge compares are 6 by 6 instead of 12 by 12 and its counts one bit narrower
   * - ``eul_srt`` (e/gamma shape)
     - 81,227
     - ``NumIn 20 NumOut 6 NumInRows 10 ItemW 24 KeyW 12 OutCycle 22``
     - 27,773
     - inputs 20 to 31 of each row, so the row stage compares 190 pairs instead of 496, and list entries 6 to 11 as in the jet shape
   * - ``eul_sum``
     - 70,775
     - ``NumBuiltGroups 4 NumBuiltJets 4 NumBuiltAxes 1``
     - 29,801
     - column groups 4 to 15 (48 of the 64 tower columns), 12 of the 16 jet slots, and the Ey and HTy product units
   * - ``eul_muo``
     - 45,259
     - ``NumBuiltMuoLanes 2``
     - 21,059
     - muon lanes 2 and 3 (muons 8 to 15), so 16 of the 64 duplicate pairs are compared
   * - ``eul_gdl_pair``
     - 56,007
     - ``NumBuiltLanes 3``
     - 23,888
     - lanes 3 to 6, so 27 of the 66 pairs are computed and held
   * - ``eul_gdl``
     - 312,270
     - ``NumBuiltEngines 2 NumBuiltAlgos 8 NumBuiltPairLanes 1``
     - 57,990, or 36,430 read flat
     - engines 2 to 15, algorithm units 8 to 63, pair lanes 1 to 6 (57 of the 66 pairs), and the table access of the engines not built

The worst setup path of the reduced ``eul_lnk`` is the link-ready output,
which by design has no register of its own: the input ``lane_en_i`` through
the AND over the lanes to ``ready_o``, with the 750 ps input and output
delays of the constraints. The AND keeps all 76 lane terms in the reduced
run. A lane not built reads its lock as zero, so its term is the inverted
enable alone, and every bit of ``lane_en_i`` still passes through the full
AND. In the netlist of
``make synth-unit UNIT=eul_lnk PARAMS="NumBuiltLanes 16"`` the fan-in of
``ready_o`` holds all 76 enable bits, the lock registers of lanes 0 to 15,
the alignment register and the crossing input. Only the lock registers of
the other 60 lanes are left out. Their paths start at the clock edge, while
the enables arrive 750 ps into the cycle, so the worst path of the reduced
run is the enable path of the full unit. In the netlists of the full unit
and of this size alike, the longest path from an enable bit to ``ready_o``
passes through four cells. A stand-in lock register in a lane not built
would need a lock source that such a lane does not have, so none is added.
The next worst path (+644.7 ps) runs from the timebase phase through the
bad-phase select and the lane's take-part flag to the payload register.

The counts of ``eul_lnk`` in the table are from before ``make synth-unit``,
which gives 80,475 cells for the full unit and 17,773 for this size.

The jet sorter is reduced through its own ``NumOut`` parameter instead, with
6 list entries in place of 12, so its output port is narrower too. Its row
stage, which compares and ranks the 16 inputs, is built in full.

The e/gamma sorter is reduced through the same parameters, and its RTL is
unchanged. Its bulk is in the merge of the three running lists and the final
merge, which grow with the square of ``NumOut``. With 16 inputs and all 12
list entries it still has 59,949 cells, so ``NumOut`` is 6 as in the jet
shape. With 20 inputs the row stage keeps its all-pairs compare, its rank
count and its rank select, with ranks of 5 bits as in the full shape. The
output strobe depends on ``NumInRows`` alone, so ``OutCycle`` 22 stays
inside its window of 18 to 27 cycles. The unit testbench passes at this
shape when it is built as an extra configuration
(``make build/srt/egr/Vsrt_egr SRT_CONFIGS=egr SRT_PARAMS_egr="egr 20 6 10 24 12 22"``).

``eul_sum`` has three parameters. Group q holds the tower columns q, 63−q,
31−q and 32+q, and a reduced run builds the first ``NumBuiltGroups`` groups
with all four columns, so each group still takes its full x and y
differences. Each product lane then selects among 2 groups instead of 8. The
jet slots built are spread evenly around phi (slots 0, 4, 8 and 12 with
``NumBuiltJets 4``), so every HTx and HTy group still compares bins on both
of its sides. The four product units alone hold 26,700 cells, so
``NumBuiltAxes 1`` leaves out the Ey and HTy units. The Ex and HTx units are
kept with their squares, and MET² and MHT² are then the squares of Ex and
HTx, so their final adds are gone. The four-tower add, the 16 x 16 multiply
or square and the 32-bit threshold compares with the bank select, the worst
path of the full unit, are all kept.

``eul_muo`` builds the first ``NumBuiltMuoLanes`` muon lanes, at least two
because the duplicate removal pairs each lane with the next one. With two
lanes, each of the 8 muons built keeps its three-column isolation select
over all 32 super-tower columns and its pT code, and its removal OR has 4
pair terms instead of 8.

Every lane of the pair unit has the same stages, so a reduced
``eul_gdl_pair`` keeps the 10-slot object select, the energy product, the
cosh and cos tables, the two 16 x 14 multiplies and the M2 recombination,
the worst stage of the full unit, in each lane built. Lane 0 also times the
tag, so it is always built.

``eul_gdl`` builds the first ``NumBuiltEngines`` condition engines, the
first ``NumBuiltAlgos`` algorithm units and the first ``NumBuiltPairLanes``
pair lanes. The condition and algorithm tables keep their full rows and
their register files. The table access reads and writes the words of the
engines built only, so a word of another engine reads zero. In the flat
netlist of the flow, synthesis then removes the register files whose read
data nothing uses: the reduced run keeps the 8 condition-table register
files of the two engines built (columns 0 to 7 of 64) and all 16 of the
algorithm table. The reduced run in the table builds two engines, so ``pair_o`` still fans out to more than
one engine, and the first algorithm row, whose eight units read copy 0 of
the condition bits of both engines. Pair lane 0 computes 9 of the 66 pairs,
and these cover all six pair classes.

The flow reads a unit flat, so constants cross the module boundaries there.
In ``eul_gdl`` this matters more than in the other units. With the hierarchy
kept, each algorithm unit is built for all 128 conditions and each engine
for all eight copies and all pairs. In the flat netlist an algorithm unit
selects among the 16 conditions of the two engines built, each engine keeps
one copy, and the pair-slot selects keep the 9 pairs built. The table gives
both counts, the second from ``make synth-unit`` with ``FLAT=1``.

The cell counts of the e/gamma sorter, ``eul_sum``, ``eul_muo``,
``eul_gdl_pair`` and ``eul_gdl`` are from ``make synth-unit``, which runs
the scripts of ``make synth`` on one unit, whole or at the size of its
``PARAMS``, and prints its cells and flip-flops. With the default values,
the units that have such parameters synthesize to the same cells and
flip-flops as their RTL before the parameters were added, counted with the
same scripts.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Flip-flops before
     - Cells after
     - Flip-flops after
   * - ``eul_sum``
     - 70,775
     - 6,979
     - 70,775
     - 6,979
   * - ``eul_muo``
     - 45,259
     - 2,317
     - 45,259
     - 2,317
   * - ``eul_gdl_pair``
     - 56,007
     - 8,134
     - 56,007
     - 8,134
   * - ``eul_gdl``
     - 312,270
     - 23,300
     - 312,270
     - 23,300

Both are routed clean at these sizes (Routed results). The runs are::

   make pnr UNIT=eul_sum RUN=eul_sum_reduced PARAMS="NumBuiltGroups 4 NumBuiltJets 4 NumBuiltAxes 1"
   make pnr UNIT=eul_gdl RUN=eul_gdl_reduced PARAMS="NumBuiltEngines 2 NumBuiltAlgos 8 NumBuiltPairLanes 1"

The reduced ``eul_lnk`` and ``eul_cal`` keep every port of the full unit,
7,201 and 5,786 pins, so ``syn/config.mk`` gives them core utilizations of
15 and 30 percent to make room for the pins, as for ``eul_csr``. The reduced
``eul_sum``, ``eul_muo`` and ``eul_gdl_pair`` have 5,316, 3,588 and 4,039
pins. At 40 percent their dies would hold about 4,000, 3,200 and 3,800 pin
positions by the cell area of ``make synth-unit`` and the pin spacing of
``eul_csr``, so they are given 20, 30 and 30 percent. The settings of
``eul_gdl_pair``, ``eul_muo`` and ``eul_sum`` have been taken through the
flow and placed every pin (Routed results).

Stages measured
---------------

The stages below hold more than one adder and a select. Their timing had
been argued from the adder delay and is now measured. The slack is the worst
setup slack at WC into the registers named, read from the same databases as
the results table.

.. list-table::
   :header-rows: 1

   * - Stage
     - Unit and run
     - Registers loaded
     - Setup at WC
   * - four-tower add
     - ``eul_sum``, full
     - ``col_sum_q``
     - +995.3
   * - MET squared add
     - ``eul_sum``, full
     - ``met2_q``
     - +988.6
   * - MHT squared add
     - ``eul_sum``, full
     - ``u_ht.mht2_q``
     - +942.5
   * - 32-bit threshold compares with the bank select
     - ``eul_sum``, full
     - ``sums_o.bits``
     - +647.0
   * - 16 x 16 multiply or square
     - ``eul_sum``, full
     - ``mul_lo_q`` of the four product units
     - +678.0
   * - CRC update
     - ``eul_lnk``, reduced
     - ``u_lane.crc_q``
     - +1,065.2
   * - CRC compare into the lock, skew and bad-phase state
     - ``eul_lnk``, reduced
     - ``u_lane.skew_q``, ``bad_q``, ``locked_q``
     - +723.5 (the worst path starts at the timebase phase, not at the CRC)
   * - gain multiply with saturation
     - ``eul_cal``, reduced
     - ``et5_q``
     - +1,125.7
   * - four-tower add
     - ``eul_jet``, reduced
     - ``col_sum_q``
     - +1,072.7 (the worst path of the run)
   * - hadronic fraction multiply
     - ``eul_egc``, reduced
     - ``u_blk.had_prod3_q``
     - +1,153.8
   * - isolation fraction multiply
     - ``eul_egc``, reduced
     - ``u_blk.iso_prod5_q``
     - +1,182.7

Hold at the register-file write pins
------------------------------------

The worst hold paths of ``eul_trk`` at WC run from the input ports straight
into the write data of the ``u_store`` register files, through one input
buffer and two hold buffers. The register file has a single timing view
with a 50 ps hold time, which is read at both corners. At WC the clock
reaches the macro 301 ps after the edge, later than the 300 ps minimum input
delay plus about 94 ps of buffers, so these paths are worst at the slow
corner. The hold repair of the earlier settings did not close them: eight
endpoints remained between −5.1 and −7.2 ps after clock tree synthesis.
With the hold buffers and the 15 ps margin, the routed ``eul_trk`` of
release 1.0 met hold with +56.7 ps at WC and +7.5 ps at BC, and with the
track vertex and isolation it meets hold with +72.5 ps at WC and +2.3 ps
at BC.

Unit settings
-------------

``eul_csr`` had 5,821 ports when it was first run. At the default 40
percent core utilization the die perimeter (404 um) held only 4,148 pin
positions and pin placement failed, so ``syn/config.mk`` set a core
utilization of 20 percent for this unit. It now has 5,864 ports, and at
20 percent its perimeter of 565 um holds 5,816 positions, so pin placement
failed again (PPL-0024) and the utilization is 18 percent. Placement
density stays at 0.60.

``eul_srt`` is parameterized, and its three shapes in ``eul_top`` are run
with the parameters of ``u_srt_mu``, ``u_srt_eg`` and ``u_srt_jet``::

   make pnr UNIT=eul_srt RUN=eul_srt_mu PARAMS="NumIn 16 NumOut 8 NumInRows 1 ItemW 34 KeyW 9 OutCycle 8"
   make pnr UNIT=eul_srt RUN=eul_srt_eg PARAMS="NumIn 32 NumOut 12 NumInRows 10 ItemW 24 KeyW 12 OutCycle 22"
   make pnr UNIT=eul_srt RUN=eul_srt_jet PARAMS="NumIn 16 NumOut 12 NumInRows 10 ItemW 26 KeyW 16 OutCycle 23"

The tables of ``eul_gdl`` are one module (``eul_gdl_tbl``) with the row
width as its parameter, 2,944 bits for the condition table and 728 bits for
the algorithm table. The condition table has 8,853 ports, so
``syn/config.mk`` gives ``eul_gdl_tbl`` a core utilization of 15 percent.

The first run of the condition table
(``make pnr UNIT=eul_gdl_tbl RUN=eul_gdl_tbl_cond PARAMS="Width 2944"``)
was stopped in global routing. The macro placer had packed its 64 register
files (``fakeregfile_32x46``) into a grid on the left of the 227 um die,
with the 2 um halo of every unit, so the channels between them were 4 um
wide. Global routing still had 11,117 overflowing cells after 10 of its 30
extra iterations (12,243 after 5), nearly all horizontal and in the macro
grid, and had taken 68 minutes of running time, so it was stopped after
13 iterations. ``syn/config.mk`` now gives ``eul_gdl_tbl`` a halo of 6 um.
The algorithm table in Routed results, with 16 register files, was run
with the 2 um halo before this setting.

The second run, with the 6 um halo, left 75 overflowing cells after 5
extra iterations of global routing and 7 after 10, and global routing
ended without overflow after 12. Read from ``5_1_grt.odb`` with
global-route parasitics, the table has 41,428 instances and meets setup
at WC with +468.3 ps and hold with +15.2 ps at BC and +21.0 ps at WC.
Detailed routing did not fit the memory of the build machine (24 GB): its
first pass took 8.5 GB at 10 percent, 15.2 GB at 20 percent and 19.0 GB at
30 percent of the die, and it was stopped there, while a second layout
beside it had been stopped by the kernel for lack of memory. The condition
table did not reach a routed result in that run.

The first run of the reduced ``eul_cal``
(``make pnr UNIT=eul_cal RUN=eul_cal_reduced PARAMS="NumBuiltCols 4"``)
stopped in global routing with GRT-0116: 75 cells still overflowed after
the 30 extra iterations, nearly all in the lower left of its 146 um die,
where the macro placer had packed its register files into a grid with 4 um
channels, as in the condition table of ``eul_gdl``. The second run was
started again from the clock-tree database with a hook before global route
that set the layer adjustment, which the floorplan stage stores in the
database, from the flow's 0.5 to 0.4 on layers M2 to M7. It made the
congestion worse, with 2,391, 2,140 and 2,479 overflowing cells after 5, 10
and 15 extra iterations against 375, 108 and 72 in the first run, and was
stopped after 18 iterations. The hook was then taken out, and
``syn/config.mk`` gives ``eul_cal`` a halo of 4 um around its 36 register
files. A third run was started from the floorplan with it. Its global
route converged after 6 extra iterations, and detailed routing ended with
no violation after 74 minutes at a peak of 12.7 GB (1 h 27 min for the
run). The flow's final report then failed its power-grid check
(PSM-0069): VDD does not reach 553 instances in a pocket at x 126 to 130
um and y 3 to 24 um beside the register files, 42 of them logic cells
(a leaf clock buffer and cells of the table's register-file columns) and
the rest fill, tap and row-end cells. So the run wrote no final
constraints, ``make pnr-report`` fails on it, and it is not routed clean.

The reduced ``eul_lnk``
(``make pnr UNIT=eul_lnk RUN=eul_lnk_reduced PARAMS="NumBuiltLanes 16"``)
reached detailed routing in 10 minutes. Its core of 31,019 um² comes from
the 15 percent utilization set for its 7,201 pins. Detailed routing was
stopped by the kernel for lack of memory 6 minutes into its first pass, at
12.3 GB, beside the detailed route of ``eul_cal`` at 11.3 GB. In the runs
of this page the memory of detailed routing follows the core area more than
the instance count: 9.0 to 10.7 GB for the cores of about 9,700 um² of
``eul_muo``, ``eul_egc`` and the two sorters, 11.1 GB for the 12,884 um² of
``eul_gdl_pair``, 12.7 GB for the 20,960 um² of ``eul_cal``, and over 19 GB
at 30 percent of the first pass for the 50,755 um² of the condition table.

In the router logs of the finished runs, the peak memory of detailed
routing grows with the number of fixed shapes the router reports before
routing (4.1 to 5.1 KB per shape), and 58 to 82 percent of those shapes
are the V1 cuts that join the M1 and M2 rails of the power grid. The
platform's grid places them at the minimum pitch of 36 nm along every rail,
about 95 cuts per um² of row area. ``syn/pdn.tcl`` builds the platform's
grid with these cuts 432 nm apart, and ``syn/config.mk`` uses it for the
units with the largest dies (``SPARSE_RAIL_UNITS``): ``eul_lnk``, ``eul_cal``,
``eul_sum``, ``eul_csr``, ``eul_gdl`` and the condition table. Every stripe,
strap and macro connection is the platform's. The units routed before this
setting keep the platform's grid.

The second run of the reduced ``eul_lnk``, with the platform's grid and the
build machine to itself, routed every net with no DRC violation in 54
minutes of detailed routing at a peak of 17.6 GB, and missed hold at BC:
34,966 instances, +77.5 ps of setup slack at WC, −15.0 ps of hold slack at
BC and +75.9 ps at WC. The failing paths run from the write-data flip-flops
into the write data of the lane buffers' register files. Each leaf clock
buffer of the register files drives three of them across the pin-sized
die, with 41 ps of wire delay at BC to the last one, so the clock reaches
the register file 9 ps after the flip-flop and the check needs the 50 ps
hold time of the macro and the 50 ps uncertainty beyond that. Hold repair
after global routing had left these paths at +15 ps by the global-route
estimate, and the routed wires took 30 ps of it. ``syn/config.mk`` now
repairs the hold of ``eul_lnk`` with a 45 ps margin (``HOLD_MARGIN``), and
the third run also uses the sparse rail cuts. It was routed clean on the
RTL before the spy, with 37,294 instances, 3,982.8 µm² of standard cells
and +103.9 ps of hold slack at WC, and its row under Routed results is now
that of the layout top. Its detailed routing took 43 minutes at a peak of
9.5 GB, against 17.6 GB with the platform's grid, and the whole run 1 h 23
min beside two other layouts. Its worst setup path, +87.9 ps at WC, is the
link-ready output: ``lane_en_i`` through the AND over the 76 lanes to
``ready_o``, between the 750 ps input and output delays of the
constraints. Its worst hold path at BC, +17.2 ps, is the register-file
write data of lane 10.

The first run of the reduced ``eul_sum``
(``make pnr UNIT=eul_sum RUN=eul_sum_reduced PARAMS="NumBuiltGroups 4 NumBuiltJets 4 NumBuiltAxes 1"``)
placed every pin at the 20 percent utilization, and its detailed routing was
stopped by the kernel at 12.8 GB, at 80 percent of its first pass, beside
two other routes. ``eul_csr``, first run at 20 percent, failed pin
placement (PPL-0024, Unit settings). Both were run again with the sparse
rail cuts. The second run of the reduced ``eul_sum`` is routed clean
(Routed results). Its 20 percent utilization placed every pin, and the run
took 1 h 15 min beside two other layouts, 42 minutes of it in detailed
routing at a peak of 8.3 GB. Its worst setup path, +481.5 ps at WC, runs
from the held tag (``u_ht.tag_o``) through the bank select of a threshold
and a 32-bit compare into ``sums_o``, of the same kind as the worst path of
the full unit after clock tree synthesis. Its worst hold path at BC
(+6.7 ps) runs from a coefficient register into the high product register
of the Ex product unit.

The second run of ``eul_csr`` (``make pnr UNIT=eul_csr RUN=eul_csr``), at
18 percent utilization with the sparse rail cuts, placed every pin and is
routed clean (Routed results). Its detailed routing was held for an hour
while another route used the machine's memory and took about 48 minutes of
running time at a peak of 10.5 GB. Its worst setup path, +220.0 ps at WC,
runs from the APB address ``paddr_i`` through the read select into
``prdata_o``, and starts 750 ps into the cycle by the input delay. Its
worst hold path at BC (+6.7 ps) is the copy of a configuration bit from one
bank to the other (``sum_cfg_o`` of bank 0 into bank 1).

The fourth run of the reduced ``eul_cal`` ended its rows at the 4 um macro
halo (``ROWS_HALO`` in ``syn/config.mk``), so that the 8 um channels
between its register files hold no row piece out of reach of the M5
straps. It passed global routing and was stopped by the kernel for memory
at 11.1 GB in the second pass of detailed routing, beside the route of
``eul_gdl``. The fifth run adds the sparse rail cuts. It routed every net
with no DRC violation (43 minutes of detailed routing at a peak of 8.7 GB,
2 h 39 min for the run, most of it waiting for memory), and the power-grid
check of the final report found every shape of VDD and VSS connected. It
misses hold at BC by 3.0 ps: 30,057 instances, +39.2 ps of setup slack at
WC, −3.0 ps of hold slack at BC and +73.5 ps at WC. The failing path runs
from the row register of the table access (``u_tbl.pipe_row_q``) into a
register file of the mask and pile-up tables, the kind of flip-flop to
register-file path that missed in the second run of ``eul_lnk``. The worst
setup path runs from the access state (``u_tbl.acc_state_q``) into a
register file of the same tables.

The sixth run of the reduced ``eul_cal`` repairs hold with the 45 ps margin
of ``eul_lnk`` (``HOLD_MARGIN_eul_cal``) and is otherwise the fifth. Clock
tree synthesis inserted 2,319 hold buffers at 2,189 endpoints, and the
repair after global routing 23 more. It is routed clean (Routed results):
30,558 instances, +621.8 ps of setup slack at WC, +37.7 ps of hold slack at
BC and +86.4 ps at WC, no DRC violation and every rail connected. The run
took 1 h 15 min on three cores beside the half-width condition table,
``make synth`` and simulation builds, 55 minutes of it in detailed routing
at a peak of 8.7 GB. Its worst setup path runs from the table access
register ``u_tbl.acc_tbl_q`` into the write data of a table register file,
and its worst hold path at BC from ``et5_q`` into ``row_o``.

The third run of the condition table ended its rows at its 6 um halo as
well. Clock tree synthesis then left it with hold violations at the write
data of its register files (−394 ps at first), and hold repair stopped at
its buffer limit (RSZ-0060) with −234 ps left, after 5,061 hold buffers. The
table was run a fourth time with rows 2 um from the macros, as in its
second run, and the sparse rail cuts. Up to global routing it repeated the
second run (2,983 endpoints repaired for hold with 5,209 buffers). Its
detailed routing was held back for memory behind the other units and
stopped before it started.

The fifth run of the condition table repairs hold with the 45 ps margin
(``HOLD_MARGIN_eul_gdl_tbl``) and keeps the rows 2 um from the macros and
the sparse rail cuts of the fourth. Clock tree synthesis found 3,158
endpoints with hold violations and repaired them with 224 hold buffers and
100 resized cells, and the repair after global routing added 11 buffers at
10 endpoints. Its detailed routing started beside the Verilator build of
the whole netlist for the gate-level checks, which the kernel stopped for
memory at 12 GB during the first pass, and ran beside ``make mutants``
after that. It took 41 minutes on four cores at a peak of 14.1 GB, against
19.0 GB at 30 percent of the first pass with the platform's grid. It is routed clean (Routed results): 43,361
instances, +583.0 ps of setup slack at WC, +28.1 ps of hold slack at BC and
+91.7 ps at WC, no DRC violation and every rail connected. The whole run
(``make pnr UNIT=eul_gdl_tbl RUN=eul_gdl_tbl_cond PARAMS="Width 2944"``)
took 57 minutes of stage time. The worst setup path runs from a register
file through the read data to ``rd_data_o``, and the worst hold path at BC
from the read address register ``ram_raddr_q`` into the read address of a
register file.

The condition table was also run at half width
(``make pnr UNIT=eul_gdl_tbl RUN=eul_gdl_tbl_cond_half PARAMS="Width 1472"``),
with the 45 ps hold margin and the sparse rail cuts. This is a reduced run.
It keeps every structure of the table (the word selects, the read and write
paths of the register files, the APB word access, the clear after reset and
the copy after a swap) and builds 32 of the 64 register files. It leaves
out the other half of each row, with 1,472 bits of each of the three
row-wide ports and their wiring, and its die is sized for 4,437 ports
instead of 8,853. It
is routed clean (Routed results): 19,474 instances, +954.4 ps of setup
slack at WC, +43.7 ps of hold slack at BC and +106.9 ps at WC. Clock tree
synthesis repaired hold at 1,350 endpoints with 1,265 buffers. Detailed
routing took 31 minutes on two cores at a peak of 6.1 GB, beside the
reduced ``eul_cal``. The worst setup path runs from a register file
through the read data to ``rd_data_o``, and the worst hold path at BC from
``clear_done_o`` into the write address register ``ram_waddr_q``.

``eul_gdl`` by sub-units
------------------------

``eul_gdl`` is too large to be taken through the flow in one run, so its
sub-units were run on their own with the unit as the top level, the same
configuration and constraints, and the earlier settings. The pair kinematics
(``eul_gdl_pair``) was run with the flow's ``cts`` target and
``UNIT=eul_gdl_pair``. One condition engine (``eul_gdl_eng``) was run with
``UNIT=eul_gdl_eng`` and the value of ``Copies`` that ``eul_gdl`` gives its
16 engines::

   VERILOG_TOP_PARAMS="Copies 8"

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Cells after synthesis
     - Instances
     - Setup at WC
     - Hold at BC
     - Hold at WC
   * - ``eul_gdl_pair``
     - 61,760
     - 79,584
     - +680.5
     - −0.29
     - +0.03
   * - ``eul_gdl_eng``
     - 11,224
     - 16,443
     - +856.8
     - +1.18
     - +3.07

The pair unit is past the size normally taken through layout in one run,
but it reached clock tree synthesis without a change to the flow. Its
instances include 7,671 tie cells, one for the set pin of every flip-flop,
and 5,332 hold buffers.

The engine has 4,284 ports, and at 40 percent core utilization the die
perimeter (232 um) holds only 2,352 pin positions, so pin placement fails.
The engine run set a core utilization of 10 percent, which gives a die of
113.9 um. It was set on the make command line for the run shown here, and
``syn/config.mk`` now sets it for this unit, as for ``eul_csr``.

The worst paths:

.. list-table::
   :header-rows: 1

   * - Sub-unit
     - Check
     - Startpoint
     - Endpoint
   * - ``eul_gdl_pair``
     - setup, WC
     - ``g_lane[4].low_q[7]``
     - ``pair_o[3006]`` flop
   * - ``eul_gdl_pair``
     - hold, BC
     - ``g_lane[6].prod_q[6]``
     - ``g_lane[6].prod2_q[6]``
   * - ``eul_gdl_pair``
     - hold, WC
     - input ``eg_list_i[84]``
     - ``g_lane[3].p1_q[2]``
   * - ``eul_gdl_eng``
     - setup, WC
     - ``class_q[47]``
     - ``win_q[1]``
   * - ``eul_gdl_eng``
     - hold, BC
     - ``word_min_count_q[2]``
     - ``min_count_q[2]``
   * - ``eul_gdl_eng``
     - hold, WC
     - input ``word_i[140]``
     - ``windows_q[52]``

The worst setup stage of the pair unit is the recombination of the two
partial products into M2 (``upper`` and ``lane_m2`` in
``eul_gdl_pair.sv``). The 30-bit add of ``high_q`` and the upper bits of
``low_q`` is a ripple carry of 14 majority cells, followed by the
saturation test of its top five bits and the select of all 32 bits of M2.
Pairs of the last slot load the result straight into ``hold_q``, which
drives ``pair_o``, and the other slots load ``stage_q``, which has the same
logic in front of it and a slack within 1 ps of the worst. The stage meets
with 680.5 ps at WC.

The worst setup path of the engine starts at the pair class of one pair
slot (``class_q``), which drives the select of the pair kinematics through
five placement buffers, and ends in the M2 window compare that loads
``win_q``. It meets with 856.8 ps at WC. Both sub-units meet setup. The only
miss is the hold of the pair unit at BC, with a total negative slack of
−0.95 ps and the worst path from ``prod_q`` to ``prod2_q`` of lane 6.

The sub-unit runs leave out most of ``eul_gdl``:

* the condition and algorithm tables (``u_cond_tbl``, ``u_algo_tbl``) and
  the table access,
* the 64 algorithm units (``eul_gdl_algo``),
* 15 of the 16 condition engines,
* the wiring between the pair unit and the engines, where ``pair_o`` fans
  out to all 16 engines, and between the engines and the algorithm units.

In the sub-unit runs these connections are ports with the input and output
delays of ``syn/constraints.sdc``, so the timing of ``eul_gdl`` as one unit
is still open. The reduced run of ``eul_gdl`` under Reduced runs keeps them
for two engines, eight algorithm units and one pair lane, and it is routed
clean (Routed results:
``make pnr UNIT=eul_gdl RUN=eul_gdl_reduced PARAMS="NumBuiltEngines 2 NumBuiltAlgos 8 NumBuiltPairLanes 1"``).
The rest of this paragraph describes its run before the taus, and its run
on the final text is under Release 2.0. ``syn/config.mk`` gives it a 20 percent utilization, 6 um halos around its
24 register files, rows ended at the halo and the sparse rail cuts; its die
is 202 um wide. Its first detailed routing was stopped by the kernel for
memory at 13.0 GB, at 90 percent of the first pass, beside the route of
the reduced ``eul_lnk``. Started again from the global-route database with
the machine's memory to itself, detailed routing took 52 minutes at a peak
of 14.3 GB. Its worst setup path, +797.4 ps at WC, runs from the table
request input ``tbl_req_i`` into a register file of the algorithm table,
and its worst hold path at BC (+7.8 ps) from the held muon list
(``mu_q``) into the pair unit's ``mu_lead_q``. The hold slack at WC is
+7.2 ps.
