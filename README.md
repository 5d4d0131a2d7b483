# Lumajang-HSC

Lumajang-HSC is a compression engine for pushbroom imaging-spectrometer data,
written in SystemVerilog for ASAP7 at 333 MHz. It takes 14-bit samples of a
512-pixel strip with 16 to 256 bands, applies a three-level 3D wavelet
transform, codes 32x32x16 cubes by set partitioning and adaptive arithmetic
coding on four lanes, cuts fixed-rate stripes by a slope threshold, and
writes CRC-protected cube packets into a ring in mass memory.

```
sensor AXI4-Stream -> ingest -> L1 [spectral -> cross-track -> along-track] --> cube writer
                                   | LLL                                          |
                                   L2 [spectral -> cross-track -> along-track] -->|
                                   | LLL                                          |
                                   L3 [spectral -> cross-track -> along-track] -->|
                                                                                  v
   LPDDR <== LPDDR port (AXI4, 128-bit, four clients) <===========================+
     |  ^                                                      ^
     v  |                                                      |
   cube loader -> lanes 0..3 [cube store + octree -> sequencer -> coder -> pass recorder -> stream writer]
                                    |                                          |
                                    | hull records                             |
                                    v                                          |
                       rate allocator (slope histograms) ---> packetizer (cut, header, trailer, CRC-32)
                                                                   |
                                                                   v
                                     mass memory AXI4 master -> data ring and descriptor ring
control: APB4 registers, job start and abort, stripe records, dispatch, statistics, ECC counters, interrupt
```

## Features

- AXI4-Stream sensor input in band-interleaved-by-line order, 16 to 256
  bands set per job, with line and band checks, fill and flags, an
  IDLE_TIMEOUT fill of an unfinished line, a 16,384-sample input FIFO, and
  stripe drops with a named reason in the error log.
- Three-level lifting, reversible 5/3 integer or 9/7 in fixed point (9/7
  in fixed-rate and fixed-quality jobs, with the samples tripled ahead of
  the first level): spectral across each 16-band segment, cross-track
  across the whole 512-pixel line, along-track across 32-line stripes,
  symmetric extension at every edge, single-port stores with at most one
  access per clock, each stage checked bit-exact against a NumPy
  reference. The filter is chosen per job and carried with each stripe, so
  jobs of either filter follow one another.
- Cube writer (20-bit sign-magnitude, LPDDR cube layout, four AXI IDs) and
  an LPDDR port with four clients and 16 reads and 16 writes outstanding.
- Cube loader with a credit-based staging buffer and an octree sweep, and
  four coder lanes: set-partition sequencer in the order of the reference
  document, adaptive binary arithmetic coder with a fixed 48-state table,
  pass recorder with the convex hull, and a stream writer that never leaves
  its slot. Each lane's output is bit-exact with the C++ model.
- Lossless, fixed-quality and fixed-rate modes. The rate allocator keeps one
  slope histogram per stripe parity and finds each stripe's threshold, and
  the packetizer cuts every cube from its hull record and grants the
  leftover bytes in cube order.
- Packets with header, trailer and CRC-32, a data ring and a descriptor ring
  with producer and consumer pointers, and an interrupt.
- SECDED on every on-chip RAM, in the RAM wrappers, with corrected and
  uncorrectable errors of twelve sources counted, logged and flagged on their
  stripe or packet, and LPDDR error responses (SLVERR or DECERR) flagged on
  their cube. The along-track stores keep eight 21-bit values a word and the
  sequencer's queues two entries a word, so the macros fit the
  specification's SRAM budget.
- Bad-pixel replacement in ingest: a map of one bit per detector element
  (256 bands by 512 pixels) in a SECDED RAM, written and read through
  BADPIX_INDEX and BADPIX_DATA while the engine is idle. In jobs started
  with JOB_MODE bit 24, a received sample of a bad element takes the mean of
  the nearest good samples within four pixels on each side of its
  band-line, or the fill value when there are none, and STAT_REPLACED
  counts the replaced samples.
