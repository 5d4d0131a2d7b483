Spectral and cross-track stages
===============================

Each transform level has a spectral stage (``lmj_dwt_spectral``) followed by
a cross-track stage (``lmj_dwt_cross``). The spectral stage lifts across the
n = 16 >> (l-1) bands of every segment, separately for each pixel of each
line. The cross-track stage lifts along the W = 512 >> (l-1) pixels of every
band-line. Both take one ``dwt_beat_t`` per clock in the order line, band,
pixel and emit one beat per clock with the transformed axis renumbered to
Mallat order. Both use the shared lifting unit ``lmj_lift``.

Ports
-----

The two stages have the same ports and parameters.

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
     - stripe record table, read at ``records_i[tag]``
   * - in_valid_i, in_ready_o, in_i
     - in
     - ``dwt_beat_t`` input in line, band, pixel order
   * - out_valid_o, out_ready_i, out_o
     - out
     - ``dwt_beat_t`` output, order given below
   * - idle_o
     - out
     - no data of any stripe is held

The band count B is taken from ``records_i[tag].bands`` on the first beat of
a stripe. A stripe at level l has Y = 32 >> (l-1) lines of NB = B >> (l-1)
band-lines. The position fields of every input beat are checked against the
stage's own counters by assertions, and the counters alone decide the output
positions.

Lifting unit
------------

``lmj_lift`` computes one predict and update pair of lifting steps with one
register between the two halves. Its parameter ``Step`` selects the pair.

.. list-table::
   :header-rows: 1

   * - Step
     - Filter
     - high (predict)
     - low (update)
   * - 0
     - 5/3
     - H = x1 - floor((x0 + x2) / 2)
     - L = x0 + floor((Hl + H + 2) / 4)
   * - 0
     - 9/7
     - D1 = x1 + r(CA * (x0 + x2))
     - S1 = x0 + r(CB * (Hl + D1))
   * - 1
     - 9/7
     - D2 = x1 + r(CG * (x0 + x2))
     - S2 = x0 + r(CD * (Hl + D2))

Here x0, x1 and x2 are ``even_i``, ``odd_i`` and ``next_even_i``, Hl is the
left neighbour's high result, and r and the constants are those of the
algorithm chapter. Step 1 has no 5/3 pair. A 5/3 pair given to it raises
``unsupported_o`` and both results are zero.

The ports and their timing are the same for both steps. The predict operands
are taken in clock t and the results are valid in clock t+1
(``lmj_pkg::LiftLatency``). ``low_o`` is combinational from ``high_prev_i``,
so the caller registers it.

.. list-table::
   :header-rows: 1

   * - Port
     - Clock
     - Description
   * - Step
     - parameter
     - 0 for the first pair, 1 for the second 9/7 pair
   * - enable_i, filter_i
     - t
     - load the predict register, filter of the stripe
   * - even_i, odd_i, next_even_i
     - t
     - x0, x1 and x2 of pair i
   * - mirror_i
     - t
     - first pair of a sequence, Hl is taken as the pair's own high
   * - high_prev_i
     - t+1
     - Hl, the high result of pair i-1
   * - high_o, low_o
     - t+1
     - high and low results of pair i
   * - unsupported_o
     - t+1
     - a 5/3 pair reached step 1, both results are zero

The right edge is handled by the caller, which passes x0 again as
``next_even_i`` for the last pair of a sequence. This gives x[N] = x[N-2] at
step 0 and S1[N/2] = S1[N/2-1] at step 1. ``mirror_i`` gives H[-1] = H[0],
D1[-1] = D1[0] and D2[-1] = D2[0].

Hl enters one clock after the predict operands because it may be the high
result of the pair issued one clock earlier, which is only ready then. Pairs
can be issued on every clock. Note that ``high_o`` holds the result of a
pair only until the next enabled clock, so a caller that issues pairs on
consecutive clocks registers ``high_o`` and feeds the register back as
``high_prev_i``.

