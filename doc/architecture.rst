Eulachon-L1T architecture
=========================

Eulachon-L1T makes one Level-1 accept or reject for every bunch crossing at a
fixed latency. It runs on one 400 MHz clock, and a crossing is ten cycles
long. The calorimeter grid is never held as a frame. Lane ``c`` carries
column ``c`` and word ``k`` carries rings ``2k`` and ``2k+1``, so a crossing
arrives as ten rows of two rings across all 64 columns. Every stage takes one
row per cycle and is busy in every cycle. Nothing in the decision path waits,
so the latency is constant by construction and no input is ever stalled.

The mechanisms for the electron tower type, the best track chosen by a
maximum tree with a flag above pT, the good, mismatch and no-track
categories, the larger code kept at region boundaries, counting objects above
thresholds and the decision blocks with a preliminary accept, a prescaler and
a final OR follow Level 1 Trigger Decision Design for the SDC (sections 4.1,
5.1 and 8.2).

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Main storage
     - Flop budget
   * - ``eul_lnk``
     - 76 lane receivers: elastic buffer, CRC-checked lock, crossing-number
       alignment, CRC-16-CCITT, lane masking, lane status
     - one 16 x 35 register file per lane
     - 12k
   * - ``eul_spy``
     - spy and playback buffer at the aligned read of the lanes, run
       control, buffer window
     - 128 rows of 76 x 35 bits and 12 status entries
     - 1.5k
   * - ``eul_cal``
     - decode, per-ring gain, dead and hot masks, occupancy, per-ring
       pile-up subtraction
     - mask and pile-up tables, one RAM set per bank
     - 18k
   * - ``eul_egc``
     - 3x3 local maxima, 2x2 clusters, hadronic fraction and 5x5 isolation
       cuts
     - two-row line buffer
     - 26k
   * - ``eul_jet``
     - super-towers, central-sum local maxima, 4x4 window energies,
       area-scaled pile-up
     - super-tower line buffer
     - 10k
   * - ``eul_sum``
     - ET, Ex, Ey, HT, jet vector sums, squared missing-energy thresholds
     - column accumulators, ping-pong
     - 6k
   * - ``eul_tau``
     - tau seeds on the super-tower grid, tau ET, isolation flag
     - none, reads the super-tower line buffer of ``eul_jet``
     - 6k
   * - ``eul_muo``
     - muon decode, pT codes, duplicate removal, isolation
     - two candidate sets
     - 7k
   * - ``eul_srt``
     - four streaming rank sorters (12 e/gamma, 12 jets, 8 muons, 8 taus)
     - interleaved running lists
     - 17k, and 4k for the taus
   * - ``eul_trk``
     - primary vertex, track replay against the 12 sorted clusters,
       categories, association and track isolation
     - track ring in a 1R1W RAM, vertex ring in registers
     - 7k, and 4k for the vertex and isolation
   * - ``eul_bdt``
     - boosted-tree score of the leading objects, two tree lanes
     - tree table, both banks in one RAM
     - 3.5k
   * - ``eul_gdl``
     - pair kinematics of the leading objects, 128 conditions on 16
       engines, 64 algorithms, prescalers, mask, final OR
     - condition and algorithm tables, both banks in one RAM each
     - 24k
   * - ``eul_tcs``
     - crossing and orbit counters, crossing tag, trigger-enable, vetoes,
       trigger rules, L1A, rate counters
     - accept history, rate counter RAM
     - 6k
   * - ``eul_daq``
     - slots, eight-record derandomizer, AXI4-Stream output
     - one single-port RAM
     - 5k
   * - ``eul_csr``
     - APB4 slave, banks A and B, swap and copy, table access, status
     - register banks
     - 5k

The budgets of release 1.0 add up to 143k against the limit of 150,000
flip-flops outside RAM macros, and the taus have 10k (6k for the finder and
4k for their sorter) of what the later features share. ``make synth`` reports the count that counts.

Common code sits in ``eul_pkg`` and a few wrappers: ``eul_ram_1r1w``,
``eul_ram_1rw``, ``eul_rst_sync`` and the assertion macros in
``eul_assert.svh``. ``eul_top`` only connects units.

