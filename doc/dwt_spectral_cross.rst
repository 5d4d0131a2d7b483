Spectral and cross-track stages
===============================

Each transform level has a spectral stage (``lmj_dwt_spectral``) followed by
a cross-track stage (``lmj_dwt_cross``). The spectral stage lifts across the
n = 16 >> (l-1) bands of every segment, separately for each pixel of each
line. The cross-track stage lifts along the W = 512 >> (l-1) pixels of every
band-line. Both take one ``dwt_beat_t`` per clock in the order line, band,
pixel and emit one beat per clock with the transformed axis renumbered to
Mallat order. Both use the shared lifting unit ``lmj_lift``, once for the
5/3 filter and in a cascade of two steps and a scaling unit for 9/7.

Ports
-----

The two stages have the same ports and parameters, except ``ecc_o``, which
only the spectral stage has.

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
   * - ecc_o
     - out
     - ``ecc_event_t``, memory errors of the two stores (see Memory errors)

The band count B and the filter are taken from ``records_i[tag]`` on the
first beat of a stripe and kept for the rest of it. A stripe at level l has Y = 32 >> (l-1) lines of NB = B >> (l-1)
band-lines. The position fields of every input beat are checked against the
stage's own counters by assertions, and the counters alone decide the output
positions.

Positions and lifting roles
---------------------------

Both stages count the position of the next input beat in the same module,
``lmj_dwt_position``. It holds four nested counters, the fastest first: an
inner position, the position i in the lifting sequence of N samples, the
group of sequences and the line. The number of groups is taken from the
record on the first beat of a stripe, together with the filter, and both are
kept until the stripe's last beat. An abort marker clears the counters.

.. list-table::
   :header-rows: 1

   * - Counter
     - Spectral stage
     - Cross-track stage
   * - inner
     - pixel, W positions
     - none
   * - sequence
     - band within the segment, N = n
     - pixel, N = W
   * - group
     - segment, B/16 per line
     - band-line, NB per line
   * - line
     - Y lines
     - Y lines

The module also decodes what the stage does with the beat at sequence
position i.

.. list-table::
   :header-rows: 1

   * - Output
     - Value
   * - role
     - first even (i = 0), first odd (i = 1), last (i = N-1), otherwise even
       or odd
   * - mirror
     - i = 2, the first step 0 pair of the sequence
   * - second
     - i = 4, the first 9/7 step 1 pair, or the last position when N = 4
   * - own output
     - i >= 2 for 5/3 and i >= 4 for 9/7, with its Mallat index from the
       output order tables below and ``first`` on the stripe's first one
   * - tail index
     - Mallat index of each tail beat, from the filter and the beat's number
       in the tail

Each stage keeps its own slot arbitration, tail and marker registers and its
check of the input positions. The module asserts the ``first``, ``last`` and
tag fields of every input beat and the band count of every stripe.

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

Reset clears the mirror flag and ``unsupported_o`` and selects the 5/3
update, but it does not clear the operand registers. Until the next pair the
results are therefore those of the last pair, updated as a 5/3 pair with
``high_prev_i`` as its left neighbour.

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
from the output queue, so ``in_ready_o`` is high whenever ``out_ready_i`` is
high. With ``out_ready_i`` held high the input is never stalled, across
segment, line and stripe boundaries, except where a 5/3 stripe follows a 9/7
stripe (see Filter changes). Valid never depends on ready. ``in_ready_o``
depends combinationally on ``out_ready_i`` and on ``in_i.abort`` (see
Abort).

Every input beat either produces its own output or leaves its slot free.
The last coefficients of a sequence are finished only by its last pair, so
they (the tail) are deferred and sent in the free slots of the next
sequence's first band-lines or pixels. The 5/3 tail holds the last pair (2
coefficients), and the 9/7 tail the last two pairs (4 coefficients), because
the second 9/7 step trails the first by one pair. When no input follows, the
tail is sent alone, so a stripe drains without further input. An input beat
that needs its own slot waits while a tail is still pending. This never
happens while the output is accepted and the filter stays the same, because
each beat of the first 2 (5/3) or 4 (9/7) band-lines or pixels sends one
tail beat in the same clock.

