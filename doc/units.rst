Units and internal interfaces
=============================

The engine is a straight pipeline of units joined by valid/ready streams and a
few event signals. Shared types are in ``lmj_pkg``, and every unit takes the
configuration struct ``lmj_pkg::cfg_t`` as parameter ``Cfg``. A transfer
happens on a clock edge where valid and ready are both high. Valid never
depends combinationally on ready, and payload is stable while valid is high
and ready is low.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - lmj_engine
     - top level
   * - lmj_control
     - APB registers, job context, stripe records, buffer and area
       management, cube dispatch, statistics, interrupt
   * - lmj_ingest
     - sensor stream, line checks, fill, input FIFO, level shift, stripe start
   * - lmj_lift, lmj_lift_scale
     - lifting arithmetic shared by the three axes (the first or second
       predict and update pair, and the 9/7 scaling)
   * - lmj_dwt_spectral
     - lifting across the bands of a segment, one per level, built from a
       front (positions, slots and tails), a store port and the lifting
   * - lmj_dwt_cross
     - lifting along a band-line, one per level
   * - lmj_dwt_along
     - lifting across the lines of a stripe, one per level
   * - lmj_cube_writer
     - sign-magnitude conversion, cube layout, LPDDR writes
   * - lmj_lpddr_port
     - one AXI4 master shared by four clients
   * - lmj_cube_loader
     - LPDDR cube reads, leaf words, octree sweep
   * - lmj_lane
     - cube store, sequencer, coder, pass recorder, stream writer
   * - lmj_stream_arbiter
     - merges the four lanes' stream writes into one LPDDR client
   * - lmj_rate_alloc
     - slope histograms by stripe parity, threshold search (chapter
       ``rate_alloc.rst``)
   * - lmj_packetizer
     - cube cut, packet header, payload, trailer, CRC, rings

Stripe records
--------------

Ingest writes a stripe's record (``stripe_rec_t``) into one of eight record
slots when the stripe starts, and the slot number (``tag_t``) travels with the
stripe's data. Control holds the table and broadcasts it to every unit as
``records_i``. A unit reads the band count, filter, mode, budget and LPDDR
layout (``layout_t``, the job's COEF_BASE, STREAM_BASE and SLOT_BYTES) of
the stripe it is working on from ``records_i[tag]`` and never from the job
registers, so stripes of two jobs with different layouts can be in the
engine together. Flags are set in the table by event inputs of control. A
slot is freed when the stripe's last packet is published or the stripe is
dropped. Control offers ingest a stripe start only when a record slot and a
coefficient stripe buffer are both free.

Transform streams
-----------------

``dwt_beat_t`` carries one coefficient with its position at the stage's
level: band (segment k and index s within it), pixel and line, the stripe tag,
``first`` on the stripe's first beat, ``last`` on its last beat, and
``abort`` on a marker beat that ends the stripe early (the data and position
of a marker are not used). Ingest emits every stripe complete and in order:
32 lines, each of B band-lines of 512 pixels.

Spectral and cross-track stages take one beat per clock and emit one beat
per clock, with the axis they transform renumbered to Mallat order. Their
output order is free and stated by each stage, because consumers place
coefficients by their position fields. Every stage keeps in_ready high while
its output is accepted, so it sustains one sample per clock indefinitely, and
it drains a stripe's tail without further input.

The along-track stage emits ``dwt_pair_t``: the low and high output rows of
one line pair at one position, each with its own valid bit and Mallat line.
Coefficients of the LLL subband of levels 1 and 2 go out on a second,
``dwt_beat_t`` port to the next level, with the band renumbered as the
next level counts it. Everything
else goes to the cube writer.

.. list-table:: Transform stage ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - records_i
     - in
     - stripe record table
   * - in_valid_i, in_ready_o, in_i
     - in
     - ``dwt_beat_t`` input
   * - out_valid_o, out_ready_i, out_o
     - out
     - ``dwt_beat_t`` output (spectral, cross-track)
   * - pair_valid_o, pair_ready_i, pair_o
     - out
     - ``dwt_pair_t`` to the cube writer (along-track)
   * - next_valid_o, next_ready_i, next_o
     - out
     - LLL ``dwt_beat_t`` to the next level (along-track, levels 1 and 2)
   * - idle_o
     - out
     - the stage holds no stripe data

Cube path
---------

The cube writer takes the three along-track pair streams, converts to
sign-magnitude, and writes each subband row run (16, 8 or 4 coefficients)
at its place in the cube layout with byte strobes, splitting at 4 KB
boundaries. It reports ``coef_done_t`` for a tag once the last pair of the
stripe at all three levels has been written and every write response for it
has returned.

Control dispatches each cube of a complete stripe, in cube order, as a
``cube_job_t`` to the loader, naming a lane whose idle buffer is free and
carrying the cube's LPDDR address, slot address and size, mode and cap in
bytes. The loader reads the cube in 16-beat bursts against the free space in
its staging buffer, writes whole leaf words into the lane's idle buffer
(``fill_req_t``, kind FillLeaf, at the partition-order address), then sweeps
the buffer in address order (reads through the same port) and writes the 582
octree words (kind FillOctree). It ends with a FillDone request carrying
nothing and raises ``loaded_valid_o`` for the lane with ``loaded_cube_t``
(the job, the 22 root plane counts with subband t in bits [5t+4:5t], and
the top plane count). The loader
releases a coefficient stripe buffer to control after the last read of the
stripe's last cube.

Lane
----

A lane swaps buffers when it is free and its idle buffer holds a loaded cube.
The sequencer emits ``decision_t`` beats in the algorithm's order, at one per
clock in steady state: context decisions, bypass decisions, a DecPassEnd beat
after each pass, and DecCubeEnd when the algorithm is finished. A decision
carries its context in ``context_index`` and distortion events
(``new_significant``, ``refine_one`` with subband and plane). A pixel's
``new_significant`` rides on its sign decision, because the significance of
an implied last child is not coded. The coder takes a beat only when the sequencer offers one, and
tells the sequencer to stop when the cube ends early (cap or slot). The pass
recorder keeps the points, reduces them to the hull and hands the hull record
to the stream writer and, as ``hull_beat_t`` beats, to the rate allocator, which writes the stream into the slot during coding
and the hull record at the end, and reports ``cube_done_t`` after the last
write response.

Packetizer
----------

The packetizer takes ``cube_done_t`` reports, handles the cubes of each
stripe in cube order, reads each cube's hull record and payload from
its slot (LPDDR client 3), computes the payload length (from the hull record
and the allocator's threshold in fixed-rate mode), and writes header,
payload, padding and trailer to the data ring, then the descriptor. It
reports each published packet and each finished stripe to control, which
frees the stripe's stream area and record slot.
