Control and packetizer
======================

Control (``lmj_control``) holds the register file, the job context, the
stripe record table and the bookkeeping of coefficient buffers, stream areas
and lanes. The packetizer (``lmj_packetizer``) turns finished cubes into
packets in the data ring and publishes their descriptors. Both take
``lmj_pkg::cfg_t`` as ``Cfg`` and run on the engine clock with the
synchronized reset. Control takes its APB and bad-pixel map request and
response types as type parameters (``apb_req_t``, ``apb_rsp_t``,
``map_req_t``, ``map_rsp_t``), by default those of ``lmj_pkg``.

Register access
---------------

The APB4 slave answers with one wait state, except for BADPIX_DATA. The
access is decoded in the first clock of the access phase, and PREADY, PRDATA and PSLVERR come from
registers in the second. PREADY is low while the block is in reset. PPROT is
ignored. Write strobes select byte lanes of the read-write registers, of
IRQ_STATUS (write one to clear) and of CTRL (bit 0 and bit 1 act only with
PSTRB[0]). PSLVERR is set for an address not in the register map, for an
address that is not word aligned and for a write to a read-only register.
Such an access has no effect. CTRL reads 0 without an error.

Bits that a register does not hold read 0. Some registers drop bits that
the interface requires to be zero, so a written value reads back aligned.

.. list-table::
   :header-rows: 1

   * - Register
     - Stored bits
   * - JOB_BANDS
     - 8:0
   * - JOB_MODE
     - 1:0, 4, 12:8, 24:16
   * - JOB_STRIPES, DESC_CONS
     - 15:0
   * - JOB_ID
     - 7:0
   * - COEF_BASE, STREAM_BASE, SLOT_BYTES
     - 31:12
   * - DRING_BASE, DESC_BASE
     - 31:4
   * - IRQ_ENABLE
     - 5:0
   * - BADPIX_INDEX
     - 11:0
   * - all other read-write registers
     - 31:0

Bad-pixel map access
--------------------

The bad-pixel map is held by ingest. Control reaches it through
``map_req_o`` and ``map_rsp_i`` and raises a request only while STATUS bit 2
(engine idle) is set. Any access to BADPIX_INDEX or BADPIX_DATA while bit 2
is clear completes with one wait state and PSLVERR, reads 0, raises no
request and leaves the index and the map unchanged.

A BADPIX_DATA access raises ``map_req_o.valid`` in the clock after its
decode, with ``write`` from PWRITE, ``index`` from BADPIX_INDEX and
``data`` from PWDATA, and holds the request unchanged until
``map_rsp_i.done``. The request is dropped in the clock after done, and
PREADY is high in that clock, with ``map_rsp_i.data`` on PRDATA for a read
and 0 for a write. An access therefore takes two wait states more than the
number of clocks from the request to done, which is three with ingest's map.
BADPIX_INDEX steps by one, modulo 4,096, in the same clock. PSTRB is ignored,
because the map takes whole words.

Job control
-----------

The job registers are checked every clock, and the result is used when
START is written. START is accepted when ingest and every transform stage
are idle, no abort is draining, and the registers pass these checks:

* JOB_BANDS is a multiple of 16 from 16 to 256;
* the mode is 0, 1 or 2, and a lossless job uses the 5/3 filter;
* SLOT_BYTES is at least 4,096, and at least 409,600 in a lossless job;
* DRING_SIZE is a power of two of at least 4,096, and at least SLOT_BYTES;
* DESC_COUNT is a power of two from 2 to 32,768;
* JOB_STRIPES is at least 1.

An accepted START copies the job registers into the job context, which is
the record template handed to ingest (``job_rec_o``, ``job_stripes_o``) with
a one-clock ``job_start_o``. COEF_BASE, STREAM_BASE and SLOT_BYTES are
copied into the template's ``layout`` field, so every stripe record carries
the layout of its own job. JOB_MODE bit 24 goes into the template's
``badpix`` field in the same way. Dispatch, the cube writer and the packetizer read
the layout from the record of the stripe they work on, never from the
registers, because a later job can start with another layout while earlier
stripes are still coded or cut. The CUBE_PRIORITY table is copied in the same
clock into a 512-bit register of the job context (see Priority caps).
CUBE_PRIORITY writes after START therefore change only the next job. A refused START sets STATUS bit 3,
IRQ_STATUS bit 5 and logs reason 9 for a lossless job with the 9/7 filter,
reason 10 for a data ring smaller than SLOT_BYTES when every other check
passes, or reason 6 for any other refusal, with the JOB_ID register as the
job. A write that sets START and ABORT together is
taken as an abort and a refused START.

STATUS bit 0 is high while a job is in flight. A job ends when its last
packet is published, after its last stripe is dropped, or with a descriptor
error. The first two set IRQ_STATUS bit 1. Ends that arrive in one clock are
counted apart, so one job's last packet and the next job's untagged last drop
in the same clock end both jobs. Bit 2 is high when ingest, the transform, the cube path (loader,
lanes, cube writer) and the packetizer report idle, no record slot is in use, no
cube is being dispatched and no abort is draining.