A 9/7 sequence passes through a step 0 lift, a step 1 lift and the scaling
unit ``lmj_lift_scale`` in that order. The step 1 lift sees S1 and D1 as its
even and odd samples, so its pair i is issued once S1[i+1] is known, one step
0 pair later. At the end of a sequence the last step 0 pair releases the last
two step 1 pairs, and the second of them repeats S1[N/2-1] as
``next_even_i``.

``lmj_lift_scale`` computes L = r(CL * S2) and H = r(CH * D2) with one
register. It is not used for 5/3.

.. list-table::
   :header-rows: 1

   * - Port
     - Clock
     - Description
   * - enable_i
     - t
     - load the result registers
   * - low_i, high_i
     - t
     - S2[i] and D2[i]
   * - low_o, high_o
     - t+1
     - L[i] and H[i], registered (``lmj_pkg::LiftScaleLatency``)

Every 9/7 step is one sum of the scaled centre sample, the constant times
the two neighbours and the rounding half, followed by an arithmetic shift by
14 (``lmj_pkg::LiftFracBits``). Both modules assert that every result fits
in a coefficient.

Rate and output slots
---------------------

A stage accepts an input beat whenever an output slot can be reserved.
Reservations count every beat issued into the pipeline and not yet popped
from the 8-entry output queue, so ``in_ready_o`` is high whenever
``out_ready_i`` is high. With ``out_ready_i`` held high the input is never
stalled, including across segment, line and stripe boundaries. Valid never
depends on ready. ``in_ready_o`` depends combinationally on ``out_ready_i``
and on ``in_i.abort`` (see Abort).

Every input beat either produces its own output or leaves its slot free.
Lifting finishes two coefficients when the last pair of a sequence arrives,
so that pair (the tail) is deferred and sent in the free slots of the next
sequence's first two band-lines or pixels. When no input follows, the tail
is sent alone, so a stripe drains without further input. An input beat that
needs its own slot waits while a tail is still pending. This never happens
while the output is accepted, because each beat of the first two band-lines
(or pixels) sends one tail beat in the same clock.

Spectral stage
--------------

Output order
~~~~~~~~~~~~

For each segment k of a line, band-line b of the segment (b = 0 to n-1)
gives the following outputs, one per pixel in pixel order. Output bands are
k*n + s with s the Mallat index.

.. list-table::
   :header-rows: 1

   * - Input band-line b
     - Output
     - Mallat index s
   * - 0
     - tail L of the previous segment
     - n/2 - 1
   * - 1
     - tail H of the previous segment
     - n - 1
   * - 2i + 2, i = 0 to n/2 - 2
     - L[i]
     - i
   * - 2i + 3, i = 0 to n/2 - 2
     - H[i]
     - n/2 + i
   * - after the stripe's last beat
     - tail L, then tail H of the last segment
     - n/2 - 1, n - 1

The previous segment of segment 0 is the last segment of the previous line,
or of the previous stripe, whose tail carries its own tag, line and ``last``
marker. ``first`` is set on L[0] of pixel 0 of segment 0 of line 0, and
``last`` on tail H of pixel W-1 of the stripe's last segment, which is the
stripe's final output beat. Outputs of one stripe are never interleaved with
those of another.

Stores
~~~~~~

Two stores hold the state between band-lines. Each word holds two
neighbouring pixels, so that a read on an even pixel and a write after the
odd pixel give at most one access per clock.

.. list-table::
   :header-rows: 1

   * - Store
     - Word (per pixel of the pair)
     - Depth
     - Width
   * - column
     - x even, x odd, H previous
     - W/2
     - 144
   * - tail
     - L, H of the segment's last pair
     - W/2
     - 96

The access of each band-line at pixel pair (2m, 2m+1) is:

.. list-table::
   :header-rows: 1

   * - Band-line b
     - Column store
     - Tail store
     - Lifting
   * - 0
     - write {x, 0, 0}
     - read for tail L
     - none
   * - 1
     - read, write x odd
     - read for tail H
     - none
   * - 2i + 2
     - read, write {x, -, H[i]}
     - none
     - predict and update
   * - 2i + 3 (not last)
     - read, write x odd
     - none
     - none
   * - n - 1
     - read
     - write {L, H}
     - last pair, x[n] = x[n-2]

