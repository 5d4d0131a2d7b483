Interface specification
=======================

The engine, ``lmj_engine``, has one clock and one reset. Samples arrive on an
AXI4-Stream slave, software programs it through an APB4 slave, and it masters
two AXI4 buses, one to LPDDR for coefficients and coded streams and one to
mass memory for packets. Everything seen at these ports is specified here.
The coded stream and the LPDDR cube layout are in the algorithm chapter.

Ports
-----

The request and response types are parameters of the module, with the
defaults from ``lmj_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - clk_i
     - in
     - logic
     - engine clock, 333 MHz
   * - rst_ni
     - in
     - logic
     - asynchronous active-low reset of the engine and of all its interfaces
   * - sensor_req_i
     - in
     - axis_req_t
     - tdata[15:0], tlast, tuser, tvalid
   * - sensor_rsp_o
     - out
     - axis_rsp_t
     - tready
   * - apb_req_i
     - in
     - apb_req_t
     - paddr[11:0], pprot, psel, penable, pwrite, pwdata, pstrb
   * - apb_rsp_o
     - out
     - apb_rsp_t
     - pready, prdata, pslverr
   * - lpddr_req_o
     - out
     - axi_req_t
     - AXI4 master to LPDDR, 32-bit address, 128-bit data, 4-bit ID
   * - lpddr_rsp_i
     - in
     - axi_rsp_t
     - responses from LPDDR
   * - mass_req_o
     - out
     - axi_req_t
     - AXI4 master to mass memory, writes only
   * - mass_rsp_i
     - in
     - axi_rsp_t
     - responses from mass memory
   * - irq_o
     - out
     - logic
     - level interrupt, the OR of enabled pending causes

Reset
-----

``rst_ni`` is asserted asynchronously and released synchronously inside the
engine, two clock edges after it rises. It is also the reset of the sensor
stream, the APB bus and both AXI4 slaves, so no transfer survives it on either
side. While the engine is in reset, tready and every AXI4 valid and ready
output are low, and pready is low, so an APB transfer started in the first
clock after ``rst_ni`` rises completes, with its normal result, once the
internal reset has been released. tready rises one clock after the internal
reset is released, at the third clock edge after ``rst_ni`` rises. After
reset all registers hold their reset values, no job is active and both rings
are empty.

Sensor stream
-------------

One sample per beat, 14 bits in tdata[13:0] (tdata[15:14] are ignored), in
band-interleaved-by-line order: a line is B band-lines, band 0 first, each of
512 samples, pixel 0 first. tuser is 1 on the first sample of every line
(band 0, pixel 0), and tlast is 1 on the last sample of every band-line.
tready rises after reset as given under Reset and is 1 from then until the
next reset, so the sensor is never stalled.

A job starts at the first beat with tuser = 1 after START is accepted. Beats
before it, and beats after the job's last stripe, are accepted, discarded and
counted. The job's lines are numbered from 0 at that beat, and stripe s holds
lines 32s to 32s+31.

.. list-table:: Line faults
   :header-rows: 1

   * - Condition
     - Action
   * - band-line shorter than 512 (early tlast)
     - missing samples filled with 8192, cube columns flagged, counted
   * - band-line longer than 512
     - extra samples discarded, flagged, counted
   * - tuser before B band-lines
     - missing band-lines filled, flagged, counted
   * - more than B band-lines
     - extra band-lines discarded, flagged, counted
   * - no beat for IDLE_TIMEOUT clocks inside an unfinished line
     - the rest of the line is filled and flagged
   * - no free coefficient stripe buffer at stripe start
     - the whole stripe is dropped and logged
   * - input FIFO would overflow inside a stripe
     - the rest of the stripe is dropped and logged

A filled sample has the value 8192, which the level shift makes 0. A line
missing up to 96 of 192 band-lines is filled without a drop at the flight
rate. Dropped stripes produce no packets, and the next stripe starts clean.

Bad-pixel map
-------------

The bad-pixel map has one bit per detector element (band b, pixel p), 1 for
a bad element. It is held in 4,096 words of 32 bits, and element (b, p) is
bit p mod 32 of word 16b + p / 32. Software accesses it through
BADPIX_INDEX and BADPIX_DATA. A read of BADPIX_DATA returns the word at the
index, a write replaces it, and either steps the index, so the whole map is
written or read by setting the index once and making 4,096 data accesses.
A write replaces the whole word whatever PSTRB selects. A BADPIX_DATA access
that reaches the map takes five wait states, against one for other
registers. The map is not reset, so software writes it whole before the
first job that uses it.

A BADPIX_INDEX or BADPIX_DATA access while STATUS bit 2 (engine idle) is 0
completes with PSLVERR = 1 and changes neither the map nor the index. The
map is therefore constant while any job is in flight.

A job uses the map when JOB_MODE bit 24 was set at its START. The bit is
copied with the other job registers and carried with each stripe. The map is
read only for stripes of such a job, so a job without the bit is not
affected by the map's contents, including memory errors in it.