A job whose last stripe is dropped ends once no stripe of it that was not
dropped holds a record, that is in the clock its last such stripe publishes
its last packet (``publish_i`` with ``publish_stripe_end_i``). A last stripe
dropped with a tag also keeps its job open until its ``coef_done_i``. With
nothing left, the job ends at an untagged drop and at the ``coef_done_i`` of
a tagged one. Control knows which records belong to the job because ingest
drops only stripes of the job it works on. The records written since the
latest accepted START form that job. When its last stripe is dropped (a
tagged drop of a record with ``last_stripe``, or ``drop_valid_i`` with
``drop_last_i`` and without ``drop_tagged_i``), each of those records that
still holds packets is given the set of them, and the job ends in the clock
that set becomes empty. Two jobs in flight can have the same JOB_ID, so the
records' ``job`` field is not used. Several jobs can wait this way at once,
each with its own set. ABORT clears the sets, so a job whose last stripe was
dropped before the ABORT sets IRQ_STATUS bit 1 only when the drain ends.

ABORT raises ``abort_o`` for one clock. Control stops granting stripes and
dispatching cubes, clears the job count and logs reason 7. At least four
clocks later, once ingest, the transform, the cube path and the packetizer
are all idle, it frees every record slot, coefficient buffer, stream area
and lane promise, and sets IRQ_STATUS bit 1. The same clock stops the
priority caps unit and clears the priority bank and the record slots'
pending caps, so a computation cut short gives no caps. The job context,
its table included, stays until the next START.

Stripe records and buffers
--------------------------

Control offers ingest a stripe start (``stripe_grant_o``) whenever a record
slot and one of the three coefficient buffers are free, naming the lowest
free of each. ``stripe_take_i`` claims both. Ingest then writes the record
with ``rec_write_i``. Event inputs OR flags into the table in the clock they
arrive.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect on the record of its tag
   * - ``flag_valid_i``
     - ``flag_set_i`` OR-ed into the flags, ``fill_segments_i`` and
       ``fill_columns_i`` into the fill masks
   * - ``coef_done_i``
     - lpddr_error and saturated OR-ed in, stripe queued for dispatch
   * - ``loader_error_i``
     - lpddr_error set
   * - ``ecc_i`` with ``has_tag``
     - ecc_error set, for every source that names a stripe, with or
       without ``double``
   * - ``drop_valid_i`` with ``drop_tagged_i``
     - dropped set
   * - ``publish_i`` with ``publish_stripe_end_i``
     - slot freed, stream area freed

A coefficient buffer is freed by ``buffer_release_i`` from the loader. A
dropped stripe that holds a tag keeps its slot and buffer until its
``coef_done_i``, because the transform may still carry its data. That event
then frees both without dispatching the stripe. The cube writer must
therefore report ``coef_done_i`` for a dropped stripe as well. A drop without
a tag (no free buffer at stripe start) only counts, logs and interrupts.
``drop_tagged_i`` is set only for a stripe that started with a grant and gets
a marker beat. A stripe closed by an overflow before its first beat has no
tag, and its drop must come without one, or a last stripe so dropped would
not end its job.

Priority caps
-------------

In a fixed-rate job each cube of priority w has its own cap in quarter
shares, cap_w = floor(cube_cap x 2^w x B / S), where S is the sum of 2^w over
the B cubes of a stripe (algorithm chapter, "Region-of-interest priority").
The four values depend only on the job, so ``lmj_ctrl_weight_caps`` computes
them once per job from the table, band count and cube cap of the job
context. It starts with ``job_start_o``, one clock after the accepted START,
so the decode of the APB write does not reach its registers.

In the start clock the unit sums 2^w over the 16 cubes of each segment and
keeps the 16 segment sums. In the next clock it adds the sums of the first
B/16 segments into S and forms the dividend cube_cap x B x 8. A restoring
divider then takes one quotient bit a clock, 20 bits in all, and no divide
operator is used. The quotient is floor(cube_cap x 8 x B / S), and cap_w is
that quotient shifted right by 3 - w, because floor(floor(x) / n) equals
floor(x / n) for an integer n. S lies between B and 8B, so every cap fits
eleven bits (at most 2,040). ``done_o`` is high for one clock 23 clocks after
``start_i`` (24 clocks after the accepted START), with ``caps_o`` final in
that clock. ``caps_o`` is held until the end of the next computation. A
``start_i`` while the unit is busy restarts it with the new inputs, and
``clear_i`` returns it to idle without a done pulse and with ``caps_o``
unchanged.