Every result takes the same number of clocks from its slot to the output
queue, whatever the filter. The 5/3 results wait in a delay line while the
9/7 steps run, so stripes of both filters leave in order.

Spectral stage
--------------

At level 1 the stage multiplies every sample of a 9/7 stripe by 3 (the gain
of the algorithm chapter) as the beat enters the pipeline, with one adder of
the sample and its double. 5/3 stripes and the stages of levels 2 and 3 take
their input unchanged. An assertion checks that level-1 samples lie between
-8192 and 8191, so the tripled value is exact.

Output order
~~~~~~~~~~~~

For each segment k of a line, band-line b of the segment (b = 0 to n-1)
gives the following outputs, one per pixel in pixel order. Output bands are
k*n + s with s the Mallat index, M = n/2 is the number of pairs.

.. list-table::
   :header-rows: 1

   * - Input band-line b
     - 5/3 output (Mallat index)
     - 9/7 output (Mallat index)
   * - 0
     - tail L[M-1] (M-1)
     - tail L[M-2] (M-2)
   * - 1
     - tail H[M-1] (n-1)
     - tail H[M-2] (n-2)
   * - 2
     - L[0] (0)
     - tail L[M-1] (M-1)
   * - 3
     - H[0] (M)
     - tail H[M-1] (n-1)
   * - 2i + 2, i = 1 to M-2
     - L[i] (i)
     - L[i-1] (i-1)
   * - 2i + 3, i = 1 to M-2
     - H[i] (M+i)
     - H[i-1] (M+i-1)
   * - after the stripe's last beat
     - the tail in the order above
     - the tail in the order above

A tail beat is sent in a band-line only while the previous segment has a
tail pending. The previous segment of segment 0 is the last segment of the
previous line, or of the previous stripe, whose tail carries its own tag,
line and ``last`` marker. ``first`` is set on L[0] of pixel 0 of segment 0
of line 0 and ``last`` on the final tail beat of pixel W-1 of the stripe's
last segment, which is the stripe's final output beat. A 9/7 segment of four
bands (level 3) has no own outputs, so all four of its coefficients leave as
its tail during the next segment, and the stripe's first beat is a tail
beat. Outputs of one stripe are never interleaved with those of another.

Stores
~~~~~~

Two single-port stores hold the state between band-lines. Each word holds two
neighbouring pixels, so that a read on an even pixel and a write after the
odd pixel give at most one access per clock.

.. list-table::
   :header-rows: 1

   * - Store
     - Word (per pixel of the pair)
     - Depth
     - Width
   * - column
     - x even, x odd, Hl (H[i-1] or D1[i-1]), S1[i-1], D2[i-2]
     - W/2
     - 240
   * - tail
     - 5/3: L[M-1], H[M-1]; 9/7: S2[M-2], D2[M-2], S2[M-1], D2[M-1]
     - W/2
     - 192

The 9/7 tail is stored before scaling, and every 9/7 output is scaled on its
way to the output queue. This needs one scaling unit, because one output
leaves per clock. The access of each band-line at pixel pair (2m, 2m+1) is:

.. list-table::
   :header-rows: 1

   * - Band-line b
     - Column store
     - Tail store
     - Lifting
   * - 0
     - write {x, 0, 0, 0, 0}
     - read for tail beat 0
     - none
   * - 1
     - read, write x odd
     - read for tail beat 1
     - none
   * - 2
     - read, write {x, -, Hl, S1, 0}
     - 9/7: read for tail beat 2
     - step 0 pair 0
   * - 3 (not last)
     - read, write x odd
     - 9/7: read for tail beat 3
     - none
   * - 2i + 2, i >= 1
     - read, write {x, -, Hl, S1, D2} (5/3: D2 is 0)
     - none
     - step 0 pair i, 9/7 step 1 pair i-1
   * - 2i + 3 (not last)
     - read, write x odd
     - none
     - none
   * - n - 1
     - read
     - write the tail
     - last step 0 pair with x[n] = x[n-2], 9/7 step 1 pairs M-2 and M-1

