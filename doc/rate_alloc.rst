Rate allocator
==============

The rate allocator (``lmj_rate_alloc``) finds the slope threshold of every
fixed-rate stripe. It builds the stripe's histogram from the hull records
that the four lanes produce, scans it once the last cube of the stripe has
delivered its record, and holds the threshold and the leftover for the
packetizer, which cuts every cube from its own hull record. The rules that
both follow, and the numbers that a model must reproduce, are in the
algorithm chapter under "Rate allocation". The allocator takes
``lmj_pkg::cfg_t`` as ``Cfg`` and runs on the engine clock with the
synchronized reset.

Hull stream
-----------

Each pass recorder offers a copy of its hull record on a side port
(``hull_o``, a ``hull_beat_t``) while it hands the record to the stream
writer: first the header beat, which carries the stream length S, then one
beat per hull point with its length and distortion, the last one marked
``last``, all with the stripe tag of the cube. The lane coder adds the
priority w of the cube's job to every beat. The recorder pushes every beat
into both of its output queues at once and only when both have room, so the
record written to the slot is the same as before, byte for byte. It stays
busy until the side queue is empty, and the lane starts no cube meanwhile.
The record is offered for every cube, whatever the mode, and the allocator
discards records of stripes that are not fixed rate.

The record of a cube reaches the allocator when the hull is complete, before
its last stream bytes are written, and the allocator needs no other report
from the lane. At most 49 beats per cube arrive, and a lane codes a cube
for thousands of clocks, so a stall on the side port costs a lane little.

.. list-table:: ``hull_beat_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - tag
     - 3
     - stripe tag of the cube
   * - header
     - 1
     - header beat of a record
   * - last
     - 1
     - last beat of a record (the last hull point)
   * - length
     - 32
     - stream length S on the header beat, point length L_h otherwise
   * - distortion
     - 64
     - point distortion D_h (zero on the header beat)
   * - weight
     - 2
     - priority w of the cube, the same on every beat of the record

.. list-table:: ``alloc_result_t``
   :header-rows: 1

   * - Field
     - Width
     - Description
   * - threshold
     - 10
     - T, 0 to 768
   * - leftover
     - 32
     - R
   * - over_budget
     - 1
     - 48N > G

Structure
---------

.. list-table::
   :header-rows: 1

   * - Stage
     - Function
   * - input queues
     - one two-beat queue per lane
   * - arbiter
     - round robin over the lanes, held from a header beat to the ``last``
       beat, so the beats of one record arrive together
   * - segment stage
     - a register after the arbiter, then five stages: differences to the
       previous point (the 64-bit one in two halves), leading-one positions
       and three mantissa bits, bin b_h shifted by 16w and clamped at 767,
       running minimum a_h and padded byte count, for every point and for a
       tail segment to S after the last point
   * - histogram update
     - one segment per clock in three stages (read, fetch, add and write),
       with the two words written since a read forwarded to it
   * - histograms
     - one ``lmj_ram_1r1w`` per stripe parity, 384 words of two 32-bit bins
       (bin 2w in bits 31:0 and bin 2w + 1 in bits 63:32 of word w)
   * - stripe counters
     - records taken per parity, compared with B of the stripe record
   * - scanner
     - reads one word (two bins) per clock from word 383 down, starting in
       the clock the scan starts, accumulates C(k), finds T and R, and
       writes each word back as zero
   * - results
     - threshold, leftover and over-budget flag per parity, valid until the
       packetizer releases them

The parity of a stripe is its ``stream_area`` in the stripe record. Cubes of
stripe s + 1 have the other parity, so they are coded and counted while
stripe s waits for its last cube. A histogram of one parity is used again
only by stripe s + 2, which control dispatches only after the last packet of
stripe s is published, and the scan has left that histogram at zero by then.

The segment stage needs no division. The allocator takes w from the header
beat and gives it to the segment stage with every point and with the tail.
The shift by 16w is added to the constant offset 256 of the bin, so the
stage that forms b_h + 16w and no stage is added. Unshifted bins lie
between 1 and 767, so only the shift can pass bin 767. The running minimum
starts every record at bin 767 and is taken over the shifted bins, so it
also clamps them at 767, min(b_h + 16w, 767), and the histogram keeps 768
bins. The tail segment goes into bin 0 whatever the
priority. It is sent even when S equals the last hull length, and it then
adds zero bytes, which leaves the histogram as the algorithm chapter defines
it. A priority of zero leaves every bin as it was before priorities were
added, so a table of zeros changes no result. A bin holds at most the padded
bytes of 256 slots, which fits 32 bits for every slot size the LPDDR address
space allows.

Scan
----

The scan of a parity starts in the clock the last segment of its stripe is
written into the histogram. The scanner serves one parity at a time, in the
order the stripes complete. It counts the remaining payload budget
G - 48N - C(k) down in a signed 42-bit register, two bins a clock: word w
gives bins 2w + 1 and 2w, in that order. The first bin k that makes the
remainder negative sets T = k + 1, and R is the remainder before that bin.
A scan in which the remainder stays at zero or above gives T = 0. The scan
always runs to word 0, because it clears the histogram as it goes. An
over-budget stripe (48N > G) starts with a negative remainder, so it gives
T = 768, and R is set to 0.

The result of a stripe is valid 398 clocks after the last beat of its last
record is taken from a lane, when no other record and no scan is in progress
(``make test-rate-alloc``), whatever the priorities of its cubes. The
specification's limit is 400 clocks. Records of other lanes that the arbiter
takes first add up to 50 clocks each, and a running scan of the other parity
up to 400. The coding of one stripe takes millions of clocks at the flight
rate, so the search is hidden behind the coding of the next stripe and only
delays the first packet of its own stripe.

