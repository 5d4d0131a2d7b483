Cube path
=========

The cube writer stores the transform output in LPDDR in the cube layout of
the algorithm chapter, and the cube loader reads one cube back into a lane's
idle buffer in partition order with its octree words. Both are AXI4 clients
of the LPDDR port with 128-bit data, a single ID (0 in the two low bits) and
INCR bursts of 16-byte beats that never cross a 4 KB page.

Cube writer
-----------

Each of the three along-track pair streams enters a stage register that
converts both coefficients to 20-bit sign-magnitude words. The low and the
high row of the pair then go to two row collectors of their own, so a level
takes one pair (two coefficients) per clock. A collector gathers the
subband row runs of one band-line (one band, one Mallat line) in a
double-buffered row store and counts the coefficients of each of its 32
runs (cross-track half and cube column j). A run is complete when its count
reaches 16, 8 or 4 (levels 1, 2 and 3), whatever order its pixels arrived
in. Complete runs are read back two coefficients a clock (even and odd
pixels are in separate banks), placed in a three-beat window at their byte
offset with byte strobes, and queued with their address.

A round-robin arbiter takes one run a clock from the six collectors. The
address stage raises AW only for a run whose data is held whole, and issues
a second burst where the run crosses a 4 KB page. The data then waits in a
two-entry queue for the W channel. At most ``Cfg.lpddr_max_writes`` bursts
are outstanding, and the stripe tag of each is kept in issue order so that
the in-order B responses can be counted per tag.

.. list-table:: Writer ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - records_i
     - in
     - stripe record table, ``coef_buffer`` selects the stripe buffer
   * - pair_valid_i, pair_ready_o, pair_i
     - in
     - ``dwt_pair_t`` from the along-track stages, index 0 is level 1
   * - coef_base_i
     - in
     - COEF_BASE register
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
     - no coefficient held and no write outstanding

The address of a run is COEF_BASE + coef_buffer x 0x00A00000 + c x 40,960
+ 2.5 x i, where i is the cube index of the run's first coefficient. The
first beat address is rounded down to 16 bytes.

Input order
~~~~~~~~~~~

Within a level, the low-row coefficients of one band-line must all arrive
before any low-row coefficient of another band-line, and likewise for the
high rows. Pixel order within a band-line is free. A new band-line is taken
into the other half of the row store only when the runs of the band-line
before the previous one have been read out, otherwise the level is stalled.
A band-line left with a partial run is an assertion failure.

Completion
~~~~~~~~~~

A pair with ``last`` or ``abort`` places an end marker behind the runs of its
tag in both collectors of its level. A stripe is done when the markers of all
six collectors have passed the address stage and every write response of the
tag has returned. ``lpddr_error`` is set when any of those responses was not
OKAY, and ``saturated`` when a magnitude above 524,287 was clipped. An abort
marker clears the partial runs of the level, runs of the aborted tag that
reach the address stage afterwards are dropped, and the stripe completes on
``aborted_o`` instead of ``done_o``.

Measured rate
~~~~~~~~~~~~~

The testbench drives level 1 with a pair on every clock, levels 2 and 3 at
60 % and 40 %, W ready 75 % of clocks and AW ready 80 %. Write responses
return in order.

.. list-table::
   :header-rows: 1

   * - Write response latency (clocks)
     - Level-1 pairs per 1,000 clocks
   * - 40
     - 760
   * - 40 to 300
     - 383

With responses in order, one run a burst and 16 bursts outstanding, the rate
is bound by the response latency, so full level-1 rate is reached only at
short latencies.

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
     - one ``fill_req_t`` and ``fill_rsp_t`` per lane
   * - loaded_valid_o, loaded_o
     - out
     - per-lane valid with ``loaded_cube_t``
   * - buffer_release_o
     - out
     - last read of cube B - 1 of the stripe has returned
   * - cube_read_done_o, cube_read_tag_o, cube_read_cube_o
     - out
     - last read of a cube has returned

With read latencies of 40 to 300 clocks in order and 30 % of R slots taken
by another reader, the testbench measures 8,958 clocks for the first cube
and 4,682 clocks per cube after it.
