Eulachon-L1T interface specification
====================================

Eulachon-L1T makes one Level-1 accept or reject for every bunch crossing at
a fixed latency. It runs on one clock at 400 MHz. A crossing is ten cycles
long and starts at a strobe. The calorimeter grid has 20 rings in eta
(ring 0 to 19) and 64 columns in phi (column 0 to 63), closed in phi, so
column 63 and column 0 are neighbours. Calorimeter lane ``c`` carries column
``c``, and word ``k`` of its frame carries rings ``2k`` and ``2k+1``. A
crossing therefore arrives as ten rows of two rings across all 64 columns,
and every stage takes one row per cycle.

This document fixes everything that is visible at the ports and registers.
Every rule that a testbench needs is stated here once. Arithmetic is on
unsigned integers unless a value is marked signed. ``floor`` is rounding
towards minus infinity and ``>>>`` is an arithmetic shift, which equals
``floor`` of a division by a power of two.

Ports
-----

All inputs are sampled on the rising edge of ``clk_i``. All outputs are
driven from registers. A cycle is named by the rising edge that samples it:
an input high "in cycle ``t``" is sampled high at edge ``t``, and an output
high "in cycle ``t``" is sampled high by a receiver at edge ``t``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset, released through a two-stage synchronizer
   * - ``strobe_i``
     - in
     - 1
     - high for one cycle at the start of every crossing, every ten cycles
   * - ``orbit_i``
     - in
     - 1
     - orbit marker, taken on its rising edge
   * - ``resync_i``
     - in
     - 1
     - resynchronization request, taken on its rising edge
   * - ``daq_busy_i``
     - in
     - 1
     - downstream DAQ busy, vetoes accepts
   * - ``lane_data_i``
     - in
     - 76 x 35
     - lane words, lane ``l`` in bits ``[35l+34:35l]``
   * - ``lane_valid_i``
     - in
     - 76
     - word valid, one per lane
   * - ``l1a_valid_o``
     - out
     - 1
     - high for one cycle per crossing, ``L`` cycles after its strobe
   * - ``l1a_accept_o``
     - out
     - 1
     - accept of that crossing
   * - ``l1a_xnum_o``
     - out
     - 12
     - crossing number of that crossing
   * - ``l1a_algo_o``
     - out
     - 64
     - algorithm bits after prescale and mask
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - AXI4-Stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - AXI4-Stream ready
   * - ``m_axis_tdata_o``
     - out
     - 64
     - AXI4-Stream data, one record beat
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last beat of a record
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address, bits ``[1:0]`` ignored
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, zero when ``pslverr_o`` is high
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, valid when ``pready_o`` is high

When ``l1a_valid_o`` is low, ``l1a_accept_o``, ``l1a_xnum_o`` and
``l1a_algo_o`` are zero.

Crossings and strobe
--------------------

The first cycle in which ``strobe_i`` is high after reset starts the first
crossing. From then on a crossing starts every ten cycles, counted
internally. The cycle in which crossing ``n`` starts is called ``t_n``. A
strobe that is high in a cycle that is not a crossing start, or low in a
cycle that is, sets ``STROBE_ERR`` in ``EVENTS`` and changes nothing else.

Each crossing has a tag made at its start:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - crossing number
     - 12
     - counts crossings modulo 4096, set to 0 at an orbit marker
   * - first
     - 1
     - an orbit marker was applied at this crossing
   * - bank
     - 1
     - configuration bank used for this crossing
   * - trigger-enable
     - 1
     - when low, the crossing's decision is a reject

The crossing counter is 0 after reset and at the first crossing, and
increments by one at every later crossing start. The orbit counter is 0
after reset.

Orbit marker and resync
~~~~~~~~~~~~~~~~~~~~~~~

``orbit_i`` and ``resync_i`` are taken on their rising edges, a cycle in
which the input is high after a cycle in which it was low. The first cycle
after reset counts as following a low cycle. An edge in cycle
``t`` is applied at the first crossing start at or after ``t``. An edge in a
cycle that is not a crossing start sets ``MARKER_OFF`` or ``RESYNC_OFF`` in
``EVENTS``. A marker held high for many cycles is one edge and is applied
once. Two edges of one input before the same crossing start are applied
once.

A marker applied at crossing ``n`` sets its crossing number to 0, sets its
first flag and increments the orbit counter. Crossings belong to the orbit
counted at their start.

A resync applied at crossing ``T`` makes ``T`` the first guarded crossing.
Trigger-enable is low for ``T``. When word 0 of crossing ``T`` is read from
the lane buffers (cycle ``t_T + 14``), every lane drops its lock, its mask
and its sticky error flag, and the link alignment is cleared. A frame that
ends in the drop cycle is not checked. Crossings started before ``T`` are
read whole with the old locks. A resync leaves records, configuration,
counters and a pending swap alone.

Trigger-enable
~~~~~~~~~~~~~~

Trigger-enable is low after reset. For each crossing ``n``:

* it is low if a resync is applied at ``n``;
* otherwise it is high if it was high for crossing ``n-1``;
* otherwise it is high if no resync was applied at ``n-1``, the link is
  ready in cycle ``t_n - 1`` (see Lane lock) and every table and rate
  counter clear after reset has finished by then. The exception for ``n-1`` is needed because
  the locks of a resync applied at ``n-1`` are dropped only in cycle
  ``t_(n-1) + 14``, after readiness for ``n`` is sampled.

Because the link is ready only after lanes have locked on frames that follow
an orbit marker applied after the last reset or lock drop, trigger-enable is
low up to and including the crossing at that marker. A marker applied at the
resync's own crossing or at the one after it is applied before the locks are
dropped, so it does not end the guard.

Latency
-------

The decision for crossing ``n`` appears on the L1A outputs in cycle
``t_n + L`` with ``L = 96``. L is the same for every crossing, occupancy,
skew and configuration. Every crossing gets exactly one decision, including
those with trigger-enable low, which are rejects.

Lane frames
-----------

Each lane carries one 35-bit word per cycle: payload bits ``[31:0]`` and
three side bits ``[34:32]``. The frame of crossing ``n`` is ten words, word
``k`` at the pins in cycle ``t_n + s + k``, where ``s`` is the lane's skew,
a constant from 0 to 12 cycles. ``lane_valid_i`` is high for every word of a
frame.

The 30 side bits ``S[29:0]`` of a frame are placed with ``S[3k+j]`` in bit
``32+j`` of word ``k``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``S[0]``
     - frame-start flag, 1 in every frame
   * - ``S[12:1]``
     - crossing number of the frame, bit 0 in ``S[1]``
   * - ``S[13]``
     - reserved, sent as 0, not checked
   * - ``S[29:14]``
     - CRC, bit ``i`` in ``S[14+i]``

The CRC is CRC-16-CCITT: polynomial ``x^16 + x^12 + x^5 + 1`` (0x1021),
initial value 0xFFFF, no reflection and no final inversion. It covers 350
bits, taken most significant bit first: for each word ``k`` from 0 to 9, bits
34 down to 0 of the word with the CRC side bits ``S[29:14]`` replaced by 0.
The CRC of the ASCII string ``123456789`` under these rules is 0x29B1.

Payload formats
~~~~~~~~~~~~~~~

Calorimeter lane ``c`` (lanes 0 to 63), word ``k``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``[7:0]``
     - EM code, ring ``2k``, column ``c``
   * - ``[15:8]``
     - HAD code, ring ``2k``
   * - ``[23:16]``
     - EM code, ring ``2k+1``
   * - ``[31:24]``
     - HAD code, ring ``2k+1``

Track lane ``l`` (lanes 64 to 71) carries one track per word, ten per lane
and 80 per crossing:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``[31]``
     - valid
   * - ``[30:29]``
     - quality
   * - ``[28]``
     - charge
   * - ``[27:20]``
     - phi at the calorimeter face, quarter columns (0 to 255)
   * - ``[19:13]``
     - eta at the calorimeter face, quarter rings (0 to 79)
   * - ``[12:8]``
     - z0, two's complement, 1 cm bins from -16 to 15
   * - ``[7:0]``
     - pT code

