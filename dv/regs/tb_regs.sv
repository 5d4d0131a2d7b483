module tb;

  import lmj_pkg::*;
  import lmj_ctrl_pkg::*;

  import "DPI-C" function int unsigned tb_regs_macro(
    input string name,
    output int found
  );
  import "DPI-C" function int tb_regs_unasked();
  import "DPI-C" function int unsigned tb_regs_job_mode(
    input int unsigned mode,
    input int unsigned filter,
    input int unsigned plane,
    input int unsigned cap
  );
  import "DPI-C" function int unsigned tb_regs_badpix(
    input int unsigned band,
    input int unsigned pixel,
    input int which
  );
  import "DPI-C" function int unsigned tb_regs_log_field(
    input int unsigned value,
    input int which
  );
  import "DPI-C" function int unsigned tb_regs_priority(
    input int which,
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int tb_regs_packets(
    input int unsigned engine_id,
    input int unsigned job_id,
    output int passed
  );

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned JobId = 32'hA7;
  localparam int unsigned LogReason = 0;
  localparam int unsigned LogStripe = 1;
  localparam int unsigned LogJob = 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  // device under test
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  observed_t observed;
  irq_t irq_set;
  regs_t regs;
  irq_t irq_status;
  logic start;
  logic abort;
  map_req_t map_req;
  map_rsp_t map_rsp = '0;

  lmj_apb_regs #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .observed_i  (observed),
      .irq_set_i   (irq_set),
      .regs_o      (regs),
      .irq_status_o(irq_status),
      .start_o     (start),
      .abort_o     (abort),
      .map_req_o   (map_req),
      .map_rsp_i   (map_rsp)
  );

  // map words written through the bus, answered one clock after the request
  logic [31:0] map_words[MapWords];
  int unsigned map_requests = 0;

  always @(posedge clk_i) begin
    if (map_rsp.done) begin
      map_rsp <= '0;
    end else if (map_req.valid) begin
      map_requests++;
      map_rsp.done <= 1'b1;
      map_rsp.data <= map_req.write ? '0 : map_words[map_req.index];
      if (map_req.write) map_words[map_req.index] = map_req.data;
    end
  end

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  function automatic logic [31:0] macro(input string name);
    int found;
    logic [31:0] value;
    value = tb_regs_macro(name, found);
    check(found != 0, {"header macro ", name, " in the table"});
    return value;
  endfunction

  function automatic void expect_macro(input string name, input logic [31:0] want);
    logic [31:0] value;
    value = macro(name);
    check(value == want, $sformatf("%s is %08x, the RTL has %08x", name, value, want));
  endfunction

  // registers by the width of what they store
  string lpddr_names[3] = '{"LMJ_COEF_BASE", "LMJ_STREAM_BASE", "LMJ_SLOT_BYTES"};
  string ring_names[2] = '{"LMJ_DRING_BASE", "LMJ_DESC_BASE"};
  string full_names[5] = '{
      "LMJ_JOB_BUDGET",
      "LMJ_DRING_SIZE",
      "LMJ_DRING_RD",
      "LMJ_DESC_COUNT",
      "LMJ_IDLE_TIMEOUT"
  };

  // apb master
  int unsigned starts = 0;
  int unsigned aborts = 0;

  always @(posedge clk_i) begin
    if (start) starts++;
    if (abort) aborts++;
  end

  task automatic apb(input bit write, input logic [11:0] address, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error,
                     input logic [3:0] strobe = 4'hF);
    int unsigned waits;
    apb_req.paddr <= address;
    apb_req.pwrite <= write;
    apb_req.pwdata <= wdata;
    apb_req.pstrb <= write ? strobe : 4'h0;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk_i);
    apb_req.penable <= 1'b1;
    @(posedge clk_i);
    waits = 0;
    while (!apb_rsp.pready && waits < 10) begin
      waits++;
      @(posedge clk_i);
    end
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    @(posedge clk_i);
  endtask

  task automatic reg_write(input string name, input logic [31:0] value);
    logic [31:0] address;
    logic [31:0] rdata;
    logic error;
    address = macro(name);
    apb(1'b1, address[11:0], value, rdata, error);
    check(!error, {"write to ", name, " accepted"});
  endtask

  task automatic expect_read(input string name, input logic [31:0] want, input string what);
    logic [31:0] address;
    logic [31:0] rdata;
    logic error;
    address = macro(name);
    apb(1'b0, address[11:0], '0, rdata, error);
    check(!error && rdata == want, $sformatf(
          "%s: %s read %08x, expected %08x", name, what, rdata, want));
  endtask

  task automatic expect_write_refused(input string name);
    logic [31:0] address;
    logic [31:0] rdata;
    logic error;
    address = macro(name);
    apb(1'b1, address[11:0], '1, rdata, error);
    check(error, {"write to read-only ", name, " refused"});
  endtask

  // offsets
  task automatic check_offsets();
    expect_macro("LMJ_ID", 32'(AddrId));
    expect_macro("LMJ_VERSION", 32'(AddrVersion));
    expect_macro("LMJ_CTRL", 32'(AddrCtrl));
    expect_macro("LMJ_STATUS", 32'(AddrStatus));
    expect_macro("LMJ_JOB_BANDS", 32'(AddrJobBands));
    expect_macro("LMJ_JOB_MODE", 32'(AddrJobMode));
    expect_macro("LMJ_JOB_STRIPES", 32'(AddrJobStripes));
    expect_macro("LMJ_JOB_BUDGET", 32'(AddrJobBudget));
    expect_macro("LMJ_JOB_ID", 32'(AddrJobId));
    expect_macro("LMJ_COEF_BASE", 32'(AddrCoefBase));
    expect_macro("LMJ_STREAM_BASE", 32'(AddrStreamBase));
    expect_macro("LMJ_SLOT_BYTES", 32'(AddrSlotBytes));
    expect_macro("LMJ_DRING_BASE", 32'(AddrDringBase));
    expect_macro("LMJ_DRING_SIZE", 32'(AddrDringSize));
    expect_macro("LMJ_DRING_WR", 32'(AddrDringWr));
    expect_macro("LMJ_DRING_RD", 32'(AddrDringRd));
    expect_macro("LMJ_DESC_BASE", 32'(AddrDescBase));
    expect_macro("LMJ_DESC_COUNT", 32'(AddrDescCount));
    expect_macro("LMJ_DESC_PROD", 32'(AddrDescProd));
    expect_macro("LMJ_DESC_CONS", 32'(AddrDescCons));
    expect_macro("LMJ_IRQ_STATUS", 32'(AddrIrqStatus));
    expect_macro("LMJ_IRQ_ENABLE", 32'(AddrIrqEnable));
    expect_macro("LMJ_ERROR_LOG", 32'(AddrErrorLog));
    expect_macro("LMJ_IDLE_TIMEOUT", 32'(AddrIdleTimeout));
    expect_macro("LMJ_STAT_REPLACED", 32'(AddrStatLast));
    expect_macro("LMJ_BADPIX_INDEX", 32'(AddrBadpixIndex));
    expect_macro("LMJ_BADPIX_DATA", 32'(AddrBadpixData));
  endtask

  // statistics counters, each read at its own offset
  task automatic check_stats();
    string names[Stats];
    int unsigned indices[Stats];
    names = '{
        "LMJ_STAT_DISCARDED",
        "LMJ_STAT_FILLED",
        "LMJ_STAT_DROPPED",
        "LMJ_STAT_PACKETS",
        "LMJ_STAT_BUS_ERRORS",
        "LMJ_STAT_ECC_CORRECTED",
        "LMJ_STAT_ECC_UNCORRECTED",
        "LMJ_STAT_SAMPLES",
        "LMJ_STAT_BAND_LINES",
        "LMJ_STAT_STRIPES",
        "LMJ_STAT_CUBES",
        "LMJ_STAT_BYTES",
        "LMJ_STAT_LPDDR_ERRORS",
        "LMJ_STAT_MASS_ERRORS",
        "LMJ_STAT_TRUNCATED",
        "LMJ_STAT_OVERLONG",
        "LMJ_STAT_SATURATED",
        "LMJ_STAT_REPLACED"
    };
    indices = '{
        StatDiscarded,
        StatFilled,
        StatDropped,
        StatPackets,
        StatBusErrors,
        StatEccCorrected,
        StatEccUncorrected,
        StatSamples,
        StatBandLines,
        StatStripes,
        StatCubes,
        StatBytes,
        StatLpddrErrors,
        StatMassErrors,
        StatTruncated,
        StatOverlong,
        StatSaturated,
        StatReplaced
    };
    for (int unsigned stat = 0; stat < Stats; stat++) begin
      observed.stats[stat] = 32'h5100_0000 + stat;
    end
    foreach (names[index]) begin
      expect_macro(names[index], 32'(AddrStatFirst) + 4 * indices[index]);
      expect_read(names[index], 32'h5100_0000 + indices[index], "counter");
      expect_write_refused(names[index]);
    end
    observed.stats = '0;
  endtask

  // reset values, read through the bus
  task automatic check_resets();
    expect_macro("LMJ_ID_VALUE", Cfg.engine_id);
    expect_macro("LMJ_VERSION_VALUE", Version);
    expect_macro("LMJ_JOB_BANDS_RESET", ResetJobBands);
    expect_macro("LMJ_JOB_MODE_RESET", ResetJobMode);
    expect_macro("LMJ_JOB_STRIPES_RESET", ResetJobStripes);
    expect_macro("LMJ_SLOT_BYTES_RESET", ResetSlotBytes);
    expect_macro("LMJ_DRING_SIZE_RESET", ResetDringSize);
    expect_macro("LMJ_DESC_COUNT_RESET", ResetDescCount);

    expect_read("LMJ_ID", macro("LMJ_ID_VALUE"), "reset");
    expect_read("LMJ_VERSION", macro("LMJ_VERSION_VALUE"), "reset");
    expect_read("LMJ_CTRL", '0, "reset");
    expect_read("LMJ_JOB_BANDS", macro("LMJ_JOB_BANDS_RESET"), "reset");
    expect_read("LMJ_JOB_MODE", macro("LMJ_JOB_MODE_RESET"), "reset");
    expect_read("LMJ_JOB_STRIPES", macro("LMJ_JOB_STRIPES_RESET"), "reset");
    expect_read("LMJ_JOB_BUDGET", '0, "reset");
    expect_read("LMJ_JOB_ID", '0, "reset");
    expect_read("LMJ_COEF_BASE", '0, "reset");
    expect_read("LMJ_STREAM_BASE", '0, "reset");
    expect_read("LMJ_SLOT_BYTES", macro("LMJ_SLOT_BYTES_RESET"), "reset");
    expect_read("LMJ_DRING_BASE", '0, "reset");
    expect_read("LMJ_DRING_SIZE", macro("LMJ_DRING_SIZE_RESET"), "reset");
    expect_read("LMJ_DRING_RD", '0, "reset");
    expect_read("LMJ_DESC_BASE", '0, "reset");
    expect_read("LMJ_DESC_COUNT", macro("LMJ_DESC_COUNT_RESET"), "reset");
    expect_read("LMJ_DESC_CONS", '0, "reset");
    expect_read("LMJ_IRQ_STATUS", '0, "reset");
    expect_read("LMJ_IRQ_ENABLE", '0, "reset");
    expect_read("LMJ_IDLE_TIMEOUT", '0, "reset");
    observed.status.engine_idle = 1'b1;
    expect_read("LMJ_BADPIX_INDEX", '0, "reset");
    observed.status.engine_idle = 1'b0;

    // the idle engine's STATUS comes from control, so only its bits are checked here
    check(macro("LMJ_STATUS_RESET") == (macro("LMJ_STATUS_INGEST_IDLE") | macro(
          "LMJ_STATUS_ENGINE_IDLE")), "LMJ_STATUS_RESET is ingest and engine idle");
  endtask

  // stored bits of each writable register
  task automatic check_masks();
    logic [31:0] job_mode_mask;
    job_mode_mask = macro("LMJ_MODE_MASK") | macro("LMJ_FILTER_MASK") |
        macro("LMJ_QUALITY_PLANE_MASK") | macro("LMJ_CUBE_CAP_MASK") | macro("LMJ_BADPIX_ENABLE");
    expect_macro("LMJ_JOB_BANDS_MASK", MaskJobBands);
    expect_macro("LMJ_JOB_STRIPES_MASK", MaskJobStripes);
    expect_macro("LMJ_JOB_ID_MASK", MaskJobId);
    expect_macro("LMJ_DESC_INDEX_MASK", MaskDescIndex);
    expect_macro("LMJ_LPDDR_ALIGN_MASK", MaskPage);
    expect_macro("LMJ_RING_ALIGN_MASK", MaskWord);
    expect_macro("LMJ_BADPIX_INDEX_MASK", MaskBadpixIndex);
    check(job_mode_mask == MaskJobMode, $sformatf(
          "JOB_MODE field masks make %08x, the RTL stores %08x", job_mode_mask, MaskJobMode));

    reg_write("LMJ_JOB_BANDS", '1);
    expect_read("LMJ_JOB_BANDS", macro("LMJ_JOB_BANDS_MASK"), "all ones written");
    reg_write("LMJ_JOB_MODE", '1);
    expect_read("LMJ_JOB_MODE", job_mode_mask, "all ones written");
    reg_write("LMJ_JOB_STRIPES", '1);
    expect_read("LMJ_JOB_STRIPES", macro("LMJ_JOB_STRIPES_MASK"), "all ones written");
    reg_write("LMJ_JOB_ID", '1);
    expect_read("LMJ_JOB_ID", macro("LMJ_JOB_ID_MASK"), "all ones written");
    reg_write("LMJ_DESC_CONS", '1);
    expect_read("LMJ_DESC_CONS", macro("LMJ_DESC_INDEX_MASK"), "all ones written");
    observed.status.engine_idle = 1'b1;
    reg_write("LMJ_BADPIX_INDEX", '1);
    expect_read("LMJ_BADPIX_INDEX", macro("LMJ_BADPIX_INDEX_MASK"), "all ones written");
    observed.status.engine_idle = 1'b0;
    reg_write("LMJ_IRQ_ENABLE", '1);
    expect_read("LMJ_IRQ_ENABLE", macro("LMJ_IRQ_ALL"), "all ones written");
    foreach (lpddr_names[index]) begin
      reg_write(lpddr_names[index], '1);
      expect_read(lpddr_names[index], macro("LMJ_LPDDR_ALIGN_MASK"), "all ones written");
    end
    foreach (ring_names[index]) begin
      reg_write(ring_names[index], '1);
      expect_read(ring_names[index], macro("LMJ_RING_ALIGN_MASK"), "all ones written");
    end
    foreach (full_names[index]) begin
      reg_write(full_names[index], '1);
      expect_read(full_names[index], '1, "all ones written");
    end
    observed.desc_prod = '1;
    expect_read("LMJ_DESC_PROD", macro("LMJ_DESC_INDEX_MASK"), "all ones");
    observed.desc_prod = '0;
    observed.dring_wr  = 32'hC0DE_0123;
    expect_read("LMJ_DRING_WR", 32'hC0DE_0123, "observed value");
    observed.dring_wr = '0;
  endtask

  // JOB_MODE fields as the job context takes them
  task automatic check_job_mode();
    int unsigned cases[4][4];
    expect_macro("LMJ_MODE_LOSSLESS", 32'(ModeLossless));
    expect_macro("LMJ_MODE_FIXED_RATE", 32'(ModeFixedRate));
    expect_macro("LMJ_MODE_FIXED_QUALITY", 32'(ModeFixedQuality));
    expect_macro("LMJ_FILTER_53", 32'(Filter53));
    expect_macro("LMJ_FILTER_97", 32'(Filter97));
    check(macro("LMJ_MODE_MASK") == 32'h3 << macro("LMJ_MODE_SHIFT"), "mode shift and mask");
    check(macro("LMJ_FILTER_MASK") == 32'h1 << macro("LMJ_FILTER_SHIFT"), "filter shift and mask");
    check(macro("LMJ_QUALITY_PLANE_MASK") == ((32'h1 << PlaneWidth) - 1) << macro(
          "LMJ_QUALITY_PLANE_SHIFT"), "quality plane shift and mask");
    check(macro("LMJ_CUBE_CAP_MASK") == 32'hFF << macro("LMJ_CUBE_CAP_SHIFT"),
          "cube cap shift and mask");
    cases = '{
        '{32'(ModeLossless), 32'(Filter53), 0, 8},
        '{32'(ModeFixedRate), 32'(Filter97), 32'h15, 32'hA3},
        '{32'(ModeFixedQuality), 32'(Filter97), 32'h0A, 32'h5C},
        '{32'(ModeFixedQuality), 32'(Filter53), 32'h1F, 32'hFF}
    };
    foreach (cases[index]) begin
      reg_write("LMJ_JOB_MODE", tb_regs_job_mode(
                cases[index][0], cases[index][1], cases[index][2], cases[index][3]));
      check(
          regs.mode == 2'(cases[index][0]) && regs.filter == 1'(cases[index][1])
            && regs.quality_plane == PlaneWidth'(cases[index][2])
            && regs.cube_cap == 8'(cases[index][3]),
          $sformatf(
          "LMJ_JOB_MODE_VALUE case %0d: mode %0d filter %0d plane %0d cap %0d",
          index,
          regs.mode,
          regs.filter,
          regs.quality_plane,
          regs.cube_cap
          ));
    end
    check(macro("LMJ_BADPIX_ENABLE") == 32'h1 << macro("LMJ_BADPIX_ENABLE_SHIFT"),
          "bad-pixel enable shift and mask");
    reg_write("LMJ_JOB_MODE", tb_regs_job_mode(32'(ModeFixedRate), 32'(Filter53), 3, 8) | macro(
              "LMJ_BADPIX_ENABLE"));
    check(regs.badpix && regs.mode == ModeFixedRate && regs.cube_cap == 8,
          "LMJ_BADPIX_ENABLE with the other fields");
    reg_write("LMJ_JOB_MODE", tb_regs_job_mode(32'(ModeFixedRate), 32'(Filter53), 3, 8));
    check(!regs.badpix, "JOB_MODE without LMJ_BADPIX_ENABLE");
    reg_write("LMJ_JOB_BANDS", 192);
    check(regs.bands == 192, "band count bits");
    reg_write("LMJ_JOB_STRIPES", 32'hBEEF);
    check(regs.stripes == 16'hBEEF, "stripe count bits");
    reg_write("LMJ_JOB_ID", JobId);
    check(regs.job_id == 8'(JobId), "job number bits");
  endtask

  // START limits and LPDDR layout
  task automatic check_limits();
    expect_macro("LMJ_JOB_BANDS_MIN", Cfg.segment_bands);
    expect_macro("LMJ_JOB_BANDS_STEP", Cfg.segment_bands);
    expect_macro("LMJ_JOB_BANDS_MAX", MaxBands);
    expect_macro("LMJ_SLOT_BYTES_MIN", MinSlotBytes);
    expect_macro("LMJ_SLOT_BYTES_LOSSLESS_MIN", LosslessSlotBytes);
    expect_macro("LMJ_DRING_SIZE_MIN", MinDringSize);
    expect_macro("LMJ_DESC_COUNT_MIN", MinDescCount);
    expect_macro("LMJ_DESC_COUNT_MAX", MaxDescCount);
    expect_macro("LMJ_COEF_BUFFERS", Cfg.coef_buffers);
    expect_macro("LMJ_COEF_BUFFER_BYTES", lmj_cube_writer_pkg::BufferStride);
    expect_macro("LMJ_COEF_CUBE_BYTES", CubeBytes);
    expect_macro("LMJ_STREAM_SLOTS", 2 * Cfg.max_bands);
    expect_macro("LMJ_SLOT_HULL_BYTES", Cfg.hull_record_bytes);
    expect_macro("LMJ_BADPIX_WORDS", MapWords);
    check(lmj_pkt_pkg::HullBytes == Cfg.hull_record_bytes, "packetizer's hull record size");
    check(~macro("LMJ_LPDDR_ALIGN_MASK") + 1 == lmj_pkt_pkg::PageBytes, "LPDDR alignment");
  endtask

  // CTRL, STATUS and interrupt bits
  task automatic check_control_bits();
    int unsigned starts_before;
    int unsigned aborts_before;
    status_t status;
    string status_names[5];
    string irq_names[IrqCauses];
    int unsigned irq_bits[IrqCauses];

    starts_before = starts;
    aborts_before = aborts;
    reg_write("LMJ_CTRL", macro("LMJ_CTRL_START"));
    check(starts == starts_before + 1 && aborts == aborts_before, "LMJ_CTRL_START starts");
    reg_write("LMJ_CTRL", macro("LMJ_CTRL_ABORT"));
    check(starts == starts_before + 1 && aborts == aborts_before + 1, "LMJ_CTRL_ABORT aborts");
    expect_read("LMJ_CTRL", '0, "after writes");

    status_names = '{
        "LMJ_STATUS_JOB_ACTIVE",
        "LMJ_STATUS_INGEST_IDLE",
        "LMJ_STATUS_ENGINE_IDLE",
        "LMJ_STATUS_START_REFUSED",
        "LMJ_STATUS_JOB_ERROR"
    };
    foreach (status_names[index]) begin
      status = '0;
      case (index)
        0: status.job_active = 1'b1;
        1: status.ingest_idle = 1'b1;
        2: status.engine_idle = 1'b1;
        3: status.refused = 1'b1;
        default: status.job_error = 1'b1;
      endcase
      observed.status = status;
      expect_read("LMJ_STATUS", macro(status_names[index]), status_names[index]);
      expect_write_refused("LMJ_STATUS");
    end
    observed.status = '0;

    irq_names = '{
        "LMJ_IRQ_DESC_PUBLISHED",
        "LMJ_IRQ_JOB_DONE",
        "LMJ_IRQ_JOB_ERROR",
        "LMJ_IRQ_STRIPE_DROPPED",
        "LMJ_IRQ_ECC_UNCORRECTABLE",
        "LMJ_IRQ_START_REFUSED"
    };
    irq_bits = '{IrqPublished, IrqJobDone, IrqJobError, IrqDropped, IrqEcc, IrqRefused};
    expect_macro("LMJ_IRQ_ALL", (32'h1 << IrqCauses) - 1);
    foreach (irq_names[index]) begin
      expect_macro(irq_names[index], 32'h1 << irq_bits[index]);
      @(negedge clk_i);
      irq_set = irq_t'(macro(irq_names[index]));
      @(negedge clk_i);
      irq_set = '0;
      expect_read("LMJ_IRQ_STATUS", macro(irq_names[index]), "cause set");
      reg_write("LMJ_IRQ_STATUS", macro(irq_names[index]));
      expect_read("LMJ_IRQ_STATUS", '0, "cause cleared");
    end
  endtask

  // ERROR_LOG fields and reasons
  task automatic check_error_log();
    string names[10];
    reason_e reasons[10];
    logic [31:0] value;

    names = '{
        "LMJ_REASON_NO_BUFFER",
        "LMJ_REASON_FIFO_OVERFLOW",
        "LMJ_REASON_LPDDR_ERROR",
        "LMJ_REASON_PACKET_ERROR",
        "LMJ_REASON_DESCRIPTOR_ERROR",
        "LMJ_REASON_START_REFUSED",
        "LMJ_REASON_ABORTED",
        "LMJ_REASON_ECC_UNCORRECTABLE",
        "LMJ_REASON_LOSSLESS_97",
        "LMJ_REASON_RING_SHORT"
    };
    reasons = '{
        ReasonNoBuffer,
        ReasonOverflow,
        ReasonLpddr,
        ReasonPacket,
        ReasonDescriptor,
        ReasonRefused,
        ReasonAborted,
        ReasonEcc,
        ReasonLossless97,
        ReasonRingShort
    };
    foreach (names[index]) begin
      expect_macro(names[index], 32'(reasons[index]));
      observed.error_log = '{
          job: JobWidth'(JobId + index),
          stripe: StripeNumWidth'(32'hC3A5 + index),
          reason: reasons[index]
      };
      expect_read("LMJ_ERROR_LOG", 32'(observed.error_log), names[index]);
      value = 32'(observed.error_log);
      check(tb_regs_log_field(value, LogReason) == 32'(reasons[index]) && tb_regs_log_field(
            value, LogStripe) == 32'hC3A5 + index && tb_regs_log_field(value, LogJob
            ) == JobId + index, {"ERROR_LOG fields of ", names[index]});
      expect_write_refused("LMJ_ERROR_LOG");
    end
    observed.error_log = '0;
  endtask

  // packet and descriptor fields
  task automatic check_packets();
    lmj_pkt_pkg::header_flags_t header_flags;
    lmj_pkt_pkg::trailer_flags_t trailer_flags;
    int model_passed;
    int model_failed;

    expect_macro("LMJ_PACKET_MAGIC", lmj_pkt_pkg::PacketMagic);
    expect_macro("LMJ_PACKET_HEADER_BYTES", PacketHeaderBytes);
    expect_macro("LMJ_PACKET_TRAILER_BYTES", PacketTrailerBytes);
    expect_macro("LMJ_PACKET_OVERHEAD_BYTES", PacketOverheadBytes);
    expect_macro("LMJ_DESCRIPTOR_BYTES", DescriptorBytes);

    header_flags = '0;
    header_flags.filled = 1'b1;
    expect_macro("LMJ_HEADER_FLAG_FILLED", 32'(header_flags));
    header_flags = '0;
    header_flags.overlong = 1'b1;
    expect_macro("LMJ_HEADER_FLAG_OVERLONG", 32'(header_flags));
    header_flags = '0;
    header_flags.saturated = 1'b1;
    expect_macro("LMJ_HEADER_FLAG_SATURATED", 32'(header_flags));
    header_flags = '0;
    header_flags.slot_overflow = 1'b1;
    expect_macro("LMJ_HEADER_FLAG_SLOT_OVERFLOW", 32'(header_flags));
    header_flags = '0;
    header_flags.over_budget = 1'b1;
    expect_macro("LMJ_HEADER_FLAG_OVER_BUDGET", 32'(header_flags));

    trailer_flags = '0;
    trailer_flags.read_error = 1'b1;
    expect_macro("LMJ_TRAILER_FLAG_READ_ERROR", 32'(trailer_flags));
    trailer_flags = '0;
    trailer_flags.ecc_error = 1'b1;
    expect_macro("LMJ_TRAILER_FLAG_ECC_ERROR", 32'(trailer_flags));
    trailer_flags = '0;
    trailer_flags.cube_lpddr_error = 1'b1;
    expect_macro("LMJ_TRAILER_FLAG_CUBE_LPDDR_ERROR", 32'(trailer_flags));

    // byte offsets and the descriptor struct against the model's packets
    model_failed = tb_regs_packets(Cfg.engine_id, JobId, model_passed);
    check(model_passed > 0, "model packets checked");
    passed += model_passed;
    failed += model_failed;
  endtask

  // Element (b, p) of the bad-pixel map is bit p mod 32 of word 16b + p / 32, and the map is
  // reached through the header's offsets on an idle engine.
  task automatic check_badpix_map();
    bit layout_ok;
    logic [31:0] word;
    logic [31:0] rdata;
    logic [31:0] address;
    logic error;
    int unsigned requests_before;
    layout_ok = 1'b1;
    for (int unsigned band = 0; band < Cfg.max_bands; band++) begin
      for (int unsigned pixel = 0; pixel < Cfg.strip_pixels; pixel++) begin
        if (tb_regs_badpix(band, pixel, 0) != 16 * band + pixel / 32) layout_ok = 1'b0;
        if (tb_regs_badpix(band, pixel, 1) != 32'h1 << (pixel % 32)) layout_ok = 1'b0;
      end
    end
    check(layout_ok, "LMJ_BADPIX_WORD and LMJ_BADPIX_BIT place every element of the map");
    word = tb_regs_badpix(Cfg.max_bands - 1, Cfg.strip_pixels - 1, 0);
    check(word == macro("LMJ_BADPIX_WORDS") - 1, "the last element is in the last map word");

    observed.status.engine_idle = 1'b1;
    requests_before = map_requests;
    word = tb_regs_badpix(37, 301, 0);
    reg_write("LMJ_BADPIX_INDEX", word);
    reg_write("LMJ_BADPIX_DATA", tb_regs_badpix(37, 301, 1));
    check(map_words[word] == tb_regs_badpix(37, 301, 1), "element (37, 301) set through the bus");
    expect_read("LMJ_BADPIX_INDEX", word + 1, "stepped by the data write");
    reg_write("LMJ_BADPIX_INDEX", word);
    expect_read("LMJ_BADPIX_DATA", tb_regs_badpix(37, 301, 1), "map word read back");
    check(map_requests == requests_before + 2, "one map request per data access");
    observed.status.engine_idle = 1'b0;
    address = macro("LMJ_BADPIX_DATA");
    apb(1'b0, address[11:0], '0, rdata, error);
    check(error && map_requests == requests_before + 2, "map read refused on a busy engine");
    observed.status.engine_idle = 1'b1;
    expect_read("LMJ_BADPIX_INDEX", word + 1, "refused access leaves the index");
    observed.status.engine_idle = 1'b0;
  endtask

  // CUBE_PRIORITY_0 to _15: whole words, reset 0, byte strobes, priorities placed by the header
  task automatic check_priority();
    logic [31:0] rdata;
    logic [31:0] address;
    logic [31:0] value;
    logic [31:0] written[WeightRegs];
    logic error;
    bit fields_ok;
    bit table_ok;
    weight_table_t table_value;

    expect_macro("LMJ_CUBE_PRIORITY_REGS", WeightRegs);
    expect_macro("LMJ_PRIORITY_MAX", Weights - 1);
    expect_macro("LMJ_HEADER_PRIORITY", 15);
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      address = tb_regs_priority(0, segment, 0);
      check(address == 32'(AddrWeightFirst) + 4 * segment, $sformatf(
            "LMJ_CUBE_PRIORITY(%0d) is %03x", segment, address));
      apb(1'b0, address[11:0], '0, rdata, error);
      check(!error && rdata == '0, $sformatf(
            "CUBE_PRIORITY_%0d resets to 0, read %08x", segment, rdata));
    end
    check(tb_regs_priority(0, WeightRegs - 1, 0) == 32'(AddrWeightLast),
          "LMJ_CUBE_PRIORITY of the last segment");
    check(regs.weights == '0, "priority table 0 after reset");

    // every bit stored, the job register table follows the bus
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      written[segment] = (32'h9E37_79B9 * (segment + 1)) ^ (32'h85EB_CA6B >> segment);
      address = tb_regs_priority(0, segment, 0);
      apb(1'b1, address[11:0], written[segment], rdata, error);
      check(!error, $sformatf("write of CUBE_PRIORITY_%0d accepted", segment));
    end
    table_ok = 1'b1;
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      address = tb_regs_priority(0, segment, 0);
      apb(1'b0, address[11:0], '0, rdata, error);
      check(!error && rdata == written[segment], $sformatf(
            "CUBE_PRIORITY_%0d read %08x, written %08x", segment, rdata, written[segment]));
      if (regs.weights[segment] != written[segment]) table_ok = 1'b0;
    end
    check(table_ok, "every CUBE_PRIORITY register in its place of the table");

    // byte strobes on every register
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      address = tb_regs_priority(0, segment, 0);
      for (int unsigned strobe = 0; strobe < 16; strobe++) begin
        logic [31:0] mask;
        for (int unsigned lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strobe[lane]}};
        apb(1'b1, address[11:0], 32'h0, rdata, error);
        apb(1'b1, address[11:0], 32'hA5C3_96F0, rdata, error, 4'(strobe));
        check(!error, $sformatf("CUBE_PRIORITY_%0d write with strobes %x accepted", segment, strobe
              ));
        apb(1'b0, address[11:0], '0, rdata, error);
        check(!error && rdata == (32'hA5C3_96F0 & mask), $sformatf(
              "CUBE_PRIORITY_%0d with strobes %x read %08x", segment, strobe, rdata));
      end
    end

    // cube c = 16k + j takes bits 2j+1:2j of register k
    fields_ok   = 1'b1;
    table_value = '0;
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      value = '0;
      for (int unsigned column = 0; column < 16; column++) begin
        int unsigned weight;
        weight = (segment + 3 * column) % Weights;
        if (tb_regs_priority(1, column, 0) != 2 * column) fields_ok = 1'b0;
        value |= tb_regs_priority(2, column, weight);
        table_value[segment][2*column+:WeightWidth] = WeightWidth'(weight);
      end
      for (int unsigned column = 0; column < 16; column++) begin
        if (tb_regs_priority(3, value, column) != (segment + 3 * column) % Weights) begin
          fields_ok = 1'b0;
        end
      end
      address = tb_regs_priority(0, segment, 0);
      apb(1'b1, address[11:0], value, rdata, error);
    end
    check(fields_ok, "LMJ_PRIORITY_SHIFT, _FIELD and _OF place every column's priority");
    check(regs.weights == table_value, "priorities written through the header macros");
    check(tb_regs_priority(2, 5, 7) == tb_regs_priority(2, 5, 3),
          "LMJ_PRIORITY_FIELD keeps two bits of the priority");

    // the address past the last register is not in the map
    apb(1'b1, 12'(AddrWeightLast + 4), '1, rdata, error);
    check(error, "write past CUBE_PRIORITY_15 refused");
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      address = tb_regs_priority(0, segment, 0);
      apb(1'b1, address[11:0], '0, rdata, error);
    end
  endtask

  initial begin
    apb_req  = '0;
    observed = '0;
    irq_set  = '0;
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    check_resets();
    check_offsets();
    check_stats();
    check_masks();
    check_job_mode();
    check_limits();
    check_control_bits();
    check_error_log();
    check_badpix_map();
    check_priority();
    check_packets();
    check(tb_regs_unasked() == 0, "every header macro of the table checked");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("register header test failed");
    $finish;
  end

  initial begin
    #(64'd1_000_000);
    $display("FAIL: simulation timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("register header test timed out");
    $finish;
  end

endmodule
