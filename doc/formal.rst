Eulachon-L1T formal verification
================================

The properties that random simulation reaches least easily are proved with
SymbiYosys on harnesses around single units. A harness in ``dv/formal``
instantiates the unit as it is built for synthesis (``SYNTHESIS`` defined, so
the concurrent assertions of the RTL are left out), drives its inputs from
free variables, and checks immediate assertions on every clock edge. Reset is
asserted in the first cycle and is free afterwards. Yosys reads the harness
and the RTL through slang, and each proof has its own ``.sby`` file.

A proof in ``prove`` mode is a k-induction. The base case checks every trace
of k cycles from reset, and the induction step shows that k cycles that meet
every assertion are followed by a cycle that meets them too, from any state.
The harnesses therefore carry helper assertions on unit state (a pointer
against a count, a phase counter against the timebase) that close the
induction at a small k. These are proved like the properties. A proof in
``bmc`` mode checks every trace from reset up to the stated depth and says
nothing about longer traces. The proofs run on yosys-smtbmc with Yices,
except ``csr_copy``, ``daq_flow``, ``daq_order``, ``daq_order_cover``,
``lnk_lane_lock``, ``rate_wrap`` and ``swap_cal_copy``, which are much
faster on Bitwuzla. ``daq_order``, ``daq_order_cover``, ``swap_cal_copy``
and ``swap_gdl_copy`` map the RAM models to flip-flops (``memory_map``) before the proof. Each ``.sby`` file
names its engine.