The track's pT is its code decoded by the rule of the calorimeter codes
(Calorimeter, Decode and gain), in tower ET units from 0 to 952. Its z bin is
``b = z0 + 16``, from 0 to 31. The track with index ``10(l - 64) + k`` is
word ``k`` of lane ``l``.

Muon lane ``m`` (lanes 72 to 75) carries four candidates, candidate ``j`` in
words ``2j`` (low) and ``2j+1`` (high). Words 8 and 9 are ignored. The
candidate's index is ``4m + j``.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - low
     - ``[31]``
     - valid
   * - low
     - ``[30:27]``
     - quality
   * - low
     - ``[26]``
     - charge
   * - low
     - ``[25:18]``
     - phi, quarter columns
   * - low
     - ``[17:11]``
     - eta, quarter rings
   * - low
     - ``[10:0]``
     - ignored
   * - high
     - ``[8:0]``
     - pT
   * - high
     - ``[31:9]``
     - ignored

An object whose valid bit is 0 is not an object, whatever its other bits.

Lane buffer and read schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every lane writes each arriving word into a 16-entry buffer. Word ``k`` of
crossing ``n`` is read from every lane in cycle ``t_n + 14 + k``, so skews
from 0 to 12 cycles are absorbed with no change in latency. Words are used
as received, whatever ``lane_valid_i`` was.

Lane lock
~~~~~~~~~

The link is aligned from cycle ``t_M`` on, where ``M`` is a crossing whose
tag has its first flag set. Alignment ends at reset and at a resync's lock
drop in cycle ``t_T + 14``.

An unlocked lane hunts while the link is aligned. A word at the pins in
cycle ``t``, in which the link is aligned, with valid high and the
``S[0]`` position (bit 32) set, starts a candidate frame if no candidate is
in progress on that lane and the phase of ``t`` is not marked bad. The phase
of ``t`` is ``t - t_C``, where ``C`` is the latest crossing that started at
or before ``t``. The candidate is the ten words from ``t`` to ``t+9``. It
passes when every word has valid high, the CRC matches, and its crossing
number ``X`` gives a skew from 0 to 12: ``s = t - t_C`` when ``X`` equals
``C``'s number, ``s = t - t_C + 10`` when ``X`` equals ``C``'s number minus
1 modulo 4096. Any other ``X`` fails. Where ``C`` has the number of the
crossing before it (a marker crossing after a crossing numbered 0), a
candidate with ``X`` equal to that number and ``t - t_C`` from 0 to 2 also
fails, because its frame can belong to either crossing.

A passing candidate locks the lane with skew ``s`` in cycle ``t + 11``. The
lane is then locked in every cycle until a lock drop, and it takes part from
the crossing after the one whose frame it locked on (crossing ``C + 1`` when
``X`` matched ``C``, crossing ``C`` when ``X`` matched ``C - 1``). Its frame
checks start with that crossing's frame.

A candidate that fails on its CRC or on a word with valid low marks its
phase bad, and the lane goes on hunting, so a data word that looks like a
frame start cannot hold the lane at the wrong word. A candidate that fails
only on its crossing number leaves its phase unmarked, because it is a real
frame of a crossing outside the lock window (for example the last crossing
before the orbit marker on a lane with a skew of 10 or more) or of one of two
crossings with the same number. The lane can
start a new candidate with the word right after a failed candidate's last
word. Marks are cleared when all ten phases are marked, when the lane locks,
at a lock drop and at the start of every crossing whose tag has its first
flag set, so a transmission error during the hunt delays a lock by at most
one orbit. A phase marked by a candidate whose last word is in the start
cycle of such a crossing stays marked. A candidate still in progress at a
lock drop is abandoned, and so is one that would lock in the drop cycle.

The link is ready in cycle ``c`` when, in cycle ``c - 1``, it was aligned
and every lane then enabled in ``LANE_EN`` was locked.

Frame checks
~~~~~~~~~~~~

A locked lane expects the frame of crossing ``n`` to start at
``t_n + s``. The frame fails if its word 0 has ``S[0]`` clear (missing
start), if any of its ten words has valid low (valid drop), if its crossing
number differs from ``n``'s (crossing-number slip), or if its CRC does not
match (CRC error). A start flag in any other word is data and is not
checked.

A failing frame is still used as received. Its lane's bit is set in the
lane errors of crossing ``n`` (carried in the record of ``n``), its error
counter increments (saturating at 65535), its sticky error flag is set, and
the lane is masked from crossing ``n+1`` on. A masked lane stays locked and
checked. A frame error is taken to occur in the cycle of the frame's last
word. Writing 1 to the lane's bit in ``LANE_ERR`` clears its flag and its
mask. The clear takes effect at the first word-0 read at least two
cycles after the cycle in which the write completes. It also removes an
error taken after the write and before that word-0 read, which still counts
and is still carried in the record. If a frame error and a clear meet in the
same cycle, the error wins.

Taking part
~~~~~~~~~~~

A lane takes part in crossing ``n`` when, at the read of word 0 of ``n``
(cycle ``t_n + 14``), it is enabled in ``LANE_EN``, locked on the frame of
a crossing before ``n``, and not masked by an error of a crossing before
``n``. A lane
that does not take part delivers zero payloads for all ten words of ``n``:
zero towers on a calorimeter lane and invalid objects on a track or muon
lane. ``LANE_EN`` acts only on taking part and link readiness. A disabled
lane still hunts, locks and is checked.

Calorimeter
-----------

Decode and gain
~~~~~~~~~~~~~~~

Each 8-bit code ``x`` is decoded to linear ET:

.. list-table::
   :header-rows: 1

   * - Code
     - Linear ET
   * - 0 to 63
     - ``x``
   * - 64 to 127
     - ``2x - 64``
   * - 128 to 191
     - ``4x - 320``
   * - 192 to 255
     - ``8x - 1088``

Tower EM ET is ``min(floor(lin_em * em_gain[r] / 64), 1023)`` and tower HAD
ET is ``min(floor(lin_had * had_gain[r] / 64), 1023)``, with the gains of the
tower's ring ``r`` from ``CAL_GAIN``.

Masks
~~~~~

The mask table has a dead bit and a hot bit for every tower. A tower with
either bit set has EM and HAD ET of 0 and is never occupied.

Occupancy and pile-up
~~~~~~~~~~~~~~~~~~~~~

A tower is occupied when it is not masked and ``max(em_code, had_code)``
is greater than ``CAL_OCC_THR``. The occupancy ``occ[r]`` of ring ``r`` is
the number of its 64 towers that are occupied (0 to 64). Its bin is
``min(floor(occ[r] / 4), 15)``. The pile-up table gives, for each ring and
bin, an EM value and a HAD value. They are subtracted from the EM and HAD ET
of every tower of the ring, clamped at 0:

``em = max(em_gain_masked - pu_em[r][bin], 0)`` and likewise for HAD.

The towers after subtraction are the towers used by every later stage.

E/gamma clusters
----------------

Let ``e(r,c)`` and ``h(r,c)`` be the tower EM and HAD ET. Towers with ``r``
outside 0 to 19 read as 0. Columns are taken modulo 64. The towers of one
crossing never see towers of another.

Seeds
~~~~~

Tower ``(r,c)`` is a seed when ``e(r,c) > EGC_SEED_THR`` and

* ``e(r,c) > e`` of each earlier neighbour, ``(r-1,c-1)``, ``(r-1,c)``,
  ``(r-1,c+1)`` and ``(r,c-1)``;
* ``e(r,c) >= e`` of each later neighbour, ``(r,c+1)``, ``(r+1,c-1)``,
  ``(r+1,c)`` and ``(r+1,c+1)``.

Of two equal neighbours only the earlier can be a seed. At the phi seam,
column 63 is earlier than column 0 in the same ring, because column 0's
neighbour ``c-1`` is column 63.

Cluster and cuts
~~~~~~~~~~~~~~~~

The four 2x2 windows that contain the seed are, in order, ``Q0`` with rings
``r, r+1`` and columns ``c, c+1``, ``Q1`` with rings ``r, r+1`` and
columns ``c-1, c``, ``Q2`` with rings ``r-1, r`` and columns ``c, c+1``,
and ``Q3`` with rings ``r-1, r`` and columns ``c-1, c``. The cluster is the
window with the largest EM sum, the first in this order on a tie. Its ET
``E`` is that EM sum (12 bits) and ``H`` is the HAD sum over the same four
towers.

