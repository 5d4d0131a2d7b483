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
  stripe or packet, and LPDDR error responses (SLVERR or DECERR) flagged on
  their cube. The along-track stores keep eight 21-bit values a word and the
  sequencer's queues two entries a word, so the macros fit the
  specification's SRAM budget.
- APB4 registers with a job context copied at START, stripe records carried
  with every stripe, statistics and an error log. The register header is
  `include/lmj_regs.h`.

## Measured results

The figures in the first table were measured on this tree, or on a tree
with the same RTL, by the make target named with each.

| Figure | Result | Target |
|---|---|---|
| lane decisions per clock, dense and sparse cube | 0.996 and 0.964 | `make test-lane` |
| sequencer decisions per clock, dense and sparse cube | 1.000 and 0.997 | `make test-sequencer` |
| rate allocator search, a stripe alone | 398 clocks | `make test-rate-alloc` |
| cube writer, levels mixed, 40 to 300 cycle write latency | 703 input samples per 1,000 clocks | `make test-cube-writer` |
| cube loader, back-to-back cubes | 4,682 clocks per cube | `make test-cube-loader` |
| 9/7 fixed point against double precision, three scenes, 0.5 and 1.0 bits per sample | largest difference 0.028 dB, every scene within 0.1 dB | `make test-psnr` |
| largest 9/7 coefficient (samples tripled), fixed point, any input | 448,051, below the 524,287 limit | `make test-dwt-ref` |
| lossless stripes reconstructed sample by sample at the top level | every stripe published whole and unflagged, 262,144 samples per 16-band stripe | lossless tests of `make test` |
| engine at 3.0 ns, slow corner (synthesis estimate) | -95 ps, missed (CRC state loop of the packet writer) | `make synth` |
| engine size | 455,098 cells, 578 macros holding 34.5 Mbit | `make synth` |
| macro bits by group against the specification's budget | along-track 24.5 of 28.4, lanes 8.7 of 7.7, other 1.3 of 0.5, total 34.5 of 37 Mbit | `make synth` |
| lane alone at 3.0 ns (synthesis estimate) | 0 ps worst slack, interval loop +629.2 ps | `make synth-lane` |
| formal proofs | 54 proved: 27 of the FIFOs, arbiters and LPDDR port (unbounded), SECDED at 26 widths (bounded at depth 1, with no state), 5/3 lifting with its inverse (unbounded) | `make formal` |
| formal proof of the CRC-32 unit against a bit-serial reference | undecided within 900 s | `make formal-crc32` |
| mutation table, 56 deliberate one-line faults (30 drawn first, 27 later over the lifting, SECDED, rate allocator, CRC-32 and ingest timeout, less one whose line is gone) | 28 rows run on this tree when work stopped: 24 killed, row 57 proved equivalent by its own check, rows 4 and 19 waived with reasons, row 58 a listed survivor; the other 28 had not ended | `make mutants` |
| line and branch coverage of the RTL, unit and top-level tests | not measured on this tree (98.9% and 99.5% on the tree before) | `make coverage` |

The figures below were measured on the RTL as it stood before the along-track
stores were packed, the pass recorder's slope test was split, the
packetizer's CRC moved behind its packet buffer and the spectral and
cross-track stages shared their position counters. They have not been
measured again on this tree.

| Figure | Result | Target |
|---|---|---|
| sustained input of 16 fixed-rate stripes of 16 bands at 0.5, 1.0 and 2.0 bits per sample, LPDDR reads 40 to 300 cycles, 25% write back-pressure | 101.9 Msamples/s at each rate, no stripe dropped | `make test-top-rate` |
| budget use of each of those 48 fixed-rate stripes | 100.0% in every stripe | `make test-top-rate` |
| fixed rate at 1.0 bit per sample, 192 bands, same LPDDR conditions (rate192_fixed_one) | stopped after 25.3 million clocks: 2 of 16 stripes coded and published, no drop, at 101.9 Msamples/s offered | `make test-top-rate192` |
| budget use of two fixed-rate stripes, 192 bands, 1 bit per sample | 100.0% and 100.0% | `make test-top-long` (main192_rate) |
| top-level jobs of two 192-band stripes, lossless, fixed rate and fixed quality | pass, 11.9, 23.8 and 7.2 million clocks | `make test-top-long` |
| 96 of 192 band-lines missing at the flight rate, filled without a drop | pass, 15.0 million clocks | `make test-top-long` (missing96_192) |
| layout of ingest, LPDDR port, cube loader, cube writer, rate allocator and the three level-3 transform stages at 3.0 ns, WC and BC | every net routed, no router DRC violation, worst setup +378.7 ps and hold +14.3 ps (`doc/synthesis.rst`) | `make pnr` |
| routed netlists of those eight units against their RTL | equivalent, exit status 0 for each | `make equiv` |
| engine netlist from unknown state through reset | every valid, ready and interrupt output known after reset, 2,614 checks | `make gates` |

The coder's single-cycle interval update meets the clock in the engine with
598.6 ps to spare on the netlist as written. `doc/synthesis.rst` gives the
paths and the layout figures of each unit.

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

- The engine misses 3.0 ns by 95 ps in the synthesis estimate (`make
  synth`), on the CRC state loop of the packet writer (-461.6 ps on the
  netlist as written). Registering the CRC input took the miss from 157 ps
  to 95 ps, and an earlier attempt to split the loop made it worse.