Reads are issued one clock after the even pixel is accepted, and tail reads
one clock after the tail beat of an even pixel is issued, so neither store
is read on two clocks in a row. The pair's write is formed after the odd
pixel leaves stage seven. When it meets a read it is held in a one-entry
register and written on the next clock, which is always free of reads. A
column word is next read one band-line later, at least 128 clocks after its
write, so no bypass is needed. A tail word is read by the next segment's
tail beats, which are never issued behind that segment's input beats, so
the read of a word always comes before the write of the next tail into it.
In a 9/7 segment of four bands the next tail is written in band-line 3 while
the previous tail's last beats are read. The last tail beat may then leave
in the clock in which the next tail starts.

The last 9/7 pair of a segment runs its two step 1 pairs in the same clock
on two step 1 units, the second taking D2[M-2] from the first as its left
neighbour, so the lifting (``lmj_dwt_spectral_lift``) holds a step 0 and two
step 1 units.

Memory errors
~~~~~~~~~~~~~

Both stores keep their words with the RAM wrapper's SECDED check bits. An
uncorrectable error is reported with the tag of the stripe whose word was
read, and control logs and flags that stripe. A column word is read for an
input beat and holds band-lines of the beat's own stripe. A tail word is
read for a tail beat and holds the tail rows of the segment that the tail
beat names, which can be the last segment of the previous stripe while the
input already takes the next one. Every pipeline lane carries the tag of its
input beat and every slot the tag of its output beat for this reason.

A store reports the check of a read two clocks after the read, when the lane
or slot that made it is in stage three, and the tag is taken from there.
``ecc_o`` is registered, so it follows the read by three clocks. Single-bit
errors are corrected, and corrected errors of both stores in one clock make
one event.

When both stores report an uncorrectable error in one clock, the tail
store's event is sent first and the column store's event follows one clock
later, because the two words can belong to different stripes. That clock is
always free, because neither store is read on two clocks in a row. Both
errors are then counted in STAT_ECC_UNCORRECTED.

The engine joins the events of the three levels with ``lmj_ecc_merge``. When
two levels report uncorrectable errors of different stripes in one clock,
the error is counted once and both stripes are logged and flagged, the
second one clock after the first.

Latency
~~~~~~~

The pipeline has eight registered stages: store read, operand capture, step
0 predict, step 0 update, step 1 predict (5/3 results), step 1 update,
scaling with the store writes, and the output. An output leaves the output
queue 9 clocks after the input beat that produces it is accepted, when the
queue is empty. At one beat per clock the first output of a stripe appears
2W + 9 clocks (5/3) or 4W + 9 clocks (9/7) after its first beat, and the
last tail beat 2W + 9 or 4W + 9 clocks after its last beat.

The stage is split along its pipeline into ``lmj_dwt_spectral_front``
(positions, slot arbitration, tail and abort bookkeeping),
``lmj_dwt_spectral_store`` (one store with its write holding register),
``lmj_dwt_spectral_lift`` (the lifting steps) and the top, which holds the
pipeline registers, results and output queue.

Cross-track stage
-----------------

The cross-track stage has the same structure with the band-line as the
sequence and registers in place of stores. It keeps x[2i], x[2i+1] and
H[i-1] (D1[i-1]) of the current band-line, S1 and D1 of the last two pairs,
D2 of the last step 1 pair, and the tail of the previous band-line. Step 1
runs on one unit, so the last pair of a band-line is run one clock after
the pair before it.

.. list-table::
   :header-rows: 1

   * - Input pixel p
     - 5/3 output (pixel)
     - 9/7 output (pixel)
   * - 0
     - tail L[W/2-1] (W/2-1)
     - tail L[W/2-2] (W/2-2)
   * - 1
     - tail H[W/2-1] (W-1)
     - tail H[W/2-2] (W-2)
   * - 2
     - L[0] (0)
     - tail L[W/2-1] (W/2-1)
   * - 3
     - H[0] (W/2)
     - tail H[W/2-1] (W-1)
   * - 2i + 2, i = 1 to W/2-2
     - L[i] (i)
     - L[i-1] (i-1)
   * - 2i + 3, i = 1 to W/2-2
     - H[i] (W/2+i)
     - H[i-1] (W/2+i-1)
   * - after the stripe's last beat
     - the tail in the order above
     - the tail in the order above

