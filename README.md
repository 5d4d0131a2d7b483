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
- APB4 registers with a job context copied at START, stripe records carried
  with every stripe, statistics and an error log. The register header is
  `include/lmj_regs.h`.

## Measured results

The figures in the first table were measured on this tree, by the make
target named with each (the unit benches, proofs, mutants and coverage in
CI, synthesis and `make gates` outside it). Synthesis and `make gates` ran
on the RTL of commit 3b55ac9, before control's rule that logs an LPDDR
error report only after an error response, which adds one register.

| Figure | Result | Target |
|---|---|---|
| lane decisions per clock, dense and sparse cube | 0.996 and 0.966, with no idle clock in steady state | `make test-lane` |
| sequencer decisions per clock, dense and sparse cube | 1.000 and 0.997, with no idle clock in steady state (seeds 1 to 3) | `make test-sequencer` |
| cube writer, levels mixed, 40 to 300 cycle write latency | 703 input samples per 1,000 clocks | `make test-cube-writer` |
| cube loader, back-to-back cubes | 4,682 clocks per cube | `make test-cube-loader` |
| 9/7 fixed point against double precision, three scenes, 0.5 and 1.0 bits per sample | largest difference 0.028 dB, every scene within 0.1 dB | `make test-psnr` |
| largest 9/7 coefficient (samples tripled), fixed point | bound 448,051 for any input, below the 524,287 limit; 439,932 reached by the worst-case input | `make test-dwt-ref` |
| rate allocator search, a stripe alone | 398 clocks | `make test-rate-alloc` |
| lossless stripes reconstructed sample by sample at the top level | every stripe published whole and unflagged, 262,144 samples per 16-band stripe | lossless tests of `make test` |
| engine at 3.0 ns, slow corner (synthesis estimate) | +46 ps, met | `make synth` |
| engine size | 459,843 cells, 578 macros holding 34.5 Mbit | `make synth` |
| macro bits by group against the specification's budget | along-track 24.5 of 28.4, lanes 8.7 of 7.7, other 1.3 of 0.5, total 34.5 of 37 Mbit | `make synth` |
| lane alone at 3.0 ns (synthesis estimate) | +9 ps worst slack, interval loop +595.3 ps | `make synth-lane` |
| engine netlist from unknown state through reset | every valid, ready, PREADY, PSLVERR and interrupt output known after reset, 2,815 checks | `make gates` |
| formal proofs | 59 proved: 28 of the FIFOs, arbiters and LPDDR port (unbounded), the error merge with 3 and 6 sources (unbounded, no waiting tag lost), SECDED at 26 widths and the CRC-32 row sets against the bit-serial step (no state, depth 1 covers every input), the CRC-32 unit against its row sets (k-induction, k = 6), 5/3 lifting with its inverse (unbounded) | `make formal` |
| mutation table, 58 deliberate one-line faults (29 rows of the first draws, 29 of the later one over the lifting, SECDED, rate allocator, CRC-32, ingest timeout and the engine's wiring) | 56 rows in CI: 52 killed, rows 57 and 58 proved equivalent by their own checks, rows 4 and 19 waived with reasons; of the two wiring rows run outside CI, row 64 killed in an earlier run of six tests and row 66 killed by the check of the stripe records in the top-level testbench | `make mutants`, `make mutants MUTANT_UNITS=top` |
| line and branch coverage of the RTL, unit and top-level tests | 98.2% of lines and 99.0% of branches (shared infrastructure, `rtl/common` and `rtl/top`, 83.8% of lines) | `make coverage` |

The figures below were measured on earlier RTL and have not been measured
again on this tree. The layouts of every unit but two are of the RTL at
commit f29e4bf, and the gate-level top-level test of RTL older
than that. The ingest and cube loader layouts were run
after their own changes of this tree but before the stripe record carried
the job's layout and before the shared error merge went into the loader.
Since commit f29e4bf the RTL of ingest, the cube loader, the cube writer's
row collector, the rate allocator, control, the packetizer, the sequencer's
fetcher, the stream writer, the error merge, the package and the engine top
have changed.

| Figure | Result | Target |
|---|---|---|
| layout of every engine unit (ingest, LPDDR port, cube loader, cube writer, rate allocator, lane, stream arbiter, control, packetizer) and of the spectral, cross-track and along-track stages of all three levels, level-1 along-track at 32 bands, at 3.0 ns, WC and BC | 18 layouts, every net routed, no router DRC violation, worst setup +152.2 ps (lane, WC) and worst hold +9.6 ps (stream arbiter, BC) | `make pnr` |
| routed netlists of those 18 layouts against their RTL | equivalent, exit status 0 for each | `make equiv` |
| one top-level test on the engine netlist, four-state from unknown values | hot_pixel, 1011 passed, 0 failed, 345,241 clocks, every one of the 262,144 samples equal to the sensor's | `make gates-test` |

The top-level runs below were measured at commit c8a5870, which carries the
coder's decision register, from the build of `make test-top-rate` (one
thread, -O2), one run to a core. The LPDDR model answers reads in 40 to 300
clocks and accepts writes in 75% of clocks in the rate runs. The sensor
offers 101.9 Msamples/s (305 beats per 1,000 clocks) in fixed-rate runs and
51.9 in lossless runs, and an assertion fails the run if it is ever
stalled. The later commits change memory error handling, the statistics counters,
the packetizer's error log and reader (one more clock per cube), the
loader's abort, the sequencer's queue scan and the stripe records, and these
runs were not repeated after them.