Only samples received from the sensor are replaced. A position made by fill
(a short line, missing band-lines or the idle timeout) passes unchanged and
is not counted, even when its element is in the map. A received sample whose
element is bad takes the mean, rounded down, of the nearest good sample on
each side within the same band-line and at most four pixels away (pixels
p - 4 to p - 1 and p + 1 to p + 4). A good sample is one received from the
sensor whose element is not bad. With a good sample on one side only, it
takes that sample. With none, it takes the fill value 8192, is counted in
STAT_FILLED and sets the fill flags of its cube like any filled sample.
Replaced values are never used as neighbours. STAT_REPLACED counts the
samples that took a neighbour's value, not those that took 8192.

A map word read with an uncorrectable memory error leaves its 32 elements
unreplaced for that read. The stripe whose samples use the word is flagged
and the error logged with reason 8, as for any other memory. Map words are
read ahead of their samples, and a word read ahead that no sample uses,
because its stripe was cut or its job ended, is counted and logged without a
stripe. A BADPIX_DATA read of a word with an uncorrectable error returns the
word as read and is also counted and logged without a stripe. A lossless job
rebuilds exactly the samples after replacement.

Registers
---------

All registers are 32 bits wide. The APB4 slave answers with one wait state,
writes the byte lanes that PSTRB selects and ignores PPROT. An access to an
address not listed or not word aligned, or a write to a read-only register,
completes with PSLVERR = 1 and has no effect. A write-only (WO) register
reads 0, and a bit of IRQ_STATUS (RW1C) is cleared by writing 1 to it.
Reserved bits read 0. The low bits that an alignment rule requires to be
zero are not stored, so COEF_BASE, STREAM_BASE and SLOT_BYTES keep bits
31:12 and DRING_BASE and DESC_BASE keep bits 31:4.