Band and line are unchanged. ``first`` is set on L[0] of band-line 0 of
line 0 and ``last`` on the final tail beat of the stripe's last band-line.
The pipeline has seven registered stages (step 0 predict, step 0 update and
5/3 results, step 1 predict, step 1 update, scaling, result, output), so an
output leaves the queue 8 clocks after its input beat is accepted.

Filter changes
--------------

Each stage reads the filter of a stripe from its record and every beat
carries it down the pipeline, so consecutive stripes may differ in filter
and band count. A 5/3 stripe that follows a 9/7 stripe at once must wait
for the longer 9/7 tail in its first segment or band-line: ``in_ready_o`` is
low for 2W clocks in the spectral stage and for 2 clocks in the cross-track
stage, at the start of its band-line (or pixel) 2. No other change of filter
or band count stalls the input.

Abort
-----

An abort marker is accepted like a data beat. It resets the position
counters, so the next beat must start a new stripe, and it drops a pending
tail of the aborted stripe. A pending tail of an earlier, complete stripe is
kept and sent first. The marker waits in a register and is passed on as the
next output after that tail, with the stripe's tag and ``abort`` set. Beats
of the aborted stripe already in the pipeline leave ahead of the marker.
Input beats of the next stripe are taken meanwhile, because its first
band-lines (or pixels) without own outputs leave enough free slots for the
tail and the marker.
Only a second marker arriving while the first still waits is held off.

The stores need no clearing, because every word is written in band-line 0
and 1 of a segment before it is read. Every field of a written word must
hold a defined value, even one that is never used, because the RAM wrapper
computes its SECDED check bits over the whole word. An unknown field in
four-state simulation would make the decoded word and its error flags
unknown. For this reason D2 is written as zero in 5/3 stripes and in
band-line 2, where step 1 has not yet produced a result.

Idle
----

``idle_o`` is high when no stripe is open, no tail or marker is pending, the
pipeline and the store write register are empty, and the output queue is
empty.

Verification
------------

The testbench (``dv/dwt_spectral``, ``dv/dwt_cross``) drives stripes made by
the reference model (``dv/model/dwt_ref.py``), collects the output beats
into an array by their position fields and writes it. A check compares every
stripe bit for bit with the reference model's integer output of the same
stage and filter. A 9/7 stripe is also compared with the reference's
floating-point lifting, and no coefficient may differ from it by more than
the bound that the reference computes for the stage and its input
(``dwt_ref.py --tolerance``). The testbench also checks that every position
is written exactly once, the ``first`` and ``last`` markers, stripe order,
the abort marker, ``idle_o`` at the end and, at full rate, that
``in_ready_o`` falls for no more clocks than Filter changes allows.

Odd-numbered stripes of a case take the second band count, and the filters
are taken in turn from the case's list.

.. list-table::
   :header-rows: 1

   * - Cases at each level 1 to 3
     - Filters
     - Stripes (B)
     - Output ready low / input idle
   * - B = 16, full rate
     - 5/3
     - 2 (16)
     - 0 / 0 %
   * - B = 16, back-pressure
     - 5/3
     - 2 (16)
     - 30 / 20 %
   * - B = 256, full rate
     - 5/3
     - 1 (256)
     - 0 / 0 %
   * - B = 256, back-pressure
     - 5/3
     - 1 (256)
     - 30 / 20 %
   * - the four cases above
     - 9/7
     - as above
     - as above
   * - mixed, full rate
     - 9/7, 5/3, 9/7
     - 3 (32, 16, 32)
     - 0 / 0 %
   * - mixed, back-pressure
     - 9/7, 5/3, 9/7
     - 3 (32, 16, 32)
     - 30 / 20 %

Four abort cases complete the set: level 2 at B = 16 with the second of
three stripes cut after 20,000 beats under back-pressure, in 5/3 and in 9/7,
and level 3 at B = 32 with the second of three stripes cut after 100 beats
at full rate, while the first stripe's tail is still being sent, in 5/3 and
with the filters 9/7, 5/3, 9/7.