| Figure | Result | Target |
|---|---|---|
| fixed rate, 16 stripes of 16 bands at 0.5, 1.0 and 2.0 bits per sample | 101.9 Msamples/s sustained at each rate (100.9, 100.3 and 99.3 end to end), no stripe dropped | `make test-top-rate` |
| budget use of those 48 fixed-rate stripes | 100.0% in every stripe | `make test-top-rate` |
| lossless, 16 stripes of 16 bands (rate_lossless) | 51.9 Msamples/s sustained (51.1 end to end), no stripe dropped, all 4,194,304 samples rebuilt exactly | `make test-top-rate` |
| fixed rate at 1.0 bit per sample, 4 stripes of 192 bands (rate192_fixed_one) | 101.9 Msamples/s sustained (96.1 end to end), no stripe dropped, 100.0% of the budget in each of the 4 stripes | `make test-top-rate192` |
| lossless, 2 stripes of 192 bands (rate192_lossless) | 52.0 Msamples/s sustained (46.8 end to end), no stripe dropped, all 6,291,456 samples rebuilt exactly | `make test-top-rate192` |
| fixed rate at 0.5 and 2.0 bits per sample, 2 stripes of 192 bands each (rate192_fixed_half, rate192_fixed_two) | 101.9 Msamples/s sustained (95.5 and 85.8 end to end), no stripe dropped, 100.0% of the budget in each stripe | `make test-top-rate192` |
| long top-level jobs of 2 stripes of 192 bands: lossless (main192_lossless), 5/3 and 9/7 fixed rate at the flight rate (main192_rate, main192_97_rate), fixed quality (quality192_middle) | pass in 11.9, 23.8, 23.7 and 7.2 million clocks, 100.0% of the budget in every fixed-rate stripe | `make test-top-long` |
| 96 of 192 band-lines missing at the flight rate (missing96_192), and a line with 191 of 192 missing (missing191_192) | pass in 15.0 and 25.4 million clocks | `make test-top-long` |

The 16-stripe figures are at 16 bands. The 192-band rate runs are cut to 4
stripes at 1.0 bit per sample and to 2 stripes otherwise, so that each ends
in under 75 minutes.

`doc/synthesis.rst` gives the paths, the layout figures of each unit and the
gate-level runs.

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by reading.

- The engine meets 3.0 ns in the synthesis estimate by 46 ps only (`make
  synth`), and the estimate moves with small changes far from its latest
  path (+3 ps on the tree before the stripe records carried the job's
  layout, with the latest path elsewhere). Its latest path, in step 0 of
  the level 2 spectral lifting unit, misses by 77.4 ps on the netlist as
  written, and the lifting stages have been laid out only at earlier RTL.
  With the coder's decision register alone an earlier tree missed by 74
  ps, on a path from the mass memory response port into a statistics
  counter, which control now registers.
