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
  uncorrectable errors of ten sources counted, logged and flagged on their
  stripe, and LPDDR error responses flagged on their cube.
- APB4 registers with a job context copied at START, stripe records carried
  with every stripe, statistics and an error log. The register header is
  `include/lmj_regs.h`.

## Measured results

Every figure below was measured on this tree, or on a tree with the same
RTL, by the make target named with it.

| Figure | Result | Target |
|---|---|---|
| sustained input of 16 fixed-rate stripes of 16 bands at 0.5, 1.0 and 2.0 bits per sample, LPDDR reads 40 to 300 cycles, 25% write back-pressure | 101.9 Msamples/s at each rate, no stripe dropped | `make test-top-rate` |
| budget use of each of those 48 fixed-rate stripes | 100.0% in every stripe | `make test-top-rate` |
| budget use of two fixed-rate stripes, 192 bands, 1 bit per sample | 100.0% and 100.0% | `make test-top-long` (main192_rate) |
| top-level jobs of two 192-band stripes, lossless, fixed rate and fixed quality | pass, 11.9, 23.8 and 7.2 million clocks | `make test-top-long` |
| 96 of 192 band-lines missing at the flight rate, filled without a drop | pass, 15.0 million clocks | `make test-top-long` (missing96_192) |
| 9/7 fixed point against double precision, three scenes, 0.5 and 1.0 bits per sample | largest difference 0.028 dB, every scene within 0.1 dB | `make test-psnr` |
| largest 9/7 coefficient (samples tripled), fixed point, any input | 448,051, below the 524,287 limit | `make test-dwt-ref` |
| lane decisions per clock, dense and sparse cube | 0.995 and 0.961 | `make test-lane` |
| sequencer decisions per clock, dense and sparse cube | 1.000 and 0.997 | `make test-sequencer` |
| rate allocator search, a stripe alone | 398 clocks | `make test-rate-alloc` |
| cube writer, levels mixed, 40 to 300 cycle write latency | 703 input samples per 1,000 clocks | `make test-cube-writer` |
| cube loader, back-to-back cubes | 4,682 clocks per cube | `make test-cube-loader` |
| lane alone at 3.0 ns, slow corner (synthesis estimate) | +104 ps worst slack, interval loop +519.7 ps | `make synth-lane` |
| lifting steps and scaling alone at 3.0 ns (synthesis estimate) | +28, +17 and +1 ps | `make synth-lift` |
| engine at 3.0 ns, slow corner (synthesis estimate) | +85 ps worst slack | `make synth` |
| engine size | 432,238 cells, 839 macros holding 54.8 Mbit | `make synth` |
| formal proofs (FIFOs, arbiters, LPDDR port) | 28 proved, all unbounded | `make formal` |
| mutation table, 30 deliberate one-line faults (15 control, 15 data) | 28 killed, 2 waived with reasons | `make mutants` |
| line and branch coverage of the RTL, unit and top-level tests | 98.9% and 99.5% | `make coverage` |

The coder's single-cycle interval update meets the clock in the engine with
523 ps to spare. `doc/synthesis.rst` gives the paths.

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

- The lossless throughput target (50 Msamples/s, `make test-top-rate`,
  rate_lossless) is not measured. Its runs were stopped before the end,
  the longest after 9 of 16 stripes taken at 51.9 Msamples/s with no drop.
- Of the long top-level tests (`make test-top-long`), main192_lossless,
  main192_rate, quality192_middle and missing96_192 pass. main192_97_rate
  passed on the 9/7 arithmetic before the samples were tripled and has not
  been run to the end since. quality192_97 and missing191_192 have not been
  run to the end.
- The engine holds 54.8 Mbit of macros against the specification's budget
  of about 37 Mbit, mostly in the along-track stores, whose 55-bit words
  take two 39-bit macro columns (`make synth`).
- The cube writer sustains 703 input samples per 1,000 clocks when LPDDR
  write responses take 40 to 300 clocks, below one sample per clock,
  because the specification's limit of 16 writes outstanding bounds it. With
  the 2 to 81 clocks of the top-level LPDDR model it sustains 999
  (`make test-cube-writer`).