Data flow
---------

::

   64 cal lanes -+              +-> eul_egc -> eul_srt(eg) -> eul_trk ---+
    8 trk lanes -+-> eul_lnk -> eul_cal -> eul_jet -> eul_srt(jet) ------+-> eul_gdl -> eul_tcs -> L1A
    4 muo lanes -+     |  |          |     |\-> eul_tau -> eul_srt(tau) --+      |           |
                       |  |          |     \--> eul_muo -> eul_srt(mu) ---+      |           |
                       |  |          |     (four lists) -> eul_bdt -------+      |           |
                       |  |          +---> eul_sum <- (jet rows) ---------+      v           v
                       |  +-> tracks to eul_trk                               eul_daq <-----+-> AXI4-Stream
                       +----> muon words to eul_muo                eul_csr <-> APB4, every unit
                   eul_spy (words and status in, played words out, at the aligned read)

Between units, data moves as fixed-latency streams with no handshake. A row
stream carries a valid bit, the row index and the crossing tag. A list (the
sorted objects, the sums, the categories, the algorithm results) carries a
one-cycle valid and holds its data and tag until the next crossing's list,
which an assertion of ``eul_srt`` checks for every sorted list. Every
object carries its own valid bit, so an empty slot is never mistaken for an
object at position zero. Consumers assert that rows arrive in order, back to
back, with one tag, and that each stream lands at its scheduled cycle.

Schedule
--------

Each result of crossing ``n`` lands at a fixed cycle after its strobe. The
constants are in ``eul_pkg``, and each unit pads its own pipeline to meet
them.

.. list-table::
   :header-rows: 1

   * - Result
     - Cycle
   * - frame start at the lane pins
     - 0 to 12
   * - spy and playback decision, playback selects to the lanes
     - 12, 13
   * - word 0 read from the lane buffers, row 0 read from the spy buffer
     - 14
   * - aligned rows from ``eul_lnk``
     - 16 to 25
   * - lane errors of the crossing
     - 25
   * - tower rows from ``eul_cal``
     - 23 to 32
   * - super-tower rows to ``eul_muo``
     - 25 to 34
   * - tau rows
     - 32 to 41
   * - e/gamma candidate rows
     - 33 to 42
   * - jet rows
     - 37 to 46
   * - muon candidate set
     - 38
   * - sorted muons, e/gamma and taus, jets
     - 46, 55, 60
   * - sums and their threshold bits
     - 62
   * - vertex of the crossing in the vertex ring
     - 30
   * - tree table rows read for the score
     - 58 to 65
   * - features of the score registered
     - 61
   * - e/gamma with track categories and isolation, and the vertex
     - 71
   * - score to ``eul_gdl``
     - 71
   * - trigger vector to ``eul_daq``
     - 72
   * - pair kinematics to the condition engines
     - 73
   * - algorithm bits and final OR
     - 88
   * - L1A at the output (``L``)
     - 96

A stage holds at most one adder of up to 24 bits and a select, a comparator
and a select, or a 16x16 multiply. There are two exceptions. The last stage
of the pair lanes in ``eul_gdl`` holds a 30-bit add and a select, and the
rate counter update in ``eul_tcs`` takes the register-file read data
through a select and a 32-bit incrementer to the write port in one cycle.
In ``eul_trk`` the window sums of the vertex and the isolation sums each add
the masked pT of the eight tracks of a row to their total in one cycle,
because a second stage would cost a register per partial sum. Configuration
and control that fan out to 64 or more sites are registered near their users.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Organization
     - ASAP7 macro
   * - lane buffers
     - 76 x 16 x 35, written and read in the same cycle
     - register file per lane
   * - calorimeter masks
     - 10 rows of 256 bits per bank
     - register file tiles per bank
   * - calorimeter pile-up
     - even and odd rings, 10 rows of 16 bins x 16 bits per bank
     - register file tiles per bank
   * - track store
     - 80 tracks per crossing, ring over the crossings in flight
     - register file tiles
   * - vertex ring
     - vertex bin and found flag, one entry per track store slot
     - flip-flops
   * - condition and algorithm tables
     - 16 rows (8 per bank), one row per engine cycle
     - 65 and 16 ``fakeregfile_32x46`` tiles, both banks in each
   * - tree table
     - 16 rows (8 per bank) of two trees, 1,044 bits
     - 23 ``fakeregfile_32x46`` tiles, both banks
   * - slots and records
     - twelve slots of eight 256-bit words, a record using seven and one beat of the eighth
     - two ``fakeram7_64x256``
   * - rate counters
     - 8 rows of sixteen 32-bit counters, one row per update cycle
     - twelve ``fakeregfile_32x46`` tiles
   * - spy and playback rows
     - 128 rows of 76 x 35 bits, one row per cycle of a run
     - 42 ``fakeregfile_128x64`` tiles
   * - spy and playback status
     - 12 entries of 76 bits, one per crossing of a run
     - two ``fakeregfile_32x46`` tiles

