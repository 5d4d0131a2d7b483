Formal proofs
=============

The FIFOs, the round-robin arbiter, the LPDDR port and the stream arbiter are
proved with SymbiYosys at small sizes. Each unit has a folder in ``formal/``
with a wrapper module, ``lmj_<unit>_formal``, that instantiates the unit, drives
it from a client and controller model and holds the properties, and a ``.sby``
file with one task per proof. ``lmj_fifo_sram`` shares the FIFO wrapper,
which instantiates it when ``UseSram`` is set. ``make formal`` runs every
task and ``make formal-sim`` runs the same wrappers under random stimulus.

Wrappers
--------

Yosys reads the sources with ``read_slang``, which defines ``SYNTHESIS``, so
the units' own concurrent assertions are not part of the proofs. The wrappers
are read with ``FORMAL`` defined. In that case every property is a clocked
``assert property`` of one expression of the form ``!rst_ni || condition``.
Without ``FORMAL`` the same conditions are concurrent assertions with
``disable iff (!rst_ni)``, for the simulator and Verilator. Values from the
previous clock are held in registers of the wrapper rather than taken with
``$past``, so both forms check the same expression.

Reset is asserted in the first step of every trace and never again. The
package widths are fixed, so data is abstracted by tracking one chosen item.
A free input (``pick_*``) chooses the item when it enters the unit, and the
wrapper records its value and counts the items ahead of it. The item must
leave exactly when that count reaches zero, with the recorded value. Because
the choice is free, the proof covers every item, and an item lost, duplicated
or reordered changes what leaves at the chosen position.

Some properties refer to state inside the unit through hierarchical names.
These helper invariants (counts against pointers, the chosen item in its
storage slot) are proved like every other property. They let k-induction
close at a small depth for the FIFOs and the LPDDR port's write data, and
shorten the PDR run for the stream arbiter's addresses.

Environment
~~~~~~~~~~~

The client models keep to the rules of the LPDDR port by construction. A
client holds its AR and AW payloads until they are taken, has at most one
write burst open, raises ``w_valid`` from its AW until the last beat and
marks the last beat. The lanes of the stream arbiter follow the same rules,
except that they may hold back ``w_valid`` between beats. Bursts have one to
four beats. The write data of client (or lane) *c*, beat *b* carries
``{b, c}`` in its low bits, so the controller side can tell where each beat
came from.

The controller's ready signals, read data, IDs and responses are free, with
two assumptions that only the outstanding-count proofs keep: a read burst ends
only while one has been accepted on the controller side, and a write response
arrives only while a write address has been accepted. The stream arbiter's
bus answers only IDs below the lane count.

For the LPDDR port and the stream arbiter, each task keeps one assertion
(with the helpers it needs) and the wrapper's observation outputs are cut
before the proof, so each proof sees only the logic that its property
depends on. The FIFO and arbiter tasks prove all their assertions together.

Results
-------