- In `make synth-lane` the lane's latest path, from the pass recorder's
  point register into its slope comparison, has -224 ps when the netlist is
  timed as written without buffering, against +104 ps in the synthesis
  estimate, so the layout must buffer it well or the path must be split.
- No layout, equivalence check or gate-level simulation has been run.
- Memory errors are injected at the top level only in the level-1
  along-track line stores, the lanes' leaf stores and significant-pixel
  lists. The octree, set queues, spectral stores, cube writer rows, loader
  staging, ingest FIFO and the level-2 and level-3 line stores are injected
  in their units' own testbenches or not at all. The LPDDR model answers
  errors with SLVERR only, so DECERR is not tested.
- An uncorrectable error in the packetizer's read buffer is counted and
  logged without a stripe tag, so no packet is flagged and the packet goes
  out with a CRC over the corrupted word. One in its packet buffer is also
  untagged, and the packet then fails its own CRC in the ring.
- Two flipped data bits in a stored pass recorder point make the recorder's
  assertion on rising lengths fire in simulation, so the recorder tests flip
  check bits only and the hardware's behaviour with points out of order is
  not tested.
- STAT_TRUNCATED, STAT_OVERLONG and STAT_SATURATED are checked in the
  control testbench only. A saturated coefficient, which neither filter can
  produce, flags every packet of its stripe, not only its cube.
- flush_cut reaches a cut inside a cube's flush only at a cube cap of one
  share. At the default cap every final pass falls below the threshold, and
  only two-byte flushes cut after their first byte were found.
- The rate tests measure the sensor's offered rate with no stripe dropped,
  so they show the target is met but not the margin. back_to_back's drop
  depends on the lanes being slower than the sensor, so a much faster lane
  would make it fail.
- The specification does not say whether IRQ_STATUS bit 1 is set when a job
  ends with a dropped last stripe, and back_to_back does not check it.
- The spectral and cross-track stages run in the four-state simulator at
  level 3 only. The four-state simulator prints "unique case: no item
  matches" for the lane coder's and stream writer's case statements at the
  start of each run, which was not traced to its cause.
- The packetizer testbench runs seven more checks with seed 3 in the
  four-state simulator than in Verilator (1,376 against 1,369), which
  points to an ordering dependence in the testbench.
- CI is above its aim of half an hour with coverage, formal and mutants.
  The last run of `.ci/run` took 43 minutes on eight cores and passed every
  step (lint, elab, 28 proofs, every unit test in both simulators, 41
  top-level tests in Verilator and `registers` in the four-state simulator,
  coverage, and 30 mutants), most of it the top-level tests and the mutant
  rebuilds.

## Building and testing

The test command, which CI runs, is

    $ make -j$(nproc) lint test elab formal coverage mutants

`make lint` runs Verilator with -Wall and slang on the engine's file list.
`make test` builds each unit testbench once per simulator and runs every
seed and case as its own make target, in parallel, with the top-level tests
from one Verilator build, longest first, and `registers` also in the
four-state simulator. A run passes only with exit status zero and a
closing line `N passed, 0 failed`. `make elab` has the synthesis tool read
the whole design and refuse latches, combinational loops, undriven or
multiply driven nets and reads past the end of an array. `make formal` runs
the SymbiYosys proofs. `make coverage` merges the Verilator data of the same
make and fails below 90% of lines or of branches (`doc/coverage.rst`).
`make mutants` applies each row of `dv/mutants/mutants.tsv`, a table of
deliberate test bugs, to a copy of the tree and runs that row's unit test.
`.ci/run` ends with `N passed, N failed` over every run. The tools, their
versions and which one runs each step are listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` for everything seen at the
ports and registers, `algorithm.rst` for the transform, the coded stream,
rate allocation and the LPDDR layout, and one chapter per unit. The software
register header is `include/lmj_regs.h`.
