Cube path
=========

The cube writer stores the transform output in LPDDR in the cube layout of
the algorithm chapter, and the cube loader reads one cube back into a lane's
idle buffer in partition order with its octree words. Both are AXI4 clients
of the LPDDR port with 128-bit data and INCR bursts of 16-byte beats that
never cross a 4 KB page. The writer uses all four IDs of its two low ID bits,
and the loader uses ID 0.

Cube writer
-----------

Each of the three along-track pair streams enters a stage register that
converts both coefficients to 20-bit sign-magnitude words. The low and the
high row of the pair then go to two row collectors of their own, so a level
takes one pair (two coefficients) per clock. A collector gathers the
subband row runs of one band-line (one band, one Mallat line) in a row
store of two band-lines (four at level 3) and counts the coefficients of
each of its 32 runs (cross-track half and cube column j). A run is complete
when its count reaches 16, 8 or 4 (levels 1, 2 and 3), whatever order its
pixels arrived in. The run's number then waits in a queue deep enough for
every run of the other band-lines of the store (32 entries, 96 at level 3),
so the bus stays busy while the runs of a band-line whose pixels arrive out
of order are still incomplete. Complete runs are read
back two coefficients a clock (even and odd pixels are in separate banks),
placed in a three-beat window at their byte offset with byte strobes, and
queued with their address.

An arbiter takes one run a clock from the six collectors. A collector whose
next band-line would find the oldest band-line of its store still unsent
goes first. Otherwise level 1 goes before level 2 and level 2 before level
3, and the two collectors of a level take turns. A stalled level-1 pair
stalls the transform input at once, while a deeper level stalls it only
after its queue of LLL samples in the transform has filled. The
address stage raises AW only for a run whose data is held whole, and issues
a second burst where the run crosses a 4 KB page. Each burst's beats enter a
two-entry queue for the W channel in the clock its address is accepted,
because the LPDDR port takes a granted burst's beats without waiting. An
address once raised stays valid and unchanged until it is accepted. At most
``Cfg.lpddr_max_writes`` bursts are outstanding. Bursts take IDs 0 to 3 in turn. The stripe tag of each
burst is kept in a queue of its ID, and a B response takes the tag from the
queue of its own ID, because responses keep their order within an ID only.
Each tag counts its bursts from AW to B.

.. list-table:: Writer ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - abort_i
     - in
     - one-clock abort from control
   * - draining_i
     - in
     - high from the abort until control ends the drain
   * - records_i
     - in
     - stripe record table, ``coef_buffer`` and ``layout.coef_base`` place
       the stripe
   * - pair_valid_i, pair_ready_o, pair_i
     - in
     - ``dwt_pair_t`` from the along-track stages, index 0 is level 1
   * - axi_req_o, axi_rsp_i
     - out, in
     - write-only AXI4 client (ar_valid low, r_ready and b_ready high)
   * - done_o
     - out
     - ``coef_done_t``, one clock per completed stripe
   * - aborted_o
     - out
     - ``tag_event_t``, one clock per aborted stripe
   * - idle_o
     - out
     - no coefficient held, no write outstanding and no done or abort event
       still to be given
   * - ecc_o
     - out
     - ``ecc_event_t`` of the six row stores, an uncorrectable read tagged
       with the stripe of the run read
   * - saturated_o
     - out
     - coefficients clipped in the clock, 0 to 6, for STAT_SATURATED

The address of a run is COEF_BASE + coef_buffer x 0x00A00000 + c x 40,960
+ 2.5 x i, where i is the cube index of the run's first coefficient and
COEF_BASE is the one carried in the stripe's record, so stripes of jobs with
different layouts can be in the writer together. The first beat address is
rounded down to 16 bytes.

Input order
~~~~~~~~~~~

Within a level, the low-row coefficients of one band-line must all arrive
before any low-row coefficient of another band-line, and likewise for the
high rows. Pixel order within a band-line is free. The band-lines take the
parts of the row store in turn, and a new band-line is taken only when the
runs of the band-line that last used its part have been read out, otherwise
the level is stalled.
A band-line left with a partial run is an assertion failure.

Completion
~~~~~~~~~~

A pair with ``last`` or ``abort`` places an end marker behind the runs of its
tag in both collectors of its level. A stripe is done when the markers of all
six collectors have passed the address stage and every write response of the
tag has returned. ``lpddr_error`` is set when any of those responses was not
OKAY, and ``saturated`` when a magnitude above 524,287 was clipped. An abort
marker clears the partial runs of the level, runs of the aborted tag that
reach the address stage afterwards are dropped (the second burst of a split
run included), and the stripe completes on ``aborted_o`` instead of
``done_o``.

Job abort
~~~~~~~~~

``abort_i`` drops every stripe the writer holds. The stage registers and the
row collectors are emptied, and from that clock on the runs queued for the
address stage are dropped unwritten. An address raised in the clock before
the abort and not yet accepted stays valid and unchanged until it is, as AXI
requires, so the writer starts at most one burst after the abort. When that
burst is the first of a run that crosses a page, the second is not issued.
Every burst that starts gets all its beats, and BREADY stays high, so every
response returns. The completion state of every tag is cleared, and no
``done_o`` or ``aborted_o`` follows the abort, also for a stripe whose last
response returned in the abort clock. Control frees every record slot and
coefficient buffer when the drain ends, so the dropped stripes need no
event.