After reset the allocator writes zero into both histograms, which takes 384
clocks, and keeps ``hull_ready_o`` low meanwhile. ABORT clears the counters,
the results and any scan at once. The allocator then takes and discards
hull beats until the cube loader and every lane are idle (``lanes_idle_i``),
because a lane sends a hull record to its end once its header has been taken,
and clears both histograms in the same way.

Memory errors
-------------

Each histogram reports the errors of its reads to control on its own
``ecc_o`` event, three clocks after the read. An uncorrectable error carries
the tag of the stripe open on that parity. The tag holds from the stripe's
first segment to the end of its scan, so it covers every update and scan
read of the stripe, and the stripe's record is flagged before its result is
valid. The word is used as read, so the threshold and leftover of that
stripe can be wrong. An error read during an abort carries no tag. An
update writes the word back with new check bits and the scan writes it back
as zero, so a flipped word is not seen again after the read that follows
those writes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - clk_i, rst_ni
     - in
     - engine clock and synchronized reset
   * - abort_i
     - in
     - one-clock abort
   * - lanes_idle_i
     - in
     - no lane holds a cube and the cube loader is idle, so no more hull
       records can come
   * - records_i
     - in
     - stripe record table (mode, band count, budget, parity)
   * - hull_valid_i, hull_ready_o, hull_i
     - in, out, in
     - one ``hull_beat_t`` stream per lane
   * - result_valid_o, result_o
     - out
     - ``alloc_result_t`` per parity (threshold, leftover, over budget)
   * - result_release_i
     - in
     - per parity, clears the result once the packetizer has cut the
       stripe's last cube
   * - idle_o
     - out
     - no record in the queues or the pipeline, no scan running and no
       result held. The clearing of the histograms does not count, because
       it ends long before a lane can deliver a record, so the engine is
       idle from reset on.
   * - ecc_o
     - out
     - one ``ecc_event_t`` per histogram, indexed by parity, to control's
       sources ``EccRateAllocFirst`` and ``EccRateAllocFirst`` + 1

Packetizer
----------

In fixed-rate mode the packetizer reader waits for the result of the
stripe's parity before it sizes the stripe's first packet. For each cube it
reads the whole hull record (the header beat and one beat per point), runs
every point through the same segment logic (``lmj_rate_alloc_slope``) with
the cube's priority from its stripe's copy of the table, keeps l_c and E_c,
and computes p_c from the running leftover R_c, which it keeps across the
cubes of the stripe. The payload length is then bounded by the slot (control
chapter), and the payload is read from the slot. The header's payload length
and bit 4 follow, and the packet length is 48 + u(p_c). The reader releases
the result after the last cube of the stripe.

Cube cap
--------

The lanes need a cap in bytes, which dispatch computes with the share unit
(``lmj_ctrl_share``) in 41 clocks a stripe, one cap for each priority, as
the control chapter describes. The share unit has no other output. The packetizer does not use
it, because the allocator decides every fixed-rate payload.

Verification
------------

``make test-rate-alloc`` runs the allocator's testbench on six seeds in
Verilator, with line coverage, and in the four-state simulator from a
random start state. Four lane models send hull records back to back or with
gaps, and the allocator's ready stalls them. The points are shaped like
coded cubes, or have distortion steps up to 2^62, or are only one to three
points long, and half the streams run past their last hull point. Stripes
of both parities are in flight at once, with the last cube of a stripe held
back so that cubes of the next stripe finish first, and a fifth of the
stripes in one run are lossless or fixed quality. Budgets cover over
budget, exactly the headers, above the content and random fills in
between.

The testbench computes T, R and the over-budget flag from the rules of the
algorithm chapter, summing C(k) directly for every k, and checks every
result, that it arrives only after the stripe's last record, that it is
held until released and that the release clears it. It also checks ABORT
with records of two stripes in flight, a reset in mid-traffic, and that no
beat is taken in reset or in the 384 clocks of clearing after it, from the
first clock on, while the allocator reports idle. The search latency is
measured on stripes sent alone.

Every cube of the random traffic, of the memory error stripes and of the
abort has a random priority from a generator of its own, so the rest of the
stimulus of a seed is the same as before priorities were added. The
reference moves each segment's bin to min(b_h + 16w, 767) before the running
minimum and keeps the tail in bin 0. The four stripes sent alone at the
start have priority zero, so their thresholds and leftovers are those of the
design without priorities, seed by seed. Four more stripes sent alone have
random priorities. Two stripes of priority-3 cubes whose first segments lie
in bins 712 to 737 reach the clamp, with budgets that end exactly at bin 767
and one byte short of it. A stripe of priority-3 cubes with tails has a
budget that ends exactly at bin 1, so a tail moved up with its cube would
raise the threshold to 49.

Memory errors are injected into the histogram macros while two stripes of
48 cubes build. A data bit of every word of both histograms is flipped and
later put back where no write has replaced it, and then two check bits of
every word are flipped, which leaves the data exact, so the results must
still equal the reference. A model of the words flipped, read and written
predicts every event on ``ecc_o``, its kind and its tag, clock by clock,
and every flipped word must be read or written by the end of both scans.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-rate-alloc``, six seeds, both simulators
     - every check passed (8,792 to 14,757 per seed)
   * - search latency of a stripe sent alone, with or without priorities
     - 398 clocks
   * - segments clamped at bin 767 in one seed
     - 118 to 138
   * - largest result latency with other records and scans in progress
     - 701 clocks

