Set-partition sequencer and lane store
======================================

The sequencer turns the cube held in the lane store into the decision stream
of the coding algorithm (see the algorithm chapter). It has two halves joined
by a short item FIFO. The fetcher walks the cube program (initial entries,
then for each plane the five queue scans, a pass end, the refinement list and
a second pass end) and reads ahead. For every queue entry it reads the entry
from its queue, then the one store word that decides the entry, and reduces
that word at the current plane to a child significance mask. The walker takes
one item per clock, codes its test and, when the set is significant, codes the
set's children depth first from a stack of frames. Every step of the walker
emits exactly one decision, so the sequencer offers one decision per clock
whenever the item FIFO is not empty and the next child word has arrived.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``rtl/lane/lmj_seq_pkg.sv``
     - set classes, items, octree numbering, contexts, word reduction
   * - ``rtl/lane/lmj_seq_queue.sv``
     - one size class queue in two single-port banks
   * - ``rtl/lane/lmj_seq_fetch.sv``
     - cube program, queue and list reads, store reads, item FIFO
   * - ``rtl/lane/lmj_seq_walk.sv``
     - decision steps, frame stack, child word read-ahead
   * - ``rtl/lane/lmj_sequencer.sv``
     - queues, list of significant pixels, read arbitration, output FIFO
   * - ``rtl/lane/lmj_lane_store.sv``
     - two cube buffers and the loaded cube descriptor
   * - ``rtl/lane/lmj_lane.sv``
     - lane top: store, sequencer and coder

Set names
---------

Every set is named inside the sequencer by the coefficient address of its
first coefficient and its size class. Because the store is in partition order,
child i of a set starts at the parent's address plus i times the child size,
the leaf word of a set of 4 is the address shifted right by two, and bits
13:5 of the address select the subband and, for sets of 32 and more, the
octree word. The subband of a pixel follows from the same bits.

.. list-table:: Queue entries
   :header-rows: 1

   * - Class
     - Entry
     - Width
     - Depth
   * - pixel
     - address
     - 14
     - 16,384
   * - set of 4
     - address bits 13:2
     - 12
     - 4,096
   * - set of 32
     - address bits 13:5
     - 9
     - 512
   * - set of 256
     - address bits 13:8
     - 6
     - 64
   * - set of 2048
     - address bits 13:11
     - 3
     - 8

Queues
------

Each class queue has two banks of ``lmj_ram_sp``. During a pass one bank holds
the current list and is read in order, and survivors and appends go to the
other bank. At the start of every sorting pass the banks exchange roles. All
writes of a pass reach a queue either during its own scan (survivors) or after
it (children of larger sets), so the order of every list is the order of the
algorithm. The walker writes at most one queue entry per clock. The initial
subbands are written to the append banks in the first eight clocks of a cube,
and the first pass start makes them the current lists.

A bank word holds two consecutive entries, so that the narrow entries fill the
macro columns. Every append writes the whole word, with the entry before it in
the lower half when the new entry is odd, because the macros have no write
mask. An even entry is read from the RAM, and the odd entry after it is taken
from the upper half of the same word, which the RAM wrapper still holds, so
the read costs no access.

The list of significant pixels is a single ``lmj_ram_sp`` of 8,192 words of
two entries each, written and read in the same way. The walker appends during
sorting passes, and the fetcher reads the entries of earlier passes in order
during the refinement pass. Appends win the port, and a read waits one clock.

Fetcher
-------

The fetcher issues one read per clock into a three-stage pipeline: source read
(queue or list), store read (octree word for sets of 32 and more, leaf word
otherwise), and reduction into an item. Pass markers travel through the same
stages, so items reach the walker in program order. Credits keep the number of
items in flight below the item FIFO depth of 8. The walker's own store reads
have priority, and a fetcher read waits for a free port.

A pass leaves no gap in the reads. The sorting scan reads the smallest class
that still has entries in its current list. The current lists do not grow
during a pass, which leaves every smaller class finished, and the scan changes
class without an idle clock. The pass end marker is issued in the clock after
the last read of its pass. A run of insignificant sets takes one item per clock
from the walker and leaves nothing in the item FIFO, so a clock without a read
would reach the coder as an idle clock.

