Lane coder
==========

The lane coder turns the sequencer's decisions into the coded stream of one
cube, keeps the truncation points of its passes and writes the stream and the
hull record into the cube's slot. ``lmj_lane_coder`` joins three units and
holds the job fields that the completion report needs.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``lmj_ac_coder``
     - arithmetic coder, end-of-cube checks, byte tokens
   * - ``lmj_pass_recorder``
     - distortion, truncation points, upper convex hull, hull record
   * - ``lmj_pass_slope``
     - slope comparison by cross multiplication for the hull
   * - ``lmj_stream_writer``
     - byte packing, AXI4 bursts into the slot, completion after the last
       response
   * - ``lmj_stream_arbiter``
     - merges the four lanes' write masters into one LPDDR client

Coder internal types are in ``lmj_ac_pkg``. The coder reads the shared
decision through its own view of the same layout, ``ac_decision_t``, so the
wrapper casts ``decision_t`` to it and checks at elaboration that both have
the same width.

Ports of lmj_lane_coder
-----------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - clk_i, rst_ni
     - in
     - logic
     - clock and asynchronous active-low reset
   * - start_i
     - in
     - logic
     - one-clock pulse that begins a cube, accepted only while busy_o is low
   * - abort_i
     - in
     - logic
     - control's one-clock abort, drops the cube (section Abort)
   * - job_i
     - in
     - cube_job_t
     - slot address and size, mode, cap, priority, tag and cube, sampled
       at start_i
   * - top_planes_i, load_error_i
     - in
     - logic
     - sampled at start_i and reported in the hull record and completion
   * - dec_valid_i, dec_ready_o, dec_i
     - in
     - decision_t
     - decisions from the sequencer, into the decision register
   * - stop_o
     - out
     - logic
     - the cube ended early by the cap or the slot end, held until the next
       start
   * - axi_req_o, axi_rsp_i
     - out
     - axi_req_t
     - AXI4 write master, ID 0, read channel unused
   * - done_valid_o, done_ready_i, done_o
     - out
     - cube_done_t
     - completion, raised after the last write response of the cube
   * - hull_valid_o, hull_ready_i, hull_o
     - out
     - hull_beat_t
     - the hull record for the rate allocator, beat by beat
   * - busy_o
     - out
     - logic
     - from start_i until done_o is taken and the hull record has left for
       the rate allocator, and after an abort until every write is answered

Decision register
-----------------

``lmj_lane_coder`` holds each decision from the sequencer in a register
(``decision_q``) in front of the coder, so the sequencer's output FIFO drives
only that register and the coder's context read starts from a flip-flop. The
register takes a new decision in the clock that the coder takes the held
one, so the coder still takes one decision per clock and a cube takes one
clock longer. dec_ready_o is formed from registers only. The credit check
on the token queue is made when the coder takes the decision from the
register, so the register adds no item in flight.

After it has taken DecCubeEnd the register accepts nothing until the next
start_i. It is emptied in the clock after start_i and after every clock in
which stop_o is high. A held decision keeps busy_o high. Concurrent
assertions at the end of ``lmj_lane_coder`` check that an accepted decision
is held unchanged until the coder takes it, that the register is empty after
a stop or a start, and that it holds nothing outside a cube.

The paths around the register were timed on the netlist written by ``make
synth-lane``, as written, with an ideal clock and unbuffered nets.

=============================================================== ===========
Path                                                            Slack
=============================================================== ===========
read pointer of the sequencer's output FIFO into the register   +2,261.8 ps
register into stage 1                                           +663.9 ps
read pointer into stage 1, RTL without the register             -502.6 ps
=============================================================== ===========

Arithmetic coder
----------------

The coder is a four-stage pipeline that takes one decision per clock.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - takes the decision from the decision register and reads its context
       state, forwarding the state written by stage 1 when the same context
       follows itself, then looks up Qe, the renormalized Qe, its shift and
       both next states
   * - 1
     - updates the interval register A and the context state
   * - 2
     - updates L, the bit count and the byte position E, detects a byte,
       records pass ends and applies the cap and slot checks
   * - 3
     - resolves carries with one buffered byte and a count of pending 0xFF
       bytes, and pushes byte tokens into a 16-entry queue

A is the only register that feeds itself within one clock. Because A stays
in [0x8000, 0xFFFF] after every item, an MPS shifts by at most two bits, and
the shift of an LPS is a constant of the probability state, so stage 1 holds
a subtraction, a 16-bit leading-zero count and a shift. Stage 2 runs one clock
behind it on the values that stage 1 passes down (shift, addend and item
kind). The byte position counts run one and two ahead of E, so no carry chain
follows the byte decision. E is 20 bits wide, which covers the lossless bound
of 407,509 bytes.

