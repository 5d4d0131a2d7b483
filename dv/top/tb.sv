module tb;


  import lmj_pkg::*;
  import tb_top_pkg::*;

  localparam int unsigned HalfPeriod = 1500;
  localparam int unsigned StripeLines = 32;
  localparam int unsigned Pixels = 512;
  localparam int unsigned LosslessSlot = 409600;
  localparam int unsigned CoefBase = 32'h1000_0000;
  localparam int unsigned StreamBase = 32'h2000_0000;
  localparam int unsigned LaterCoefBase = 32'h3000_0000;
  localparam int unsigned LaterStreamBase = 32'h4000_0000;
  localparam int unsigned DringBase = 32'h4000_0000;
  localparam int unsigned DescBase = 32'h5000_0000;
  localparam int unsigned ProgressInterval = 250000;

  typedef struct {
    int slot;
    int seed;
    int pattern;
    int bands;
    int stripes;
    int mode;
    int quality;
    int cap;
    int budget;
    int job_id;
    int slot_bytes;
    int packets;
    int filter;
  } job_t;

  logic clk;
  logic rst_n;
  axis_req_t sensor_req;
  axis_rsp_t sensor_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t lpddr_req;
  axi_rsp_t lpddr_rsp;
  axi_req_t mass_req;
  axi_rsp_t mass_rsp;
  logic irq;

  string test_name;
  int seed;
  longint unsigned cycle = 0;

  // ring state of the software consumer
  int unsigned dring_size = 0;
  int unsigned desc_count = 0;
  logic [15:0] desc_cons = 0;
  int unsigned dring_rd = 0;
  int unsigned consumed = 0;
  int unsigned consume_interval;
  int unsigned consume_batch;
  bit consumer_on;
  int expect_error_desc;
  int unsigned consume_errors = 0;
  int unsigned resets = 0;
  bit check_budget_fill = 1'b0;
  bit progress_on = 1'b0;

  // descriptor writes seen on the mass-memory bus
  int unsigned descriptor_writes = 0;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && mass_req.aw_valid && mass_rsp.aw_ready && mass_req.aw.addr >= DescBase) begin
      descriptor_writes <= descriptor_writes + 1;
    end
  end

  lmj_engine u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .sensor_req_i(sensor_req),
      .sensor_rsp_o(sensor_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .lpddr_req_o (lpddr_req),
      .lpddr_rsp_i (lpddr_rsp),
      .mass_req_o  (mass_req),
      .mass_rsp_i  (mass_rsp),
      .irq_o       (irq)
  );

  tb_sensor u_sensor (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (sensor_req),
      .rsp_i (sensor_rsp)
  );

  tb_apb u_apb (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_o (apb_req),
      .rsp_i (apb_rsp)
  );

  tb_axi_mem #(
      .Memory      (MemLpddr),
      .ReadsAllowed(1'b1)
  ) u_lpddr (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (lpddr_req),
      .rsp_o (lpddr_rsp)
  );

  tb_axi_mem #(
      .Memory      (MemMass),
      .ReadsAllowed(1'b0)
  ) u_mass (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (mass_req),
      .rsp_o (mass_rsp)
  );

