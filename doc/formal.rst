Formal proofs
=============

The FIFOs, the round-robin arbiter, the memory error merge, the LPDDR port
and the stream arbiter are proved with SymbiYosys at small sizes, and the SECDED code and the 5/3
lifting step at their full sizes, as are the CRC-32 unit, the bad-pixel stage of ingest,
the slope bins of the rate allocator and the priority caps unit. Each unit has a folder in ``formal/``
with a wrapper module, ``lmj_<unit>_formal``, which instantiates the unit,
drives it from client and controller models and holds the properties, and a
``.sby`` file with one task per proof. ``lmj_fifo_sram`` shares the FIFO
wrapper.

Properties
----------

The wrappers are read with ``FORMAL`` defined, and every property is then a
clocked ``assert property`` of one expression of the form
``!rst_ni || condition``. Without ``FORMAL`` the same conditions are
concurrent assertions with ``disable iff (!rst_ni)``, which the simulator and
Verilator check under random stimulus. Values of the previous clock are held
in registers of the wrapper rather than taken with ``$past``, so both forms
check the same expression. The units' own assertions are not part of the
proofs, because the sources are read with ``SYNTHESIS`` defined.

Data is abstracted by tracking one chosen item. A free input (``pick_*``)
chooses the item as it enters the unit, and the wrapper records its value and
counts the items ahead of it. The item must leave exactly when that count
reaches zero, with the recorded value. Because the choice is free, the proof
holds for every item, and an item that is lost, duplicated or reordered
changes what leaves at the chosen position. Helper invariants on internal
state (counts against pointers, the chosen item in its storage slot) are
proved like every other property and let the induction close at a small
depth.

Constraints
-----------

Reset is asserted in the first step of every trace and never again. A reset
in mid-traffic is covered by the simulation of the wrappers. The client models keep
the rules of the LPDDR port by construction: a client holds its AR and AW
payloads until they are taken, has at most one write burst open, raises
``w_valid`` from its AW until the last beat and marks the last beat. Bursts
have one to four beats. The lanes of the stream arbiter follow the same rules
but may hold back ``w_valid`` between beats. The write data of client *c*,
beat *b* carries ``{b, c}`` in its low bits, so the controller side can tell
where each beat came from.

The controller's ready signals, read data, IDs and responses are free. Only
the outstanding-count proofs add two assumptions, because a real controller
cannot answer a request that it has not accepted: a read burst ends only while
one has been accepted, and a write response arrives only while a write address
has been accepted. The stream arbiter's bus answers only IDs below the lane
count, which are the only IDs it sends.

For the LPDDR port and the stream arbiter each task keeps one assertion, with
the helpers it needs, and the wrapper's observation outputs are cut before the
proof, so that each proof sees only the logic its property depends on.

Results
-------

Every proof of this table is unbounded, by k-induction (smtbmc with Yices) or
by PDR (abc pdr). For k-induction, k is also the depth of the base case checked from
reset. ``make formal`` runs all 64 tasks and fails on any that fails, stays
undecided or times out (``FORMAL_TIMEOUT``, 900 s by default).

================== ============================ ================================================= ===============
Unit               Size                         Property                                          Method
================== ============================ ================================================= ===============
lmj_fifo           Depth 4, 3 and 1, 4-bit      count equals pushes less pops and stays within    induction, k = 8
                   entries                      depth, flow control follows the count, the chosen
                                                entry leaves once, in order, with its value
lmj_fifo_sram      Depth 16 and 32, 2-bit       the same, without the exact flow control          induction, k = 12
                   entries
lmj_rr_arbiter     Count 4, 3 and 5             at most one grant, only to a requester, a grant   PDR
                                                whenever enabled and requested, a waiting request
                                                is passed over at most Count - 1 times
lmj_ecc_merge      Count 3 and 6                the counts are the OR of the previous clock, a    PDR
                                                tag is sent only when an input named it, a tag is
                                                sent in every clock while one waits, and no named
                                                tag waits more than seven clocks
lmj_lpddr_port     2 reads and 2 writes         ``r_ready`` high, read and write bursts within    PDR
                   outstanding                  their limits, read beats and write responses
                                                reach the client of their top ID bits unchanged,
                                                AR and AW in grant order, AR, AW and W held while
                                                stalled
lmj_lpddr_port     same                         the chosen write burst leaves on W in AW grant    induction, k = 8
                                                order, every beat from its own client, ``last``
                                                on its last beat only
