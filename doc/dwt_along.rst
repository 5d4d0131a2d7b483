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

The stage takes one beat per clock and keeps ``in_ready_o`` high while both
outputs are taken. The high and low rows of a line pair leave together on
the pair port. At levels 1 and 2 the low row of an LLL position goes to the
next level instead, and the pair carries only its high row.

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

The band count is read on the first beat of a stripe and sets the line
length NB x W. The filter of the record is handed to ``lmj_lift``.

Lifting schedule
----------------

Line 2m of a stripe is the even sample x[2m] and line 2m+1 the odd sample
x[2m+1] of every position. The outputs of line pair m are H[m] and L[m] in
the notation of the algorithm chapter. H[m] needs x[2m+2], so pair m is
computed while line 2m+2 arrives. The last pair uses the mirrored even
neighbour x[Y] = x[Y-2] and is computed while line Y-1 arrives, so the tail
of a stripe is complete one pipeline depth after its last beat. The next
stripe's first lines are stored behind it without a pause, and the tail
drains without further input.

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
     - even store x[2], high store H[0]
     - pair 0
   * - 2m, 4 to Y-2
     - even, odd, high
     - H[m-1], L[m-1]
     - even store x[2m], high store H[m-1]
     - pair m-1
   * - Y-1
     - even, high
     - H[Y/2-1] = x[Y-1] - x[Y-2], L[Y/2-1]
     - none
     - pair Y/2-1

Outputs
-------

Every position of a line pair gives one pair beat. ``hi_valid`` is always
set, with the high coefficient at Mallat line Y/2 + m. ``lo_valid`` is set
with the low coefficient at line m, except at levels 1 and 2 for an LLL
position, that is (band mod n) < n/2 with n = 16 >> (l-1) and pixel < W/2.
That low coefficient leaves on the next port with line m and its band and
pixel unchanged. At level 3 the next port is tied off and every coefficient
goes to the pair port.

.. list-table::
   :header-rows: 1

   * - Flag
     - Pair port
     - Next port
   * - first
     - first pair beat of the stripe (line 2, first position)
     - first LLL beat of the stripe
   * - last
     - last pair beat (line Y-1, last position)
     - the NB x W / 4-th LLL beat of line Y-1
   * - abort
     - marker beat, tag only
     - marker beat, tag only

The last LLL beat is found by counting LLL positions in the last line, so it
does not depend on the order in which positions arrive.

An input marker (``abort``) resets the line and position counters and is
passed on as one marker beat on each output, after every coefficient already
computed. Pairs finished before the marker keep their values, and the next
stripe starts at line 0 without further clean-up, because it writes every
store word before reading it.

Line stores
-----------

The stores hold two coefficients per word: position 2k in bits 23:0 and
position 2k+1 in bits 47:24 of word k. They are sized for the later 9/7
path, which needs six of them, and the 5/3 path uses three.

.. list-table::
   :header-rows: 1

   * - Level
     - Words per store
     - Word width
     - Stores used by 5/3
   * - 1
     - 65,536
     - 48
     - 3
   * - 2
     - 16,384
     - 48
     - 3
   * - 3
     - 4,096
     - 48
     - 3

Each store is an ``lmj_ram_sp`` and makes at most one access per clock. A
read is issued when an even position is accepted and returns both halves of
the word. The word is written back with the new even or odd sample and the
new high coefficient once the odd position of the pair has passed the
lifting unit, through a four-entry write queue. A read takes the port first,
and the queued write goes in the next free clock.

.. list-table:: Store access per word k, one input beat per clock
   :header-rows: 1

   * - Store
     - Clock of position 2k
     - Clock of position 2k+1
     - Four clocks after position 2k+1
   * - even
     - read (lines 2 to Y-1, even lines and Y-1)
     - none
     - write x (even lines below Y-1)
   * - odd
     - read (even lines 2 to Y-2)
     - none
     - write x (odd lines below Y-1)
   * - high
     - read (even lines 4 to Y-2 and line Y-1)
     - none
     - write H (even lines 2 to Y-2)

At one beat per clock the reads fall on the clocks of even positions and the
writes on the clocks of odd positions, so no write waits. Gaps in the input
can put a read and a write in the same clock. The write then waits one
clock, and because reads and writes each come at most every second clock,
the queue never holds more than one entry (an assertion checks this). A
word is read again only one line later, long after its write.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - position and line count, store read of an even position
   * - 1
     - store data, upper halves held for the odd position
   * - 2
     - lifting operands, ``lmj_lift`` predict register
   * - 3
     - ``lmj_lift`` update, results registered, store write of the word queued
   * - 4
     - pair and next queues

Each output has an eight-entry queue. ``in_ready_o`` is high while both
queues have room for every beat in the pipeline and one more, which depends
only on registered counts. A stalled output fills its queue and then holds
the input. The stage does not stall internally, so a stalled output never
blocks the store writes.

Verification
------------

The testbench in ``dv/dwt_along`` drives whole stripes and compares every
output coefficient, placed by its position fields, with the along-track step
of the NumPy reference ``dv/model/dwt_ref.py``. Its input is the level input
of the reference taken through the reference's spectral and cross-track
steps. A position written twice or never, a flag in the wrong place, a beat
after a stripe's last or marker beat, a missing reference and any value
difference fail the run.

.. list-table::
   :header-rows: 1

   * - Run
     - Level
     - Bands
     - Stripes
     - Conditions
   * - l1
     - 1
     - 256
     - 2
     - one beat per clock, outputs always ready, in_ready checked never to fall
   * - l1_stall
     - 1
     - 32
     - 3
     - random gaps and back-pressure, pixel-major order, stripe 1 aborted
       inside line 4
   * - l2
     - 2
     - 256
     - 2
     - one beat per clock
   * - l2_stall
     - 2
     - 48
     - 3
     - random gaps and back-pressure, stripe 1 aborted inside line 6
   * - l3
     - 3
     - 256
     - 2
     - one beat per clock
   * - l3_stall
     - 3
     - 16
     - 3
     - random gaps and back-pressure, pixel-major order, stripe 1 aborted
       inside line 2

An aborted stripe must end with one marker on each output, and every
coefficient emitted before the marker must match the reference. ``make
test-dwt-along`` runs all six in Verilator with line coverage, and ``make
test-dwt-along-sim`` runs l3_stall in the four-state simulator.