``I`` is the sum of ``e + h`` over the 5x5 towers centred on the seed
(rings ``r-2`` to ``r+2``, columns ``c-2`` to ``c+2``) minus the sum of
``e + h`` over the cluster's four towers.

A seed gives a candidate when ``64 * H <= had_frac * E`` and
``64 * I <= iso_frac * E``, with ``had_frac`` and ``iso_frac`` from
``EGC_CUTS``.

Candidate rows
~~~~~~~~~~~~~~

Row ``k`` of a crossing holds rings ``2k`` and ``2k+1``. Its 32 blocks are
rings ``2k, 2k+1`` by columns ``2j, 2j+1``. A block holds at most one seed.
Candidate ``j`` of row ``k`` is that seed's candidate with ET ``E``, eta
the seed's ring and phi the seed's column, or invalid.

Jets
----

Super-towers
~~~~~~~~~~~~

Super-tower ``ST(i,j)``, ``i`` from 0 to 9 and ``j`` from 0 to 31, is the
sum of ``e + h`` over rings ``2i, 2i+1`` and columns ``2j, 2j+1`` (13 bits).
``ST`` is 0 for ``i`` outside 0 to 9, and ``j`` is taken modulo 32.

Jet positions
~~~~~~~~~~~~~

There are 320 jet positions ``(i,j)``, ``i`` from 0 to 9 and ``j`` from 0
to 31. Each has a central sum ``C`` over the 2x2 super-towers of rows
``i-1, i`` and columns ``j, j+1``, and a window sum ``W`` over the 4x4
super-towers of rows ``i-2`` to ``i+1`` and columns ``j-1`` to ``j+2``.
Windows overhang both eta edges, so every super-tower is central to some
position.

Position ``(i,j)`` is a local maximum when ``C(i,j) > 0``, ``C(i,j)`` is
greater than ``C`` of each earlier neighbour ``(i-1,j-1)``, ``(i-1,j)``,
``(i-1,j+1)``, ``(i,j-1)``, and greater than or equal to ``C`` of each later
neighbour ``(i,j+1)``, ``(i+1,j-1)``, ``(i+1,j)``, ``(i+1,j+1)``. A
neighbour with ``i`` outside 0 to 9 is not compared. Selecting on the
central sum keeps two jets whose windows overlap apart, and ``W`` serves
only as the jet's energy.

Pile-up and threshold
~~~~~~~~~~~~~~~~~~~~~

The area ``A(i)`` is the number of the window's towers inside the grid,
16 times the number of rows ``i-2`` to ``i+1`` inside 0 to 9. The window's
occupancy ``O`` is the sum of ``occ[r]`` over the rings of those rows, and
its bin is ``min(floor(O / 32), 15)``. The pile-up is
``PU = floor(A * density[bin] / 16)``, with ``density`` from
``JET_PU_DENSITY``. The jet ET is ``min(max(W - PU, 0), 65535)``.

A local maximum is a jet when its ET is at least ``JET_THR``.

Jet rows
~~~~~~~~

Jet slot ``m`` of row ``i`` is the jet at ``(i,2m)`` or ``(i,2m+1)``, or
invalid. Two horizontal neighbours are never both jets, so a slot holds at
most one. A jet carries its ET, eta ``i`` and phi ``j``. Its angle is that
of the boundary between columns ``2j+1`` and ``2j+2``:
``(j+1) * 2pi / 32``.

Taus
----

Taus are found on the super-tower grid of the jets. ``ST(i,j)`` is 0 for
``i`` outside 0 to 9, and ``j`` is taken modulo 32, as for the jets.

Tau seeds
~~~~~~~~~

Super-tower ``(i,j)`` is a tau seed when ``ST(i,j) > TAU_SEED_THR`` and

* ``ST(i,j) > ST`` of each earlier neighbour, ``(i-1,j-1)``, ``(i-1,j)``,
  ``(i-1,j+1)`` and ``(i,j-1)``;
* ``ST(i,j) >= ST`` of each later neighbour, ``(i,j+1)``, ``(i+1,j-1)``,
  ``(i+1,j)`` and ``(i+1,j+1)``.

This is the tie rule of the e/gamma seeds. At the phi seam column 31 is
earlier than column 0 in the same row. A neighbour outside the grid reads 0
and is still compared, so a seed in row 0 or row 9 needs only
``ST(i,j) > TAU_SEED_THR`` on that side.

Tau energy and isolation
~~~~~~~~~~~~~~~~~~~~~~~~

The four edge neighbours of a seed are, in order, ``(i-1,j)``, ``(i,j-1)``,
``(i,j+1)`` and ``(i+1,j)``. The tau ET ``T`` is ``ST(i,j)`` plus the
largest of the four (14 bits). On a tie the first in that order is taken,
which changes no output. ``S`` is the sum of ``ST`` over the 3x3
super-towers centred on the seed, and the isolation energy is
``I = S - T``.

Every seed gives a tau. The tau is isolated when
``64 * I <= tau_iso_frac * T``, with ``tau_iso_frac`` from
``TAU_ISO_FRAC``. The result travels with the tau as a flag, and a tau that
is not isolated is still reported.

Tau rows
~~~~~~~~

Two horizontal neighbours are never both seeds. Tau slot ``m`` of row ``i``
is therefore the tau seeded at ``(i,2m)`` or ``(i,2m+1)``, or invalid. A
tau carries its ET ``T``, its isolation flag, eta ``i`` and phi ``j``. A
tau seed and an e/gamma seed can come from the same shower, and both are
reported.

Energy sums
-----------

Tower sums
~~~~~~~~~~

``ETc`` is the sum of ``e + h`` over the 20 rings of column ``c``.
``ET`` is the sum of ``ETc`` over all columns (22 bits). With
``Kc = round(65536 * cos((c + 1/2) * 2pi / 64))`` and
``Sc = round(65536 * sin((c + 1/2) * 2pi / 64))``:

* ``Ex = floor(sum(ETc * Kc) / 65536)``
* ``Ey = floor(sum(ETc * Sc) / 65536)``

Both are signed 23-bit values. The 64 coefficients take 16 magnitudes
(``Kc`` for ``c`` from 0 to 15 is 65457, 64827, 63572, 61705, 59244, 56212,
52639, 48559, 44011, 39040, 33692, 28020, 22078, 15924, 9616, 3216), and
``Sc`` equals ``K(15-c)`` for ``c`` from 0 to 15, with the signs of the
quadrant. ``Ex`` differs from the exact sum by at most
``1 + ET / 131072``.

Jet sums
~~~~~~~~

A jet enters the jet sums when it is valid and its ET is at least
``SUM_HT_JET_THR``. All jets of the crossing's ten jet rows are used, not
only the sorted twelve. ``HT`` is the sum of their ET (24 bits). With
``Jm = round(32768 * cos(m * 2pi / 32))`` and ``m = (j + 1) mod 32``:

* ``HTx = floor(sum(ET * Jm) / 32768)``
* ``HTy = floor(sum(ET * J((m - 8) mod 32)) / 32768)``

Missing energy
~~~~~~~~~~~~~~

With ``sat16`` clamping to -32768 to 32767:

* ``MET2 = sat16(Ex >>> 4)^2 + sat16(Ey >>> 4)^2`` (32 bits)
* ``MHT2 = sat16(HTx >>> 4)^2 + sat16(HTy >>> 4)^2`` (32 bits)

No square root is taken.

Threshold bits
~~~~~~~~~~~~~~

Bit ``t`` is ``ET >= SUM_ET_THR[t]``, bit ``8+t`` is
``HT >= SUM_HT_THR[t]``, bit ``16+t`` is ``MET2 >= SUM_MET2_THR[t]`` and
bit ``24+t`` is ``MHT2 >= SUM_MHT2_THR[t]``, for ``t`` from 0 to 7. Values
are compared as 32-bit unsigned numbers.

Muons
-----

