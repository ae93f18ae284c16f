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
except ``daq_flow`` and ``lnk_lane_lock``, which are much faster on Bitwuzla,
and ``daq_order``, which uses the ``bmc3`` engine of ABC. Each ``.sby`` file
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
       held, ``m_axis_tlast_o`` is high on beat 23 of each record only, and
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
     - ``eul_daq``
     - every record leaves in accept order with the event number of its
       accept (none lost, duplicated or reordered), its beat 23 carries the
       sums of its own crossing, the checked bits of a stalled beat are
       held, and a
       held record waits at most 11 cycles for its next beat while the sink
       is ready, together with the properties of ``daq_flow``
     - as ``daq_flow``; event numbers count accepts, the low four bits of
       the event and crossing numbers name a record, and the other record
       fields are 0
     - bmc, 48
     - ``RecordInOrder``, ``RecordMovesOn``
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
       specification, Lane lock), and the lane then holds that skew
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
proof is a target of its own (``make formal-daq_flow``), so ``make -j2
formal`` runs two at a time.

The results below were measured by ``make -j2 formal`` on a shared
eight-core machine with a load average of 17 to 18. The whole run took
167 s, and the proofs one after another add up to 331 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Run time
   * - ``csr_swap``
     - pass
     - 31 s
   * - ``daq_flow``
     - pass
     - 58 s
   * - ``daq_order``
     - pass to depth 48
     - 134 s
   * - ``lnk_lane_buffer``
     - pass
     - 36 s
   * - ``lnk_lane_counter``
     - pass
     - 3 s
   * - ``lnk_lane_lock``
     - pass
     - 45 s
   * - ``tcs_counters``
     - pass
     - 5 s
   * - ``tcs_rules``
     - pass
     - 19 s

Limits
------

* The order and content of the records of ``eul_daq`` are proved only up to
  the depth of ``daq_order``. With the shortest vector and decision
  distances the first accept comes at cycle 11, so 48 cycles cover four
  accepts and the stream of the first record. Backpressure over six held
  records, slot reuse and record pointer wrap-around lie beyond it. The
  counts, busy and framing of ``daq_flow`` hold at every depth. A depth of
  72 did not finish within ten minutes.
* ``daq_order`` checks the low four bits of the event and crossing numbers
  and not the other record fields. A record that came back with another
  record's data in those bits would be caught, and a record carrying another
  record's body is caught through beat 23.
* ``lnk_lane_lock`` holds the payload bits at 0, so its CRC check covers
  the side bits only. The CRC over payload is compared with the model in
  simulation. The proof does not check that a lane hunts only while the
  link is aligned, nor the bad-phase marks. ``csr_swap`` does not check that the copy
  leaves the two banks equal, and it does not cover the table copies
  themselves.
* The check that beat 23 carries the sums of the record's own crossing
  rests on tagged data and has no assertion in the RTL. The model compares
  every record field in simulation.
* The harnesses read the RTL with ``SYNTHESIS`` defined, so the RAM
  wrappers use their synthesis models and the sizes are those of the chip.
  No unit parameter was reduced.