Three more cases at each level check the tags of store errors in the
spectral stage. Each sends two stripes of B = 16 at full rate, so the next
stripe's first beat follows the last one at once, and flips two Hamming bits
of two store words, so the data read stays exact. The first word is flipped
after the last write of stripe 0 and the second after the first write of
stripe 1.

.. list-table::
   :header-rows: 1

   * - Case
     - Filters
     - Words flipped
     - Uncorrectable errors on stripe 0 / stripe 1
   * - ``l<level>_ecc_column``
     - 5/3, 9/7
     - column word W/2-1, then column word 0
     - 1 / 1
   * - ``l<level>_ecc_tail``
     - 9/7, 5/3
     - tail word W/2-1, then tail word 0
     - 4 / 2
   * - ``l<level>_ecc_both``
     - 9/7, 9/7
     - tail word 0, then column word 0
     - 4 / 1

A column word is read once after its flip, and a tail word once for each of
its two (5/3) or four (9/7) tail beats. The stripe-0 column word is read for
the stripe's last even pixel, and the stripe-0 tail words during the first
band-lines of stripe 1. In the ``both`` case the two stores fail in the same
clock of band-line 1 of stripe 1, and the testbench requires that this
happened. These cases also require that no corrected or untagged error is
reported, and every other case requires that no error is reported at all.

This testbench runs one stage, so errors of two levels in one clock are
made at the top level instead. The ``ecc_spectral_levels`` test flips two
Hamming bits in a word of each of two levels just before the clock in which
both levels read words of different stripes, and requires both events in
one clock, both stripes logged with reason 8, and both flagged from some
cube to the end of the stripe.

``make test-dwt-spectral`` and ``make test-dwt-cross`` run the cases in
Verilator. In their last run every case passed, and the largest difference
of a 9/7 stripe from the floating-point lifting was 2.2 to 3.4 against
bounds of 3.2 to 4.0. ``make test-dwt-spectral-sim`` and ``make test-dwt-cross-sim``
run one 5/3 case in the simulator, and ``make test-dwt-spectral-sim-97``
and ``make test-dwt-cross-sim-97`` run the mixed case at level 3. The same
two cases run at levels 1 and 2 under the targets with the suffix ``-l1``
or ``-l2`` (``make test-dwt-cross-sim-97-l1``, for example). The nine
memory error cases also run in the simulator, under
``make test-dwt-spectral-sim-ecc-<flip>-l<level>`` (``make
test-dwt-spectral-sim-ecc-tail-l1``, for example).

The lifting unit has a testbench of its own (``dv/dwt_spectral/tb_lift.sv``,
``make test-dwt-lift``). It passes random sequences of 4 to 512 samples,
70 % of them 9/7, through a step 0 lift, a step 1 lift and the scaling unit
wired as a stage would wire them, with pairs on consecutive clocks or with
random idle clocks, and compares every sequence bit for bit with the
reference's one-dimensional lifting. The three cases use inputs up to 2^13
and 2^18 in magnitude. ``make test-dwt-lift-sim`` runs one case in the
simulator.

Synthesis of the lifting unit
-----------------------------

``make synth-lift`` synthesizes step 0, step 1 and the scaling unit, each on
its own, at the slow corner with the 3,000 ps clock of ``syn/unit.sdc``. The
inputs arrive and the outputs are due a fifth of the period from the clock
edge, so the path from ``high_prev_i`` to ``low_o`` gets 1,800 ps.

.. list-table::
   :header-rows: 1

   * - Block
     - Cells
     - Estimated worst slack
     - Latest path, netlist as written
   * - step 0
     - 1,106
     - +28 ps
     - ``even_i`` to ``high_q``, -76 ps
   * - step 1
     - 1,016
     - +17 ps
     - ``high_prev_i`` to ``low_o``, +14 ps
   * - scaling
     - 453
     - +1 ps
     - ``high_i`` to ``high_q``, -52 ps

The netlist as written is timed without the buffering that placement adds,
so it is pessimistic on wide nets. The stages drive the lifting operands from
registers, which leaves them the input delay of these runs in hand.