The job registers, JOB_BANDS to SLOT_BYTES (0x010 to 0x02C) and
CUBE_PRIORITY_0 to CUBE_PRIORITY_15 (0x0B0 to 0x0EC), take effect at the
next accepted START, which copies them into the job context. They can
therefore be written for the next job while the previous one runs. A
stripe keeps the COEF_BASE, STREAM_BASE and SLOT_BYTES of its own job until
its last packet is written, so two overlapping jobs can use different LPDDR
layouts. Every other register acts as soon as it is written. The packetizer
uses DRING_BASE, DRING_SIZE, DESC_BASE and DESC_COUNT as they stand, so these
must be changed only while the engine is idle (STATUS bit 2) and both rings
are empty.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4C4D0001
     - engine identification, copied into every packet header
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - register map version
   * - 0x008
     - CTRL
     - WO
     - 0
     - bit 0 START, bit 1 ABORT, each acting once when written with 1
   * - 0x00C
     - STATUS
     - RO
     - 0x6
     - bit 0 a job in flight, bit 1 ingest idle, bit 2 engine idle (nothing
       in flight), bit 3 the last START written was refused, bit 4 a job
       ended with a descriptor error
   * - 0x010
     - JOB_BANDS
     - RW
     - 16
     - band count B, bits 8:0
   * - 0x014
     - JOB_MODE
     - RW
     - 0x00080000
     - bits 1:0 mode (0 lossless, 1 fixed rate, 2 fixed quality), bit 4
       filter (0 5/3, 1 9/7), bits 12:8 quality plane (fixed quality), bits
       23:16 cube cap in quarter shares (fixed rate), bit 24 bad-pixel
       replacement enable
   * - 0x018
     - JOB_STRIPES
     - RW
     - 1
     - stripes in the job, bits 15:0, at least 1
   * - 0x01C
     - JOB_BUDGET
     - RW
     - 0
     - fixed-rate stripe budget in bytes, every byte the stripe writes to the
       data ring
   * - 0x020
     - JOB_ID
     - RW
     - 0
     - job number, bits 7:0, copied into packets
   * - 0x024
     - COEF_BASE
     - RW
     - 0
     - LPDDR base of the three coefficient stripe buffers, 4 KB aligned
   * - 0x028
     - STREAM_BASE
     - RW
     - 0
     - LPDDR base of the two stream areas, 4 KB aligned
   * - 0x02C
     - SLOT_BYTES
     - RW
     - 0x10000
     - stream slot size in bytes, a multiple of 4,096, at least 4,096
   * - 0x030
     - DRING_BASE
     - RW
     - 0
     - mass-memory base of the data ring, 16-byte aligned
   * - 0x034
     - DRING_SIZE
     - RW
     - 0x100000
     - data ring size in bytes, a power of two from 4,096
   * - 0x038
     - DRING_WR
     - RO
     - 0
     - bytes written to the data ring, free running modulo 2^32
   * - 0x03C
     - DRING_RD
     - RW
     - 0
     - bytes consumed by software, free running modulo 2^32
   * - 0x040
     - DESC_BASE
     - RW
     - 0
     - mass-memory base of the descriptor ring, 16-byte aligned
   * - 0x044
     - DESC_COUNT
     - RW
     - 64
     - descriptors in the ring, a power of two from 2 to 32,768
   * - 0x048
     - DESC_PROD
     - RO
     - 0
     - descriptors published, bits 15:0, free running modulo 2^16
   * - 0x04C
     - DESC_CONS
     - RW
     - 0
     - descriptors consumed by software, bits 15:0, free running modulo 2^16
   * - 0x050
     - IRQ_STATUS
     - RW1C
     - 0
     - bit 0 descriptor published, bit 1 job done, bit 2 job error, bit 3
       stripe dropped, bit 4 uncorrectable ECC error, bit 5 START refused
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - bits 5:0, the bits of IRQ_STATUS
   * - 0x058
     - ERROR_LOG
     - RO
     - 0
     - last logged event: bits 7:0 reason, bits 23:8 stripe, bits 31:24 job
   * - 0x05C
     - IDLE_TIMEOUT
     - RW
     - 0
     - clocks without a beat inside an unfinished line before it is
       completed by fill; 0 disables
   * - 0x060
     - STAT_DISCARDED
     - RO
     - 0
     - samples discarded outside a job or as extras
   * - 0x064
     - STAT_FILLED
     - RO
     - 0
     - samples filled
   * - 0x068
     - STAT_DROPPED
     - RO
     - 0
     - stripes dropped with reason 1 or 2, not those ended by ABORT
   * - 0x06C
     - STAT_PACKETS
     - RO
     - 0
     - packets published
   * - 0x070
     - STAT_BUS_ERRORS
     - RO
     - 0
     - error responses on either AXI4 master
   * - 0x074
     - STAT_ECC_CORRECTED
     - RO
     - 0
     - corrected single-bit errors in on-chip RAM reads
   * - 0x078
     - STAT_ECC_UNCORRECTED
     - RO
     - 0
     - uncorrectable errors in on-chip RAM reads
   * - 0x07C
     - STAT_SAMPLES
     - RO
     - 0
     - sensor beats taken (tvalid and tready), in a job or not
   * - 0x080
     - STAT_BAND_LINES
     - RO
     - 0
     - sensor beats taken with tlast
   * - 0x084
     - STAT_STRIPES
     - RO
     - 0
     - stripes whose last packet was published
   * - 0x088
     - STAT_CUBES
     - RO
     - 0
     - cubes coded by the lanes, counted when a lane hands its result to
       the packetizer
   * - 0x08C
     - STAT_BYTES
     - RO
     - 0
     - bytes written to the data ring, the advance of DRING_WR
   * - 0x090
     - STAT_LPDDR_ERRORS
     - RO
     - 0
     - error responses on the LPDDR master, read beats and write responses
   * - 0x094
     - STAT_MASS_ERRORS
     - RO
     - 0
     - error responses on the mass-memory master, packet and descriptor
       writes
   * - 0x098
     - STAT_TRUNCATED
     - RO
     - 0
     - truncated packets published
   * - 0x09C
     - STAT_OVERLONG
     - RO
     - 0
     - overlong packets published, those with header flag bit 3 (slot
       overflow)
   * - 0x0A0
     - STAT_SATURATED
     - RO
     - 0
     - coefficients saturated by the cube writer
   * - 0x0A4
     - STAT_REPLACED
     - RO
     - 0
     - received samples replaced from their neighbours by the bad-pixel map
   * - 0x0A8
     - BADPIX_INDEX
     - RW
     - 0
     - bad-pixel map word index, bits 11:0, stepped by one (modulo 4,096) by
       every BADPIX_DATA access that completes without PSLVERR
   * - 0x0AC
     - BADPIX_DATA
     - RW
     - not reset
     - the map word at BADPIX_INDEX, read or written whole
   * - 0x0B0 + 4k
     - CUBE_PRIORITY_k (k = 0 to 15)
     - RW
     - 0
     - region-of-interest priority w, 0 to 3, of the cubes of segment k
       (bands 16k to 16k + 15): bits 2j + 1:2j for cube c = 16k + j, the
       32-pixel column j; job registers

Every statistics register is a 32-bit counter. It saturates at 2^32 - 1,
is cleared by reset only, and counts every event of a clock, so several
events in one clock (bus errors on both masters, cubes of several lanes,
memory errors of several units) add their number. STAT_BUS_ERRORS is the sum
of STAT_LPDDR_ERRORS and STAT_MASS_ERRORS while neither saturates. The events
of a clock are registered in control before they are added, so a counter
shows them two clocks after they reach control.

A packet is truncated when its payload length (header bytes 20 to 23) is
less than its stream length (bytes 24 to 27). Only a fixed-rate cut does
this, because lossless and fixed-quality packets carry the whole stream. A
fixed-quality stop at the quality plane and a fixed-rate stop at the cube
cap end the stream itself and are not counted. A packet is overlong when the
lane reported that its cube's stream overflowed the slot. Such a packet has
header flag bit 3 set, which the packetizer also takes from bit 0 of the hull
record's flags, written by the lane from the same overflow. Both counters
step when the packet's descriptor is published, together with STAT_PACKETS,
so an aborted packet is not counted.

