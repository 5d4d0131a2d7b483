package tb_top_pkg;

  // memories of the harness
  localparam int MemLpddr = 0;
  localparam int MemMass = 1;

  // scene patterns
  localparam int PatternScene = 0;
  localparam int PatternZeroSegment = 1;
  localparam int PatternHotPixel = 2;
  localparam int PatternFlat = 3;

  // job modes as in JOB_MODE
  localparam int JobLossless = 0;
  localparam int JobFixedRate = 1;
  localparam int JobFixedQuality = 2;

  // line faults of the sensor model
  localparam int FaultNone = 0;
  localparam int FaultShort = 1;
  localparam int FaultLong = 2;
  localparam int FaultMissingBands = 3;
  localparam int FaultExtraBands = 4;

  // places in a job where an abort or a reset lands
  localparam int PhaseIngest = 0;
  localparam int PhaseTransform = 1;
  localparam int PhaseCoding = 2;
  localparam int PhasePacketizing = 3;
  localparam int PhaseDescriptor = 4;
  localparam int PhaseLoading = 5;

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegJobBands = 12'h010;
  localparam logic [11:0] RegJobMode = 12'h014;
  localparam logic [11:0] RegJobStripes = 12'h018;
  localparam logic [11:0] RegJobBudget = 12'h01C;
  localparam logic [11:0] RegJobId = 12'h020;
  localparam logic [11:0] RegCoefBase = 12'h024;
  localparam logic [11:0] RegStreamBase = 12'h028;
  localparam logic [11:0] RegSlotBytes = 12'h02C;
  localparam logic [11:0] RegDringBase = 12'h030;
  localparam logic [11:0] RegDringSize = 12'h034;
  localparam logic [11:0] RegDringWr = 12'h038;
  localparam logic [11:0] RegDringRd = 12'h03C;
  localparam logic [11:0] RegDescBase = 12'h040;
  localparam logic [11:0] RegDescCount = 12'h044;
  localparam logic [11:0] RegDescProd = 12'h048;
  localparam logic [11:0] RegDescCons = 12'h04C;
  localparam logic [11:0] RegIrqStatus = 12'h050;
  localparam logic [11:0] RegIrqEnable = 12'h054;
  localparam logic [11:0] RegErrorLog = 12'h058;
  localparam logic [11:0] RegIdleTimeout = 12'h05C;
  localparam logic [11:0] RegStatDiscarded = 12'h060;
  localparam logic [11:0] RegStatFilled = 12'h064;
  localparam logic [11:0] RegStatDropped = 12'h068;
  localparam logic [11:0] RegStatPackets = 12'h06C;
  localparam logic [11:0] RegStatBusErrors = 12'h070;
  localparam logic [11:0] RegStatEccCorrected = 12'h074;
  localparam logic [11:0] RegStatEccUncorrected = 12'h078;
  localparam logic [11:0] RegStatSamples = 12'h07C;
  localparam logic [11:0] RegStatBandLines = 12'h080;
  localparam logic [11:0] RegStatStripes = 12'h084;
  localparam logic [11:0] RegStatCubes = 12'h088;
  localparam logic [11:0] RegStatBytes = 12'h08C;
  localparam logic [11:0] RegStatLpddrErrors = 12'h090;
  localparam logic [11:0] RegStatMassErrors = 12'h094;
  localparam logic [11:0] RegStatTruncated = 12'h098;
  localparam logic [11:0] RegStatOverlong = 12'h09C;
  localparam logic [11:0] RegStatSaturated = 12'h0A0;
  localparam logic [11:0] RegStatReplaced = 12'h0A4;
  localparam logic [11:0] RegBadpixIndex = 12'h0A8;
  localparam logic [11:0] RegBadpixData = 12'h0AC;
  localparam logic [11:0] RegCubePriority = 12'h0B0;
  localparam int PriorityRegs = 16;

  // status and interrupt bits
  localparam int StatusActive = 0;
  localparam int StatusIngestIdle = 1;
  localparam int StatusEngineIdle = 2;
  localparam int StatusRefused = 3;
  localparam int StatusError = 4;
  localparam int IrqDescriptor = 0;
  localparam int IrqJobDone = 1;
  localparam int IrqJobError = 2;
  localparam int IrqDropped = 3;
  localparam int IrqEcc = 4;
  localparam int IrqRefused = 5;
  localparam int JobModeBadpix = 24;

  // error log reasons
  localparam int ReasonNoBuffer = 1;
  localparam int ReasonOverflow = 2;
  localparam int ReasonMassPacket = 4;
  localparam int ReasonMassDescriptor = 5;
  localparam int ReasonRefused = 6;
  localparam int ReasonAborted = 7;
  localparam int ReasonLossless97 = 9;
  localparam int ReasonRingShort = 10;

  import "DPI-C" function void tb_mem_write(
    input int memory,
    input int unsigned address,
    input bit [127:0] data,
    input bit [15:0] strobe,
    input int burst
  );
  import "DPI-C" function void tb_mem_read(
    input int memory,
    input int unsigned address,
    output bit [127:0] data
  );
  import "DPI-C" function int tb_burst_open(
    input int memory,
    input int unsigned address,
    input int unsigned bytes
  );
  import "DPI-C" function void tb_burst_data_done(input int burst);
  import "DPI-C" function void tb_burst_close(input int burst);
  import "DPI-C" function int tb_read_hazard(
    input int memory,
    input int unsigned address,
    input int unsigned bytes
  );
  import "DPI-C" function void tb_mem_reset(input int memory);
  import "DPI-C" function void tb_mem_clear(input int memory);
  import "DPI-C" function int unsigned tb_mem_word(
    input int memory,
    input int unsigned address
  );
  import "DPI-C" function int tb_job_prepare(
    input int slot,
    input int seed,
    input int pattern,
    input int bands,
    input int stripes,
    input int mode,
    input int quality,
    input int cap,
    input int budget,
    input int job_id,
    input int slot_bytes
  );
  import "DPI-C" function void tb_job_filter(input int filter);
  import "DPI-C" function void tb_decode_report(input int slot);
  import "DPI-C" function void tb_fault(
    input int kind,
    input int line,
    input int band,
    input int length
  );
  import "DPI-C" function int unsigned tb_stripe_flags(
    input int job_id,
    input int stripe
  );
  import "DPI-C" function int tb_stripe_saturated(
    input int job_id,
    input int stripe
  );
  import "DPI-C" function int tb_sample(
    input int slot,
    input int line,
    input int band,
    input int pixel
  );
  import "DPI-C" function int tb_consume(
    input int unsigned desc_base,
    input int unsigned desc_count,
    input int unsigned desc_index,
    input int unsigned dring_base,
    input int unsigned dring_size,
    input int expect_error
  );
  import "DPI-C" function int tb_missing(
    input int job_id,
    input int report
  );
  import "DPI-C" function void tb_budget_report(
    input int job_id,
    input int check_fill
  );
  import "DPI-C" function int tb_stripe_published(
    input int job_id,
    input int stripe
  );
  import "DPI-C" function void tb_drop_stripe(
    input int job_id,
    input int stripe
  );
  import "DPI-C" function int tb_job_top_plane(input int job_id);
  import "DPI-C" function int tb_samples_report(
    input int job_id,
    input int whole_stripes
  );
  import "DPI-C" function void tb_samples_summary();
  import "DPI-C" function void tb_corrupt_coefficient(input int cubes);
  import "DPI-C" function int tb_packet_offset(
      input int job_id,
      input int stripe,
      input int cube
  );
  import "DPI-C" function void tb_ring_resync(input int unsigned written);
  import "DPI-C" function void tb_ring_reset();
  import "DPI-C" function int unsigned tb_ring_written();
  import "DPI-C" function void tb_forget_jobs();
  import "DPI-C" function void tb_check(
    input bit condition,
    input string what
  );
  import "DPI-C" function int unsigned tb_passed();
  import "DPI-C" function int unsigned tb_failed();
  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int unsigned tb_random(input int unsigned bound);

  // true with a probability of percent / 100
  function automatic bit chance(input int unsigned percent);
    return tb_random(100) < percent;
  endfunction

endpackage