The RAM wrappers carry a behavioural model for simulation and an ASAP7
mapping, selected by ``EUL_ASAP7``, for synthesis. A pipeline read never
waits for a RAM port, and nothing depends on RAM contents at power-up.

Taus
----

``eul_tau`` finds the tau seeds of a super-tower row while ``eul_jet``
holds it. In the cycle in which ``eul_jet`` puts row ``i+1`` on its output,
its line buffer holds rows ``i`` and ``i-1``, and ``eul_tau`` takes all
three, so it needs no line buffer of its own. The row above row 0 and the
row below row 9 are forced to zero, because the stream carries the rows of
the neighbouring crossings there.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - header
     - row header, seed threshold and isolation fraction of the row's bank
   * - 1
     - seeds of all 32 columns, the larger of the rows above and below, and
       the three-row column sums
   * - 2
     - one lane per column pair, on the odd column when it holds the seed:
       centre, the larger horizontal neighbour, and the 3x3 sum
   * - 3
     - largest edge neighbour
   * - 4
     - tau ET
   * - 5
     - isolation energy, and the isolation fraction times the ET (8x14)
   * - output
     - isolation compare and the row of 16 slots, in cycle 32 + ``i``

The compares of a row against the row below are kept for one cycle and read,
inverted, as the next row's compares against the row above, which saves 128
of the 288 compares. This relies on the rows of a crossing arriving back to
back, which an assertion checks, and row 0 ignores the kept compares.

The fourth ``eul_srt`` instance takes the 16 slots of each row and keeps the
eight taus of largest ET. Its list is ready in cycle 55, with the sorted
e/gamma list, and ``eul_gdl`` holds it with the jets until the trigger vector
is formed in cycle 72, so the schedule after the tau rows does not change.

Tracks
------

``eul_trk`` writes each crossing's 80 tracks into the track store as they
arrive, eight per row in cycles 16 to 25, and replays them from cycle 55,
when the sorted e/gamma list of the crossing is ready. Both ports of the
store are busy with a row in every cycle, so the vertex is kept beside the
store in a register ring with one entry per store slot.

The vertex is built while the rows arrive, in ``eul_trk_vtx``, which
holds the window sums, the compare tree and the ring. Each track's histogram weight
``min(pT, vtx_pt_max)`` is added straight into the three window sums
``W[b-1]``, ``W[b]`` and ``W[b+1]`` of its z bin, so the 32 window sums are
complete in the cycle after the last row, and no histogram is kept. A
compare tree of three stages, with two levels of compares in each and the
lower bin kept on a tie, finds the largest window. The vertex is written to
the ring in cycle 30 at the slot of the crossing's rows, and it is read
with the list in cycle 55. In simulation the ring also keeps the tag of
each entry, and an assertion checks it against the replayed crossing.

.. list-table::
   :header-rows: 1

   * - Cycle after the list
     - Work
   * - 0
     - window bounds of the matching and isolation windows, settings and
       vertex of the list's bank and crossing, store read of row 0
   * - 2 to 11
     - association, window and isolation flags of the 96 track and cluster
       pairs of a row, decoded pT
   * - 3 to 12
     - isolation sums, saturated at 32,767
   * - 3 to 15
     - maximum tree over the row and the running best track
   * - 7 and 8
     - ratio and isolation products of the cluster ET
   * - 13
     - isolation sum taken off the isolation product
   * - 16
     - category, best track's pT added back when it is in the isolation
       set, and the isolation flag

