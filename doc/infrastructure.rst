Infrastructure
==============

The infrastructure units are the memory wrappers, the FIFOs, the reset
synchronizer, a round-robin arbiter and the LPDDR port that four engine units
share. Every other unit reaches storage only through ``lmj_ram_sp``,
``lmj_ram_1r1w`` and ``lmj_fifo``, so the mapping to the PDK's macros is
decided in one place.

Single-port RAM
---------------

``lmj_ram_sp`` has one port for reads and whole-word writes. Read data appears
on ``rdata_o`` one clock after a read request and is held until the next read.
A write does not change ``rdata_o``.

============== ========= =========== ==========================================
Port           Direction Width       Description
============== ========= =========== ==========================================
clk_i          in        1           clock
rst_ni         in        1           asynchronous reset, active low
req_i          in        1           access in this clock
we_i           in        1           write when ``req_i`` is asserted
addr_i         in        AddrWidth   word address, below ``Depth``
wdata_i        in        Width       write data
rdata_o        out       Width       read data, one clock after the read,
                                     corrected
ecc_single_o   out       1           the read of two clocks before had a
                                     corrected single-bit error
ecc_double_o   out       1           the read of two clocks before had an
                                     uncorrectable error
============== ========= =========== ==========================================

``AddrWidth`` is ``$clog2(Depth)``, at least one.

Error correction
~~~~~~~~~~~~~~~~

Every word is stored with SECDED check bits, which are added on write and
checked on read. Every RAM of the engine is written in whole words, so no
write needs a read first. The code is the extended Hamming code. For ``Width``
data bits (k) it uses the smallest r with 2^r >= k + r + 1 Hamming bits and
one overall parity bit, so the stored word has ``Width + r + 1`` bits.

.. list-table:: Check bits
   :header-rows: 1

   * - Data bits
     - Hamming bits r
     - Stored bits
   * - 2 to 4
     - 3
     - k + 4
   * - 5 to 11
     - 4
     - k + 5
   * - 12 to 26
     - 5
     - k + 6
   * - 27 to 57
     - 6
     - k + 7
   * - 58 to 120
     - 7
     - k + 8
   * - 121 to 247
     - 8
     - k + 9

The code positions are numbered from 1. Hamming bit j sits at position 2^j,
and the data bits fill the other positions in ascending order, so data bit 0
is at position 3, data bit 1 at 5 and data bit 4 at 9. Hamming bit j is the
XOR of the data bits whose position has bit j set. The overall parity bit is
the XOR of all data and Hamming bits, which makes the parity of the whole
stored word even. The stored word is laid out as follows, with the data in the
low bits.

=================== ============================
Stored bits         Contents
=================== ============================
``Width-1:0``       data
``Width+r-1:Width`` Hamming bits, bit j in ``Width+j``
``Width+r``         overall parity
=================== ============================

On read the syndrome s is the stored Hamming bits XOR the Hamming bits
recomputed from the stored data, and p is the parity of the whole stored
word.

=============================== ============================================ ==============
Syndrome and parity             Read data                                    Event
=============================== ============================================ ==============
s = 0, p = 0                    as stored                                    none
p = 1, s <= k + r               the data bit at position s inverted, if any  single
p = 0, s != 0                   as stored                                    double
p = 1, s > k + r                as stored                                    double
=============================== ============================================ ==============

With p = 1 and s = 0 the overall parity bit itself was flipped, and with s a
power of two a Hamming bit was flipped. Both count as corrected single-bit
errors, and the data is unchanged. Three or more flipped bits can read as
any of the rows above.

Read data is checked and corrected between the storage and ``rdata_o`` in the
clock after the read, so the read latency stays one clock. The events are
registered once more. ``ecc_single_o`` or ``ecc_double_o`` is asserted for
one clock, in the clock after the read data appears, for every read whose
word had an error. A word held on ``rdata_o`` across idle clocks is not
reported again. The two outputs are never asserted together. The data of a
read with an uncorrectable error is the stored data bits unchanged, and the
user must not rely on it.

The check bits are computed from ``wdata_i`` in the clock of the write, and
the correction follows the storage in the clock after the read. Each adds a
tree of XOR gates about log2 of the word width deep to the caller's path, so a
caller whose write data or read data already takes most of the period must
register it before the wrapper or after it.

Note that a read of a word that was never written returns whatever the
array held at power-up, which can report either event. Units must not read
words they have not written.

Mapping to storage
~~~~~~~~~~~~~~~~~~

