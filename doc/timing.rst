Placed timing
=============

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
   * - clock uncertainty
     - 50 ps
   * - input delay, maximum and minimum
     - 750 ps and 300 ps
   * - output delay, maximum and minimum
     - 750 ps and 0 ps
   * - setup corner
     - WC (slow-slow cell libraries)
   * - hold corner
     - BC (fast-fast cell libraries)

The RAM macros have one timing view, which is read for both corners.

Method
------

``make pnr UNIT=<unit>`` runs the whole flow. The figures below stop after
clock tree synthesis, which is the flow's ``cts`` target called with the same
settings as the ``pnr`` recipe in the Makefile::

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk EUL_ROOT=$PWD \
     UNIT=<unit> WORK_HOME=$PWD/build/pnr/<unit> NUM_CORES=2 cts

At that point the design is placed, buffered and resized by
``repair_design``, the clock tree is built, and ``repair_timing`` has run for
setup and hold with the default margins of zero. The slacks were read in
OpenROAD from ``4_cts.odb`` and ``4_cts.sdc`` with propagated clocks and
placement parasitics (``estimate_parasitics -placement``), using
``worst_slack`` and ``report_checks`` per corner. These are not routed
figures. Detailed routing adds wire load and coupling, and hold slacks
that the flow left at about zero will move.

Results after clock tree synthesis
----------------------------------

Instances are every instance in the database after clock tree synthesis,
including tap cells, buffers, hold buffers and clock buffers. Slacks are in
picoseconds, and the worst setup slack is taken over all path groups.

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

Every unit in the table meets setup at 2,500 ps. The misses are all hold,
and hold is repaired by the flow, not in the RTL.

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

The ``eul_muo`` run was stopped during the resizing step that follows global
placement, so its figures were read from ``3_3_place_gp.odb`` with
``2_floorplan.sdc``. That database has been buffered by ``repair_design``
during timing-driven placement, but it is not legalized, its clock is ideal
and no hold repair has run, so its hold slack is not comparable with the
other rows. The setup path is 24 cells deep (the input buffer, five
placement buffers on a net of about 230 loads and 18 logic cells): the
column select of ``st_row_i`` by ``col[i]`` and the pair add that loads
``pick_pair_q``. It meets with 146.6 ps before a clock tree is added.

Hold at the register-file write pins
------------------------------------

The worst hold paths of ``eul_trk`` at WC run from the input ports straight
into the write data of the ``u_store`` register files, through one input
buffer and two hold buffers. The register file has a single timing view
with a 50 ps hold time, which is read at both corners. At WC the clock
reaches the macro 301 ps after the edge, later than the 300 ps minimum input
delay plus about 94 ps of buffers, so these paths are worst at the slow
corner. The flow's hold repair did not close them: eight endpoints remain
between −5.1 and −7.2 ps.

Unit settings
-------------

``eul_csr`` has 5,821 ports. At the default 40 percent core utilization the
die perimeter (404 um) holds only 4,148 pin positions and pin placement
fails, so ``syn/config.mk`` sets a core utilization of 20 percent for this
unit alone. Placement density stays at 0.60.

``eul_srt`` is parameterized. The flow takes top-level parameters through
``VERILOG_TOP_PARAMS``, and the run used the shape of the muon sorter
(``u_srt_mu`` in ``eul_top``)::

   VERILOG_TOP_PARAMS="NumIn 16 NumOut 8 NumInRows 1 ItemW 34 KeyW 9 OutCycle 8"

The electron and jet sorters (``u_srt_eg`` and ``u_srt_jet``, ten input
rows of 32 and 16 items) were not run.

``eul_gdl`` by sub-units
------------------------

``eul_gdl`` is too large to be taken through the flow in one run, so its
sub-units were run on their own with the unit as the top level, the same
configuration and constraints, and the method above. The pair kinematics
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
is still open.

Hold of ``eul_daq``
-------------------

``make pnr UNIT=eul_daq`` has been run to completion with setup at
+1,247 ps (WC), hold at −15.6 ps (BC) on the flop-to-macro ``wd_in`` paths
and no DRC errors. One repeat was made with ``HOLD_SLACK_MARGIN=30`` (ps)
and no other change. At clock tree synthesis the hold repair found 2,408
endpoints under the margin, inserted 2,515 hold buffers and stopped with
RSZ-0060 (maximum buffer count reached), so the flow ended there. The margin
is not set in ``syn/config.mk``, and the hold violation of ``eul_daq`` is
still open.

Units not run
-------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - ``eul_lnk``
     - Not run. Large unit, outside the small and medium units taken through the flow so far.
   * - ``eul_cal``
     - Not run. Large unit, outside the small and medium units taken through the flow so far.
   * - ``eul_egc``
     - Not run. Large unit, outside the small and medium units taken through the flow so far.
   * - ``eul_jet``
     - Not run. Large unit, outside the small and medium units taken through the flow so far.
   * - ``eul_gdl``
     - Not run as one unit. Two of its sub-units are given above.
   * - ``eul_sum``
     - Not run. It is the largest of the medium units and needs a longer run than was available.
   * - ``eul_daq``
     - Not run to clock tree synthesis with default settings. Its routed result is given above.