.. list-table:: Priority caps unit ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - clk_i, rst_ni
     - in
     - clock and asynchronous reset, active low
   * - clear_i
     - in
     - back to idle, from control's drain end after ABORT
   * - start_i
     - in
     - start of a computation, samples ``table_i``, ``bands_i`` and
       ``cap_i``; control's ``job_start_o``
   * - table_i
     - in
     - ``weight_table_t``, the 16 CUBE_PRIORITY registers
   * - bands_i
     - in
     - band count B, 16 to 256 in steps of 16
   * - cap_i
     - in
     - cube cap, 8 bits
   * - busy_o
     - out
     - a computation is running
   * - done_o
     - out
     - one clock, ``caps_o`` final
   * - caps_o
     - out
     - ``weight_caps_t``, cap_w for w = 0 to 3

Control fills the ``weight_caps`` field of every stripe record itself, and
the field of ``rec_i`` is ignored, because ingest copies the record template
at the job start, before the caps are known. A record written once the
caps are done takes them with the write. The first stripe can be recorded
within the 24 clocks, so a record written earlier is marked as waiting and
takes the caps in the clock of ``done_o``. A record written in the clock of
``job_start_o`` belongs to the new job and waits for its caps, and a
``done_o`` in that clock still serves the records of the job before. A new
job that starts while records wait leaves those records without caps, since
only a stripe that was dropped can have been recorded so shortly before
ingest turned idle. An assertion requires that dispatch never starts a
stripe whose record still lacks its caps.

Priority bank
-------------

Each record slot has a copy of its job's CUBE_PRIORITY table, so a later
START never changes the priorities of a stripe in flight. The bank holds 8
slots of 512 bits. It is written from the job context in the clock that
ingest writes the stripe's record (``rec_write_i``), together with one bit
that tells whether the table holds any priority other than 0. Cube
c = 16k + j of a slot is at bits 2c + 1:2c of its row, which are bits
2j + 1:2j of CUBE_PRIORITY_k. Reset and the drain end after ABORT clear the
bank.

The bank is built from flip-flops, not from a RAM. It holds only 4,096 bits,
it needs two read ports that answer in the next clock besides its write port,
and the platform's macros have one read port at most. Being flip-flops, the
bank carries no SECDED, which the specification asks only of RAMs.

Both read ports are registered, so each wide multiplexer ends in a flop.
The dispatch port gives the priority of the cube that dispatch will send
next. The packetizer's port takes ``weight_query_i`` (tag and cube) and
returns the priority on ``weight_o`` in the next clock. Queries may come
every clock.

Cube dispatch
-------------

Complete stripes are dispatched in the order of their ``coef_done_i``. A
stripe starts when its stream area is free, that is when the previous
stripe of the same area has published its last packet. At the start its tag
is passed to the packetizer (``order_valid_o``), the area is marked busy and
the caps in bytes are computed. Lossless and fixed-quality cubes carry ``cap_bytes`` of
all ones.

The share unit (``lmj_ctrl_share``) divides the budget by B with a
restoring divider, one quotient bit a clock. Because B is a multiple of 16,
it divides budget/16 by B/16, which is 1 to 16, so the quotient is exactly
floor(budget / B). The share is this quotient rounded down to a multiple of
16. The limit is the share less 48, or 0 when the share is under 48. The
cap in bytes of each priority is floor(cap_w x limit / 4), formed by shift
and add over the eleven bits of cap_w, four products side by side, and
saturated to 32 bits. The limit is shifted left one bit a clock, so no
shifter sits ahead of the adders. A result takes 41 clocks. The unit takes
the number of caps and their width as parameters (``Caps``, ``CapWidth``),
1 and 8 by default. Dispatch gives it the four ``weight_caps`` of the stripe's record,
or the record's ``cube_cap`` for every priority when the stripe's table is
all zeros, which is the same value (cap_w equals cube_cap when every cube has
the same priority). A job without priorities therefore gives the cube jobs
of release 1.0 without waiting on the caps unit. Only dispatch uses the share
unit, for the caps. Payload lengths come from the rate allocator.

Each cube goes to the loader as a ``cube_job_t`` naming a lane whose idle
buffer is free (``lane_free_i``) and not yet promised. Lanes are taken round
robin, starting after the lane chosen last. A lane stays promised from the
handshake until its ``lane_free_i`` falls.

The addresses of a stripe's first cube come from the layout in its record.
The coefficients of buffer b start at COEF_BASE + b x 0x00A00000, and the
slots of stream area 1 at STREAM_BASE + 256 x SLOT_BYTES (area 0 at
STREAM_BASE). The addresses then advance by 40,960 bytes (coefficients) and SLOT_BYTES
(slots) from cube to cube, so no multiplier is used. Every ``cube_job_t``
carries the SLOT_BYTES of its own record.

Every ``cube_job_t`` carries the priority w of its cube from the bank, in
every mode. The other fields that depend on w are set as follows.

