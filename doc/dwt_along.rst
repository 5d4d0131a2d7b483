Along-track stage
=================

The along-track stage (``lmj_dwt_along``) lifts across the Y = 32 >> (l-1)
lines of a stripe, separately for every band and pixel, and is the last step
of each transform level. A line at level l is a sequence of NB x W positions,
with NB = B >> (l-1) band-lines and W = 512 >> (l-1) pixels, in the order in
which the cross-track stage emits it. The stage counts positions and never
reorders them, so every line of a stripe must arrive in the same order. The
band and pixel fields of a beat are passed on unchanged and are used only to
recognize the LLL positions.

Both filters of the algorithm chapter are built: the 5/3 lifting and the
fixed-point 9/7 lifting. The stage takes one beat per clock and keeps
``in_ready_o`` high while both outputs are taken. The high and low rows of a
line pair leave together on the pair port. At levels 1 and 2 the low row of
an LLL position goes to the next level instead, and the pair carries only its
high row.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port or parameter
     - Direction
     - Description
   * - Cfg
     - parameter
     - ``lmj_pkg::cfg_t``, geometry and record slots
   * - Level
     - parameter
     - transform level, 1 to 3
   * - clk_i, rst_ni
     - in
     - clock, active-low asynchronous reset
   * - records_i
     - in
     - stripe record table, band count and filter read at ``records_i[tag]``
   * - in_valid_i, in_ready_o, in_i
     - in
     - ``dwt_beat_t`` from the cross-track stage of the same level
   * - pair_valid_o, pair_ready_i, pair_o
     - out
     - ``dwt_pair_t`` to the cube writer
   * - next_valid_o, next_ready_i, next_o
     - out
     - LLL ``dwt_beat_t`` to the next level, levels 1 and 2 only
   * - idle_o
     - out
     - no data of any stripe is held, registered
   * - ecc_o
     - out
     - ``ecc_event_t`` of the line stores, registered

The band count and the filter are read from the stripe record on the first
beat of a stripe. The band count sets the line length NB x W. The filter is
kept for the rest of the stripe and travels with every beat through the
pipeline, so the last pairs of one stripe and the first lines of the next can
use different filters and band counts.

The stage is split into ``lmj_dwt_along`` (counters, flags, store ports,
write queue, output queues) and ``lmj_dwt_along_datapath`` (old values out of
the stores, the two ``lmj_lift`` steps and ``lmj_lift_scale``).

5/3 schedule
------------

Line 2m of a stripe is the even sample x[2m] and line 2m+1 the odd sample
x[2m+1] of every position. The outputs of line pair m are H[m] and L[m] in
the notation of the algorithm chapter. H[m] needs x[2m+2], so pair m is
computed while line 2m+2 arrives. The last pair uses the mirrored even
neighbour x[Y] = x[Y-2] and is computed while line Y-1 arrives, so a 5/3
stripe is complete one pipeline depth after its last beat.

.. list-table::
   :header-rows: 1

   * - Line arriving
     - Reads
     - Computes
     - Writes
     - Emits
   * - 0
     - none
     - none
     - even store x[0]
     - none
   * - 2m+1, below Y-1
     - none
     - none
     - odd store x[2m+1]
     - none
   * - 2
     - even, odd
     - H[0], L[0] with H[-1] = H[0]
     - even store x[2], detail store H[0]
     - pair 0
   * - 2m, 4 to Y-2
     - even, odd, detail
     - H[m-1], L[m-1]
     - even store x[2m], detail store H[m-1]
     - pair m-1
   * - Y-1
     - even, detail
     - H[Y/2-1] = x[Y-1] - x[Y-2], L[Y/2-1]
     - none
     - pair Y/2-1

9/7 schedule
------------

The first lifting step (``lmj_lift`` with Step 0) gives D1[i] and S1[i] as
soon as x[2i+2] arrives. The second step (Step 1) needs S1[i+1], so D2[i] and
S2[i] follow two lines later, and ``lmj_lift_scale`` turns them into H[i] and
L[i] in the same pass. Pair m therefore leaves while line 2m+4 arrives, and
lines 0 to 3 of a stripe emit nothing.

At line Y-1 both the last full pair Y/2-2 and the mirrored last pair Y/2-1
become computable, which is four rows for one line. Pair Y/2-2 leaves at once.
For pair Y/2-1 the stage writes D1[Y/2-1], S1[Y/2-1] and D2[Y/2-2] to their
stores as on any other lifting line, and the band and pixel of each position
to the position store. These are the tail of the stripe. After the last beat
the tail is read back one position a clock, passed through the second step
with S1[Y/2] = S1[Y/2-1] and through the scaling, and sent as pair Y/2-1.
The tail needs no input, so a stripe followed by nothing drains by itself.