STAT_SATURATED counts every coefficient whose magnitude the cube writer
clipped to 524,287, up to six in one clock (two for each level). Neither
filter can reach that limit from 14-bit samples. The 9/7 path's magnitudes
are bounded by 448,051, and the 5/3 path cannot saturate (algorithm
chapter), so the counter stays at 0 in normal operation.

.. list-table:: Error log reasons
   :header-rows: 1

   * - Reason
     - Meaning
   * - 1
     - stripe dropped, no free coefficient stripe buffer
   * - 2
     - stripe dropped, input FIFO overflow
   * - 3
     - LPDDR error response
   * - 4
     - mass-memory error response on a packet
   * - 5
     - mass-memory error response on a descriptor, job ended
   * - 6
     - START refused other than for reasons 9 and 10 (invalid job registers
       or a busy engine)
   * - 7
     - job aborted
   * - 8
     - uncorrectable error in an on-chip RAM read
   * - 9
     - START refused, a lossless job with the 9/7 filter
   * - 10
     - START refused, DRING_SIZE smaller than SLOT_BYTES

The error log keeps the last event. When several events arrive in one clock,
the one kept is the first in the order 5, 4, 3, 8, 7, 6, 9 or 10, and 1 or 2.
For reasons 1 and 2 the job field is the JOB_ID of the last accepted START
and the stripe field is the stripe number ingest was assembling. Reason 7
names the same job with stripe 0, and reasons 6, 9 and 10 name JOB_ID as
written at the refused START, also with stripe 0. Reason 3 names the job and
stripe of the failed burst (see LPDDR errors). For reasons 4 and 5 they are
the job and stripe of the packet whose burst, or of the descriptor whose
write, got the error response. For reason 8 the job and stripe are those of
the stripe record named by the event's tag, and both fields are zero for an
event without a tag.

Job control
-----------

START is accepted when no job is active in ingest, every transform stage
has emitted the last stripe of the previous job and no abort is draining,
and when the job registers are valid:

* B a multiple of 16 from 16 to 256;
* mode 0 to 2, and the 9/7 filter only in fixed-rate and fixed-quality mode;
* SLOT_BYTES of at least 4,096 in every mode, and of at least 409,600 in a
  lossless job;
* DRING_SIZE and DESC_COUNT powers of two in the ranges of the register
  table;
* DRING_SIZE at least SLOT_BYTES;
* JOB_STRIPES at least 1.

No other register is checked. Otherwise START is refused. STATUS bit 3 and
IRQ_STATUS bit 5 are set, and the error log records the reason with JOB_ID as
the job. The reason is 9 for a lossless job with the 9/7 filter, whatever
else fails. It is 10 when DRING_SIZE is smaller than SLOT_BYTES and every
other register check passes, also while the engine is busy, and 6 in every
other case. A packet holds at most SLOT_BYTES - 976 bytes, and both sizes are
multiples of 4,096, so a ring of SLOT_BYTES is the smallest that holds every
packet of the job. STATUS bit 3 shows the outcome to the next APB read, and a
later accepted START clears it, together with bit 4. A write that sets START
and ABORT together is taken as an abort and a refused START. STATUS bit 3 and
IRQ_STATUS bit 5 are set, and the error log records reason 7.

A START refused only because the previous job is still in ingest or in the
transform can be written again until it is accepted. Reason 6 does not tell
this case from invalid registers, and no STATUS bit shows when the transform
is done. A START written while a job of the previous acquisition is still
coding or being packetized is accepted, and the two jobs overlap, each with
its own stripe records.

In fixed-quality mode every cube is coded down to the quality plane. In
fixed-rate mode every cube is coded up to a cap in bytes, derived from
JOB_BUDGET, B and the cube cap, and the packets are then cut to the budget.
Both rules are given in the section Modes and truncation of the algorithm
chapter.

ABORT ends the active job at once and drops every stripe of every job still
in the engine. Ingest keeps tready high and discards samples, no new bus
transaction is issued, every outstanding one completes, no descriptor is
published for an unfinished packet, and the engine returns to idle (STATUS
bit 2).

A burst whose address was queued in the engine, or raised by a unit, before
the ABORT reached it can still start. From the clock after the APB write of
ABORT completes, the LPDDR master starts at most four read bursts and four
write bursts (AR and AW handshakes), and the mass-memory master at most one
write burst. Every burst that starts completes with all its beats and its
response. No burst starts on either master after STATUS bit 2 is set until
the next START. A packet whose descriptor write is already issued
completes. If its response is an error, DESC_PROD is held, STATUS bit 4 and
IRQ_STATUS bit 2 are set and reason 5 is logged, and the drain still ends.
START is refused while the abort drains, and IRQ_STATUS bit 1 is set when it
ends. Descriptors published up to then are consumed as usual. DRING_WR and
DESC_PROD are cleared by reset only, and DRING_WR also counts the bytes of
packets that were written but never published. The next packet starts at
DRING_WR, so software must set DRING_RD to DRING_WR before the next job.