.. list-table:: Cube job fields by mode
   :header-rows: 1

   * - Mode
     - cap_bytes
     - quality_plane
   * - lossless
     - all ones
     - the record's quality plane
   * - fixed rate
     - the cap in bytes of priority w
     - the record's quality plane
   * - fixed quality
     - all ones
     - max(0, q - w), with q the record's quality plane

Dispatch reads the bank one clock ahead, for cube 0 while the caps are
computed and for the next cube while a cube job waits for its handshake, so
the priority costs no clock per cube.

.. list-table:: Control ports besides APB and the packetizer
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - irq_o
     - out
     - interrupt, registered OR of the enabled IRQ_STATUS bits
   * - abort_o
     - out
     - one-clock abort to every unit
   * - draining_o
     - out
     - high from ABORT until every unit is idle and the records are cleared
   * - ingest_idle_i, dwt_idle_i, pipeline_idle_i
     - in
     - ingest, transform stages, cube path (loader, lanes, cube writer) idle
   * - job_start_o, job_rec_o, job_stripes_o, idle_timeout_o
     - out
     - job start and context for ingest
   * - stripe_grant_o, stripe_grant_tag_o, stripe_grant_buffer_o
     - out
     - offered tag and coefficient buffer
   * - stripe_take_i
     - in
     - ingest claims the grant
   * - rec_write_i, rec_tag_i, rec_i
     - in
     - record written by ingest
   * - flag_valid_i, flag_tag_i, flag_set_i, fill_segments_i, fill_columns_i
     - in
     - flags and fill masks of a stripe, from ingest
   * - coef_done_i
     - in
     - ``coef_done_t`` of the cube writer
   * - loader_error_i
     - in
     - ``tag_event_t`` of a loaded cube with its load error set
   * - buffer_release_i, buffer_release_id_i
     - in
     - a coefficient buffer freed by the loader
   * - drop_valid_i, drop_tagged_i, drop_tag_i, drop_last_i
     - in
     - stripe dropped, counted in STAT_DROPPED
   * - ingest_log_valid_i, ingest_log_reason_i, ingest_log_stripe_i
     - in
     - ingest's error log event, logged as reason 2 for ``IngestLogOverflow``
       and reason 1 for ``IngestLogNoBuffer``
   * - sample_discarded_i, sample_filled_i
     - in
     - one sample discarded or filled
   * - sample_taken_i, band_line_taken_i
     - in
     - one sensor beat taken, and one taken with tlast
   * - cube_coded_i
     - in
     - one bit per lane, a coded cube handed to the packetizer
   * - sample_replaced_i
     - in
     - one received sample replaced from its neighbours, added to
       STAT_REPLACED
   * - saturated_i
     - in
     - coefficients clipped by the cube writer in the clock, 0 to 6, added
       to STAT_SATURATED
   * - publish_truncated_i, publish_overlong_i
     - in
     - the published packet is truncated or overlong, counted with
       ``publish_i`` in STAT_TRUNCATED and STAT_OVERLONG
   * - lpddr_read_error_i, lpddr_write_error_i
     - in
     - counted events
   * - stream_error_i, read_error_i
     - in
     - ``tag_event_t`` of a lane's coded cube with an LPDDR error, and of a
       packet with an LPDDR read error. With ``coef_done_i`` (its
       ``lpddr_error``) and ``loader_error_i`` they log reason 3 with the
       job and stripe of the named record, first in that order. A report is
       logged only when ``lpddr_read_error_i`` or ``lpddr_write_error_i``
       has been seen since the last reason 3 entry, because a load error
       can also come from a staging or leaf memory error, which is logged
       as reason 8
   * - ecc_i
     - in
     - one ``ecc_event_t`` per source in the order of ``lmj_pkg`` (``EccIngest``
       to ``EccPacketizer``, then the two histograms of the rate allocator
       from ``EccRateAllocFirst``), each with ``single``, ``double``, ``has_tag`` and
       ``tag``. Every asserted ``single`` adds one to STAT_ECC_CORRECTED and
       every asserted ``double`` one to STAT_ECC_UNCORRECTED. Any ``double``
       sets IRQ_STATUS bit 4 and logs reason 8, and ``has_tag`` flags the
       named record. An event with ``has_tag`` and without ``double`` names
       one more stripe of an error already counted (the packetizer's second
       stripe, or a stripe that ``lmj_ecc_merge`` sends after the clock of
       its error). It is logged, flags its record and sets IRQ_STATUS bit 4,
       but is not counted.
   * - records_o
     - out
     - record table
   * - lane_free_i, job_valid_o, job_ready_i, job_o
     - in, out
     - cube dispatch to the loader
   * - map_req_o, map_rsp_i
     - out, in
     - bad-pixel map access for BADPIX_DATA (``map_req_t``, ``map_rsp_t``)
   * - weight_query_i, weight_o
     - in, out
     - the packetizer's priority query (``weight_query_t``), answered with
       the bank's w of that tag and cube in the next clock

