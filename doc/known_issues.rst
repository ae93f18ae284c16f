Known issues
============

Each entry is a known failure, an unmet target or a weakness of the
verification, with its reason. No test of the regression list fails at
present (``dv/tests/known_failing.txt`` is empty). Every feature of release
1.0 and every later feature of the requirements is built: the tau
candidates, the z-vertex association of tracks, the track-based isolation,
the boosted-tree score and the spy and playback buffers. No later feature
of the requirements is left unbuilt.

Targets not yet met or not yet measured
---------------------------------------

* ``.ci/run`` on the present tree took 52 min 45 s on two cores
  (``taskset -c 0,1``, clean clone, empty HOME, nothing else running, 235
  passed, 0 failed), under the limit of an hour and over the aim of half an
  hour. ``make mutants`` took 1,515 s of it and the stages before it about
  27 minutes. The tree before ``jet_extremes`` and ``m58`` took 44 min 8 s
  in the same way on an earlier day, with ``make mutants`` at 1,227 s.
* ``.ci/run`` is over the aim of half an hour on two cores. On a clean
  clone with an empty HOME on cores 0 and 1 of the development machine
  (``taskset -c 0,1``), with nothing else running, it passed (222 passed,
  0 failed) in 61 min 26 s, over the limit of an hour. ``make lint`` and
  ``make elab`` took 1 min, ``make test`` 23.5 (the coverage build 5.9,
  the 212 top-level runs 13.2 and the unit testbenches 4.4 after them),
  ``make coverage`` 0.2, ``make formal`` 5.1 and ``make mutants`` 31.5.
  Of ``make mutants``, the base build of the mutant harness took 568 s,
  and the proofs of ``m09``, ``m16`` and ``m33`` 722 s, 326 s and 322 s of
  one of the two threads. Every stage kept both cores busy, the
  regression nearly all of its time, so the time is processor time. The
  spy tests take 44 percent of the regression, with up to 236,000 cycles
  a run, and a profile of ``spy_mixed`` put four fifths of its time in the
  verilated design. Three changes then cut processor time without
  dropping a check or a test: the unit testbenches of ``make test`` start
  beside the build of the harness instead of after the regression, the
  partitions of the ``eqy`` proof of ``m16`` are proved by two-step instead
  of ten-step induction, and ``muo_equiv`` closes by one-step induction
  with one more assertion (``doc/mutants.rst``). With them ``.ci/run``
  passed on a clean clone, on the same two cores, in 51 min 0 s, beside the
  detailed routes of ``eul_trk`` and then of the reduced ``eul_gdl`` on
  four other cores: ``make test`` 22.2 min, ``make formal`` 4.6 and ``make
  mutants`` 22.6, with the three proofs at 289 s, 145 s and 228 s. On an
  otherwise idle machine the final tree then took 49 min 15 s: ``make
  test`` 19.3 min, ``make formal`` 4.0 and ``make mutants`` 1,476 s. Runs
  of the code before these changes took 40 to 62 minutes on the same two
  cores on earlier days, beside other work, and the idle run above took as
  long as the loaded run before it, so the speed of the machine varies
  from day to day by about half. The tree of release 2.0 with the lint of
  the layout top of ``eul_lnk``, whose three checks take about 3 s, passed
  on a later day in 57 min 23 s on the same two cores, with nothing else
  running but one 27-second compile on another core: ``make lint`` and
  ``make elab`` 1.3 min, ``make test`` 22.3, ``make coverage`` 0.2,
  ``make formal`` 4.7 and ``make mutants`` 29.0 (1,739 s, the three proofs
  at 309 s, 201 s and 270 s). Every stage took 16 to 18 percent longer than
  in the 49-minute run.