LPDDR layout
------------

.. list-table::
   :header-rows: 1

   * - Region
     - Address
   * - coefficient stripe buffer b (0 to 2)
     - COEF_BASE + b x 0x00A00000
   * - cube c in a stripe buffer
     - buffer + c x 40,960
   * - stream slot of cube c in area a (stripe parity)
     - STREAM_BASE + (256a + c) x SLOT_BYTES
   * - hull record
     - slot + 0, 1,024 bytes
   * - coded stream
     - slot + 1,024, at most SLOT_BYTES - 1,024 bytes

The three stripe buffers from COEF_BASE and the 512 slots from STREAM_BASE
must not overlap. A slot is reused for a later stripe of the same parity only
after the last packet of the earlier stripe has been written, and a lane
starts a cube only then. Data in LPDDR is never read before the write
response for it has returned.

Hull record
-----------

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - magic 0x4C4D4855
   * - 4
     - number of hull points, including the start point
   * - 5
     - top plane count of the cube
   * - 6
     - passes coded (the pass count of the last recorded pass end)
   * - 7
     - flags: bit 0 slot overflow, bit 1 LPDDR error while loading, bits 7:2
       zero
   * - 8 to 11
     - stream length in bytes
   * - 12 to 15
     - zero
   * - 16 + 16h to 31 + 16h
     - hull point h: bytes 0 to 3 length, byte 4 passes complete at this
       point, bytes 5 to 7 zero, bytes 8 to 15 distortion (64 bits)

Multi-byte fields are little endian. Bytes after the last point are not
written.

Packets
-------

A stripe has B cubes, and cube c = 16k + j holds segment k (bands 16k to
16k + 15) and pixels 32j to 32j + 31. Each cube becomes one packet in the
data ring: a 32-byte header, the payload padded with zero bytes to a multiple
of 16, and a 16-byte trailer. The packet length is 48 plus the padded
payload. Multi-byte fields of packets and descriptors are little endian.
The payload is the whole stream in lossless and fixed-quality mode. In
fixed-rate mode its length comes from the rate allocation in the algorithm
chapter, and the packets of a stripe take at most the budget, with an empty
payload in every packet when the budget is below 48 bytes per cube.

The payload never exceeds SLOT_BYTES - 1,024 bytes, the room for the stream
in its slot, so no packet is longer than SLOT_BYTES and no read leaves the
slot. A longer payload length can only be read from a lane report or hull
record that was corrupted, for example by an uncorrectable error in the
report store or an error response on the hull record. The payload then ends
at the slot end, and header bit 3 is set, so the packet is counted as
overlong. The stream length field (bytes 24 to 27) is the lane report's
value, also when the hull record holds another.

.. list-table:: Header
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - magic 0x4C4D4A50
   * - 4 to 7
     - engine ID
   * - 8
     - job
   * - 9 to 10
     - stripe number in the job
   * - 11
     - cube index c
   * - 12
     - bits 1:0 mode, bit 4 filter
   * - 13
     - top plane count
   * - 14
     - passes coded in the stream
   * - 15
     - bits 1:0 the cube's priority w from its stripe's copy of the
       CUBE_PRIORITY table, bits 7:2 zero
   * - 16 to 17
     - band count B
   * - 18 to 19
     - zero
   * - 20 to 23
     - payload length in bytes
   * - 24 to 27
     - stream length in the slot
   * - 28
     - flags: bit 0 filled samples in the cube's own segment and 32-pixel
       column (fill_segments bit c / 16 and fill_columns bit c mod 16 of the
       stripe record), bit 1 overlong or extra band-lines anywhere in the
       stripe, bit 2 a coefficient saturated anywhere in the stripe (the
       stripe record, not the hull record), bit 3 slot overflow, also set
       when the payload was cut at the slot end, bit 4 stripe over budget
       (fixed rate, budget below 48 bytes per cube)
   * - 29 to 31
     - zero

.. list-table:: Trailer
   :header-rows: 1

   * - Bytes
     - Field
   * - 0
     - flags: bit 0 LPDDR error reading the hull record or payload, bit 1
       uncorrectable ECC error flagged on the stripe before the packet was
       started, in the cube's own stored lane report, or in a word of the
       packetizer's read buffer or packet buffer that the packet took, bit 2
       LPDDR error while the cube was loaded or written, or an uncorrectable
       error in a loader staging word that the cube took or in a leaf word
       of the cube read by the loader's sweep
   * - 1 to 3
     - zero
   * - 4 to 7
     - payload length, repeated
   * - 8 to 11
     - zero
   * - 12 to 15
     - CRC-32 of every packet byte before it

