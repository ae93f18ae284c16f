Mutants
=======

A mutant is a deliberate test bug: one line of the RTL is changed on a copy
of ``rtl/`` under ``build/mutants/<id>/``, the copy is built, and the test
named for that line is run against it. The product sources are never
changed, and no mutant is selectable by a switch, define or parameter of the
design. A mutant is killed when its test fails. The test's own checks, an
assertion and the cycle watchdog of the testbench all count. A build error,
a wall-clock time-out, a line that is gone or a test that already fails on
the unmutated copy never counts as a kill.

The requirements ask for 30 one-line faults on lines drawn once with
``shuf`` across the units, half of them in control logic. Every survivor
gets a new test or a proof of equivalence with ``eqy`` or ``mcy``, and at
most two may be waived, each with its reason.

Drawing
-------

``dv/mutants/draw.py`` lists the logic lines of the units' files in
``rtl/eul.f`` (``eul_lnk`` to ``eul_csr``), shuffles the list once with
``shuf`` fed a fixed random source built from the seed, and walks the
shuffled list. A line is taken while its class still has room (15 control
and 15 data lines) and its unit has fewer than its share. The first pass
gives each unit up to two lines and the second fills the rest with at most
three per unit. The seed and the commit drawn from are written at the head
of the table, so the draw can be repeated.