`ifndef TB_NETLIST
  // Only a stripe that the model flags saturated may hold the flag in its record. The flag of a
  // stripe that is never published reaches no port, so every record is read inside the engine,
  // freed ones included, and each coefficient event adds one counted check of its record.
  localparam int unsigned RecordSlots = DefaultCfg.record_slots;
  int unsigned saturated_failures = 0;
  bit records_reset = 1'b0;
  bit record_pending = 1'b0;
  bit record_aborted = 1'b0;
  tag_t record_tag = '0;

  // a random start gives the records random contents until the first reset
  always @(negedge rst_n) records_reset = 1'b1;

  always @(negedge clk) begin
    stripe_rec_t record;
    int model;
    if (record_pending) begin
      record = u_dut.records[record_tag];
      model  = tb_stripe_saturated(int'(record.job), int'(record.stripe));
      tb_check(record.flags.saturated == (model == 1), $sformatf(
               "record %0d, job %0d stripe %0d: saturated %0b after its coefficients, model %0d",
               record_tag,
               record.job,
               record.stripe,
               record.flags.saturated,
               model
               ));
      if (record_aborted) begin
        $display("record %0d of job %0d stripe %0d, aborted in the transform: saturated %0b",
                 record_tag, record.job, record.stripe, record.flags.saturated);
      end
    end
    record_pending = records_reset && rst_n && u_dut.coef_event.valid;
    record_aborted = !u_dut.coef_done.valid;
    record_tag = u_dut.coef_event.tag;

    for (int slot = 0; slot < RecordSlots; slot++) begin
      record = u_dut.records[slot];
      if (records_reset && rst_n && record.flags.saturated && saturated_failures < 10) begin
        model = tb_stripe_saturated(int'(record.job), int'(record.stripe));
        if (model != 1) begin
          tb_check(1'b0, $sformatf(
                   "record %0d, job %0d stripe %0d: saturated, model %0d",
                   slot,
                   record.job,
                   record.stripe,
                   model
                   ));
          saturated_failures++;
        end
      end
    end
  end
`endif

  // register access
  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    bit slverr;
    u_apb.write(address, data, slverr);
    tb_check(!slverr, $sformatf("write to %03x answered with PSLVERR", address));
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    bit slverr;
    u_apb.read(address, data, slverr);
    tb_check(!slverr, $sformatf("read of %03x answered with PSLVERR", address));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(address, data);
    tb_check(
        (data & mask) == (value & mask), $sformatf(
        "%s: register %03x reads %08x, expected %08x under %08x", what, address, data, value, mask
        ));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_engine(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    wait_cycles(cycles);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // rings and buffers, set once after reset
  task automatic program_rings(input int unsigned ring_bytes, input int unsigned descriptors);
    dring_size = ring_bytes;
    desc_count = descriptors;
    desc_cons  = '0;
    dring_rd   = 0;
    tb_ring_reset();
    reg_write(RegCoefBase, CoefBase);
    reg_write(RegStreamBase, StreamBase);
    reg_write(RegDringBase, DringBase);
    reg_write(RegDringSize, ring_bytes);
    reg_write(RegDescBase, DescBase);
    reg_write(RegDescCount, descriptors);
    reg_write(RegIrqEnable, 32'h3F);
  endtask

  function automatic job_t make_job(input int slot, input int pattern, input int bands,
                                    input int stripes, input int mode, input int job_id);
    job_t job;
    job.slot = slot;
    job.seed = seed * 131 + slot;
    job.pattern = pattern;
    job.bands = bands;
    job.stripes = stripes;
    job.mode = mode;
    job.quality = 3;
    job.cap = 8;
    job.budget = bands * 2048;
    job.job_id = job_id;
    job.slot_bytes = LosslessSlot;
    job.packets = 0;
    job.filter = 0;
    return job;
  endfunction

  task automatic prepare(ref job_t job);
    tb_job_filter(job.filter);
    job.packets = tb_job_prepare(
        job.slot,
        job.seed,
        job.pattern,
        job.bands,
        job.stripes,
        job.mode,
        job.quality,
        job.cap,
        job.budget,
        job.job_id,
        job.slot_bytes
    );
    tb_check(job.packets > 0, $sformatf("model refused job %0d (%0d)", job.job_id, job.packets));
  endtask

  task automatic program_job(input job_t job);
    reg_write(RegJobBands, job.bands);
    reg_write(RegJobMode, job.mode | (job.filter << 4) | (job.quality << 8) | (job.cap << 16));
    reg_write(RegJobStripes, job.stripes);
    reg_write(RegJobBudget, job.budget);
    reg_write(RegJobId, job.job_id);
    reg_write(RegSlotBytes, job.slot_bytes);
  endtask

  task automatic start(output bit accepted);
    logic [31:0] status;
    reg_write(RegCtrl, 32'h1);
    reg_read(RegStatus, status);
    accepted = !status[StatusRefused];
  endtask

  // START is refused while the previous job's last stripe is still in the transform
  task automatic start_when_accepted(input job_t job, input int unsigned timeout);
    bit accepted;
    int unsigned tries;
    accepted = 1'b0;
    for (tries = 0; tries < timeout / 500 && !accepted; tries++) begin
      start(accepted);
      if (!accepted) wait_cycles(500);
    end
    tb_check(accepted, $sformatf("START of job %0d never accepted", job.job_id));
    if (tries > 1) reg_write(RegIrqStatus, 32'h1 << IrqRefused);
  endtask

  // the software side of the rings
  task automatic consume_once();
    logic [31:0] produced;
    int unsigned taken;
    int unsigned resets_before;
    resets_before = resets;
    reg_read(RegDescProd, produced);
    if (resets != resets_before) return;
    taken = 0;
    while (desc_cons != produced[15:0] && (consume_batch == 0 || taken < consume_batch)) begin
      int length;
      length = tb_consume(
          DescBase,
          desc_count,
          32'(desc_cons),
          DringBase,
          dring_size,
          int'(int'(consumed) == expect_error_desc)
      );
      if (length < 0) begin
        consume_errors++;
        break;
      end
      dring_rd += length;
      desc_cons++;
      consumed++;
      taken++;
    end
    if (taken != 0 && resets == resets_before) begin
      reg_write(RegDringRd, dring_rd);
      reg_write(RegDescCons, 32'(desc_cons));
    end
  endtask

  // the sample check must fail when the testbench alters one decoded coefficient
  initial if ($test$plusargs("corrupt_coefficient")) tb_corrupt_coefficient(1);

  initial begin
    forever begin
      wait (consumer_on);
      while (consumer_on) begin
        if (rst_n) consume_once();
        wait_cycles(consume_interval);
      end
    end
  end

  // wait deadline the consumer has taken the given number of packets
  task automatic wait_packets(input int unsigned target, input longint unsigned timeout,
                              output bit reached);
    longint unsigned deadline;
    deadline = cycle + timeout;
    while (consumed < target && cycle < deadline && consume_errors == 0) wait_cycles(1000);
    reached = consumed >= target;
  endtask

  task automatic wait_idle(input longint unsigned timeout, output bit idle);
    logic [31:0] status;
    longint unsigned deadline;
    deadline = cycle + timeout;
    do begin
      reg_read(RegStatus, status);
      idle = status[StatusEngineIdle] && !status[StatusActive];
      if (!idle) wait_cycles(200);
    end while (!idle && cycle < deadline);
  endtask

  function automatic longint unsigned job_timeout(input job_t job);
    return longint'(job.stripes) * (longint'(job.bands) * 120000 + 4 * StripeLines * Pixels * job.bands)
        + 200000;
  endfunction

  // every sample of a lossless job's whole stripes rebuilt and equal to the sensor's
  task automatic check_samples(input job_t job, input int whole_stripes);
    int compared;
    int stripe_samples;
    stripe_samples = StripeLines * job.bands * Pixels;
    compared = tb_samples_report(job.job_id, whole_stripes);
    tb_check(compared == whole_stripes * stripe_samples, $sformatf(
             "job %0d: %0d samples compared, expected %0d stripes of %0d",
             job.job_id,
             compared,
             whole_stripes,
             stripe_samples
             ));
  endtask

  // every packet of the job published and equal to the model's, then the status
  task automatic finish_job(input job_t job, input int unsigned packets_before,
                            input bit alone = 1'b1);
    bit reached;
    bit idle;
    logic [31:0] data;
    wait_packets(packets_before + job.packets, job_timeout(job), reached);
    tb_check(reached, $sformatf(
             "job %0d: %0d of %0d packets after the timeout",
             job.job_id,
             consumed - packets_before,
             job.packets
             ));
    void'(tb_missing(job.job_id, 1));
    if (job.mode == JobFixedRate) tb_budget_report(job.job_id, int'(check_budget_fill));
    if (job.mode == JobLossless) check_samples(job, job.stripes);
    if (!alone) return;
    wait_idle(100000, idle);
    tb_check(idle, $sformatf("job %0d: engine not idle after the last packet", job.job_id));
    reg_read(RegStatus, data);
    tb_check(!data[StatusError], $sformatf("job %0d: ended with error", job.job_id));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDescriptor], $sformatf(
             "job %0d: IRQ_STATUS %08x lacks job done or descriptor", job.job_id, data));
    tb_check(irq == |(data & 32'h3F), $sformatf("irq_o %0b with IRQ_STATUS %08x", irq, data));
    reg_write(RegIrqStatus, data);
    expect_reg(RegIrqStatus, 32'h3, 32'h0, "IRQ_STATUS after clearing");
    expect_reg(RegDringWr, 32'hFFFF_FFFF, tb_ring_written(), "DRING_WR");
  endtask

  // one job from START to its last packet
  task automatic run_job(ref job_t job, input int unsigned permille);
    int unsigned packets_before;
    packets_before = consumed;
    prepare(job);
    program_job(job);
    start_when_accepted(job, 100000);
    u_sensor.rate_permille = permille;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
    finish_job(job, packets_before);
  endtask

  // reset values, access rules and refused STARTs
  task automatic test_registers();
    logic [31:0] data;
    bit slverr;
    bit accepted;
    logic [11:0] read_only[$];
    logic [11:0] unlisted[$];

    expect_reg(RegId, '1, 32'h4C4D_0001, "ID");
    expect_reg(RegVersion, '1, 32'h0001_0000, "VERSION");
    expect_reg(RegCtrl, '1, 0, "CTRL");
    expect_reg(RegStatus, '1, 32'h6, "STATUS");
    expect_reg(RegJobBands, '1, 16, "JOB_BANDS");
    expect_reg(RegJobMode, '1, 32'h0008_0000, "JOB_MODE");
    expect_reg(RegJobStripes, '1, 1, "JOB_STRIPES");
    expect_reg(RegSlotBytes, '1, 32'h10000, "SLOT_BYTES");
    expect_reg(RegDringSize, '1, 32'h10_0000, "DRING_SIZE");
    expect_reg(RegDescCount, '1, 64, "DESC_COUNT");
    for (logic [11:0] address = RegJobBudget; address <= RegDescBase; address += 4) begin
      if (address != RegSlotBytes && address != RegDringSize) expect_reg(address, '1, 0, "reset");
    end
    for (logic [11:0] address = RegDescProd; address <= RegBadpixIndex; address += 4) begin
      if (address != RegDescCount) expect_reg(address, '1, 0, "reset");
    end
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      expect_reg(RegCubePriority + 12'(4 * segment), '1, 0, $sformatf(
                 "CUBE_PRIORITY_%0d reset", segment));
    end
    tb_check(!irq, "irq_o high after reset");

    // every bit of the priority table is held
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      reg_write(RegCubePriority + 12'(4 * segment), 32'h9E37_79B9 ^ (32'(segment) << 7));
    end
    for (int segment = 0; segment < PriorityRegs; segment++) begin
      expect_reg(RegCubePriority + 12'(4 * segment), '1, 32'h9E37_79B9 ^ (32'(segment) << 7),
                 $sformatf("CUBE_PRIORITY_%0d", segment));
      reg_write(RegCubePriority + 12'(4 * segment), 0);
    end

    // reserved bits read 0, fields hold what was written
    reg_write(RegJobBands, '1);
    expect_reg(RegJobBands, '1, 32'h1FF, "JOB_BANDS fields");
    reg_write(RegJobMode, '1);
    expect_reg(RegJobMode, '1, 32'h01FF_1F13, "JOB_MODE fields");
    reg_write(RegJobStripes, '1);
    expect_reg(RegJobStripes, '1, 32'hFFFF, "JOB_STRIPES fields");
    reg_write(RegJobId, '1);
    expect_reg(RegJobId, '1, 32'hFF, "JOB_ID fields");
    reg_write(RegDescCons, '1);
    expect_reg(RegDescCons, '1, 32'hFFFF, "DESC_CONS fields");
    reg_write(RegIrqEnable, '1);
    expect_reg(RegIrqEnable, '1, 32'h3F, "IRQ_ENABLE fields");
    reg_write(RegJobBudget, 32'hA5C3_0F96);
    expect_reg(RegJobBudget, '1, 32'hA5C3_0F96, "JOB_BUDGET");
    reg_write(RegIdleTimeout, 32'h0001_2345);
    expect_reg(RegIdleTimeout, '1, 32'h0001_2345, "IDLE_TIMEOUT");
    reg_write(RegCoefBase, 32'h1234_5000);
    expect_reg(RegCoefBase, 32'hFFFF_F000, 32'h1234_5000, "COEF_BASE");
    reg_write(RegDringRd, 32'hDEAD_BEE0);
    expect_reg(RegDringRd, '1, 32'hDEAD_BEE0, "DRING_RD");

    // the map index keeps bits 11:0, and a data access steps it across the last word
    reg_write(RegBadpixIndex, '1);
    expect_reg(RegBadpixIndex, '1, 32'hFFF, "BADPIX_INDEX fields");
    reg_write(RegBadpixData, 32'h96C3_A55A);
    expect_reg(RegBadpixIndex, '1, 0, "BADPIX_INDEX after a BADPIX_DATA write");
    reg_write(RegBadpixIndex, 32'hFFF);
    expect_reg(RegBadpixData, '1, 32'h96C3_A55A, "BADPIX_DATA");
    expect_reg(RegBadpixIndex, '1, 0, "BADPIX_INDEX after a BADPIX_DATA read");
    tb_check(!irq, "irq_o high with nothing pending");

    // read-only registers and unlisted addresses
    read_only = '{
        RegId,
        RegVersion,
        RegStatus,
        RegDringWr,
        RegDescProd,
        RegErrorLog,
        RegStatDiscarded,
        RegStatFilled,
        RegStatDropped,
        RegStatPackets,
        RegStatBusErrors,
        RegStatEccCorrected,
        RegStatEccUncorrected,
        RegStatSamples,
        RegStatBandLines,
        RegStatStripes,
        RegStatCubes,
        RegStatBytes,
        RegStatLpddrErrors,
        RegStatMassErrors,
        RegStatTruncated,
        RegStatOverlong,
        RegStatSaturated,
        RegStatReplaced
    };
    foreach (read_only[index]) begin
      u_apb.write(read_only[index], 32'h5A5A_5A5A, slverr);
      tb_check(slverr, $sformatf("write to read-only %03x without PSLVERR", read_only[index]));
    end
    expect_reg(RegId, '1, 32'h4C4D_0001, "ID after a write");
    expect_reg(RegDescProd, '1, 0, "DESC_PROD after a write");
    unlisted = '{12'h0AE, 12'h0F0, 12'h100, 12'h800, 12'hFFC};
    foreach (unlisted[index]) begin
      u_apb.read(unlisted[index], data, slverr);
      tb_check(slverr, $sformatf("read of unlisted %03x without PSLVERR", unlisted[index]));
      u_apb.write(unlisted[index], '1, slverr);
      tb_check(slverr, $sformatf("write to unlisted %03x without PSLVERR", unlisted[index]));
    end
    expect_reg(RegBadpixIndex, '1, 0, "BADPIX_INDEX after accesses that failed");

    // invalid job registers refuse START
    program_rings(32'h10_0000, 64);
    begin
      job_t valid;
      valid = make_job(0, PatternScene, 16, 1, JobLossless, 1);
      for (int variant = 0; variant < 10; variant++) begin
        job_t job;
        int reason;
        job = valid;
        reason = ReasonRefused;
        case (variant)
          0: job.bands = 17;
          1: job.bands = 272;
          2: job.bands = 0;
          3: job.stripes = 0;
          4: job.mode = 3;
          5: job.slot_bytes = LosslessSlot - 4096;
          6: reason = ReasonLossless97;
          7: begin
            job.mode = JobFixedRate;
            job.slot_bytes = 0;
          end
          8: begin
            job.mode = JobFixedQuality;
            job.slot_bytes = 0;
          end
          default: begin
            job.mode = JobFixedQuality;
            job.slot_bytes = 2 * 32'h10_0000;
            reason = ReasonRingShort;
          end
        endcase
        program_job(job);
        if (variant == 6) reg_write(RegJobMode, 32'h0008_0010);
        start(accepted);
        tb_check(!accepted, $sformatf("START accepted with invalid registers, case %0d", variant));
        expect_reg(RegIrqStatus, 32'h1 << IrqRefused, 32'h1 << IrqRefused, "refusal interrupt");
        expect_reg(RegErrorLog, 32'hFF, reason, "refusal reason");
        tb_check(irq, "irq_o low with a refusal pending and enabled");
        reg_write(RegIrqStatus, 32'h1 << IrqRefused);
        expect_reg(RegIrqStatus, '1, 0, "IRQ_STATUS after clearing");
        tb_check(!irq, "irq_o high after clearing");
      end
      reg_write(RegDringSize, 32'h0001_8000);
      program_job(valid);
      start(accepted);
      tb_check(!accepted, "START accepted with a ring size that is not a power of two");
      reg_write(RegDringSize, 32'h10_0000);
      reg_write(RegDescCount, 48);
      start(accepted);
      tb_check(!accepted, "START accepted with a descriptor count that is not a power of two");
      reg_write(RegDescCount, 64);
      reg_write(RegIrqStatus, '1);
      expect_reg(RegStatus, 32'h7, 32'h6, "STATUS after refused STARTs");
    end
  endtask

  task automatic check_bus_counters(input string what);
    tb_check(u_lpddr.hazards == 0, $sformatf(
             "%s: %0d LPDDR reads before their write response", what, u_lpddr.hazards));
    tb_check(u_lpddr.protocol_errors == 0 && u_mass.protocol_errors == 0, $sformatf(
             "%s: AXI4 protocol errors, LPDDR %0d, mass memory %0d",
             what,
             u_lpddr.protocol_errors,
             u_mass.protocol_errors
             ));
    tb_check(u_apb.timeouts == 0, $sformatf(
             "%s: %0d APB transfers without pready", what, u_apb.timeouts));
  endtask

  task automatic report_rate(input string what, input job_t job, input longint unsigned start_cycle,
                             input int target);
    logic [31:0] dropped;
    longint unsigned samples;
    longint unsigned input_cycles;
    longint unsigned total_cycles;
    real input_rate;
    real total_rate;
    reg_read(RegStatDropped, dropped);
    samples = longint'(job.stripes) * StripeLines * job.bands * Pixels;
    input_cycles = u_sensor.last_beat_cycle - u_sensor.first_beat_cycle + 1;
    total_cycles = cycle - start_cycle;
    input_rate = 333.0e6 * real'(samples - longint'(dropped) * StripeLines * job.bands * Pixels)
        / real'(input_cycles);
    total_rate = 333.0e6 * real'(samples) / real'(total_cycles);
    $display("rate: %s, %0d bands, %0d stripes, %0d dropped, %0d samples in %0d clocks", what,
             job.bands, job.stripes, dropped, samples, input_cycles);
    $display("rate: %s sustained input %.1f Msamples/s, end to end %.1f Msamples/s at 333 MHz",
             what, input_rate / 1.0e6, total_rate / 1.0e6);
    tb_check(input_rate >= real'(target) * 1.0e6, $sformatf(
             "%s: sustained input %.1f Msamples/s, below %0d", what, input_rate / 1.0e6, target));
  endtask

  // tests
  task automatic test_main(input int bands, input int mode, input int stripes,
                           input int unsigned permille);
    job_t job;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, bands, stripes, mode, 7);
    consumer_on = 1'b1;
    run_job(job, permille);
    expect_reg(RegStatPackets, '1, job.packets, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    expect_reg(RegStatFilled, '1, 0, "STAT_FILLED");
    expect_reg(RegStatBusErrors, '1, 0, "STAT_BUS_ERRORS");
  endtask

  task automatic test_pattern(input int pattern, input int bands, input int mode);
    job_t job;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, pattern, bands, 1, mode, 9);
    consumer_on = 1'b1;
    run_job(job, 1000);
  endtask

  task automatic test_tiny_budget();
    job_t job;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 1, JobFixedRate, 11);
    job.budget = 16 * 47;
    consumer_on = 1'b1;
    run_job(job, 1000);
  endtask

  // IRQ_STATUS bit 1 from a job whose only stripe is dropped at its start. The caller reads
  // DESC_PROD (baseline) and then clears bit 1, both before that job's START, so the drop's job
  // done cannot be cleared after it is set. The earlier jobs set bit 1 as well, in the clock
  // DESC_PROD reaches first_end or second_end, so the bit is credited to the dropped job only
  // when DESC_PROD, read after IRQ_STATUS, has reached neither end since the baseline. The bit
  // is then cleared, so the check after the first two jobs sees their own job done.
  task automatic watch_dropped_job_done(input logic [31:0] baseline, input int unsigned first_end,
                                        input int unsigned second_end,
                                        input longint unsigned timeout,
                                        output logic [31:0] done_prod,
                                        output bit seen);
    logic [31:0] irq_status;
    logic [31:0] produced;
    longint unsigned deadline;
    bit ended;
    deadline = cycle + timeout;
    seen = 1'b0;
    ended = 1'b0;
    done_prod = '0;
    while (!seen && !ended && cycle < deadline) begin
      reg_read(RegIrqStatus, irq_status);
      reg_read(RegDescProd, produced);
      ended = (baseline < first_end && first_end <= produced) ||
          (baseline < second_end && second_end <= produced);
      if (irq_status[IrqJobDone] && !ended) begin
        seen = 1'b1;
        done_prod = produced;
        $display("job done of the dropped job at clock %0d, IRQ_STATUS %08x, DESC_PROD %0d", cycle,
                 irq_status, produced);
        tb_check(irq_status[IrqDropped], $sformatf("IRQ_STATUS %08x without the drop bit",
                                                   irq_status));
      end else if (!ended) begin
        wait_cycles(20);
      end
    end
    tb_check(seen, $sformatf("IRQ_STATUS bit 1 not set by the job whose only stripe was dropped %s",
                             ended ? "before an earlier job ended" : "within the timeout"));
    if (seen) reg_write(RegIrqStatus, 32'h1 << IrqJobDone);
  endtask

  // Two overlapping jobs sent at one sample per clock hold all three coefficient buffers when
  // the third job's only stripe starts, so that stripe is dropped with reason 1 and ends its
  // job. A fourth job with the third one's band count and mode then runs on the idle engine.
  task automatic test_back_to_back();
    job_t earlier;
    job_t later;
    job_t dropped_job;
    job_t last_job;
    bit accepted;
    bit idle;
    logic [31:0] data;
    logic [31:0] baseline;
    logic [31:0] done_prod;
    bit done_seen;
    program_rings(32'h0100_0000, 1024);
    earlier = make_job(0, PatternScene, 32, 2, JobLossless, 21);
    later = make_job(1, PatternScene, 16, 2, JobFixedRate, 22);
    dropped_job = make_job(2, PatternScene, 16, 1, JobFixedQuality, 23);
    last_job = make_job(3, PatternScene, 48, 1, JobFixedQuality, 24);
    prepare(earlier);
    prepare(later);
    prepare(dropped_job);
    consumer_on = 1'b1;

    program_job(earlier);
    start_when_accepted(earlier, 100000);
    u_sensor.rate_permille = 1000;
    fork
      u_sensor.send_lines(earlier.slot, 0, earlier.stripes * StripeLines, earlier.bands);
      begin
        // inside the last stripe, with other job registers
        wait (u_sensor.beats > (longint'(StripeLines) + 4) * longint'(earlier.bands * Pixels));
        program_job(later);
        start(accepted);
        tb_check(!accepted, "START accepted while the last stripe was in ingest");
        reg_read(RegStatus, data);
        tb_check(data[StatusRefused] && data[StatusActive], $sformatf(
                 "STATUS %08x after a refused START", data));
        expect_reg(RegErrorLog, 32'hFF, ReasonRefused, "refused START reason");
        expect_reg(RegIrqStatus, 32'h1 << IrqRefused, 32'h1 << IrqRefused,
                   "refused START interrupt");
        reg_write(RegIrqStatus, 32'h1 << IrqRefused);
      end
    join

    // the later job starts while the earlier one is still coding
    start_when_accepted(later, 200000);
    u_sensor.send_lines(later.slot, 0, later.stripes * StripeLines, later.bands);
    expect_reg(RegIrqStatus, 32'h1 << IrqDropped, 0, "drop interrupt before the third job");
    program_job(dropped_job);
    // bit 1 cleared ahead of the START, so only a job end after it can set the bit
    reg_read(RegDescProd, baseline);
    reg_write(RegIrqStatus, 32'h1 << IrqJobDone);
    start_when_accepted(dropped_job, 200000);
    fork
      u_sensor.send_lines(dropped_job.slot, 0, dropped_job.stripes * StripeLines,
                          dropped_job.bands);
      watch_dropped_job_done(baseline, earlier.packets, earlier.packets + later.packets,
                             job_timeout(earlier), done_prod, done_seen);
    join

    // no free buffer at the third job's stripe start
    expect_reg(RegErrorLog, '1, {8'(dropped_job.job_id), 16'd0, 8'(ReasonNoBuffer)},
               "error log after the third job");
    expect_reg(RegStatDropped, '1, 1, "STAT_DROPPED after the third job");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqDropped], $sformatf("IRQ_STATUS %08x without the drop bit", data));
    tb_check(irq, "irq_o low with a drop pending and enabled");
    tb_drop_stripe(dropped_job.job_id, 0);

    // the first two jobs complete, and the dropped stripe ends the third
    finish_job(earlier, 0, 1'b0);
    finish_job(later, earlier.packets, 1'b0);
    wait_idle(job_timeout(earlier), idle);
    tb_check(idle, "engine not idle after the first two jobs and the dropped one");
    reg_read(RegStatus, data);
    tb_check(!data[StatusError], $sformatf("STATUS %08x with the job error bit", data));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDescriptor] && data[IrqDropped] && !data[IrqJobError],
             $sformatf("IRQ_STATUS %08x after the first three jobs", data));
    tb_check(irq == |(data & 32'h3F), $sformatf("irq_o %0b with IRQ_STATUS %08x", irq, data));
    reg_write(RegIrqStatus, data);
    tb_check(tb_stripe_published(dropped_job.job_id, 0) == 0,
             "packets published from the dropped stripe");
    void'(tb_missing(dropped_job.job_id, 1));
    expect_reg(RegStatPackets, '1, earlier.packets + later.packets, "STAT_PACKETS");
    expect_reg(RegStatStripes, '1, earlier.stripes + later.stripes, "STAT_STRIPES");
    expect_reg(RegStatCubes, '1, earlier.packets + later.packets, "STAT_CUBES");
    expect_reg(RegDringWr, '1, tb_ring_written(), "DRING_WR after the first three jobs");
    expect_reg(RegErrorLog, '1, {8'(dropped_job.job_id), 16'd0, 8'(ReasonNoBuffer)},
               "error log after the first three jobs");

    // a fourth job runs clean
    run_job(last_job, 1000);
    expect_reg(RegStatDropped, '1, 1, "STAT_DROPPED after the fourth job");
    expect_reg(RegStatPackets, '1, earlier.packets + later.packets + last_job.packets,
               "STAT_PACKETS after the fourth job");
    expect_reg(RegStatStripes, '1, earlier.stripes + later.stripes + last_job.stripes,
               "STAT_STRIPES after the fourth job");
    expect_reg(RegStatCubes, '1, earlier.packets + later.packets + last_job.packets,
               "STAT_CUBES after the fourth job");
    if (done_seen) check_quiet_after_done(dropped_job.job_id, done_prod);
  endtask

  function automatic string phase_name(input int phase);
    case (phase)
      PhaseIngest: return "ingest";
      PhaseTransform: return "the transform";
      PhaseCoding: return "coding";
      PhasePacketizing: return "packetizing";
      PhaseLoading: return "loading";
      default: return "a descriptor write";
    endcase
  endfunction

  // Waits for a phase of a one-stripe job whose sensor stream began at first_beat. Each phase
  // is told from the ports: the transform runs between the stripe's last beat and the first
  // LPDDR read, coding from that read to the first mass-memory write.
  task automatic wait_phase(input int phase, input job_t job, input longint unsigned first_beat,
                            output bit reached);
    longint unsigned stripe_beats;
    longint unsigned deadline;
    int unsigned reads_before;
    int unsigned mass_before;
    int unsigned descriptors_before;
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    deadline = cycle + job_timeout(job);
    reads_before = u_lpddr.reads_accepted;
    mass_before = u_mass.writes_accepted;
    descriptors_before = descriptor_writes;
    case (phase)
      PhaseIngest: begin
        while (u_sensor.beats < first_beat + stripe_beats / 2 && cycle < deadline) wait_cycles(1);
        reached = u_sensor.beats < first_beat + stripe_beats;
      end
      PhaseTransform: begin
        while (u_sensor.beats < first_beat + stripe_beats && cycle < deadline) wait_cycles(1);
        wait_cycles(100);
        reached = u_lpddr.reads_accepted == reads_before && u_lpddr.writes.size() > 0;
      end
      PhaseCoding: begin
        while (!(u_lpddr.reads_accepted > reads_before + 4 && u_lpddr.reads.size() > 0 &&
                 u_lpddr.writes.size() > 0) && cycle < deadline) begin
          wait_cycles(1);
        end
        reached = cycle < deadline && u_mass.writes_accepted == mass_before;
      end
      PhasePacketizing: begin
        while (u_mass.writes_accepted < mass_before + 3 && cycle < deadline) wait_cycles(1);
        reached = cycle < deadline && descriptor_writes == descriptors_before;
      end
      // the first read of the first cube, long before any lane holds a cube
      PhaseLoading: begin
        while (u_lpddr.reads_accepted == reads_before && cycle < deadline) wait_cycles(1);
        reached = cycle < deadline && u_mass.writes_accepted == mass_before;
      end
      default: begin
        while (descriptor_writes == descriptors_before && cycle < deadline) wait_cycles(1);
        reached = cycle < deadline;
      end
    endcase
    tb_check(reached, $sformatf("stimulus did not land in %s", phase_name(phase)));
    $display("%s: %0d beats, %0d LPDDR reads, %0d mass writes, %0d descriptors, clock %0d",
             phase_name(phase), u_sensor.beats - first_beat, u_lpddr.reads_accepted - reads_before,
             u_mass.writes_accepted - mass_before, descriptor_writes - descriptors_before, cycle);
  endtask

  // reset in one phase of a job, then an APB read and a sensor beat in the first clock after
  // reset, then a whole job (DR-4)
  task automatic test_reset(input int phase);
    job_t earlier;
    job_t later;
    logic [31:0] data;
    bit slverr;
    bit reached;
    longint unsigned first_beat;
    program_rings(32'h0100_0000, 1024);
    earlier = make_job(0, PatternScene, 16, 1, JobLossless, 31);
    prepare(earlier);
    program_job(earlier);
    start_when_accepted(earlier, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    fork
      u_sensor.send_lines(earlier.slot, 0, StripeLines, earlier.bands);
      begin
        wait_phase(phase, earlier, first_beat, reached);
        consumer_on = 1'b0;
        $display("reset with %0d LPDDR reads and %0d writes, %0d mass writes in flight",
                 u_lpddr.reads.size(), u_lpddr.writes.size(), u_mass.writes.size());
        reset_engine(5);
      end
    join
    check_samples(earlier, 0);
    tb_forget_jobs();
    consumed = 0;
    expect_error_desc = -1;
    later = make_job(1, PatternScene, 32, 1, JobFixedRate, 32);
    prepare(later);

    // first clock after reset
    fork
      begin
        u_apb.read(RegId, data, slverr, 1'b1);
        tb_check(data == 32'h4C4D_0001 && !slverr, $sformatf(
                 "first APB read after reset gave %08x, PSLVERR %0b", data, slverr));
      end
      begin
        u_sensor.rate_permille = 1000;
        u_sensor.send_lines(later.slot, 0, 1, later.bands, 1'b1);
      end
    join
    expect_reg(RegStatus, 32'h7, 32'h6, "STATUS after reset");
    expect_reg(RegDescProd, '1, 0, "DESC_PROD after reset");
    expect_reg(RegDringWr, '1, 0, "DRING_WR after reset");
    expect_reg(RegStatDiscarded, '1, later.bands * Pixels,
               "STAT_DISCARDED after a line outside a job");
    program_rings(32'h0100_0000, 1024);
    consumer_on = 1'b1;
    run_job(later, 295);
  endtask

  // abort in one phase of a job, then a job with another band count and mode
  task automatic test_abort(input int phase, input int mode = JobLossless);
    job_t aborted;
    job_t later;
    logic [31:0] data;
    bit reached;
    bit idle;
    longint unsigned first_beat;
    program_rings(32'h0100_0000, 1024);
    aborted = make_job(0, PatternScene, 16, 1, mode, 91);
    later   = make_job(1, PatternScene, 32, 1, JobFixedRate, 92);
    prepare(aborted);
    program_job(aborted);
    start_when_accepted(aborted, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    fork
      u_sensor.send_lines(aborted.slot, 0, StripeLines, aborted.bands);
      begin
        wait_phase(phase, aborted, first_beat, reached);
        reg_write(RegCtrl, 32'h2);
      end
    join

    // the engine drains; what it published before the abort is checked by the consumer
    wait_idle(job_timeout(aborted), idle);
    tb_check(idle, "engine not idle after ABORT");
    wait_cycles(2000);
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();
    reg_read(RegStatus, data);
    tb_check(!data[StatusActive] && data[StatusEngineIdle], $sformatf(
             "STATUS %08x after an aborted job drained", data));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone], $sformatf("IRQ_STATUS %08x without job done after ABORT", data));
    expect_reg(RegErrorLog, 32'hFF, ReasonAborted, "abort reason");
    reg_write(RegIrqStatus, '1);
    $display("abort in %s: %0d of %0d packets published", phase_name(phase), consumed,
             aborted.packets);
    tb_check(consumed < aborted.packets, "every packet published although the job was aborted");
    if (mode == JobLossless) check_samples(aborted, 0);

    // an engine that did not drain would refuse the next START and hang the test to its watchdog
    if (!idle) return;

    // the rings continue at DRING_WR
    reg_read(RegDringWr, data);
    dring_rd = data;
    reg_write(RegDringRd, dring_rd);
    tb_ring_resync(data);
    consumer_on = 1'b1;
    run_job(later, 295);
  endtask

  // the second job has coefficient buffers and stream slots of its own and starts while the
  // first one still codes, so both layouts are in use at once
  task automatic test_overlap_layout();
    job_t earlier;
    job_t later;
    bit   idle;
    program_rings(32'h0100_0000, 1024);
    earlier = make_job(0, PatternScene, 16, 2, JobLossless, 27);
    later = make_job(1, PatternScene, 16, 1, JobFixedQuality, 28);
    later.slot_bytes = 65536;
    prepare(earlier);
    prepare(later);
    consumer_on = 1'b1;

    program_job(earlier);
    start_when_accepted(earlier, 100000);
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(earlier.slot, 0, earlier.stripes * StripeLines, earlier.bands);

    program_job(later);
    reg_write(RegCoefBase, LaterCoefBase);
    reg_write(RegStreamBase, LaterStreamBase);
    start_when_accepted(later, 200000);
    u_sensor.send_lines(later.slot, 0, later.stripes * StripeLines, later.bands);

    finish_job(earlier, 0, 1'b0);
    finish_job(later, earlier.packets, 1'b0);
    wait_idle(job_timeout(earlier), idle);
    tb_check(idle, "engine not idle after two overlapping jobs");
  endtask

  // a write response held back on the last cube's slot must hold the packetizer
  task automatic test_slow_response();
    job_t job;
    int unsigned slot_address;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 1, JobLossless, 41);
    slot_address = StreamBase + (256 * 0 + 15) * job.slot_bytes;
    u_lpddr.slow_lo = slot_address;
    u_lpddr.slow_hi = slot_address + job.slot_bytes;
    u_lpddr.slow_delay = 20000;
    consumer_on = 1'b1;
    run_job(job, 1000);
    tb_check(u_lpddr.slow_responses > 0, "no write reached the slow slot");
  endtask

  // an error response on one packet write, then on one descriptor write
  task automatic test_mass_error(input bit descriptor);
    job_t job;
    logic [31:0] data;
    bit reached;
    bit idle;
    int unsigned victim;
    int unsigned mass_writes;
    longint unsigned deadline;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 1, JobFixedRate, 51);
    prepare(job);
    victim = 5;
    if (descriptor) begin
      u_mass.write_error_lo = DescBase + 16 * victim;
      u_mass.write_error_hi = DescBase + 16 * victim + 16;
    end else begin
      // the first ring bytes of packet 5, placed by the model's packet lengths
      u_mass.write_error_lo = DringBase + tb_packet_offset(job.job_id, 0, victim);
      u_mass.write_error_hi = u_mass.write_error_lo + 16;
      expect_error_desc = victim;
    end
    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(job.slot, 0, StripeLines, job.bands);
    if (!descriptor) begin
      finish_job(job, 0);
      expect_reg(RegStatBusErrors, '1, 1, "STAT_BUS_ERRORS");
      expect_reg(RegErrorLog, 32'hFF, ReasonMassPacket, "payload error reason");
    end else begin
      wait_packets(victim, job_timeout(job), reached);

      // the job ends with the error and the packetizer writes nothing more until ABORT
      deadline = cycle + job_timeout(job);
      do begin
        wait_cycles(500);
        reg_read(RegStatus, data);
      end while (!data[StatusError] && cycle < deadline);
      tb_check(data[StatusError] && !data[StatusActive], $sformatf(
               "STATUS %08x after a descriptor error", data));
      wait_cycles(2000);
      mass_writes = u_mass.writes_accepted;
      wait_cycles(20000);
      tb_check(
          u_mass.writes_accepted == mass_writes, $sformatf(
          "%0d mass-memory writes after a descriptor error", u_mass.writes_accepted - mass_writes));
      consumer_on = 1'b0;
      wait_cycles(consume_interval + 1000);
      consume_once();
      tb_check(consumed == victim, $sformatf(
               "%0d packets published past a descriptor error at %0d", consumed, victim));
      expect_reg(RegDescProd, '1, victim, "DESC_PROD held at the failed descriptor");
      reg_read(RegStatus, data);
      tb_check(data[StatusError], $sformatf("STATUS %08x without the job error bit", data));
      reg_read(RegIrqStatus, data);
      tb_check(data[IrqJobError], $sformatf("IRQ_STATUS %08x without the job error bit", data));
      expect_reg(RegErrorLog, 32'hFF, ReasonMassDescriptor, "descriptor error reason");
      expect_reg(RegStatBusErrors, '1, 1, "STAT_BUS_ERRORS");
      tb_check(u_mass.write_errors_sent == 1, "descriptor error not sent");
      reg_write(RegCtrl, 32'h2);
      wait_idle(job_timeout(job), idle);
      tb_check(idle, "engine not idle after ABORT following a descriptor error");
      expect_reg(RegDescProd, '1, victim, "DESC_PROD after ABORT");
    end
  endtask

  // small rings and a slow consumer
  task automatic test_ring_full();
    job_t job;
    program_rings(4096, 4);
    job = make_job(0, PatternScene, 16, 2, JobFixedRate, 61);
    job.slot_bytes = 4096;
    job.budget = 16 * 1024;
    consume_interval = 3000;
    consume_batch = 1;
    consumer_on = 1'b1;
    run_job(job, 1000);
  endtask

  // the consumer stops until the engine drops a stripe for want of a buffer
  task automatic test_ring_drop();
    job_t job;
    logic [31:0] data;
    logic [31:0] dropped;
    bit dropped_seen;
    bit idle;
    int logged_stripe;
    int empty_stripes;
    int last_complete;
    program_rings(32'h0001_0000, 2);
    job = make_job(0, PatternScene, 16, 8, JobFixedRate, 63);
    job.slot_bytes = 32'h0001_0000;
    prepare(job);
    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b0;
    u_sensor.rate_permille = 1000;
    dropped_seen = 1'b0;
    logged_stripe = -1;
    fork
      u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      begin
        longint unsigned sent_all;
        sent_all = longint'(job.stripes) * StripeLines * job.bands * Pixels;
        while (!dropped_seen && u_sensor.beats < sent_all) begin
          wait_cycles(2000);
          reg_read(RegIrqStatus, data);
          dropped_seen = data[IrqDropped];
        end
        tb_check(dropped_seen, "no stripe dropped with the consumer stopped");
        reg_read(RegErrorLog, data);
        tb_check(32'(data[7:0]) == ReasonNoBuffer, $sformatf(
                 "ERROR_LOG %08x after the first drop, expected reason %0d", data, ReasonNoBuffer));
        logged_stripe = int'(data[23:8]);
        $display("stripe %0d dropped at clock %0d, consumer resumes", logged_stripe, cycle);
        reg_write(RegIrqStatus, 32'h1 << IrqDropped);
        consumer_on = 1'b1;
      end
    join
    wait_idle(job_timeout(job), idle);
    tb_check(idle, "engine not idle after the job");
    wait_cycles(2000);
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();

    // every stripe is whole or absent, and the stripes after the drop are whole
    empty_stripes = 0;
    last_complete = -1;
    for (int stripe = 0; stripe < job.stripes; stripe++) begin
      int published;
      published = tb_stripe_published(job.job_id, stripe);
      if (published == 0) begin
        empty_stripes++;
        tb_drop_stripe(job.job_id, stripe);
      end else begin
        tb_check(published == job.bands, $sformatf(
                 "stripe %0d: %0d of %0d packets", stripe, published, job.bands));
        last_complete = stripe;
      end
    end
    reg_read(RegStatDropped, dropped);
    $display("%0d stripes dropped, %0d without packets", dropped, empty_stripes);
    tb_check(int'(dropped) == empty_stripes, $sformatf(
             "STAT_DROPPED %0d with %0d stripes absent", dropped, empty_stripes));
    tb_check(logged_stripe >= 0 && tb_stripe_published(job.job_id, logged_stripe) == 0, $sformatf(
             "logged stripe %0d has packets", logged_stripe));
    tb_check(last_complete > logged_stripe, "no whole stripe after the drop");
    void'(tb_missing(job.job_id, 1));
    tb_budget_report(job.job_id, 0);
  endtask

  // fixed quality with the quality plane at the job's top plane, in the middle or at plane 0
  task automatic test_quality(input int bands, input int place);
    job_t job;
    int   top_planes;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, bands, 2, JobFixedQuality, 95);
    prepare(job);
    top_planes = tb_job_top_plane(job.job_id);
    tb_check(top_planes > 1, $sformatf("top plane count %0d", top_planes));
    case (place)
      0: job.quality = top_planes - 1;
      1: job.quality = top_planes / 2;
      default: job.quality = 0;
    endcase
    $display("quality plane %0d, top plane count %0d", job.quality, top_planes);
    consumer_on = 1'b1;
    run_job(job, bands > 16 ? 1000 : 295);
  endtask

  // one faulty line in the middle of a stripe, filled or trimmed by ingest
  task automatic test_line_fault(input int kind);
    job_t job;
    int unsigned filled;
    int unsigned discarded;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 1, JobLossless, 81);
    u_sensor.fault_kind = kind;
    u_sensor.fault_line = 13;
    u_sensor.fault_band = kind == FaultMissingBands ? 9 : 5;
    u_sensor.fault_length = kind == FaultShort ? 300 : 40;
    tb_fault(kind, u_sensor.fault_line, u_sensor.fault_band, u_sensor.fault_length);
    consumer_on = 1'b1;
    run_job(job, 295);
    case (kind)
      FaultShort: begin
        filled = Pixels - u_sensor.fault_length;
        discarded = 0;
      end
      FaultLong: begin
        filled = 0;
        discarded = u_sensor.fault_length;
      end
      default: begin
        filled = (job.bands - u_sensor.fault_band) * Pixels;
        discarded = 0;
      end
    endcase
    expect_reg(RegStatFilled, '1, filled, "STAT_FILLED");
    expect_reg(RegStatDiscarded, '1, discarded, "STAT_DISCARDED");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    tb_check((tb_stripe_flags(job.job_id, 0) & (kind == FaultLong ? 2 : 1)) != 0, $sformatf(
             "no packet of the stripe has the %s flag", kind == FaultLong ? "overlong" : "fill"));
  endtask

  // a burst of missing band-lines at 192 bands and the flight rate: 96 missing are filled,
  // 191 missing overflow the input FIFO and drop the stripe
  task automatic test_missing_burst(input int missing);
    job_t job;
    logic [31:0] data;
    bit idle;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 192, missing > 96 ? 2 : 1, JobLossless, 85);
    u_sensor.fault_kind = FaultMissingBands;
    u_sensor.fault_line = 13;
    u_sensor.fault_band = job.bands - missing;
    tb_fault(FaultMissingBands, u_sensor.fault_line, u_sensor.fault_band, 0);
    consumer_on = 1'b1;
    if (missing <= 96) begin
      run_job(job, 295);
      expect_reg(RegStatFilled, '1, missing * Pixels, "STAT_FILLED");
      expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
      tb_check((tb_stripe_flags(job.job_id, 0) & 1) != 0,
               "no packet of the stripe has the fill flag");
      return;
    end
    prepare(job);
    program_job(job);
    start_when_accepted(job, 100000);
    u_sensor.rate_permille = 295;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
    wait_idle(job_timeout(job), idle);
    tb_check(idle, "engine not idle after the job");
    wait_cycles(2000);
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();
    expect_reg(RegStatDropped, '1, 1, "STAT_DROPPED");
    expect_reg(RegErrorLog, 32'hFF_FFFF, ReasonOverflow, "overflow reason and stripe");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqDropped], $sformatf("IRQ_STATUS %08x without the drop bit", data));
    tb_check(tb_stripe_published(job.job_id, 0) == 0, "packets published from the dropped stripe");
    tb_drop_stripe(job.job_id, 0);
    void'(tb_missing(job.job_id, 1));
    check_samples(job, job.stripes - 1);
  endtask

  // LPDDR is held from before the first beat of a two-stripe job until after its last beat, so
  // the input FIFO overflows inside stripe 0 and is still full when stripe 1 begins. Stripe 1
  // then closes before its first beat and its drop carries no tag, which must end the job.
  task automatic test_overflow_last_stripe();
    job_t dropped_job;
    job_t next_job;
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] done_prod;
    bit done_seen;
    int unsigned ready_percent;
    int unsigned ar_ready_percent;
    int unsigned writes_before;
    int unsigned reads_before;
    longint unsigned stripe_beats;
    longint unsigned released;
    longint unsigned deadline;
    bit idle;
    program_rings(32'h0100_0000, 1024);
    dropped_job = make_job(0, PatternScene, 16, 2, JobLossless, 86);
    next_job = make_job(1, PatternScene, 16, 1, JobLossless, 87);
    prepare(dropped_job);
    stripe_beats = longint'(StripeLines) * dropped_job.bands * Pixels;
    consumer_on = 1'b1;

    // hold every LPDDR transfer across both stripes
    ready_percent = u_lpddr.ready_percent;
    ar_ready_percent = u_lpddr.ar_ready_percent;
    u_lpddr.ready_percent = 0;
    u_lpddr.ar_ready_percent = 0;
    wait_cycles(2);
    writes_before = u_lpddr.writes_accepted;
    reads_before  = u_lpddr.reads_accepted;
    program_job(dropped_job);
    start_when_accepted(dropped_job, 100000);
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(dropped_job.slot, 0, dropped_job.stripes * StripeLines, dropped_job.bands);
    wait_cycles(2000);
    tb_check(u_lpddr.writes_accepted == writes_before && u_lpddr.reads_accepted == reads_before,
             $sformatf(
             "LPDDR took %0d writes and %0d reads during the hold",
             u_lpddr.writes_accepted - writes_before,
             u_lpddr.reads_accepted - reads_before
             ));

    // The abort entry cannot enter the full FIFO while LPDDR is held, so no drop is logged yet.
    // A drop seen here means the FIFO drained during the hold and stripe 1 may have started.
    reg_read(RegStatDropped, data);
    reg_read(RegStatus, status);
    $display("hold ends at clock %0d: STAT_DROPPED %0d, STATUS %08x", cycle, data, status);
    tb_check(data == 0 && status[StatusActive], $sformatf(
             "FIFO drained during the hold: STAT_DROPPED %0d, STATUS %08x", data, status));

    // release, then the job must end at the drop of stripe 1
    u_lpddr.ready_percent = ready_percent;
    u_lpddr.ar_ready_percent = ar_ready_percent;
    released = cycle;
    deadline = cycle + job_timeout(dropped_job);
    do begin
      reg_read(RegIrqStatus, data);
      reg_read(RegDescProd, done_prod);
    end while (!data[IrqJobDone] && cycle < deadline);
    reg_read(RegStatus, status);
    $display("job %0d ended %0d clocks after the release, DESC_PROD %0d, STATUS %08x",
             dropped_job.job_id, cycle - released, done_prod, status);
    done_seen = data[IrqJobDone];
    tb_check(done_seen, $sformatf(
             "job %0d: no IRQ_STATUS bit 1 %0d clocks after the release",
             dropped_job.job_id,
             cycle - released
             ));
    tb_check(
        !status[StatusActive], $sformatf(
        "job %0d still active %0d clocks after the release", dropped_job.job_id, cycle - released));
    tb_check(!status[StatusError], $sformatf("STATUS %08x with the job error bit", status));

    // An untagged drop ends the job while stripe 0 still holds its record slot, because that
    // slot is freed only when the stripe's abort marker has left the transform.
    tb_check(!status[StatusEngineIdle], $sformatf(
             "STATUS %08x: the job ended on an idle engine, as after a tagged drop", status));

    // stripe 0 with its tag, then stripe 1 without one, the last entry of the log
    reg_read(RegErrorLog, data);
    $display("ERROR_LOG %08x: reason %0d, job %0d, stripe %0d", data, data[7:0], data[31:24],
             data[23:8]);
    tb_check(data == {8'(dropped_job.job_id), 16'd1, 8'(ReasonOverflow)}, $sformatf(
             "ERROR_LOG %08x, expected reason %0d for stripe 1 of job %0d",
             data,
             ReasonOverflow,
             dropped_job.job_id
             ));
    expect_reg(RegStatDropped, '1, 2, "STAT_DROPPED after both stripes");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDropped] && !data[IrqDescriptor] && !data[IrqJobError],
             $sformatf("IRQ_STATUS %08x after the dropped job", data));
    tb_check(irq, "irq_o low with job done pending and enabled");

    wait_idle(job_timeout(dropped_job), idle);
    tb_check(idle, "engine not idle after the dropped job");
    tb_drop_stripe(dropped_job.job_id, 0);
    tb_drop_stripe(dropped_job.job_id, 1);
    tb_check(tb_stripe_published(dropped_job.job_id, 0) == 0 && tb_stripe_published(
             dropped_job.job_id, 1) == 0, "packets published from a dropped stripe");
    void'(tb_missing(dropped_job.job_id, 1));
    expect_reg(RegStatPackets, '1, 0, "STAT_PACKETS after the dropped job");
    expect_reg(RegStatStripes, '1, 0, "STAT_STRIPES after the dropped job");
    expect_reg(RegStatDiscarded, '1, 0, "STAT_DISCARDED after the dropped job");
    expect_reg(RegStatSamples, '1, 32'(2 * stripe_beats), "STAT_SAMPLES after the dropped job");
    expect_reg(RegDescProd, '1, 0, "DESC_PROD after the dropped job");
    reg_write(RegIrqStatus, '1);

    // the next job runs clean
    run_job(next_job, 1000);
    expect_reg(RegStatDropped, '1, 2, "STAT_DROPPED after the next job");
    expect_reg(RegStatPackets, '1, next_job.packets, "STAT_PACKETS after the next job");
    expect_reg(RegStatStripes, '1, next_job.stripes, "STAT_STRIPES after the next job");
    if (done_seen) check_quiet_after_done(dropped_job.job_id, done_prod);
  endtask

  // counters of a long job, printed while it runs, to show which unit holds the rate back
  task automatic report_progress();
    logic [31:0] cubes;
    logic [31:0] packets;
    logic [31:0] stripes;
    logic [31:0] dropped;
    reg_read(RegStatCubes, cubes);
    reg_read(RegStatPackets, packets);
    reg_read(RegStatStripes, stripes);
    reg_read(RegStatDropped, dropped);
    $write("progress: clock %0d, %0d beats, %0d cubes coded, %0d packets, %0d stripes, ", cycle,
           u_sensor.beats, cubes, packets, stripes);
    $display("%0d dropped, LPDDR %0d reads %0d writes, %0d and %0d outstanding", dropped,
             u_lpddr.reads_accepted, u_lpddr.writes_accepted, u_lpddr.reads.size(),
             u_lpddr.writes.size());
  endtask

  `include "dv/top/tb_tests_errors.svh"

  // sustained input rate over a long job at a target rate in Msamples/s at 333 MHz
  // With badpix set, the job uses a map of about 1% bad elements in clusters over its bands.
  task automatic test_rate(input int bands, input int mode, input int stripes,
                           input int budget_per_band, input int target, input bit badpix = 1'b0,
                           input int priorities = 0);
    job_t job;
    longint unsigned start_cycle;
    logic [31:0] dropped;
    int unsigned permille;
    bit idle;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, bands, stripes, mode, 71);
    job.budget = bands * budget_per_band;
    if (priorities != 0) load_rate_priorities(priorities);
    if (badpix) begin
      write_clustered_map(bands);
      prepare_badpix(job, 1'b1);
      program_badpix_job(job, 1'b1);
    end else begin
      prepare(job);
      program_job(job);
    end
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    check_budget_fill = 1'b1;
    u_lpddr.read_latency_min = 40;
    u_lpddr.read_latency_max = 300;
    u_lpddr.ready_percent = 75;

    // the sensor offers slightly above the target, so the measured rate can be held to it
    if (!$value$plusargs("rate_permille=%d", permille)) permille = (target * 1000 + 332) / 333 + 5;
    u_sensor.rate_permille = permille;
    start_cycle = cycle;
    progress_on = 1'b1;
    fork
      while (progress_on) begin
        wait_cycles(ProgressInterval);
        if (progress_on) report_progress();
      end
    join_none
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
    wait_idle(job_timeout(job), idle);
    progress_on = 1'b0;
    tb_check(idle, "engine not idle after the job");
    wait_cycles(2000);
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();
    reg_read(RegStatDropped, dropped);
    tb_check(dropped == 0, $sformatf(
             "%0d stripes dropped at %0d samples per 1,000 clocks", dropped, permille));
    void'(tb_missing(job.job_id, 1));
    if (mode == JobFixedRate) tb_budget_report(job.job_id, 1);
    if (mode == JobLossless) check_samples(job, job.stripes);
    if (badpix) expect_ingest_counts('{job.job_id}, "rate with the map");
    if (priorities != 0) check_priority_headers(job, rate_table());
    report_rate(mode == JobLossless ? "lossless" : "fixed rate", job, start_cycle, target);
  endtask

  `include "dv/top/tb_tests_97.svh"
  `include "dv/top/tb_tests_flush.svh"
  `include "dv/top/tb_tests_random.svh"
  `include "dv/top/tb_tests_header.svh"
  `include "dv/top/tb_tests_abort.svh"
  `include "dv/top/tb_tests_jobend.svh"
  `include "dv/top/tb_tests_badpix.svh"
  `include "dv/top/tb_tests_roi.svh"

  initial begin
    rst_n = 1'b1;
    consume_interval = 500;
    consume_batch = 0;
    consumer_on = 1'b0;
    expect_error_desc = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "main16_lossless";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // random_jobs_N is random_jobs with seed N, so that the test lists can name seeds
    if (test_name.len() > 12 && test_name.substr(0, 11) == "random_jobs_") begin
      seed = test_name.substr(12, test_name.len() - 1).atoi();
      test_name = "random_jobs";
    end
    tb_seed(seed);

    // The generator's seeds N and N + 1 give one sequence, one draw apart, so random_jobs
    // spreads its seeds far apart in that sequence.
    if (test_name == "random_jobs") tb_seed(seed * 32'h9E37_79B1);
    $display("test %s, seed %0d", test_name, seed);

    // power-on reset falls before the first clock edge, so that rst_ni itself has an edge
    #(HalfPeriod / 2) rst_n = 1'b0;
    wait_cycles(10);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(4);

    // a name ending in _decerr runs its test with DECERR answers in place of SLVERR
    if (test_name.len() > 7 &&
        test_name.substr(test_name.len() - 7, test_name.len() - 1) == "_decerr") begin
      u_lpddr.decode_errors = 1'b1;
      u_mass.decode_errors = 1'b1;
      test_name = test_name.substr(0, test_name.len() - 8);
      $display("errors answered with DECERR, test %s", test_name);
    end

    // one call site per task, because the simulator build copies a task into every caller
    case (test_name)
      "registers": test_registers();
      "main16_lossless", "main16_rate", "main64_lossless", "main192_lossless", "main192_rate",
      "random_start": begin
        int bands;
        bands = test_name == "main64_lossless" ? 64 :
            test_name.substr(0, 6) == "main192" ? 192 : 16;
        test_main(bands,
                  test_name == "main16_lossless" || test_name == "main64_lossless" ||
                  test_name == "main192_lossless" ? JobLossless : JobFixedRate,
                  test_name == "random_start" || bands == 64 ? 1 : 2,
                  test_name == "main16_lossless" || test_name == "main192_rate" ? 295 : 1000);
      end
      "zero_region", "hot_pixel": begin
        test_pattern(test_name == "zero_region" ? PatternZeroSegment : PatternHotPixel,
                     test_name == "zero_region" ? 32 : 16, JobLossless);
      end
      "tiny_budget": test_tiny_budget();
      "flush_cut": test_flush_cut();
      "back_to_back": test_back_to_back();
      "slow_response": test_slow_response();
      "payload_error", "descriptor_error": test_mass_error(test_name == "descriptor_error");
      "ring_full": test_ring_full();
      "ring_drop": test_ring_drop();
      "ecc_single", "ecc_double_line_store", "ecc_double_cube_store", "ecc_double_pixel_list",
      "lpddr_error_cube_writer", "lpddr_error_stream_writer", "lpddr_error_cube_loader",
      "lpddr_error_packetizer", "ecc_ingest_fifo", "ecc_column_store", "ecc_tail_store",
      "ecc_line_store_level2", "ecc_line_store_level3", "ecc_row_buffer", "ecc_staging_buffer",
      "ecc_octree_store", "ecc_set_queue", "ecc_point_ram", "ecc_point_data", "ecc_read_buffer",
      "ecc_packet_buffer", "ecc_report_store", "ecc_spectral_levels", "ecc_histogram",
      "lpddr_error_later_stripes":
      test_errors(test_name);
      "short_line", "long_line", "missing_bands": begin
        test_line_fault(
            test_name == "short_line" ? FaultShort :
                        test_name == "long_line" ? FaultLong : FaultMissingBands);
      end
      "missing96_192", "missing191_192":
      test_missing_burst(test_name == "missing96_192" ? 96 : 191);
      "overflow_last_stripe": test_overflow_last_stripe();
      "quality_top", "quality_middle", "quality_zero", "quality192_middle": begin
        test_quality(test_name == "quality192_middle" ? 192 : 16,
                     test_name == "quality_top" ? 0 : test_name == "quality_zero" ? 2 : 1);
      end
      "reset_ingest", "reset_transform", "reset_coding", "reset_packetizing", "reset_descriptor",
      "abort_ingest", "abort_transform", "abort_coding", "abort_packetizing": begin
        string place;
        int phase;
        place = test_name.substr(6, test_name.len() - 1);
        phase = place == "ingest" ? PhaseIngest : place == "transform" ? PhaseTransform :
            place == "coding" ? PhaseCoding : place == "packetizing" ? PhasePacketizing :
            PhaseDescriptor;
        if (test_name.substr(0, 4) == "reset") test_reset(phase);
        else test_abort(phase);
      end
      "abort_loading_rate": test_abort(PhaseLoading, JobFixedRate);
      "abort_lanes_busy", "abort_read_backpressure", "abort_write_backpressure",
      "abort_write_backpressure_lpddr":
      test_abort_bound(abort_point(test_name));
      "overlap_layout": test_overlap_layout();
      "rate_fixed_half", "rate_fixed_one", "rate_fixed_two", "rate_lossless",
      "rate_badpix_fixed_half", "rate_badpix_fixed_one", "rate_badpix_fixed_two",
      "rate_badpix_lossless", "rate_roi_mixed_half", "rate_roi_mixed_one", "rate_roi_mixed_two",
      "rate_roi_top_half", "rate_roi_top_one", "rate_roi_top_two",
      "rate192_fixed_half", "rate192_fixed_one", "rate192_fixed_two", "rate192_lossless": begin
        int budget_per_band;
        string rate;
        bit lossless;
        bit wide;
        rate = test_name.substr(test_name.len() - 4, test_name.len() - 1);
        lossless = rate == "less";
        budget_per_band = rate == "half" ? 1024 : rate == "_two" ? 4096 : 2048;
        // a 192-band stripe takes about 10 million clocks at the target rate, so the 192-band
        // runs are cut to 4 stripes at 1.0 bit per sample and 2 stripes otherwise
        wide = test_name.substr(0, 6) == "rate192";
        test_rate(wide ? 192 : 16, lossless ? JobLossless : JobFixedRate,
                  !wide ? 16 : rate == "_one" ? 4 : 2, budget_per_band, lossless ? 50 : 100,
                  test_name.substr(0, 10) == "rate_badpix",
                  test_name.substr(0, 13) == "rate_roi_mixed" ? PriorityMixed :
                  test_name.substr(0, 11) == "rate_roi_top" ? PriorityTop : PriorityNone);
      end
      "main16_97_rate", "main16_97_quality", "main192_97_rate", "quality192_97": begin
        test_main_97(test_name.substr(0, 5) == "main16" ? 16 : 192,
                     test_name.substr(test_name.len() - 4, test_name.len() - 1) == "rate" ?
                         JobFixedRate : JobFixedQuality);
      end
      "filter_switch": test_filter_switch();
      "random_jobs": test_random_jobs();
      "header_job": test_header_job();
      "last_stripe_dropped_pending": test_last_stripe_dropped_pending();
      "stats_truncated_overlong": test_stats_truncated_overlong();
      "badpix_edges", "badpix_fill", "badpix_random", "badpix_random64", "badpix_random256",
      "badpix_back_to_back", "badpix_access", "badpix_reset", "badpix_random_start",
      "ecc_badpix_map":
      test_badpix(test_name);
      "roi_mixed", "roi_all_top", "roi_single", "roi_clamp", "roi_quality_zero",
      "roi_back_to_back", "roi_budget_edges", "roi_small_slot":
      test_roi(test_name);
      default: tb_check(0, {"unknown test ", test_name});
    endcase

    summary();
  end

  task automatic summary();
    int unsigned failures;
    consumer_on = 1'b0;
    check_bus_counters(test_name);
    tb_samples_summary();
    failures = tb_failed() + u_lpddr.assert_failures + u_mass.assert_failures +
        u_sensor.assert_failures + u_apb.assert_failures;
    $display("lpddr: %0d reads, %0d writes, peak %0d and %0d outstanding; mass: %0d writes",
             u_lpddr.reads_accepted, u_lpddr.writes_accepted, u_lpddr.peak_reads,
             u_lpddr.peak_writes, u_mass.writes_accepted);
    $display("%0d clocks", cycle);
    $display("%0d passed, %0d failed", tb_passed(), failures);
    $finish;
  endtask

  // a test that hangs still ends with its closing line
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) limit = 64'd40_000_000;
    wait (cycle >= limit);
    tb_check(1'b0, $sformatf("watchdog: test still running after %0d clocks", limit));
    summary();
  end

endmodule