Packetizer
----------

The packetizer is built from a reader (``lmj_pkt_reader``), an assembler
(``lmj_pkt_assembler``) and a writer (``lmj_pkt_writer``), joined by a
64-word read buffer and a 64-word packet buffer.

The reader takes stripe tags in dispatch order and cuts the cubes of a
stripe in cube order. Lane reports are taken independently of the cut
(``lmj_pkt_reports``). Each lane's reports enter a two-entry queue, and a
round-robin arbiter moves one report a clock from the queue heads into a
report store of 2 x 256 entries, addressed by the stripe's stream area
(its parity) and the cube index, with a valid bit per entry. Reports are
therefore accepted while the reader waits for the rate allocator, which
needs the hull records of every cube of the stripe, and a lane is never
held by a cube that is cut later. The reader waits for the valid bit of
its next cube, reads the entry and clears the bit. Control dispatches a
stripe only after the last packet of the previous stripe of the same
parity, so one stripe per parity is enough, and an assertion checks that a
report never lands on a valid entry. ABORT drops queued reports and clears
every valid bit. No lane reports a cube after the abort, and the reader also
discards every report that arrives while ``draining_i`` is high, so the
packetizer can become idle for the drain to end.

For a lossless or fixed-quality cube the payload length is the stream length
of the report. For a fixed-rate cube the reader waits, before the stripe's
first cube, for the rate allocator's result of the stripe's parity. It then
reads each cube's whole hull record: once no read is outstanding, the header
beat, and then as many point beats as the header gives (at most 48), in
bursts of up to 16 beats. These beats go to the reader and not to the read
buffer. The reader runs them through the slope logic and cuts the cube as
the rate allocator chapter describes, carrying the leftover from cube to
cube, and releases the result after the stripe's last cube. An error
response on a record beat sets trailer bit 0.

Each cube has a priority w from 0 to 3 in the bank that control keeps for
the stripe's record slot. The reader asks for it on ``weight_query_o``,
which holds the stripe's tag and the cube index straight from the reader's
registers, and control answers on ``weight_i`` one clock later. The reader
takes the answer at the report load. The report wait lasts at least one
clock after the tag or the cube changes, so the answer belongs to the cube
being loaded and no clock is added to the packet. In a fixed-rate stripe w
goes into the slope logic with every beat of the cube's hull record, so the
base length, the extent and the grant use the shifted and clamped bins of
the algorithm chapter ("Region-of-interest priority"), the same bins that
the rate allocator's histogram holds. A stripe whose table is all zero is
cut as without priorities.

In either case the reader then compares the payload length with
SLOT_BYTES - 1,024, registered from the slot size in the stripe's record,
and cuts a longer one to that value. This check takes one clock per cube.
Such a length comes only from a corrupted report or hull record. The cut
sets header bit 3 and ``publish_overlong_o`` for the packet.
The leftover of a fixed-rate stripe is still taken from the grant before
the cut, so a cut never adds budget to the later cubes.

With the payload length known, the reader computes the packet length and
waits until the data ring and the descriptor ring have room. Room is counted
from an allocation pointer that runs ahead of DRING_WR by the packets
already started, so the condition of the interface is met with margin.
The reader copies the stripe's record when it loads the cube's report and
gathers the record's flags into that copy every clock until the packet
starts, so a flag set during a hull record read or a wait for room still
reaches the packet. The
reader then issues the hull record header read (one beat) for the assembler
and the payload reads in bursts of up to 16 beats on read ID 0. A read is
issued only when the read buffer has room for its whole burst, counting
beats in flight, so read data is always accepted.

The assembler builds the two header words from the report, the record, the
hull record header and the priority, which goes into bits 1:0 of header
byte 15 in every mode, copies the payload and clears the bytes past the
payload length. With the packet's last word it hands the writer the trailer
fields, the payload length and the trailer flags. A read error response on
the hull record or payload sets trailer bit 0. Header bit 2 is the stripe
record's saturation flag alone, and bit 3 adds the hull record's slot
overflow flag. Trailer bit 2 adds the hull record's loading error and the
report's lpddr_error.

The writer cuts each packet into bursts of up to 16 beats that never cross a
4 KB line or the ring end, and issues a burst only when all its words are in
the packet buffer, not counting the trailer. Every word goes through the CRC
unit (``lmj_crc32``) as it leaves the packet buffer for the bus, so the CRC
covers the bytes written. When the last burst reaches its last beat, the
writer forms the trailer, runs its first 12 bytes through the CRC unit and
writes it two clocks later. The write data channel is idle in between.