- The lane's netlist as written, timed whole, misses the clock by 3,516.5 ps
  on the coder's stop net, which fans out unbuffered from the coder into the
  write data of the sequencer's queue RAMs. The estimate of `make
  synth-lane` does not time that net, and the layout's repair closes it
  (+152.2 ps setup at WC in `make pnr-lane`).
- The engine does not hold one input sample per clock in the 9/7 mix, which
  the architecture asks of the transform so that the sensor's peak rate
  never backs up into ingest. The cube writer holds the transform input in
  about 0.5% of clocks while all 16 writes (the specification's limit) are in
  flight, so a long enough run at one sample per clock overflows the input
  FIFO and a stripe is dropped with reason 2 in the error log, STAT_DROPPED
  and the drop interrupt. The job still ends and the engine goes idle.
  quality192_97 of `make test-top-long` (2 stripes of 192 bands at one
  sample per clock) loses its second stripe this way and then waits for its
  packets until the job timeout (`dv/top/FAILURES.rst`, F-5). The 9/7 runs of
  `make test-cube-writer` (the four listed in `dv/known_failures.txt`) show
  994 input samples per 1,000 clocks and fail as known issues. At the
  specification's 100 Msamples/s no stripe is dropped (main192_97_rate), and
  the same job at up to 96 bands passes at one sample per clock. A user who
  needs the full peak rate must keep runs at one sample per clock below about
  three million samples (2 stripes of 96 bands), so that the backlog stays
  within the input FIFO's 16,384 entries.
- The lanes hold 8.7 Mbit of macros against their line of 7.7 in the
  specification's budget (leaf stores fill 75% of their macro bits, octree
  stores 67%), and the ingest FIFO fills 58% of its macros. The engine's
  total, 34.5 Mbit, is within the budget of about 37.
- The along-track stores keep 21-bit values on the strength of the range
  analysis of the algorithm chapter. An assertion checks every value in
  simulation, and the hardware has no saturation there.
- The cube writer sustains 703 input samples per 1,000 clocks when LPDDR
  write responses take 40 to 300 clocks, below one sample per clock,
  because the specification's limit of 16 writes outstanding bounds it. With
  the 2 to 81 clocks of the top-level LPDDR model it sustains 999 in the 5/3
  order and 994 in the 9/7 order (`make test-cube-writer`).
- The engine is laid out unit by unit, never whole. Its own glue has no
  layout, and the level-1 along-track stage was laid out at 32 bands, not at
  the default 256. The stream arbiter, with 2,092 ports and about 1,500
  cells, is laid out at 5% utilization so that its pins fit the die edge.
- `make gates-test` has not been run on the netlist of this tree, and its
  figure is of earlier RTL. Its copy of the testbench is made on this tree
  and, given the RTL in place of the netlist, runs `registers` in the
  simulator with 307 passed, 0 failed.
- The gate-level top-level test (`make gates-test`) takes about 45 minutes
  and is not part of CI. Tests that flip memory bits reach into the RTL's
  hierarchy and cannot run on the netlist, and the copy of the testbench
  that it runs has no check of the stripe records.
- Row 65 left the mutation table because it does not build, so the second
  draw holds 29 rows. The wiring rows run outside CI.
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
- STAT_TRUNCATED, STAT_OVERLONG and STAT_SATURATED are checked in the
  control testbench only. A saturated coefficient, which neither filter can
  produce, flags every packet of its stripe, not only its cube. The path is
  tested in pieces. The control testbench checks that the stripe record
  takes the flag, and the packetizer testbench checks header bit 2 on every
  packet of a stripe whose record carries it and on no packet of the
  stripes around it. No top-level test makes a saturated stripe.
- The sequencer's idle clocks at the cube start (14) and at each plane
  start (6) have no figure in the specification and are held only by the
  lane's time per cube of 218,000 clocks, which the lane's dense cube meets
  with 189,345.
- A lane that holds a cube when ABORT is written codes it to the end, so
  its stream writes to LPDDR start after the ABORT, and the LPDDR port's
  two-entry address queues can put an address accepted from a unit before
  ABORT on the bus after it. The interface says no new bus transaction is
  issued after ABORT. The drain still ends, because control counts a lane
  busy until its stream writes are answered. Software sees only that the
  drain lasts up to one cube's coding time.
- A job whose last stripe is dropped ends, and sets IRQ_STATUS bit 1, while
  packets of its earlier stripes may still be published. Software should
  keep taking descriptors up to DESC_PROD after bit 1 until STATUS shows the
  engine idle.
- A unit's report of an LPDDR error is logged (reason 3) only after an error
  response has been seen since the last such log, because a cube's load
  error also stands for staging and leaf memory errors, which are logged as
  reason 8. When an error response is counted and its stripe is aborted
  before it is logged, or two units report for one response, a later load
  error from a memory error alone can be logged as reason 3 for its stripe.
  Its packets are flagged either way.
- The top-level LPDDR error tests check the job and stripe in ERROR_LOG, but
  their error hits stripe 0 of the only job, which the earlier RTL also
  logged correctly. The logging of another stripe is shown in the control
  testbench only.
- random_jobs (`make test-top-random`, outside CI, seeds 1 to 10) shrinks
  nearly every job to one stripe of 16 bands to keep its run short, and no
  run of it has dropped a stripe.
- flush_cut reaches a cut inside a cube's flush only at a cube cap of one
  share. At the default cap every final pass falls below the threshold, and
  only two-byte flushes cut after their first byte were found.
- The rate tests measure the sensor's offered rate with no stripe dropped,
  so they show the target is met but not the margin. back_to_back's drop
  depends on the lanes being slower than the sensor, so a much faster lane
  would make it fail.
- CI is above its aim of half an hour: `.ci/run` on a clean clone of commit
  ba4fd53 took 2,624 s (44 minutes) on eight cores, with every step passing
  (2,804,140 passed, 0 failed, 66 top-level tests). The previous tree, with
  62 top-level tests and a smaller packetizer and ingest bench, took 38
  minutes. The top-level tests on eight slots are most of the time.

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