The following lines are never drawn: comments, declarations, port lists and
instance connections, packages, the shared wrappers and ``eul_top``, code
inside ```ifndef SYNTHESIS``, assertion macros, elaboration checks of
parameters, generate loops and the reset condition ``if (!rst_ni)``. A line
is drawn only if at least one operator applies to it.

A line is control when a name it assigns (or, for a condition or a
continued expression, a name it reads) contains one of the control words of
the script, such as ``valid``, ``ready``, ``state``, ``ptr``, ``cnt``,
``en``, ``start``, ``phase``, ``busy``, ``pend``, ``row``, ``tag``,
``lock`` or ``err``. Every other line is data. The class is decided by names
only, so a few lines sit on the border (a lock compare on ``prev_d`` is
counted as data).

Operators
---------

Each row's fault is picked from a fixed list. Row ``n`` tries the operator
at position ``(n - 1) mod 5`` first and then the next ones in order, and
takes the first that applies to its line. Each operator changes the first
place on the line where it applies.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Operator
     - Change
   * - ``invert``
     - an ``if`` condition or a ``?:`` select is negated, else ``==`` and
       ``!=`` are exchanged, else a ``!`` is removed
   * - ``swap``
     - the operands of ``<``, ``<=``, ``>`` or ``>=`` are exchanged
   * - ``off_by_one``
     - a decimal constant, sized or not, outside a select, a width or a
       replication count is increased by one
   * - ``drop``
     - the right operand of ``&&``, ``||``, ``&``, ``|``, ``^``, ``+`` or
       ``-`` is removed, outside selects
   * - ``wrong_bit``
     - ``1'b0`` and ``1'b1`` are exchanged, else a constant bit select
       ``[k]`` becomes ``[k ^ 1]``

The table
---------

``dv/mutants/table.tsv`` holds one row per mutant, with tab-separated
columns. It was committed before any mutant was run.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Contents
   * - ``id``
     - ``m01`` onwards, never reused
   * - ``file``, ``line``
     - the source file and the line number at the draw
   * - ``old``, ``new``
     - the text of the line without its comment, before and after the fault
   * - ``operator``, ``class``
     - as above, or ``reported`` for a row written by hand (see Reported
       faults)
   * - ``test``
     - the test that must catch the fault, as ``name/seed``
   * - ``note``
     - ``removed: build error`` or ``removed: line gone`` for a row that has
       left, ``waived:`` with the reason, ``eqy <module>:`` or
       ``sby <harness>:`` with the reason for a mutant proved equivalent, or a plain remark such as the test
       that a mutant first survived

A row leaves the set of mutants only if it does not build or its line is
gone, and it stays in the file with a ``removed:`` note that says which. A
later draw only adds rows. A fault that was found outside the table and passed
every test gets a row of its own, written by hand with the operator
``reported``, once a test catches it. Such a row is not drawn and does
not count towards the 30 drawn faults. ``draw.py --add N`` appends ``N`` rows with new
ids, drawn from the current RTL with the same rules, and skips every line
whose text is already in the table. Its seed and commit are added to the
head of the table.

Running
-------

``make mutants`` runs ``dv/mutants/run.py``. It first copies ``rtl/`` once,
and every copy of the run, unmutated or mutated, is taken from that
snapshot. It builds an unmutated copy for each kind of test in the table
and runs every named test on it. A test that fails there leaves its
mutants not run. Then every mutant is run in its own copy.

To apply a fault, the runner looks for the old text on the recorded line. If
the line has moved, the old text must occur on exactly one line of the file.
Otherwise the mutant is reported as ``line gone`` and is not run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Build and run
   * - ``srt``, ``egc``, ``gdl``, ``lnk``
     - the unit testbench, built by the rules of its ``.mk`` file in the copy
       and run with ``make test-<unit> <UNIT>_SEED=<seed>``
   * - any other name
     - the top-level testbench, ``Vtb +test=NAME +seed=N``, linked with a
       build of ``eul_top`` in the copy
   * - note ``eqy <module>: ...``
     - ``eqy`` with the ``sby`` strategy (see below), the module of
       ``rtl/`` as gold and the mutated copy as gate, both read through
       slang with ``SYNTHESIS`` defined; all bits of a matched net share
       one partition (``merge * \0``), so ``eul_jet`` takes 58 partitions
       instead of 4,636
   * - note ``sby <harness>: ...``
     - SymbiYosys on ``dv/mutants/<harness>.sby``: the harness
       ``dv/mutants/<harness>.sv`` holds the unit of ``rtl/`` as gold and
       the mutated copy, renamed ``<unit>_gate``, as gate; every task of
       the file must pass (see below)

The unit testbenches of ``make test`` are compiled through the runner's
compiler cache (``build/ccache``, with the runner's settings), so in a tree
where ``make test`` ran first, as in CI, the unmutated unit builds take most
of their objects from it. They are verilated and linked as before, and the
cache returns an object only for the same source text and options. Where the
rules of a unit give Verilator more jobs than the runner does (four in
``gdl.mk`` against ``MUTANT_JOBS``), the generated C++ is grouped into other
files, and those are compiled again.

Top-level builds
----------------

The base build of the top-level testbench is a hierarchical Verilator build
of ``eul_top`` in which every unit is a hierarchical block, verilated and
compiled into a library of its own. Verilator 5.052 gives a block with
parameters a library that the top never calls and compiles the unit into the
top instead. The runner therefore wraps each instance of a unit with
parameters in a generated module without parameters, and the wrapper is the
block. The wrappers are written to ``build/mutants/blocks/`` with a copy of
``eul_top`` whose instances name them and a file list that takes that copy
in place of ``rtl/eul_top.sv``. Nothing in ``rtl/`` is changed.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Unit
     - Block
   * - ``eul_trk``, ``eul_tcs``, ``eul_csr``
     - the unit itself, which has no parameters
   * - ``eul_lnk``, ``eul_cal``, ``eul_egc``, ``eul_jet``, ``eul_sum``,
       ``eul_muo``, ``eul_gdl``, ``eul_daq``
     - ``eul_<unit>_block`` (for example ``eul_daq_block``), which
       instantiates the unit with its default parameters
   * - ``eul_srt``
     - ``eul_srt_eg_block``, ``eul_srt_jet_block`` and
       ``eul_srt_mu_block``, one for each instance, each with the parameter
       list of its instance in ``eul_top``

A wrapper has the ports of its instance, with the types that slang
elaborates for them, so the packed structures of ``eul_pkg`` stay as they
are. It keeps the instance name, and the parameter list of ``eul_top`` is
copied into it word for word, so Verilator elaborates every unit as
``rtl/eul_top.sv`` does. After the base build the runner prints the number of blocks and
any block whose library the top does not call. The compiler runs through
``ccache`` (cache in ``build/ccache``).

A mutant rebuilds only the part that holds its file and links the rest from
the base build. A file of a unit is verilated again with the arguments of
each block of that unit from the base build and compiled into a new library
of the block. A file of a sub-module (``eul_sum_ht.sv``) rebuilds the block
of its unit. A file of ``eul_srt`` is verilated again for all three of its
blocks, and a block whose generated C++ equals the base build's is not
compiled again. The testbench, the top and every other block come from the
base build. If the top does not call the library of a block, it holds a
copy of that unit of its own, and a mutant of the unit is reported as ``not
run``.

The top's objects are linked one by one and never through the archive that
Verilator merges them into, because that archive holds a copy of every
block library. The runner checks that the mutated line reached the binary.
A part whose generated C++ or objects equal those of the base build is
linked from the base build. If no part changed, or if the linked binary
equals the base build's, the mutant is reported as ``not run``. A file
whose modules or packages are named outside its own unit, and a block whose
interface changed, take a whole build instead. A comment edited in
``eul_muo.sv`` and another in ``eul_egc_blk.sv`` were both reported as
``not run`` this way.

Each mutant build uses one compile job. The base build of the top-level
testbench starts first with ``MUTANT_JOBS`` jobs, because every top-level
mutant waits for it. The proofs, the unit testbenches and their mutants
fill the other jobs meanwhile, and the top-level mutants, each a short
build, come last. A proof runs with one job. The testbench objects are
compiled once per run.

Proofs with eqy
---------------

``eqy`` matches the nets of the two designs by name, cuts both at the
matched nets into partitions and proves each partition by itself, with its
inputs shared by gold and gate. A register without a reset value is
undefined in gold at power-up, and an undefined gold output matches any
gate value. Each partition is proved by ``sby`` with ``yosys-smtbmc`` on
Bitwuzla, as a base case of two steps from power-up and an induction step
of the same length. k-induction is sound at any length at which both pass,
so a partition that would need a longer induction fails the proof and never
passes it. A counterexample, an induction that does not close or an error
in any partition fails the proof.

The ``sat`` strategy of ``eqy`` is not used, because it cannot fail on a
partition that holds a register. It calls the Yosys ``sat`` command with
both ``-set-init-undef`` and ``-set-def-formal``. The first sets the first
state of the gold registers undefined, and the second requires the first
state of every register to be defined. The base case then has no model at
any length and passes, and the induction step closes without it. This was
checked by hand on the fault of ``m17`` (operands of ``>=`` swapped in the
update of ``use_prev2_q`` in ``eul_jet``, a fault that ``jets/1`` kills).
The ``sat`` strategy reported the two designs equivalent, its induction
step closing at length 5 in the partition of ``use_prev2_q``. The same
Yosys script without ``-set-def-formal`` finds a counterexample there at
the second step, and so does the ``sby`` strategy. With both options and
nothing to prove, ``sat`` finds no model of the first two steps of that
partition, and with either option alone it finds one.

With the ``sby`` strategy the fault of ``m16`` is proved equivalent in all
58 partitions of ``eul_jet``. The fault of ``m17`` and the fault of ``m16``
were run by hand through the proof function of the runner, at the same time
on two cores, and took 212 s (failed) and 215 s (equivalent). Most
partitions take a few seconds. The output delay line ``out_q`` takes about
a minute, nearly all of it in the base case, for which Yices needed five
minutes. These runs are not part of ``make mutants``.

The length was 10 steps until release 2.0, when it was lowered to two to
shorten ``make mutants``. The proof of ``m16`` at length 10 took 326 s of
processor time in a two-core ``.ci/run``, nearly all of it in ``out_q``
and in the start-up of ``sby`` for each partition. At length two, the
proof of ``m16`` passed all 60 partitions in 137 s on one core, and the
fault of ``m17`` failed in the partition of ``use_prev2_q``, both run by
hand with the configuration that the runner writes.

Proofs under the input rules of a unit
--------------------------------------

``eqy`` compares two designs for every input sequence. A fault whose effect
is overwritten before it is read, but only because the inputs keep an
order, is not equivalent in that sense, and ``eqy`` has no way to take
assumptions on the inputs. For those rows the runner uses a miter written
for the unit, in the manner of the formal tests of ``mcy``:
``dv/mutants/muo_equiv.sv`` for ``eul_muo``.

The harness puts ``eul_muo`` and the mutated copy side by side on the same
inputs, from the same power-up state, with a reset in the first cycle. It
assumes only the rules that ``eul_muo`` itself asserts on its inputs in
every simulation: the two row streams are low in reset, start at row 0 and
run rows 0 to 9 on consecutive cycles with one tag (``EUL_ASSERT_ROWS``),
and a complete candidate set has arrived before the first super-tower row 0
(part of ``CandidatesBeforeIsolation``). It asserts that the two muon sets
are equal in every cycle. To let the proof close by induction, it also
asserts that every register of the two copies is equal, with two
exceptions, each with the reason it is never read while it lasts: the
isolation sums and their valid flag until the first sum of a row 0 after
reset, and the finished-set pointer until the first complete candidate set
after reset.
One more assertion lets the induction close in a single step: whenever the
gold copy holds the first sum of a row 0, the valid flags of the sums are
equal in both copies. Without it, a 1-step induction failed on the equality
of the isolation sums for ``m09``.

``dv/mutants/muo_equiv.sby`` has two tasks. ``prove`` is a k-induction at
depth 1 with Bitwuzla. Nearly all of its time goes to the induction step,
because the base case at depth 1 checks only the power-up state, where the
assertions are off (``init_q``). The step out of power-up is checked by the
induction step, which starts from any state, including those with
``init_q`` set under the first-state assumptions. In a run
of ``python3 dv/mutants/run.py --jobs 1 --rows m09,m33`` on one core, the
``prove`` task took 130 s of processor time for ``m09`` and 151 s for
``m33``, and the two rows 214 s and 246 s. The same run at depth 4, before
the added assertion, took 518 s and 276 s for ``prove`` and 611 s and 376 s
for the rows. Its base case ran for 291 s for ``m09`` and 2 s for ``m33``,
and its induction closed with two steps. The ``cover`` figure that ``sby``
prints when both tasks run in one call includes the time of ``prove``.

``cover`` must reach, within 40 cycles, a muon set with an isolated muon,
and a muon set with a non-isolated muon after a reset in mid-run, so that
the assumptions are shown to leave whole crossings possible. The cover
task runs on Yices, which reaches both covers (at steps 22 and 32) in a
fraction of the time that Bitwuzla needs.

The assumptions are checked in simulation, by the assertions of
``eul_muo`` in every top-level test. They are not proved for the units that
make the two streams (``eul_lnk`` for the link rows and ``eul_jet`` for the
super-tower rows).

The proof is conservative. A fault that changes any other register of
``eul_muo`` fails the induction, even if the ports never show it. Before
use, the ``prove`` task was run by hand against the unmutated unit, which
passed, and against five faulty copies, none of which passed. Four faults
were chosen to show at the ports: the isolation compare changed from
``<=`` to ``<``, the accumulators cleared only at the first row 0 after
reset, the first finished-set pointer after reset forced to 1, and the
candidate write selected by the finished set instead of the filling set.
For the last two, a bounded check of the port equality alone found the
difference at cycle 22. The fifth, a changed reset value of ``iso_set_q``,
fails on the register equality at the first step. After the depth was
lowered to 1, the same six runs were made again on copies made anew by
hand, with the same outcome. The unmutated unit passed. The induction step
failed for each faulty copy, on the equality of ``iso_q`` (compare),
``iso_acc_q`` (accumulators), ``done_set_q`` (first finished-set pointer),
``cand_q`` (candidate write) and ``iso_set_q`` (reset value). A copy of ``m33`` with the isolation
compare also changed to ``<`` failed on ``iso_q``. At depth 1 a failed
induction step gives no trace from reset, so these runs show only that the
proof does not pass. These runs are not part of ``make mutants``.

``dv/mutants/bdt_equiv.sv`` puts ``eul_bdt`` and its mutated copy side by
side in the same way, with a reset in the first cycle, and assumes one rule
of its input: the sorted e/gamma list keeps its tag from one valid to the
next. This rule is not proved. It is the assertion ``OutHeld`` of
``eul_srt``, which checks in every simulation, at the top level and in the
sorter testbench in all four list shapes, that a sorted list and its tag
change only in the cycle of its valid. The harness does not compare the
two copies' ports. It proves, by 1-step induction with Yices
(``bdt_equiv.sby``), that the row-read phase of the two copies is equal,
that while the rows of a list are read the gold copy holds the list's bank
in ``rd_bank_q``, that from the second cycle after each list both copies
hold the same bank there, and that every table read request carries the
same bank in both. ``rd_bank_q`` is all that is left of the held e/gamma
list, because ``eul_bdt`` reads the e/gamma features from the sorted list
itself. It has no other reader than the bank of the row reads (apart from
simulation assertions), and the table takes that bank only with a read
request, so the rest of the two copies sees the same inputs in every cycle.
The proof holds only for a fault that changes no line but those that write
``rd_bank_q``, which is the case of ``m44``. It was run by hand against the
unmutated copy and against ``m44``, which passed, and against a copy in
which ``rd_bank_q`` is never written, which did not pass. A bounded check of
that copy at depth 20 failed on the bank at step 3. These runs are not part
of ``make mutants``. A first version, on the full held list, that also
compared every register and the ports of the two copies had not closed its
induction after 15 minutes, and was replaced.

Limits of a run
---------------

``MUTANT_TIMEOUT`` limits one test run (900 s unless given), and a proof has
3,600 s. A time-out ends the command with everything it started. The runner prints one line per mutant and closes with the counts of
killed, equivalent, survived and waived mutants and of any other outcome.
``make mutants`` fails if a mutant survives that is not waived, if any row
ends in another outcome (build error, time-out, line gone, failed proof, not
run), or if more than two rows are waived. It needs ``verilator``,
``slang``, ``ccache``, ``g++``, ``make``, ``eqy``, ``sby``, ``yosys-smtbmc``,
``yosys-abc``, ``bitwuzla`` and ``yices-smt2`` on the path.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - File
     - Contents
   * - ``build/mutants/source/rtl/``
     - the snapshot of ``rtl/`` that every copy is taken from
   * - ``build/mutants/blocks/``
     - the block wrappers, the copy of ``eul_top`` that names them and its
       file list, written by the runner from the snapshot
   * - ``build/mutants/base/<kind>/``
     - the unmutated copy, its build and its test logs
   * - ``build/mutants/<id>/run.log``
     - build and test or proof output of one mutant
   * - ``build/mutants/<id>/rtl/``
     - the mutated copy of the sources

Reported faults
---------------

``m58`` takes one bit off the half sums of the jet window in ``eul_jet``
(``HalfW = StEtW + 2``). A half is two super-tower columns of four rows,
up to 65,472, and the window of a jet is the sum of two halves, so with
the fault a half above 32,767 wraps. It passed every test of the
regression list before ``jet_extremes`` was written for it. That test
places two 4x4 blocks of super-towers per crossing at gains of up to 255,
each with its middle 2x2 above the rest and one edge row or column lower,
so that a half passes 32,767 both below and above the clamp of the jet ET.
It checks the position and ET of every jet and the HT of each record
against the generator, and four algorithms on jet thresholds from 16,384
to 65,535 carry the leading jet of every crossing to ``l1a_algo_o``.
``make mutants`` in the two-core ``.ci/run`` of the present tree killed
the row with ``jet_extremes/1`` in 19 s, on the algorithm bits, the record
beats, the jet ET and the HT, and its build of the mutated copy fails seeds
2 to 4 as well. That run ended with 47 killed, 4 equivalent, 0 survived
and 2 waived, with 5 rows removed, in 1,515 s.

Results
-------

The table holds six draws. The first (seed 1) gave 30 rows, two or three
per unit, 15 in control and 15 in data lines. Pair conditions, rate
counters and the reduced layout parameters later changed three drawn lines.
The old text of ``m05`` in ``eul_cal.sv`` is now on six lines and that of
``m19`` in ``eul_csr.sv`` on two, and the line of ``m22`` in
``eul_gdl_tbl.sv`` is gone. These rows were removed with that reason in
their notes, and a second draw (seed 1, ``--add 3``) added ``m31`` to
``m33``. The draw named ``menus`` as the test of ``m32``, a fault in the
rate counter update of ``eul_tcs_rate.sv``, because that is the test it
gives every ``eul_tcs`` line. ``menus`` reads no rate counter, so the test
of ``m32`` was set to ``rates`` by hand before the row was run. The third
draw (seed 28, ``--add 4 --unit eul_tau``) took its rows from ``eul_tau``
alone when the taus were added, ``m34`` to ``m37``, two in control and two
in data lines. ``--unit`` limits the lines of an added draw to one unit, so
that a new unit gets rows of its own, and changes nothing else in the draw.
The fourth draw (seed 29, ``--add 4 --unit eul_trk --since 4bbb389``) took
its rows from the lines of ``eul_trk`` that the track vertex, association
and isolation added or changed, ``m38`` to ``m41``, two in control and two
in data lines. ``--since`` limits the draw to the lines that ``git diff``
shows as added or changed since the given commit, so that a changed unit
gets rows on its new logic, and changes nothing else in the draw. Before
that draw the named tests of ``eul_trk`` in ``draw.py`` were changed from
``eg_corners`` to ``trk_vertex`` (control) and ``trk_iso`` (data), which
affects only the rows drawn after it.
The fifth draw (seed 30, ``--add 4 --unit eul_bdt``) took its rows from
``eul_bdt`` when the boosted-tree score was added, ``m42`` to ``m45``, two
in control and two in data lines, with ``bdt_random`` as the named test of
the unit for both. ``m45`` inverts an elaboration check of the schedule
constants, whose ``$error`` stops slang and Yosys, while Verilator builds the
same binary as the base build, so the row was removed as a build error.
The sixth draw (seed 31, ``--add 4 --unit eul_spy``) took its rows from
``eul_spy`` when the spy and playback buffer was added, ``m46`` to ``m49``,
two in control and two in data lines, with ``spy_limits`` (control) and
``spy_round_trip`` (data) as the named tests of the unit. The table was
committed before any run, and the lines of ``eul_spy`` then moved when its
write data and read schedule changed, so the line numbers of ``m46`` to
``m48`` were set by hand to the lines that hold the same text.

The review of the RTL before the last release split ``eul_csr`` and
``eul_trk`` and moved the table-access answer of ``eul_gdl`` and
``eul_bdt`` into ``eul_gdl_word``. Four draws then took two rows each from
the lines that this work added or changed since ``e91fd0e``
(``--since e91fd0e``): seed 32 from ``eul_trk`` (with ``eul_trk_vtx``,
``m50`` and ``m51``), seed 33 from ``eul_bdt`` (``m52`` and ``m53``), seed
34 from ``eul_gdl`` (``m54`` and ``m55``, both in the access decode of
``eul_gdl.sv``) and seed 35 from ``eul_csr`` (``m56`` and ``m57``, both in
``eul_csr_regs.sv``). Each draw was committed before its rows ran. The
peak compare of the vertex is now one function, so the line of ``m38`` is
gone and the row was removed. The lines of ``m07``, ``m21``, ``m30``,
``m39``, ``m18`` and ``m42`` to ``m49`` moved and were set by hand to the
lines that hold the same text, ``m40`` and ``m41`` in ``eul_trk_vtx.sv``.
``m44`` now changes the load of the one bank register that is left of the
e/gamma hold of ``eul_bdt``, and its proof was reworked (Proofs under the
input rules of a unit). Of the 52 active rows, 28 are in control and 24 in
data lines.

For release 2.0 the window of ``eul_spy`` takes its request from a copy in
the unit (``win_q``), so the lines of ``m46`` to ``m48`` now read
``win_q`` where they read ``req_i``, and ``m18`` moved with the named
request targets of ``eul_csr``. Their lines and texts were set by hand to
the lines that hold the same fault on the new text (``m46`` the lane half
bit of the window word, ``m47`` the write condition of a window access,
``m48`` the run's row write dropped from the write enable), and
``m46`` to ``m49`` and ``m18`` were run again with
``python3 dv/mutants/run.py --rows``: all five killed by their tests.

The lock rule for a repeated crossing number in ``eul_lnk_lane`` moved the
lines of ``m10``, ``m12`` and ``m27``, and their line numbers were set by
hand to the lines that hold the same text. No row is on
``eul_lnk_time.sv``. They were run with
``python3 dv/mutants/run.py --rows m10,m12,m15,m24,m27 --jobs 3`` beside
other builds, at a load average of 8 to 14, and each was applied at its
recorded line. ``lnk/1`` killed ``m10``, ``m12`` and ``m27`` in 87 s, 84 s
and 87 s, after a base build of the top-level harness of 500 s. The whole
run took 523 s.

The rows on ``eul_daq.sv`` are ``m15`` at line 222 and ``m24`` at line 237,
the write pointer step of the lane error queue, and both line numbers were
set by hand. The old text of ``m24`` is also on line 226, the data write of
that queue, so the runner cannot find the row by its text when its line
moves and reports it as ``line gone``. The lines of ``m03`` and ``m20``
(``eul_sum``), ``m06``, ``m09``, ``m25`` and ``m33`` (``eul_muo``), ``m14``
(``eul_tcs``) and ``m16``, ``m17`` and ``m28`` (``eul_jet``) were set by
hand in the same way, each with a note that names the change that moved
it. ``python3 dv/mutants/run.py --rows m15,m24,m03,m06,m14,m17,m20,m25,m28
--jobs 2``, on the shared machine at a load average of 3 to 6, applied each
row at its recorded line. ``daq/1`` killed ``m15`` and ``m24`` in 7 s and
4 s, the tests of ``m03``, ``m06``, ``m17``, ``m20``, ``m25`` and ``m28``
killed them in 5 to 8 s, and ``m14`` survived ``menus/1`` and counts as
waived. The base build of the top-level harness took 320 s and the whole
run 358 s. The proofs of ``m09``, ``m16`` and ``m33`` were not run again
with their new line numbers.

The track change moved the window bounds and the window test of
``eul_trk`` into the functions ``make_window`` and ``in_window``, which
serve the matching and the isolation window. The old text of ``m07``,
``m21`` and ``m30`` is gone, and the three rows were set by hand to the
same fault on the same expression in those functions, with the cluster
fields now function arguments, and a note saying so. ``m21`` then survived
``eg_corners/1``, and its test was set to ``trk_window_edges/1``. The
decode of the calorimeter codes moved to ``eul_pkg`` as ``code_to_et``, so
the text of ``m02`` was set by hand to the new call in ``eul_cal``.

The first run of the tau rows found a fault in the runner. A mutant in a
file outside the units that the runner builds as blocks makes it build the
whole harness, but the link then took the top's objects from the base build
instead of the new ones. ``eul_tau`` was not yet in the runner's list of
units, so its code sat in the top, and ``m34`` to ``m37`` ran unmutated and
survived. The runner now links the top objects of the copy it built,
reports a mutant whose binary equals the base build's as not run, and
builds ``eul_tau`` as a block like the other units. The earlier rows are
not affected, because every one of them is in a unit that was built as a
block, whose library the link took from the copy. Run again on a scratch
copy of the tree with only ``m24`` and ``m34`` to ``m37`` in its table, all
five were killed, in 3 to 19 s each after a base build of 313 s. A full
run of ``make mutants MUTANT_JOBS=2`` on the tree with the fix then ended
with 30 killed, 3 equivalent, 0 survived and 1 waived, with 3 rows removed,
in 760 s of wall time, beside two layout runs. The compiler cache was warm,
so the base build of the top-level harness took 57 s, and the tau rows took
5 to 14 s each. The ``make mutants`` of the last ``.ci/run``, on two cores
with a cold compiler cache beside two layouts, gave the same results in
1,412 s. Its base build took 505 s, and ``m09``, ``m33`` and ``m16`` took
684 s, 389 s and 335 s.

The first run of ``make mutants`` with the track rows (``MUTANT_JOBS=2``,
beside a layout, a synthesis run and a gate-level build) ended with 32
killed, 3 equivalent, 2 survived and 1 waived, with 3 rows removed, in 982 s
of wall time, of which the cold base build took 248 s. ``m39`` and ``m41``
survived. ``m39`` was killed by ``trk_assoc/1`` in a build by hand of the
mutated copy, and ``m41`` is waived. The ``make mutants`` of the last ``.ci/run``, on
two cores with a cold compiler cache beside a layout in detailed routing,
then ended with 33 killed, 3 equivalent, 0 survived and 2 waived, with 3
rows removed, in 1,176 s. Its base build took 399 s, and ``m09``, ``m16``
and ``m33`` took 497 s, 246 s and 272 s.

With the boosted-tree score, a first run on a scratch copy of the tree
with only ``m42`` to ``m45`` in its table killed ``m42`` and ``m43``, and
``m44`` survived ``bdt_random/1``. ``m45`` was reported as not run, because
its binary equals the base build's. After the proof of ``m44`` and the
removal of ``m45``, a run of ``make mutants MUTANT_JOBS=4`` on four cores of
the final tree, beside a layout and a two-core ``.ci/run``, ended with 35
killed, 4 equivalent, 0 survived and 2 waived, with 4 rows removed, in
720 s. ``m09``, ``m16`` and ``m33`` took 516 s, 343 s and 298 s, and the
proof of ``m44`` 3 s.

With the spy and playback buffer, ``make mutants MUTANT_JOBS=2`` on the
tree with the spy tests, beside three layouts, a regression run and
gate-level builds, ended with 38 killed, 4 equivalent, 1 survived and 2
waived, with 4 rows removed, in 1,259 s. ``m49`` survived ``spy_limits/1``:
the clear after reset ends after its first row, and that test reads no row
that a run or a window write did not write first. A build by hand of the
mutated copy fails ``spy_first_cycle/1``, which reads every row after reset
and found row 1 holding the random contents of simulation (20 mismatches),
and the row's test was set to it. The rows of the other units kept their
results.

Every mutant that survived its first test was resolved as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Id
     - Fault
     - Resolution
   * - ``m07``
     - lower phi bound of the track window in ``eul_trk`` one quarter unit
       high
     - new test ``trk_window_edges``, a track on the last position inside
       or the first outside each bound of the window and on the quality
       limit
   * - ``m09``
     - reset value of ``done_set_q`` in ``eul_muo`` set to 1
     - proved equivalent by ``muo_equiv``, because the pointer is read only
       at the first super-tower row, after the first complete candidate set
       has overwritten it (waived until the proof was written)
   * - ``m14``
     - ``eul_tcs`` loads the algorithm result in every cycle without a valid
       result instead of the cycle with one
     - waived, see the table note
   * - ``m16``
     - ``+ NumStCols`` dropped from the column wrap of ``eul_jet``
     - proved equivalent by ``eqy``, because the operands are unsigned and
       ``NumStCols`` is a power of two (first reported equivalent by the
       ``sat`` strategy, a check that could not fail, see below)
   * - ``m19``
     - lane lock, error and mask words of ``eul_csr`` never filled
     - new test ``csr_lane_words``, which reads all three words of each
       after a fault on one lane of each word (``lane_errors`` and ``smoke``
       read them too, but neither was the named test); the row was later
       removed
   * - ``m23``
     - ``eul_tcs_rules`` loads the rules of a crossing's bank one cycle late,
       so rule 0 reads its history with the previous crossing's window
     - new test ``rule_swap``, which changes the window and count of rule 0
       at every swap while every crossing asks for an accept
   * - ``m39``
     - association dropped from the matching window of ``eul_trk``
     - named test set to ``trk_assoc``, whose pile-up tracks change the
       category only when ``assoc_match`` is set (``trk_iso`` runs with
       association off)
   * - ``m41``
     - reset value of ``zrow_first_q`` in ``eul_trk_vtx`` set to 1, which loads
       the vertex window sums instead of adding in the first cycle after
       reset
     - waived, see the table note
   * - ``m33``
     - reset value of ``sum_valid_q`` in ``eul_muo`` set to 1, which adds
       sums into the isolation accumulators while reset is held
     - proved equivalent by ``muo_equiv``, because the accumulators have no
       reset and the first super-tower row 0 overwrites them before row 9
       reads them

   * - ``m44``
     - ``eul_bdt`` takes the e/gamma list's bank into ``rd_bank_q`` in every
       cycle without a valid list instead of the cycle with one
     - proved equivalent by ``bdt_equiv``, because the list holds its tag
       until the next crossing's list (asserted by ``eul_srt``), so the
       register holds the same bank from the second cycle after the list
       on, and it is read only as the bank of the row reads from the third
       cycle after the list
   * - ``m56``
     - the buffer-clearing bit of ``SPY_STATUS`` read at bit 5 instead of
       bit 4 (``eul_csr_regs``)
     - named test set to ``spy_first_cycle``, which reads ``SPY_STATUS``
       while the buffer clears after reset; the fault survived ``swap/1``
   * - ``m57``
     - ``EVENT_CNT`` dropped from the read data of the global registers
       (``eul_csr_regs``)
     - named test set to ``rates``, which reads ``EVENT_CNT`` after accepts; the
       fault survived ``swap/1``
   * - ``m58``
     - half sums of the jet window in ``eul_jet`` one bit narrower
     - new test ``jet_extremes`` (see Reported faults); the fault was
       found outside the table and passed every test

The three new tests are in ``dv/tb/tests_mutants.cpp`` and in the
regression list. Each passes on the unmutated design and fails on its
mutant. ``m14`` rests on the timing between ``eul_gdl`` and ``eul_tcs``,
which a proof on one unit cannot see, so it is waived and not proved.
``m41`` rests on the row-stream rules at the input of ``eul_trk``, which
``eul_trk_vtx`` receives unchanged. No miter of ``eul_trk_vtx`` under those
rules, like ``muo_equiv`` for ``eul_muo``, was written, so it is waived,
and the table holds the two waivers that the requirements allow.

``m16`` was first proved with the ``sat`` strategy of ``eqy``, which
passes every partition that holds a register (see Proofs with eqy), so its
earlier verdict of equivalence rested on a check that could not fail. The
times of ``m16`` in the runs below are times of that check, except in the
run described last, which used the ``sby`` strategy.

A run of ``make mutants`` as part of ``.ci/run`` on a clean clone, on two
cores of the development machine (``taskset -c 0,1``, so ``MUTANT_JOBS=2``)
with a cold compiler cache, while two layouts used its other six cores,
ended with 26 killed, 3 equivalent, 0 survived and 1 waived, with 3 rows
removed, in 820 s of wall time. The cold base build of the top-level
harness, with every unit a hierarchical block, took 310 s, and the mutants
``m16``, ``m09`` and ``m33``, each with its proof, 67 s, 440 s and 243 s.
That run proved ``m16`` with the ``sat`` strategy. The last ``.ci/run``,
with the ``sby`` strategy, on the same two cores beside a gate-level build
on a third, gave the same results in 1,154 s. Its base build took 402 s,
and ``m16``, ``m09`` and ``m33`` 275 s, 565 s and 322 s.
A later run, ``make mutants MUTANT_JOBS=2`` with a cold compiler cache,
was made under ``nice`` on the development machine while other builds held
its load at 11 to 17. It gave the same results in 872 s of wall time. The
base build of the top-level harness took 290 s, and ``m16``, ``m09`` and
``m33`` took 99 s, 457 s and 259 s. The times in the results table at the end are wall times of a run on a
machine kept at a load of 20 to 30, in which the cold base build took
1,227 s and each base build of a unit testbench 95 to 204 s. The proofs
were timed by their own tools.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Proof
     - Before, wall time in the 5,052 s CI run
     - Now, processor time
   * - ``m16``, ``eqy`` on ``eul_jet``
     - 956 s, 4,636 partitions, ``sat`` strategy
     - 316 s with the ``sby`` strategy, 58 partitions (176 and 194 s in
       two runs with ``sat``)
   * - ``m09``, ``muo_equiv``
     - 1,012 s; the ``cover`` task alone took 578 s of processor time on
       Bitwuzla
     - 954 s for ``prove`` and 161 s for ``cover``
   * - ``m33``, ``muo_equiv``
     - 616 s
     - 368 s for ``prove`` and 148 s for ``cover``

The ``prove`` task of ``muo_equiv`` was unchanged, at depth 4. Most of its
time went to the base case at the fourth step, because the same task at
depth 3 passed its base case in 7 s. In that loaded run a top-level mutant took 8 to 76 s (50 to 73 s for a
unit that the top still held) and a unit testbench mutant 41 to 151 s, where ``m10``,
``m12`` and ``m27`` now run on the ``eul_lnk`` testbench.

After every unit became a hierarchical block, ``dv/mutants/run.py --jobs
2``, the command of ``make mutants``, was run on the development machine
with an empty compiler cache while layout runs used its other cores. It
ended with the same results as the table below (26 killed, 3 equivalent, 0
survived, 1 waived) in 1,789 s of wall time. The cold base build of the
top-level harness took 451 s. Each of the 17 top-level mutants rebuilt only
the block of its unit and took 6 to 27 s, and the proofs of ``m16``,
``m09`` and ``m33`` took 189 s, 1,075 s and 625 s.

The last run of ``make mutants MUTANT_JOBS=2``, the first with the ``sby``
strategy for ``eqy``, was made under ``nice`` on the development machine
with an empty compiler cache while other builds used the machine. It ended
with the same results (26 killed, 3 equivalent, 0 survived, 1 waived, 3
removed) in 918 s of wall time. The cold base build of the top-level
harness took 216 s, and ``m16``, ``m09`` and ``m33`` took 268 s, 478 s and
241 s.

After the review of the RTL, ``m18``, ``m56`` and ``m57`` were first run by
hand with ``run.py --rows``. ``m56`` and ``m57`` survived ``swap/1``, their
tests were set by hand, and both were then killed. ``make mutants`` in the
two-core ``.ci/run`` of the final tree, on a clean clone with a cold
compiler cache beside a layout, a synthesis run and gate-level builds,
ended with 46 killed, 4 equivalent, 0 survived and 2 waived, with 5 rows
removed, in 1,337 s. Its base build of the top-level harness took 403 s.
On an otherwise idle machine the same run took 1,891 s, with 568 s for the
base build and 722 s, 326 s and 322 s for ``m09``, ``m16`` and ``m33``.
With the proofs of ``m16`` and ``muo_equiv`` shortened for release 2.0,
``make mutants`` in the two-core ``.ci/run`` of the final tree, beside two
layouts, gave the same results in 1,356 s, with 466 s for the base build
and 289 s, 145 s and 228 s for the three proofs.

The times of the ``eul_trk`` rows ``m38`` to ``m41`` below are those of the
first run with the track rows, apart from ``m39``, whose time is that of an
earlier ``.ci/run``. The times of ``m50`` to ``m57`` are those of an
earlier ``.ci/run``, and that of ``m58`` of the last one.

.. list-table::
   :header-rows: 1
   :widths: 8 13 10 13 24 22 10

   * - Id
     - Unit
     - Class
     - Operator
     - Test
     - Result
     - Time (s)
   * - ``m01``
     - ``eul_srt``
     - control
     - ``drop``
     - ``srt/1``
     - killed
     - 113
   * - ``m02``
     - ``eul_cal``
     - data
     - ``wrong_bit``
     - ``cal_tables/1``
     - killed
     - 73
   * - ``m03``
     - ``eul_sum``
     - control
     - ``invert``
     - ``jets/1``
     - killed
     - 10
   * - ``m04``
     - ``eul_srt``
     - control
     - ``invert``
     - ``srt/1``
     - killed
     - 41
   * - ``m05``
     - ``eul_cal``
     - data
     - ``swap``
     - ``cal_tables/1``
     - removed (line gone)
     -
   * - ``m06``
     - ``eul_muo``
     - data
     - ``drop``
     - ``muons/1``
     - killed
     - 12
   * - ``m07``
     - ``eul_trk``
     - data
     - ``off_by_one``
     - ``trk_window_edges/1``
     - killed (survived ``eg_corners/1`` first)
     - 9
   * - ``m08``
     - ``eul_egc``
     - data
     - ``drop``
     - ``egc/1``
     - killed
     - 43
   * - ``m09``
     - ``eul_muo``
     - control
     - ``wrong_bit``
     - ``muons/1``
     - equivalent by ``muo_equiv`` (survived ``muons/1`` first)
     - 1543
   * - ``m10``
     - ``eul_lnk``
     - control
     - ``invert``
     - ``lnk/1``
     - killed
     - 132
   * - ``m11``
     - ``eul_egc``
     - data
     - ``drop``
     - ``egc/1``
     - killed
     - 46
   * - ``m12``
     - ``eul_lnk``
     - data
     - ``swap``
     - ``lnk/1``
     - killed
     - 135
   * - ``m13``
     - ``eul_gdl``
     - control
     - ``invert``
     - ``gdl/1``
     - killed
     - 88
   * - ``m14``
     - ``eul_tcs``
     - control
     - ``invert``
     - ``menus/1``
     - waived
     - 17
   * - ``m15``
     - ``eul_daq``
     - control
     - ``invert``
     - ``daq/1``
     - killed
     - 76
   * - ``m16``
     - ``eul_jet``
     - data
     - ``drop``
     - ``jets/1``
     - equivalent by ``eqy`` (time from the last run, with the ``sby``
       strategy)
     - 268
   * - ``m17``
     - ``eul_jet``
     - data
     - ``swap``
     - ``jets/1``
     - killed
     - 50
   * - ``m18``
     - ``eul_csr``
     - control
     - ``invert``
     - ``swap/1``
     - killed
     - 10
   * - ``m19``
     - ``eul_csr``
     - data
     - ``swap``
     - ``csr_lane_words/1``
     - removed (line gone), earlier killed after it survived ``swap/1``
     -
   * - ``m20``
     - ``eul_sum``
     - control
     - ``invert``
     - ``jets/1``
     - killed
     - 12
   * - ``m21``
     - ``eul_trk``
     - data
     - ``drop``
     - ``trk_window_edges/1``
     - killed (survived ``eg_corners/1`` after the track change)
     - 26
   * - ``m22``
     - ``eul_gdl``
     - control
     - ``wrong_bit``
     - ``gdl/1``
     - removed (line gone)
     -
   * - ``m23``
     - ``eul_tcs``
     - control
     - ``wrong_bit``
     - ``rule_swap/1``
     - killed (survived ``menus/1`` first)
     - 10
   * - ``m24``
     - ``eul_daq``
     - control
     - ``invert``
     - ``daq/1``
     - killed (time from the CI run, the row did not run in the earlier one)
     - 54
   * - ``m25``
     - ``eul_muo``
     - control
     - ``invert``
     - ``muons/1``
     - killed
     - 10
   * - ``m26``
     - ``eul_egc``
     - data
     - ``drop``
     - ``egc/1``
     - killed
     - 48
   * - ``m27``
     - ``eul_lnk``
     - control
     - ``drop``
     - ``lnk/1``
     - killed
     - 151
   * - ``m28``
     - ``eul_jet``
     - data
     - ``swap``
     - ``jets/1``
     - killed
     - 59
   * - ``m29``
     - ``eul_srt``
     - data
     - ``drop``
     - ``srt/1``
     - killed
     - 101
   * - ``m30``
     - ``eul_trk``
     - data
     - ``invert``
     - ``eg_corners/1``
     - killed
     - 11
   * - ``m31``
     - ``eul_sum``
     - control
     - ``invert``
     - ``jets/1``
     - killed
     - 8
   * - ``m32``
     - ``eul_tcs``
     - data
     - ``swap``
     - ``rates/1``
     - killed
     - 10
   * - ``m33``
     - ``eul_muo``
     - control
     - ``wrong_bit``
     - ``muons/1``
     - equivalent by ``muo_equiv`` (survived ``muons/1`` first)
     - 668
   * - ``m34``
     - ``eul_tau``
     - control
     - ``invert``
     - ``tau_corners/1``
     - killed (time from the scratch run)
     - 6
   * - ``m35``
     - ``eul_tau``
     - data
     - ``swap``
     - ``tau_showers/1``
     - killed (time from the scratch run)
     - 15
   * - ``m36``
     - ``eul_tau``
     - data
     - ``drop``
     - ``tau_showers/1``
     - killed (time from the scratch run)
     - 15
   * - ``m37``
     - ``eul_tau``
     - control
     - ``invert``
     - ``tau_corners/1``
     - killed (time from the scratch run)
     - 19
   * - ``m38``
     - ``eul_trk``
     - data
     - ``wrong_bit``
     - ``trk_iso/1``
     - removed (line gone)
     - -
   * - ``m39``
     - ``eul_trk``
     - data
     - ``drop``
     - ``trk_assoc/1``
     - killed (survived ``trk_iso/1`` first)
     - 21
   * - ``m40``
     - ``eul_trk``
     - control
     - ``invert``
     - ``trk_vertex/1``
     - killed
     - 8
   * - ``m41``
     - ``eul_trk``
     - control
     - ``wrong_bit``
     - ``trk_vertex/1``
     - waived
     - 9
   * - ``m42``
     - ``eul_bdt``
     - control
     - ``wrong_bit``
     - ``bdt_random/1``
     - killed
     - 103
   * - ``m43``
     - ``eul_bdt``
     - data
     - ``off_by_one``
     - ``bdt_random/1``
     - killed
     - 98
   * - ``m44``
     - ``eul_bdt``
     - control
     - ``invert``
     - ``bdt_random/1``
     - equivalent (``bdt_equiv``)
     - 2
   * - ``m45``
     - ``eul_bdt``
     - data
     - ``invert``
     - ``bdt_random/1``
     - removed (build error)
     - -
   * - ``m46``
     - ``eul_spy``
     - data
     - ``wrong_bit``
     - ``spy_round_trip/1``
     - killed
     - 5
   * - ``m47``
     - ``eul_spy``
     - data
     - ``drop``
     - ``spy_round_trip/1``
     - killed
     - 14
   * - ``m48``
     - ``eul_spy``
     - control
     - ``drop``
     - ``spy_limits/1``
     - killed
     - 12
   * - ``m49``
     - ``eul_spy``
     - control
     - ``invert``
     - ``spy_first_cycle/1``
     - killed by hand (survived ``spy_limits/1`` first, 31 s)
     - -
   * - ``m50``
     - ``eul_trk``
     - data
     - ``invert``
     - ``trk_iso/1``
     - killed
     - 8
   * - ``m51``
     - ``eul_trk``
     - control
     - ``invert``
     - ``trk_vertex/1``
     - killed
     - 7
   * - ``m52``
     - ``eul_bdt``
     - data
     - ``swap``
     - ``bdt_random/1``
     - killed
     - 74
   * - ``m53``
     - ``eul_bdt``
     - control
     - ``drop``
     - ``bdt_random/1``
     - killed
     - 71
   * - ``m54``
     - ``eul_gdl``
     - control
     - ``drop``
     - ``gdl/1``
     - killed
     - 52
   * - ``m55``
     - ``eul_gdl``
     - data
     - ``swap``
     - ``gdl/1``
     - killed
     - 54
   * - ``m56``
     - ``eul_csr``
     - data
     - ``wrong_bit``
     - ``spy_first_cycle/1``
     - killed (survived ``swap/1`` first)
     - 47
   * - ``m57``
     - ``eul_csr``
     - control
     - ``drop``
     - ``rates/1``
     - killed (survived ``swap/1`` first)
     - 19
   * - ``m58``
     - ``eul_jet``
     - data
     - ``reported``
     - ``jet_extremes/1``
     - killed
     - 19