lmj_stream_arbiter 4 lanes, OrderDepth 4        addresses reach the bus with the lane number as   PDR
                                                ID, no W beat without an accepted address, bursts
                                                leave whole in address order, B reaches the lane
                                                of its ID, AW held while stalled
lmj_stream_arbiter 4 lanes, OrderDepth 2        bursts leave whole in address order               PDR
lmj_ingest_replace engine configuration, map    every beat leaves once, in order, with its        PDR
                   read answered in 1 to 3      position fields, nothing leaves that did not
                   clocks                       enter, fill and markers keep their kind, a beat
                                                leaves within six clocks at one beat a clock and
                                                within seven ready clocks once its band-line has
                                                ended (see Bad-pixel stage)
================== ============================ ================================================= ===============

The OrderDepth 2 task checks the case in which the burst order queue is
smaller than the lane count. The engine uses OrderDepth 4 with four lanes.

The order and burst proofs of the LPDDR port and the stream arbiter carry
the helper invariants of the table below. Each task keeps the helpers whose
names begin with the name of its property and proves them together with it.
Without its helpers the AW order proof of the LPDDR port was not decided by
PDR within ``FORMAL_TIMEOUT`` on a loaded machine, and the burst proof of the
stream arbiter took about 100 s. With them every task of the two units closes
in under 15 s when run alone, also on a loaded machine.

================== ======================= ====================================================
Unit               Helper                  Invariant
================== ======================= ====================================================
lmj_lpddr_port     ``ar_order_queue``,     the AR or AW queue holds the addresses granted and
                   ``aw_order_queue``      not yet taken by the controller, and its write
                                           pointer is its read pointer plus its count
lmj_lpddr_port     ``ar_order_held``,      the chosen address sits in the queue slot given by
                   ``aw_order_held``       the addresses ahead of it, with its client number in
                                           the top ID bits
lmj_lpddr_port     ``w_burst_queues``      beats in the W queue run on into the head burst of
                                           the write order queue, and both queues' pointers
                                           agree with their counts
lmj_lpddr_port     ``w_burst_clients``     a client with open write data sits once in the
                                           write order queue, with its burst length, and only
                                           the head client has sent beats
lmj_lpddr_port     ``w_burst_count``       the open bursts are those in the write order queue
                                           and those whose last beat is in the W queue
lmj_lpddr_port     ``w_burst_track``       the beats of the chosen burst are where the bursts
                                           ahead of it put them, in the W queue or the write
                                           order queue
lmj_stream_arbiter ``aw_order_queued``     the address register is full exactly while one
                                           granted address waits for the bus
lmj_stream_arbiter ``aw_order_held``       the chosen address is the one in the register
lmj_stream_arbiter ``w_burst_queue``       the burst order queue holds one entry per address
                                           taken by the bus and not ended by a last beat, and
                                           its write pointer is its read pointer plus its count
lmj_stream_arbiter ``w_burst_lanes``       a lane with an open burst is in the address
                                           register or once in the order queue, the register
                                           holds the lane's length with the lane number as ID,
                                           and only the head lane has sent beats
lmj_stream_arbiter ``w_burst_track``       the chosen burst is at the place in the order queue
                                           given by the bursts ahead of it, with its lane's
                                           length, and at the head it has sent the beats
                                           counted so far
================== ======================= ====================================================

SECDED code
-----------

``lmj_secded_formal`` encodes a free data word with ``lmj_secded_enc`` and
decodes it with three ``lmj_secded_dec`` instances: unchanged, with the code
bit at a free position flipped, and with the bits at two free, different
positions flipped. Positions cover the data, Hamming and overall parity bits.
The clean word must come back unchanged with neither flag, the single flip
must be corrected with ``single_o`` alone, and the double flip must raise
``double_o`` alone. The harness has no state, so the proofs check the
properties as immediate assertions at a bounded depth of 1, which covers
every data word and position pair.

The script flattens the design and gathers its XOR chains into reduction
cells (``extract_reduce``) before the proof. Without that step the solver
must show that the data bits cancel between encoder and decoder, and a 12-bit
code took longer than a minute.

One task runs per data width. The widths are those of every RAM wrapper in
the engine, read from the elaborated design (``lmj_ram_sp``, ``lmj_ram_1r1w``
and ``lmj_fifo_sram``, which stores two entries per word). A new width is
added to ``FORMAL_SECDED_WIDTHS`` in ``formal/formal.mk`` and to the list in
``formal/secded/tb.sv``.