While ``draining_i`` is high, ``pair_ready_o`` is high at all three levels
and every pair is discarded, marker pairs included, so the transform can
empty. A write response that returns during the drain sets no flag.
``idle_o`` rises once the last response is back, and control ends the drain
only after that.

The testbench aborts twice. The first abort comes while the write limit is
filled behind held responses and level 1 is stalled with runs queued, after
another stripe has ended level 3 with its own abort marker, and one of the
responses that return in the drain is an error. The second comes while the
slave holds AWREADY low under a raised address, which must stay raised for
300 clocks and then be the only burst the writer starts. In both, the
remaining pairs of the dropped stripes arrive during the drain and must be
taken in the clock they are offered, and the drain ends when the writer has
been idle for four clocks. A whole stripe then follows on the tag and buffer
of a dropped stripe, with level 3 driven last, and must be done only after
its last response, unflagged and exact in every byte.

Measured rate
~~~~~~~~~~~~~

The writer does not meet the rate of the specification at write response
latencies of 40 to 300 clocks. Every stage must take one sample per clock,
so the along-track stage of level 1 emits one pair (two coefficients) per
clock for the duration of every other line, and a stalled pair stalls the
transform input. The writer takes about 690 such pairs per 1,000 clocks
alone and 722 with levels 2 and 3 mixed in, which holds the transform input
to 838 samples per 1,000 clocks. The specification gives the LPDDR read
latency and the write back-pressure but no write response latency, and the
testbench takes the read latency range for it.

The testbench model of LPDDR asserts AW and W ready in 75 % of clocks and
returns each write response 40 to 300 clocks after its last beat, uniformly
drawn. Responses of different IDs return in the order they fall due, and
responses of one ID in issue order. Level 1 alone is driven with a pair on
every clock. In the mixed case each level takes one input sample per clock,
emits pair m with every sample of line 2m + 2 and the last pair with line
Y - 1, and passes its LLL samples to the next level. The rate counts the
clocks on which a level-1 pair was offered. The testbench parameter
``MaxWrites`` sets the write limit, and the plusargs ``latency_min`` and
``latency_max`` set the latency range.

.. list-table:: Level-1 pairs per 1,000 clocks, seed 1
   :header-rows: 1

   * - Response latency (clocks)
     - ``lpddr_max_writes``
     - Level 1 alone
     - Levels mixed
     - Transform input samples per 1,000 clocks
   * - 40
     - 16
     - 1,000
     - 1,000
     - 1,000
   * - 2 to 81
     - 16
     - 1,000
     - 1,000
     - 1,000
   * - 40 to 300
     - 16
     - 693
     - 722
     - 838
   * - 40 to 300
     - 32
     - 1,000
     - 988
     - 993

The limit is the number of writes in flight. A level-1 run is one burst of
three beats, so one pair per clock needs 0.125 bursts per clock from level 1
alone and about 0.22 while levels 2 and 3 emit at the same time. Sixteen
writes at a mean occupancy of 180 to 200 clocks carry about 0.085 bursts per
clock. Responses of one ID return in order, which adds to the occupancy, and
four IDs are all a client has.

Runs cannot be merged into longer bursts. The low and high rows of a pair
fall in different subbands (4,096, 512 or 64 coefficients apart at levels 1,
2 and 3). The runs that are contiguous in LPDDR are lines 2k and 2k + 1 of
one band in one subband, and they come from pairs 2k and 2k + 1, which are
emitted a line pair apart. Merging them would need a store of one line in
every row collector, up to 2.6 Mbit in each level-1 collector with 256
bands. Holding the rate therefore needs more writes in flight (32 is enough
for level 1 alone, not for the mixed case) or such a line store.

A 9/7 level emits pair m with line 2m + 4 and its last pair from the tail
after line Y - 1, so its levels overlap differently. The testbench also
drives a 9/7 stripe at one sample per clock with write responses 2 to 81
clocks after the last beat, as in the top-level LPDDR model, and lets each
level queue at most 12 LLL samples for the next, and the case fails if the
input is ever held. For stretches of a band-line all three levels emit at
once, and level 3, with a burst for every four coefficients, then asks for
up to 0.5 bursts per clock, while sixteen writes at the mean occupancy of
about 52 clocks carry about 0.31. With a round-robin arbiter and two
band-lines at every level the input was held for 1,437 clocks in 262,144
samples with seed 1 (994 samples per 1,000 clocks), and level 3's backlog
held level 2 and through it level 1. With the order above and four
band-lines at level 3 the input is never held, with seeds 1 to 5, alone and
through the LPDDR port. In a copy of the testbench with the latency range
widened, seed 1 still ran without a held clock at 2 to 100 clocks, and the
input was held for 269 clocks at 2 to 110.

Cube loader
-----------