The CRC is the IEEE 802.3 CRC-32 (reflected polynomial 0xEDB88320, initial
value and final XOR 0xFFFFFFFF) over the header, the padded payload and the
first 12 trailer bytes, in address order. Error flags that arise while the
payload is read are in the trailer, so the header can leave first.

Rings
-----

The data ring holds packets back to back. Packet bytes are written at
DRING_BASE + (DRING_WR mod DRING_SIZE), wrapping at the ring end, and
DRING_WR advances by the packet length once the packet's last write response
has returned. The packetizer starts a packet only when
DRING_SIZE - (DRING_WR - DRING_RD) is at least the packet length and
DESC_COUNT - (DESC_PROD - DESC_CONS) is at least 1.

Software takes the descriptors in order, from DESC_CONS up to DESC_PROD,
reads each packet from its descriptor, and then writes DESC_CONS and DRING_RD
with the counts taken. DRING_RD is then the first byte of the next packet.
Because START requires DRING_SIZE to be at least SLOT_BYTES, every packet
fits the empty ring. While either ring is full the packetizer waits and the
stripes behind it keep their coefficient buffers, so a consumer that falls
behind causes stripes to be dropped with reason 1.

.. list-table:: Descriptor (16 bytes at DESC_BASE + 16 x (DESC_PROD mod DESC_COUNT))
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - DRING_WR value at the packet's first byte
   * - 4 to 7
     - packet length
   * - 8
     - job
   * - 9 to 10
     - stripe number
   * - 11
     - cube index
   * - 12
     - bit 0 error (a write of the packet got an error response, or the
       trailer has an error flag), bit 1 last packet of its stripe, bit 2
       last packet of its job
   * - 13 to 15
     - zero

The descriptor is written after the packet's last write response, and
DESC_PROD advances after the descriptor's own write response returns OKAY.
If that response is an error, DESC_PROD is held, the job ends with an error
(STATUS bit 4, IRQ_STATUS bit 2, reason 5) and no further packet is
written. The packetizer then waits for ABORT, so software must write ABORT
and wait for its drain before the next job. Packets of a stripe are written
in cube order, and stripes in order.

LPDDR errors
------------

An error response (SLVERR or DECERR) on the LPDDR master is counted in
STAT_LPDDR_ERRORS and STAT_BUS_ERRORS, once per read beat and once per write
response, and logged with reason 3 and the job and stripe of the burst. The
data of an errored read is used as it arrives. The packet of the cube whose
data the burst carried is flagged in its trailer (bit 2 for a cube writer,
loader or stream writer burst, bit 0 for a packetizer read of the hull
record or payload) and in its descriptor's error bit. The other packets of
that stripe either hold their normal contents or carry the same flag. STATUS
bit 4 is not set, the job goes on, and the next stripe is not affected.

The log entry is written when the unit that issued the burst names its
stripe: the cube writer at the end of the stripe, the loader when the cube
is loaded, a lane when its cube is coded (for its own writes and for its
loading error), and the packetizer when the packet's trailer is built. It can
therefore follow the count by many clocks. A report is logged only after an
error response has been counted since the last reason 3 entry, because a
loading error can also come from a memory error, which is logged with
reason 8. An error on a stripe that is aborted before then is counted but
not logged. When several of these units
name a stripe in one clock, the first in the order cube writer, loader,
lanes (lowest first), packetizer is logged.

Memory errors
-------------

Every on-chip RAM stores its words with SECDED check bits (the code is given
in the infrastructure chapter). A single-bit error is corrected on read and
counted in STAT_ECC_CORRECTED, and the data path is not affected. An
uncorrectable error (two flipped bits) is counted in STAT_ECC_UNCORRECTED,
sets IRQ_STATUS bit 4, is written to the error log with reason 8, and sets
trailer bit 1 in the packets of the affected stripe, when the unit knows
which stripe the word belonged to. The data read with an uncorrectable error
is used as read, so the stripe's packets can be wrong, but they are written,
the job goes on and no packet or descriptor is held back.