* 400 MHz is not demonstrated for the whole block as one placed design.
  ``make synth`` times the data pins of the netlist before placement.
  Recovery and removal at the reset pins are not timed there, and every net
  that drives more than 16 pins is given the load of 16 pins, because
  placement buffers it, so the delay of those buffer trees is not counted.
  On that basis every unit meets setup at 2.5 ns, with 878.0 ps of slack at
  the least (``eul_spy``, from the lane timebase of ``eul_lnk`` into the
  write data of its status tiles). After placement and clock tree
  synthesis (``make pnr UNIT=<unit>``, ``doc/timing.rst``), ``eul_tcs``,
  ``eul_trk``, ``eul_bdt``, ``eul_csr``, ``eul_sum`` and the muon-shaped ``eul_srt`` meet
  setup at 2.5 ns. ``eul_muo`` meets it routed with two of its four muon
  lanes, by +213 ps from the input ``st_row_i`` into the isolation sum.
  ``eul_cal``, ``eul_lnk``, ``eul_sum``, ``eul_egc``,
  ``eul_jet``, ``eul_gdl`` and the sorters meet it routed, in runs
  with fewer columns, groups, blocks, lanes or list entries than the full
  unit, which leave out the area, wire length and buffer trees of the rest.
  The layout top of the reduced ``eul_lnk`` (``syn/eul_lnk_layout.sv``)
  brings out the 16 built lanes alone and ties the enables of the others,
  so its link-ready AND has 16 terms. Its worst path, +53.2 ps at WC into
  ``lane_part_o``, is the least setup slack of the units routed clean. The
  76-term AND into ``ready_o`` was last timed routed before the spy ports,
  at +87.9 ps.
  ``eul_gdl`` was run by its sub-units, the pair unit at three of its
  seven lanes, one engine, one algorithm unit and the algorithm table
  routed, which leave out the wiring between them. The e/gamma sorter is
  routed at 20 of its 32 inputs and 6 of its 12 list entries.
* No layout run times a path that crosses a unit boundary without a
  register on both sides. Every unit run takes 750 ps of input delay and
  750 ps of output delay from ``syn/constraints.sdc``, and its ports have no
  driving cell or load, so each run checks only its own side of such a path
  against its share of the cycle. The joined paths are timed only by
  ``make synth``, in the netlist of the whole block before placement, and
  have not been timed after placement. The list below comes from a Yosys
  read of the RTL of each unit (``read_slang`` with ``SYNTHESIS`` and
  ``EUL_ASAP7``, as in ``make synth``), in which every port of every layout
  run was traced to its first flip-flop or register file. A port counts as
  registered when it connects to flip-flop or register-file pins through
  wiring alone, and the enable and synchronous reset of a flip-flop count as
  its pins. A connection between two runs is listed when both of its ends
  have logic.

  .. list-table::
     :header-rows: 1

     * - Driving run and port
       - Logic before the port
       - Receiving run and port
       - Logic after the port
       - Routed figure
     * - ``eul_lnk``, ``lane_part_o`` (76 bits)
       - select of the kept taking-part bit in the cycle of a cancelled
         clear (``part_now``)
       - ``eul_spy``, ``lane_part_i``
       - select into the write data of the status tiles
       - +53.2 ps at WC into the output delay, the worst path of
         ``make pnr UNIT=eul_lnk_layout``
     * - ``eul_lnk``, ``ready_o``
       - AND of the lane enables from ``eul_csr`` and the lane locks, with
         the alignment and the crossing start from ``eul_tcs``
       - ``eul_csr``, ``lnk_ready_i``
       - read select of ``STATUS`` into ``prdata_o``
       - +388.0 ps with 16 lanes (``eul_lnk_layout``), +87.9 ps with 76
         lanes (``RUN=eul_lnk_reduced`` before the spy)
     * - ``eul_lnk``, ``lane_status_o`` (masked and error bits of the 76
         lanes)
       - flags forced low in the cycle of the word-0 read that takes a clear
       - ``eul_csr``, ``lane_status_i``
       - read select of the lane status into ``prdata_o``
       - none
     * - ``eul_spy``, ``play_o`` (76 bits)
       - AND of the run flag and the playback mode bit of each lane from
         ``eul_csr``
       - ``eul_lnk``, ``play_i``
       - select of the playback and taking-part registers at the word-0
         read
       - none
     * - ``eul_spy``, ``play_part_o`` (76 bits)
       - AND of ``play_o`` and the taking-part bit read from the status
         tile
       - ``eul_lnk``, ``play_part_i``
       - select of the taking-part register at the word-0 read
       - none
     * - ``eul_cal``, ``clear_done_o``
       - inverted clear state of the tables, then the AND in ``eul_top``
         with the clear-done outputs of ``eul_gdl`` and ``eul_bdt``
         (``tables_ready``)
       - ``eul_tcs`` and ``eul_csr``, ``tables_ready_i``
       - AND with the rate-counter ready into ``tables_q``, and the start
         of a table access and ``STATUS`` in ``eul_csr``
       - none

  ``make synth`` gives the first path 878.0 ps of slack before placement,
  the least of the whole netlist. The AND of ``tables_ready`` is the only
  logic of ``eul_top``, and no run contains it. ``ready_o`` also drives
  ``eul_tcs``, which takes it straight into ``ready_q``, so that path is
  bounded by the two runs. Inside ``eul_gdl`` every port of the engine, pair
  unit and algorithm unit runs has a register on one side. The table runs
  meet logic of the unit itself, with logic on both sides, at the ports
  below. These paths are timed only in the reduced run of the whole unit
  (``RUN=eul_gdl_reduced``), which keeps both tables:

  .. list-table::
     :header-rows: 1

     * - Ports of both tables
       - Logic in ``eul_gdl``
       - Logic in the table
     * - ``rd_req_i``, ``rd_row_i``, ``rd_bank_i``
       - read schedule, the next phase and bank from the e/gamma list valid
       - read address select and the hold-off of a table access
     * - ``acc_req_i``, ``acc_row_i``
       - decode of ``tbl_req_i``
       - access state and read address select
     * - ``acc_wrow_i``
       - merge of the APB word into the read row (``eul_gdl_word``)
       - clear and copy select into the register-file write data
     * - ``acc_valid_o``
       - OR of both tables into the answer registers of ``eul_gdl_word``
       - compare of the access state