- Region-of-interest priority per cube: CUBE_PRIORITY_0 to _15 give each
  cube of a stripe a priority w from 0 to 3, copied at START and kept for
  each stripe in a bank in control. In fixed-rate jobs a cube's cap scales
  with 2^w, normalized so that the stripe's total cap is unchanged, and its
  slope bins move up 16w, clamped at 767, in the allocator's histogram and
  the packetizer's cut alike. In fixed-quality jobs its coding ends w
  planes earlier. Header byte 15 carries w, and a table of zeros codes as
  before, byte for byte.
- APB4 registers with a job context copied at START, stripe records carried
  with every stripe, statistics and an error log. ABORT stops every unit at
  once, lanes and cube writer included, and at most four reads and four
  writes on the LPDDR master and one write on the mass-memory master can
  start after it. A job ends after the last packet of its stripes that were
  not dropped. The register header is `include/lmj_regs.h`.

## Since release 1.0

This tree adds bad-pixel replacement, region-of-interest priority per cube,
ABORT paths of their own in the lanes and the cube writer, the job end after
a dropped last stripe, and one input sample per clock in the cube writer in
the 9/7 mix. Priority changed control, the packetizer, the rate allocator
and the lane coder, so rows that name an earlier commit predate it where
they cover those units. The bad-pixel map block's RAM port was registered
after that (commit 1a12bc4), so that a reset can spoil only the map word
being written, and rows of commit 3c61a4b differ from this tree's RTL in
that block alone. The figures below were
measured on it, each by the make target named with it. Where a row names a
commit, the run was made on that commit, whose RTL differs from this tree's
as the row says.