Reads are issued one clock after the even pixel is accepted, so they never
fall on two clocks in a row. The pair's write is formed after the odd pixel
leaves the pipeline. When it meets a read it is held in a one-entry register
and written on the next clock, which is always free of reads. A word is next
read one band-line later, at least 128 clocks after its write, so no bypass
is needed. The tail store is read by the tail beats of the next segment,
which start after the segment's last input beat and end before its band-line
2, and written only in band-line n-1.

Latency
~~~~~~~

The pipeline has five registered stages: store read, operand capture,
predict, update, and result with the store write. An output leaves the
output queue 6 clocks after the input beat that produces it is accepted,
when the queue is empty. At one beat per clock the first output of a stripe
(L[0] of pixel 0) appears 2W + 6 clocks after its first beat, and the last
tail beat 2W + 6 clocks after its last beat.

Cross-track stage
-----------------

The cross-track stage has the same structure with the band-line as the
sequence and registers in place of stores. It keeps x[2i], x[2i+1] and
H[i-1] of the current band-line, and the tail of the previous one.

.. list-table::
   :header-rows: 1

   * - Input pixel p
     - Output
     - Output pixel
   * - 0
     - tail L of the previous band-line
     - W/2 - 1
   * - 1
     - tail H of the previous band-line
     - W - 1
   * - 2i + 2, i = 0 to W/2 - 2
     - L[i]
     - i
   * - 2i + 3, i = 0 to W/2 - 2
     - H[i]
     - W/2 + i
   * - after the stripe's last beat
     - tail L, then tail H of the last band-line
     - W/2 - 1, W - 1

Band and line are unchanged. ``first`` is set on L[0] of band-line 0 of
line 0 and ``last`` on tail H of the stripe's last band-line. The pipeline
has three registered stages (predict, update, result), so an output leaves
the queue 4 clocks after its input beat is accepted.

Abort
-----

An abort marker is accepted like a data beat. It resets the position
counters, so the next beat must start a new stripe, and it drops a pending
tail of the aborted stripe. A pending tail of an earlier, complete stripe is
kept and sent first. The marker waits in a register and is passed on as the
next output after that tail, with the stripe's tag and ``abort`` set. Beats
of the aborted stripe already in the pipeline leave ahead of the marker.
Input beats of the next stripe are taken meanwhile, because its first two
band-lines (or pixels) leave enough free slots for the tail and the marker.
Only a second marker arriving while the first still waits is held off.

The stores need no clearing, because every word is written in band-line 0
and 1 of a segment before it is read.

Idle
----

``idle_o`` is high when no stripe is open, no tail or marker is pending, the
pipeline and the store write register are empty, and the output queue is
empty.

Verification
------------

The testbench (``dv/dwt_spectral``, ``dv/dwt_cross``) drives stripes made by
the reference model, collects the output beats into an array by their
position fields and writes it. A check compares every stripe with the
reference model's output of the same stage. The testbench also checks that
every position is written exactly once, the ``first`` and ``last`` markers,
stripe order, the abort marker, ``idle_o`` at the end and, at full rate, that
``in_ready_o`` never falls.

.. list-table::
   :header-rows: 1

   * - Cases at each level 1 to 3
     - Stripes
     - Output ready low / input idle
   * - B = 16, full rate
     - 2
     - 0 / 0 %
   * - B = 16, back-pressure
     - 2
     - 30 / 20 %
   * - B = 256, full rate
     - 1
     - 0 / 0 %
   * - B = 256, back-pressure
     - 1
     - 30 / 20 %

Two abort cases complete the set: level 2 at B = 16 with the second of three
stripes cut after 20,000 beats under back-pressure, and level 3 at B = 32
with the second of three stripes cut after 100 beats at full rate, while the
first stripe's tail is still being sent.