A token carries an optional byte and a run count of 0xFF bytes (0x00 when
the run is released with a carry). The writer expands runs at one byte per
clock. The coder accepts a decision only while the token queue has room for
every token that the items in flight can still produce, so no stage ever
stalls.

Cube end
--------

The coder ends a cube on DecCubeEnd, on the first recorded pass end at or
above the cap in fixed-rate mode, and when a byte brings E to the capacity
C = slot_bytes - 1,024. The two early ends raise stop_o, drop every item
already in the pipeline and inject the flush. While stop_o is high the coder
accepts and discards decisions until the cube is reported, so a sequencer
that still offers one is drained. A decision held in the decision register
at the stop is dropped with them. A pass end whose byte brings E to C is not
recorded and flags the slot overflow. The check on E does not apply to the
byte of the flush itself, because coding has ended by then.

Pass recorder
-------------

Every item that the coder completes carries its distortion fields. The
recorder adds w(t) x 2 x 4^n for a new significant pixel and for a refinement
one, and at each recorded pass end it writes the point (length, passes
complete, distortion) into a 48 x 104-bit point RAM from address 1. Address
0 belongs to the start point (0, 0, 0), which is known and not written.
After the flush it reduces the points to their upper convex
hull in place. The stack occupies the bottom of the same RAM, with its top
two entries in registers. Each slope test takes 14 clocks in
``lmj_pass_slope``. The unit copies the three points into registers of its
own in every idle clock, so no arithmetic follows the recorder's registers
in the clock they change. It then forms the difference of the two 64 x
32-bit cross products in carry-save form, four bits of each length
difference a clock, and resolves its sign over three clocks. The distortion
differences are subtracted in two 32-bit halves, and the borrow between the
halves starts the sum at minus the matching length difference, which the
eight digit steps scale by 2^32, so no carry chain in the unit is longer
than 33 bits. A cube has at most 39 points, so the hull takes at most about
80 tests. The recorder compares a candidate point with the stack top in a
clock of its own. It keeps the distortion sum as four 16-bit chunks, each
with the carry it still owes the next, and settles a new point's chunks one
a clock, so a point reaches the RAM four clocks after the sum that forms it.
The first hull read waits for the last such write.

The record is then read out as 16-byte beats. Beat 0 is the header and beat
h + 1 is hull point h, exactly as the interface chapter lays them out. The
flag byte carries the slot overflow and the loading error only. Saturation
is known per stripe in its record and goes to the packet header from there.

The point RAM reports its corrected and uncorrectable reads on
``ecc_single_o`` and ``ecc_double_o``, which the lane adds to its own event
with the tag of the cube being coded. The lane stays busy until the record
is out, so the tag is still that cube's.

A corrected read is used as corrected. A point read with an uncorrectable
error never enters the hull, because its fields cannot be trusted. The hull
then ends at the last good point before it, as follows.

.. list-table::
   :header-rows: 1

   * - Read
     - Hull kept
   * - point i, read as the next candidate
     - the stack as built from points 0 to i - 1
   * - stack entry k, read back after a pop
     - stack entries 0 to k - 1
   * - stack entry k, read again before the header
     - stack entries 0 to k - 1

The start point is never read while it holds entry 0. A first point of
length 0 replaces it there, and an uncorrectable error in a read of that
entry puts the start point back, so a hull always keeps at least one point.
Every stored stack entry is read once more after the hull is built and
before the header goes out, so the header's point count already reflects an
error in those reads. The reads that send the points follow the header, so a
word that is corrupted between its second read and the read that sends it
is sent as read and only flagged. The header's stream length and pass count
come from registers and are not affected.

The lane coder sets ``ecc_error`` in its completion report when a point read
of the cube had an uncorrectable error. Every point read of a cube ends
before the cube's done report is raised.

Each beat also goes to the rate allocator as a ``hull_beat_t`` on
hull_valid_o, with the stream length on the header beat and the point's
length and distortion on the others. Every beat of the record, the header
included, carries the cube's priority w, which the lane coder samples from
job_i at start_i and sets on the recorder's output. The record written to
the slot does not contain w. A beat is read out only when both the
record queue and this queue have room, and busy_o stays high until both
are empty, so the next cube waits for a slow allocator instead of mixing
its record into the previous one.

Stream writer
-------------

The writer packs the bytes of position p into beat p / 16 of the stream area
at slot + 1,024, drops every byte at or past C, and queues a burst once its
last beat is queued. Bursts are 256-byte aligned, 16 beats or fewer, INCR of
16-byte beats, so none crosses 4 KB or the slot end. The last stream beat
carries strobes for its valid bytes only. After the last token the writer
closes the open burst, then writes the hull record at slot + 0 in the same
way, and raises done_valid_o when every burst is issued and every write
response has returned. An error response sets lpddr_error in the completion.

Stream arbiter
--------------

