Design review
=============

The plan was reviewed twice before design work, and the landed design was
read once more afterwards. Each row gives the failing
case, its severity, the fix now in the specification, and the test or run
that covers it. "Not yet covered" means no test exercises the case yet, or
that none fails on it.

The unit targets, ``make test-top``, ``make elab``, ``make formal``, ``make
coverage`` and ``make mutants`` run in CI. The top-level tests run there
with seed 1 only, so a run given below with seed 2 was made by hand with
``TOP_SEED=2``. A check marked outside CI is run only by its own target.

On the released RTL, every check named in CI passed in one ``.ci/run`` on a
clean clone of commit 09eb509, with its known failures listed in
``dv/known_failures.txt``. Of the checks outside CI, ``make synth``, ``make
synth-lane``, ``make pnr``, ``make equiv``, ``make gates`` and ``make
gates-test`` passed on the released RTL or on units whose files it leaves
unchanged, as did ``quality192_middle``, ``main192_lossless`` and
``missing96_192`` of ``make test-top-long`` and the three fixed-rate runs of
``make test-top-rate``. The
other long top-level runs named here, and the seed-2 runs, were last run on
earlier RTL, which the README's known issues list by commit, and
``quality192_97`` fails as a known failure (F-5).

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
       back), ``test-coder`` (done after the last write response) and the
       top-level ``slow_response`` test (write responses on the last cube's
       slot held for 20,000 clocks). The top-level LPDDR model counts every
       read of bytes whose write has not been answered, and every top-level
       test fails unless that count is zero. The packets are also checked
       against the model.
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
     - reset in mid-traffic in ``test-lpddr-port`` and ``test-ingest``, and
       the top-level ``reset_ingest``, ``reset_transform``, ``reset_coding``,
       ``reset_packetizing`` and ``reset_descriptor`` tests (reset at each
       phase, then a full job, and an APB access and a sensor beat in the
       first clock after reset)
   * - DR-5
     - A new job with another band count, filter and mode starts while the
       previous one drains and changes the configuration under it.
     - serious
     - Job registers are copied at START, each stripe carries its record,
       and every unit configures from that record.
     - ``test-control`` (job context copied at START, START refused while
       ingest or the transform is busy), the mixed cases of
       ``test-dwt-spectral`` and ``test-dwt-cross`` and the ``l1_mix``,
       ``l2_mix`` and ``l3_mix`` runs of ``test-dwt-along`` (9/7 and 5/3
       stripes of other band counts in turn), and the top-level
       ``back_to_back`` test (a START refused inside the first job's last
       stripe, then a job of another band count and mode started while the
       first is still coding)
   * - DR-6
     - At 256 bands and one sample per clock, a line store that reads three
       lines and rewrites two cannot keep up on single-port RAMs.
     - serious
     - Every transform RAM needs at most one access per clock, by two
       coefficients per word with alternating read and write clocks or by
       banks. The unit documents give each schedule.
     - ``test-dwt-spectral``, ``test-dwt-cross`` and ``test-dwt-along`` at
       one sample per clock, 256 bands included. In every case without
       stalls or input gaps in_ready must stay high. It may fall only where
       a 9/7 stripe is followed by a 5/3 stripe, for up to two clocks in
       the cross-track stage and up to twice the level's pixel count in the
       spectral stage, and in the along-track stage where a 9/7 stripe is
       followed by one of fewer bands, for as many clocks as its tail
       exceeds two lines of the next stripe.
   * - DR-7
     - 9/7 at the last line of a stripe completes four rows at once while
       the next stripe's first four lines complete none.
     - serious
     - The along-track stage keeps six stores. At line Y-1 it sends one
       pair and stores the inputs of the last pair, which it lifts and
       sends from the stores after the stripe, while the next stripe's
       first lines are taken. The spectral and cross-track stages drain
       their tails the same way.
     - ``test-dwt-along`` runs ``l1_97``, ``l2_97`` and ``l3_97`` (two 9/7
       stripes at 256 bands back to back at one sample per clock, in_ready
       never low) and the mixed runs. At the top level ``main16_97_rate``
       (``make test-top``) sends two 9/7 stripes at one sample per clock, and
       so does ``quality192_97`` at 192 bands (``make test-top-long``), which
       fails because the cube writer holds the transform input in about
       0.4 % of clocks, so the ingest FIFO overflows and the second stripe
       is dropped (a known failure, F-5 of the top-level failures).
       ``main16_97_quality``, ``filter_switch`` and ``main192_97_rate`` send
       their 9/7 stripes at the flight rate. ``main192_97_rate`` is one of
       the long tests, outside CI.
   * - DR-8
     - The threshold is found after the early cubes' pass recorders are
       reused, and stripes mix in one histogram.
     - moderate
     - Each slot starts with its hull record, which the packetizer reads
       back whole. The rate allocator keeps one slope histogram per stripe
       parity, filled from the lanes' hull records and cleared by its scan.
     - ``test-rate-alloc`` (both parities interleaved against a reference
       in the testbench), ``test-packetizer`` and the top-level
       ``main16_rate`` and ``tiny_budget`` tests
   * - DR-9
     - A single-port size-1 queue of 6,000 entries with 500 significant
       needs 11,500 accesses for 6,000 decisions.
     - moderate
     - The size-1 and size-4 queues alternate between two banks each pass.
     - ``test-sequencer`` (dense, sparse and decaying cubes) and
       ``test-lane`` (dense and sparse cubes), with the coder always ready,
       require one decision per clock in steady state, and the lane
       testbench requires each of its two cubes done within the
       specification's lane time per cube of 218,000 clocks. No cube of
       either testbench leaves an idle clock in steady state. The idle
       clocks at the cube start and at plane starts have no figure of their
       own.
   * - DR-10
     - A descriptor write error advances the producer index and software
       reads a stale descriptor with a good CRC.
     - moderate
     - Descriptors carry an error bit, and a failed descriptor write holds
       the producer index and ends the job with an error.
     - ``test-packetizer`` with error responses on a payload write and on a
       descriptor write; top-level ``payload_error`` and
       ``descriptor_error``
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
     - The budget counts check bits and wide words, and every RAM wrapper
       stores SECDED.
     - ``make synth`` (outside CI) prints the macro bits of every unit and
       of each budget group, check bits included, beside the specification's
       budget. It does not fail above the budget. The figures of this tree
       are given under CR-sram.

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
       stage drains its tail without further input.
     - ``test-control``: START refused while a transform stage is busy; the
       tail drain by the mixed cases of ``test-dwt-spectral``,
       ``test-dwt-cross`` and ``test-dwt-along``, whose last stripe must
       drain with no further input; top-level
       ``filter_switch`` runs a 9/7 job and a 5/3 job with another band
       count one after the other, in both orders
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

