Design review
=============

The plan was reviewed twice before design work. Each row gives the failing
case, its severity, the fix now in the specification, and the test or run
that covers it. "Not yet covered" means no test exercises the case yet.

.. list-table:: First review
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A 16-beat LPDDR burst returns about 100 coefficients in 16 clocks,
       while a lane takes one leaf word per clock, so with RREADY high the
       loader had nowhere to put them.
     - serious
     - The loader issues a read only against free space in its staging
       buffer, LPDDR keeps row pairs contiguous, and leaf words are written
       whole, one per clock. The octree is built by a sweep after the load.
     - ``test-cube-loader``: back-to-back cubes under 40 to 300 cycle read
       latency with other readers, RREADY checked high every clock
   * - DR-2
     - The last cube's stream waits behind write back-pressure while the
       packetizer reads its slot on another ID and gets stale bytes with a
       good CRC. The same gap existed between the cube writer and the loader.
     - serious
     - A cube is done, and a coefficient stripe complete, only after the
       last write response for its data.
     - ``test-cube-writer`` (done withheld while write responses are held
       back) and ``test-coder`` (done after the last write response); the
       top-level ``slow_response`` test is a known failure
   * - DR-3
     - A fixed-rate cube near its slot end starts a pass of a few hundred
       bytes and writes into the next cube's slot, and lossless had no stop.
     - serious
     - The coder stops when the stream reaches the slot's capacity, the
       hull is cut at the last recorded pass end, the cube is flagged, and
       START refuses a lossless job with slots under the lossless bound.
     - ``test-coder`` (4,096-byte slot), ``test-lane`` case ``small_slot``
       and ``test-model`` (slot too small); the lossless START refusal in
       ``test-control``
   * - DR-4
     - A reset with reads and write responses outstanding lets stale beats
       reach the next job and underflows the outstanding counts.
     - serious
     - ``rst_ni`` also resets the AXI4, AXI4-Stream and APB interfaces, so
       no transaction survives it.
     - reset in mid-traffic in ``test-lpddr-port`` and ``test-ingest``; the
       top-level ``reset`` test is a known failure
   * - DR-5
     - A new job with another band count, filter and mode starts while the
       previous one drains and changes the configuration under it.
     - serious
     - Job registers are copied at START, each stripe carries its record,
       and every unit configures from that record.
     - ``test-control`` (job context copied at START, START refused while
       ingest or the transform is busy); the top-level ``back_to_back``
       test is a known failure
   * - DR-6
     - At 256 bands and one sample per clock, a line store that reads three
       lines and rewrites two cannot keep up on single-port RAMs.
     - serious
     - Every transform RAM needs at most one access per clock, by two
       coefficients per word with alternating read and write clocks or by
       banks. The unit documents give each schedule.
     - ``test-dwt-spectral``, ``test-dwt-cross`` and ``test-dwt-along`` at
       one sample per clock with in_ready checked never to fall
   * - DR-7
     - 9/7 at the last line of a stripe completes four rows at once while
       the next stripe's first four lines complete none.
     - serious
     - The level-1 along-track store is sized for six lines at 256 bands.
       The 9/7 path itself is not built yet.
     - not yet covered (the store is sized, the 9/7 path is not built)
   * - DR-8
     - The threshold is found after the early cubes' pass recorders are
       reused, and stripes mix in one histogram.
     - moderate
     - Each slot starts with its hull record, which the packetizer reads
       back whole to cut each cube. The rate allocator keeps one histogram
       per stripe parity, fed from the lanes' hull streams, and its scan
       leaves the histogram empty before the parity's next stripe.
     - ``test-rate-alloc`` with both parities interleaved and a stripe's last
       cube held back; ``test-packetizer`` cuts every fixed-rate cube from
       its full hull record
   * - DR-9
     - A single-port size-1 queue of 6,000 entries with 500 significant
       needs 11,500 accesses for 6,000 decisions.
     - moderate
     - The size-1 and size-4 queues alternate between two banks each pass.
     - ``test-sequencer`` and ``test-lane`` measure decisions per clock on
       dense and sparse cubes
   * - DR-10
     - A descriptor write error advances the producer index and software
       reads a stale descriptor with a good CRC.
     - moderate
     - Descriptors carry an error bit, and a failed descriptor write holds
       the producer index and ends the job with an error.
     - ``test-packetizer`` with error responses on a payload write and on a
       descriptor write; the top-level tests are known failures
   * - DR-11
     - Filling 96 missing band-lines at the flight rate overflows an
       unsized input FIFO.
     - moderate
     - A 16,384-sample input FIFO fills a line missing up to 96 of 192
       band-lines without a drop, and a stripe beyond that drops cleanly.
     - ``test-ingest``: 96 of 192 band-lines missing at 0.295 samples per
       clock without a drop, 191 missing with a drop and a clean next
       stripe
   * - DR-12
     - The SRAM budget left out the SECDED check bits.
     - moderate
     - The budget counts check bits and wide words. SECDED itself is not
       built yet.
     - ``make synth`` reports macro bits per unit (34.1 Mbit without check
       bits); not yet covered for SECDED, which is not built

.. list-table:: Second review
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A cube cut at 1,250 bytes between pass ends at 1,000 and 1,400 cannot
       be decoded from the packet alone, because the decoder does not know
       where the settled decisions end and decodes padding as decisions.
     - serious
     - Every pass end narrows the coder's interval to an aligned one, so the
       first E + 1 bytes settle every earlier decision. The decoder applies a
       decision only when every continuation of the received bytes gives it,
       and stops after the header's pass count. The recorded lengths and the
       flush follow the same rule.
     - ``test-model`` (every prefix decodes to a prefix of the decisions,
       distortion never rises) and ``test-lane`` (recorded lengths and hull
       records bit-exact with the model)
   * - SR-2
     - With the ring full after packet 0 of stripe 0, lanes coding stripe 2
       overwrite the slots of stripe 0's unsent cubes in the same stream
       area, and the packets go out with a good CRC.
     - serious
     - Control dispatches a stripe's cubes only when its stream area is
       free, that is after the last packet of the previous stripe of the
       same parity.
     - ``test-control``: the third stripe waits for the first stripe's area
   * - SR-3
     - A descriptor consumer index alone does not tell the engine how much
       of the data ring software has freed.
     - serious
     - DRING_RD, a free-running byte count written by software, is checked
       against DRING_WR before each packet.
     - ``test-packetizer`` with a slow consumer of the data ring and of the
       descriptor ring
   * - SR-4
     - After a 9/7 job at 256 bands, a 16-band job cannot carry out the
       previous job's two held rows in its first lines.
     - moderate
     - START is accepted only when every transform stage is idle, and every
       stage drains its tail without further input. The 9/7 path is not
       built yet.
     - ``test-control``: START refused while a transform stage is busy; the
       tail drain is covered by the stage tests; the 9/7 path is not built
   * - SR-5
     - An LPDDR read error near the end of a payload gives a packet whose
       header flags are clean and whose CRC covers the bad bytes.
     - serious
     - Errors seen while the payload is read go into a trailer covered by
       the CRC, and set the descriptor's error bit.
     - ``test-packetizer``: an LPDDR read error flagged in the trailer and
       the descriptor
   * - SR-6
     - A job whose last line lacks its last band-line never completes,
       because missing band-lines are filled only at the next line start,
       and START of the next job is refused.
     - moderate
     - IDLE_TIMEOUT completes an unfinished line by fill once no beat has
       arrived for that many clocks.
     - ``test-ingest``: an unfinished line completed by IDLE_TIMEOUT