``lmj_stream_arbiter`` takes whole bursts from the lanes in round-robin
order. The winning address is held in a register, with the lane number as
its ID, and the lane is queued for the write data once the address is
accepted, so the data of each burst follows its address in order. Write
responses return to the lane named by their ID. The read channel is tied
off.

Abort
-----

``lmj_lane`` takes control's one-clock abort on ``abort_i``, the same pulse
that the cube loader takes, and passes it to the store, the sequencer and the
lane coder. The lane drops every cube it holds, and it answers every write it
has already handed on before it reports idle.

In the abort clock the lane neither starts a cube nor swaps its buffers. The
sequencer is cleared as on a stop. The coder empties its decision register,
its pipeline and its token queue, so no byte of the cube reaches the writer
afterwards. A cube loaded into the other buffer, or swapped in and waiting to
start, is discarded, and ``buffer_free`` is high from the next clock. A load in
progress into that buffer ends with the loader's own abort, and the next cube
loaded there writes every word again.

The stream writer raises no address from the abort clock on. An address that
the stream arbiter has not granted is withdrawn. This address, the hull header
and the done report below are the only valids that can fall before they are
taken, and only in the abort clock. The arbiter grants a lane in
the clock of its request and keeps nothing of a request it has not granted, so
the withdrawal leaves it consistent, and after the abort it can only hold the
one address it took before. The writer keeps the burst whose address was
taken, sends its beats, then drops the queued bursts and beats, one a clock.

The pass recorder drops the hull record unless the rate allocator has already
taken its header. The allocator reads one lane from a header to its last beat,
so a record that it has begun is sent to the end and discarded there, because
the allocator is aborting as well. A header offered but not taken is withdrawn
in the abort clock. No done report is raised for the aborted cube, also not in
the abort clock.

.. list-table:: Lane after an abort
   :header-rows: 1

   * - Part
     - Action
     - Done by
   * - sequencer, decision register, coder pipeline, token queue
     - emptied
     - the clock after the abort
   * - cube loaded or waiting in the other buffer
     - discarded, ``buffer_free`` high
     - the clock after the abort
   * - stream address not yet granted by the arbiter
     - withdrawn
     - the abort clock
   * - stream burst whose address was granted
     - its beats are sent and its response taken
     - its write response
   * - queued stream bursts and beats
     - dropped
     - one a clock after the granted burst
   * - hull record with its header not yet taken
     - dropped
     - the clock after the abort
   * - hull record with its header taken
     - sent to its last beat
     - its last beat
   * - record beats for the slot, done report
     - never written or raised
     - the abort clock

``busy_o`` stays high until the last write response has returned and a record
that was begun has left, so control's drain and the rate allocator's abort both
wait for it. A start clears every state of the coder, so the next cube codes as
after reset.

Concurrent assertions check the rules at the end of the modules: no address
and no done report from the abort clock on in the writer, no done report of an
aborted cube in the lane coder, no hull beat of a dropped record in the
recorder, an empty lane and a free buffer in the clock after the abort, and an
idle writer only with every write answered.

Verification
------------

``make test-coder`` runs three testbenches in Verilator, each on seeds 1
to 3, and ``make test-coder-sim`` runs them four-state through the simulator
hook of the tools folder.

.. list-table::
   :header-rows: 1

   * - Bench
     - Checks
   * - lane
     - one lane coder against a reference coder written from the algorithm
       chapter, on random decision streams with skewed contexts, bypass runs,
       steered carry runs of 30 or more 0xFF bytes, fixed-rate caps, a
       4,096-byte slot and an empty cube, with an AXI slave that stalls a
       quarter of the time and answers after 20 to 220 clocks
   * - arbiter
     - the same with four lanes at once through the arbiter
   * - recorder
     - the pass recorder alone against the reference hull, with collinear
       points, equal lengths, points without new distortion and a full point
       RAM, then 40 cases with one bit or two data bits flipped in a stored
       point after the last point is written, through the macro model's
       ``flip_bit``. One bit must give one corrected event per read of the
       word and the reference record. Two bits must give one uncorrectable
       event per read and the reference record of the points before the
       flipped one.

The lane testbench (``make test-lane``) flips one random bit of a clean
point word every few hundred clocks, and in five named cases one or two data
bits of a chosen stored point right after its write. It expects the model's
record for one bit, the model's record of the points before the flipped one
for two, ``ecc_error`` set in the completion report exactly for the two-bit
cases, and one event per read of a flipped word, tagged with the cube being
coded.

The lane testbench also runs seven abort cases, each followed by an ordinary
cube, and checks the drain at the lane's ports (``dv/README.rst``, Lane
testbench). No abort case runs in the coder testbenches or in the coder variant
of the lane testbench.

Each cube passes when every written stream byte equals the reference, every
byte up to the stream length is written, the hull record matches byte for
byte with nothing written after its last point, no burst leaves the slot or
crosses 4 KB, no write response is open at completion, and stop_o matches the
reference.
