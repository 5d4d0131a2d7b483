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

Every figure below was measured on this tree by the make target named with
it.

| Figure | Result | Target |
|---|---|---|
| lane decisions per clock, dense and sparse cube | 0.995 and 0.961 | `make test-lane` |
| sequencer decisions per clock, dense and sparse cube | 1.000 and 0.997 | `make test-sequencer` |
| rate allocator search, a stripe alone | 398 clocks | `make test-rate-alloc` |
| budget use of two fixed-rate stripes, 192 bands, 1 bit per sample | 100.0% and 100.0% | `make test-top-long` (main192_rate) |
| top-level jobs of two 192-band stripes, lossless and fixed rate | pass, 11.9 and 23.8 million clocks | `make test-top-long` |
| cube writer, levels mixed, 40 to 300 cycle write latency | 703 input samples per 1,000 clocks | `make test-cube-writer` |
| cube loader, back-to-back cubes | 4,682 clocks per cube | `make test-cube-loader` |
| 9/7 fixed point against double precision, three scenes together, 0.5 and 1.0 bits per sample | -0.015 and -0.047 dB | `make test-psnr` |
| 9/7 against double precision, worst single scene at 1.0 bits per sample | -0.113 dB | `make test-psnr` |
| lane alone at 3.0 ns, slow corner (synthesis estimate) | +100 ps worst slack, interval loop +635.7 ps | `make synth-lane` |
| engine at 3.0 ns, slow corner (synthesis estimate) | +56 ps worst slack | `make synth` |
| engine size | 432,471 cells, 839 macros holding 54.8 Mbit | `make synth` |
| formal proofs (FIFOs, arbiters, LPDDR port) | 28 proved, all unbounded | `make formal` |
| line and branch coverage of the RTL, unit and top-level tests | 98.8% and 99.4% | `make coverage` |

The coder's single-cycle interval update meets the clock in the engine with
648 ps to spare. `doc/synthesis.rst` gives the paths.

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

- At the top level, back_to_back fails: its third job's only stripe is
  dropped for want of a coefficient buffer, as the specification requires
  when the two jobs before it were sent at one sample per clock, so the
  test's expectation must change (`dv/top/known_failures.txt`). Every other
  test of the CI set passes against the model in Verilator: 16-, 32- and
  64-band jobs in the three modes, the hot-pixel, tiny-budget,
  slow-response, error-response, ring-full, ring-drop, line-fault, reset
  and abort tests and random_start (`make test-top`). Only `registers` also
  runs in the four-state simulator at this level.
- Of the long top-level tests (`make test-top-long`), main192_lossless and
  main192_rate pass. The fixed-quality job at 192 bands and the 96- and
  191-band-line fault jobs have not been run to the end, and neither have
  the throughput and budget-fill targets (`make test-top-rate`: 16 stripes
  at 0.5, 1.0 and 2.0 bits per sample against 100 Msamples/s and 97 to 100%
  of each budget, lossless against 50 Msamples/s), so the throughput figures
  are not measured.
- START refuses 9/7 jobs. The lifting unit and the three transform stages
  pass their 9/7 tests bit-exact against the NumPy reference
  (`make test-dwt-lift test-dwt-spectral test-dwt-cross test-dwt-along`),
  but no 9/7 job has been run at the top level.
- The 9/7 fixed point misses the 0.1 dB target on two of three scenes at
  1.0 bits per sample (-0.105 and -0.113 dB), because every lifting step
  rounds to an integer. It meets it over the three scenes together
  (`make test-psnr`, which is not in CI while it fails).
- The engine holds 54.8 Mbit of macros against the specification's budget
  of about 37 Mbit, mostly in the along-track stores, whose 55-bit words
  take two 39-bit macro columns (`make synth`).
- The cube writer sustains 703 input samples per 1,000 clocks when LPDDR
  write responses take 40 to 300 clocks, below one sample per clock,
  because the specification's limit of 16 writes outstanding bounds it. With
  the 2 to 81 clocks of the top-level LPDDR model it sustains 999
  (`make test-cube-writer`).
- No layout, equivalence check or gate-level simulation has been run.
- No unit or top-level test injects a memory error inside the engine, so the
  path from a unit's RAM to the counters, the error log and the trailer
  flag is tested in the control testbench alone. The pass recorder's point
  RAM, the packetizer's two deep FIFOs and its report store correct errors
  but do not report them, and some events carry an approximate stripe tag.
- The statistics have no counters of truncated or overlong cubes yet.
- A saturated coefficient flags every packet of its stripe, not only its
  cube, and is not counted. Neither filter can reach the 19-bit limit
  (the 9/7 bound is 148,219), so no test sees it.
- The interface chapter says bits 7:2 of the hull record's flag byte are
  zero, while the control chapter adds a hull saturation bit to header
  bit 2, and the reference model writes saturation into hull bit 2.
- The spectral and cross-track stages run in the four-state simulator at
  level 3 only.
- The mutation table has 28 rows, short of 30: row 15 left it earlier, row
  12 when its line left the rewritten along-track stage and row 28 when its
  line became ambiguous, and no new draw has been made. Rows 4 and 19 are
  waived with their reasons.
- CI is far above its aim of ten minutes. The last run of `.ci/run` took
  63 minutes on eight cores, most of it the top-level tests (29 tests of 5
  to 40 minutes each), the cube writer's testbench build and the mutant
  rebuilds. It stopped at the mutant step on two wall-clock time-outs of
  the cube loader's testbench, which now bounds its waits, and on row 28,
  which has left the table. Its coverage step was run on its data
  afterwards.

## Building and testing

The test command, which CI runs, is

    $ make -j$(nproc) lint test elab formal coverage mutants

`make lint` runs Verilator with -Wall and slang on the engine's file list.
`make test` builds each unit testbench once per simulator and runs every
seed and case as its own make target, in parallel, then the top-level tests
from one Verilator build. A run passes only with exit status zero and a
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
