Formal proofs
=============

The FIFOs, the round-robin arbiter, the LPDDR port and the stream arbiter are
proved with SymbiYosys at small sizes. Each unit has a folder in ``formal/``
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

Every proof is unbounded, by k-induction (smtbmc with Yices) or by PDR (abc
pdr). For k-induction, k is also the depth of the base case checked from
reset. ``make formal`` runs all 28 tasks and fails on any that fails, stays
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
================== ============================ ================================================= ===============

The OrderDepth 2 task checks the case in which the burst order queue is
smaller than the lane count. The engine uses OrderDepth 4 with four lanes.

Simulation of the wrappers
--------------------------

``make formal`` also runs each folder's testbench in the simulator, and
``make formal-sim`` runs it in Verilator as well. Each testbench drives its
wrappers from a seeded generator for 20,000 clocks, with a second reset in
mid-traffic, and varies the load every few hundred clocks so that queues fill
and drain. A run fails if a property was never exercised: no chosen item
checked, a FIFO never full, empty or flushed, an arbiter never granted with
every request up, the port's limits never reached, or the stream arbiter's
order queue never full.

================ ==================================================
Folder           Configurations
================ ==================================================
fifo             Depth 4, 3 and 1
fifo_sram        Depth 16 and 32
rr_arbiter       Count 4, 3 and 5
lpddr_port       limits 2 and 2, limits 4 and 5, in-order controller
stream_arbiter   OrderDepth 4 and 2
================ ==================================================
