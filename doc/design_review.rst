Design review
=============

The architecture was reviewed against the requirements before design work
started, again before the units were built, a third time when pair
conditions and rate counters were added (rows P1 to P4), and a fourth time
for the later features, before the taus were built (rows L1 and L3 concern
the taus, row L4 the track vertex, rows L2 and L5 the spy and playback
buffer), and the boosted-tree score was reviewed again before it was built
(row L6). Each row gives a failing case
that was worked through the plan, its severity, the change made or the reason
for none, and the test or run that covers it. Test names are those of the
regression list in ``dv/tests/cases/regression.txt`` and run under
``make test``. The status of each covering test is in the README and, where
it fails, in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Change
     - Covered by
   * - R1
     - Two jets of 40 in single super-towers four super-towers apart in
       phi. Every window holding one of them sums to 40, so the window sums
       form one flat plateau and a plain tie rule keeps one corner. HT is
       halved and a two-jet condition fails. A model that follows the same
       rule agrees.
     - high
     - Jets are local maxima of the central 2x2 super-tower sum, with the
       4x4 window sum used only as the jet's energy (see J1).
     - ``jets`` (truth check of both jets and HT)
   * - R2
     - A sorting network over 32 candidates needs about 15 compare levels
       plus a merge, which puts the sorted e/gamma list near cycle 60 and
       the L1A past 100.
     - high
     - Each row is ranked by all-pairs comparison with ties resolved by
       input order, and interleaved running lists avoid a one-cycle merge
       loop.
     - ``test-srt``; ``make synth`` timing of ``eul_srt``
   * - R3
     - A one-cycle orbit marker between strobes is never sampled, so every
       lane sees a crossing-number slip. A marker held for 12 cycles resets
       the counter twice.
     - high
     - Marker and resync are taken on their rising edges and applied at the
       next crossing start, and an edge off a strobe sets a status flag.
     - ``r3_marker_phase``
   * - R4
     - After start-up, a lane with skew 11 cannot have read its crossing
       number when word 0 is read, so about 15 columns read zero while
       trigger-enable is high, which fakes missing ET.
     - high
     - Trigger-enable stays low through the crossing at the next marker and
       until every enabled lane is locked. Locks drop only when word 0 of
       the first guarded crossing is read.
     - ``r4_startup_resync``
   * - R5
     - A table read waiting for a free port cycle never completes, because
       the pipeline reads the shared port every cycle.
     - medium
     - Each bank has RAMs of its own and APB reaches only the shadow bank.
     - ``cal_tables`` (bound of 32 cycles under traffic)
   * - R6
     - After a swap the shadow bank still holds the reset image, so a
       one-field change followed by a second swap brings back masked
       algorithms.
     - medium
     - Once the old bank has drained, the active bank is copied into the
       shadow bank, and writes end with an error until the copy is done.
     - ``swap``
   * - R7
     - A condition word written in the first cycle after reset is zeroed by
       the hardware clear that follows.
     - medium
     - Table accesses wait until the clear is done.
     - ``cal_tables``, ``reset``
   * - R8
     - Crossing n+1's first muon candidate overwrites crossing n's while n's
       isolation is still running.
     - medium
     - Two candidate sets, one built while the other is isolated.
     - ``muons`` (back-to-back crossings)
   * - R9
     - The implied widths put ``eul_egc`` and ``eul_srt`` over their flop
       budgets and used up the reserve.
     - medium
     - Rate counters and DAQ slots moved to RAM, budgets redone to 143k.
     - ``make synth`` flop count
   * - R10
     - ``eul_trk`` needs 16 cycles and a jet row needs the following row, so
       the first latency table was short.
     - medium
     - The schedule was rebuilt from stage counts and the algorithms are
       evaluated in one pass. L is 96.
     - every top-level test measures L on every crossing
   * - R11
     - After a CRC error on a track lane its slots read as tracks with pT 0
       at eta 0 and phi 0, so a photon in ring 0 near column 0 is called a
       mismatch.
     - low
     - Every object has a valid bit, a lane that does not take part
       delivers invalid objects, and the window flag needs a valid track.
     - ``r11_track_crc``
   * - J1
     - One super-tower row with 100 in column 4, 1 in column 5 and 100 in
       column 8. With local maxima of window sums and the central sum only
       as a tie-break, window 5 loses to 4, window 6 to 5 and windows 7 and
       8 to their lower neighbours, so the second jet is never reported.
     - high
     - Local maxima are taken on the central sum, with position breaking
       ties, and windows overhang both eta edges so that every super-tower
       can be central.
     - ``jets`` (deposit between two jets, truth check)
   * - J2
     - An unlocked lane locks on a data word whose start-flag position is
       set. With a crossing number and CRC that happen to fit, it locks at
       the wrong word, fails its next check and is masked until software
       acts.
     - high
     - A candidate locks only when its CRC and crossing number pass. A
       failing candidate marks its phase bad and the hunt goes on, so it
       never masks the lane. Trigger-enable rises only when every enabled
       lane is locked.
     - ``false_lock``
   * - J3
     - A resync applied one crossing before an orbit marker drops the locks
       after the marker's frames have started, so skew 0 to 3 lanes wait a
       whole orbit while trigger-enable rises with the next crossing.
     - high
     - The lock drop also clears the alignment, so a marker applied at the
       resync's crossing or the next one does not end the guard.
     - ``r4_startup_resync``
   * - J4
     - Sixteen hot towers of one ring are masked, but their codes still
       raise the ring's occupancy to 16, so pile-up for 25% occupancy is
       subtracted from the live towers and from the jets.
     - medium
     - Masked towers are excluded from the occupancy that feeds the
       pile-up table and the jet density.
     - ``cal_tables``
   * - P1
     - A ``GDL_COND`` write set up in cycle ``t_n + 71`` meets the condition
       reads of crossing ``n`` in cycles ``t_n + 72`` to ``t_n + 79``. Both
       banks share one RAM, so the write waits about nine cycles, while the
       specification said that APB and the pipeline never share a port.
     - medium
     - The specification and the architecture now say that an access to the
       condition and algorithm tables waits for a free cycle of the
       crossing and still completes within 32 cycles.
     - ``pairs``, ``pair_menus``, ``swap`` (table writes under traffic), with
       the 32-cycle bound asserted at the pins in every test
       (``ApbTableWithin32``)
   * - P2
     - The area section gave the decision tables as 92 tiles of 1,024-bit
       rows, while the table section gives 64 condition tiles and 16
       algorithm tiles.
     - low
     - The area figures were taken again with ``make synth`` on the design
       with pair conditions.
     - ``make synth``
   * - P3
     - The rate counter update takes the register-file read data through a
       32-bit incrementer into the write port in one cycle, beyond the stage
       rule of the schedule.
     - low
     - Listed as the second exception to the stage rule. The routed
       ``eul_tcs`` meets setup with +838 ps at WC with this path in it
       (``doc/timing.rst``).
     - ``make synth``
   * - P4
     - A ``RATE`` read set up in cycle 20 after reset, with the first strobe
       in cycle 40, would wait for the first L1A in cycle 136 under the
       read rule of the architecture, against the 32-cycle bound.
     - low
     - Before the first L1A after reset a read is served at once. The
       architecture now says so, and the RTL already did.
     - ``rates`` (read in the first cycle after reset)
   * - L1
     - A tau finder of the shape of ``eul_egc`` at a quarter of its width,
       with its own line buffer, holds about 7,250 flip-flops, and a
       jet-shaped sorter of twelve entries 5,308. The taus then need about
       12,600 against a share of 8,000, and the later features end near
       150,600 flip-flops, over the limit.
     - high
     - ``eul_tau`` keeps no line buffer and reads the three super-tower
       rows that ``eul_jet`` holds, the tau sorter keeps eight entries, and
       the shares were totalled again with the taus at 10,000 (finder
       6,000, sorter 4,000).
     - ``make synth``, with the flip-flops and area of the tau units beside
       their shares in the README
   * - L2
     - Lane 12 fails its CRC at crossing 500 and is masked from 501. A spy
       run of crossings 501 to 512 captures its words anyway, a 40 GeV
       shower among them. If playback treats every lane in playback as
       taking part, the shower fires a 30 GeV e/gamma algorithm that the
       captured crossing did not fire.
     - medium
     - The buffer keeps, for each crossing of a run, whether each lane took
       part, written from the lane's own decision. A lane in playback takes
       part exactly when its held bit is set, so a lane masked, disabled or
       unlocked at capture plays back with zero payloads. The equality of a
       played-back crossing is stated for the trigger vector and the
       algorithm bits before prescale in the same bank, because the
       prescaler phases, the rule history and the busy state belong to the
       playback time.
     - ``spy_play_masked`` (a run over a masked lane with a large deposit
       and an unlocked lane, played back, compared crossing by crossing with
       the capture), ``spy_round_trip``
   * - L3
     - The 2-bit list code of a condition takes all four values (e/gamma,
       jet, muon, none), so a condition such as "at least one isolated tau
       above 40" cannot be written.
     - medium
     - The list codes are widened by one bit each (bit 52 for list A, bit
       53 for list B), and code 4 names the taus. A pair condition naming
       the tau list is false.
     - ``tau_menus`` (tau count conditions with the isolation bit and eta
       windows at their edges, a tau code in list B of a count condition,
       pair conditions naming the taus in list A and in list B),
       ``test-gdl``
   * - L4
     - Each row of the track store is eight whole tracks, and the write and
       read ports are busy with a row in every cycle. The vertex of crossing
       ``n`` is known near cycle 30, after its rows are written, and is
       needed when those rows are replayed from cycle 55, so there is no
       free port cycle to store it beside its tracks.
     - medium
     - The vertex bin and its found flag of each crossing are kept in a
       register ring of one entry per store slot, written at the slot of the
       crossing's rows and read with the replay, with an assertion that the
       entry read belongs to the crossing replayed (``VtxTagMatch``).
     - ``trk_vertex`` (back-to-back crossings with vertices far apart in z,
       and a crossing without a vertex between two with one, association
       checked against the model on every crossing), ``trk_vertex_iso``
   * - L5
     - Clearing lane 5's playback bit in the middle of a run crossing
       splits the crossing between played and live words. A start number
       beyond the orbit, or a marker that never comes, leaves the buffer
       armed, and if every buffer access is then refused the buffer can
       only be left by a reset.
     - medium
     - While the buffer is armed or running, writes to the start number,
       the count, the modes, the row select and ARM end with PSLVERR, and
       so does every window access. The values at arming therefore hold for
       the whole run, and ``eul_spy`` keeps no copy of them (assertion
       ``ControlFixed``). DISARM is always accepted and returns the buffer
       to idle at the next crossing boundary, with every crossing taken
       whole. MISSED in ``SPY_STATUS`` shows a start number that the orbit
       did not reach.
     - ``spy_limits`` (a mode write and a window access while armed and
       while running, each refused with the run unchanged, a start number
       beyond the orbit followed by a disarm, and a window access in the
       first cycle after the disarm takes effect), ``spy_window_timing``
       (window accesses in the first cycle of idle after a disarm and of
       done after a run, timed against their bound)
   * - L6
     - The score's features are taken when the jet list of crossing ``n``
       arrives, in cycle 60. Its sorted muons arrive in cycle 46, and the
       muons of crossing ``n+1`` replace them in cycle 56, so a single held
       muon list gives crossing ``n`` the muons of ``n+1``. The model takes
       each crossing's own lists, so a test finds this only when the muons
       change from one crossing to the next.
     - high
     - ``eul_bdt`` holds the muon list twice and the e/gamma and tau lists
       once, and an assertion checks that every held list carries the tag
       of the jets at the capture (``MuHeld``, ``EgHeld``, ``TauHeld``).
     - ``bdt_random`` (random muons, jets, e/gamma and taus in back-to-back
       crossings with random trees, the score checked against the model on
       every crossing), ``bdt_features``
