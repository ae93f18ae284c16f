Known issues
============

Each entry is a known failure, an unmet target or a feature not yet built,
with its reason. No test of the regression list fails at present
(``dv/tests/known_failing.txt`` is empty).

Features not yet built
----------------------

* Pair conditions (delta-eta, delta-phi and mass squared from cosh and cos
  tables over the leading objects) are not built. Condition types 4 to 7
  evaluate to false, and the condition word and engine datapath leave room
  for them.
* The per-algorithm rate counters before and after prescale are not built.

Targets not yet met or not yet measured
---------------------------------------

* 400 MHz is not demonstrated for the whole block. ``make synth`` times the
  unbuffered netlist before placement, where nets that fan out to hundreds
  of flops give slacks of tens of nanoseconds that say nothing about the
  placed design. After placement and clock tree synthesis, ``eul_tcs``,
  ``eul_trk``, ``eul_csr``, ``eul_sum`` and the muon-shaped ``eul_srt`` meet
  setup at 2.5 ns, and ``eul_muo`` meets it after global placement.
  ``eul_lnk``, ``eul_cal``, ``eul_jet``, ``eul_egc`` and the jet sorter meet
  it in runs with fewer columns, blocks, lanes or list entries than the full
  unit, which leave out the area, wire length and buffer trees of the rest
  (``doc/timing.rst``). ``eul_gdl`` and the e/gamma sorter have not been
  through the flow.
* Hold is not closed. ``make pnr UNIT=eul_daq`` routes with hold at -15.6 ps
  at the fast corner on flop-to-macro write data, and a hold margin of 30 ps
  ran out of hold buffers. After clock tree synthesis ``eul_trk`` keeps
  eight register-file write-data endpoints at -5 to -7 ps at the slow
  corner, and the reduced ``eul_lnk`` and ``eul_cal`` keep input-to-register
  paths at up to -10.8 ps and -13.0 ps there. ``eul_sum``, ``eul_jet`` and
  ``eul_egc`` miss by 0.4 ps or less. No unit other than ``eul_daq`` has
  been routed.
* The stages once argued from adder delays are measured at the slow corner
  after clock tree synthesis. The four-tower add has +995 ps of setup slack
  in ``eul_sum`` (+1,073 ps in ``eul_jet``), the MET squared and MHT squared
  adds +989 ps and +943 ps, and the 32-bit threshold compares +647 ps, which
  is the worst path of ``eul_sum``. In ``eul_lnk`` the CRC update has +1,065
  ps, and the registers that take the CRC compare have +724 ps on a path
  from the timebase. The gain multiply with saturation of ``eul_cal`` has
  +1,126 ps.
* Flop budgets of the architecture are exceeded by ``eul_egc`` (29,000
  against about 26,000) and ``eul_sum`` (6,979 against about 6,000), measured
  by ``make synth``. The block total (114,611) is well under the limit.
* The condition and algorithm tables of ``eul_gdl`` are 8 rows of 1,024 bits
  per bank, which map onto 92 register-file tiles of 32 rows, three quarters
  of them unused. This costs area.

Design notes that a user should know
------------------------------------

* ``eul_lnk`` forms link-ready from its own lock registers and the
  ``LANE_EN`` and crossing registers of other units, without a register of
  its own, to meet the cycle rule of the specification. The counter clear
  also fans out to all 76 lane counters without a local register.
* The sums and muon units assume crossings exactly ten cycles apart, which
  the strobe rules guarantee. Assertions check it.
* Reserved bits of table words read as 0, as for registers.

Verification gaps
-----------------

* The e/gamma efficiency target is met with the menu of the
  ``eg_efficiency`` test (pile-up value 4 per tower once four towers of a
  ring are occupied, hadronic fraction 16/64, isolation 32/64, counted
  occupancy 9 to 13%). Lighter pile-up settings gave 75 to 85% on the model,
  so the figure depends on the menu.
* The cycle at which trigger-enable rises is taken from the model, and the
  harness checks independently only that no accept is made inside the guard.
* The brute-force local-maximum checks take the set of lanes that took part
  from the model.
* Error-counter saturation at 65535, ``PS_CLEAR`` and ``CNT_CLEAR`` with
  decisions in flight, and a stream transfer in the first cycle after reset
  (no record can exist then) are not exercised.
* ``pslverr_o`` is not compared where the model marks the response as open
  (accesses inside the window of a swap's copy).

Sign-off runs not yet in place
------------------------------

* ``make formal`` and ``make mutants`` do not exist yet. Deliberate test
  bugs were applied by hand to copies of several units and of the model
  during development, but no RTL mutant table is committed.
* ``make coverage`` runs outside CI. ``eul_cal`` reports 88.9% of its
  branches against the 90% target, because Verilator records zero for an
  ``if`` arm that ends in ``return`` (two arms that run millions of times).
  The jet pile-up bin clamp at 15 and the clearing of bad-phase marks when
  all ten phases are marked are not reached by any test. The RTL has no
  cover points yet, and toggle, expression and FSM coverage are not
  measured (see ``doc/coverage.rst``).
* The gate-level check of the synthesized netlist in Icarus has not been
  run.