The best track is chosen on a key with the matching flag above the pT and
the isolation flag below it, so a track of the isolation set wins a pT
tie and its pT is added back to the margin ``iso_frac * E - 64 * T``.

Boosted-tree score
------------------

``eul_bdt`` evaluates the 16 trees of a crossing on two tree lanes, one tree
per lane and cycle for eight cycles, with no data-dependent walk. Every node
of a tree is compared in the same cycle, and the path only selects the leaf.

The features come from the four sorted lists, which arrive at different
cycles and are replaced by the next crossing's lists ten cycles later. When
the jets arrive in cycle 60 the 48 features are registered, invalid entries
as 0, and the e/gamma (cycle 55) and tau lists are read from the sorters'
outputs, which still hold them. The next crossing's muons arrive in cycle
56, before the features are taken, so the features of the leading four
muons (cycle 46) are held once, loaded with the e/gamma list. Assertions
check that the lists read with the jets and the held muons carry the jets'
tag. The last tree row is read in cycle 65, with the next crossing's
e/gamma list, so the bank of the row reads is held in its own register.

The tree table holds one row per pair of trees, tree ``2r`` for lane 0 and
tree ``2r + 1`` for lane 1, with 15 nodes of 22 bits and 16 leaves of 12
bits for each. It is the table module of ``eul_gdl``, so it has the same
clear after reset, word access in the cycles that the pipeline leaves free
and copy after a swap. Row ``r`` is requested in cycle 58 + ``r`` in the
crossing's bank.

.. list-table::
   :header-rows: 1

   * - Lane stage
     - Cycle for row ``r``
     - Work
   * - row
     - 61 + ``r``
     - the table row, registered; the leaves are kept for one more cycle
   * - node
     - 62 + ``r``
     - for each of the 15 nodes, the 48-way feature select and the compare
       with the threshold
   * - leaf
     - 63 + ``r``
     - the leaf index from the four compares on the path, the 16-way leaf
       select, and the sum of the two lanes' leaves
   * - sum
     - 64 + ``r``
     - the pair's sum added to the score, started again by row 0

The score of the last pair of trees is complete in cycle 71, and
``eul_gdl`` takes it into the trigger vector with the categorized e/gamma
list. The feature select and the leaf select sit in different stages,
because each is the deepest logic of its stage.

Spy and playback
----------------

``eul_spy`` holds the spy and playback buffer beside ``eul_lnk``, at the
aligned read of the lane buffers, where word ``k`` of every lane is read in
the same cycle. A captured crossing is therefore exactly what the block
processed, and a crossing played back there gives the same decision.

The 128 rows of 76 x 35 bits sit in one ``eul_ram_1r1w`` of 42
``fakeregfile_128x64`` tiles. The taking-part status of the twelve crossings
of a run has its own ``eul_ram_1r1w`` of 12 x 76 bits in two
``fakeregfile_32x46`` tiles. It cannot share the row tiles: the 28 spare
columns of a row hold only part of a crossing's 76 status bits, and
playback needs them all at the lanes' word-0 decision, before row 0 is read,
while the row port is busy with a row in every cycle of a run.

The unit follows the crossings at their start and decides each crossing
in cycle ``t_n + 12``, so that the playback selects and the held status
reach the lanes for their taking-part decision in ``t_n + 13``. Row ``k``
is read in ``t_n + 14 + k``, together with word ``k`` of the lane buffers,
and written a cycle later, when both the played words and the lanes' words
are at hand. The macros have no write mask, so a row is written whole and
the lanes in playback write back the words they played. The status entry
of a crossing is written with the first row from the lanes' own
taking-part bits, which for a lane in playback is the held bit it played.
The schedule of the block is unchanged.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``eul_spy``
     - ``eul_lnk``
   * - ``t_n + 12``
     - state decided for crossing ``n``; status entry read
     -
   * - ``t_n + 13``
     - playback selects and held status out
     - taking part decided, playback select kept for the crossing
   * - ``t_n + 14 + k``
     - row ``k`` read
     - word ``k`` read from the lane buffers
   * - ``t_n + 15 + k``
     - row ``k`` written (status entry with row 0)
     - payload register loaded from the played or the received word

