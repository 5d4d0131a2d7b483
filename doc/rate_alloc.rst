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
``last``. A record beat leaves the recorder only when both the stream writer
path and the side port have room, so the record written to the slot is the
same as before, byte for byte. The lane adds the stripe tag of its cube. The
record is offered for every cube, whatever the mode, and the allocator
discards records of stripes that are not fixed rate.

The record of a cube reaches the allocator when the hull is complete, before
its last stream bytes are written, and the allocator needs no other report
from the lane. At most 49 beats per cube arrive, and a lane codes a cube
for thousands of clocks, so the side port adds no measurable stall.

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
     - differences to the previous point, leading-one positions and three
       mantissa bits, bin b_h, running minimum a_h, padded byte count, tail
       segment after the last point when S is beyond it
   * - histogram update
     - read, add and write of one bin per clock, with forwarding from the
       two writes in flight
   * - histograms
     - one ``lmj_ram_1r1w`` per stripe parity, 384 words of two 32-bit bins
       (bin 2w in bits 31:0 and bin 2w + 1 in bits 63:32 of word w)
   * - stripe counters
     - records taken per parity, compared with B of the stripe record
   * - scanner
     - reads one word (two bins) per clock from word 383 down, accumulates
       C(k), finds T and R, and writes each word back as zero
   * - results
     - threshold, leftover and over-budget flag per parity, valid until the
       packetizer releases them

The parity of a stripe is its ``stream_area`` in the stripe record. Cubes of
stripe s + 1 have the other parity, so they are coded and counted while
stripe s waits for its last cube. A histogram of one parity is used again
only by stripe s + 2, which control dispatches only after the last packet of
stripe s is published, and the scan has left that histogram at zero by then.

The segment stage needs no division. Bins are at most 767 and the tail goes
into bin 0, so no value is clamped. A bin holds at most the padded bytes of
256 slots, which fits 32 bits for every slot size the LPDDR address space
allows, and C(k) is carried in 40 bits.

Scan
----

The scan of a parity starts when its stripe counter reaches B and the last
segment of the stripe has been written into the histogram. The scanner
serves one parity at a time, in the order the stripes complete. Word w gives
bins 2w + 1 and 2w, which are compared against G - 48N in that order in the
pipeline behind the RAM read. The first bin k whose addition would exceed
G - 48N sets T = k + 1, and a scan that never exceeds it gives T = 0. The
scan always runs to word 0, because it clears the histogram as it goes. An
over-budget stripe (48N > G) is scanned in the same way and gives T = 768
and R = 0.

The result of a stripe is valid at most 400 clocks after the last beat of
its last record is taken from a lane, when the scanner is free. A scan of
the other parity that is already running can add at most 400 clocks. The
coding of one stripe takes far longer at the flight rate, so the search is
hidden behind the coding of the next stripe and only delays the first
packet of its own stripe.

After reset and after ABORT the allocator writes zero into both histograms,
which takes 384 clocks, and keeps ``hull_ready_o`` low meanwhile. ABORT also
clears the counters, the queues and the results.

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
     - no record in the queues or the pipeline, and no scan running

Packetizer
----------

In fixed-rate mode the packetizer reader waits for the result of the
stripe's parity before it sizes the stripe's first packet. For each cube it
reads the whole hull record (the header beat and one beat per point), runs
every point through the same segment logic (``lmj_rate_slope``), keeps l_c
and E_c, and computes p_c from the running leftover R_c, which it keeps
across the cubes of the stripe. It then reads the payload as before. The
header's payload length and bit 4 follow, and the packet length is
48 + u(p_c). The reader releases the result after the last cube of the
stripe.

Cube cap
--------

The lanes still need a cap in bytes, so the division by B that the share
unit made moves into dispatch (``lmj_ctrl_dispatch``), with the same result
and the same 38 clocks. The share unit and its payload limit are removed,
because the allocator decides every fixed-rate payload.