The sizes below count the stored word, check bits included. An array of at
most 4,096 stored bits is built from flops with no reset on the data. A larger
array is tiled from one type of ASAP7 fakeram macro. Columns of
macros cover the width, and rows cover the depth. The upper address bits
select the row, and the row of a read is registered to steer the read data in
the next clock. The macros drive unknown read data after an idle clock, so the
wrapper keeps the last read word in a register of its own.

The macro type is the one whose tiling has the smallest footprint, counting a
2 um placement halo on every side of each macro. The footprint stands in for
wasted bits because a pure count of unused bits favours hundreds of 64-word
macros, whose halos and periphery cost more than the bits they save. On a tie
the earlier entry of the table below wins. The table lives in
``lmj_ram_pkg``.

=================== ======= ======= ==============
Macro               Words   Bits    Size (um)
=================== ======= ======= ==============
fakeram7_2048x39    2048    39      20.33 x 166.6
fakeram7_256x256    256     256     33.25 x 84.0
fakeram7_256x32     256     32      8.36 x 42.0
fakeram7_256x34     256     34      8.93 x 42.0
fakeram7_128x64     128     64      16.72 x 21.6
fakeram7_64x21      64      21      5.51 x 11.2
fakeram7_64x25      64      25      13.11 x 6.0
fakeram7_64x256     64      256     33.25 x 46.8
fakeram7_64x28      64      28      14.63 x 6.0
=================== ======= ======= ==============

For example, the ingest FIFO keeps 8,192 words of 38 data bits (45 stored
bits) in eight fakeram7_2048x39 macros in two columns and four rows, and a
600 x 70-bit array (78 stored bits) takes nine fakeram7_256x32 macros.

The simulation models in ``rtl/macros`` replace the addressed word on a write
and give unknown read data after a write or an idle clock. Each model has a
task ``flip_bit(addr, index)`` that inverts one stored bit. Only testbenches
call it. Every model instance sits in a generate block named ``gen_macro``
inside ``lmj_ram_macro`` and ``lmj_regfile_macro``, so a testbench reaches
the model of tile (row, column) by one path for every macro type. Synthesis
and layout use the platform's Liberty and LEF views of the same names.

One-read one-write RAM
----------------------

``lmj_ram_1r1w`` reads one word and writes another in the same clock. Its
ports are those of ``lmj_ram_sp`` with the access split into ``rd_req_i``,
``rd_addr_i`` and ``rdata_o`` for the read and ``wr_req_i``, ``wr_addr_i`` and
``wdata_i`` for the write. A read of the word being written returns the old
word. Words carry the same check bits as in ``lmj_ram_sp`` and the events
have the same timing. In the banked form each half checks its own words and
the two halves' events are ORed.

Up to 4,096 stored bits the array is built from flops. A larger array is tiled
from the fakeregfile macros (128 x 64, 64 x 64 and 32 x 46) by the same footprint
rule, as long as no more than eight macros are needed. Past that limit the
caller can set ``BankedByMsb``, which builds the array from two single-port
halves selected by the top address bit. The caller must then keep the read and
the write of one clock in opposite halves, which an assertion checks. Any other
shape stops elaboration with an error that names the limit.

Memory error events
-------------------

A unit reports the events of its RAMs to control as one ``lmj_pkg::ecc_event_t``
(``single``, ``double``, ``has_tag`` and ``tag``), registered in the unit.
``lmj_ecc_merge`` joins ``Count`` such events into one in a register. The
merged ``single`` and ``double`` are the OR of the inputs of the clock. Every
input with ``has_tag`` names a stripe, and the merged event can carry one.
The merge therefore keeps one bit per tag value for the stripes named and not
yet sent, and sends one of them each clock, chosen in turn over the eight tag
values by ``lmj_rr_arbiter``. A tag named while nothing waits is sent in the
next clock, as a single event would be. Tags named in one clock follow one
another, a tag waits at most seven clocks, and a tag named again while it
waits is sent once. Because the counts are not delayed, a tag sent in a later
clock names one more stripe of an error already counted, which the event
type allows. The control port and the outcome of each event are specified in
the interface chapter.

The merge joins the three levels of each transform step in the engine, the
six row buffers of the cube writer, the staging buffer and the sweep in the
cube loader, and the report store, the two buffers and the second-stripe
event in the packetizer.

FIFOs
-----

``lmj_fifo`` takes the entry type as the type parameter ``T`` and the number
of entries as ``Depth``. The output is registered, so an entry pushed in one
clock can be popped in the next at the earliest. ``in_ready_o`` depends only on
the occupancy, so a full FIFO does not take a push in the clock in which it is
popped. ``flush_i`` empties the FIFO and drops a push of the same clock.