The playback select in the lanes sits in the existing payload register,
beside the zeroing of a lane that does not take part, so the row stream
leaves ``eul_lnk`` at cycle 16 as before. A lane in playback takes part
exactly when its held bit is set, and its receiver keeps checking the real
frames.

The control registers sit in ``eul_csr`` and cannot be written while the
buffer is armed or running, so the values at arming hold for the run
without a copy in ``eul_spy``. The buffer window uses the same request and
answer as the tables. ``eul_spy`` copies the request and the row number
when an access starts, reads the row or status entry in the next cycle, and
in the cycle after that either answers or writes the merged row back. The
copy keeps the ports of the unit off the decode and the merge. It clears its rows
and entries in the 128 cycles after reset, while ``eul_csr`` holds window
accesses back.

Decision
--------

``eul_gdl`` evaluates the 128 conditions of a crossing on 16 condition
engines, then the 64 algorithms, their prescalers and the mask. The
categorized e/gamma list (cycle 71) starts the condition table reads. Pair
kinematics do not depend on the e/gamma category, so they are formed from the
sorted lists while ``eul_trk`` matches tracks, and are ready when the engines
start.

Pair kinematics
~~~~~~~~~~~~~~~

``eul_gdl_pair`` forms the 66 pairs of the leading four entries of the
sorted e/gamma, jet and muon lists (18 pairs within a list, 48 across lists)
once per crossing. Seven lanes each take one pair per cycle over the ten
slots of a crossing, which gives 70 slots for 66 pairs, so one multiplier
serves ten pairs. Slot ``k`` is selected in cycle 58 + ``k``. The order of
the pairs follows the lists: pairs without jets come first, because the jet
list arrives in cycle 60, and every pair with an e/gamma object is selected
by cycle 64, after which the sorted e/gamma list is replaced by the next
crossing's. E/gamma and jets are read from their sorted lists, which hold
their data for a crossing. The leading muons are copied in cycle 57 from the
held muon lists.

.. list-table::
   :header-rows: 1

   * - Lane stage
     - Work
   * - select
     - the two objects of the slot: energy and common position
   * - 1
     - ``deta`` and ``dphi`` (two subtractions and a select each), ``E1 * E2``
       (16x16)
   * - 2
     - ``CH[deta] - CS[dphi]`` from the constant tables
   * - 3
     - the lower 16 bits of the product times the 14-bit factor
   * - 4
     - the upper 16 bits of the product times the factor
   * - 5
     - upper part plus the carry bits of the lower part, saturation to 32 bits

Results of slots 0 to 8 wait in a stage register. In cycle 73 all 66 pairs
load into the hold register that the engines read, the last slot directly
from its lane. The hold register does not change from cycle 73 to cycle 82,
which covers the engine reads of cycles 74 to 81, and it costs 3,102 flops.
The cosh and cos tables are generated by ``rtl/eul_gdl_trig_gen.py`` into
``rtl/eul_gdl_trig_pkg.sv``.

Condition engines
~~~~~~~~~~~~~~~~~

Engine ``e`` evaluates conditions ``8e`` to ``8e + 7``, one per cycle, from
table rows 0 to 7. It has three stages.

.. list-table::
   :header-rows: 1

   * - Engine stage
     - Work
   * - word
     - the condition word from the table, with the list codes copied per
       object slot and the pair class copied per pair slot
   * - cuts
     - the cuts of list A on its 12 entries (8 for the taus) and of list B
       on its leading four, for each of the 16 pair slots the
       kinematics select and the window compares, and the signed compare of
       the score with the threshold
   * - result
     - count, sum bit, pair result or score bit, written into the engine's
       condition bits

The pair slots hold the six pairs of one list or the 16 pairs of two lists.
A same-list pair passes when either of its two objects passes list A and the
other list B. For two lists the legs are swapped when list A has the higher
list code, so the kinematics of a pair exist once.

Tables
~~~~~~