* The detailed route of ``eul_trk`` with the track vertex and isolation
  peaks at 15.0 GB on its final text (80,325 instances), with the rail cuts
  spaced as for the other large dies, against 21.9 GB before them, so it
  still cannot share the build machine with another detailed route of its
  size.
* Routed clean at both corners (``make pnr-report``, ``doc/timing.rst``)
  are every unit and sorter shape, whole or at the reduced sizes that the
  README names: ``eul_tcs``, ``eul_daq``, ``eul_trk``, ``eul_csr``,
  ``eul_tau``, ``eul_spy``, the muon-shaped and tau-shaped ``eul_srt``, the reduced ``eul_jet``, ``eul_muo``, ``eul_egc``,
  ``eul_lnk``, ``eul_sum`` and ``eul_cal``, the reduced jet and e/gamma
  sorters, and of ``eul_gdl`` one algorithm unit, one condition engine, both
  tables at full width, the reduced pair unit and the reduced unit whole.
  No run holds the whole block, and the reduced runs leave out part of
  their unit (item above). A layout of 15,000 to 60,000 instances takes one
  to two hours, and its detailed routing 6 to 15 GB, so no more than two fit
  beside each other on the build machine.
* Detailed routing of the units with large dies needs more memory than
  their instance counts suggest, mostly for the V1 cuts that join the M1
  and M2 rails of the power grid. With the platform's grid the reduced
  ``eul_lnk`` (core 31,019 um² at 15 percent utilization for 7,201 pins)
  routed at a peak of 17.6 GB, with the build machine to itself. ``syn/pdn.tcl``
  spaces these cuts 432 nm apart for ``eul_lnk``, ``eul_cal``, ``eul_sum``,
  ``eul_csr``, ``eul_gdl``, ``eul_spy``, ``eul_trk`` and the condition
  table, and the reduced
  ``eul_lnk`` then routed at 9.5 GB. The current drawn between the rails is
  not analysed (no IR-drop check is run); the flow's final report checks
  that every rail is connected. Three detailed routes (``eul_sum``,
  ``eul_cal``, ``eul_gdl``) were stopped by the kernel for memory beside
  other routes and were started again. A denser pin
  placement, which would allow smaller dies, has not been tried.
* The reduced ``eul_lnk`` with the spy ports is routed through its layout
  top, which keeps the typed ports of the built lanes alone. The reduced run
  of ``eul_lnk`` itself keeps the 12,521 ports of the full unit, 5,460 of
  them constant outputs of the lanes not built, and its global routing did
  not converge in four pin settings (``doc/timing.rst``). ``make lint``
  reads the layout top, but no simulation instantiates it, so its assertion
  that the lanes not built stay idle (``UnbuiltIdle``) is not run.
* Hold repair needs many buffers. The 50 ps clock uncertainty of
  ``syn/constraints.sdc`` applies to hold as well, and the RAM macros have a
  50 ps hold time, so about 2,000 endpoints of a unit need 20 to 70 ps of
  added delay at the fast corner. The platform's list of excluded cells
  also excluded the hold buffers ``HB1xp67`` to ``HB4xp67``, which made the
  repair run out of buffers (RSZ-0060) in the earlier runs.
  ``syn/config.mk`` now allows them and repairs with a 15 ps margin (45 ps
  for ``eul_lnk``, ``eul_cal`` and the tables of ``eul_gdl``), and
  hold buffers make up about 13% of the instances of ``eul_tcs`` and ``eul_daq``.
  Routing takes most of the margin back in places: the reduced ``eul_gdl``
  ends with +1.7 ps of hold slack at BC.