============== ========= =========== ==========================================
Port           Direction Width       Description
============== ========= =========== ==========================================
clk_i          in        1           clock
rst_ni         in        1           asynchronous reset, active low
flush_i        in        1           empty the FIFO
in_valid_i     in        1           push request
in_ready_o     out       1           room for a push
in_data_i      in        T           pushed entry
out_valid_o    out       1           an entry is at the output
out_ready_i    in        1           pop when ``out_valid_o`` is asserted
out_data_o     out       T           oldest entry
count_o        out       CountWidth  entries held, ``$clog2(Depth + 1)`` bits
============== ========= =========== ==========================================

A FIFO of at most 4,096 bits of storage is built from flops. A larger one is
built as ``lmj_fifo_sram``, which can also be instantiated directly.

Deep FIFO
~~~~~~~~~

``lmj_fifo_sram`` keeps two entries in each word of an ``lmj_ram_sp`` of
``Depth / 2`` words, so one push and one pop in every clock need only one RAM
access per clock. ``Depth`` must be even and at least 16. Entries move through
four stages:

#. a pair register holds an odd entry until its partner arrives,
#. a queue of two words holds complete pairs until the RAM port is free,
#. the RAM holds the words in order,
#. a head of four entries feeds the output and takes a whole word per read.

The RAM port alternates between writes and reads. A read is issued only when
the head has room for its two entries, including the word still in flight,
and a write goes first only when the queue is full. While the RAM and the
queue are empty, new entries and the odd entry in the pair register go
straight to the head, so a lightly loaded FIFO has the latency of the flop
FIFO and no entry waits for a partner. In steady state with the RAM in use the
FIFO takes a push and gives a pop in every clock, which the unit test checks
over 4,000 clocks. ``count_o`` counts every entry in the four stages.
``ecc_single_o`` and ``ecc_double_o`` pass on the RAM's events. ``lmj_fifo``
leaves them unconnected, so a deep FIFO reached through ``lmj_fifo`` corrects
errors but does not report them.

Both entries of a RAM word read with an uncorrectable error are marked, and
the older one also carries the error event. A reader that counts the error
when that entry is popped therefore counts each RAM read once and can name
the stripe or packet that takes the entry. Ingest and the packetizer count
in this way and leave ``ecc_double_o`` unused.

================= ========= =====================================================
Port              Direction Description
================= ========= =====================================================
out_error_o       out       the entry at the output is marked
out_error_first_o out       the entry at the output is the older entry of a
                            marked word and carries its error event
error_dropped_o   out       one-clock pulse when a flush clears an error event
                            that has not left, or a word whose read was in
                            flight
================= ========= =====================================================

Reset synchronizer
------------------

``lmj_rst_sync`` is the one place where a reset is synchronized. It asserts
``rst_no`` asynchronously with ``rst_ni`` and releases it on the second rising
clock edge after ``rst_ni`` is released. The top level instantiates one per
clock.

Round-robin arbiter
-------------------

``lmj_rr_arbiter`` grants one of ``Count`` requests in the clock in which
``enable_i`` is asserted. The search starts after the last granted requester,
so every requester is served within ``Count`` grants. The grant depends on the
requests in the same clock, and the pointer moves only on a grant. The
requests come in on ``request_i``, and the grant goes out one-hot on
``grant_o`` and as a number on ``grant_index_o``, which names the requester
that would win even while ``enable_i`` is low. After reset the search starts
at requester 0.

LPDDR port
----------

``lmj_lpddr_port`` joins four client AXI4 masters into the one AXI4 master
that reaches the LPDDR controller. Data is 128 bits wide. The request and
response structs are the type parameters ``req_t`` and ``rsp_t``, and the
limits come from ``Cfg.lpddr_max_reads`` and ``Cfg.lpddr_max_writes``.

===================== ========= ================= =================================
Port                  Direction Type              Description
===================== ========= ================= =================================
clk_i                 in        logic             clock
rst_ni                in        logic             asynchronous reset, active low
client_req_i          in        req_t [4]         client requests
client_rsp_o          out       rsp_t [4]         client responses
mem_req_o             out       req_t             request to the controller
mem_rsp_i             in        rsp_t             response from the controller
read_error_o          out       logic             one pulse per read beat with an
                                                  error response
read_error_client_o   out       lpddr_client_e    client of that beat
write_error_o         out       logic             one pulse per write response
                                                  with an error
write_error_client_o  out       lpddr_client_e    client of that response
===================== ========= ================= =================================

The clients are indexed in the order of ``lmj_pkg::lpddr_client_e``: cube
writer, stream writer, cube loader and packetizer.

Normal operation
~~~~~~~~~~~~~~~~