.. list-table::
   :header-rows: 1

   * - Line arriving
     - Reads
     - Computes
     - Writes
     - Emits
   * - 0
     - none
     - none
     - even store x[0]
     - none
   * - 2m+1, below Y-1
     - none
     - none
     - odd store x[2m+1]
     - none
   * - 2
     - even, odd
     - D1[0], S1[0] with D1[-1] = D1[0]
     - even x[2], detail D1[0], smooth S1[0]
     - none
   * - 4
     - even, odd, detail, smooth
     - D1[1], S1[1], then D2[0], S2[0] with D2[-1] = D2[0]
     - even x[4], detail D1[1], smooth S1[1], second detail D2[0]
     - pair 0
   * - 2m, 6 to Y-2
     - even, odd, detail, smooth, second detail
     - D1[m-1], S1[m-1], then D2[m-2], S2[m-2]
     - even x[2m], detail D1[m-1], smooth S1[m-1], second detail D2[m-2]
     - pair m-2
   * - Y-1
     - even, detail, smooth, second detail
     - D1[Y/2-1] with x[Y] = x[Y-2], S1[Y/2-1], then D2[Y/2-2], S2[Y/2-2]
     - detail D1[Y/2-1], smooth S1[Y/2-1], second detail D2[Y/2-2], position
     - pair Y/2-2
   * - tail, after Y-1
     - detail, smooth, second detail, position
     - D2[Y/2-1] with S1[Y/2] = S1[Y/2-1], S2[Y/2-1]
     - none
     - pair Y/2-1

Stripe after a 9/7 stripe
-------------------------

The tail starts in the clock after the last beat of a whole 9/7 stripe and
sends one pair a clock while both output queues have room. The next stripe is
taken at the full rate meanwhile, because its lines 0 and 1 emit nothing and
touch only the even and odd stores. Its first beat of line 2, and any marker,
wait until the last tail position has been issued, because line 2 writes the
detail and smooth stores that the tail still reads and its output must follow
the tail.