===== ==========================================================
Width RAM
===== ==========================================================
3     sequencer set queue, level 4 (earlier one entry a word)
6     sequencer set queue, level 4, two entries a word; level 3 (earlier)
9     sequencer set queue, level 2 (earlier one entry a word)
12    sequencer set queue, level 3, two entries a word; level 1 (earlier)
14    significance list and set queue, level 0 (earlier one entry a word)
18    sequencer set queue, level 2, two entries a word
20    cube writer row store
24    sequencer set queue, level 1, two entries a word
28    sequencer set queue, level 0, and significance list, two entries a word
38    ingest FIFO (two 19-bit entries)
40    lane octree store
42    packetizer report store (before the ECC flag)
43    packetizer report store
48    along-track line store (earlier two 24-bit values a word)
64    rate allocator histogram
68    along-track position store, level 3
80    lane leaf store
84    along-track line store, level 3
104   pass recorder point store
129   cube loader staging
136   along-track position store, levels 1 and 2
168   along-track line store, levels 1 and 2
192   spectral tail store
240   spectral column store
256   packetizer word buffer
258   packetizer read buffer
===== ==========================================================

CRC-32
------

The reference is the IEEE 802.3 CRC stepped one bit at a time (reflected
polynomial 0xEDB88320, lowest byte and bit first), ``crc_bit`` of
``lmj_crc32_ref_pkg``. A whole word step is written as a chain of row sets
over the step's inputs, the word and the 32-bit state. The set for bit *r*
after *k* data bits lists the inputs whose parity is bit *r* of the
remainder at that point. The sets are built at elaboration by applying the
one-bit step to the sets themselves, and two tasks prove the rest.

``steps`` proves the chain (``lmj_crc32_chain``) against ``crc_bit`` for every
state and word. The first sets give the state unchanged, each set follows
from the one before by ``crc_bit`` with the next data bit, and the sets after
12 and 16 bytes give the same remainder as the state's share (the word taken
as zero) plus the word's share (the state taken as zero). The chain has no
state, so the assertions are immediate and the depth is 1.

``unit`` proves ``lmj_crc32`` against those sets by induction from reset.
``lmj_crc32_formal`` feeds it free words of 16 bytes, or of 12 bytes where
``short_i`` is set, with free ``first_i`` and ``last_i`` and gaps. From the
unit's own state one clock earlier, the harness predicts the next state as
the word's share, plus the seed's share on a first word and the state's
share on any other. The state must equal the prediction in every clock,
``crc_o`` must be its inverse while ``crc_valid_o`` is high, and
``crc_valid_o`` must rise exactly two clocks after each last word. A helper
assertion ties the unit's data term register to the word's share, which the
harness registers with the word in the same way.

Both tasks flatten the design and gather its XOR chains into reduction cells
(``extract_reduce -allow-off-chain``, then ``opt -full``), as the SECDED
proofs do. That reduces each parity to the set of its inputs, so equal sets
are merged before the solver runs. Without that step, Yices and Bitwuzla each
ran 10 minutes on one 16-byte step against the serial reference without a
result.

The proofs cover every packet by the steps they are made of. The simulation
of the wrapper also checks each word step against ``crc_serial`` of the
reference package and each CRC against a reference stepped over the whole
packet, and the testbench checks the reference against the standard check
value (0xCBF43926 for "123456789").

5/3 lifting
-----------

``lmj_lift_formal`` drives ``lmj_lift`` with Step 0 and the 5/3 filter from
free pairs, free neighbours, mirror flag and enable, over the whole signed
24-bit range. The harness undoes the update and then the predict with the
results and the same neighbours, and the even and odd samples must come back
exactly. Where a result does not fit a coefficient it wraps, and the inverse
wraps the same way, so reconstruction holds over the whole range. The
``unsupported_o`` flag must stay low. The proof is unbounded (k-induction,
k = 2), with one helper assertion on the unit's registers.

The unit's own assertions, which are kept out of the proof with
``SYNTHESIS``, require results to fit a coefficient, so the testbench draws
operands of magnitude up to 2\ :sup:`22`.

=========== ====================================== ======================== ===============
Folder      Size                                   Property                 Method
=========== ====================================== ======================== ===============
secded      26 data widths, 3 to 258 bits          clean, single and double bounded, depth 1
                                                   flips                    (no state)