* ``make pnr-report`` counts a net as unrouted only when it has no wire at
  all, so a partly routed, broken net is left to the router's own DRC count.
* The stages once argued from adder delays are measured at the slow corner
  after clock tree synthesis. The four-tower add has +995 ps of setup slack
  in ``eul_sum`` (+1,073 ps in ``eul_jet``), the MET squared and MHT squared
  adds +989 ps and +943 ps, and the 32-bit threshold compares +647 ps, which
  is the worst path of ``eul_sum``. In ``eul_lnk`` the CRC update has +1,065
  ps, and the registers that take the CRC compare have +724 ps on a path
  from the timebase. The gain multiply with saturation of ``eul_cal`` has
  +1,126 ps.
* In ``eul_muo`` the pair closeness compares and the three super-towers of
  a muon each share one stage since the area savings. The routed run with
  two of the four muon lanes meets setup at WC with +213 ps, the least
  slack of the routed units. The full unit has not been routed.
* Flop budgets of the architecture are exceeded by ``eul_egc`` (29,000
  against about 26,000) and ``eul_sum`` (6,979 against about 6,000), measured
  by ``make synth``. The block total (138,869, with pair conditions,
  rate counters, the taus, the track vertex and isolation, the
  boosted-tree score and the spy and playback buffers) is under the limit
  by 11,131. ``eul_spy`` takes 157 of its 1,500 flip-flops and 13,012 µm²,
  12 µm² over its area share of 13,000 µm² since the copy of the window
  request (50 flip-flops), and its changes to ``eul_lnk`` and ``eul_csr``
  took 220 of the 846 flip-flops left of the decision, readout and register
  share.
* The 80 register-file tiles of the ``eul_gdl`` condition and algorithm
  tables are half full (16 of 32 rows). A tile returns one row per cycle,
  and the active bank's eight rows must be read in eight of the ten cycles
  of every crossing, with the other two left for APB. A tile that held more
  than eight rows of each bank could not deliver them in time, so fuller
  tiles would need fewer and wider rows, and therefore more tiles. The
  algorithm rows would fit into the free rows of the condition tiles as two
  rows of 2,976 bits per bank, but reading them would take the two cycles
  that APB accesses need.
* The condition table of ``eul_gdl`` at 2,976 bits in 65 tiles is routed
  clean only on a floorplan of its own (``doc/timing.rst``, Release 2.0).
* In ``eul_trk`` the window sums of the vertex and the isolation sums each
  take the masked pT of the eight tracks of a row into their total in one
  cycle (four pair sums, a select and a four-input add), a third exception
  to the stage rule of the architecture. ``make synth`` gives the window
  sums as the worst path of the unit before placement.
* The pair lanes of ``eul_gdl`` hold a 30-bit add with a saturating select
  in their last stage, and the condition engines a six-way select of the
  pair kinematics ahead of 32-bit window compares.
* The rate counters of ``eul_tcs`` use 8 of the 32 rows of their twelve
  register-file tiles, because every row is read and written once per
  crossing. Their update goes from the read data of the register file
  through a 32-bit incrementer into its write port in one cycle. The routed
  ``eul_tcs`` meets setup with +838 ps at WC with this path in it.
* The gate-level checks of the whole netlist are slow and large.
  ``make synth``, ``make gls`` and ``make gls-reset`` took 53, 55 and 9
  minutes on the present RTL beside other work, and 64 minutes together on
  an idle machine for the text before it. The Icarus compile
  of the reset check peaks at 15.2 GB, so that check cannot run beside a
  detailed route on the 24 GB build machine (``doc/gate_level.rst``, Whole
  block).
* Every unit run of ``smoke`` uses the netlist built in hierarchical
  blocks. ``eul_gdl`` passes only with ``GLS_MEM_KB`` raised (8,000,000,
  and 9,000,000 on the present RTL), because the Verilator run of its own
  top takes 6.7 to 6.9 GB for reasons not found. The unit reset checks, but that of ``eul_tcs``, were run on the
  netlists as Yosys wrote them, before the blocks, and have not been run
  again.