| Figure | Configuration | Result | Target |
|---|---|---|---|
| unit and top-level tests, proofs, mutants and coverage | one `.ci/run` on a clean clone of commit 49ec05e, 91 top-level tests with seed 1 | 2,949,535 checks passed, 0 failed, in 5,054 s; roi_clamp fails as a listed known issue | `make test` and the rest of the CI command |
| formal proofs | as in CI | 73 proved | `make formal` |
| mutation table, deliberate test bugs | rows of the CI units | 82 killed, 2 proved equivalent, 2 waived with reasons, rows 73 and 82 survived (known issues) | `make mutants` |
| line and branch coverage | unit and top-level tests | 98.3% of lines, 99.1% of branches | `make coverage` |
| engine at 3.0 ns, slow corner | default parameters, this tree's RTL | +7 ps in the estimate; latest path -585.6 ps on the netlist as written (known issues) | `make synth` |
| engine size | default parameters, this tree's RTL | 461,677 cells, 120,794 registers | `make synth` |
| macro bits by group against the specification's budget | default parameters, this tree's RTL | along-track 24.5 of 28.4, lanes 8.7 of 7.7, other 1.5 of 0.5 Mbit | `make synth` |
| cube writer throughput, 9/7 order | 2 to 81 clock write latency, 16 writes outstanding | 1,000 input samples per 1,000 clocks, no stall clock | `make test-cube-writer` |
| cube writer throughput, 5/3 | levels mixed, 40 to 300 clock write latency | 838 input samples per 1,000 clocks (831 through the LPDDR port) | `make test-cube-writer` |
| 9/7 fixed quality at one sample per clock (quality192_97) | 2 stripes of 192 bands, quality plane 7, commit 9acc6c1 (the cube writer's row store parts were renamed after it) | passes in 7,365,569 clocks, all 384 packets equal to the model's, coefficient SNR 20.38 dB for engine and model | `make test-top-long` |
| bad-pixel stage passes every beat once and in order | the stage alone, full size | 5 proofs, unbounded (abc pdr) | `make formal` |
| mutation rows over the engine's wiring, deliberate test bugs | rows 64 and 66, seven top-level tests each, commit 2c56d50 | row 64 killed, row 66 survived (known issues) | `make mutants MUTANT_UNITS=top` |
| `make synth`, then `make pnr`: layouts of the 20 units at 3.0 ns, WC and BC | clean checkout of commit 9e2d446 (this tree's RTL and layout flow), the 18 engine units and the top's reset synchronizer and memory-error merge, the level-1 along-track stage at 32 bands | both pass, 1,980 s together; every net routed, no router DRC violation, no wiring fault, no constraint gap; worst setup +166.7 ps (cube writer, WC), worst hold +9.6 ps (stream arbiter and reset synchronizer, BC) | `make synth`, `make pnr` |
| routed netlists of those 20 layouts against their RTL | as laid out | equivalent, exit status 0 for each, 484 s | `make equiv` |
| engine netlist from unknown state through reset | default parameters, this tree's RTL | every valid, ready, PREADY, PSLVERR and interrupt output known after reset, 2,815 checks passed | `make gates` |
| one top-level test on the engine netlist, four-state from unknown values | hot_pixel, one lossless stripe of 16 bands, this tree's RTL | 1011 passed, 0 failed in 345,241 clocks, all 262,144 samples equal to the sensor's | `make gates-test` |
| fixed rate with priorities at 0.5 and 2.0 bits per sample (rate_roi_mixed_half, rate_roi_mixed_two, rate_roi_top_half, rate_roi_top_two) | 16 stripes of 16 bands, the mixed table and every cube at priority 3, commit 8ed34a6 (this tree's RTL) | 101.9 Msamples/s sustained in each (100.8, 99.5, 101.0 and 99.3 end to end), no stripe dropped, 100.0% of the budget in each of the 64 stripes, packets equal to the model's | `make test-top-rate` |
| fixed rate with priorities at 1.0 bit per sample (rate_roi_mixed_one, rate_roi_top_one) | 16 stripes of 16 bands, a table mixing all four priorities, and every cube at priority 3; the RTL of commit 3c61a4b | 101.9 Msamples/s sustained in both (100.1 and 100.4 end to end), no stripe dropped, 100.0% of the budget in each of the 32 stripes, packets equal to the model's | `make test-top-rate` |
| rate allocator result with priorities | a stripe alone, random priorities and stripes at the clamp | 398 clocks after the last beat, as without priorities (specification: 400) | `make test-rate-alloc` |
| priority caps of a job | any table, 16 to 256 bands | ready 23 clocks after the caps unit starts, 24 after START | `make test-control` |
| random job sequences (random_jobs_1 to random_jobs_10) | seeds 1 to 10, commit 9e51a3e (an earlier RTL, before priority) | all 10 pass, 78,562 checks | `make test-top-random` |
| fixed rate with the bad-pixel map (rate_badpix_fixed_half, _one, _two) | 16 stripes of 16 bands at 0.5, 1.0 and 2.0 bits per sample, 101 bad elements in clusters (1.2%), commit 2c56d50 | 101.9 Msamples/s sustained in each (101.0, 100.3 and 99.3 end to end), no stripe dropped, 100.0% of the budget in each of the 48 stripes, 51,712 samples replaced as the model replaces them | `make test-top-rate` |
| lossless with the bad-pixel map (rate_badpix_lossless) | 16 stripes of 16 bands, sensor at 51.9 Msamples/s, the same map, commit 2c56d50 | 52.0 Msamples/s sustained (51.1 end to end), no stripe dropped, all 4,194,304 samples rebuilt exactly as replaced | `make test-top-rate` |
| bad-pixel map at 256 bands (badpix_random256) | one fixed-quality stripe of 256 bands, 1,317 bad elements in clusters, commit 2c56d50 | passes, 16,039 checks, packets equal to the model's | `make test-top-long` |

The layout figures of each unit are in `doc/synthesis.rst`.

## Release 1.0

Release 1.0 is commit 149525d. Its RTL is that of commit 1d492d5; the
commits after it change only testbenches, build files and documents.
The figures below were measured on that RTL, each by the make target named
with it. The unit benches, proofs, mutants, coverage and top-level tests
are from one `.ci/run` on a clean clone of commit 09eb509, which holds this
release's RTL and tests, and took 2,617 s with 2,814,969 checks passed and
0 failed.

Configurations: the unit benches run each unit at its own parameters
(listed in each unit's chapter); the top-level CI tests (68 of them, `make
test`) run jobs of 16 to 64 bands and one to three stripes, in every mode
and with both filters. Synthesis, `make gates` and `make gates-test` hold
the engine at its default parameters (up to 256 bands). The long runs hold
the configuration given in their row.

This release does not include: a layout of the whole engine (the units are
laid out one by one, and the engine's glue has none), equivalence of the
engine's netlist as a whole, gate-level runs with memory errors, one input
sample per clock in 9/7 jobs longer than about three million samples
(known issues), and, on this RTL, the runs of the table of earlier figures in
the known issues.

| Figure | Configuration | Result | Target |
|---|---|---|---|
| lane decisions per clock | one lane, dense and sparse cube | 0.996 and 0.966, no idle clock in steady state | `make test-lane` |
| sequencer decisions per clock | dense, sparse and wavelet-like cube, seeds 1 to 3 | 1.000, 0.997 and 0.999, no idle clock in steady state | `make test-sequencer` |
| cube writer throughput | levels mixed, 5/3, 40 to 300 clock write latency | 703 input samples per 1,000 clocks | `make test-cube-writer` |
| cube loader | back-to-back cubes | 4,682 clocks per cube (8,949 for the first) | `make test-cube-loader` |
| 9/7 fixed point against double precision | three scenes, 0.5 and 1.0 bits per sample | largest difference 0.028 dB, every scene within 0.1 dB | `make test-psnr` |
| largest 9/7 coefficient, samples tripled | any input | bound 448,051, below the 524,287 limit; 439,932 reached by the worst-case input | `make test-dwt-ref` |
| rate allocator search | a stripe alone | 398 clocks after the stripe's last beat | `make test-rate-alloc` |
| top-level tests against the C++ model | 68 tests, 16 to 64 bands, seed 1 | all pass; every lossless stripe published whole, unflagged and rebuilt sample by sample | `make test` |
| formal proofs | FIFOs, arbiters, LPDDR port, error merge, SECDED at 26 widths, CRC-32, 5/3 lifting | 59 proved | `make formal` |
| mutation table, deliberate test bugs | 69 rows run in CI | 64 killed, 2 proved equivalent, 2 waived with reasons, row 73 survived (known issues) | `make mutants` |
| line and branch coverage | unit and top-level tests | 98.2% of lines, 99.0% of branches (`rtl/common` and `rtl/top` 83.8% of lines) | `make coverage` |
| engine at 3.0 ns, slow corner | default parameters | +38 ps in the estimate; latest path +222.6 ps on the netlist as written | `make synth` |
| engine size | default parameters | 460,224 cells, 123,847 registers, 578 macros holding 34.5 Mbit | `make synth` |
| macro bits by group against the specification's budget | default parameters | along-track 24.5 of 28.4, lanes 8.7 of 7.7, other 1.3 of 0.5, total 34.5 of 37 Mbit | `make synth` |
| lane alone at 3.0 ns | one lane | +9 ps estimate, interval loop +595.3 ps | `make synth-lane` |
| engine netlist from unknown state through reset | default parameters | every valid, ready, PREADY, PSLVERR and interrupt output known after reset, 2,815 checks passed | `make gates` |
| one top-level test on the engine netlist, four-state from unknown values | hot_pixel, one lossless stripe of 16 bands | 1011 passed, 0 failed in 345,241 clocks, all 262,144 samples equal to the sensor's | `make gates-test` |
| layout of the 18 engine units at 3.0 ns, WC and BC | ingest, LPDDR port, cube loader, cube writer, rate allocator, lane, stream arbiter, control, packetizer, and the three stages of each level (level-1 along-track at 32 bands) | every net routed, no router DRC violation, worst setup +169.8 ps (lane, WC), worst hold +9.6 ps (stream arbiter, BC) | `make pnr` |
| routed netlists of those 18 layouts against their RTL | as laid out | equivalent, exit status 0 for each | `make equiv` |
| fixed rate, sensor at 101.9 Msamples/s (rate_fixed_half, rate_fixed_one, rate_fixed_two) | 16 stripes of 16 bands at 0.5, 1.0 and 2.0 bits per sample | 101.9, 101.8 and 101.9 Msamples/s sustained (101.0, 100.3 and 99.3 end to end), no stripe dropped, 100.0% of the budget in each of the 48 stripes | `make test-top-rate` |
| long lossless job (main192_lossless) | 2 stripes of 192 bands, 5/3 | passes in 11,910,569 clocks, all 6,291,456 samples rebuilt exactly | `make test-top-long` |
| long fixed-quality job (quality192_middle) | 2 stripes of 192 bands, quality plane 6 | passes in 7,215,553 clocks | `make test-top-long` |
| 96 of 192 band-lines missing (missing96_192) | 2 stripes of 192 bands at the flight rate | passes in 14,974,473 clocks | `make test-top-long` |

The layouts of the three along-track stages and the packetizer were made
from this RTL; those of the other 14 units from commit e9d8f8c, whose files
of those units are the same as this release's (`doc/synthesis.rst`). The
lane figure of `make synth-lane` is of commit e9d8f8c, whose lane files are
the same as this release's.

The top-level rate and long runs use the build of `make test-top-rate`
(one thread, -O2), one run to a core. The LPDDR model answers reads in 40
to 300 clocks and accepts writes in 75% of clocks in the rate runs. The
sensor offers 101.9 Msamples/s (305 beats per 1,000 clocks) in fixed-rate
runs, and an assertion fails the run if it is ever stalled.

`doc/synthesis.rst` gives the paths, the layout figures of each unit and the
gate-level runs.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by reading.

- The engine meets 3.0 ns in the synthesis estimate by 7 ps only (`make
  synth` on this tree's RTL), and the estimate moves with small changes far
  from its latest path (+7 to +66 ps over the last six versions of the
  RTL). On the netlist as written, with an ideal clock and unbuffered nets,
  its latest path misses the clock by 585.6 ps inside the level-3
  cross-track stage's lifting step (`lane_q` to `u_lift.high_q`, through a
  net of fanout 51 and a ripple carry chain). That stage is unchanged, and
  its own layout on this tree's RTL meets the clock with +502.6 ps at WC.
  On the RTL before the map block's change the same run gave -109.5 ps in
  the level-3 spectral stage, so the path moves with the synthesizer's
  choices. No layout of the whole engine was made. A user who changes the
  RTL must run `make synth` and `make pnr` again before relying on the
  clock.
- The lane's netlist as written, timed whole, misses the clock by 3,516.5 ps
  on the coder's stop net, which fans out unbuffered from the coder into the
  write data of the sequencer's queue RAMs. The estimate of `make
  synth-lane` does not time that net, and the layout's repair closes it
  (+231.8 ps setup at WC in `make pnr-lane`).
- The lanes hold 8.7 Mbit of macros against their line of 7.7 in the
  specification's budget (leaf stores fill 75% of their macro bits, octree
  stores 67%), and the ingest FIFO fills 58% of its macros. The other
  group holds 1.5 Mbit against 0.5, with the bad-pixel map's two macros and
  the cube writer's level-3 row stores of four band-lines. The engine's
  total, 34.8 Mbit (`make synth`), is within the budget of about 37.
- The along-track stores keep 21-bit values on the strength of the range
  analysis of the algorithm chapter. An assertion checks every value in
  simulation, and the hardware has no saturation there.
- The cube writer holds one input sample per clock, which the architecture
  asks of every transform stage, only while LPDDR write responses return
  within about 100 clocks of the last beat, because the specification's
  limit of 16 writes outstanding bounds it. With the 2 to 81 clocks of the
  top-level LPDDR model it holds the full rate in both filters' orders, and
  with 40 to 300 clocks it sustains 838 input samples per 1,000 clocks
  (`make test-cube-writer`). At 100 Msamples/s the rate runs drop no
  stripe. A system whose LPDDR answers writes more slowly must keep the
  sensor's bursts at one sample per clock short enough for the input FIFO's
  16,384 entries.
- The engine is laid out unit by unit, never whole. The combinational logic
  of its top between the units has no layout of its own (its reset
  synchronizer and memory-error merge are laid out as units), and the
  level-1 along-track stage was laid out at 32 bands, not at the default
  256. The stream arbiter, with 2,092 ports and about 1,500 cells, is laid
  out at 5% utilization so that its pins fit the die edge.
- No check of `make pnr` counts timing exceptions. A false path left on the
  reset or on a port would pass the constraint check and hide its paths from
  the worst slack. The final constraints of every unit hold none today. The
  constraint check also leaves out ports held constant by a tie cell, and
  parasitics are extracted at one process corner for both timing corners.
- The gate-level top-level test (`make gates-test`) takes 10 to 20 minutes
  and is not part of CI. Tests that flip memory bits reach into the RTL's
  hierarchy and cannot run on the netlist, and the copy of the testbench
  that it runs has no check of the stripe records.
- Row 65 left the mutation table because it does not build, so the second
  draw holds 29 rows, and row 90 of the draw over the later features (rows
  80 to 93) left it for the same reason. The wiring rows run outside CI.
- The saturated flag of a stripe aborted in the transform goes only into the
  record of that stripe, which is never published, so no port shows it.
  Only the top-level check of the stripe records inside the engine sees it,
  and that check cannot run on the netlist.
- A pass recorder point corrupted after its last check read and before the
  read that sends it goes out as read, with the cube flagged only.
- No top-level run has flipped a leaf word between its load and the
  sweep's read, so the load error set by a swept leaf is shown in the
  loader and lane testbenches only.
- A two-bit error in an input FIFO word that turns an entry's kind into
  another moves the later samples of its stripe, and that stripe is
  published filled or cut to its size and flagged, not rebuilt. When an
  abort entry of an overflow is in the FIFO as such a word is read, the
  word may have held it, so every later stripe of the job is flagged as
  well, exact ones included (the ingest chapter, Memory errors).
- Uncorrectable errors of two sources in one clock flag both stripes, but
  the error log is written once a clock and takes only the first of them in
  the order of the interface chapter. Stripes hit by one source in one clock
  (two transform levels, or the cube loader's staging buffer and sweep) are
  each logged and flagged, one a clock, and count once in
  STAT_ECC_UNCORRECTED.
- The top-level tail store test reaches a stripe boundary (stripe 0's tail
  rows read in stripe 1), but the column store's boundary read is shown in
  the spectral testbench only.
- The report store test requires the flag from the first flagged cube to the
  end of the stripe, not on one named packet, because which report is read
  first after a flip cannot be seen at the ports.
- STAT_SATURATED is checked in the control testbench only
  (STAT_TRUNCATED and STAT_OVERLONG also at the top level, in
  stats_truncated_overlong). A saturated coefficient, which neither filter can
  produce, flags every packet of its stripe, not only its cube. The path is
  tested in pieces. The control testbench checks that the stripe record
  takes the flag, and the packetizer testbench checks header bit 2 on every
  packet of a stripe whose record carries it and on no packet of the
  stripes around it. No top-level test makes a saturated stripe.
- The sequencer's idle clocks at the cube start (14) and at each plane
  start (6) have no figure in the specification and are held only by the
  lane's time per cube of 218,000 clocks, which the lane's dense cube meets
  with 189,345.
- A unit's report of an LPDDR error is logged (reason 3) only after an error
  response has been seen since the last such log, because a cube's load
  error also stands for staging and leaf memory errors, which are logged as
  reason 8. When an error response is counted and its stripe is aborted
  before it is logged, or two units report for one response, a later load
  error from a memory error alone can be logged as reason 3 for its stripe.
  Its packets are flagged either way.
- Mutation row 73 (control's ready queue) survives its test. It reads the
  same slot size as the design by the argument of its waiver, but its
  equivalence check did not finish, so it is listed as a survivor, not a
  pass. No user effect is known.
- Mutation row 82 (the lane coder's intake flag in the abort clock)
  survives its test. The same abort clears the coder's busy flag, which
  gates the only output that reads the intake flag, and a start sets the
  flag again, so the row reads as equivalent, but its equivalence check
  over the lane coder did not finish (8,524 partitions checked one at a
  time), so it is listed as a survivor (`dv/mutants/known_survivors.txt`).
  No user effect is known.
- The mutation rows over the engine's wiring (`make mutants
  MUTANT_UNITS=top`, outside CI) ran on commit 2c56d50: row 64 was killed,
  and row 66 survived. Row 66 sets the saturated flag of the coefficient
  event of a stripe aborted in the transform, which goes only into a record
  that is never published (the bullet on the saturated flag above), so no
  test at the ports can kill it. It also survived abort_transform in a
  second run, and is listed in `dv/mutants/known_survivors.txt`.
- flush_cut reaches a cut inside a cube's flush only at a cube cap of one
  share. At the default cap every final pass falls below the threshold, and
  only two-byte flushes cut after their first byte were found.
- The rate tests measure the sensor's offered rate with no stripe dropped,
  so they show the target is met but not the margin. back_to_back's drop
  depends on the lanes being slower than the sensor, so a much faster lane
  would make it fail.
- back_to_back fails with seed 2 (37 failures, the same on release 1.0):
  its second job's last stripe is dropped for want of a buffer, which the
  test's timing expects of the third job. CI runs seed 1, which passes.
- badpix_fill passes whether the idle timeout or the next line's tuser
  fills a cut line, because both write the same samples, so the idle
  timeout's own fill is shown by the ingest testbench only.
- The stream arbiter's proofs assume that a lane holds its address until
  it is taken, but a lane now withdraws an address not yet taken in the
  abort clock. The withdrawal is covered by the lane testbench and the
  top-level ABORT tests, not by `make formal`.
- The cube writer's guard that keeps a finish marker popped just after an
  ABORT from completing its stripe is reached by no testbench case. A
  variant of the writer without it passed the writer's testbench.
- CI is above its aim of half an hour: `.ci/run` on a clean clone of commit
  02cc3c7 took 4,258 s (71 minutes) on eight cores, with every step passing
  (2,949,535 passed, 0 failed, 91 top-level tests, roi_clamp a listed
  failure). The run before the priority feature took 3,516 s with 83
  top-level tests, and release 1.0's run took 2,617 s with 68 top-level
  tests. The top-level tests on eight slots are most of the time.
- The figures below were not measured again on this release's RTL. Each
  run takes 40 to 75 minutes on one core. The rows marked e9d8f8c ran on
  that commit, whose RTL differs from this release's only in the
  along-track stage's tag of an error in a 9/7 tail read and in the
  packetizer reader's gathering of the stripe record's flags, neither of
  which these error-free runs reach. The rows marked c8a5870 ran on that
  older commit, before the later changes to memory error handling, the
  statistics counters, the packetizer's error log and reader, the loader's
  abort, the sequencer's queue scan and the stripe records. A user who
  relies on these rates should run the target again on this tree.

  | Figure | Configuration | Result | Target | RTL |
  |---|---|---|---|---|
  | lossless throughput (rate_lossless) | 16 stripes of 16 bands, sensor at 51.9 Msamples/s | 51.9 Msamples/s sustained (51.1 end to end), no stripe dropped, all 4,194,304 samples rebuilt exactly | `make test-top-rate` | e9d8f8c |
  | fixed rate at 0.5 and 2.0 bits per sample (rate192_fixed_half, rate192_fixed_two) | 2 stripes of 192 bands each | 101.9 Msamples/s sustained (95.5 and 85.8 end to end), no stripe dropped, 100.0% of the budget in each stripe | `make test-top-rate192` | e9d8f8c |
  | long jobs at the flight rate, 5/3 and 9/7 (main192_rate, main192_97_rate) | 2 stripes of 192 bands | pass in 23,799,788 and 23,722,255 clocks, 100.0% of the budget in every stripe | `make test-top-long` | e9d8f8c |
  | a line with 191 of 192 band-lines missing (missing191_192) | 2 stripes of 192 bands, flight rate | pass in 25,404,518 clocks | `make test-top-long` | e9d8f8c |
  | fixed rate at 1.0 bit per sample (rate192_fixed_one) | 4 stripes of 192 bands | 101.9 Msamples/s sustained (96.1 end to end), no stripe dropped, 100.0% of the budget in each stripe | `make test-top-rate192` | c8a5870 |
  | lossless (rate192_lossless) | 2 stripes of 192 bands | 52.0 Msamples/s sustained (46.8 end to end), no stripe dropped, all 6,291,456 samples rebuilt exactly | `make test-top-rate192` | c8a5870 |
- roi_clamp fails (listed in `dv/top/known_failures.txt`). It asks for a
  fixed-rate stripe whose priority-3 cubes have a segment that the shift
  lifts past bin 767, and no cube that the engine codes has one: the test's
  9/7 scene and every other priority test give 0 segments at the clamp in
  the model (their stripes' thresholds lie between bins 422 and 446). The
  clamp is shown in the rate allocator's testbench (118 to 138 clamped
  segments a seed, result in 398 clocks) and the packetizer's (cuts of
  clamped hulls), so design review
  row FR-6 rests on those.
- A cube codes on to the first pass end at or above its cap, so its stream
  can pass the cap by a whole pass, and with priorities the largest cap of a
  stripe can reach nearly eight times the unweighted one (a single
  priority-3 cube). SLOT_BYTES must hold the largest cap of the job's table
  with that margin. A first version of roi_small_slot gave 764 bytes above
  the largest cap and 7 of its 8 priority-3 cubes overflowed their slots, as
  the model predicts. The test now gives twice the largest cap.
- The draw of mutation rows over the priority lines found no changeable
  operator in the packetizer's and the lane coder's new lines, so rows 94 to
  99 cover control and the rate allocator only. Row 100 left the table
  because it does not build.
- The proofs of the priority caps unit cover caps 2 and 3 only (against a
  restoring division in the proof's wrapper). Those of caps 0 and 1 were not
  decided within 900 s and are left out of `make formal`, and no proof
  shows that the restoring division equals floor(cap x 2^w x B / S). The
  caps rest there on `make test-control`, against the rule, and on the
  wrapper's simulation, which checks the division for every cap, band count
  and S.
- Some top-level tests change a memory model's settings (`ready_percent`,
  `ar_hold`, `aw_hold`, `decode_errors`) from a process woken at a rising
  clock edge, so whether the model applies the new setting at that edge or
  the next depends on the simulator's scheduling. Both simulators here apply
  it at the same edge, and the engine sees only registered responses, so no
  handshake can be lost or doubled, but the stimulus of those tests could
  shift by a clock in another simulator.
- The bad-pixel map keeps every word but the one being written through a
  reset only while the reset reaches the map block and control's request
  register less than one clock period apart (the ingest chapter, Bad-pixel
  map). The reset tree's recovery timing bounds that skew, but no check
  times it against the map block's clock-to-output and the macro's enable
  setup, and the zero-delay simulations cannot show a skew.

## Building and testing

The test command, which CI runs, is

    $ make -j$(nproc) lint test elab formal coverage mutants

`make lint` runs Verilator with -Wall and slang on the engine's file list.
`make test` builds each unit testbench once per simulator and runs every
seed and case as its own make target, in parallel, with the top-level tests
from one Verilator build, longest first, and `registers` also in the
four-state simulator. A run passes only with exit status zero and a
closing line `N passed, 0 failed`. Where a bench runs the same seed in both
simulators, a target of its own (`test-packetizer-counts`, for example)
fails unless the two closing lines give the same count. `make elab` has
the synthesis tool read the whole design and refuse latches, combinational
loops, undriven or multiply driven nets and reads past the end of an array. `make formal` runs
the SymbiYosys proofs. `make coverage` merges the Verilator data of the same
make and fails below 90% of lines or of branches (`doc/coverage.rst`).
`make mutants` applies each row of `dv/mutants/mutants.tsv`, a table of
deliberate test bugs, to a copy of the tree and runs that row's unit test.
A row survives unless its test fails. At most two survivors may be waived
with a written reason. A row whose waiver begins with "equivalent:" is
counted apart from those and passes only when its equivalence check
(`dv/mutants/equiv/ID.eqy`, the unit against the mutated copy) exits with
status zero in the same run.
The rows over the engine's own wiring (`rtl/top`) each rebuild the
top-level testbench and run seven top-level tests (`test-top-mutants`), so
they run outside CI with `make mutants MUTANT_UNITS=top`.
Outside CI, `make test-top-long`, `make test-top-rate` and `make
test-top-rate192` run the long top-level jobs side by side, one thread
each, from a build of their own, `make synth` and `make synth-lane` synthesize the engine
and the lane, `make pnr` and `make equiv` lay out units and check their
routed netlists (`doc/synthesis.rst`), `make gates` runs the engine netlist
through reset and `make gates-test` runs one top-level test on it.
`.ci/run` ends with its wall time in seconds and `N passed, N failed` over
every run. The tools, their versions and which one runs each step are
listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` for everything seen at the
ports and registers, `algorithm.rst` for the transform, the coded stream,
rate allocation and the LPDDR layout, and one chapter per unit. The software
register header is `include/lmj_regs.h`, and the interface chapter's last
section gives the order in which software sets up the rings, starts a job,
takes its packets and recovers from an abort.