.. list-table:: Reading of the landed tree
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - A behavioural engine that coded with the reference model stood
       beside the RTL with its own make targets.
     - moderate
     - Removed. The top-level testbench instantiates ``lmj_engine`` only.
     - every top-level test
   * - LR-2
     - Coverage was merged and judged by a project script of its own, with
       a self-test.
     - moderate
     - The simulator's own merge and report, summed per unit by one short
       script that fails below 90% or on a missing data file. Exclusions
       are listed with their reasons.
     - ``make coverage``
   * - LR-3
     - No mutant ran in CI.
     - moderate
     - Each row is applied to its own copy, rebuilt and run against its
       unit test, several at once, and ``make mutants`` is in the test
       command.
     - ``make mutants``
   * - LR-4
     - The model left the header's fill and overlong flags clear, and the
       top-level testbench masked them.
     - moderate
     - The model computes both flags, header bit 0 marks only the cubes
       whose segment and column held filled samples, and the mask is gone.
     - top-level ``short_line``, ``long_line`` and ``missing_bands``;
       ``test-packetizer`` with random fill masks
   * - LR-5
     - ``lmj_dwt_spectral.sv`` was 715 lines.
     - minor
     - Split into a front, a store port, the lifting and the top. The top
       has since grown to 550 lines.
     - ``test-dwt-spectral`` for the behaviour of the split stage. No
       target checks the length of a file.
   * - LR-6
     - The top level decoded ingest's drop reason by a number and left its
       log event unread.
     - minor
     - Ingest's events reach control's error log with named reasons.
     - ``test-control``, ``test-ingest``
   * - LR-7
     - The coverage, formal and synthesis chapters held working notes.
     - minor
     - Cut to what an integrator or verifier needs.
     - not a test
   * - LR-8
     - The level-2 band numbering (F-2), write bursts ending on the wrong
       beat (F-3) and the lock-up at one sample per clock (F-4) had no test
       in CI that fails on them.
     - serious
     - Covered at the top level and in the units' own testbenches. F-2 and
       F-3 were seen to fail their unit tests with the fix reverted in a
       copy.
     - F-2: ``test-dwt-along`` ``l1_stall``, top-level ``zero_region`` and
       ``main64_lossless``; F-3: ``test-cube-writer``, the WLAST check of
       the top-level LPDDR model; F-4: top-level ``main16_rate`` at one
       sample per clock under the cycle watchdog
   * - LR-9
     - CI took 42 minutes, with the engine built twice.
     - moderate
     - One build per testbench and simulator, runs in parallel across the
       cores, repeated runs dropped.
     - The top-level tests run from one build, longest first, and
       ``.ci/run`` prints its wall time. The last run given in the README
       took 44 minutes on eight cores with 66 top-level tests, above the
       half-hour aim, which is a known issue.
   * - LR-10
     - The lane's runs were judged by their closing line alone, so an
       assertion or a crash after it passed.
     - serious
     - Every run needs exit status zero and a clean closing line. The same
       fault was also removed from the model, control, packetizer and coder
       runs.
     - every unit target
   * - LR-11
     - ``lmj_rr_arbiter`` and ``lmj_cube_writer`` could read past the end
       of an array.
     - serious
     - Arrays padded to a power of two with defined spare entries, and
       elaboration fails on the warning.
     - ``make elab``
   * - LR-12
     - From a random start, AXI valid outputs and PREADY were seen high in
       reset.
     - serious
     - The testbench gave the reset no edge. The engine now also holds
       every control output low while either reset is low, and clears
       WLAST in reset, which came from unreset queue storage.
     - top-level ``random_start``; ``test-dwt-along-sim-random``, the
       along-track stage from a random start state
   * - LR-13
     - Every 9/7 lifting step rounds to an integer, and the fixed point
       lost up to 0.113 dB against double precision at 1.0 bit per sample.
     - moderate
     - Samples of a 9/7 job are tripled ahead of the first level, which
       the coefficient range allows (largest 9/7 coefficient 448,051).
     - ``test-psnr``; ``test-dwt-ref`` for the range
   * - LR-14
     - An uncorrectable error read after the first packets of its stripe
       had left could not flag them, while the interface chapter promised
       the flag on every packet of the stripe and no packet held back.
     - moderate
     - The chapter now flags the packets started after the event reaches
       control.
     - top-level ``ecc_double_pixel_list``
   * - LR-15
     - The hull record's flag byte was described three ways, and the model
       wrote saturation into it.
     - minor
     - Saturation stays out of the hull record and flags every packet of
       its stripe, in the specification, the packetizer and the model.
     - ``test-model`` (the hull record of a cube with a loading error and
       saturation carries the loading error alone) and ``test-packetizer``
       (random hull record flag bytes, of which only the slot overflow and
       loading error reach the packet, and a saturated fixed-rate stripe
       between two clean ones, with header bit 2 on each of its 16 packets
       and on none of the 32 around it, and every packet otherwise equal to
       the model's, trailer CRC included).
   * - LR-16
     - The pass recorder's point RAM and the packetizer's buffers and
       report store corrected errors without reporting them.
     - moderate
     - The recorder reports through its lane, the packetizer is a tenth
       source.
     - ``test-coder``, ``test-lane``, ``test-packetizer``,
       ``test-control``

.. list-table:: Third review
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-pktbuf
     - An uncorrectable error in the packetizer's read buffer was counted
       and logged without a stripe, and its packet left unflagged with a
       good CRC over the corrupted word. One in the packet buffer gave an
       unflagged packet that failed its own CRC.
     - serious
     - The SRAM FIFO marks both bus words of a RAM word read with an
       uncorrectable error. Every packet that takes a marked word gets
       trailer bit 1 and the descriptor error bit, the event names the
       stripe of the packet that takes the first word, and the CRC and
       trailer are formed behind the packet buffer.
     - ``test-packetizer``: one and then two flipped check bits in each
       buffer, and two flipped data bits in the packet buffer. Every packet
       that takes a word of a RAM word read with two flipped bits must carry
       trailer bit 1 and the descriptor error bit, every event must name the
       stripe, and the corrupted words must go out under a matching CRC.
       Top-level ``ecc_read_buffer`` and ``ecc_packet_buffer``.
   * - CR-client
     - The LPDDR port reported which client saw an error response, and the
       engine dropped it, since no register holds it.
     - minor
     - The client outputs are removed. The error counts and the log by
       burst are unchanged.
     - ``test-lpddr-port``, top-level ``lpddr_error_*``
   * - CR-irqdrop
     - The interface chapter did not say whether IRQ_STATUS bit 1 is set
       when a job ends with a dropped last stripe.
     - minor
     - Bit 1 is set when a job ends, whether its last stripe was published
       or dropped, and bit 3 is set for the drop as well.
     - ``test-control``, both kinds of drop
   * - CR-race
     - The packetizer testbench ran a different number of checks for one
       seed in the two simulators, because its processes shared one
       random generator and read each other's state at the same clock
       edge.
     - minor
     - One generator per process, and shared state written between clock
       edges or by non-blocking assignment.
     - ``test-packetizer-counts``: the closing lines of Verilator's and the
       simulator's run of each of the eight seeds must give the same count,
       and a missing closing line fails. ``make test`` runs the same
       comparison for every bench that runs a seed in both simulators: the
       CRC unit, common infrastructure, LPDDR port, ingest, the spectral and
       cross-track stages and the lifting unit, the along-track stage,
       cube writer and loader, sequencer, coder, lane, control, rate
       allocator and the top-level ``registers`` test.
   * - CR-share
     - The share unit still computed a limit and an over-budget flag that
       nothing read once the rate allocator cut the cubes.
     - minor
     - Both outputs and the flag register are removed. The limit stays
       inside the unit for the cap.
     - ``test-control``: 3,000 cap results
   * - CR-slope
     - The pass recorder's slope test subtracted 64-bit distortions straight
       from the recorder's point registers, and its cross products were
       summed and compared by 66-bit and 96-bit carry chains. Timed as
       written, the lane's latest path, from the point registers into the
       slope comparison, missed 3.0 ns by 224 ps, and the 64-bit distortion
       sum took its place once that path was split.
     - moderate
     - The slope unit copies the three points in every idle clock, splits
       each distortion difference into 32-bit halves, sums the difference of
       the cross products in carry-save form four bits a clock and resolves
       its sign over three clocks (14 clocks a test). The recorder keeps the
       distortion sum in 16-bit chunks with owed carries, settles a new
       point over four clocks before its write and registers the candidate
       compare.
     - ``make synth-lane`` (outside CI), which fails when the lane misses
       3.0 ns in the estimate and reports its latest path; ``test-coder``
       recorder bench; ``test-lane`` (hull records bit-exact with the model,
       decisions per clock printed with no bound)
   * - CR-points
     - Two flipped data bits in a stored pass recorder point entered the
       hull as read and fired the slope unit's ordering assertion, so the
       hardware's behaviour was unknown.
     - moderate
     - A point read with an uncorrectable error ends the hull at the last
       good point before it, every stored entry is read again before the
       header, and the lane report carries the ECC flag into trailer bit 1.
     - ``test-lane`` cases ``point_two_bits``, ``point_two_bits_rate``,
       ``point_two_bits_deep``, ``point_one_bit`` and
       ``point_one_bit_quality``; ``test-coder`` recorder bench
   * - CR-unique
     - The simulator reported "unique case: no item matches" for the lane
       coder's and the stream writer's decodes at the start of every
       top-level run.
     - minor
     - The selects were unknown only before the testbench's first reset.
       Both decodes are qualified by the valid or open-cube condition their
       results are used under.
     - ``run_check`` of the Makefile now fails a run whose transcript holds
       the simulator's report of a violated ``unique`` or ``priority``
       decision, as the closing check of the tool include in ``tools/``
       already did, so every simulator run in CI is judged on it, ``make
       test-top-sim`` (``registers``) and the unit runs included. Before
       that change the report, a warning with exit status zero, failed only
       ``make test-top-random-sim`` and the netlist's reset run of ``make
       gates``, both outside CI, and a throwaway module with a violated
       ``unique case`` and another with a violated ``priority case`` passed
       ``run_check``. ``make test-top-random-sim`` failed on the stream
       writer's decode at time 0, before the first reset, where a random
       start left its state register at an unused encoding. The decode now
       has a default item, and the run passes (1,247 passed, 0 failed, seed
       1).
   * - CR-eccall
     - Top-level injection reached only three kinds of memory, so an
       uncorrectable error in the ingest FIFO, the spectral stores, the
       level-2 and level-3 line stores, the cube writer rows, the loader
       staging, the octree, the set queues, the pass recorder points or the
       packetizer's buffers was never seen at the ports.
     - moderate
     - One top-level test per memory flips one bit while the memory holds
       the first stripe and two bits while it holds the second, and checks
       the counters, the interrupt, the error log and the packet flags of
       the memory-error table.
     - top-level ``ecc_*`` tests
   * - CR-decerr
     - The LPDDR and mass-memory models answered errors with SLVERR only,
       so the DECERR half of each error rule was untested.
     - minor
     - The models answer DECERR on request, and each error test also runs
       in a DECERR form.
     - top-level ``*_decerr`` tests
   * - CR-position
     - The spectral front and the cross-track stage each kept their own
       position counters and lifting-role decode, so a fix in one could
       miss the other.
     - minor
     - Both use one position module, ``lmj_dwt_position``.
     - ``test-dwt-spectral``, ``test-dwt-cross``, both simulators, every
       level
   * - CR-samples
     - Lossless top-level tests compared decoded coefficients with the
       model's forward transform only, so an error that the forward
       transform and the decoder shared would not show as a wrong sample.
     - moderate
     - Every stripe of a lossless job published whole is inverse
       transformed from its decoded cubes and compared sample by sample
       with what the sensor sent, and the number of samples compared is
       checked at the end of the job.
     - lossless top-level tests, ``test-model`` round trip
   * - CR-sram
     - The along-track stores kept 55-bit words in two 39-bit macro
       columns, and the engine held 54.8 Mbit of macros against the
       specification's budget of about 37 Mbit.
     - moderate
     - The along-track stores keep 21-bit values, eight a word at levels 1
       and 2 and four at level 3, and the sequencer queues and list keep
       two entries a word. The engine holds 34.5 Mbit.
     - the budget table of ``make synth`` (outside CI), which is printed
       and not judged, ``test-dwt-along`` and ``test-sequencer``
   * - CR-crcpath
     - With the CRC behind the packet buffer, the beat decode of the
       packet writer and the XOR tree of a whole word formed one path, and
       the engine missed 3.0 ns by 157 ps in the synthesis estimate.
     - moderate
     - The CRC input is registered, and the word step is written as
       constant-row parity trees built at elaboration, with the seed's share
       folded into the data term, so one tree of at most 20 state bits
       closes on the state register. The loop has 1,355.9 ps to spare on
       the netlist as written.
     - ``make synth`` (outside CI), which fails when the engine misses
       3.0 ns in the estimate but does not time the CRC loop by itself.
       ``test-packetizer``, ``test-crc32`` and the ``make formal`` tasks
       ``crc32:steps`` and ``crc32:unit`` check the CRC.
   * - CR-dropdone
     - back_to_back saw no IRQ_STATUS bit 1 for a job whose only stripe was
       dropped for want of a coefficient buffer. Control set the bit at the
       drop, and the test's own clear two clocks later wiped it. Two jobs
       ending in one clock (one job's last packet and the next job's
       untagged last-stripe drop) also lowered the job count by one only, so
       STATUS bit 0 stayed high.
     - moderate
     - The test clears bit 1 before the third START. Control counts every
       job end of a clock, and assertions check job done and the count for
       every last-stripe drop.
     - ``test-control`` (a job's only stripe dropped untagged while an
       earlier job holds every buffer, and two ends in one clock), top-level
       ``back_to_back``
   * - CR-droptag
     - Ingest logs an overflow drop without a tag when the stripe closes
       before its first beat, or when the input FIFO stays full across a
       stripe boundary, but the engine passed every overflow drop to control
       as tagged, with a stale tag. Such a job would never end, and the stale
       tag's record would be marked dropped.
     - moderate
     - The engine passes a drop as tagged only when ingest sets the stripe's
       dropped flag in the same clock. Control asserts that a tagged drop
       names a live record.
     - Top-level ``overflow_last_stripe`` (seeds 1 and 2): with every LPDDR
       transfer held, the input FIFO is still full when the job's second and
       last stripe begins, so that stripe is dropped without a tag. The job
       ends, IRQ_STATUS bits 1 and 3 are set, ERROR_LOG holds reason 2 with
       the job and stripe 1, STAT_DROPPED counts both stripes, and the next
       job publishes every sample. ``test-control`` drives untagged
       last-stripe drops into control directly.
   * - CR-stagingtag
     - An uncorrectable error in a staging word was logged with the tag of
       the cube waiting at the head of the unpacker's queue, or without job
       or stripe when none waited, and set no flag on the cube that took the
       word, so that cube could be published unflagged. The top-level
       ``ecc_staging_buffer`` test saw the log without a stripe and no
       flagged packet with seeds 1 and 2.
     - moderate
     - The uncorrectable flag goes into the unpacker with the word and sets
       the load error of the cube that takes it, as an LPDDR error response
       does, and the event carries the tag of the cube the unpacker holds.
       That cube's packet has trailer bits 1 and 2.
     - ``test-cube-loader`` in both simulators: two flipped check bits in
       the last word of a cube read while the next cube waits at the head of
       the unpacker, and in the first word of a cube staged while it waits
       for its lane buffer. Exactly that cube is flagged and its tag logged.
       Top-level ``ecc_staging_buffer`` with seeds 1 and 2 logs 0x82000108
       (job 130, stripe 1) and flags all 16 packets of stripe 1, those of
       cubes 2 to 15 with trailer bits 1 and 2, and the test requires the
       log of stripe 1 and bits 1 and 2 on the cube that took the word.
   * - CR-pointtop
     - The rule that two flipped data bits in a pass recorder point cut the
       hull and flag the cube was checked in the lane testbench only.
     - moderate
     - A top-level test flips two data bits in every point word of one lane
       during one cube and checks the cut hull record, the flagged packets,
       the counters and the error log.
     - top-level ``ecc_point_data``
   * - CR-bufferpacket
     - The read and packet buffer tests accepted the flag on any packet of
       the stripe.
     - minor
     - The mass memory is held after the first burst of one named packet, so
       the flips land in that packet's words, and the flag is required on it
       and on every later packet of the stripe.
     - top-level ``ecc_read_buffer`` and ``ecc_packet_buffer``
   * - CR-threebits
     - A double-flip phase could hit a word that still held a flip of the
       single phase, giving a three-bit error that SECDED need not detect.
     - minor
     - Single flips that no write has overwritten are put back before the
       double phase.
     - the 14 top-level memory tests that flip single and then double
       bits, from ``ecc_ingest_fifo`` to ``ecc_report_store`` without
       ``ecc_point_data`` (which flips two data bits only), and
       ``ecc_histogram``
   * - CR-splitlog
     - A packet buffer word holds the last word of one stripe's last packet
       and the first header word of the next stripe's first packet, and is
       read with two flipped bits. Both packets are flagged, but only the
       first stripe is logged, so software reading the error log does not
       learn that the second stripe was hit. The read buffer has the same
       case between a payload word and the next hull record header.
     - moderate
     - The packetizer keeps the tag of the packet that took the older bus
       word. When the newer one leaves with another tag, it sends that tag
       without ``double``, and control logs the stripe with reason 8, flags
       its record and sets IRQ_STATUS bit 4 without a count. A word split
       between two packets of one stripe gives one entry.
     - ``test-packetizer`` split-word pass (each buffer, a word split
       between stripes and one within a stripe), ``test-control`` (a tag
       without ``double``), and top-level ``ecc_packet_buffer`` (seeds 1 and
       2), which flips two check bits in the packet buffer word split
       between two stripes and requires both packets flagged and the later
       stripe logged
   * - CR-sweeptag
     - An uncorrectable error in a leaf word of the buffer being loaded, read
       by the loader's sweep, was logged by the lane without job or stripe
       and set no flag, although the word feeds the octree counts of the
       cube being loaded, so that cube could be published unflagged. The
       store also classed a read by the buffer active when its check
       reported, two clocks later, so a read made just before a swap could
       count with the other buffer and be logged without a tag. That case
       was found by reading, and no test showed it.
     - moderate
     - The store classes every check by the buffer active at its read. The
       uncorrectable flag of a fill read returns to the loader on
       ``fill_rsp_t`` three clocks after the read, and the sweep sets the
       load error of the cube it sweeps and logs the error with that cube's
       tag. That cube's packet has trailer bits 1 and 2.
     - ``test-cube-loader`` in both simulators: two flipped check bits in
       the last leaf word of a cube swept while another cube is unpacked,
       and in the first leaf word of a cube. Exactly that cube is flagged
       and its tag logged. The lane testbench in both simulators: the fill
       flag exactly three clocks after every read-back of a flipped leaf
       word, with exact data and no lane event. Top-level ``ecc_octree_store``
       with seeds 1 and 2 logs 0x83000108 (job 131, stripe 1) and flags the
       15 packets of stripe 1 from cube 1 with trailer bit 1.
       ``ecc_double_cube_store`` with seeds 1 and 2 passes, but neither
       flips a leaf word between its load and its sweep read.
   * - CR-ingesttag
     - A sample read from the input FIFO with an uncorrectable error was
       published in its stripe unflagged, and the error was logged without a
       job or stripe, because the FIFO word is read ahead of stripe assembly
       and its error mark was left unconnected.
     - moderate
     - The mark goes with the entry to the assembly, which flags the stripe
       the entry acts on. The error is counted when the older entry of the
       word leaves the FIFO and tagged with the stripe that entry acts on.
       Every entry carries bits 1:0 of its stripe number, so after a flipped
       kind the assembly gets back in step at the next stripe and never
       waits for entries that will not come (a flipped kind first left the
       job waiting until ABORT). While an abort entry is in the FIFO, a
       marked entry may have been that abort, so every later stripe of the
       job is flagged.
     - ``test-ingest`` and ``test-ingest-sim`` runs 3, 4 and 5 (two bits
       flipped in the first word of stripe 1 read while stripe 0 is
       assembled, the same without a grant, a word across the stripe start,
       a word holding a flag entry, every entry kind read as another, and
       the abort entry of a drop of three and of four stripes read as
       another kind; each job must end without ABORT). The top-level
       ``ecc_ingest_fifo`` test with seeds 1 and 2 flips an entry's kind
       bits and requires trailer bit 1 in every packet of stripe 1, ERROR_LOG
       naming stripe 1, and the job ending without ABORT.
   * - CR-spectraltag
     - The spectral stage tagged an uncorrectable store error with the
       stripe last accepted at its input. A tail word of stripe N read during
       the first band-lines of stripe N+1, and the column word read for the
       last even pixel of stripe N when stripe N+1 follows at once, were
       logged and flagged on stripe N+1, so stripe N's packets went out
       unflagged. This held at every level.
     - serious
     - Every pipeline lane carries its input beat's tag beside the slot's
       output tag, and a store error takes the tag of the lane or slot that
       made the read. When both stores fail in one clock, the column event
       follows one clock later.
     - ``test-dwt-spectral`` cases ``l1_ecc_column`` to ``l3_ecc_both`` and
       the simulator targets ``test-dwt-spectral-sim-ecc-*``. Each case
       failed on the earlier RTL with the stripe-0 errors logged on stripe 1.
       The top-level ``ecc_tail_store`` test (seeds 1 and 2) flips every
       tail word 128 beats into stripe 1, while the store holds stripe 0's
       tail rows, and requires the log of stripe 0 (it failed on the earlier
       RTL with stripe 1 logged). ``ecc_column_store`` flips words a quarter
       into stripe 1 and does not reach the boundary.
   * - CR-levelmerge
     - When two levels of the spectral DWT reported uncorrectable store
       errors of different stripes in one clock, the engine's merge kept the
       lowest level's tag only, so the other stripe was neither logged nor
       flagged and its packets could be published unflagged. The along-track
       levels, the cube writer's row buffers and the packetizer joined their
       events the same way, and the packetizer dropped a second-stripe entry
       that met another of its errors.
     - serious
     - ``lmj_ecc_merge`` keeps one bit per tag for the stripes named and
       not yet sent and sends one a clock, in turn over the tags, so every
       named stripe is logged and flagged within seven clocks. Counts are
       merged in their clock as before. The packetizer joins its four
       sources with the same module.
     - ``test-common`` (the merge under bursts of up to six named stripes
       a clock, which fails when a waiting tag is dropped), the proofs
       ``ecc_merge:count3`` and ``ecc_merge:count6`` with their simulation in
       the simulator (``make formal``) and in Verilator (``make
       formal-sim``, outside CI), and the top-level
       ``ecc_spectral_levels`` test (seeds 1 and 2), in which levels 1 and
       2 read column words of stripes 1 and 0 in one clock and both stripes
       are logged and flag all 16 of their packets. With the earlier merge
       the same test logged stripe 1 alone and published all 16 packets of
       stripe 0 unflagged.
   * - CR-loadertwo
     - When a staging word and a swept leaf word of the cube loader were
       both uncorrectable in one clock, both cubes took the load error but
       the event carried only the staging word's tag, so the swept cube's
       stripe was not logged and its packets carried trailer bit 2 without
       bit 1.
     - moderate
     - The staging and sweep events are joined by ``lmj_ecc_merge``. The
       error counts once, and the second tag follows one clock later.
     - ``test-cube-loader`` in both simulators: a leaf read of cube 4's
       sweep is answered uncorrectable so that its check meets the check of
       a flipped staging word of cube 5. The case requires both checks in
       one clock, the load error on both cubes, one count and both tags
       named, and it fails on the earlier loader with only cube 5's tag.
   * - CR-layout
     - A job started while the previous one was still coding or being
       packetized, with other COEF_BASE, STREAM_BASE or SLOT_BYTES, made the
       earlier job's later cubes and packets use the new layout. In the
       top-level test, cubes 9 to 15 of stripe 0 and all of stripe 1 were
       published with a good CRC and wrong content.
     - serious
     - Each stripe record carries the layout copied from the job context at
       START. Dispatch, the cube writer and the packetizer's reader read it
       from the record of the stripe they serve.
     - top-level ``overlap_layout`` (failed on the earlier RTL),
       ``test-packetizer`` (a later job's layout while two stripes wait for
       their reports, every read inside the slots written)
   * - CR-startsize
     - START accepted a SLOT_BYTES below 4,096 in lossy modes, so slots
       aliased and packets came out wrong and unflagged, and a DRING_SIZE
       smaller than one packet, so the packetizer waited for ring space
       forever.
     - moderate
     - START refuses a SLOT_BYTES below 4,096 in every mode (reason 6) and
       a DRING_SIZE below SLOT_BYTES (reason 10).
     - ``test-control`` (both refusals, and a ring equal to SLOT_BYTES
       accepted) and the top-level ``registers`` test
   * - CR-lpddrlog
     - An LPDDR error response was logged with stripe 0 and the job of the
       latest START.
     - minor
     - It is logged with the job and stripe of the failed burst, when the
       cube writer, the loader, a lane or the packetizer reports the stripe
       it affected. The loader's load error also stands for staging and
       leaf memory errors, which are logged as reason 8, so a report is
       logged as reason 3 only after an error response has been seen since
       the last such log (top-level ``ecc_staging_buffer`` failed on this
       before).
     - ``test-control`` (events of several stripes) and the top-level
       ``lpddr_error_*`` tests (job and stripe checked; their error hits
       stripe 0 of the only job)
   * - CR-histogram
     - Errors of the rate allocator's histogram RAM were neither counted
       nor logged, so a two-bit error could give a wrong threshold with no
       indication.
     - moderate
     - Each histogram is a source of its own on control's ECC event input,
       and an uncorrectable read flags the stripe whose threshold it feeds.
     - ``test-rate-alloc`` (single and double flips in every word of both
       histograms, every event predicted), ``test-control`` (both
       histograms in one clock), top-level ``ecc_histogram`` (failed on the
       earlier RTL)
   * - CR-writetag
     - A packet write error logged the stripe at the head of the queue of
       packets whose last burst was issued, so an early burst of a long
       packet named an earlier stripe.
     - minor
     - Each write burst carries its packet's tag until its response.
     - ``test-packetizer`` (every error response must name the stripe of
       its burst, failed on the earlier RTL in both simulators)
   * - CR-payloadbound
     - A payload length read from a corrupt report or hull record was used
       as read, so a packet could be longer than its slot, stall the
       packetizer on ring space or read outside the slot.
     - moderate
     - The reader cuts a payload longer than SLOT_BYTES - 1,024 to that
       length and sets header bit 3.
     - ``test-packetizer`` (report and hull lengths past the slot in three
       modes, every read checked inside its slot; the earlier reader
       stalled)
   * - CR-abortload
     - ABORT in a fixed-rate job while the loader held cubes and no lane
       did. The loader had no abort and went on reading and loading them
       (319 LPDDR reads after the ABORT in the top-level test). The rate
       allocator ended its abort at once, because only busy lanes held it,
       and the hull records of those cubes opened a stripe that could never
       complete. Control's drain never ended, STATUS stayed 0x2 and START
       was refused.
     - serious
     - The loader takes ABORT. It raises no new read address, drops the
       cubes it holds, discards the data of reads still outstanding and
       reports idle only once none is left. The allocator's abort also
       waits for the loader to be idle.
     - ``test-cube-loader`` in both simulators (abort during reads, during
       a sweep, in the clock of FillDone, with an address stalled on
       ar_ready, and when idle). The top-level ``abort_loading_rate`` test
       failed on the earlier RTL and passes with seed 1.
   * - CR-lateflag
     - A stripe flag set in the record while a packet waited for ring room,
       or while a fixed-rate hull record was read, was missing from that
       packet, which the interface requires to carry it. The reader took
       its copy of the record at the report load only.
     - minor
     - The reader gathers the record's flags into its copy in every state
       until the packet starts.
     - ``packetizer-late-flag`` and ``packetizer-sim-late-flag`` of
       ``test-packetizer`` (both failed on the earlier RTL, 148 passed, 2
       failed, and pass now)
   * - CR-tailtag
     - An uncorrectable error in a line-store word read by a 9/7 stripe's
       tail (the last pair, sent from the stores while the next stripe's
       first lines arrive) was tagged with the entry on the input port,
       which belongs to the next stripe. The next stripe was flagged and
       the stripe whose coefficients were hit was published unflagged.
     - serious
     - The along-track stage marks a tail read in a two-clock delay line,
       to the clock in which the store's check reports it, and then tags
       the event with the stripe the tail finishes.
     - The ``l1_ecc_double``, ``l2_ecc_double`` and ``l3_ecc_double`` runs
       of ``test-dwt-along`` and ``l3_ecc_double`` of
       ``test-dwt-along-sim`` (every flipped tail word must give one event
       with the finished stripe's tag). They failed on the earlier RTL with
       the next stripe's tag (level 3, 102 passed, 8 failed), and failed in
       the same way on a first fix whose delay line was one clock short.

   * - CR-droptime
     - Ingest's stripe flags now pass a merge that sends one stripe a
       clock, so they trail the drop count by one to eight clocks. Control
       took a drop's tag from the flags in the drop's own clock, so a tagged
       overflow drop was taken as untagged, and a job whose stripe 0 was cut
       and whose last stripe was closed by the same overflow never ended.
     - serious
     - Ingest names a drop's tag from the assembly's own flag in the drop's
       clock (``drop_tagged_o``, ``drop_tag_o``), apart from the merged
       flags.
     - The top-level ``overflow_last_stripe`` hung on the earlier RTL (no
       end after ten minutes against 226 s) and passes, and ``test-ingest``
       checks that every drop counted with a tag names a stripe whose record
       takes the dropped flag.

The later features (bad-pixel replacement, abort and job end) were reviewed
once more before their design, with the specification at hand.

.. list-table:: Review of the later features
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-2
     - Lane 0 codes cube 37 with a burst open and holds cube 41 in its other
       buffer when ABORT arrives. Taken as a slot end, the abort closed the
       burst and wrote the hull record (about 20 new bursts over four
       lanes), and the loaded cube was coded after the abort or held, so
       the drain could last a cube's coding time or never end.
     - serious
     - Each lane takes ABORT on a path of its own. Coding stops at once, a
       burst not yet raised and the hull record are dropped, no done report
       follows, the loaded next cube is discarded and its buffer freed, and
       the lane goes idle once its issued writes are answered. The cube
       writer also takes ABORT and drops its queued runs.
     - ``test-lane`` (seven abort cases, each followed by an exact cube) and
       the top-level ``abort_lanes_busy`` (ABORT with every lane coding and
       holding a next cube, then a job that must pass), which failed on the
       earlier RTL with 129 write bursts after the ABORT and a drain of
       70,385 clocks
   * - FR-5
     - The loader holds a read address valid with 16 reads outstanding when
       ABORT arrives. AXI keeps it valid, so it starts after the ABORT
       though no unit had it accepted. The same holds for the stream
       arbiter's address and a mass-memory address the packetizer holds.
     - minor
     - The interface chapter bounds the bursts that can start after ABORT:
       at most four reads and four writes on the LPDDR master (two queued in
       the port, one held by each client) and one write on the mass-memory
       master, none after STATUS shows the engine idle.
     - A monitor of the top-level testbench checks the bound in every test
       that writes ABORT. ``abort_read_backpressure``,
       ``abort_write_backpressure`` and ``abort_write_backpressure_lpddr``
       hold ARREADY or AWREADY low across the ABORT. ``abort_transform``,
       ``abort_coding`` and ``abort_packetizing`` failed the bound on the
       earlier RTL (480, 48 and 227 write bursts) and pass now.
   * - FR-3
     - Tuser after band 100 of 192 fills bands 101 to 191, and element
       (150, 7) in the map, with fill on both sides, took 8192 and was
       counted as filled a second time. An early tlast at pixel 300 gave
       the filled position 302 the value of pixel 300.
     - minor
     - Only samples received from the sensor are replaced. A fill position
       passes unchanged and uncounted, and fill is never a good neighbour.
       The assembly marks fill positions for the stage.
     - ``test-ingest`` (bad elements inside and next to spans filled for a
       short line, missing band-lines and the idle timeout, against the
       testbench's model of the rule), the model's hand-worked cases, and
       the top-level ``badpix_fill`` (STAT_FILLED and STAT_REPLACED against
       the model)
   * - FR-4
     - After power-up the map is unwritten. A job without the enable bit,
       started from random initial state, read the map ahead on every
       band-line, and random words decoded as uncorrectable, flagging its
       packets and raising IRQ_STATUS bit 4.
     - minor
     - The map is read only for stripes whose record has the enable bit,
       copied from JOB_MODE bit 24 at START.
     - ``test-ingest`` (no map read at all with the bit clear, checked on
       the RAM port), an assertion in the stage, and the top-level
       ``badpix_random_start`` (a job without the bit from random initial
       state, STAT_ECC_UNCORRECTED 0 and IRQ_STATUS bit 4 clear)
   * - FR-1
     - At 192 bands, 2.0 bits per sample, a cube cap of 8 quarter shares
       and SLOT_BYTES of 65,536 with every cube at priority 3, a cap scaled
       by 2^w alone rose from 8,096 bytes to the slot room. No cube reached
       it, every lane coded to plane 0 at about 52 Msamples/s, and with
       slots sized for the unweighted caps, cubes of priority 1 and up
       ended as slot overflows in a fault-free job.
     - serious
     - The cap of a cube of priority w is cube_cap x 2^w x N / S quarter
       shares, with S the sum of 2^w over the stripe's cubes, so the
       stripe's total cap stays N x cube_cap and a table of equal
       priorities gives the unweighted cap. Control computes the four caps
       once per job with a shift-and-subtract divider, 23 clocks after the
       job starts.
     - ``test-control`` (caps of tables of zeros, of threes, mixed and a
       single 3, at 16 and 256 bands and caps 0, 1 and 255, against the
       rule), the model's own cases, and the top-level ``roi_small_slot``
       (a mixed table and a slot room between the largest weighted cap and
       eight times the unweighted one, no slot overflow)
   * - FR-6
     - With bins shifted by up to 48 the histogram needed 816 bins, 408
       words at two bins a clock, and its search about 422 clocks against
       the specification's 400.
     - minor
     - Shifted bins are clamped at 767. The running minimum of a cube's
       bins starts at bin 767, so it is the clamp, and the histogram, its
       search and the packetizer's cut keep their size and time.
     - ``test-rate-alloc`` (stripes of priority-3 cubes with bins 712 to
       737, 118 to 138 segments at the clamp in each seed, result 398
       clocks after the last beat), ``test-packetizer`` (cuts of clamped
       hulls at thresholds 767 and 768), four unbounded proofs of the shared
       slope stage (``make formal``, bins never rise along a record, stay
       within 767, and equal min(b + 16w, 767)), and the top-level
       ``roi_clamp``,
       which fails: no cube that the engine codes has a segment steep
       enough to reach the clamp (known issues)