crc32       row sets after each of 128 data bits   sets follow the serial   bounded, depth 1
                                                   step, shares add up      (no state)
crc32       16-byte and 12-byte words              state step, CRC and its  induction, k = 6
                                                   timing
lift        Step 0, 5/3, 24-bit coefficients       perfect reconstruction   induction, k = 2
=========== ====================================== ======================== ===============

Bad-pixel stage
---------------

``lmj_ingest_replace_formal`` drives ``lmj_ingest_replace`` at full size,
with the engine's configuration and the assembled beat type. The stage has no
size parameter, because the map layout fixes the 512-pixel band-line. Every
input is free: beats of every kind and any position (received samples, fill,
markers, stripe starts and ends, with free sample values), job start with a
free band count and ``badpix`` bit, abort, and the output's ready. The map
read port is answered by a model that returns a free word with a free
uncorrectable mark one to three clocks after each read (the map RAM answers
in three). The map only steers replacement, so the proofs hold for every map.
The input order is not constrained either, so the proofs also cover streams
that the assembly never sends. The stage's own assertions on that order are
checked in simulation only.

The harness counts the beats inside the stage and the markers among them,
and tracks one chosen beat as the other wrappers do. A sample or fill beat
must leave with the band, pixel, line, tag, ``first`` and ``last`` it
entered with, and a marker as ``abort`` with its tag. A beat leaves in the
clock of its output handshake. A band-line ends at pixel 511 or at a marker.
Every task is unbounded (PDR) and closes in under 15 s.

======== ================================================================
Task     Property
======== ================================================================
order    the chosen beat stays inside until the beats ahead of it have
         left, and then leaves with its position fields
entered  no beat leaves an empty stage, no marker leaves unless one is
         inside, no sample or fill leaves while only markers are inside,
         and at most seven beats are inside (six held and one at the
         output)
kinds    while the chosen beat is the oldest inside, a fill beat raises
         stat_fill_o exactly once, by the clock in which it leaves, leaves
         with its sample less 8192 and never raises stat_replaced_o, and a
         marker raises neither
latency  if a beat enters in each of the four clocks after the chosen one,
         or its band-line ends sooner, and the output is ready from its
         entry on, the chosen beat leaves at most six clocks after it
         entered
drain    once the chosen beat's band-line has ended, by the beat itself or
         a later one, or four beats have entered behind it, it leaves by
         the seventh clock with the output ready, counted from that clock
         and with no further input
======== ================================================================

The latency bound is the stage's delay at one beat a clock given in the
ingest chapter. The drain bound follows from the six beats held and the
output register, since every clock with the output ready moves the oldest
beat on once a band-line has ended. A job's last beat ends its band-line, so
the drain task also shows that it leaves without more input. With either
bound one clock shorter, the proof fails.

The order task carries two helpers. ``order_count`` ties the beats and
markers inside to the held count, the held beats' marks and the output
register, and the model's open read to the stage's pending read.
``order_slot`` places the chosen beat in the held slot given by the beats
ahead of it, or in the output register. The other tasks close without
helpers.

A proof of this harness that PDR fails ends with status ERROR rather than
FAIL, because converting its trace to a witness file stops with an
assertion error. Both count as failed, and the trace can be found with a
bounded run of smtbmc instead.

Slope bins under priority
-------------------------

``lmj_rate_alloc_slope_formal`` feeds free hull points (length, distortion,
``first``, ``tail`` and gaps) with a free priority w to two instances of
``lmj_rate_alloc_slope``: the unit under proof, and a reference with
``in_weight_i`` tied to 0. Flush is free. A record must begin with its first
point, after reset and after every flush, as the allocator sends it. The
``user_t`` field carries the priority, whether the record's tail has been
seen, and whether the segment is the first of its record. Every task is
unbounded (PDR).

====== ===================================================================
Task   Property
====== ===================================================================
order  a segment's bin is never above the bin of the segment before it in
       the same record
tail   a tail segment leaves in bin 0
range  every bin is at most 767 and at least the reference's bin for the
       same segment, and both instances put out the same segments with the
       same tail flags and user fields
shift  every bin is 0 once the record's tail has been seen, and otherwise
       min(b + 16w, 767) with b the reference's bin
====== ===================================================================

The shift task also assumes that a record keeps the priority of its first
point, which the other tasks do not need.

Priority caps
-------------