* The reset check drives a generic stimulus, so some control outputs stay
  at 0 throughout its 60 cycles and are shown known only at 0: the L1A and
  decision valid of ``eul_tcs``, the table acknowledges and copy-done of
  ``eul_cal`` and ``eul_gdl``, the strobes of ``eul_csr``, the sums valid of
  ``eul_sum`` and the link ready of ``eul_lnk``. Neither unit check covers
  the reset synchronizer of ``eul_top`` or the paths between units; the
  reset check of the whole netlist covers them only through its six
  top-level control outputs and the ID register read. No reset check looks
  at the valid bits of candidates and list entries inside arrays. The ``smoke`` runs use
  two-state cell models without delays.

Design notes that a user should know
------------------------------------

* ``eul_lnk`` forms link-ready from its own lock registers and the
  ``LANE_EN`` and crossing registers of other units, without a register of
  its own, to meet the cycle rule of the specification. The counter clear
  also fans out to all 76 lane counters without a local register.
* The sums and muon units assume crossings exactly ten cycles apart, which
  the strobe rules guarantee. Assertions check it.
* Reserved bits of table words read as 0, as for registers.
* A record of 29 beats fills an eighth RAM word for one beat, so the body
  write of every crossing takes seven of its ten RAM cycles. The other three
  take the header write of an accept and the reads of held records. A record
  needs its header and eight reads, so a full derandomizer sends one record
  every three crossings, 29 beats in 30 cycles. The output buffer of
  ``eul_daq`` holds five words, and the entry of a word whose last beat
  leaves in a cycle counts as free for a read started in that cycle, so a
  read starts in each of those cycles while records wait. With
  ``m_axis_tready_i`` high and no more than one crossing in three accepted,
  ``m_axis_tvalid_o`` is then low in at most one cycle per record.
* The spy buffer's control registers are not copied at arming, as the
  architecture first planned. Writes to them are refused while the buffer
  is armed or running, so the values at arming hold for the run without a
  copy (design review L5).
* ``eul_spy`` holds a window request back while a row write of a run is
  due. ``spy_run`` proves that no request finds one under the rules of the
  unit's environment, which its assertions check in simulation, so the
  condition is a guard only (the cover point ``SpyWindowWaitsForRow`` is
  measured but not required).

Verification gaps
-----------------

* The e/gamma efficiency target is met with the menu of the
  ``eg_efficiency`` test (pile-up value 4 per tower once four towers of a
  ring are occupied, hadronic fraction 16/64, isolation 32/64, counted
  occupancy 9 to 13%). Lighter pile-up settings gave 75 to 85% on the model,
  so the figure depends on the menu.
* The lane error counter saturating at 65535 and the rate counters wrapping
  modulo 2^32 are proved (``lnk_lane_counter`` and ``rate_wrap`` in
  ``doc/formal.rst``) but not reached in simulation, where they would need
  655,000 cycles and 2^32 crossings. ``make test-lnk`` reaches the
  crossing-number wrap from 4095 to 0 only while the link is unaligned after
  a resync, where its crossing numbers jump ahead to 4093 or 4094 instead of
  counting a whole orbit. Its lanes are unlocked at the wrap and lock on the
  markers after it, so no locked lane checks frames across the wrap.
  ``orbit_wrap_lock`` counts a whole orbit of 4,097 crossings at the top
  level, with the lanes also hunting at the wrap.
* The interface specification (Readout) bounds the idle cycles of a
  waiting record only. The start of a record that was not yet held at the
  first beat of the record before it, as from an empty derandomizer, has no
  bound there. ``daq_rule_rate`` checks it only through the count of
  records due, which allows each record 30 cycles to start, and measured up
  to 8 idle cycles between its hold and its first beat (seeds 1 to 4 on
  ``make harness``).
* The cases of ``make test-lnk`` with markers next to a crossing numbered 0
  draw their payloads again until no CRC bit sets the start position of
  words 5 to 9. The crossing-number bits in that position of words 1 to 4
  still start false candidates on some lanes (skews 6 to 9 before the
  marker of the wrap case that follows crossing 4095), which mark a phase
  and lock a crossing late, in step with the lane reference. The cases
  check in every cycle that a locked lane shows its own skew, and that every
  lane is locked before the next lock drop, but they check the cycle of each
  lock only against the lane reference, and they do not count the marks.
  After a failure in the random case the two directed cases report a
  failure at cycle 0 as well.