The condition and algorithm tables keep both banks in one RAM each, the bank
being the top address bit. Reserved bits are not stored. A condition takes
186 bits, so a row of 16 conditions is 2,976 bits in 65
``fakeregfile_32x46`` tiles, the last of them using 32 of its 46 bits. Before the tau
list code it took 184 bits, exactly 64 tiles. An algorithm takes 91 bits,
so a row of eight is 728 bits in 16 tiles. Both tables use 81 tiles and
half of the rows of each. One RAM per bank, with the same packing, would take 160 tiles at
a quarter of their rows. Tiles cannot be fuller, because a tile returns one
row per cycle and the active bank's eight rows take eight of the ten cycles
of a crossing.

The condition rows are read in phases 0 to 7 of the crossing's table read,
and the algorithm rows two cycles later. An APB access waits for a cycle in
which the pipeline does not read its table, reads the row, and writes it
back with the one word replaced through the write port. The word selects,
the read merge and the registered answer of such an access are one module,
``eul_gdl_word``, which ``eul_gdl`` uses for both tables and ``eul_bdt`` for
its tree table. The copy after a
swap writes each row that the pipeline reads into the other bank, also
through the write port.

Rate counters
-------------

The 128 rate counters are held in ``eul_tcs_rate``, in one 1R1W register
file of 8 rows by 512 bits. Row ``k`` holds the counters of words ``16k`` to
``16k+15`` of the ``RATE`` region, so it carries ``RATE_PRE`` and
``RATE_POST`` of algorithms ``8k`` to ``8k+7`` in address order. The
preliminary accepts and the prescaler pass bits of a crossing are taken
with its decision, and the rows are updated in the cycles after its L1A.
Phases below count from the cycle in which the L1A is issued.

.. list-table::
   :header-rows: 1

   * - Phase
     - Read port
     - Write port
   * - 0
     - idle
     - row 7 of the previous crossing
   * - 1
     - APB read
     - idle
   * - 2
     - row 0
     - idle
   * - 3 to 9
     - rows 1 to 7
     - rows 0 to 6

Each row is read, sixteen incrementers add the crossing's bits to the read
data, and the sum is written back in the next cycle. A row is read again
at least nine cycles after it was written. No row is ever read in the cycle in which it is written, which an
assertion checks, so neither reader needs a bypass.

An APB read reaches ``eul_tcs`` in the cycle after its setup phase and is
served at the first phase 1 from that cycle on, or at once before the first
L1A after reset. At that point every
crossing whose L1A was issued before the setup phase has been written, and the next one has not
started, so the row read from the RAM is the answer. The read completes
within 13 cycles of its setup phase. A counter clear is applied at a
crossing boundary. The first crossing counted after it adds its bits to
zero instead of the read data, and a read set up after the clear and at or
before that crossing's L1A returns zero. After reset the eight rows are written
with zero before the first decision can be made, and reads wait for it.

Area
----

Least area is the rule for the block. ``make synth`` maps the design onto
the ASAP7 RVT cells of the slow corner, leaving out the cells that the
platform keeps out of the OpenROAD flow, and adds up the Liberty areas of
the standard cells and of the RAM macros in every unit. With pair
conditions, rate counters, the taus, the track vertex and isolation and the
boosted-tree score the block came to 194,727 µm², of which 23,843 µm² were
238 RAM macros, with the spy and playback buffer it came to 208,319 µm²,
and after the review of the RTL it comes to 206,972 µm², of which
35,566 µm² are 282 RAM macros (below). The table
is that of the score. Three units take 50% of it:

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops
     - Cell area (µm²)
     - Macro area (µm²)
     - Total (µm²)
     - Share of block
   * - ``eul_gdl``
     - 23,982
     - 40,287
     - 6,676
     - 46,963
     - 24.1%
   * - ``eul_egc``
     - 29,000
     - 26,811
     - 0
     - 26,811
     - 13.8%
   * - ``eul_cal``
     - 16,456
     - 20,575
     - 2,967
     - 23,542
     - 12.1%