``lmj_ctrl_weight_caps_formal`` drives ``lmj_ctrl_weight_caps`` with a free
table, band count and cube cap at each start, and with free clears. Band
counts are 16 to 256 in steps of 16, and start and clear are never asserted
together. A start during a run starts a new one. The wrapper samples the job
at start and sums 2^w by segment to give S. It then divides cap x 8B by S by
restoring division, one bit a clock, and takes cap_w as that quotient
shifted right by 3 - w.

Done must follow start by exactly 23 clocks unless a clear or a new start
comes first, and ``busy_o`` must be high in each clock from the one after
start up to the one before done. The cap tasks are unbounded by k-induction
(k = 2), with three helpers that tie the unit's state to the clocks since
start, its segment sums, segment count and cap to the job, and its divisor,
quotient and remainder registers to the wrapper's division. The cap0 and
cap1 tasks were not decided within ``FORMAL_TIMEOUT``, so they are left out
of ``make formal`` and its count, and caps 0 and 1 rest on simulation.
The other tasks are unbounded (PDR) without helpers.

======== ==================================================================
Task     Property
======== ==================================================================
cap0 to  when ``done_o`` is high, ``caps_o[w]`` equals the wrapper's cap_w,
cap3     one task per w
latency  ``done_o`` is high exactly 23 clocks after start, and ``busy_o``
         from start to done
clear    in the clock after a clear, ``busy_o`` and ``done_o`` are low
hold     ``caps_o`` keeps its value from done to the next start
======== ==================================================================

That restoring division gives floor(cap x 2^w x B / S) is not proved. The
testbench checks it for every cap, every band count and every S from B to
8B, and checks that the quotient fits 11 bits. The simulation also checks
each cap against the division operator and against the products cap_w x S
and (cap_w + 1) x S. A direct proof of the floor, either against a division
operator or by those products, was not decided by Yices or Bitwuzla in 10
minutes, even without the unit.

=============== =============================== ========= ==========
Folder          Task                            Method    Run time
=============== =============================== ========= ==========
slope_weight    order                           PDR       4 s
slope_weight    tail                            PDR       1 s
slope_weight    range                           PDR       258 s
slope_weight    shift                           PDR       117 s
weight_caps     cap2, cap3                      k = 2     29 s each
weight_caps     cap0, cap1                      k = 2     undecided
                                                          in 900 s
weight_caps     latency, clear, hold            PDR       under 5 s
=============== =============================== ========= ==========

Simulation of the wrappers
--------------------------

``make formal`` also runs each folder's testbench in the simulator, and
``make formal-sim`` runs it in Verilator as well. Each testbench drives its
wrappers from a seeded generator for 20,000 clocks, with a second reset in
mid-traffic, and varies the load every few hundred clocks so that queues fill
and drain. A run fails if a property was never exercised: no chosen item
checked, a FIFO never full, empty or flushed, an arbiter never granted with
every request up, a merge whose tags never waited behind one another or never
reached the wait bound, the port's limits never reached, the stream
arbiter's order queue never full. For the bad-pixel stage a run also fails
if no chosen beat was a marker or fill, none left at the six-clock bound or
after its band-line ended, six beats were never held, no stripe's last beat
or marker was sent, no sample was replaced, no abort came, or no job ran
with or without the map.

The bad-pixel stage's testbench sends stripes in the assembly's order, with
short lines, filled band-lines and scattered fill, cuts 60 % of the stripes
in their first half by a drop marker or an abort, and starts jobs with and
without ``badpix``. It runs 200,000 clocks, because a stripe of 16 bands
takes over 8,000 beats.

================ ==================================================
Folder           Configurations
================ ==================================================
fifo             Depth 4, 3 and 1
fifo_sram        Depth 16 and 32
rr_arbiter       Count 4, 3 and 5
ecc_merge        Count 3 and 6, bursts of named stripes
lpddr_port       limits 2 and 2, limits 4 and 5, in-order controller
stream_arbiter   OrderDepth 4 and 2
secded           every width of the table above, 4,000 words each
crc32            20,000 clocks of packets of 1 to 12 words
lift             20,000 clocks of pairs at random and extreme values
ingest_replace   16 bands, stripes of one line, map read in 1 or 2 clocks;
                 16 bands, stripes of two lines, map read in 1 to 3
                 clocks
slope_weight     20,000 clocks of records of 1 to 12 points, a quarter
                 of them steep enough to reach bin 767, with flushes
weight_caps      2,000 jobs with clears and restarts, after the division
                 check over every cap, band count and S
================ ==================================================