* The part of the lock rule for a shared crossing number that leaves the
  phase unmarked is checked only against the lane reference of
  ``make test-lnk`` and the model. The lock proof (``lnk_lane_lock``)
  covers the part that prevents the lock. No test of the regression applies
  a marker at the first crossing after reset, which has no crossing before it, so that
  case of the rule rests on the proof alone.
* ``make test-lnk`` compares ``lane_status_o`` only once the expected value
  has held for four cycles, because the specification gives the lane status
  at the registers and not the unit's own delay. Its reference treats a
  ``LANE_ERR`` clear that falls due in the cycle of a frame error on the same
  lane as lost, by the rule that the error wins. That reading was settled
  after the first run disagreed with the RTL, so that one case is not an
  independent check. It leaves the frames of a resync's own crossing
  without faults, so it does not exercise the rule that a frame ending in
  the drop cycle is not checked.
* A stream transfer in the first cycle after reset is not exercised, because
  no record can exist then.
* The specification gives no cycle for the end of the table and rate counter
  clear after reset. The harness accepts either trigger-enable value for a
  crossing that starts no more than 32 cycles after the first active cycle,
  and checks every later one.
* Under the specification the shadow registers hold the copy of a swap from
  cycle ``t_M + 98`` and swap pending is low from ``t_M + 119`` (M being the
  marker crossing), but the model takes the copy to end anywhere from the
  decision of the last crossing with the old bank (``t_M + 86``) up to
  ``t_M + 146``. In that window a shadow write or a table access may end
  with or without ``pslverr_o``, and a shadow read may show either content.
  Once the design has answered one of them without an error, or shown swap
  pending low in ``STATUS``, every later access of the window is compared
  exactly.
* Register reads are compared under the model's windows
  (``dv/model/README.md``), which contain the cycles of the specification
  without pinning them. A design that showed ``XING``, ``ORBIT``,
  trigger-enable, the event counts or the lane flags, masks and counts a
  cycle or two off inside those windows would pass.
* The model differs from the specification in four accesses, which
  ``dv/model/README.md`` lists: ``EVENTS`` reads and clears within two
  cycles of an event, a ``STATUS`` read of the active bank set up in
  ``t_M``, reads of a lane's flag and mask set up in the cycle of a frame
  error that wins over a clear or the cycle after, and a SWAP write
  that completes from ``t_M + 119`` to ``t_M + 146`` before the harness has
  seen the copy done. A test that makes one of these accesses fails on the
  model, not on the design.
* Where the specification leaves the lane hunt open (the cycle in which a
  failed candidate marks its phase, a candidate that would lock in the drop
  cycle), the harness lane state makes the same choices as the model, which
  are listed in ``dv/model/README.md``.
* The truth that the tau tests check against (``tau_showers``,
  ``tau_corners``, ``tau_menus``, ``tau_swap``) is computed from the
  super-tower grid at unity gain, with no masks, an empty pile-up table and
  every calorimeter lane taking part, so those tests run only with that
  configuration. Taus under other calorimeter settings are checked against
  the model alone, in every other test.
* The isolation sum saturates at 32,767, as the specification says, but
  the cap cannot be seen at the outputs. Once a sum is capped, ``S`` is at
  least 31,815, and ``64 * S`` is then above the largest ``iso_frac * E``
  (1,044,225), so every cap from about 16,300 up gives the same flags. A
  fault that moves the cap upwards would not be found; a sum that wraps is
  found by the 80-track case of ``trk_iso``.
* Where several best matched tracks share the largest pT and all lie on
  the same side of the isolation set, the specification leaves open which
  one is taken. The choice changes neither the category nor ``S``, and the
  model takes the lowest index.
* The random test ``trk_vertex_iso`` seldom reaches the equality
  ``64 * S = iso_frac * E``. The directed test ``trk_iso`` places it.
* The directed track tests (``trk_vertex``, ``trk_assoc``, ``trk_iso``,
  ``trk_swap``) ask for a record of every tagged crossing and space those
  crossings at least four apart, because a record of 28 beats left the
  stream every 34 to 35 cycles with ``tready`` held high, and closer
  spacing filled the derandomizer. With 29 beats and the five-word output
  buffer, ``daq_rate`` (seeds 1 and 2 of the regression) measures at least
  99 records in 300 crossings at the busy threshold. ``r11_track_crc``,
  which accepts every crossing, was lengthened from 120 to 160 crossings
  after its fault, because with the 29-beat record seed 3 recorded
  crossings with 18 of the 20 photons at the seam that the test needs.