Each client uses only the low ``AxiIdWidth - 2`` bits of its IDs. The port
puts the client number in the top two bits of AR and AW IDs, routes R and B
back by those bits and returns the client's own ID with the top bits cleared.

Read addresses are granted round-robin into a two-entry queue toward the
controller, at most one per clock. Write addresses are granted round-robin in
the same way, and each grant also records the client and burst length in a
four-entry write order queue. The write data of the oldest recorded burst is
taken from its client at one beat per clock into a two-entry queue toward the
controller, so W follows AW order and bursts are never interleaved. The port
counts beats against the recorded length to find the end of a burst.

``r_ready`` toward the controller is always asserted. Read data passes through
one register to the client. Write responses pass through a two-entry queue, so
a client that holds ``b_ready`` low also stalls the responses of the other
clients behind it.

At most ``lpddr_max_reads`` read bursts (16) and ``lpddr_max_writes`` write
bursts (16) are in flight. A read burst counts from its grant to its last beat,
and a write burst from its grant to its write response.

Error responses (SLVERR and DECERR) reach the client unchanged. Every read
beat and every write response with an error also gives a one-clock pulse on
the matching error output together with the client number, for the status
counters.

Client rules
~~~~~~~~~~~~

The port relies on the following rules, and assertions in the port check each
of them in simulation.

========================== ======================================================
Rule                       Reason
========================== ======================================================
``r_ready`` always high    a client issues a read only when it can take the
                           whole burst
whole burst before AW      the client holds all write data when it raises AW and
                           keeps ``w_valid`` asserted until the last beat, so W
                           never waits on a client
top two ID bits zero       the port owns them
INCR bursts within 4 KB    AXI4 forbids a burst across a 4 KB boundary
payload held while waiting AR, AW and W do not change while valid is asserted
                           and ready is not
``w_last`` on the last     the last beat of a burst carries ``last`` and no
beat                       other does
========================== ======================================================

The port itself checks that its own AR, AW and W payloads are held while they
wait, that the outstanding counts stay within the limits, that R and B arrive
only for IDs with bursts in flight and that read data reaches the clients in
the order the controller sent it.

Reset
~~~~~

Reset empties every queue and clears the outstanding counts. Bursts in flight
at reset are lost, so the controller must be reset with the port. A request in
the first clock after reset is granted in that clock.

Verification
------------

The unit tests in ``dv/common`` drive every FIFO and RAM shape above against
reference queues and arrays in the testbench. They check data, ``count_o``,
the exact flow control of the flop FIFO, bounded latency of the deep FIFO, the
full rate of the deep FIFO, the macro choice of each tiled shape and the
release timing of the reset synchronizer.

Errors are injected into every RAM form (single-port flops and macros,
one-read one-write flops and regfile macros, and the banked form) by
inverting stored bits from the testbench, through hierarchical access to the
flop arrays and through ``flip_bit`` in the macro models. During random
traffic about 2 % of clocks flip one or two bits of a random word. A sweep
then writes every word, flips one bit and reads it, and does the same with
two adjacent bits, so every stored bit position is flipped. The testbench
expects corrected data and a single event after one flip, a double event
after two, and no event otherwise, each in its own clock, and requires at
least as many single and as many double events as the array has words.
In the 32-entry deep FIFO test about 2 % of clocks flip one bit of a RAM
word that has not been flipped since its last write. Every entry must still
leave the FIFO unchanged, at least one corrected error must be reported and no
uncorrectable one. ``lmj_ecc_merge`` is driven with random events from six
sources, with bursts in which most sources name a stripe in every clock. The
testbench requires the OR of the counts one clock later, no tag that no event
named, a tag in every clock while one waits, and no wait longer than seven
clocks. An assertion in the module checks the same bound, and the formal
chapter proves these properties. The unit testbenches of ingest, the
transform stages, the cube writer and loader, the sequencer and the lane
assert that no memory error is reported while nothing flips a stored bit.

The testbench in ``dv/lpddr_port`` runs four random clients against a
controller model with the parameters below. Each client checks every read beat
against its own record of the data it wrote, and the testbench compares the
error pulses with the error responses the clients received.

============================= ===============================================
Parameter                     Value
============================= ===============================================
read latency                  40 to 300 clocks, in order per ID
write response delay          2 to 81 clocks after the last beat
AW and W ready                asserted in 75 % of clocks
AR ready                      asserted in 90 % of clocks
client ``b_ready``            asserted in 75 % of clocks
error responses               every burst in one 4 KB page of eight
reset                         once in mid-traffic, with the controller model
first request                 AR and AW of two clients in the first clock
                              after each reset
============================= ===============================================