A job is read as 160 bursts of 16 beats at coef_addr + 256n. A burst is
issued only when the 256-beat staging ring has room for all of it, which
also keeps at most 16 bursts outstanding. An unpacker takes beats from the
ring in order into a bit accumulator, cuts one row pair (lines 2m and 2m+1
of one band of a subband, 8, 16 or 32 coefficients) at a time and writes one
leaf word a clock (FillLeaf, we = 1). The leaf address interleaves the band,
line-pair and pixel-pair bits of the coefficient's position, most
significant first.

When the cube is unpacked, the sweep reads the 4,096 leaf words in address
order (FillLeaf, we = 0). Eight consecutive leaves form a set of 32, eight of
those a set of 256, and eight of those a level-1 subband, so the octree words
complete in order and are written (FillOctree) ahead of further reads. The
plane count of a set is taken from the OR of its magnitudes. FillDone follows
the last octree word, and ``loaded_valid_o`` is raised for the lane on the
next clock.

The unpacker starts a cube only when the lane reports ``buffer_free`` and the
sweep is not working on that lane, so the next cube is read and unpacked
while the current one is swept.

.. list-table:: Loader ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - abort_i
     - in
     - one-clock abort from control
   * - records_i
     - in
     - stripe record table, ``bands`` tells the last cube of a stripe
   * - job_valid_i, job_ready_o, job_i
     - in
     - ``cube_job_t`` from control
   * - axi_req_o, axi_rsp_i
     - out, in
     - read-only AXI4 client (aw_valid and w_valid low, r_ready high)
   * - fill_o, fill_rsp_i
     - out, in
     - one ``fill_req_t`` and ``fill_rsp_t`` per lane, with read data one
       clock and the uncorrectable flag three clocks after a leaf read
   * - loaded_valid_o, loaded_o
     - out
     - per-lane valid with ``loaded_cube_t``
   * - buffer_release_o
     - out
     - last read of cube B - 1 of the stripe has returned
   * - cube_read_done_o, cube_read_tag_o, cube_read_cube_o
     - out
     - last read of a cube has returned
   * - idle_o
     - out
     - no abort draining, no job held, no read outstanding, no beat staged,
       nothing being unpacked, swept or reported
   * - ecc_o
     - out
     - staging buffer errors and uncorrectable leaf reads of the sweep
       (``ecc_event_t``), each uncorrectable one tagged with the cube that
       took or swept the word

A job that names a lane whose ``buffer_free`` is low waits at the head of
the unpacker, and the jobs behind it wait too, because cubes are unpacked in
job order. Reads of the waiting cube go on until the staging ring is full.

With read latencies of 40 to 300 clocks in order and 30 % of R slots taken
by another reader, the testbench measures 8,949 clocks from the first job to
the first loaded cube and 4,682 clocks per cube after it.

A beat that returns with SLVERR or DECERR is staged with a flag bit beside
its 128 data bits, and the unpacker ORs the flag of every beat of a cube into
the cube's load error (``lpddr_error`` of ``loaded_cube_t``). An
uncorrectable error in a staging word sets the same load error. The check
reports the word one clock after its data, while the unpacker still holds
the cube that took it, and the event on ``ecc_o`` carries that cube's tag.
Words are read only by an active unpacker, so every uncorrectable event of
the loader is tagged, and a word staged while its cube waits for a lane
buffer is checked after the cube has started. A corrected error is reported
on ``ecc_o`` and has no other effect.

The sweep sets the same load error when the lane flags a leaf read as
uncorrectable (``uncorrectable`` of ``fill_rsp_t``), and the event on
``ecc_o`` carries the tag of the cube being swept. The flag comes three
clocks after the read. The last leaf completes three sets, and their octree
writes keep the sweep running until that leaf's flag is back, so no flag
arrives after FillDone. Octree words of the buffer being loaded are only
written, never read. When a staging word and a leaf read are uncorrectable
in the same clock, both cubes take the load error. The staging and sweep
events are joined by ``lmj_ecc_merge``, so the error is counted once and
both tags are sent, the second one clock after the first. Both stripes are
then logged and flagged, and each cube's packet has trailer bits 1 and 2, as
after a single error.

Abort
~~~~~

``abort_i`` drops every cube the loader holds. No read address is raised
from that clock on, except that an address already raised and not yet
accepted stays valid and unchanged until it is, as AXI requires. The job
queue is emptied once no address is raised. The unpacker and the sweep
return to idle and write no further fill request, so no ``loaded_valid_o``,
``cube_read_done_o`` or ``buffer_release_o`` follows the abort. A cube whose
FillDone is written in the abort clock is not reported. RREADY stays high,
and every beat that returns after the abort is discarded. ``idle_o`` rises
once the last outstanding burst has returned and the flags of the sweep's
last leaf reads are back. A staging word checked in the clock after the
abort is still counted on ``ecc_o`` with the tag of the cube that took it.

A lane buffer left partly filled keeps ``buffer_free`` high, and the next
cube loaded into it writes every leaf and octree word again. Control's drain
waits for ``idle_o``, and so does the rate allocator's abort, because a cube
loaded after the abort would otherwise reach a lane and send hull records
to an allocator that has already finished its abort.