The pT code of a candidate is the number of the four thresholds
``MUO_PT_THR[t]`` that its pT reaches (``pT >= MUO_PT_THR[t]``), 0 to 4.

Each muon lane covers a quarter of phi. Candidate ``x`` of lane ``a`` is a
duplicate when a valid candidate ``y`` of lane ``a+1`` or ``a-1`` (modulo
4) has ``|eta_x - eta_y| <= dup_deta``, a phi distance
``min((phi_x - phi_y) mod 256, (phi_y - phi_x) mod 256) <= dup_dphi``, and
either a larger code, or an equal code and lane ``a-1`` modulo 4. A
duplicate is removed (made invalid). Every decision uses the candidates as
received, so removals do not chain.

The isolation sum of a candidate is the sum of ``ST(a',b')`` of its own
crossing over rows ``a'`` from ``a-1`` to ``a+1`` and columns ``b'`` from
``b-1`` to ``b+1`` (modulo 32), where ``a = floor(eta / 8)`` and
``b = floor(phi / 8)``. Rows outside 0 to 9 add nothing. The candidate is
isolated when the sum is at most ``MUO_ISO_THR``.

Sorting
-------

Four sorted lists are made per crossing: the 12 e/gamma candidates of
largest ET, the 12 jets of largest ET, the 8 muons of largest pT and the 8
taus of largest ET, from valid objects only. Equal keys are ordered by input
order: for e/gamma, jets and taus lower row first, then lower slot; for
muons lower candidate index.
Unused list entries are invalid. This equals a stable sort by descending key
of the valid objects in input order.

Tracks
------

Primary vertex
~~~~~~~~~~~~~~

Each crossing's vertex is found from its own 80 tracks with the settings of
its own bank. The valid tracks whose quality is at least ``vtx_qmin`` fill a
histogram of 32 z bins, each adding ``min(pT, vtx_pt_max)`` to ``H[b]``. The
window sums are ``W[m] = H[m-1] + H[m] + H[m+1]`` for ``m`` from 0 to 31,
with ``H[-1]`` and ``H[32]`` reading 0. The vertex bin ``v`` is the lowest
``m`` with the largest ``W[m]``, and the vertex is found when that largest
sum is above 0. A crossing without a vertex has ``v = 0``.

Note that a single filled bin ``b`` above 0 gives ``v = b - 1``, and that
bin 31 is never the vertex, because ``W[30]`` is never below ``W[31]``.

A track is associated when its crossing has a vertex and ``|b - v|`` is at
most ``vtx_dz``.

Track matching
~~~~~~~~~~~~~~

Each valid entry of the sorted e/gamma list, with ring ``r``, column ``c``
and ET ``E``, is matched against the 80 tracks of its crossing. The cluster
centre is ``eta_c = 4r + 2`` and ``phi_c = 4c + 2`` in quarter units, and
the phi distance of a track is
``dphi(t) = min((phi - phi_c) mod 256, (phi_c - phi) mod 256)``. A track is
in the matching window when it is valid, its quality is at least ``qmin``,
``|eta - eta_c| <= deta``, ``dphi(t) <= dphi``, and it is associated or
``assoc_match`` is 0. The best track has the largest pT among those in the
window. Where several share that pT, one in the isolation set below is
taken when there is one.

* No track in the window: no-track (category 0, a photon).
* ``16 * pT >= ratio_lo * E`` and ``16 * pT <= ratio_hi * E``: good
  (category 1, an electron).
* Otherwise: mismatch (category 2).

Invalid list entries have category 0.

Track isolation
~~~~~~~~~~~~~~~

The isolation set of an entry holds the valid tracks whose quality is at
least ``iso_qmin``, with ``|eta - eta_c| <= iso_deta`` and
``dphi(t) <= iso_dphi``, that are associated or taken with ``assoc_iso`` at
0. Its total is ``T = min(sum of pT, 32767)``. When the best matched track
is in the set, ``S = T - pT`` of that track, and otherwise ``S = T``. The
entry is track-isolated when ``64 * S <= iso_frac * E``. An invalid list
entry is not track-isolated.

Boosted-tree score
------------------

Every crossing gets one score from 16 boosted decision trees evaluated on
the leading objects of its four sorted lists, with the trees of the
crossing's own bank.

Features
~~~~~~~~

There are 64 feature indices. Index ``f = 12L + 3e + q``, for ``f`` from 0
to 47, is quantity ``q`` of entry ``e`` (0 to 3) of sorted list ``L``:

.. list-table::
   :header-rows: 1

   * - List ``L``
     - Indices
     - ``q = 0``
     - ``q = 1``
     - ``q = 2``
   * - 0, e/gamma
     - 0 to 11
     - ET (0 to 4095)
     - ring (0 to 19)
     - column (0 to 63)
   * - 1, jets
     - 12 to 23
     - ET (0 to 65535)
     - eta ``i`` (0 to 9)
     - phi ``j`` (0 to 31)
   * - 2, muons
     - 24 to 35
     - pT (0 to 511)
     - eta, quarter rings (0 to 127)
     - phi, quarter columns (0 to 255)
   * - 3, taus
     - 36 to 47
     - ET (0 to 16383)
     - eta, row (0 to 9)
     - phi, column (0 to 31)

So ET of e/gamma entry 2 is index 6, and phi of tau entry 3 is index 47.
Each feature is the field as the record carries it, zero-extended to 16
bits. The e/gamma entries are those of the sorted list, whatever their track
category. An invalid entry reads 0 in all three of its features, and indices
48 to 63 always read 0.

Trees
~~~~~

Each tree ``t`` (0 to 15) has 15 nodes ``n`` (0 to 14) and 16 leaves ``k``
(0 to 15). Node ``n`` has a 6-bit feature index ``f[n]`` and a 16-bit
unsigned threshold ``thr[n]``, and its decision is

``d[n] = 1`` when ``x[f[n]] >= thr[n]``, and ``d[n] = 0`` otherwise,

so a feature equal to the threshold takes the ``d = 1`` side. Nodes are
numbered level by level: node 0 is the root, and the children of node ``n``
are ``2n+1`` (taken when ``d[n] = 0``) and ``2n+2`` (taken when
``d[n] = 1``). The path visits four nodes ``n0 = 0``, ``n1 = 1 + d[n0]``,
``n2 = 2n1 + 1 + d[n1]`` and ``n3 = 2n2 + 1 + d[n2]``, and reaches leaf

``k = 8 d[n0] + 4 d[n1] + 2 d[n2] + d[n3]`` (equal to ``2n3 + 1 + d[n3] - 15``).

Every tree is evaluated at full depth. A node with threshold 0 always takes
the ``d = 1`` side, because every feature is at least 0, and a node with a
feature index from 48 to 63 and a threshold above 0 always takes the
``d = 0`` side. A tree of depth ``m`` below 4 is therefore written with its
``m`` upper levels as intended, every node of levels ``m`` to 3 at threshold
0, and the value of the leaf reached after ``m`` decisions ``d0`` to
``d(m-1)`` written at ``k = (sum of d_i * 2^(3-i)) + 2^(4-m) - 1``, the
leaf reached when all lower nodes take ``d = 1``. Depth 0 is a constant in
leaf 15.

A leaf holds a signed 12-bit value (-2048 to 2047).

Score
~~~~~

The score is the sum of the 16 leaves that the crossing reaches, one per
tree, as a signed 16-bit value. It lies from -32768 to 32752, so it never
overflows. After reset every node and leaf reads 0, every path reaches leaf
15 and the score is 0.

The score is computed for every crossing, including those with
trigger-enable low. It is used by the score condition and carried in the
record.

Decision
--------

Conditions
~~~~~~~~~~

