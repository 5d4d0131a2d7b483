# Lumajang-HSC

Lumajang-HSC is a compression engine for pushbroom imaging-spectrometer data,
written in SystemVerilog for ASAP7 at 333 MHz. It takes 14-bit samples of a
512-pixel strip with 16 to 256 bands, applies a three-level 3D 5/3 wavelet
transform, codes 32x32x16 cubes by set partitioning and adaptive arithmetic
coding on four lanes, and writes CRC-protected cube packets into a ring in
mass memory.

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
                                                                                 |                |
                                                             rate allocator <----+ hull points    |
                                                                    v                             |
                          packetizer (cube cut, header, trailer, CRC-32) <------------------------+
                   |
                   v
   mass memory AXI4 master -> data ring and descriptor ring
control: APB4 registers, job start and abort, stripe records, dispatch, statistics, interrupt
```

## Features

- AXI4-Stream sensor input in band-interleaved-by-line order, 16 to 256
  bands set per job, with line and band checks, fill and flags, an
  IDLE_TIMEOUT fill of an unfinished line, a 16,384-sample input FIFO, and
  stripe drops with a logged reason.
- Three-level 5/3 integer lifting: spectral across each 16-band segment,
  cross-track across the whole 512-pixel line, along-track across 32-line
  stripes, symmetric extension at every edge, line stores that need one RAM
  access per clock, each stage checked bit-exact against a NumPy reference.
- Cube writer (20-bit sign-magnitude, LPDDR cube layout, four AXI IDs) and
  an LPDDR port with four clients and 16 reads and 16 writes outstanding.
- Cube loader with a credit-based staging buffer and an octree sweep, and
  four coder lanes: set-partition sequencer in the order of the reference
  document, adaptive binary arithmetic coder with a fixed 48-state table,
  pass recorder with the convex hull, and a stream writer that never leaves
  its slot. Each lane's output is bit-exact with the C++ model.
- A rate allocator that finds one slope threshold per fixed-rate stripe from
  the lanes' hull points, in two histograms by stripe parity, and a
  packetizer that cuts every cube from its hull record and grants the
  leftover in cube order. Packets with header, trailer and CRC-32, a data
  ring and a descriptor ring with producer and consumer pointers, and an
  interrupt.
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
| lane alone at 3.0 ns, slow corner (synthesis estimate) | +96 ps worst slack, interval loop +597.6 ps | `make synth-lane` |
| lane size | 36,193 cells, 10,339 registers, 3.32 Mbit of macros | `make synth-lane` |
| engine at 3.0 ns, slow corner (synthesis estimate) | -4 ps worst slack (packetizer CRC input) | `make synth` |
| engine size | 308,199 cells, 34.1 Mbit of macros | `make synth` |
| cube writer, levels mixed, 40 to 300 cycle write latency | 703 input samples per 1,000 clocks | `make test-cube-writer` |
| cube loader, back-to-back cubes | 4,682 clocks per cube | `make test-cube-loader` |
| rate allocator search latency, stripe sent alone | 398 clocks | `make test-rate-alloc` |
| formal proofs (FIFOs, arbiters, LPDDR port) | 28 proved, all unbounded | `make formal` |
| line and branch coverage (last full run, see known issues) | 94.6% and 90.8% in total | `make coverage` |

The worst path of the lane runs from the pass recorder into the slope
comparator. The coder's single-cycle interval update meets the clock.

## Known issues

Each line is a missed target, a failing test or a feature not yet built.

- Before the rate allocator, 16-band jobs of two stripes passed against the
  model in lossless and fixed-rate mode (`main16_lossless`, `main16_rate`),
  and so did the hot-pixel, tiny-budget, reset, slow-response,
  payload-error, ring-full and line-fault tests. With the allocator,
  `registers`, `main16_lossless`, `main16_rate`, `tiny_budget`, `hot_pixel`,
  `reset`, `slow_response`, `ring_full`, `short_line`, `long_line` and
  `missing_bands` have been rerun, and they pass. Jobs with more than one
  segment (32 and 64 bands) failed because the level-2 stage saw level-1
  band numbers. That is fixed in the along-track stage and its own test, but
  not yet rerun at the top level, so `zero_region` and `back_to_back` stay
  in `dv/top/known_failures.txt` with `descriptor_error` and
  `random_start`. The result of `random_start` is not known yet.
  `descriptor_error` fails on seed 1 at a single check: STATUS never reads
  idle after the descriptor error, which is awaited before any ABORT. Its
  cause has not been analysed. The 192-band jobs (`make test-top-long`)
  have not been run.
- Write bursts ending on the wrong beat (F-3) and a lock-up at one sample
  per clock (F-4) were seen at the top level. The passing runs above include
  the cube writer's fix for runs split at a 4 KB page, and neither fault was
  seen in them, but the 192-band jobs have not been run on this tree.
- The cube writer sustains 703 input samples per 1,000 clocks with 40 to
  300 cycle write latency, below the one sample per clock that every stage
  must sustain, because the specification's limit of 16 writes outstanding
  bounds it (`make test-cube-writer`).
- The engine misses 3.0 ns by 4 ps in synthesis, on the packetizer's path
  into the CRC (`make synth`). No layout, equivalence check or gate-level
  simulation has been run.
- The throughput targets (100 Msamples/s at 0.5, 1.0 and 2.0 bits per
  sample over 16 stripes, lossless at 50 Msamples/s) are not measured,
  because the top-level tests do not pass.
- `payload_error` fails with the rate allocator. The test places the write
  error at five equal shares into the data ring to hit the first word of
  packet 5, but allocated packets differ in length, so the error lands
  inside packet 4 (at byte 1,792 of 2,048), which the testbench then
  compares against the model and finds corrupted, and packet 5 carries no
  error bit.
- The 97 to 100% budget fill is measured at the top level on two 16-band
  stripes only (`main16_rate` in `make test-top`, 100.0% for each). Fixed-rate
  jobs of 192 bands have not been run with the rate allocator.
- START refuses a 9/7 job. The lifting unit and the spectral and
  cross-track stages carry the 9/7 filter and pass their 9/7 tests
  (`make test-dwt-lift test-dwt-spectral test-dwt-cross`). The
  along-track stage does not yet.
- SECDED is not built. The RAM wrappers' ECC outputs are tied low and the
  ECC counters stay at zero.
- Fixed-quality mode is coded by the lanes and tested in the sequencer's
  testbench only.
- The mutation table has 30 rows, but `make mutants` is not in CI: its first
  run did not finish within this session, so no kill is claimed.
- `make coverage` is not in CI. Its last run used partly stale data, and the
  transform unit reached 98.8% of lines and 99.0% of branches only in a run
  with the spectral testbench's coverage switched on afterwards.
- The reference model leaves the header's fill and overlong flags clear, so
  the top-level testbench masks them.

## Building and testing

The test command, which CI runs, is

    $ make -j4 lint test elab formal

`make lint` runs Verilator with -Wall and slang on the engine's file list,
`make test` runs every unit testbench and the top-level testbench in
Verilator and in the team's simulator, and `make elab` has the synthesis tool
read the whole design and refuse latches, combinational loops and undriven or
multiply driven nets, and `make formal` runs the SymbiYosys proofs. The tools, their versions and which one runs each step
are listed in `tools/README.rst`.

The specification is in `doc/`: `interface.rst` for everything seen at the
ports and registers, `algorithm.rst` for the transform, the coded stream and
the LPDDR layout, and one chapter per unit. The software register header is
`include/lmj_regs.h`.