With P positions per line in the 9/7 stripe, P' in the stripe that follows
and every output taken, ``in_ready_o`` is low for max(0, P - 2P') clocks
before line 2 of the second stripe. There is no wait when the second stripe
has at least half as many bands as the first, so consecutive 9/7 stripes of
one job run at one beat per clock without a gap.

Outputs
-------

Every position of a line pair gives one pair beat. ``hi_valid`` is always
set, with the high coefficient at Mallat line Y/2 + m. ``lo_valid`` is set
with the low coefficient at line m, except at levels 1 and 2 for an LLL
position, that is (band mod n) < n/2 with n = 16 >> (l-1) and pixel < W/2.
That low coefficient leaves on the next port with line m, its pixel
unchanged and its band renumbered to the next level's k * (n/2) + s. At
level 3 the next port is tied off and every coefficient goes to the pair
port.

.. list-table::
   :header-rows: 1

   * - Flag
     - Pair port
     - Next port
   * - first
     - first pair beat of the stripe (first position of line 2 for 5/3, of
       line 4 for 9/7)
     - first LLL beat of the stripe
   * - last
     - last pair beat (5/3: last position of line Y-1, 9/7: last tail
       position)
     - the NB x W / 4-th LLL beat of line Y-1 (5/3) or of the tail (9/7)
   * - abort
     - marker beat, tag only
     - marker beat, tag only

The last LLL beat is found by counting LLL positions in the last line or in
the tail, so it does not depend on the order in which positions arrive.

An input marker (``abort``) resets the line and position counters and is
passed on as one marker beat on each output, after every coefficient already
computed. Pairs finished before the marker keep their values. A 9/7 stripe
aborted before its last beat has no tail. The next stripe starts at line 0
without further clean-up, because it writes every store word before reading
it.

Line stores
-----------

A store word holds P consecutive positions of a line, P = 8 at levels 1 and
2 and P = 4 at level 3. Position Pk + j is in bits 21j+20 to 21j of word k, as
a 21-bit two's complement value, because no value inside an along-track pass
reaches 2^20 in magnitude (algorithm chapter). The position store keeps
{band, pixel} in 17 bits a position instead. A line is a whole number of words,
because its length is a multiple of W. An assertion checks that every value
written to a store fits in 21 bits.

.. list-table::
   :header-rows: 1

   * - Store
     - 5/3 content
     - 9/7 content
   * - even
     - x[2m]
     - x[2m]
   * - odd
     - x[2m+1]
     - x[2m+1]
   * - detail
     - H[m]
     - D1[m]
   * - smooth
     - not used
     - S1[m]
   * - second detail
     - not used
     - D2[m]
   * - position
     - not used
     - band and pixel of line Y-1, for the tail

.. list-table::
   :header-rows: 1

   * - Level
     - Words per store
     - Positions per word
     - Word width, data and check bits
     - Position store word width
   * - 1
     - 16,384
     - 8
     - 168 + 9
     - 136 + 9
   * - 2
     - 4,096
     - 8
     - 168 + 9
     - 136 + 9
   * - 3
     - 2,048
     - 4
     - 84 + 8
     - 68 + 8

The word widths fill five, four or three columns of the 2,048 x 39 macro with
few spare bits, and the depths are whole multiples of 2,048.

Each store is an ``lmj_ram_sp`` and makes at most one access per clock. A
stripe read is issued when the first position of a word is accepted and
returns the whole word. The later positions of the word take their old values
from the same word, which the RAM wrapper holds until the next read of its
store, and no such read comes before the last position of the word. The word is written back with the new even or odd
samples and the new lifting values once its last position has passed the
second step, through a two-entry write queue. A stripe read takes the port
first, a queued write goes in the next clock without a stripe read, and a
tail read takes a clock in which its store has neither. Every store has its
own address, so a tail read and a write of another store can share a clock.

.. list-table:: Store access per word k, one input beat per clock
   :header-rows: 1

   * - Store
     - Clock of position Pk
     - Six clocks after position Pk+P-1
     - Clock of tail position Pk
   * - even
     - read (even lines 2 to Y-2, and Y-1)
     - write x (even lines below Y-1)
     - none
   * - odd
     - read (even lines 2 to Y-2)
     - write x (odd lines below Y-1)
     - none
   * - detail
     - read (even lines 4 to Y-2, and Y-1)
     - write H (5/3, even lines 2 to Y-2) or D1 (9/7, even lines 2 to Y-2,
       and Y-1)
     - read (9/7)
   * - smooth
     - read (9/7, even lines 4 to Y-2, and Y-1)
     - write S1 (9/7, even lines 2 to Y-2, and Y-1)
     - read (9/7)
   * - second detail
     - read (9/7, even lines 6 to Y-2, and Y-1)
     - write D2 (9/7, even lines 4 to Y-2, and Y-1)
     - read (9/7)
   * - position
     - none
     - write band and pixel (9/7, line Y-1)
     - read (9/7)

At one beat per clock the stripe reads fall on the clocks of the first
positions of words and every write five clocks (P = 8) or one clock (P = 4)
after a read, so no write waits. Gaps in the input can put a read and a write
in the same clock. The write then waits one clock, and because reads and
writes each come at most every P-th clock, the queue never holds more than
one entry (an assertion checks this). A word is read again only one line
later, long after its write.

The tail reads its four stores on the first position of every word, once
every P clocks. While it runs, the next stripe is on its lines 0 and 1 and
makes no stripe reads. The only writes that can meet a tail read are the last
words of line Y-1, still queued when the tail starts. At one beat per clock
they fall on tail position 5 (P = 8) or tail positions 1 and 5 (P = 4), none
of them the first of a word, so the tail does not wait. Tail word k is read
long after its own write, because a line has at least 64 words.

The stores' corrected and uncorrectable reads are ORed into one event on
``ecc_o``, three clocks after the read. A word read with an uncorrectable
error is used as read. For a stripe read the event carries the tag of the
beat that made the read. A tail read is marked in a two-clock delay line
beside the pipeline, and its event carries the tag of the stripe the tail
finishes, not that of the next stripe, whose first lines are already
arriving.
The engine joins the events of the three levels with ``lmj_ecc_merge``.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - position and line count, store read at the first position of a word
       or of the tail
   * - 1
     - old values of the position from the store word, first step operands
       (swapped on the last line)
   * - 2
     - ``lmj_lift`` Step 0 predict register
   * - 3
     - first step update, D1 and S1 (5/3: H and L) registered
   * - 4
     - second step operands, ``lmj_lift`` Step 1 predict register
   * - 5
     - second step update, store write of the word queued
   * - 6
     - D2 and S2 registered and scaled in ``lmj_lift_scale`` (5/3 results
       carried)
   * - 7
     - pair and next queues

The tail has a valid and flag pipeline of its own beside the stripe's. It
shares the datapath from the store reads on, in clocks whose stripe beat is
on line 0 or 1 and so needs neither the second step nor an output.
Assertions check that the two never share the second step, a store read or
an output clock.

Each output has a 12-entry queue. ``in_ready_o`` is high, and the tail sends,
while both queues hold at most four entries, which leaves room for every beat
in the pipeline and one more and depends only on registered counts. A
stalled output fills its queue and then holds the input and the tail. The
stage does not stall internally, so a stalled output never blocks the store
writes.

Verification
------------

The testbench in ``dv/dwt_along`` drives whole stripes and compares every
output coefficient, placed by its position fields, with the along-track step
of the NumPy reference ``dv/model/dwt_ref.py`` for the stripe's filter. Its
input is the level input of the reference taken through the reference's
spectral and cross-track steps with the same filter. A position written twice
or never, a flag in the wrong place, a beat after a stripe's last or marker
beat, a missing reference and any value difference fail the run.

Each whole 9/7 stripe is also compared with the reference's floating-point
lifting without rounding, and fails if any value differs by more than the
bound that the reference computes for that stripe's input (``--tolerance``).
In runs with one beat per clock, ``in_ready_o`` may be low only for the wait
after a 9/7 stripe given above, which the testbench computes from the band
counts and allows as an upper limit.

.. list-table::
   :header-rows: 1

   * - Run
     - Level
     - Filters
     - Bands
     - Conditions
   * - l1, l2, l3
     - 1, 2, 3
     - 5/3, 5/3
     - 256
     - one beat per clock, outputs always ready
   * - l1_stall
     - 1
     - 5/3 x 3
     - 32
     - random gaps and back-pressure, pixel-major order, stripe 1 aborted
       inside line 4
   * - l2_stall
     - 2
     - 5/3 x 3
     - 48
     - random gaps and back-pressure, stripe 1 aborted inside line 6
   * - l3_stall
     - 3
     - 5/3 x 3
     - 16
     - random gaps and back-pressure, pixel-major order, stripe 1 aborted
       inside line 2
   * - l1_97, l2_97, l3_97
     - 1, 2, 3
     - 9/7, 9/7
     - 256
     - one beat per clock, outputs always ready, the second stripe arrives
       while the tail of the first is sent
   * - l1_97_stall
     - 1
     - 9/7 x 3
     - 32
     - random gaps and back-pressure, pixel-major order, stripe 1 aborted
       inside line 31
   * - l2_97_stall
     - 2
     - 9/7, 9/7, 5/3
     - 48
     - random gaps and back-pressure, stripe 1 aborted inside line 0 while
       the tail of stripe 0 is sent
   * - l3_97_stall
     - 3
     - 9/7 x 3
     - 16
     - random gaps and back-pressure, pixel-major order, stripe 1 aborted
       inside line 7
   * - l1_mix, l3_mix
     - 1, 3
     - 9/7, 5/3, 9/7, 5/3
     - 32, 48, 64, 16
     - one beat per clock, the last stripe waits for the tail of the third
   * - l2_mix
     - 2
     - 9/7, 5/3, 9/7, 5/3
     - 32, 48, 64, 16
     - as l1_mix, pixel-major order
   * - l1_ecc_double, l2_ecc_double, l3_ecc_double
     - 1, 2, 3
     - 9/7, 9/7, 5/3
     - 16
     - one beat per clock, two check bits flipped in a word of every store
       read on line 6 of each stripe and in five tail words of each 9/7
       stripe, while the next stripe arrives. Every flip must give one
       uncorrectable event with the tag of the stripe whose word was read,
       and every stripe must stay exact.
   * - l1_ecc_single, l2_ecc_single, l3_ecc_single
     - 1, 2, 3
     - 9/7, 9/7, 5/3
     - 16
     - as the ecc_double runs with one flipped bit, each giving one
       corrected event without a tag

``make test-dwt-along`` runs all twenty-one in Verilator with line coverage,
and ``make test-dwt-along-sim`` runs l3_stall, l3_97_stall, l3_ecc_double
and l3_ecc_single in the four-state simulator.

.. list-table:: Results of ``make test-dwt-along``
   :header-rows: 1

   * - Level
     - Largest difference from the floating-point lifting
     - Smallest bound of a stripe
     - Input held in the mixed run (computed wait)
   * - 1
     - 5.13
     - 7.26
     - 16,384 clocks (16,384)
   * - 2
     - 3.28
     - 4.50
     - 4,096 clocks (4,096)
   * - 3
     - 2.60
     - 3.45
     - 1,024 clocks (1,024)