The CRC unit takes 16 bytes a clock in two stages. A step over a word is
linear in the remainder and the word, so each remainder bit is the parity of
a fixed set of remainder and word bits. The sets are built at elaboration for
words of 16 and of 12 bytes. The first stage registers the word's share of
the step, with the share of the seed 0xFFFFFFFF added on the first word of a
packet. The second stage adds the share of the running remainder, which is
left out on a first word. Only that parity tree, of at most 20 remainder bits
and the registered word's share, closes on the remainder register. The last
word of a packet is 12 bytes long. Reset sets the remainder to 0xFFFFFFFF, so
``crc_o`` reads zero and ``crc_valid_o`` is low from the end of reset until
the first word has passed both stages.

Both buffers are ``lmj_fifo_sram``, which keeps two bus words in each RAM
word. When a RAM word is read with an uncorrectable error, the FIFO marks
both of its entries and lets the older one carry the event. The assembler
sets trailer bit 1 for a marked entry of the read buffer, and the writer
for a marked entry of the packet buffer. The event goes to control with the
tag of the packet that takes the older entry, and that tag is kept in a
register for each buffer. When the newer entry leaves with a packet of
another tag, that tag is sent as well, with ``has_tag`` set and ``double``
clear, so control logs and flags the second stripe without counting the
error again. Two stripes in a buffer at the same time never share a tag,
because a record slot is freed only after the last packet of its stripe is
published. Packets of one stripe share their tag, so a word split within a
stripe gives one event. Corrected errors are counted at the RAM read, as in
the other units. An abort that clears a marked entry before it left reports
the error without a tag.

Up to three stripes can be hit in one clock (the report store's, the read
buffer's and the packet buffer's, and a second stripe of a split word), but
control takes one tag a clock from the packetizer. The four sources go
through the shared error merge (``lmj_ecc_merge``), which counts them in
the clock they arrive and sends each waiting tag in turn, one a clock.

All writes use ID 0, so responses return in order, and each burst's tag
waits with it for its response. After
the last response of a packet, DRING_WR advances by the packet length and
the descriptor is queued. One descriptor is in flight at a time, and
DESC_PROD advances after its OKAY response. The descriptor error bit is set
when any write of the packet got an error response or the trailer has a
flag. An error response to a descriptor holds DESC_PROD, reports
``desc_error_o`` and stops every further write until ABORT.

On ABORT the packetizer issues no new read or write, lets every issued
transfer complete (including a descriptor already issued), then clears all
of its queues at once. DRING_WR and DESC_PROD are cleared by reset only. A
packet whose data was written but whose descriptor was not issued is not
published, and the next packet starts at DRING_WR.

.. list-table:: Packetizer ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - abort_i
     - in
     - abort pulse from control
   * - draining_i
     - in
     - control's drain, lane reports are discarded while it is high
   * - records_i
     - in
     - record table
   * - alloc_valid_i, alloc_i, alloc_release_o
     - in, in, out
     - rate allocator result per stripe parity, released after the
       stripe's last cube is cut
   * - order_valid_i, order_ready_o, order_tag_i
     - in
     - stripe tags in dispatch order
   * - weight_query_o
     - out
     - ``weight_query_t``, the tag and cube index of the cube whose
       priority the reader needs, from registers
   * - weight_i
     - in
     - ``weight_t``, the priority from the stripe's bank, registered, the
       answer to the query of the previous clock
   * - done_valid_i, done_ready_o, done_i
     - in
     - ``cube_done_t`` of each lane
   * - dring_base_i, dring_size_i, dring_rd_i, desc_base_i, desc_count_i, desc_cons_i
     - in
     - ring registers
   * - dring_wr_o, desc_prod_o
     - out
     - ring counters for DRING_WR and DESC_PROD
   * - lpddr_req_o, lpddr_rsp_i
     - out, in
     - LPDDR read client, r_ready always high
   * - mass_req_o, mass_rsp_i
     - out, in
     - mass-memory writes, b_ready always high
   * - publish_o, publish_tag_o, publish_stripe_end_o, publish_job_end_o
     - out
     - a descriptor was published
   * - packet_error_o, packet_error_tag_o
     - out
     - error response on a packet write, with the tag of that burst's packet
   * - desc_error_o, desc_error_tag_o
     - out
     - error response on a descriptor write
   * - read_error_o
     - out
     - ``tag_event_t``, registered, for a packet whose trailer has the LPDDR
       read error bit, with the packet's tag
   * - publish_truncated_o, publish_overlong_o
     - out
     - with ``publish_o``, the payload is shorter than the stream, or the
       packet is overlong (the lane report's slot overflow, the record's
       slot_overflow flag or the cut at the slot end)
   * - idle_o
     - out
     - nothing queued or in flight
   * - ecc_o
     - out
     - memory errors of the read buffer, the packet buffer and the report
       store, registered. An uncorrectable error carries the tag of the
       report store's stripe, or of the packet that takes the older buffer
       word. A newer buffer word that goes to another stripe, and every
       further stripe hit in the same clock, gives one more event with that
       stripe's tag and without ``double``

Verification
------------