Before each sorting pass after the first, the fetcher waits until the walker
is idle and the pipeline is empty, because the new pass reads lists that the
walker appends to until its last item. This costs a few clocks per plane.

.. list-table:: Item reduction at plane n
   :header-rows: 1

   * - Item
     - Mask
     - Signs
   * - set of 32 or more
     - bit c: octree field c above n
     - none
   * - set of 4
     - bit c: magnitude c shifted by n is not zero
     - sign of each field
   * - pixel
     - bit 0: its magnitude shifted by n is not zero
     - bit 0
   * - refinement
     - bit 0: bit n of its magnitude
     - none

Walker
------

The walker keeps one frame per set class (4, 32, 256 and 2048), so the stack
is at most four deep and the top frame is the valid frame of the smallest
class. A frame holds the set's address, its child mask, and its phase: the
group phase steps through the children coding their significance, and the
child phase visits the significant children in order. The implied last child
is handled by leaving the group phase one child early when no child has been
significant, without a step.

.. list-table:: Walker steps
   :header-rows: 1

   * - Step
     - Decision
     - Side effect
   * - item, set or pixel
     - context 0, set significance
     - survivor append, or a new frame, or a pending sign
   * - pending sign of a pixel item
     - bypass sign, ``new_significant``
     - list append
   * - group step of child i
     - group context, child significance
     - an insignificant child is appended to its queue
   * - child phase, frame of class 4
     - bypass sign of the next significant pixel, ``new_significant``
     - list append
   * - child phase, larger frame
     - first group decision of the next significant child set
     - push of the child frame from the read-ahead buffer
   * - refinement item
     - bypass refinement bit, ``refine_one`` when 1
     - none
   * - pass end or cube end item
     - ``DecPassEnd`` or ``DecCubeEnd``
     - none

Insignificant children are appended during the group phase rather than in the
child phase. Each queue receives children from one class of parent only, and
those parents are visited in the algorithm's order, so every list is unchanged
and the child phase visits only significant children.

Every frame of class 32 or more owns a one-word read-ahead buffer. As soon as
the frame opens, and again each time its buffer is taken, it reads the store
word of its next significant child set (leaf words for children of a set of 32,
octree words otherwise). The deeper frame reads first. A frame spends at least
six clocks in its group phase, so the word is normally waiting when the child
phase reaches it.

Decision fields
---------------

``subband`` and ``plane`` are set only on decisions that carry an event and are
zero otherwise. The event of a pixel found significant is carried by its sign
decision, because a pixel whose significance is implied has no coded
significance decision. ``context_index`` is zero on bypass and marker
decisions.

Cube control
------------

.. list-table:: Sequencer ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start_i``
     - in
     - one-clock pulse, latches ``job_i`` and ``top_planes_i``
   * - ``job_i``
     - in
     - cube job, mode and quality plane are used
   * - ``top_planes_i``, ``roots_i``
     - in
     - cube top plane count and the 22 subband plane counts
   * - ``stop_i``
     - in
     - level from the coder, abandons the cube
   * - ``dec_valid_o``, ``dec_ready_i``, ``dec_o``
     - out
     - decision stream
   * - ``leaf_req_o``, ``leaf_addr_o``, ``leaf_rdata_i``
     - out, in
     - leaf word reads of the active buffer, data one clock later
   * - ``octree_req_o``, ``octree_addr_o``, ``octree_rdata_i``
     - out, in
     - octree word reads of the active buffer, data one clock later
   * - ``busy_o``
     - out
     - from the clock after start until ``DecCubeEnd`` is taken or the cube is
       abandoned
   * - ``ecc_single_o``, ``ecc_double_o``
     - out
     - corrected and uncorrectable reads of the class queues and the list of
       significant pixels, ORed and registered, for the lane's ``ecc_o``

The last plane coded is the quality plane in fixed-quality mode and plane 0
otherwise. A cube whose top plane count is zero, or not above the last plane,
has no passes, and its stream is a single ``DecCubeEnd``. ``stop_i`` is
honoured only while ``busy_o`` is high, so a stop level left over from the
previous cube during the start clock is ignored. On a stop every pipeline,
FIFO and frame is cleared in one clock, the fetcher issues no read in that
clock, and nothing more is offered. A decision on offer at the stop is
withdrawn.

