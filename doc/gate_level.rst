Gate-level checks
=================

The synthesized netlist is checked in two ways, one unit at a time. Each
unit is synthesized on its own by the scripts of ``make synth``, with the
parameters that ``eul_top`` gives its instance, so the three shapes of
``eul_srt`` are three netlists. The whole block (about a million cells) has
not been run, because it needs more memory than the build machine had free
beside the layout runs.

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
Every one-bit output of the unit whose name marks it as a valid, ready,
strobe, last, done, busy, acknowledge, request, accept, error, clear, copy or
swap is checked for a known value before the first clock edge, in every
cycle of reset and in every cycle after it.

``make gls-units`` and ``make gls-reset-units`` run every unit in turn and
print one line each. Neither check is part of CI.

Results
-------

Measured on a machine shared with other builds, at a load of 10 to 34 on
eight cores. Peak memory is that of the largest single process of either
check, and the build time of ``make gls`` includes the compile of the RTL of
the rest of the block.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - ``smoke``
     - Build of ``make gls``
     - Reset from X
     - Peak memory
   * - ``eul_lnk``
     - 80,475
     - pass
     - 6 min
     - pass
     - 2.4 GB
   * - ``eul_cal``
     - 161,161
     - pass
     - 13 min
     - pass
     - 4.1 GB
   * - ``eul_egc``
     - 198,628
     - pass
     - 11 min
     - pass
     - 5.2 GB
   * - ``eul_jet``
     - 55,226
     - pass
     - 5 min
     - pass
     - 1.9 GB
   * - ``eul_sum``
     - 70,775
     - pass
     - 6 min
     - pass
     - 2.1 GB
   * - ``eul_srt`` (e/gamma)
     - 81,227
     - pass
     - 9 min
     - pass
     - 2.9 GB
   * - ``eul_srt`` (jet)
     - 70,095
     - pass
     - 13 min
     - pass
     - 2.5 GB
   * - ``eul_srt`` (muon)
     - 10,466
     - pass
     - 6 min
     - pass
     - 1.0 GB
   * - ``eul_trk``
     - 29,286
     - pass
     - 4 min
     - pass
     - 1.1 GB
   * - ``eul_muo``
     - 45,259
     - pass
     - 5 min
     - pass
     - 1.5 GB
   * - ``eul_gdl``
     - 312,270
     - not run, build stopped at the 6 GB limit
     - stopped after 38 min
     - pass
     - 3.9 GB (reset check)
   * - ``eul_tcs``
     - 10,382
     - pass
     - 7 min
     - pass
     - 1.0 GB
   * - ``eul_daq``
     - 9,447
     - pass
     - 9 min
     - pass
     - 1.1 GB
   * - ``eul_csr``
     - 36,596
     - pass
     - 19 min
     - pass
     - 1.4 GB

Every ``smoke`` run that passed checked 335 decisions and 91 records with no
mismatch and no assertion. Each reset run took under five minutes. The
reset check fails on a netlist whose flop has its reset tied off: with the
reset of one flop of the decision output removed from a copy of the
``eul_tcs`` netlist, it reported ``decision_o.valid`` and ``l1a_valid_o``
unknown before the first edge.

The limits of both checks are listed in ``doc/known_issues.rst``.