- In `make synth-lane` the lane meets the estimate with 0 ps to spare, and
  its latest path, from the sequencer's output FIFO into the coder's first
  stage, has -502.6 ps on the netlist as written. The slope unit's
  subtraction into `right_run_q` has -150.0 ps as written.
- The lossless throughput target (50 Msamples/s, rate_lossless of `make
  test-top-rate`) has not been measured to the end. After two earlier runs
  the best figure is 51.9 Msamples/s taken with no drop over 9 of 16
  stripes. A third run, on a shared and loaded machine, was stopped before its
  first stripe was done.
- The 192-band runs of `make test-top-rate192` have not been run to the end.
  rate192_fixed_one was stopped after 2 of its 16 stripes, and
  rate192_lossless, rate192_fixed_half and rate192_fixed_two were not
  started. At the single-threaded speeds seen here (about 1,700 clocks per
  second on a loaded machine) a 16-stripe 192-band job of about 170 million
  clocks takes more than a day.
- Of the long top-level tests (`make test-top-long`), main192_lossless,
  main192_rate, quality192_middle and missing96_192 passed on earlier RTL.
  main192_97_rate, quality192_97 and missing191_192 have not been run to the
  end, and none of the long tests has been run on this tree.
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
  the 2 to 81 clocks of the top-level LPDDR model it sustains 999
  (`make test-cube-writer`).
- Only the eight units above have been laid out, from the RTL before this
  tree's changes. The lanes, the level-1 and level-2 transform stages,
  control and the packetizer have not been laid out, and no layout or
  equivalence check has been run on this tree. main16_lossless on the gate
  netlist (`make gates-top`) was stopped after 200,000 clocks at 39 clocks
  per second.
- The CRC-32 proof (`make formal-crc32`) is not decided within the 900 s
  time-out, so it is not in `make formal`. The CRC unit's bench compares it
  with a byte-serial reference in simulation only.
- Mutant 58 (reset value of the CRC unit's short-word flag) survives. The
  flag is loaded again in the first clock after reset, before the word-valid
  flag can rise, so the fault cannot reach an output, but no equivalence
  check proved it. It is listed in `dv/mutants/known_survivors.txt`, which
  `make mutants` reports without failing. The wiring of the engine has no
  mutation rows, because each would rebuild the top-level testbench.
- The CRC unit's bench runs a few more checks in the four-state simulator
  than in Verilator (2,754 against 2,748 with seed 1), which points to an
  ordering dependence between its mid-packet reset and its stimulus.
- When the two bus words of one packetizer buffer word go to two packets,
  both packets are flagged but only the first one's stripe is logged. A
  pass recorder point corrupted after its last check read and before the
  read that sends it goes out as read, with the cube flagged only.
- The top-level memory test of the pass recorder flips check bits only, so
  the hull cut at a bad point is tested in the lane bench alone. The single
  and double flips of a memory test hit every word of the memory, and the
  octree and staging tests accept an error log without a stripe.
- The error tests of `tb_tests_errors.svh` compare the samples of every
  lossless stripe they publish but do not check the number of stripes
  compared.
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
- back_to_back fails: IRQ_STATUS bit 1 is not set when its third job ends
  with its only stripe dropped for want of a coefficient buffer (reason 1),
  which the interface chapter requires. The control testbench covers the
  rule for a last stripe dropped with a tag, and the untagged drop of this
  test is not yet built. It is listed in `dv/top/known_failures.txt`.
- CI is above its aim of half an hour, and the run of `.ci/run` on this
  tree had not ended when work stopped. In that run lint, elab, every unit
  test in both simulators and 46 proofs passed, and 41 of the 60 top-level
  tests had ended, all passing but back_to_back (above). Its mutant step
  failed because the mutant copies lacked the layout folder that the
  Makefile includes. That is fixed, and the mutant rows rerun after the fix
  are counted in the table above. The SECDED proofs of the eight widths
  added afterwards were run on their own and pass.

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
A row survives unless its test fails. At most two survivors may be waived
with a written reason. A row whose waiver begins with "equivalent:" is
counted apart from those and passes only when its equivalence check
(`dv/mutants/equiv/ID.eqy`, the unit against the mutated copy) exits with
status zero in the same run.
The rows over the engine's own wiring (`rtl/top`) each rebuild the
top-level testbench and run six top-level tests (`test-top-mutants`), so
they run outside CI with `make mutants MUTANT_UNITS=top`.
Outside CI, `make test-top-long`, `make test-top-rate` and `make
test-top-rate192` run the long top-level jobs from a build of their own on
several threads, `make synth` and `make synth-lane` synthesize the engine
and the lane, `make pnr` and `make equiv` lay out units and check their
routed netlists (`doc/synthesis.rst`), `make gates` runs the engine netlist
through reset and `make gates-test` runs one top-level test on it.
`.ci/run` ends with `N passed, N failed` over every run. The tools, their
versions and which one runs each step are listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` for everything seen at the
ports and registers, `algorithm.rst` for the transform, the coded stream,
rate allocation and the LPDDR layout, and one chapter per unit. The software
register header is `include/lmj_regs.h`.