* Pair conditions with the reserved list codes 5 to 7 are not exercised.
  Only a count condition with code 5 is (``tau_menus``).
* No proof covers the content of the tau word of a record. The reduced
  records of ``daq_order`` end with the sums word, and the tau beats are
  compared with the model in simulation only.
* The muons of the ``pairs`` test are kept off neighbouring lanes, because
  the harness's own evaluation of pair conditions does not model duplicate
  removal. The model does, and the scoreboard compares every decision with
  it.
* ``bdt_features`` places jets up to about 5,300 and taus up to 8,191 in
  ET, so the upper bits of those two features are compared only in the
  random tables of ``bdt_random``. Bank A's tree tables after the clear at
  reset are checked through the model only, because the tests' first swap
  copies over them. The cover point ``CopyWaitsForBdt`` (the other tables'
  copies ending before the tree table's) cannot be reached with this
  schedule and is measured but not required (``dv/coverage.mk``).
* The proof of ``m44`` (``bdt_equiv``) assumes that the sorted e/gamma list
  keeps its tag from one valid to the next. The assertion ``OutHeld`` of
  ``eul_srt`` checks that every sorted list holds its entries and tag that
  way in every simulation, but no proof covers it.
* The proof of the spy run (``spy_run``) builds ``eul_spy`` with two lanes
  and assumes the rules of its environment, among them that ``eul_csr``
  refuses window accesses while the buffer is armed or running. It does not
  cover the choice of the start crossing (orbit marker, ``SPY_START``,
  ``MISSED``), the playback selects and words on the lanes or the window
  data, which the ``spy_*`` tests check against the model. At 76 lanes its
  induction did not finish within 5 minutes.
* ``spy_resync`` uses lane skews of 0 to 3, because with skews up to 12
  the lanes locked again too late for a 12-crossing playback run to leave
  crossings to compare. The rows captured after a drop are not checked,
  because the harness does not predict the skew at which a lane is then
  read (the skew of its latest lock).
* In ``spy_mixed`` the testbench's own tower check follows the receiver's
  view of taking part, not the held bit, so the real CRC error on a lane in
  playback is placed on a track or muon lane only. A calorimeter lane in
  playback that is masked live while its held bit is set is checked
  through the decision against the model, not at tower level.
* ``spy_disarm`` reads the whole buffer back from the design once per
  seed, to keep its run time near 45 s. The spy-lane rows of its capture
  run that the later mixed run overwrites are compared with the model
  only.
* The model leaves the taken count of ``SPY_STATUS`` out of its read mask
  until a crossing's last row is written, although the specification counts
  the crossing at its boundary. ``spy_run`` compares the count with its own
  state table and with the model's boundary count, so only the other spy
  tests rely on the mask.
* ``spy_window_timing`` finds the first cycle that sees the spy buffer
  clear done from ``SPY_STATUS`` polls of opposite phase after two resets of
  the same length, and places its accesses at that cycle after two later
  resets. It therefore takes the clear to last equally long after every
  reset of that length, which the specification does not state (it gives
  only the bound), and it fails if the two polls disagree.
* The harness gives the model the cycle before completion as the setup
  phase of a window write, because the model's write takes no setup cycle.
  The design answers a window write that the spy state refuses in one
  cycle, so both agree today. If that answer took longer, a window write
  set up in the last armed or running cycle would be expected to succeed.
  ``spy_window_timing`` uses a read for the refused access before a state
  change for this reason. ``spy_run`` writes in that cycle.
* ``csr_map`` reads a few words of each table (the first, the last, one at
  random and the reserved words), not every word, and does not exercise the
  actions of ``PS_CLEAR`` and ``CNT_CLEAR``.
* The reset check of ``eul_spy`` at gate level checks one control output,
  the window answer (``doc/gate_level.rst``).
* ``QuietInReset`` in ``eul_top`` is not checked at the first clock edge of
  a simulation. Verilator applies an asynchronous reset that is already low
  at time zero only at that edge, so outputs can show their random initial
  values before it.

Sign-off runs
-------------

* ``eul_daq``, ``eul_bdt``, ``eul_csr``, ``eul_trk`` and the reduced
  whole ``eul_gdl`` are routed clean on their final text (``doc/timing.rst``,
  Release 2.0), and their netlists pass at gate level with a test that
  exercises the review's change (``doc/gate_level.rst``). The reduced
  ``eul_cal`` was routed before its code decode moved to ``eul_pkg`` (the
  same function), and no list was made of the other routed units whose text
  changed since their runs only through ``eul_pkg``.
* The order of derandomizer records (``daq_order``) is proved by
  k-induction with four records of eight beats, busy at three and eight
  slots, because induction does not close at the full size within the
  time of a CI run. The chip's eight records, busy at six and seven-word
  body burst are checked in simulation only (``RecordInOrder``). The harness
  numbers events without gaps, so a ``CNT_CLEAR`` that restarts event
  numbers is not in the proof. ``RecordMovesOn`` allows 13 cycles of wait in
  the chip, and the reduced proof also holds with 6, so that bound is
  probably loose. The five-word output buffer holds two whole reduced
  records, so the reduced unit never takes a slot above 3, and slots 4 to 7
  are outside the proof as well.
* The table copies after a swap are proved on ``eul_cal_tbl`` and
  ``eul_gdl_tbl`` alone (``swap_cal_copy``, ``swap_gdl_copy``), because no
  proof joins ``eul_csr`` to the tables. That a copy ends within one
  crossing is checked in simulation only (``SwapClearsInTime``), and the
  proofs have no cover task, so the end of a copy is shown reachable only by
  a cover run to depth 32 made by hand. ``swap_gdl_copy`` takes rows of 64
  bits instead of the chip's widths, and every bit of a row takes the same
  path. Their read checks against a model of one watched word have no
  simulation assertion. ``csr_copy`` does not check shadow reads between a
  swap's marker crossing and its end, so no proof covers the cycle from
  which the specification shows the register copy (``t_M + 98``). The swap
  proof (``csr_swap``) still runs with the trigger rules off. The lane lock
  proof holds the payload at 0 and leaves out link alignment and bad-phase
  marks. The ``eul_top`` assertions run in simulation only
  (``doc/formal.rst``).
* Two mutants are waived as equivalent without a proof, the two waivers
  that the requirements allow, so a later survivor needs a test or a
  proof. ``m14`` (load condition of the algorithm result in ``eul_tcs``)
  rests on the timing between two units, and a change of that timing can
  make it visible. ``m41`` (reset value of ``zrow_first_q`` in
  ``eul_trk_vtx``) rests on the row-stream rules at the input of ``eul_trk``,
  which are asserted in every top-level test but not proved
  (``doc/mutants.rst``).
* The proofs of ``m09`` and ``m33`` (reset values in ``eul_muo``) assume the
  row-stream rules at the inputs of ``eul_muo``. Those rules are asserted in
  every top-level simulation but are not proved for ``eul_lnk`` and
  ``eul_jet``, which make the streams.
* The earlier verdict of ``m16`` (column wrap in ``eul_jet``) rested on
  the ``sat`` strategy of ``eqy``, a check that could not fail on a
  partition with registers. The proof now uses the ``sby`` strategy, which
  was shown to fail on the fault of ``m17`` only in runs by hand.
  ``make mutants`` runs no faulty copy through the ``eqy`` proof, so a tool
  change that made it unable to fail again would not be seen
  (``doc/mutants.rst``, Proofs with eqy).
* The ``make mutants`` build makes every unit a hierarchical block, and
  each instance of a unit with parameters is wrapped in a generated module
  without parameters, because Verilator 5.052 never calls the library of a
  hierarchical block that has parameters. The wrappers take their port types
  from slang and their parameter lists from ``eul_top``, and their build is
  checked only by the base tests, which the unmutated build must pass before
  any mutant is judged. The wrapper adds its module name to the scope of
  every assertion message of the unit (``eul_top.eul_top.u_daq.eul_daq_block.u_daq``).
  ``make test`` builds ``eul_top`` flat with coverage, and the two builds are
  compared only through those base tests. The runner ignores the
  ``profile_data`` lines of a block's Verilator wrapper when it compares the
  block's interface with the base build's, because they change with every
  change to the block and only scheduling over several threads reads them.
* ``make test`` runs the regression list only on the build with coverage
  (``build/coverage/Vtb``). The build without coverage (``make harness``)
  is not run in CI, and the two differ in ``--coverage-line
  --coverage-user`` and the cover modules bound from ``dv/cover``.
* ``make coverage`` measures lines, branches and cover points. Toggle,
  expression and FSM coverage are not measured. ``eul_top`` is listed as not
  measured, because its only line and branch points are assertion-only
  code. The ``default`` arm of ``pair_class`` in ``eul_gdl_eng`` stays
  uncovered and counted, because no input reaches it.