There are 128 conditions, each a 192-bit word from the condition table.
Bits ``[46:0]`` hold the type and the cuts of an object count condition,
which are also the cuts of the first leg of a pair condition.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``[2:0]``
     - type: 0 false, 1 object count, 2 sum bit, 3 true, 4 pair, 5 score,
       6 and 7 reserved (false)
   * - ``{[52], [4:3]}``
     - list A: 0 e/gamma, 1 jet, 2 muon, 3 none, 4 tau, 5 to 7 reserved
       (none)
   * - ``[20:5]``
     - list A: ET or pT threshold, ``et >= thr``
   * - ``[27:21]``
     - list A: eta minimum, in the object's own units
   * - ``[34:28]``
     - list A: eta maximum
   * - ``[42:35]``
     - list A: selection; e/gamma: bit ``cat`` must be set, bit 3 track
       isolation required; muons: bits ``[3:0]`` minimum quality, bit 4
       isolation required; taus: bit 0 isolation required; jets: unused
   * - ``[46:43]``
     - count: minimum count
   * - ``[7:3]``
     - sum bit: index of the threshold bit
   * - ``[20:5]``
     - score: threshold, signed (two's complement)
   * - ``{[53], [48:47]}``
     - pair: list B, coded as list A
   * - ``[49]``, ``[50]``, ``[51]``
     - pair: delta-eta, delta-phi and M2 window enables
   * - ``[63:56]``
     - pair: list B selection
   * - ``[79:64]``
     - pair: list B threshold
   * - ``[86:80]``
     - pair: list B eta minimum
   * - ``[93:87]``
     - pair: list B eta maximum
   * - ``[103:96]``
     - pair: delta-phi minimum
   * - ``[111:104]``
     - pair: delta-phi maximum
   * - ``[118:112]``
     - pair: delta-eta minimum
   * - ``[125:119]``
     - pair: delta-eta maximum
   * - ``[159:128]``
     - pair: M2 minimum
   * - ``[191:160]``
     - pair: M2 maximum
   * - ``[55:54]``, ``[95:94]``, ``[127:126]``
     - reserved

An object passes the cuts of a list when it is a valid entry of that sorted
list, its ET (pT for muons) is at least the threshold, its eta in its own
units is inside ``[eta minimum, eta maximum]`` and it meets the selection.
Eta is the ring for e/gamma, the jet eta position for jets, the
quarter-ring eta for muons and the super-tower row for taus. A list coded 3
or 5 to 7 has no objects. The sum bit type reads its index from bits
``[7:3]`` and ignores bit 52.

An object count condition is true when the number of objects of the whole
sorted list A that pass list A's cuts is at least the minimum count.

A score condition is true when the crossing's score is at least the signed
threshold in bits ``[20:5]``, compared as signed 16-bit values. It ignores
every other field of the word, so a threshold of -32768 makes it true for
every crossing.

Pair conditions
~~~~~~~~~~~~~~~

A pair condition looks only at the leading four entries (0 to 3) of the
e/gamma, jet and muon lists, 12 objects in all. Taus do not form pairs, so a
pair condition with list A or list B coded 4 (tau) is false. It is true when at least one pair of two
distinct objects passes, one object from the leading four of list A and one
from the leading four of list B. A pair passes when one object passes list
A's cuts, the other passes list B's cuts, and the pair is inside every
enabled window:

* ``deta_min <= deta <= deta_max`` when the delta-eta window is enabled;
* ``dphi_min <= dphi <= dphi_max`` when the delta-phi window is enabled;
* ``M2_min <= M2 <= M2_max`` when the M2 window is enabled.

When lists A and B are the same list, each unordered pair of two different
entries is tested once, and it passes when either assignment of its two
objects to the legs passes the cuts. An invalid entry never forms a pair.

Pair kinematics use common positions in quarter units, a quarter ring
(0.025 in eta, a ring being 0.1) and a quarter column (2pi/256 in phi):

.. list-table::
   :header-rows: 1

   * - Object
     - Eta position ``y``
     - Phi position ``p``
   * - e/gamma at ring ``r``, column ``c``
     - ``4r + 2``
     - ``4c + 2``
   * - jet at eta ``i``, phi ``j``
     - ``8i``
     - ``(8j + 8) mod 256``
   * - muon
     - its eta field
     - its phi field

For a pair of objects 1 and 2, ``deta = |y1 - y2|`` (0 to 127) and
``dphi = min((p1 - p2) mod 256, (p2 - p1) mod 256)`` (0 to 128), so a pair
across columns 63 and 0 is close in phi. The mass squared is

``M2 = min(floor(E1 * E2 * (CH[deta] - CS[dphi]) / 512), 2^32 - 1)``

where ``E`` is the ET of an e/gamma candidate or a jet and the pT of a
muon, and the two constant tables are

* ``CH[d] = round(1024 * cosh(0.025 * d))`` for ``d`` from 0 to 127
  (1024 to 12272);
* ``CS[q] = round(1024 * cos(2pi * q / 256))`` for ``q`` from 0 to 128, a
  signed value (1024 to -1024).

Rounding is to the nearest integer, halves away from zero.
``CH[deta] - CS[dphi]`` is never negative. Because each table entry is within
0.5 of its exact value, an unsaturated ``M2`` differs from the exact
``2 * E1 * E2 * (cosh(0.025 * deta) - cos(2pi * dphi / 256))`` by at most
``E1 * E2 / 512 + 1``.

Algorithms
~~~~~~~~~~

Each of the 64 algorithms selects four condition bits ``c0`` to ``c3`` and a
veto bit ``v`` by their indices, and its truth table gives the preliminary
accept at bit ``{v, c3, c2, c1, c0}``. For a crossing with trigger-enable
low every preliminary accept is 0.

The prescaler of each algorithm has a 24-bit factor ``P`` (16 integer and 8
fraction bits) and an accumulator ``acc``, 0 after reset and after
``CTRL.PS_CLEAR``. On each preliminary accept, ``acc = acc + 256``; if then
``acc >= P`` the accept passes and ``acc = acc - P``. ``P`` from 1 to 255
acts as 256. ``P = 0`` never passes and leaves ``acc`` unchanged. After
``N`` preliminary accepts with a constant ``P >= 256`` exactly
``floor(N * 256 / P)`` have passed.

The algorithm bit after prescale and mask is the passed accept ANDed with
the algorithm's bit in ``GDL_MASK``. All algorithms are masked after reset.
The final OR is the OR of the 64 bits.

Accept
~~~~~~

Crossing ``n`` is accepted when its final OR is 1 and it is not vetoed. It
is vetoed when

* ``daq_busy_i`` is high in cycle ``t_n + L - 1``;
* six or more records are held in cycle ``t_n + L - 1``, a record being
  held from the cycle after its accept's L1A up to and including the cycle
  in which its last beat is transferred;
* a trigger rule would be broken.

Rule ``r`` with window ``w`` from 1 to 511 and count ``k`` vetoes an accept
when ``k`` or more accepts were issued in crossings ``n-w+1`` to ``n-1``. A
window of 0 turns the rule off. Vetoed crossings with final OR 1 and
trigger-enable high are counted in ``DEAD_CNT``. Accepts are counted in
``EVENT_CNT``.

Rate counters
~~~~~~~~~~~~~

Every algorithm ``a`` has two 32-bit rate counters. ``RATE_PRE[a]`` counts
the crossings in which its preliminary accept is 1, and ``RATE_POST[a]``
counts the crossings in which that accept passes its prescaler. Both count
before the mask, the trigger rules and the busy vetoes, so a masked
algorithm is still counted. Because the preliminary accept is 0 when
trigger-enable is low, such crossings are never counted. A crossing is
counted when its L1A is issued, and the counters wrap modulo 2^32, so
software takes rates from the difference of two reads.

The counters are held in RAM, cleared by hardware after reset like the
tables, and read through APB at ``0x8000`` (see Tables). A read whose setup
phase is in cycle ``s`` returns the count over every crossing whose L1A was
issued before cycle ``s`` and after the latest clear, and over no later
crossing. The read waits (``pready_o`` low) until that value is available,
and for the clear after reset, and completes at most 32 cycles after its
setup phase in either case. The counters are read-only, and they can be read while a swap is
pending.

Readout
-------

Every accepted crossing yields one record of 29 beats on the AXI4-Stream
master, in the order of the accepts. ``m_axis_tlast_o`` is high on beat 28
only. There is no ``tkeep`` or ``tstrb``. Once ``m_axis_tvalid_o`` is high it
stays high with stable data until the beat is transferred.

With ``m_axis_tready_i`` high and records waiting, while no more than one
crossing in three is accepted, ``m_axis_tvalid_o`` is low in at most one
cycle per record, so a full derandomizer sends one record every three
crossings. A record is waiting when it is held at the first beat of the
record before it. While more than one crossing in three is accepted,
records leave more slowly.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - ``[63:32]``
     - event number, ``EVENT_CNT`` before this accept
   * - 0
     - ``[31:12]``
     - orbit counter, low 20 bits
   * - 0
     - ``[11:0]``
     - crossing number
   * - 1
     - ``[63:0]``
     - algorithm bits before prescale
   * - 2
     - ``[63:0]``
     - algorithm bits after prescale and mask
   * - 3
     - ``[63:32]``
     - sum threshold bits
   * - 3
     - ``[31]``, ``[30]``
     - bank, first-in-orbit
   * - 3
     - ``[29]``, ``[28:24]``
     - vertex found, vertex bin
   * - 3
     - ``[11:0]``
     - lane errors of lanes 64 to 75
   * - 4
     - ``[63:0]``
     - lane errors of lanes 0 to 63
   * - 5 to 10
     - 
     - sorted e/gamma, entry ``2b`` in ``[31:0]`` and ``2b+1`` in
       ``[63:32]`` of beat ``5+b``
   * - 11 to 16
     - 
     - sorted jets, the same way
   * - 17 to 20
     - 
     - sorted muons, the same way
   * - 21
     - ``[63:32]``, ``[31:0]``
     - HT, ET
   * - 22
     - ``[63:32]``, ``[31:0]``
     - Ey, Ex, sign-extended
   * - 23
     - ``[63:32]``, ``[31:0]``
     - MHT2, MET2
   * - 24 to 27
     - 
     - sorted taus, entry ``2b`` in ``[31:0]`` and ``2b+1`` in
       ``[63:32]`` of beat ``24+b``
   * - 28
     - ``[15:0]``
     - boosted-tree score, signed

Unused bits are 0. Object words:

.. list-table::
   :header-rows: 1

   * - Object
     - Layout
   * - e/gamma
     - ``[31]`` valid, ``[30:29]`` category, ``[28:24]`` ring, ``[23:18]``
       column, ``[17]`` track-isolated, ``[11:0]`` ET
   * - jet
     - ``[31]`` valid, ``[28:25]`` eta, ``[24:20]`` phi, ``[15:0]`` ET
   * - muon
     - ``[31]`` valid, ``[30]`` isolated, ``[29]`` charge, ``[28:25]``
       quality, ``[24:18]`` eta, ``[17:10]`` phi, ``[8:0]`` pT
   * - tau
     - ``[31]`` valid, ``[30]`` isolated, ``[28:25]`` eta (row),
       ``[24:20]`` phi (column), ``[13:0]`` ET

An invalid entry is written as 0.

Spy and playback
----------------

The spy and playback buffer sits at the aligned read of the lane buffers,
where word ``k`` of every lane is read in the same cycle (Lane buffer and
read schedule). It holds 128 rows. A row is one cycle of that read: the
35-bit word of each of the 76 lanes. A run covers 1 to 12 consecutive
crossings of ten rows each. For every crossing of a run the buffer also
holds one status bit per lane, set when the lane took part in the crossing
(Taking part).

Each lane has a mode. A spy lane writes its words and its status into the
buffer. A playback lane replaces the payloads read from its lane buffer by
the payloads held in the buffer, and takes part in the crossing exactly when
the held status bit is set. Its receiver goes on checking the real frames:
lock, frame checks, lane errors, error counts, flags and masks behave as
without playback, and the record's lane errors are those of the real
frames. A lane captured as masked, disabled or unlocked therefore plays back
as not taking part, with zero payloads.

Buffer layout
~~~~~~~~~~~~~

Crossing ``i`` of a run (``i`` from 0) uses rows ``10i`` to ``10i+9`` and
status entry ``i``. Row ``10i+k`` holds word ``k`` of every lane, as read
in cycle ``t_n + 14 + k`` for the run's crossing ``n``. Rows 120 to 127 and
the entries past the run's count are left as they were.

A spy lane writes the 35-bit word read from its lane buffer, payload and
side bits, whether or not the lane takes part. For a locked lane this is
word ``k`` of the frame of crossing ``n`` as received. A lane that is not
locked is read at the skew shown in its ``LANE_STAT``. A playback lane
writes back the word it played, so its rows and its status bit are
unchanged by the run. Its side bits are stored and written back but never
used.

Control
~~~~~~~

Software writes the start crossing number (``SPY_START``), the crossing
count (``SPY_COUNT``, 1 to 12) and the lane modes (``SPY_MODE0..2``, 1 for
playback), and then arms the buffer by writing ARM to ``SPY_CTRL``. These
registers cannot be written while the buffer is armed or running, so the
values at arming hold for the whole run.

Let the ARM write complete in cycle ``c``. The run's orbit begins at the
first crossing ``M`` that starts at or after ``c + 2`` and at which an orbit
marker is applied. The run starts with the first crossing from ``M`` on
whose number equals ``SPY_START`` (``M`` itself when ``SPY_START`` is 0),
and takes ``SPY_COUNT`` consecutive crossings. If another marker is applied
before that crossing, the start number was beyond the orbit: the buffer
stays armed, sets MISSED in ``SPY_STATUS`` and starts no run. A marker or a
resync during a run does not stop it.

The buffer's crossing boundary is the read of word 0, in cycle ``t_n + 14``
for crossing ``n``. Every change of state happens at a boundary, except
arming:

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Next state
   * - idle or done
     - ARM write completes in cycle ``c``
     - armed from cycle ``c + 1``; ORBIT, MISSED and the crossing count in
       ``SPY_STATUS`` are cleared
   * - armed
     - boundary of the run's first crossing
     - running
   * - armed
     - boundary of marker crossing ``M`` (the run's orbit begins)
     - armed, ORBIT set
   * - armed, ORBIT set
     - boundary of a later marker crossing before the start
     - armed, MISSED set
   * - running
     - boundary of the crossing after the run's last
     - done
   * - armed or running
     - first boundary at or after ``c + 2``, after a DISARM write that
       completes in cycle ``c``
     - idle
   * - any
     - reset
     - idle

The crossings taken count in ``SPY_STATUS`` goes up by one at the boundary
of each crossing taken. A crossing whose boundary is the one at which a
disarm takes effect is not part of the run, so every crossing taken is
whole in the buffer. A disarm that takes effect at the boundary after the
run's last crossing leaves the buffer idle rather than done, and a DISARM
whose boundary would come after the run has ended has no effect. A disarm
leaves ORBIT, MISSED and the taken count as they were. A disarm
that takes effect at the boundary at which the run would start leaves the
buffer idle. An access sees the state as of its setup phase, and a change
at a boundary in cycle ``b`` is seen by an access whose setup phase is in
cycle ``b`` or later.

While the buffer is armed or running, these accesses end with ``pslverr_o`` and have no effect: a write
to ``SPY_START``, ``SPY_COUNT``, ``SPY_MODE0..2`` or ``SPY_ROW``, a write
to ``SPY_CTRL`` with ARM set, and every read or write of the buffer window.
A DISARM write is always accepted, and in idle or done it has no effect.
Register reads are always accepted. A write to ``SPY_CTRL`` with both ARM
and DISARM set, an ARM write while the buffer is being cleared after reset,
and a ``SPY_COUNT`` write that leaves ``[3:0]`` outside 1 to 12 also end
with ``pslverr_o`` and have no effect.

A resync leaves the state and the run alone. After its lock drop a spy lane
is captured as not taking part, and a playback lane goes on playing its held
status. A swap leaves the state and the run alone, and the crossings from
the swap's marker crossing on use the new bank. The marker of a swap is an
orbit marker like any other. Reset returns the buffer to idle and clears it
(Spy buffer window).

Playback
~~~~~~~~

When every lane plays back, a played-back crossing gives the same trigger
vector and the same algorithm bits before prescale as the captured crossing,
provided both use the same bank. The algorithm bits after prescale and the
L1A can differ, because the prescaler phases, the trigger rules' history and
the busy state are those of the playback time. The record of a played-back
crossing carries the crossing number, orbit, event number and lane errors of
the playback time, and leaves the block at its own time. A crossing with
trigger-enable low is a reject in both runs.

Registers
---------

Registers are 32 bits wide at word addresses. Register accesses complete
with no wait state. Writes honour ``pstrb_i`` byte by byte. Reserved bits
read as 0 and ignore writes.

An access ends with ``pslverr_o`` high, and has no effect, when its address
is unmapped, when it writes a read-only register or the active bank window,
when it writes a table with ``pstrb_i`` other than 0xF, when it writes
the shadow bank or reads or writes a table while a swap is pending, or
when the spy and playback rules refuse it (Spy and playback).

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x45554C31
     - block identifier
   * - 0x0004
     - ``CTRL``
     - WO
     - 0
     - ``[0]`` SWAP, ``[1]`` PS_CLEAR, ``[2]`` CNT_CLEAR; write 1 to act;
       reads 0
   * - 0x0008
     - ``STATUS``
     - RO
     - 
     - ``[0]`` active bank, ``[1]`` swap pending, ``[2]`` tables or rate
       counters clearing,
       ``[3]`` trigger-enable of the crossing most recently started,
       ``[4]`` link ready,
       ``[5]`` derandomizer busy (six or more records held), ``[11:8]``
       records held
   * - 0x000C
     - ``EVENTS``
     - RW1C
     - 0
     - ``[0]`` MARKER_OFF, ``[1]`` RESYNC_OFF, ``[2]`` STROBE_ERR. A clear
       completing in cycle ``c`` clears the events of cycles up to ``c - 2``.
       An event in ``c - 1`` or later stays set.
   * - 0x0010
     - ``XING``
     - RO
     - 0
     - ``[11:0]`` number of the crossing most recently started
   * - 0x0014
     - ``ORBIT``
     - RO
     - 0
     - orbit counter
   * - 0x0018
     - ``EVENT_CNT``
     - RO
     - 0
     - accepts since reset or CNT_CLEAR
   * - 0x001C
     - ``DEAD_CNT``
     - RO
     - 0
     - vetoed accepts since reset or CNT_CLEAR
   * - 0x0020, 0x0024, 0x0028
     - ``LANE_EN0..2``
     - RW
     - all ones
     - lanes 0-31, 32-63, 64-75
   * - 0x0030, 0x0034, 0x0038
     - ``LANE_LOCK0..2``
     - RO
     - 0
     - lane locked
   * - 0x0040, 0x0044, 0x0048
     - ``LANE_ERR0..2``
     - RW1C
     - 0
     - sticky lane error; writing 1 also unmasks
   * - 0x0050, 0x0054, 0x0058
     - ``LANE_MASK0..2``
     - RO
     - 0
     - lane masked by an error
   * - 0x0100 + 4l
     - ``LANE_STAT[l]``
     - RO
     - 0
     - ``[3:0]`` skew of the latest lock, kept after a lock drop (0 before
       the first lock), ``[4]`` locked, ``[5]`` masked, ``[6]`` error,
       ``[31:16]`` error count
   * - 0x0300
     - ``SPY_CTRL``
     - WO
     - 0
     - ``[0]`` ARM, ``[1]`` DISARM; write 1 to act; reads 0
   * - 0x0304
     - ``SPY_STATUS``
     - RO
     - 0
     - ``[1:0]`` state (0 idle, 1 armed, 2 running, 3 done), ``[2]``
       ORBIT, ``[3]`` MISSED, ``[4]`` buffer clearing, ``[11:8]``
       crossings taken by the latest run
   * - 0x0308
     - ``SPY_START``
     - RW
     - 0
     - ``[11:0]`` start crossing number
   * - 0x030C
     - ``SPY_COUNT``
     - RW
     - 12
     - ``[3:0]`` crossing count, 1 to 12
   * - 0x0310, 0x0314, 0x0318
     - ``SPY_MODE0..2``
     - RW
     - 0
     - lane in playback, lanes 0-31, 32-63, 64-75
   * - 0x031C
     - ``SPY_ROW``
     - RW
     - 0
     - ``[6:0]`` buffer row shown in the window

A register read whose setup phase is in cycle ``s`` returns the state of a
cycle fixed relative to ``s``. ``XING``, ``ORBIT`` and ``STATUS`` bits 0 and
3 show the crossing most recently started in cycle ``s - 1`` or earlier. The
other ``STATUS`` bits show their state in cycle ``s``. ``EVENTS`` shows the
events of cycles up to ``s - 2``. ``EVENT_CNT`` and ``DEAD_CNT`` count the
L1As issued before cycle ``s``, except that a read set up in cycle ``c + 1``
after a CNT_CLEAR write that completes in cycle ``c`` still returns the
count before the clear. ``LANE_LOCK``, ``LANE_ERR``, ``LANE_MASK`` and
``LANE_STAT`` show the locks, skews, lock drops, lane error clears and count
clears of cycles up to ``s``, and the frame errors taken up to cycle
``s - 3``. Where a frame error taken in cycle ``r`` wins over a clear at the
word-0 read in ``r``, reads set up in ``r`` and ``r + 1`` show the lane's
flag and mask clear, and a read set up in ``r + 2`` shows them as they stood
before the clear.

CNT_CLEAR clears ``EVENT_CNT``, ``DEAD_CNT`` and the lane error counts.
Let the CTRL write complete in cycle ``c``. CNT_CLEAR acts at a crossing
boundary of the decision stream: ``EVENT_CNT``, ``DEAD_CNT`` and the rate
counters count exactly the crossings whose L1A is issued in cycle ``c + 2``
or later, and crossings decided earlier are cleared with the old counts.
The record's event number follows ``EVENT_CNT``. The lane error counts are
cleared in cycle ``c + 2``, so a frame error taken in that cycle or later
counts after the clear. PS_CLEAR also acts at a crossing boundary: every
prescaler accumulator is 0 before the prescale step of the first crossing
whose L1A is issued in cycle ``c + 14`` or later, and every earlier crossing
uses and updates the accumulators as if there were no clear. Both hold with
decisions in flight. A write to
``LANE_EN`` takes effect at the first word-0 read at least two cycles after
the write completes. A SWAP write that completes in cycle ``c`` takes effect at the
first crossing start at or after ``c + 2`` at which a marker is applied.
A ``LANE_EN`` write acts on link readiness from cycle ``c + 1``.

Configuration banks
~~~~~~~~~~~~~~~~~~~

Every configuration register and table exists in banks A (0) and B (1).
Each crossing uses the bank in its tag, at every stage. Bank A is active
after reset. The shadow bank window at 0x1000 reads and writes the bank that
is not active. The active bank window at 0x2000 reads the active bank. The
offsets are the same in both windows.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x000
     - ``CAL_OCC_THR``
     - 4
     - ``[7:0]`` occupancy threshold on codes
   * - 0x004 + 4r
     - ``CAL_GAIN[r]``, r 0..19
     - 0x4040
     - ``[7:0]`` EM gain, ``[15:8]`` HAD gain, 64 is unity
   * - 0x060
     - ``EGC_SEED_THR``
     - 8
     - ``[9:0]`` seed threshold
   * - 0x064
     - ``EGC_CUTS``
     - 0x1008
     - ``[7:0]`` had_frac, ``[15:8]`` iso_frac, in 1/64
   * - 0x080
     - ``JET_THR``
     - 16
     - ``[15:0]`` jet threshold
   * - 0x084 + 4q
     - ``JET_PU_DENSITY[q]``, q 0..3
     - 0
     - density of bins ``4q`` to ``4q+3``, bin ``4q+b`` in ``[8b+7:8b]``
   * - 0x0A0
     - ``SUM_HT_JET_THR``
     - 16
     - ``[15:0]`` jet threshold for HT
   * - 0x0C0 + 4t
     - ``SUM_ET_THR[t]``
     - 0xFFFFFFFF
     - ET threshold
   * - 0x0E0 + 4t
     - ``SUM_HT_THR[t]``
     - 0xFFFFFFFF
     - HT threshold
   * - 0x100 + 4t
     - ``SUM_MET2_THR[t]``
     - 0xFFFFFFFF
     - MET squared threshold
   * - 0x120 + 4t
     - ``SUM_MHT2_THR[t]``
     - 0xFFFFFFFF
     - MHT squared threshold
   * - 0x140
     - ``TRK_WINDOW``
     - 0x0404
     - ``[6:0]`` deta, ``[15:8]`` dphi, ``[17:16]`` qmin
   * - 0x144
     - ``TRK_RATIO``
     - 0x2008
     - ``[7:0]`` ratio_lo, ``[15:8]`` ratio_hi, in 1/16
   * - 0x148
     - ``TRK_VTX``
     - 0x020003FF
     - ``[9:0]`` vtx_pt_max, ``[17:16]`` vtx_qmin, ``[28:24]`` vtx_dz,
       ``[30]`` assoc_match, ``[31]`` assoc_iso
   * - 0x14C
     - ``TRK_ISO``
     - 0x10000808
     - ``[6:0]`` iso_deta, ``[15:8]`` iso_dphi, ``[17:16]`` iso_qmin,
       ``[31:24]`` iso_frac, in 1/64
   * - 0x160 + 4t
     - ``MUO_PT_THR[t]``, t 0..3
     - 0x1FF
     - ``[8:0]`` pT threshold
   * - 0x170
     - ``MUO_DUP``
     - 0x0202
     - ``[6:0]`` dup_deta, ``[15:8]`` dup_dphi
   * - 0x174
     - ``MUO_ISO_THR``
     - 64
     - ``[15:0]`` isolation threshold
   * - 0x180, 0x184
     - ``GDL_MASK0..1``
     - 0
     - algorithms 0-31, 32-63
   * - 0x1A0 + 4r
     - ``TCS_RULE[r]``, r 0..3
     - 0
     - ``[8:0]`` window ``w``, ``[23:16]`` count ``k``
   * - 0x1C0
     - ``TAU_SEED_THR``
     - 16
     - ``[12:0]`` tau seed threshold
   * - 0x1C4
     - ``TAU_ISO_FRAC``
     - 16
     - ``[7:0]`` tau_iso_frac, in 1/64

Tables
~~~~~~

Tables are reached in the shadow bank only. Every table is cleared to 0 in
both banks by hardware after reset. A table access waits (``pready_o``
low) until the clear is done. Each access completes within 32 cycles of its
setup phase, including one made in the first cycle after reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Table
     - Words
     - Layout
   * - 0x4000 + 4w
     - ``CAL_MASK``
     - 80
     - word ``w = 8k + q`` covers row ``k``, columns ``8q`` to ``8q+7``;
       column ``8q+i`` ring ``2k+p`` has its dead bit at ``4i + 2p`` and
       its hot bit at ``4i + 2p + 1``
   * - 0x4800 + 4w
     - ``CAL_PU``
     - 320
     - word ``w = 16r + bin``: ``[7:0]`` EM value, ``[15:8]`` HAD value
   * - 0x6000 + 4w
     - ``GDL_COND``
     - 1024
     - condition ``i``: bits ``[32j+31:32j]`` at ``w = 8i + j`` for ``j``
       from 0 to 5; words with ``j`` of 6 and 7 are reserved, read as 0 and ignore writes
   * - 0x7000 + 4w
     - ``GDL_ALGO``
     - 256
     - algorithm ``a`` at ``w = 4a + j``: ``j=0``: ``[6:0]`` c0,
       ``[14:8]`` c1, ``[22:16]`` c2, ``[30:24]`` c3; ``j=1``: ``[6:0]``
       veto; ``j=2``: truth table; ``j=3``: ``[23:0]`` prescale ``P``
   * - 0x7400 + 4w
     - ``BDT_NODE``
     - 256
     - node ``n`` of tree ``t`` at ``w = 16t + n``: ``[15:0]`` threshold,
       ``[21:16]`` feature index, ``[31:22]`` read as 0; words with
       ``n = 15`` are reserved, read as 0 and ignore writes
   * - 0x7800 + 4w
     - ``BDT_LEAF``
     - 256
     - leaf ``k`` of tree ``t`` at ``w = 16t + k``: ``[11:0]`` value, two's
       complement; bits ``[31:12]`` read as 0

The rate counters are not configuration, so they have no banks. They sit
outside the bank windows and are read-only:

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Words
     - Layout
   * - 0x8000 + 4w
     - ``RATE``
     - 128
     - ``RATE_PRE[a]`` at ``w = 2a``, ``RATE_POST[a]`` at ``w = 2a + 1``

Spy buffer window
~~~~~~~~~~~~~~~~~

The spy and playback buffer is reached through a window at 0x9000 that
shows the row selected by ``SPY_ROW``, and the status entries at 0x9400.
Both are cleared to 0 by hardware after reset, in the 128 cycles after the
internal reset ends, and the clear does not hold trigger-enable low. An
access waits
(``pready_o`` low) until the clear is done, and completes within 140 cycles
of its setup phase, including one made in the first cycle after reset, and
within 8 cycles once the clear is done. Writes must have ``pstrb_i`` of 0xF,
and a write with other strobes ends with ``pslverr_o`` and has no effect.
The window is refused while the buffer is armed or running (Spy and
playback).

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Words
     - Layout
   * - 0x9000 + 8l
     - ``SPY_WORD[l]``
     - 76
     - payload ``[31:0]`` of lane ``l`` in the selected row
   * - 0x9004 + 8l
     - ``SPY_SIDE[l]``
     - 76
     - ``[2:0]`` side bits ``[34:32]`` of lane ``l`` in the selected row;
       bits ``[31:3]`` read as 0
   * - 0x9400 + 16i + 4j
     - ``SPY_PART[i]``
     - 48
     - status entry ``i`` (0 to 11), lanes ``32j`` to ``32j+31`` for ``j``
       from 0 to 2; lanes past 75 and words with ``j = 3`` read as 0 and
       ignore writes

Every other address from 0x9000 to 0x9FFF is unmapped.

Swap
~~~~

Writing 1 to ``CTRL.SWAP`` requests a swap and sets ``STATUS`` swap
pending. The crossing that starts at the next orbit marker (crossing ``M``),
and every later one, uses the other bank. Once the last crossing with the
old bank has made its decision, the new active bank is copied into the
shadow bank, so that software changes only what differs. The shadow
registers hold the copy from cycle ``t_M + 98``, so a shadow read set up in
that cycle or later returns it. The tables follow, and swap pending is low
from cycle ``t_M + 119``. A shadow write or a table access set up while the swap
is pending ends with ``pslverr_o``, and a further SWAP write that completes
while the swap is pending is ignored.

Reset
-----

``rst_ni`` resets the whole block, which has one clock domain. While the
internal reset is asserted, ``pready_o``, ``m_axis_tvalid_o`` and
``l1a_valid_o`` are low and lane inputs are ignored. Every control register
is reset, and nothing depends on RAM contents at power-up. The first
crossing starts at the first strobe after reset. An APB access, a stream
transfer or a lane word in the first cycle after the internal reset ends is
handled normally.

Requests that meet
------------------

* APB against the pipeline on a table: the pipeline reads the active bank
  and APB reaches the shadow bank. An access to ``GDL_COND``, ``GDL_ALGO``,
  ``BDT_NODE`` or ``BDT_LEAF`` can wait for the pipeline's reads of the
  crossing, and still completes within the 32 cycles stated under Tables.
* A swap against a write: writes during a pending swap end in an error, so
  they cannot race the copy.
* A lane error clear against a new error on the same lane: the error wins.
* A counter read against its increment: a register read returns the value
  before, and a rate counter read returns the count over the crossings
  whose L1A was issued before its setup phase.
* CNT_CLEAR or PS_CLEAR against decisions in flight: each acts at the
  crossing boundary given under Global registers.
* A marker and a resync applied at the same crossing: both apply, and the
  marker does not end the resync's guard.
* A table write in the first cycle after reset: it waits for the clear and
  then lands.
* APB against a spy run: the buffer window and the control writes are
  refused while the buffer is armed or running, so APB never meets a run in
  the buffer. A DISARM write against a run's start or its crossings: it
  takes effect at a crossing boundary, and the crossings already taken stay
  whole.