Lane store
----------

The store holds two buffers, each a leaf RAM of 4,096 x 80 bits and an octree
RAM of 582 x 40 bits. The loader's fill requests (reads and writes, leaf or
octree by kind) go to the idle buffer, with read data one clock later, and the
sequencer reads the active one. ``FillDone`` has no effect in the store.
``loaded_valid_i`` latches the cube descriptor and marks the idle buffer loaded,
which drops ``buffer_free``.

Each RAM check reports its read two clocks later, after a swap may have
changed the roles, so the store classes every check by the buffer that was
active when the read was made. Errors of reads of the active buffer are
reported on the lane's ``ecc_o`` with the tag of the cube being coded. A
corrected fill read is reported there without a tag. An uncorrectable fill
read is left to the loader, which knows the cube it belongs to, and is
returned as ``uncorrectable`` of ``fill_rsp_t`` three clocks after the read
(two clocks after its data).

The lane swaps the buffers as soon as the sequencer is not busy and the idle
buffer is loaded, which frees the old buffer for the loader at once. It starts
the swapped cube (``start_i`` of sequencer and coder with the latched job) when
the coder is not busy either. ``busy_o`` of the lane is high while the
sequencer or coder is busy or a loaded cube waits. The lane's ``abort_i``
clears the sequencer as a stop does and discards the loaded cube of the idle
buffer, as the Abort section of the coder chapter describes.

Verification
------------

The unit testbench in ``dv/sequencer`` drives the sequencer from a store model
and compares every decision, all fields, with a reference written from the
algorithm chapter. The reference names sets by coefficient ranges, computes
significance from the coefficients rather than the octree, and follows the
algorithm's loops literally, including the append order of the child phase.
The octree words and roots it loads are computed from the coefficients with
the numbering of the partition order section. Run it with
``make test-sequencer`` (both simulators, seeds 1 to 3) and lint the
sequencer and the store with ``make lint-sequencer``.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Purpose
   * - zero cube
     - no passes, a single ``DecCubeEnd``
   * - hot pixel in subband 21, unit pixel at the last address
     - full descent from a set of 2048, implied last child at every level
   * - full-scale pixel in subband 0
     - 19 planes, a pixel of a level-3 set of 32
   * - dense, sparse and decaying random cubes
     - throughput with the coder always ready
   * - dense and sparse cubes with a coder ready 60 % of the clocks
     - output hold and read-ahead under back-pressure
   * - fixed quality with the quality plane below and above the top
     - early cube end, and a cube with no passes
   * - fixed rate
     - codes to plane 0
   * - stops after 3,000 decisions and 0 to 10 clocks after pass ends 1, 3
       and 5, each followed by a full cube
     - abandon with the coder still ready, clean start afterwards

Line coverage of the sequencer's files from the Verilator runs is complete
apart from the fetcher's unreachable default state.

The throughput cubes are held to one decision per clock in steady state. Every
clock from start to ``DecCubeEnd`` is counted, and a clock without a decision
is charged to the boundary that the next decision ends. Idle clocks before the
first decision belong to the cube start. Idle clocks after the pass end that
closes a plane, up to the first decision of the next sorting pass, belong to
that plane start, where the fetcher waits for the walker. All other clocks are
steady state, and a cube fails if any of them is idle. The cube start and the
plane starts have no figure of their own and are printed only. The lane
testbench applies the same rule to the decisions that the coder takes.

.. list-table:: Measured throughput, coder always ready, seed 1
   :header-rows: 1

   * - Cube
     - Decisions
     - Decisions per clock
     - Idle clocks in steady state
   * - dense random (every coefficient up to 12 bits)
     - 181,880
     - 1.000
     - 0
   * - sparse random (3 % of coefficients up to 14 bits)
     - 33,801
     - 0.997
     - 0
   * - decaying by level
     - 91,264
     - 0.999
     - 0

Each cube spends 14 idle clocks at its start and 6 at each plane start. Seeds
2 and 3 leave no idle clock in steady state either.