Every property is also written as a concurrent assertion in its unit with the
``EUL_ASSERT`` macros of ``eul_assert.svh``, so that it is checked in every
top-level test.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Property
     - Size and environment
     - Mode, depth
     - Assertion in the RTL
   * - ``daq_flow``
     - ``eul_daq``
     - ``records_o`` equals the records held (from the cycle after the
       accept's L1A to the transfer of its last beat), busy is high exactly
       when six or more are held, the stream is valid only while a record is
       held, ``m_axis_tlast_o`` is high on beat 28 of each record only, and
       ``tvalid`` and ``tlast`` are held while the sink is not ready
     - full size; lane errors, vectors and decisions on the crossing
       schedule of the chip, each vector 7 + 10w cycles after its lane
       errors (w from 0 to 4) and each decision 4 + 10d cycles after its
       vector (d from 0 to 2), the chip having w = 4 and d = 2; an accept
       only when busy was low in the cycle before; free ``m_axis_tready_i``
     - prove, 12
     - ``RecordsMatchAccepts``, ``BusyAtSixHeld``, ``StreamOnlyWithRecord``,
       ``LastOnFinalBeat``, ``AxiHoldWhileStalled``
   * - ``daq_order``
     - ``eul_daq`` with four records of eight beats, busy at three and
       eight slots
     - every record leaves in accept order with the event number of its
       accept (none lost, duplicated or reordered), its last beat carries
       the sums of its own crossing, the checked bits of a stalled beat are
       held, and a held record waits at most 7 cycles for its next beat
       while the sink is ready, together with the properties of
       ``daq_flow``
     - as ``daq_flow``; event numbers count accepts, the low four bits of
       the event and crossing numbers name a record, the lane error bits
       are free and the other record fields are 0
     - prove, 12
     - ``RecordInOrder``, ``RecordMovesOn``
   * - ``daq_order_cover``
     - as ``daq_order``
     - covers, all reached: three records held with the stream stalled
       (cycle 34); both record pointers past their wrap, with five headers
       written and five records read (cycle 57); slot 3 taken (cycle 60),
       and slot 0 taken after it (cycle 70); the stall with three records
       held after both pointers have wrapped (cycle 57)
     - as ``daq_order``
     - cover, 80
     - none
   * - ``tcs_rules``
     - ``eul_tcs`` with ``eul_tcs_rules``
     - no accept makes more than k accepts among the crossings ``n-w+1`` to
       ``n``, for each of the four rules of the crossing's bank
     - windows 0 to 4, any count, rules of both banks fixed for the run,
       every other input free
     - prove, 14
     - ``RuleKept``
   * - ``tcs_counters``
     - ``eul_tcs``
     - ``EVENT_CNT`` counts accepts and ``DEAD_CNT`` counts vetoed
       crossings with final OR 1 and trigger-enable high, both modulo
       2\ :sup:`32`; a ``CNT_CLEAR`` that meets an increment leaves 0 or 1;
       an accept is made only for a crossing that wants one and carries the
       ``EVENT_CNT`` before it
     - algorithm results on their schedule with the tag of the crossing
       being decided, every other input free
     - prove, 16
     - ``EventCount``, ``DeadCount``, ``AcceptOnlyWanted``,
       ``AcceptNumbered``
   * - ``lnk_lane_buffer``
     - ``eul_lnk_lane`` with ``eul_lnk_time``
     - a lane taking part delivers, in every cycle, the word that was at its
       pins 16 - s cycles before (s its skew), so the buffer returns every
       word in order
     - one lane, crossings from the first strobe every ten cycles, free
       marker, resync, lane words, enables, clears
     - prove, 24
     - ``BufferReturnsWords``
   * - ``lnk_lane_lock``
     - ``eul_lnk_lane`` with ``eul_lnk_time``
     - a lock forms only on the ten words at the pins from cycle t to t + 9,
       where every word has valid high, word 0 has its start flag, the
       CRC-16 matches and the crossing number gives a skew from 0 to 12 (Eulachon-L1T interface
       specification, Lane lock), and the lane then holds that skew. Where
       C, the latest crossing started at or before t, has the number of the
       crossing before it, no lock forms on a frame with that number and
       t - t_C from 0 to 2
     - as ``lnk_lane_buffer``, with payload bits 0 so that the CRC covers
       the side bits only
     - prove, 14
     - ``LockOnPassingFrame``
   * - ``lnk_lane_counter``
     - ``eul_lnk_lane``
     - the lane error count steps by one per frame error, stops at 65535 and
       reads 0 after ``CNT_CLEAR``
     - as ``lnk_lane_buffer``
     - prove, 4
     - ``ErrCountSaturates``
   * - ``csr_swap``
     - ``eul_csr`` with ``eul_tcs``
     - every crossing tag carries the bank of the swaps applied so far, and a
       swap applies exactly at the first crossing with a marker applied that
       starts two or more cycles after its SWAP write completes; shadow
       writes and table accesses set up while the swap is pending end with
       ``pslverr_o``, and ``STATUS`` shows the pending swap; the copy waits
       for the decision of the last crossing of the old bank, and the swap
       clears within L + 50 cycles of its marker crossing
     - APB requester rules of APB4 as assumptions (setup then access,
       signals held while waiting, a new setup after each completion),
       table copies done within one crossing of ``copy_o``, trigger rules
       off, every other input free
     - prove, 12
     - ``SwapAtMarker``, ``ErrorWhilePending``, ``StatusShowsPending``,
       ``CopyAfterOldBank``, ``SwapClearsInTime``
   * - ``csr_copy``
     - ``eul_csr``
     - from the register copy to the end of a swap every word of the two
       register banks is equal; a read of one bank register, chosen freely,
       through the shadow or the active window returns the value the
       specification gives: the reset value, shadow writes merged under the
       byte strobes and the implemented bits, and the new active bank copied
       into the shadow when the swap ends, so a shadow write after the copy
       reads back and is read in the active window after the next swap
     - full size; APB requester rules as in ``csr_swap``; the active bank
       of ``eul_tcs`` flips exactly with ``swap_applied``, once after each
       SWAP request; table and rate answers and copy ends only when asked
       for; shadow reads set up after the swap has applied are not checked
     - prove, 4
     - ``CopyLeavesBanksEqual`` in ``eul_csr``
   * - ``swap_cal_copy``
     - ``eul_cal_tbl``
     - when ``copy_done_o`` rises, every row of the three tables is equal in
       both banks; table reads and the pipeline's mask and pile-up reads of
       one table word, chosen freely, return the value the specification
       gives: 0 after the clear, a write once it is answered, and the active
       word in the shadow once the copy is done
     - full size; the rows of a crossing read on consecutive cycles from
       row 0 with the bank of their row 0, pile-up reads four cycles behind
       the mask reads as in ``eul_cal``, pipeline reads free in number and
       gap; a swap flips the active bank only when no access is under way
       and the clear is done, and ``copy_i`` comes once per swap after the
       last read of the old bank; accesses reach the shadow bank only
       outside a swap and are held until answered
     - prove, 4
     - ``CopyLeavesBanksEqual`` in ``eul_cal_tbl``
   * - ``swap_gdl_copy``
     - ``eul_gdl_tbl``
     - as ``swap_cal_copy``, for the pipeline reads and the row accesses of
       ``eul_gdl``, which write back the row read with one word replaced
     - rows of 64 bits, so two 32-bit words, and the chip's eight rows;
       environment as ``swap_cal_copy``, with the read requests of
       ``eul_gdl`` one cycle ahead of the read
     - prove, 4
     - ``CopyLeavesBanksEqual`` in ``eul_gdl_tbl``
   * - ``rate_wrap``
     - ``eul_tcs_rate``
     - a read of either of two counters, chosen freely and possibly in one
       row, returns the count over every crossing whose L1A came before its
       setup phase and after the latest clear, modulo 2\ :sup:`32`, from any
       state including a count of 2\ :sup:`32` - 1; a counter at
       2\ :sup:`32` - 1 that counts is written as 0, and a counter of the
       same row that does not count keeps its count
     - full size; a decision every ten cycles once the clear after reset is
       done, free pre and pass bits and clears, reads held until their ack
       and dropped after it, as from ``eul_tcs`` and ``eul_csr``
     - prove, 6
     - ``CountKept``, ``CountSteps`` and ``CountWraps`` in ``eul_tcs_rate``
   * - ``spy_run``
     - ``eul_spy`` with two lanes
     - the k-th crossing taken by a run (k from 0) reads rows 10k to
       10k + 9 from its boundary on and writes each a cycle after its read,
       so every row of a run is written once and in order; a spy lane
       writes its input word, a playback lane the word it read, and status
       entry k is written a cycle after the boundary; the state changes
       only at boundaries and at arming, a run starts with its first
       crossing taken, takes a crossing at every boundary while running,
       ends in done only with the taken count equal to ``SPY_COUNT`` and
       goes to idle only after a disarm; a DISARM pulse while armed or
       running leaves the buffer idle at the first boundary after the
       pulse, at most 10 cycles later once a boundary has passed; while
       armed or running only the run reaches the rows and entries, no
       window access is answered, and a window request never finds a row
       of the run due
     - crossings every ten cycles from a free first strobe, free markers
       and crossing numbers, lane words and status bits; control pulses
       and window requests as ``eul_csr`` gives them (see Reduced spy
       buffer)
     - prove, 8
     - ``RunRowsOfCrossing``, ``RunReadsWholeCrossing``,
       ``RunWritesRowRead``, ``TakenSteps``, ``StateMovesOnBoundary``,
       ``RunStartsWithTake``, ``RunTakesEveryCrossing``,
       ``RunDoneAtCount``, ``IdleOnlyByDisarm``, ``DisarmAtBoundary``,
       ``DisarmWithinCrossing``, ``NoWindowStartInRun``,
       ``NoWindowAnswerInRun`` and ``NoWindowInRun`` in ``eul_spy``

Reduced derandomizer
--------------------

``eul_daq`` takes its sizes as parameters, and the chip builds it with the
defaults. ``daq_order`` and ``daq_order_cover`` build it smaller, so that the
induction closes and the covers reach wrap-around within a few minutes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Meaning
     - Chip
     - ``daq_order``
   * - ``Records``
     - records held at most, a power of two
     - 8
     - 4
   * - ``Beats``
     - beats per record, four to a RAM word
     - 24
     - 8
   * - ``BusyAt``
     - records held that raise ``busy_o``
     - 6
     - 3
   * - ``Slots``
     - slots, at least ``Records`` plus the four pending crossings
     - 12
     - 8

A record shorter than 29 beats keeps its first words and ends with the word
that carries the sums, so the reduced record holds the header word and the
sums word. The body burst after a vector then writes one word instead of
seven. The last word of the full record carries one beat, the score, and
the harness counts the beats of each word in flight accordingly. The output
buffer of five words is a ring, and the harness follows its read pointer
modulo five. The buffer holds two whole records of two words, whose slots
are then free, so the cover of the highest slot looks for slot 3. ``RecordMovesOn`` allows six cycles more than the words of a record,
which is 13 cycles of wait in the chip and 7 in the proof. The tau word
is the last word of the chip's record, so no proof covers its content,
which the top-level tests compare with the model.
Each vector also carries a vertex, and the harness gives it a value made
from the vector's crossing number, so the proof checks that the vertex
found flag and bin of beat 3 leave with the record of their own crossing.

The induction is closed by helper assertions that give the event number and
crossing tag of every record held, wherever its words are: in the slot of a
pending vector, the header register, the slots of the record queue, a read
in flight, the output buffer and the output register. A word's place is
counted in words from the record at the pins. The helper assertions of
``daq_flow`` are part of the proof as well.

The harness drives the unit only in ways that the rest of the chip
guarantees. Every rule is asserted in the RTL, so it is checked in every
top-level test.

.. list-table::
   :header-rows: 1

   * - Rule of the environment
     - Assertion in simulation
   * - lane errors, vectors and decisions come once per crossing, a vector
       7 + 10w cycles after its lane errors and a decision 4 + 10d cycles
       after its vector
     - ``LaneErrEveryCrossing``, ``VectorEveryCrossing``,
       ``DecisionEveryCrossing``, ``VectorAfterLaneErr`` and
       ``DecisionAfterVector`` in ``eul_daq``
   * - a vector carries the crossing number of the oldest lane errors
       queued, a decision that of the oldest vector, and crossing numbers
       advance by one
     - ``VectorTagMatchesLaneErrors``, ``DecisionTagInOrder`` and
       ``DecisionXnumAdvances`` in ``eul_daq``
   * - a vector is held while its body words are written
     - ``VectorHeldDuringBurst`` in ``eul_daq``
   * - an accept comes only when ``busy_o`` was low in the cycle before
     - ``AcceptNotBusy`` in ``eul_daq``
   * - event numbers count accepts
     - ``AcceptNumbered`` and ``EventCount`` in ``eul_tcs``

The assertions in simulation check the phase of each vector and decision
within its crossing, and the chip has w = 4 and d = 2. The harness allows
the shorter distances too, which only adds traces.

Reduced spy buffer
------------------

``eul_spy`` takes its number of lanes as the parameter ``Lanes``, and the
chip builds it with the default of 76. ``spy_run`` builds it with two
lanes, so a row is 70 bits wide and a status entry 2 bits. The 128 rows,
the 12 status entries and the run control are those of the chip. No
control signal depends on the number of lanes, and two lanes are enough for
one spy and one playback lane in the checks of the written words. At 76
lanes the induction did not finish within five minutes.

The harness follows the run from the outputs of the unit. A crossing is
taken at each cycle in which the taken count of ``status_o`` steps, and
from there the harness expects ten reads of consecutive rows and their
writes a cycle later, counting the rows of the run from 0 at the ARM
pulse. The boundary of crossing n, in cycle ``t_n + 14``, comes 13 cycles
after its start reaches the unit in ``t_n + 1``. ``eul_csr`` sends the
ARM and DISARM pulses a cycle after the write completes, so a DISARM that
completes in cycle c takes effect at the first boundary at or after c + 2,
which is the first boundary after the pulse. Helper assertions tie the
boundary, read and write registers, the taken count and the pending disarm
of the unit to the harness and close the induction at depth 6.

The harness drives the unit only in ways that ``eul_tcs`` and ``eul_csr``
guarantee, and each rule is asserted in ``eul_spy``.

.. list-table::
   :header-rows: 1

   * - Rule of the environment
     - Assertion in simulation
   * - crossings start every ten cycles
     - ``XingEveryTen``
   * - ARM only while idle or done and the clear after reset is over, never
       together with DISARM
     - ``ArmOnlyWhenStill``, ``NoArmAndDisarm``
   * - ARM and DISARM never while a window request is up
     - ``ControlOutsideWindow``
   * - ``SPY_START``, ``SPY_COUNT`` and the lane modes held while armed or
       running, ``SPY_COUNT`` from 1 to 12
     - ``ControlFixed``, ``CountInRange``
   * - a window request is set up only while idle or done, after the clear
       and not in the cycle of an ARM pulse
     - ``WindowReqWhenStill``
   * - a window request is held until its answer and dropped after it, and
       names an entry from 0 to 11
     - ``WindowReqHeldToAck``, ``WindowReqDropsAfterAck``,
       ``WindowEntryInRange``
   * - the copy of the window request and its row equals the held request
       while an access is open
     - ``WindowCopyHeld``

Top-level assertions
--------------------

``eul_top`` carries assertions on its pins, which run in every top-level
test and are not proved formally.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``XingOnStrobeGrid``
     - crossings start at the first strobe after the internal reset and
       every ten cycles after it, whatever later strobes do
   * - ``L1aAtLatency``
     - ``l1a_valid_o`` is high exactly L cycles after each crossing start
   * - ``QuietInReset``
     - ``l1a_valid_o``, ``m_axis_tvalid_o`` and ``pready_o`` are low while
       the internal reset is asserted
   * - ``AxisHeld``
     - a valid beat is held with stable data and ``tlast`` until it is
       transferred
   * - ``ApbReadyInAccess``
     - ``pready_o`` is high only in an access phase
   * - ``ApbRegisterNoWait``
     - an access below 0x4000 completes in its first access cycle
   * - ``ApbTableWithin32``
     - every access completes within 32 cycles of its setup phase
   * - ``ApbErrorReadsZero``
     - ``prdata_o`` is 0 when ``pslverr_o`` is high
   * - ``ApbNewSetupAfterEnd``
     - the requester starts a new access with a setup phase

The requester rules of APB4 (``penable_i`` only with ``psel_i``, setup
followed by access, signals held while waiting) are asserted in ``eul_csr``.

Running
-------

``make formal`` runs every proof in ``dv/formal`` and prints one line per
proof, ``PASS`` or ``FAIL`` with its mode and run time, then a count. A
proof that fails, is undecided, ends in a solver error or cannot start
because a tool is missing is a ``FAIL``, and the target then fails. The
logs and counterexample traces are left in ``build/formal/<proof>``. Each
proof is a target of its own (``make formal-daq_flow``), and ``make formal``
runs ``FORMAL_JOBS`` of them at a time (2 unless given, the number of cores
in CI), the longest first.

The results below were measured by ``make formal FORMAL_JOBS=3`` on a
shared eight-core machine with a load average of 9 to 14. The whole run
took 312 s, and the proofs one after another add up to 837 s. SymbiYosys
gives the processor time of the longest, ``swap_cal_copy``, as 236 s.

``lnk_lane_lock`` was also run by hand on a copy of the RTL whose hunt
still locks on a frame that fits both skews. Its induction step failed at
depth 14, and a bounded check from reset failed at step 23. In that trace
the first crossing (number 0) is followed by a marker crossing, also number
0, and a frame numbered 0 that starts with the marker crossing locks the
lane at skew 0.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Run time
   * - ``csr_copy``
     - pass
     - 83 s
   * - ``csr_swap``
     - pass
     - 18 s
   * - ``daq_flow``
     - pass
     - 39 s
   * - ``daq_order``
     - pass
     - 120 s
   * - ``daq_order_cover``
     - all five covers reached
     - 78 s
   * - ``lnk_lane_buffer``
     - pass
     - 31 s
   * - ``lnk_lane_counter``
     - pass
     - 2 s
   * - ``lnk_lane_lock``
     - pass
     - 23 s
   * - ``rate_wrap``
     - pass
     - 64 s
   * - ``spy_run``
     - pass
     - 4 s
   * - ``swap_cal_copy``
     - pass
     - 294 s
   * - ``swap_gdl_copy``
     - pass
     - 65 s
   * - ``tcs_counters``
     - pass
     - 4 s
   * - ``tcs_rules``
     - pass
     - 12 s

Limits
------

* The order and content of the records of ``eul_daq`` are proved at the
  reduced size only. The seven-word body burst of the chip, which holds off
  reads and the header write for six cycles, busy at six, eight records,
  three-bit record pointers and the slots above 7 are not in the proof. At
  the size of the chip ``daq_flow`` proves the counts, busy and framing,
  and the order is checked by ``RecordInOrder`` in simulation only.
* With the five-word output buffer the reduced derandomizer never takes a
  slot above 3, so slots 4 to 7 of ``daq_order`` are not used either. This
  was shown by running ``daq_order`` by hand with an added assertion that
  every vector takes a slot from 0 to 3, which passed at depth 12. That
  assertion is not part of ``make formal``.
* The harness numbers events without gaps, so a ``CNT_CLEAR``, which
  restarts the event numbers of the records that follow, is not in
  ``daq_order``.
* ``daq_order`` checks the low four bits of the event and crossing numbers
  and not the other record fields. A record that came back with another
  record's data in those bits would be caught, and a record carrying another
  record's body is caught through its last beat.
* ``lnk_lane_lock`` holds the payload bits at 0, so its CRC check covers
  the side bits only. The CRC over payload is compared with the model in
  simulation. The proof does not check that a lane hunts only while the
  link is aligned, nor the bad-phase marks.
* The three lane proofs hold the playback inputs of ``eul_lnk_lane`` at 0,
  so playback is not in them, and ``BufferReturnsWords`` is stated for a
  lane that does not play back. ``csr_swap`` and ``csr_copy`` hold the state of
  the spy buffer at idle, with a free window answer.
* ``spy_run`` does not check which crossing a run starts with (the orbit
  marker, ``SPY_START`` and MISSED), the playback selects and words on the
  lanes, nor the data of window accesses. These are checked by the spy
  tests in simulation. The refusal of the window while armed or running is
  made by ``eul_csr`` and is a rule of the environment of the proof. The
  bound of ten cycles for a disarm holds once a boundary has passed, and
  before that the disarm takes effect at the first boundary. The clear after
  reset takes 128 cycles, so no trace of the base case reaches a run, and
  the properties of a run rest on the induction step. The check that a
  window request never finds a row of the run due has no assertion in the
  RTL, where ``SpyWindowWaitsForRow`` is a cover point.
* ``csr_swap`` runs with the trigger rules off and takes the table copies
  as done within one crossing of ``copy_o``. The copies themselves are
  proved on the units: ``csr_copy`` on the register banks, with the swap of
  ``eul_tcs`` given by its status, and ``swap_cal_copy`` and
  ``swap_gdl_copy`` on the table units alone. No proof joins ``eul_csr`` to
  the table units, so the turning away of table accesses during a swap and
  the read schedule of ``eul_cal`` and ``eul_gdl`` are assumptions of the
  table proofs, each asserted in simulation (``NoAccessDuringCopy``,
  ``ReqHeldUntilAck``, ``NoCopyDuringClear``, ``ShadowOnly``,
  ``AccReqHeld``, ``CopyAfterClear``, ``CopyAfterOldBank`` and the row
  assertions of ``eul_cal`` and ``eul_gdl``). The table proofs show
  that a copy is right when it ends, not that it ends within one crossing,
  which needs a crossing whose rows are all read and is checked by
  ``SwapClearsInTime`` in simulation.
* ``csr_copy`` does not check shadow reads set up between the marker
  crossing of a swap and its end, so no proof covers the cycle from which
  the specification shows the register copy (``t_M + 98``).
* The checks of ``csr_copy``, ``swap_cal_copy``, ``swap_gdl_copy`` and
  ``rate_wrap`` that compare reads with a model of one register, table word
  or counter have no assertion in the RTL. The rate counter reads are
  compared with a model in the unit testbench of ``eul_tcs_rate``.
* ``rate_wrap`` meets a count of 2\ :sup:`32` - 1 in its induction step
  only, from a state that meets the helper assertions. No trace from reset
  gets there, so simulation checks the wrap by ``CountWraps`` without ever
  reaching it.
* The check that the last beat carries the sums of the record's own crossing
  rests on tagged data and has no assertion in the RTL. The model compares
  every record field in simulation.
* The harnesses read the RTL with ``SYNTHESIS`` defined, so the RAM
  wrappers use their synthesis models. Every proof runs at the sizes of the
  chip except ``daq_order`` and ``daq_order_cover`` (see Reduced
  derandomizer), ``spy_run`` (see Reduced spy buffer) and
  ``swap_gdl_copy``, which builds ``eul_gdl_tbl`` with
  rows of 64 bits through its ``Width`` parameter. Every bit of a row takes
  the same path through the unit, apart from the write selects kept once
  per 32-bit word, and two words exercise those.