In ``eul_gdl`` the pair kinematics and the pair slots of the 16 condition
engines are most of the growth from the earlier 26,492 µm². Each engine
holds 16 pair slots, each with a select of the kinematics and six window
compares, and the pair unit holds 21 multipliers and the 66 pairs of a
crossing (3,102 flops). The condition and algorithm tables take 80
register-file tiles. In ``eul_egc`` flops take 32% of the cell area. Both
rings of a row, the ring sums of the row before and the partial 5x5 sums are
held for all 64 columns, and each of the 32 cluster blocks has a pipeline of
its own. The rest is the ring-pair and window adders and the eight neighbour
compares of every seed. In ``eul_cal`` flops take 23% of the cell area. The
logic holds the 256 gain multiplies of a row, and the tower codes wait four
stages (8,192 flops) for the ring occupancy count.

The taus take 8,659 flip-flops and 9,441 µm² in ``eul_tau`` (4,963 and
4,648 µm²) and the tau sorter (3,696 and 4,794 µm²), against their share of
10,000 flip-flops and 14,000 µm². Holding the sorted taus for the trigger
vector, the taus of the trigger vector and the wider list codes of the
engines add 632 flip-flops to ``eul_gdl``,
and the two tau registers 46 to ``eul_csr``.

The track vertex, association and isolation add 1,767 flip-flops to the
block against their share of 4,000, almost all of them in ``eul_trk``
(1,628, from 2,934). The rest is the two track registers of each bank in
``eul_csr`` (90 flip-flops), the vertex of each waiting crossing in
``eul_daq`` (30) and the vertex of the trigger vector and the isolation
term of the e/gamma selection in ``eul_gdl`` (18). ``make synth`` of the
block before the boosted-tree score gives ``eul_trk`` 4,562 flip-flops and
8,630 µm², 4,064 µm² more than in release 1.0 (4,566 µm² with its four
register-file tiles), inside the share of 5,000 µm². The 32 window sums of
the vertex and the 12 isolation sums, each taking the masked pT of eight
tracks in a cycle, and the second window's compares of the 96 track and
cluster pairs are most of that growth. The window sums add each pair of
lanes once and mask the adder inputs.

The boosted-tree score adds 2,765 flip-flops and 5,608 µm² to the block.
``eul_bdt`` takes 2,427 flip-flops and 5,146 µm² (3,251 µm² of cells and
1,896 µm² in 23 register-file tiles) against its share of 3,500 and
9,000 µm² as first built. Its flops were then the held leading entries of
the four lists (the muons twice), the 48 features, the registered table row and the leaves
kept for the leaf stage, and its logic is mostly the 30 feature selects of
48 ways. Without the e/gamma, tau and second muon holds it takes 2,147
flip-flops and 5,048 µm² (below). The score in the trigger vector and the score compare of the
engines add 32 flip-flops and 329 µm² to ``eul_gdl``, the tree-table port
47 and 20 µm² to ``eul_csr``, and the 29th beat with the third output
buffer word 259 and 145 µm² to ``eul_daq``. Of the 2,000 flip-flops that
the later features share for decision, readout and registers, 1,154 were
used after the score.

The spy and playback buffer adds 327 flip-flops and 13,592 µm² to the
block, which comes to 138,720 flip-flops and 208,319 µm² (35,566 µm² in
282 RAM macros). ``eul_spy`` takes 107 flip-flops and 12,949 µm² against
its share of 1,500 and 13,000 µm²: 11,723 µm² in its 42 row tiles and two
status tiles, and 1,226 µm² of cells, most of them the keep-or-fresh
select of the row's 2,660 write bits and the 76-way word select of the
window. Its flops are the run control, the row and entry addresses and the
window answer. The playback select kept per lane adds 76 flip-flops and
644 µm² to ``eul_lnk``, and the control registers and the window request
144 flip-flops and 127 µm² to ``eul_csr``, so 1,374 of the 2,000
flip-flops of the share are now used. A first version of ``eul_spy``, whose
write data chose among the clear, the run and the window per bit, took
1,680 µm² of cells and 13,403 µm² in all in ``make synth``.