``make test-control`` and ``make test-packetizer`` run each testbench on
fixed seeds in Verilator, with line coverage, and in the four-state
simulator. The control testbench checks every register's reset value, stored
bits, byte strobes, read-only refusal and the undefined addresses, START for
each refusal reason, ABORT and its drain, grants and buffer counting,
dispatch order, lane choice, the area rule, counters, the log and the
interrupt (job done for a last stripe dropped without a tag and for one
dropped with a tag, for the only stripe of a job dropped for want of a
buffer while an earlier job holds all three, and for two jobs ending in one
clock), the job end after a dropped last stripe, the layout of two stripes recorded before a START with another
layout, which must keep their own cube and slot addresses, LPDDR errors
logged with the job and stripe of the record named by each unit's event
(and not logged for an untagged error response alone), 3,000 cap
results of the share unit against a reference, and 600 results of the
share unit with four eleven-bit caps, at budgets up to 2^32 - 1. The packetizer
testbench runs four lane models that report out of order, an LPDDR model
with 40 to 300 clocks of read latency, and a mass memory that is not ready
in a quarter of the clocks. A software model consumes both rings and checks
every descriptor, every packet byte against a packet built from the
interface chapter and every CRC against a byte-serial CRC in C. It covers
ring wrap across a 4 KB line, a slow consumer on a small data ring and on a
two-entry descriptor ring, write and read error responses, an abort in the
middle of a stripe with reads and writes in flight, a descriptor error and
the abort that follows it. Every packet write error must carry the tag of
the stripe whose burst got the error response, and every read error event
must name a stripe given read errors, ahead of each packet with trailer
bit 0. Another pass gives two lossless stripes of one job to the
packetizer, then a stripe of a later job whose record has another stream
base and slot size while the first stripes still wait for their reports,
and requires every packet of both jobs to be read from the slots it was
written to. After each abort it checks that no new request was issued,
that at most the descriptor already issued was published, and that the
next stripe is packetized from DRING_WR. Two more aborts land while a
packet waits for room in the data ring and then in a two-entry descriptor
ring, with software taking nothing, and the packetizer must become idle and
packetize the next stripe. For fixed-rate stripes the
testbench writes whole hull records with random points, offers allocator
results with random thresholds and leftovers (over budget included) after a
random wait, and checks every payload length against a cut computed from the
algorithm chapter, and that every result offered is released. As in the
engine, a result is offered only after every report of its stripe has been
accepted, so a reader that holds reports back until the result arrives times
out. Every publish is checked for its truncated and overlong indications
against the expected packet. In a fixed-rate stripe held before its
allocator result, one stored report gets one flipped bit and another gets
two, through the regfile model's ``flip_bit``. The testbench then expects
one corrected and one uncorrectable event, the stripe's tag on the second,
and trailer bit 1 (with the flipped top plane bits) in that cube's packet.
While a mass memory that is ready in a tenth of the clocks keeps both
buffers full of long streams, words of the read buffer and then of the
packet buffer get one flipped bit, and in a second pass two flipped check
bits, so the data read stays correct. A last pass flips two data bits in
the packet buffer. The testbench counts the reads of flipped words at the
buffer's RAM port and expects one event for each. It records the two bus
words of every RAM word written and finds their packets by content (slot
words for the read buffer, packet words for the packet buffer). After a
one-bit flip every packet must equal the expected one. After a two-bit flip
every event must carry the stripe's tag, and every packet that took a word
of a flipped RAM word must have trailer bit 1, the descriptor error bit and
a CRC over the bytes written, which after data-bit flips hold the corrupted
words. A word whose contents two packets share lets
either packet carry the flag.

A last pass flips split RAM words, whose two bus words belong to two
packets. Lossless stripes with streams of 128 to 256 bytes a cube pass a
mass memory that is ready in a twentieth of the clocks, two stripes at a
time. The first packet buffer word split between two stripes and the first
split between two packets of one stripe are caught at their RAM write, with
at least three older words ahead of them, and each gets one flipped data
bit in each bus word while the mass memory is held. The read buffer follows
with streams of 512 to 1,024 bytes, a mass memory ready in a tenth of the
clocks, and two flipped check bits. Up to 16 stripes are made until both
words are found. For each buffer the testbench expects two uncorrectable
events and four flagged packets (in the packet buffer case with the
corrupted words under a matching CRC). It also expects the stripes named by
the tagged events, in order, to be the stripe of each first bus word,
followed by the stripe of the second bus word where that is another stripe.

A further pass flips two check bits in words of both buffers while stripes
of two packets of 512 to 1,024 bytes pass a mass memory that is held for 160
clocks and then ready for 40, so both full buffers drain together and often
report two stripes in one clock. The testbench requires such a clock to
occur. Each stripe of a packet that took a flipped word must be logged
within nine clocks of that word leaving its buffer, and no other stripe may
be logged.