Each count is one RAM read. A word read twice counts twice, and an error in
a word that is never read again is not seen. Each unit registers the events
of its RAMs, ORs them and passes them to control in a register of its own,
so the counters change a few clocks after the read. The input FIFO holds two
entries in each RAM word, and the packetizer's read buffer and packet buffer
hold two bus words. An uncorrectable error in such a RAM word is counted
when the first of its two entries or bus words leaves the memory, so the
event can name the stripe or packet that takes it, or without a tag when an
abort clears the memory first. Twelve sources report to control: ingest,
the spectral DWT (three levels merged), the along-track DWT (three levels
merged), the cube writer, the cube loader, each of the four lanes, the
packetizer and each of the rate allocator's two slope histograms. A lane store word that the loader's sweep reads with an
uncorrectable error is reported by the cube loader, and a corrected one by
the lane. Events of different sources in one clock all count, and events of
one source in one clock count once. Uncorrectable errors of one source in
one clock can belong to two or more stripes (two transform levels, or the
loader's staging buffer and sweep). Every such stripe is then logged with
reason 8 and flagged, one stripe a clock, and the later entries are not
counted again. When several sources report an uncorrectable error in one
clock, the error log takes the first of them in the order just given.

A stripe is flagged in its record, so trailer bit 1 is set in the packets of
the stripe that start after the flag reaches control. Packets of the stripe
that were started earlier keep the bit clear. The packetizer's report store,
read buffer and packet buffer also flag the packet that takes the word.

A two-bit error in a word of the packetizer's read buffer or packet buffer
flags every packet that takes a bus word of that RAM word. Trailer bit 1 and
the descriptor error bit of each such packet are set, and the packet is
written with a CRC that matches the bytes written. The trailer itself is
formed after the packet buffer and cannot be hit.

Such an error is counted once, and the stripe of each packet that takes one
of the two bus words is logged with reason 8, in the order the words leave
the buffer. The stripe of the first bus word is logged after that word
leaves. When the second bus word goes to a packet of another stripe, that
stripe is logged after the second word leaves. This entry also flags the
stripe's record and sets IRQ_STATUS bit 4, but STAT_ECC_UNCORRECTED does not
step again. When both packets belong to one stripe, one entry is written.
Because the error log keeps the last event, ERROR_LOG then names the second
stripe until a later event replaces it.

The packetizer's report store, read buffer and packet buffer can hit up to
three stripes in one clock. The packetizer then sends one stripe a clock,
each later one as an entry without a count, so every stripe hit is logged
and flagged within eight clocks. A stripe hit again while it waits is logged
once.

A two-bit error in a word of the input FIFO marks both of its entries, and
ingest uses a marked entry as read, except that a marked abort entry is
taken as a sample and drops no stripe. A flipped entry kind can move the
later samples of its stripe, and ingest then fills the stripe to its end or
throws away its surplus entries, so every stripe still has its full size
and the job ends without ABORT. Ingest flags the stripe that a marked entry
acts on, and the next stripe as well when it starts before an unmarked
sample has followed the marked entry. Later stripes are exact, except when
an abort entry of an overflow was in the FIFO as the marked entry was read.
The marked entry may then have been that abort entry, and every later
stripe of the job is flagged. The error is logged with reason 8 and the job
and stripe that the older entry of the word acts on when it leaves the
FIFO. The ingest chapter lists the stripe that each kind of entry acts on
and the cases logged without a tag.

.. list-table:: Stripe flagged on an uncorrectable error
   :header-rows: 1

   * - Memory
     - Unit
     - Stripe flagged
   * - input FIFO
     - ingest
     - the stripe that each entry of the word acts on, and the next stripe
       when it starts before an unmarked sample follows the word
   * - bad-pixel map
     - ingest
     - the stripe whose samples use the word; none for a word read ahead
       and not used, or read through BADPIX_DATA
   * - column and tail stores
     - spectral DWT, each level
     - the stripe whose word was read (the stripe of the band-lines for a
       column word, the stripe of the held tail rows for a tail word), also
       when the word is read after the next stripe has entered the stage
   * - line stores
     - along-track DWT, each level
     - the stripe of the line read
   * - row buffers
     - cube writer
     - the stripe of the run read
   * - staging buffer
     - cube loader
     - the stripe of the cube that takes the word. The error also sets that
       cube's load error, as an LPDDR error response does, so its packet has
       trailer bits 1 and 2 and descriptor bit 0, and later packets of the
       stripe can carry bit 2 as well
   * - leaf and octree stores of the buffer being coded, LIS queues,
       significance list
     - each lane
     - the stripe of the cube being coded
   * - leaf and octree stores of the buffer being loaded
     - cube loader (read by its sweep)
     - the stripe of the cube being loaded. The error also sets that cube's
       load error, as for the staging buffer, so its packet has trailer
       bits 1 and 2 and descriptor bit 0, and later packets of the stripe
       can carry bit 2 as well
   * - pass recorder point RAM
     - each lane
     - the stripe of the cube being coded. The cube's hull ends at the last
       good point before the point read with the error, whose point and all
       later ones are left out of the hull record. The cube's lane report
       carries the ECC flag, so its packet has trailer bit 1 and its
       descriptor bit 0
   * - report store
     - packetizer
     - the stripe being cut, and trailer bit 1 of the packet of the report
       read
   * - read buffer (payload and hull record header words)
     - packetizer
     - the stripe of each packet that takes a bus word of the RAM word, and
       trailer bit 1 of each such packet
   * - packet buffer (header and payload words)
     - packetizer
     - the stripe of each packet that takes a bus word of the RAM word, and
       trailer bit 1 of each such packet
   * - slope histograms
     - rate allocator
     - the fixed-rate stripe whose histogram word was read, while its
       segments are added or its threshold is searched. The error reaches
       the record before the threshold is found, so every packet of the
       stripe has trailer bit 1, and the threshold and leftover can be wrong

Interrupt
---------

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE, registered, so it follows
a change of either register by one clock. A write of IRQ_ENABLE or
IRQ_STATUS takes effect at the end of the first clock of its access phase,
so ``irq_o`` shows it from the clock after the write completes. A cause
that arises in the clock of a write that clears its bit leaves the bit set.

.. list-table::
   :header-rows: 1

   * - IRQ_STATUS bit
     - Set when
   * - 0
     - DESC_PROD advances
   * - 1
     - a job ends, whether its last stripe was published or dropped, or an
       ABORT has drained
   * - 2
     - a descriptor write gets an error response (reason 5)
   * - 3
     - a stripe is dropped (reason 1 or 2)
   * - 4
     - an uncorrectable memory error is reported (reason 8)
   * - 5
     - START is refused

A job ends after every packet of its stripes that were not dropped has been
published. For a published last stripe, bit 1 is set in the clock DESC_PROD
advances past the descriptor with bit 2 (last packet of its job), so that
descriptor can be read once bit 1 is seen. A job whose last stripe is dropped
has no such descriptor and also sets bit 3, as every dropped stripe does.
Its bit 1 is set in the clock DESC_PROD advances past the last packet of its
other stripes, or in the clock of the drop when no packet of the job is
still to be published. This holds for either drop reason, and for an
overflow that closes the last stripe before its first beat. DESC_PROD does
not move for a job after its bit 1. A descriptor error ends its job without
bit 1, which is set only when the drain of an ABORT ends, whether that ABORT
follows the error or was already draining. An ABORT written while no job is
active also sets bit 1 when its drain ends.

Software sequence
-----------------

After reset, software writes COEF_BASE, STREAM_BASE, the ring registers and
IRQ_ENABLE. COEF_BASE and STREAM_BASE are job registers, but they keep their
values, so later jobs that use the same LPDDR layout need not write them
again. Both rings are empty, and DRING_RD and DESC_CONS are 0. IRQ_ENABLE is
normally 0x3F, so that errors raise the interrupt as well.

The LPDDR layout and the rings are sized from SLOT_BYTES. At the smallest
lossless slot, 409,600 bytes, the 512 stream slots take 200 MiB from
STREAM_BASE, and the data ring must have at least 524,288 bytes, the next
power of two. DESC_COUNT can be any value in its range. A larger ring lets
software take packets less often.

A job that replaces bad pixels needs the map first. While STATUS bit 2 is
set, software writes 0 to BADPIX_INDEX and then the 4,096 map words, word
16b + p / 32 holding pixels p to p + 31 of band b, through BADPIX_DATA, and
may read them back the same way. It then sets JOB_MODE bit 24 for every job
that uses the map. The map keeps its contents through later jobs and
through a reset, so it is written again only when it changes. A reset during
a BADPIX_DATA write can leave the word at the index with its old value, the
new one or a mixture of the two, which may read with a memory error, so
software writes that word again after such a reset. Every other word keeps
its value.

A job with priorities writes CUBE_PRIORITY_0 to CUBE_PRIORITY_15 with the
other job registers, and writes them again, to zero if need be, for a job
without. In a fixed-rate job the largest cap of the table can reach nearly
eight times the cap of a job without priorities, and a cube codes on to the
first pass end at or above its cap, so SLOT_BYTES - 1,024 must hold the
largest cap in bytes with a pass to spare (twice the cap is ample) to avoid
slot overflows.

For each job, software writes the job registers, writes START and reads
STATUS. While bit 3 is set, START is written again a little later, or the
registers are corrected. The sensor sends the job's first line only after
START is accepted, because beats before it are discarded.

On an interrupt, software reads IRQ_STATUS and writes the value read back to
it, which clears those bits. It then reads DESC_PROD and takes the
descriptors from DESC_CONS up to it, in order. Descriptor n is at
DESC_BASE + 16 x (n mod DESC_COUNT), and its packet starts at DRING_BASE +
(start mod DRING_SIZE) and wraps at the ring end. Software then adds the lengths of the
packets taken to DRING_RD and writes it, and writes DESC_CONS with the index
after the last descriptor taken. IRQ_STATUS must be cleared before DESC_PROD
is read. A descriptor published in between then sets bit 0 again and is not
left waiting for a later interrupt.

The descriptor error bit and the header and trailer flags tell which packets
are affected by an error. ERROR_LOG keeps only the last event and is not
cleared by a read, so the statistics counters, read at START and at the end
of the job, give the number of each kind of event.

IRQ_STATUS bit 1 (job done) is set in the clock DESC_PROD passes the job's
last descriptor, so the last packet is among the descriptors taken in the
same interrupt, also when the job's last stripe was dropped (bit 3 with
bit 1). After a clean job, DRING_WR equals DRING_RD and DESC_PROD equals
DESC_CONS.

After IRQ_STATUS bit 2 (descriptor error), or to stop a job, software clears
IRQ_STATUS bit 1, writes ABORT and waits for the bit. It then takes the
descriptors published up to the drain and sets DRING_RD to DRING_WR before
the next START.