The review of the RTL before the last release removed 500 flip-flops and
1,347 µm² from the block, which ``make synth`` now counts at 138,220
flip-flops and 206,972 µm² (35,566 µm² in 282 RAM macros):

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops before
     - Flip-flops after
     - Area before (µm²)
     - Area after (µm²)
   * - ``eul_csr``
     - 4,250
     - 4,030
     - 5,044.0
     - 3,730.4
   * - ``eul_bdt``
     - 2,427
     - 2,147
     - 5,148.6
     - 5,047.7
   * - ``eul_trk``
     - 4,562
     - 4,562
     - 8,626.2
     - 8,654.8
   * - ``eul_gdl``
     - 23,982
     - 23,982
     - 47,044.4
     - 47,047.2
   * - block
     - 138,720
     - 138,220
     - 208,319.2
     - 206,972.1

In ``eul_csr`` the bank words store only their implemented bits, which
removes the 82 flip-flops that held constant zeros (one per partly
implemented word and bank), and the requests to the three tables, the rate
counters and the spy window share one request register set, which removes
138 more. Most of the area comes from the bank read select, which now sees
the unimplemented bits as constants. ``eul_bdt`` reads the e/gamma and tau
features from the sorted lists and holds only the muon features and one
bank bit, 280 flip-flops fewer. ``eul_trk`` and ``eul_gdl`` keep their
flip-flops. Their area moves by less than 0.4%, as unchanged units such as
``eul_cal`` (+47 µm²) also do between two runs. ``eul_spy`` maps to the
same netlist as before its assertions and size parameter were added.

For release 2.0 ``eul_spy`` copies the window request and its row number
into 50 flip-flops of its own, so that its window decode starts from
registers. ``make synth`` then counts ``eul_spy`` at 157 flip-flops and
13,012 µm², 12 µm² over its area share, and the block at 138,270
flip-flops and 206,862 µm² (171,296 µm² of cells and 35,566 µm² in 282 RAM
macros). The request targets of ``eul_csr`` were named in the same release,
and its function is unchanged. With the five-word output buffer of
``eul_daq`` and the lock rule for a crossing number shared by two crossings,
the block has 138,869 flip-flops and 207,232 µm² (171,666 µm² of cells and
the same macros), with ``eul_daq`` at 2,707 flip-flops and ``eul_lnk`` at
12,772.

The engine pair slots are the first place to look for a saving. Streaming
the pairs of a condition over two engine cycles, or sharing the window
compares between engines, would cut them, at the cost of a longer condition
schedule. Neither has been tried.

Flops without a reset are mapped onto ``DFFHQNx1`` and flops with an
asynchronous reset onto ``DFFASRHQNx1``, which is 30% larger. ``DFFHQx4``,
the only plain flop with a true output, is kept out of the mapping because
it is 25% larger than ``DFFHQNx1``. Abc folds about two thirds of the output
inverters into the logic, and the cell area of the block is 4,284 µm² less
than with ``DFFHQx4``. Flops are 27% of the cell area of the block.

Configuration
-------------

Every configuration register and table exists in banks A and B. The crossing
tag names the bank, and every stage reads the bank of the crossing it is
processing, so a change takes effect at one crossing everywhere. APB reaches
only the shadow bank. The calorimeter tables have macros per bank, whose
shadow port the pipeline never uses. The condition and algorithm tables keep
both banks in one RAM, so an APB access to them waits for one of the two
cycles of each crossing in which the pipeline does not read that table. After a swap at an orbit marker
has drained, the new active bank is copied into the shadow bank: registers in
one cycle, and tables in one crossing, by writing each row that the pipeline
reads into the other bank.

Verification
------------

One C++ model of the chip, written from the interface specification, steps
with exactly the pins the design samples and predicts every decision, record
and register response. A Verilator harness drives the 76 lanes from seeded
generators, applies skew, lane errors and backpressure, and compares every
decision and record with the model. ``eul_srt``, ``eul_egc`` and
``eul_gdl`` have testbenches of their own. The ``eul_gdl`` testbench
computes every condition, pairs included, with its own reference written
from the specification, and runs directed pair scenarios: windows at their
minimum, maximum and one step outside, the phi seam, a passing fifth entry,
equal-ET leaders, same-list and cross-list pairs with the lists in either
order, and a saturated mass.