The last pass gives one cube of a lossless and of a fixed-quality stripe a
lane report with a stream length past the slot, and one cube of a fixed-rate
stripe a hull record whose header beat has an error response and whose
points and stream length pass the slot. Each of these packets must stop at
the slot end with header bit 3, and no read may leave the slot it starts in.

Each process of the testbench draws from its own generator, and state that
the stimulus shares with the bus and lane models is written between clock
edges, so both simulators run the same checks for a seed.

A run of its own (``+late_flag``, seed 1) stops the software consumer
until a packet waits for data ring room, then sets the ECC flag in its
stripe's record. That packet and every later one of the stripe must carry
trailer bit 1, because the packet has not started (Packetizer failures,
P-1, now fixed).

A model of the bad-pixel map answers each request 1 to 4 clocks after it
rises, with a random word for a write. A monitor requires PREADY of every
BADPIX_DATA access without PSLVERR in the clock after done, and in no other
clock. The testbench writes 40 words from a random index (one of them with a
single byte strobe, which must still write the whole word), then reads them
back, and requires the index to step by one per access and the model's map
to hold exactly the words written. It writes and reads across the wrap
from 4,095 to 0, writes BADPIX_INDEX with each byte strobe, and sets
PSLVERR on reads and writes of both registers while a job runs with ingest
busy and while a record is held, with no request raised and the index and
map unchanged. STAT_REPLACED must count one sample a clock and saturate,
and JOB_MODE bit 24 must reach the record of its job's stripe and not the
record of a later START without it.

For the job end after a dropped last stripe, the testbench enables only
IRQ_STATUS bit 1 and requires ``irq_o`` two clocks after the event that
ends the job and not before. A job of three stripes whose last is dropped
with a tag must end at the last packet of its second stripe, and not at its
drop, its ``coef_done_i`` or the packets before. A job whose last stripe is
dropped without a tag must end at the last packet of its first stripe. With
every other stripe already published, the job ends at an untagged drop, and
at the ``coef_done_i`` of a tagged one. Two overlapping jobs with the same
JOB_ID are run twice. In the first run, the first job's last stripe is
dropped with a tag and the second job's packets are published ahead of the
first job's, and each job must end at its own last packet. In the second
run, the drop is untagged and the second job ends first, and STATUS bit 0
must stay set until the first job's packet.
ABORT is then written while a job waits after a tagged last drop, and the
packetizer and the transform are held busy, so the dropped stripe's
``coef_done_i`` and the first stripe's last packet arrive during the drain.
STATUS bit 0 must be clear from the ABORT on, and ``irq_o`` must rise two
clocks after the last unit becomes idle and not before. A job of one stripe
started after the drain must end at its own last packet.

The control testbench also checks the packetizer as the tenth memory error
source (its tag flags the record, and a lane's error in the same clock is
logged ahead of it) and its event with a tag and without ``double``, which
must flag and log its stripe and set IRQ_STATUS bit 4 without a count.
Errors of both rate allocator histograms in one clock must flag both
stripes and count twice, and the even histogram's stripe is logged. It then
checks the three counters after STAT_MASS_ERRORS, and their
saturation at 2^32 - 1 from a forced value near it.

The control testbench checks the priority caps unit against the rule,
computed with division in the testbench, for tables of zeros, of threes,
of random priorities, of a single 3 among zeros and of sparse priorities,
each at 16, 256 and a random band count and at cube caps of 0, 1, 255 and a
random value. Every result must come 23 clocks after the start, stay for
one clock of ``done_o``, and the caps of a stripe's cubes must not add up to
more than B x cube_cap. A start while busy must give one done with the
second table's caps, and a clear while busy no done at all. Through control,
a fixed-rate job has its first stripe recorded before its caps are done,
and the record must take them at ``done_o``. The CUBE_PRIORITY registers
are then rewritten, a second stripe is recorded, and a second job with the
new table and fixed quality starts while both stripes wait. Every cube job
of the three stripes must carry its own job's priority, cap in bytes and
quality plane, and 256 packetizer queries per slot, one a clock, must answer
from the table of the stripe's job. Further stripes check fixed quality at
plane 2 (planes clamped at 0), a lossless job with priorities, caps in bytes
saturated at 2^32 - 1, and all-zero tables, whose cube jobs must carry
priority 0, the cap of the record's ``cube_cap`` and the plane of JOB_MODE.
An ABORT while a stripe is recorded and its caps are pending must stop the
caps unit and clear the records, the pending caps and the bank, and the
next job must take its own table and caps. A record written in the clock of
``job_start_o`` must take the new job's table and caps. The register testbench checks
the reset value, every stored bit and every byte strobe pattern of
CUBE_PRIORITY_0 to CUBE_PRIORITY_15, their place in the job register table,
the header's priority macros, PSLVERR past the last of them, and header
byte 15 of the model's packets of a job without priorities.
