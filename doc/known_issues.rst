Known issues
============

Each entry is a known failure, an unmet target or a feature not yet built,
with its reason.

Features not yet built
----------------------

* Pair conditions (delta-eta, delta-phi and mass squared from cosh and cos
  tables over the leading objects) are not built. Condition types 4 to 7
  evaluate to false.
* The per-algorithm rate counters before and after prescale are not built.

Sign-off runs not yet in place
------------------------------

* ``make coverage``, ``make formal`` and ``make mutants`` do not exist yet.
* ``make pnr`` has not been run to completion on any unit.