The results below are those of ``make formal`` on the current sources. Every
proof is unbounded, by k-induction or by PDR. For k-induction, k is also the
depth of the base case checked from reset.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Property
     - Engine
     - Depth
     - Result
   * - lmj_fifo
     - Depth 4, 3 and 1, 4-bit entries
     - count equals pushes less pops, count within depth, no push accepted
       when full, no valid when empty, ``in_ready_o`` and ``out_valid_o``
       follow the count exactly, the chosen entry stays inside and leaves
       once, in order, with its value
     - smtbmc (Yices)
     - unbounded (induction), k = 8
     - pass
   * - lmj_fifo_sram
     - Depth 16 and 32, 2-bit entries
     - the same, without the exact flow control, and with helper invariants
       on the pair, queue, RAM and head stages
     - smtbmc (Yices)
     - unbounded (induction), k = 12
     - pass
   * - lmj_rr_arbiter
     - Count 4, 3 and 5
     - at most one grant, only to a requester, a grant whenever enabled and
       requested, ``grant_index_o`` matches, a waiting request is passed over
       at most Count - 1 times
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_lpddr_port
     - 2 reads and 2 writes outstanding
     - ``r_ready`` always high
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_lpddr_port
     - same
     - read bursts from grant to last beat within the limit, write bursts
       from grant to response within the limit
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_lpddr_port
     - same
     - a read beat reaches exactly the client named by its top ID bits one
       clock later, with the local ID, data, response and last unchanged
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_lpddr_port
     - same
     - the chosen AR and the chosen AW reach the controller in grant order
       with the client number in the top ID bits and the payload unchanged
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_lpddr_port
     - same
     - the chosen write burst leaves on W in AW grant order, every beat from
       its own client in beat order, ``last`` on its last beat only, with
       helper invariants on the write order queue, the W queue and the
       clients
     - smtbmc (Yices)
     - unbounded (induction), k = 8
     - pass
   * - lmj_lpddr_port
     - same
     - at most one client sees ``b_valid``, and the chosen write response
       reaches the client of its top ID bits with the local ID and response
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_lpddr_port
     - same
     - AR, AW and W toward the controller held while stalled
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_stream_arbiter
     - 4 lanes, OrderDepth 4
     - the chosen lane address reaches the bus with the lane number as its
       ID and the payload unchanged
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_stream_arbiter
     - same
     - no W beat without an accepted address, and the chosen burst leaves
       whole, in address order, from its own lane, ``last`` on its last beat
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_stream_arbiter
     - same
     - B reaches exactly the lane named by its ID with ID and response
       unchanged, and ``b_ready`` is that lane's
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_stream_arbiter
     - same
     - AW toward the bus held while stalled
     - abc pdr
     - unbounded (PDR)
     - pass
   * - lmj_stream_arbiter
     - 4 lanes, OrderDepth 2
     - the chosen burst leaves whole, in address order
     - abc pdr
     - counterexample
     - fail

Known failure
~~~~~~~~~~~~~

``lmj_stream_arbiter`` with ``OrderDepth`` below the lane count sends
addresses without data. In the counterexample of the failing proof, lanes 1, 0
and 3 raise a write burst in consecutive clocks and the bus holds ``aw_ready``
high. Lanes 1 and 0 fill the two-entry burst order queue. Lane 3's address is
then taken by the bus from the address register while the queue is full, so
its push is refused, and because ``aw_load`` is low the register keeps the
address. The bus takes the same address again in the next clock and a third
time once the queue has room, so three addresses go out for one burst of data,
and the W beats no longer follow the address order, which ``w_burst`` reports
a few clocks later. The address register is loaded without counting the entry
that it fires in the same clock, and ``aw_fire`` does not wait for room in the
queue. The engine uses ``OrderDepth`` 4 with four lanes, each of which keeps
one burst open, so the case cannot arise there, as the OrderDepth 4 proof
confirms for that lane behaviour. The random testbench hits the same fault
through the unit's own ``assert_order_room``.

Random stimulus
---------------

``make formal-sim`` builds each folder's ``tb`` with Verilator (with line
coverage) and runs it in the simulator. Each testbench drives its wrappers
from a seeded generator for 20,000 clocks, with a second reset in mid-traffic,
and varies the load every few hundred clocks so that queues fill and drain.
The passed count is the number of checks that completed, such as chosen
items compared, grants given and responses routed. A run also fails if a
property was never exercised: no chosen item checked, a FIFO never
full, empty or flushed, an arbiter never granted with every request up, the
port's limits never reached, or the stream arbiter's order queue never full.

================ ==================================================
Folder           Configurations
================ ==================================================
fifo             Depth 4, 3 and 1
fifo_sram        Depth 16 and 32
rr_arbiter       Count 4, 3 and 5
lpddr_port       limits 2 and 2, limits 4 and 5, in-order controller
stream_arbiter   OrderDepth 4 and 2
================ ==================================================

The stream arbiter testbench fails at OrderDepth 2 for the reason given
above.

Running
-------

``formal/formal.mk`` defines both targets and takes ``FORMAL_BUILD`` for the
work folders, ``FORMAL_JOBS`` for the number of proofs run at once (2) and
``FORMAL_TIMEOUT`` in seconds per proof. A proof that fails, stays undecided,
errors or times out counts as failed. On two cores ``make formal`` takes
about a minute, most of it in the PDR run of the stream arbiter's W proof.
