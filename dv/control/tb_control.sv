module tb;

  import lmj_pkg::*;
  import tb_random::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Lanes = Cfg.num_lanes;
  localparam int unsigned Slots = Cfg.record_slots;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  always #1 clk_i = ~clk_i;

  // device under test
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  logic abort;
  logic ingest_idle;
  logic dwt_idle;
  logic pipeline_idle;
  logic job_start;
  stripe_rec_t job_rec;
  logic [15:0] job_stripes;
  logic [31:0] idle_timeout;
  logic grant;
  tag_t grant_tag;
  logic [1:0] grant_buffer;
  logic take;
  logic rec_write;
  tag_t rec_tag;
  stripe_rec_t rec;
  logic flag_valid;
  tag_t flag_tag;
  stripe_flags_t flag_set;
  logic drop_valid;
  logic sample_taken;
  logic band_line_taken;
  logic [Lanes-1:0] cube_coded;
  int unsigned stripes_published;
  logic log_valid;
  ingest_log_e log_reason;
  logic drop_tagged;
  tag_t drop_tag;
  logic [15:0] log_stripe;
  logic drop_last;
  logic discarded;
  logic filled;
  coef_done_t coef_done;
  tag_event_t loader_error;
  tag_event_t stream_error;
  tag_event_t read_error;
  logic release_buffer;
  logic [1:0] release_id;
  ecc_event_t [EccUnits-1:0] ecc;
  logic lpddr_read_error;
  logic lpddr_write_error;
  stripe_rec_t [Slots-1:0] records;
  logic [Lanes-1:0] lane_free;
  logic job_valid;
  logic job_ready;
  cube_job_t job;
  logic order_valid;
  logic order_ready;
  tag_t order_tag;
  logic [31:0] dring_base;
  logic [31:0] dring_size;
  logic [31:0] dring_rd;
  logic [31:0] desc_base;
  logic [31:0] desc_count;
  logic [15:0] desc_cons;
  logic [31:0] dring_wr;
  logic [15:0] desc_prod;
  logic publish;
  tag_t publish_tag;
  logic publish_stripe_end;
  logic publish_job_end;
  logic publish_truncated;
  logic publish_overlong;
  saturated_count_t saturated;
  logic packet_error;
  tag_t packet_error_tag;
  logic desc_error;
  tag_t desc_error_tag;
  logic packetizer_idle;
  logic sample_replaced;
  map_req_t map_req;
  map_rsp_t map_rsp = '0;
  weight_query_t weight_query;
  weight_t weight_answer;

  lmj_control #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .apb_req_i            (apb_req),
      .apb_rsp_o            (apb_rsp),
      .irq_o                (irq),
      .abort_o              (abort),
      .draining_o           (),
      .ingest_idle_i        (ingest_idle),
      .dwt_idle_i           (dwt_idle),
      .pipeline_idle_i      (pipeline_idle),
      .job_start_o          (job_start),
      .job_rec_o            (job_rec),
      .job_stripes_o        (job_stripes),
      .idle_timeout_o       (idle_timeout),
      .stripe_grant_o       (grant),
      .stripe_grant_tag_o   (grant_tag),
      .stripe_grant_buffer_o(grant_buffer),
      .stripe_take_i        (take),
      .rec_write_i          (rec_write),
      .rec_tag_i            (rec_tag),
      .rec_i                (rec),
      .flag_valid_i         (flag_valid),
      .flag_tag_i           (flag_tag),
      .flag_set_i           (flag_set),
      .fill_segments_i      (16'h0000),
      .fill_columns_i       (16'h0000),
      .drop_valid_i         (drop_valid),
      .drop_tagged_i        (drop_tagged),
      .drop_tag_i           (drop_tag),
      .drop_last_i          (drop_last),
      .sample_taken_i       (sample_taken),
      .band_line_taken_i    (band_line_taken),
      .cube_coded_i         (cube_coded),
      .ingest_log_valid_i   (log_valid),
      .ingest_log_reason_i  (log_reason),
      .ingest_log_stripe_i  (log_stripe),
      .sample_discarded_i   (discarded),
      .sample_filled_i      (filled),
      .sample_replaced_i    (sample_replaced),
      .coef_done_i          (coef_done),
      .saturated_i          (saturated),
      .loader_error_i       (loader_error),
      .stream_error_i       (stream_error),
      .read_error_i         (read_error),
      .buffer_release_i     (release_buffer),
      .buffer_release_id_i  (release_id),
      .ecc_i                (ecc),
      .lpddr_read_error_i   (lpddr_read_error),
      .lpddr_write_error_i  (lpddr_write_error),
      .records_o            (records),
      .lane_free_i          (lane_free),
      .job_valid_o          (job_valid),
      .job_ready_i          (job_ready),
      .job_o                (job),
      .order_valid_o        (order_valid),
      .order_ready_i        (order_ready),
      .order_tag_o          (order_tag),
      .dring_base_o         (dring_base),
      .dring_size_o         (dring_size),
      .dring_rd_o           (dring_rd),
      .desc_base_o          (desc_base),
      .desc_count_o         (desc_count),
      .desc_cons_o          (desc_cons),
      .dring_wr_i           (dring_wr),
      .desc_prod_i          (desc_prod),
      .publish_i            (publish),
      .publish_tag_i        (publish_tag),
      .publish_stripe_end_i (publish_stripe_end),
      .publish_job_end_i    (publish_job_end),
      .publish_truncated_i  (publish_truncated),
      .publish_overlong_i   (publish_overlong),
      .packet_error_i       (packet_error),
      .packet_error_tag_i   (packet_error_tag),
      .desc_error_i         (desc_error),
      .desc_error_tag_i     (desc_error_tag),
      .packetizer_idle_i    (packetizer_idle),
      .map_req_o            (map_req),
      .map_rsp_i            (map_rsp),
      .weight_query_i       (weight_query),
      .weight_o             (weight_answer)
  );

  // share unit alone, against the reference
  logic share_start;
  logic [31:0] share_budget;
  logic [8:0] share_bands;
  logic [7:0] share_cap;
  logic share_busy;
  logic share_done;
  logic [31:0] share_cap_bytes;

  lmj_ctrl_share u_share (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (share_start),
      .budget_i     (share_budget),
      .bands_i      (share_bands),
      .cap_i        (share_cap),
      .busy_o       (share_busy),
      .done_o       (share_done),
      .cap_bytes_o  (share_cap_bytes)
  );

  // priority caps unit alone
  logic caps_clear;
  logic caps_start;
  weight_table_t caps_table;
  logic [8:0] caps_bands;
  logic [7:0] caps_cap;
  logic caps_busy;
  logic caps_done;
  weight_caps_t caps_result;

  lmj_ctrl_weight_caps u_caps (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(caps_clear),
      .start_i(caps_start),
      .table_i(caps_table),
      .bands_i(caps_bands),
      .cap_i  (caps_cap),
      .busy_o (caps_busy),
      .done_o (caps_done),
      .caps_o (caps_result)
  );

  // share unit with the four eleven-bit caps of dispatch
  logic wide_start;
  logic [31:0] wide_budget;
  logic [8:0] wide_bands;
  weight_caps_t wide_caps;
  logic wide_busy;
  logic wide_done;
  logic [Weights-1:0][31:0] wide_cap_bytes;

  lmj_ctrl_share #(
      .Caps    (Weights),
      .CapWidth(WeightCapWidth)
  ) u_share_wide (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (wide_start),
      .budget_i   (wide_budget),
      .bands_i    (wide_bands),
      .cap_i      (wide_caps),
      .busy_o     (wide_busy),
      .done_o     (wide_done),
      .cap_bytes_o(wide_cap_bytes)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  generator rng;
  int unsigned seed;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // apb master
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata,
                            output logic error, output int unsigned waits);
    apb_req.paddr <= addr;
    apb_req.pwrite <= write;
    apb_req.pwdata <= wdata;
    apb_req.pstrb <= write ? strb : 4'h0;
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

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    int unsigned waits;
    apb_access(write, addr, wdata, strb, rdata, error, waits);
    check(waits == 1, $sformatf("one wait state at %03x", addr));
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] unused;
    logic error;
    apb(1'b1, addr, value, 4'hf, unused, error);
    check(!error, $sformatf("write %03x accepted", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value);
    logic error;
    apb(1'b0, addr, '0, 4'h0, value, error);
    check(!error, $sformatf("read %03x accepted", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] want, input string what);
    logic [31:0] value;
    read_reg(addr, value);
    check(value == want, $sformatf("%s: %03x reads %08x, expected %08x", what, addr, value, want));
  endtask

  // register map from the interface specification
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    bit writable;
  } reg_t;

  reg_t reg_map[$] = '{
      '{12'h000, 32'h4c4d_0001, 32'h0, 0},
      '{12'h004, 32'h0001_0000, 32'h0, 0},
      '{12'h00c, 32'h0000_0006, 32'h0, 0},
      '{12'h010, 32'd16, 32'h0000_01ff, 1},
      '{12'h014, 32'h0008_0000, 32'h01ff_1f13, 1},
      '{12'h018, 32'd1, 32'h0000_ffff, 1},
      '{12'h01c, 32'd0, 32'hffff_ffff, 1},
      '{12'h020, 32'd0, 32'h0000_00ff, 1},
      '{12'h024, 32'd0, 32'hffff_f000, 1},
      '{12'h028, 32'd0, 32'hffff_f000, 1},
      '{12'h02c, 32'h0001_0000, 32'hffff_f000, 1},
      '{12'h030, 32'd0, 32'hffff_fff0, 1},
      '{12'h034, 32'h0010_0000, 32'hffff_ffff, 1},
      '{12'h038, 32'd0, 32'h0, 0},
      '{12'h03c, 32'd0, 32'hffff_ffff, 1},
      '{12'h040, 32'd0, 32'hffff_fff0, 1},
      '{12'h044, 32'd64, 32'hffff_ffff, 1},
      '{12'h048, 32'd0, 32'h0, 0},
      '{12'h04c, 32'd0, 32'h0000_ffff, 1},
      '{12'h050, 32'd0, 32'h0, 1},
      '{12'h054, 32'd0, 32'h0000_003f, 1},
      '{12'h058, 32'd0, 32'h0, 0},
      '{12'h05c, 32'd0, 32'hffff_ffff, 1},
      '{12'h060, 32'd0, 32'h0, 0},
      '{12'h064, 32'd0, 32'h0, 0},
      '{12'h068, 32'd0, 32'h0, 0},
      '{12'h06c, 32'd0, 32'h0, 0},
      '{12'h070, 32'd0, 32'h0, 0},
      '{12'h074, 32'd0, 32'h0, 0},
      '{12'h078, 32'd0, 32'h0, 0},
      '{12'h07c, 32'd0, 32'h0, 0},
      '{12'h080, 32'd0, 32'h0, 0},
      '{12'h084, 32'd0, 32'h0, 0},
      '{12'h088, 32'd0, 32'h0, 0},
      '{12'h08c, 32'd0, 32'h0, 0},
      '{12'h090, 32'd0, 32'h0, 0},
      '{12'h094, 32'd0, 32'h0, 0},
      '{12'h098, 32'd0, 32'h0, 0},
      '{12'h09c, 32'd0, 32'h0, 0},
      '{12'h0a0, 32'd0, 32'h0, 0},
      '{12'h0a4, 32'd0, 32'h0, 0},
      '{12'h0a8, 32'd0, 32'h0000_0fff, 1},
      '{12'h0b0, 32'd0, 32'hffff_ffff, 1},
      '{12'h0b4, 32'd0, 32'hffff_ffff, 1},
      '{12'h0b8, 32'd0, 32'hffff_ffff, 1},
      '{12'h0bc, 32'd0, 32'hffff_ffff, 1},
      '{12'h0c0, 32'd0, 32'hffff_ffff, 1},
      '{12'h0c4, 32'd0, 32'hffff_ffff, 1},
      '{12'h0c8, 32'd0, 32'hffff_ffff, 1},
      '{12'h0cc, 32'd0, 32'hffff_ffff, 1},
      '{12'h0d0, 32'd0, 32'hffff_ffff, 1},
      '{12'h0d4, 32'd0, 32'hffff_ffff, 1},
      '{12'h0d8, 32'd0, 32'hffff_ffff, 1},
      '{12'h0dc, 32'd0, 32'hffff_ffff, 1},
      '{12'h0e0, 32'd0, 32'hffff_ffff, 1},
      '{12'h0e4, 32'd0, 32'hffff_ffff, 1},
      '{12'h0e8, 32'd0, 32'hffff_ffff, 1},
      '{12'h0ec, 32'd0, 32'hffff_ffff, 1}
  };

  task automatic expect_start(input bit accepted, input string what, input logic [7:0] reason = 8'd6);
    logic [31:0] status;
    logic [31:0] log_value;
    logic [31:0] irq_status;
    logic [31:0] job_id;
    int unsigned waits;
    bit seen;
    read_reg(12'h020, job_id);
    write_reg(12'h050, 32'h3f);
    fork
      write_reg(12'h008, 32'h1);
      begin
        seen = 1'b0;
        for (waits = 0; waits < 8; waits++) begin
          @(posedge clk_i);
          if (job_start) seen = 1'b1;
        end
      end
    join
    check(seen == accepted, $sformatf("%s: start %s", what, accepted ? "accepted" : "refused"));
    read_reg(12'h00c, status);
    read_reg(12'h050, irq_status);
    check(status[3] == !accepted, $sformatf("%s: status refused bit", what));
    check(irq_status[5] == !accepted, $sformatf("%s: refused interrupt", what));
    if (!accepted) begin
      read_reg(12'h058, log_value);
      check(log_value == {job_id[7:0], 16'h0, reason}, $sformatf("%s: error log %08x", what, log_value
            ));
    end
  endtask

  task automatic pulse_abort_and_drain();
    write_reg(12'h008, 32'h2);
    repeat (20) @(posedge clk_i);
  endtask

  // a stripe as ingest and the cube writer would present it
  task automatic start_stripe(input int unsigned stripe, input bit last, input mode_e mode,
                              input int unsigned budget, input int unsigned bands,
                              input logic [7:0] cap, output tag_t tag, output logic [1:0] buffer);
    stripe_rec_t record;
    while (!grant) @(posedge clk_i);
    tag = grant_tag;
    buffer = grant_buffer;
    take <= 1'b1;
    @(posedge clk_i);
    take <= 1'b0;
    record = '0;
    record.valid = 1'b1;
    record.job = 8'h5a;
    record.stripe = 16'(stripe);
    record.last_stripe = last;
    record.bands = 9'(bands);
    record.mode = mode;
    record.budget = budget;
    record.cube_cap = cap;
    record.coef_buffer = buffer;
    record.stream_area = stripe[0];
    record.layout = job_rec.layout;
    record.badpix = job_rec.badpix;
    rec_write <= 1'b1;
    rec_tag <= tag;
    rec <= record;
    @(posedge clk_i);
    rec_write <= 1'b0;
  endtask

  task automatic finish_coefficients(input tag_t tag);
    coef_done <= '{valid: 1'b1, tag: tag, lpddr_error: 1'b0, saturated: 1'b1};
    @(posedge clk_i);
    coef_done <= '0;
  endtask

  // Events driven between clock edges. The job done interrupt (IRQ_ENABLE bit 1 alone) must
  // rise exactly two clocks after the event: IRQ_STATUS takes the cause at the first edge and
  // irq_o follows it at the second.
  task automatic expect_job_done(input bit done, input string what);
    @(negedge clk_i);
    publish = 1'b0;
    publish_stripe_end = 1'b0;
    publish_job_end = 1'b0;
    drop_valid = 1'b0;
    drop_tagged = 1'b0;
    drop_last = 1'b0;
    coef_done = '0;
    check(!irq, $sformatf("%s: no job done ahead of the event", what));
    @(negedge clk_i);
    if (done) check(irq, $sformatf("%s: job done raised", what));
    else check(!irq, $sformatf("%s: job done still clear", what));
  endtask

  task automatic publish_packet(input tag_t tag, input bit stripe_end, input bit job_end,
                                input bit done, input string what);
    @(negedge clk_i);
    publish = 1'b1;
    publish_tag = tag;
    publish_stripe_end = stripe_end;
    publish_job_end = job_end;
    expect_job_done(done, what);
  endtask

  task automatic drop_last_stripe(input bit with_tag, input tag_t tag, input bit done,
                                  input string what);
    @(negedge clk_i);
    drop_valid = 1'b1;
    drop_tagged = with_tag;
    drop_tag = tag;
    drop_last = 1'b1;
    expect_job_done(done, what);
  endtask

  task automatic end_dropped_coefficients(input tag_t tag, input bit done, input string what);
    @(negedge clk_i);
    coef_done = '{valid: 1'b1, tag: tag, lpddr_error: 1'b0, saturated: 1'b0};
    expect_job_done(done, what);
  endtask

  // a loaded stripe gives its coefficient buffer back, and the grant settles after it
  task automatic release_coefficients(input logic [1:0] buffer);
    release_buffer <= 1'b1;
    release_id <= buffer;
    @(posedge clk_i);
    release_buffer <= 1'b0;
    repeat (2) @(posedge clk_i);
  endtask

  task automatic expect_active(input bit active, input string what);
    logic [31:0] status;
    read_reg(12'h00c, status);
    check(status[0] == active, $sformatf("%s: STATUS bit 0 %0d", what, status[0]));
  endtask

  // Bad-pixel map model. It answers a request 1 to 4 clocks after the request rises, with a
  // word of the map for a read and a random word for a write, whose data the DUT must not show.
  generator map_rng;
  logic [31:0] map_words[MapWords];
  int unsigned map_requests = 0;
  int unsigned map_wait = 0;
  int unsigned map_timing_errors = 0;
  logic map_done_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      map_rsp <= '0;
      map_wait = 0;
    end else if (map_rsp.done) begin
      map_rsp <= '0;
    end else if (map_req.valid) begin
      if (map_wait == 0) begin
        map_wait = 1 + map_rng.below(4);
        map_requests++;
      end
      map_wait--;
      if (map_wait == 0) begin
        map_rsp.done <= 1'b1;
        map_rsp.data <= map_req.write ? map_rng.next() : map_words[map_req.index];
        if (map_req.write) map_words[map_req.index] = map_req.data;
      end
    end
  end

  // PREADY of a BADPIX_DATA access that is not refused comes exactly in the clock after done
  always @(posedge clk_i) begin
    if (rst_ni && map_done_seen != (apb_rsp.pready && apb_req.paddr == 12'h0ac
                                    && !apb_rsp.pslverr)) begin
      map_timing_errors++;
    end
    map_done_seen <= map_rsp.done;
  end

  task automatic map_access(input bit write, input logic [31:0] wdata, input logic [3:0] strb,
                            output logic [31:0] rdata, input string what);
    logic error;
    int unsigned waits;
    apb_access(write, 12'h0ac, wdata, strb, rdata, error, waits);
    check(!error, $sformatf("%s: BADPIX_DATA access accepted", what));
    check(waits >= 3 && waits <= 6, $sformatf("%s: %0d wait states", what, waits));
    if (write) check(rdata == '0, $sformatf("%s: write reads 0", what));
  endtask

  task automatic expect_refused(input bit write, input logic [11:0] addr, input string what);
    logic [31:0] rdata;
    logic error;
    apb(write, addr, 32'hffff_ffff, 4'hf, rdata, error);
    if (write) check(error && rdata == '0, $sformatf("%s: write of %03x refused", what, addr));
    else check(error && rdata == '0, $sformatf("%s: read of %03x refused", what, addr));
  endtask

  // lane model: a cube lands in the idle buffer a few clocks after dispatch
  cube_job_t jobs_seen[$];
  int unsigned lane_busy[Lanes];

  always @(posedge clk_i) begin
    if (job_valid && job_ready) jobs_seen.push_back(job);
  end

  function automatic longint unsigned reference_cap(
      input int unsigned budget, input int unsigned bands, input int unsigned cap);
    int unsigned share;
    int unsigned limit;
    longint unsigned product;
    share = (budget / bands) & ~32'd15;
    limit = (share < 48) ? 0 : share - 48;
    product = (longint'(cap) * longint'(limit)) / 4;
    return (product > 64'hffff_ffff) ? 64'hffff_ffff : product;
  endfunction

  // priorities from the interface chapter: cube c = 16k + j in bits 2j+1:2j of register k
  function automatic int unsigned table_weight(input weight_table_t table_value,
                                               input int unsigned cube);
    return int'(table_value[cube/16][2*(cube%16)+:2]);
  endfunction

  function automatic weight_caps_t reference_caps(input weight_table_t table_value,
                                                  input int unsigned bands,
                                                  input int unsigned cap);
    int unsigned sum;
    weight_caps_t caps;
    sum = 0;
    for (int unsigned cube = 0; cube < bands; cube++) sum += 1 << table_weight(table_value, cube);
    for (int unsigned weight = 0; weight < Weights; weight++) begin
      caps[weight] = 11'((cap * (1 << weight) * bands) / sum);
    end
    return caps;
  endfunction

  function automatic weight_table_t random_table(input int unsigned kind);
    weight_table_t table_value;
    int unsigned cube;
    table_value = '0;
    case (kind)
      0: table_value = '0;
      1: table_value = '1;
      2: foreach (table_value[segment]) table_value[segment] = rng.next();
      3: begin
        cube = rng.below(256);
        table_value[cube/16][2*(cube%16)+:2] = 2'd3;
      end
      default: begin
        foreach (table_value[segment]) table_value[segment] = rng.next() & rng.next() & rng.next();
      end
    endcase
    return table_value;
  endfunction

  task automatic write_table(input weight_table_t table_value);
    for (int unsigned segment = 0; segment < 16; segment++) begin
      write_reg(12'h0b0 + 12'(4 * segment), table_value[segment]);
    end
  endtask

  // a stripe recorded from the job context, as ingest records it
  task automatic start_job_stripe(input int unsigned stripe, input bit last, output tag_t tag,
                                  output logic [1:0] buffer);
    stripe_rec_t record;
    while (!grant) @(posedge clk_i);
    tag = grant_tag;
    buffer = grant_buffer;
    take <= 1'b1;
    @(posedge clk_i);
    take <= 1'b0;
    record = job_rec;
    record.stripe = 16'(stripe);
    record.last_stripe = last;
    record.coef_buffer = buffer;
    record.stream_area = stripe[0];
    rec_write <= 1'b1;
    rec_tag <= tag;
    rec <= record;
    @(posedge clk_i);
    rec_write <= 1'b0;
  endtask

  function automatic int unsigned jobs_of(input tag_t tag);
    int unsigned count;
    count = 0;
    foreach (jobs_seen[index]) if (jobs_seen[index].tag == tag) count++;
    return count;
  endfunction

  // A stripe's coefficients end, its cubes go out, and its last packet frees slot and area. The
  // transform of a stripe takes far longer than the caps, so its end comes at least 30 clocks
  // after its record.
  task automatic dispatch_stripe(input tag_t tag, input logic [1:0] buffer,
                                 input int unsigned bands, input bit job_end);
    int unsigned clocks;
    repeat (30) @(posedge clk_i);
    finish_coefficients(tag);
    clocks = 0;
    while (jobs_of(tag) < bands && clocks < 20 * bands + 500) begin
      @(posedge clk_i);
      lane_free = (lane_free == 0) ? 4'b1111 : 4'b0000;
      clocks++;
    end
    lane_free = 4'b1111;
    release_coefficients(buffer);
    publish <= 1'b1;
    publish_tag <= tag;
    publish_stripe_end <= 1'b1;
    publish_job_end <= job_end;
    @(posedge clk_i);
    publish <= 1'b0;
    publish_stripe_end <= 1'b0;
    publish_job_end <= 1'b0;
    @(posedge clk_i);
  endtask

  // every cube job of a stripe against its record, table and caps
  task automatic check_cube_jobs(input tag_t tag, input stripe_rec_t record,
                                 input weight_table_t table_value, input weight_caps_t caps,
                                 input string what);
    int unsigned count;
    int unsigned order_errors;
    int unsigned weight_errors;
    int unsigned cap_errors;
    int unsigned plane_errors;
    string first_error;
    count = 0;
    order_errors = 0;
    weight_errors = 0;
    cap_errors = 0;
    plane_errors = 0;
    first_error = "";
    foreach (jobs_seen[index]) begin
      cube_job_t seen;
      int unsigned weight;
      logic [31:0] want_cap;
      logic [4:0] want_plane;
      seen = jobs_seen[index];
      if (seen.tag != tag) continue;
      if (32'(seen.cube) != count) order_errors++;
      weight = table_weight(table_value, 32'(seen.cube));
      want_cap = (record.mode == ModeFixedRate)
               ? 32'(reference_cap(record.budget, record.bands, caps[weight])) : '1;
      want_plane = record.quality_plane;
      if (record.mode == ModeFixedQuality) begin
        want_plane = (int'(record.quality_plane) > weight) ? record.quality_plane - 5'(weight) : '0;
      end
      if (seen.weight != 2'(weight)) weight_errors++;
      if (seen.cap_bytes != want_cap) cap_errors++;
      if (seen.quality_plane != want_plane) plane_errors++;
      if (first_error == "" && (seen.weight != 2'(weight) || seen.cap_bytes != want_cap
                                || seen.quality_plane != want_plane)) begin
        first_error = $sformatf(
            "cube %0d: weight %0d cap %0d plane %0d, expected %0d, %0d, %0d",
            seen.cube,
            seen.weight,
            seen.cap_bytes,
            seen.quality_plane,
            weight,
            want_cap,
            want_plane
        );
      end
      count++;
    end
    check(count == 32'(record.bands) && order_errors == 0, $sformatf(
          "%s: %0d cube jobs in cube order, expected %0d", what, count, record.bands));
    check(weight_errors == 0, $sformatf("%s: %0d cube jobs with another priority %s", what,
                                        weight_errors, first_error));
    check(cap_errors == 0, $sformatf("%s: %0d cube jobs with another cap %s", what, cap_errors,
                                     first_error));
    check(plane_errors == 0, $sformatf("%s: %0d cube jobs with another quality plane %s", what,
                                       plane_errors, first_error));
  endtask

  // Packetizer queries, one a clock. The answer in the next clock must be the bank's w of the
  // cube asked for.
  task automatic check_queries(input tag_t tag, input weight_table_t table_value,
                               input string what);
    int unsigned errors;
    int unsigned want;
    string first_error;
    errors = 0;
    first_error = "";
    @(negedge clk_i);
    for (int unsigned cube = 0; cube <= 256; cube++) begin
      if (cube > 0) begin
        want = table_weight(table_value, cube - 1);
        if (weight_answer !== 2'(want)) begin
          if (errors == 0) first_error = $sformatf(
              "cube %0d answered %0d, expected %0d", cube - 1, weight_answer, want);
          errors++;
        end
      end
      weight_query = '{tag: tag, cube: 8'(cube)};
      @(negedge clk_i);
    end
    weight_query = '0;
    caps_clear = 1'b0;
    caps_start = 1'b0;
    caps_table = '0;
    caps_bands = '0;
    caps_cap = '0;
    wide_start = 1'b0;
    wide_budget = '0;
    wide_bands = '0;
    wide_caps = '0;
    check(errors == 0, $sformatf("%s: %0d of 256 priority queries answered wrong %s", what,
                                 errors, first_error));
  endtask

  initial begin
    logic [31:0] value;
    logic error;
    tag_t tags[$];
    logic [1:0] buffers[$];
    tag_t tag;
    logic [1:0] buffer;
    static logic [11:0] holes[6] = '{12'h0f0, 12'h0f4, 12'h100, 12'hffc, 12'h002, 12'h011};

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    map_rng = new(seed + 32'h0bad_0000);
    foreach (map_words[index]) map_words[index] = map_rng.next();
    apb_req = '0;
    ingest_idle = 1'b1;
    dwt_idle = 1'b1;
    pipeline_idle = 1'b1;
    take = 1'b0;
    rec_write = 1'b0;
    rec_tag = '0;
    rec = '0;
    flag_valid = 1'b0;
    flag_tag = '0;
    flag_set = '0;
    drop_valid = 1'b0;
    log_valid = 1'b0;
    log_reason = IngestLogNone;
    sample_taken = 1'b0;
    band_line_taken = 1'b0;
    cube_coded = '0;
    drop_tagged = 1'b0;
    drop_tag = '0;
    log_stripe = '0;
    drop_last = 1'b0;
    discarded = 1'b0;
    filled = 1'b0;
    coef_done = '0;
    loader_error = '0;
    stream_error = '0;
    read_error = '0;
    release_buffer = 1'b0;
    release_id = '0;
    ecc = '0;
    lpddr_read_error = 1'b0;
    lpddr_write_error = 1'b0;
    lane_free = '1;
    job_ready = 1'b1;
    order_ready = 1'b1;
    dring_wr = 32'h1234;
    desc_prod = 16'h0042;
    publish = 1'b0;
    publish_tag = '0;
    publish_stripe_end = 1'b0;
    publish_job_end = 1'b0;
    publish_truncated = 1'b0;
    publish_overlong = 1'b0;
    saturated = '0;
    packet_error = 1'b0;
    packet_error_tag = '0;
    desc_error = 1'b0;
    desc_error_tag = '0;
    packetizer_idle = 1'b1;
    sample_replaced = 1'b0;
    share_start = 1'b0;
    share_budget = '0;
    share_bands = '0;
    share_cap = '0;
    weight_query = '0;

    // pready stays low in reset
    rst_ni = 1'b0;
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b1;
    repeat (3) begin
      @(posedge clk_i);
      check(!apb_rsp.pready, "pready low in reset");
    end
    apb_req <= '0;
    rst_ni  <= 1'b1;
    repeat (3) @(posedge clk_i);

    // reset values, read-write masks, read-only refusals
    foreach (reg_map[index]) begin
      logic [31:0] want;
      want = reg_map[index].reset;
      if (reg_map[index].addr == 12'h038) want = 32'h1234;
      // the packetizer's byte count is not reset here, so its first value counts as written
      if (reg_map[index].addr == 12'h08c) want = 32'h1234;
      if (reg_map[index].addr == 12'h048) want = 32'h42;
      expect_reg(reg_map[index].addr, want, "reset value");
    end
    foreach (reg_map[index]) begin
      logic [31:0] previous;
      logic [11:0] addr;
      addr = reg_map[index].addr;
      if (addr == 12'h050) continue;
      read_reg(addr, previous);
      apb(1'b1, addr, 32'hffff_ffff, 4'hf, value, error);
      check(error == !reg_map[index].writable, $sformatf("%03x write pslverr", addr));
      if (reg_map[index].writable) begin
        expect_reg(addr, reg_map[index].mask, "all ones written");
        apb(1'b1, addr, 32'h0, 4'h2, value, error);
        expect_reg(addr, reg_map[index].mask & 32'hffff_00ff, "byte strobe clears one lane");
        write_reg(addr, reg_map[index].reset);
      end else begin
        expect_reg(addr, previous, "read-only unchanged");
      end
    end
    expect_reg(12'h008, 32'h0, "control reads zero");
    foreach (holes[index]) begin
      logic [11:0] addr;
      addr = holes[index];
      apb(1'b0, addr, '0, 4'h0, value, error);
      check(error, $sformatf("read of %03x refused", addr));
      apb(1'b1, addr, 32'hffff_ffff, 4'hf, value, error);
      check(error, $sformatf("write of %03x refused", addr));
    end
    check(dring_size == 32'h10_0000 && desc_count == 64,
          "ring settings reach the packetizer");

    // start refused for every reason
    write_reg(12'h020, 32'h5a);
    write_reg(12'h010, 32'd24);
    expect_start(1'b0, "bands not a multiple of 16");
    write_reg(12'h010, 32'd0);
    expect_start(1'b0, "zero bands");
    write_reg(12'h010, 32'd272);
    expect_start(1'b0, "bands over 256");
    write_reg(12'h010, 32'd32);
    write_reg(12'h014, 32'h0008_0010);
    expect_start(1'b0, "lossless 9/7", 8'd9);
    write_reg(12'h010, 32'd24);
    expect_start(1'b0, "lossless 9/7 with bad bands", 8'd9);
    write_reg(12'h010, 32'd32);
    write_reg(12'h014, 32'h0008_0003);
    expect_start(1'b0, "mode 3");
    write_reg(12'h014, 32'h0008_0000);
    expect_start(1'b0, "lossless with a small slot");
    write_reg(12'h02c, 32'd0);
    write_reg(12'h014, 32'h0008_0001);
    expect_start(1'b0, "fixed rate without a slot");
    write_reg(12'h014, 32'h0008_0002);
    expect_start(1'b0, "fixed quality without a slot");
    write_reg(12'h014, 32'h0008_0000);
    write_reg(12'h02c, 32'd409_600);
    write_reg(12'h034, 32'h0003_0000);
    expect_start(1'b0, "data ring not a power of two");
    write_reg(12'h034, 32'h0001_0000);
    expect_start(1'b0, "data ring smaller than a slot", 8'd10);
    write_reg(12'h034, 32'h0008_0000);
    write_reg(12'h044, 32'd3);
    expect_start(1'b0, "descriptor count not a power of two");
    write_reg(12'h044, 32'd1);
    expect_start(1'b0, "one descriptor");
    write_reg(12'h044, 32'd16);
    write_reg(12'h018, 32'd0);
    expect_start(1'b0, "zero stripes");
    write_reg(12'h018, 32'd3);
    ingest_idle = 1'b0;
    expect_start(1'b0, "ingest busy");
    ingest_idle = 1'b1;
    dwt_idle = 1'b0;
    expect_start(1'b0, "transform busy");
    dwt_idle = 1'b1;

    // accepted start copies the job context
    write_reg(12'h01c, 32'd12345);
    write_reg(12'h024, 32'h4000_0000);
    write_reg(12'h028, 32'h5000_0000);
    expect_start(1'b1, "valid job");
    check(
        job_rec.valid && job_rec.job == 8'h5a && job_rec.bands == 32
          && job_rec.mode == ModeLossless && job_rec.budget == 12345 && job_stripes == 3,
        "job context copied at start");
    check(
        job_rec.layout.coef_base == 32'h4000_0000 && job_rec.layout.stream_base == 32'h5000_0000
          && job_rec.layout.slot_bytes == 32'd409_600,
        "lpddr layout copied at start");
    expect_reg(12'h00c, 32'h0000_0007, "job active and idle");

    // grants and coefficient buffer counting
    for (int unsigned index = 0; index < 3; index++) begin
      start_stripe(index, 1'b0, ModeLossless, 0, 16, 8'd4, tag, buffer);
      tags.push_back(tag);
      buffers.push_back(buffer);
    end
    check(tags[0] != tags[1] && tags[1] != tags[2] && tags[0] != tags[2], "distinct tags");
    check(buffers[0] != buffers[1] && buffers[1] != buffers[2] && buffers[0] != buffers[2],
          "three distinct buffers");
    repeat (2) @(posedge clk_i);
    check(!grant, "no grant without a free buffer");
    release_buffer <= 1'b1;
    release_id <= buffers[1];
    @(posedge clk_i);
    release_buffer <= 1'b0;
    repeat (2) @(posedge clk_i);
    check(grant && grant_buffer == buffers[1], "released buffer granted again");
    check(records[tags[0]].valid && records[tags[0]].stripe == 0, "record written");

    // dispatch in stripe and cube order, round robin over free lanes
    lane_free = 4'b1011;
    finish_coefficients(tags[0]);
    @(posedge clk_i);
    check(records[tags[0]].flags.saturated, "coefficient flags merged into the record");
    repeat (200) @(posedge clk_i);
    check(jobs_seen.size() == 3, $sformatf(
          "three cubes fit the three free lanes, saw %0d", jobs_seen.size()));
    check(order_tag == tags[0], "stripe order handed to the packetizer");
    lane_free = 4'b0000;
    repeat (3) @(posedge clk_i);
    lane_free = 4'b1111;
    while (jobs_seen.size() < 16) begin
      repeat (4) @(posedge clk_i);
      lane_free = 4'b0000;
      repeat (3) @(posedge clk_i);
      lane_free = 4'b1111;
    end
    begin
      bit order_ok;
      bit lane_ok;
      bit address_ok;
      order_ok = 1'b1;
      lane_ok = 1'b1;
      address_ok = 1'b1;
      foreach (jobs_seen[index]) begin
        if (jobs_seen[index].cube != 8'(index) || jobs_seen[index].tag != tags[0]) order_ok = 0;
        if (jobs_seen[index].slot_addr != 32'h5000_0000 + index * 409_600) address_ok = 0;
        if (jobs_seen[index].coef_addr != 32'h4000_0000 + buffers[0] * 32'h00a0_0000
            + index * 40960)
          address_ok = 0;
        if (jobs_seen[index].cap_bytes != '1) address_ok = 0;
      end
      if (jobs_seen[0].lane != 0 || jobs_seen[1].lane != 1 || jobs_seen[2].lane != 3) lane_ok = 0;
      if (jobs_seen[3].lane != 0) lane_ok = 0;
      check(order_ok, "cubes dispatched in order");
      check(address_ok, "slot and coefficient addresses, lossless cap all ones");
      check(lane_ok, "round robin over free lanes");
    end
    jobs_seen.delete();

    // the second stripe uses the other area, the third waits for the first
    finish_coefficients(tags[1]);
    finish_coefficients(tags[2]);
    repeat (300) begin
      @(posedge clk_i);
      lane_free = (lane_free == 0) ? 4'b1111 : 4'b0000;
    end
    check(jobs_seen.size() == 16, $sformatf(
          "second stripe dispatched alone, saw %0d", jobs_seen.size()));
    check(jobs_seen[0].slot_addr == 32'h5000_0000 + 256 * 409_600, "area one slot address");
    publish <= 1'b1;
    publish_tag <= tags[0];
    publish_stripe_end <= 1'b1;
    @(posedge clk_i);
    publish <= 1'b0;
    publish_stripe_end <= 1'b0;
    repeat (300) begin
      @(posedge clk_i);
      lane_free = (lane_free == 0) ? 4'b1111 : 4'b0000;
    end
    check(jobs_seen.size() == 32, "third stripe dispatched once the first stripe ended");
    check(!records[tags[0]].valid, "record slot freed at the stripe end");
    expect_reg(12'h06c, 32'd1, "packet counted");

    // interrupt status, enable and write one to clear
    write_reg(12'h054, 32'h01);
    repeat (2) @(posedge clk_i);
    check(irq, "interrupt raised for a published descriptor");
    write_reg(12'h050, 32'h01);
    repeat (2) @(posedge clk_i);
    check(!irq, "interrupt cleared by writing one");
    read_reg(12'h050, value);
    check(value[0] == 1'b0, "published bit cleared");

    // events, counters and the log
    drop_valid <= 1'b1;
    log_valid <= 1'b1;
    log_reason <= IngestLogNoBuffer;
    log_stripe <= 16'd77;
    discarded <= 1'b1;
    filled <= 1'b1;
    ecc[EccIngest].single <= 1'b1;
    @(posedge clk_i);
    drop_valid <= 1'b0;
    log_valid <= 1'b0;
    discarded <= 1'b0;
    filled <= 1'b0;
    ecc <= '0;
    lpddr_read_error <= 1'b1;
    lpddr_write_error <= 1'b1;
    @(posedge clk_i);
    lpddr_read_error  <= 1'b0;
    lpddr_write_error <= 1'b0;
    repeat (2) @(posedge clk_i);
    expect_reg(12'h060, 32'd1, "discarded counted");
    expect_reg(12'h064, 32'd1, "filled counted");
    expect_reg(12'h068, 32'd1, "drop counted");
    expect_reg(12'h070, 32'd2, "both bus errors counted");
    expect_reg(12'h074, 32'd1, "corrected ecc counted");
    expect_reg(12'h058, {8'h5a, 16'd77, 8'd1}, "lpddr error responses alone not logged");
    read_reg(12'h050, value);
    check(value[3], "drop interrupt");
    packet_error <= 1'b1;
    packet_error_tag <= tags[1];
    @(posedge clk_i);
    packet_error <= 1'b0;
    @(posedge clk_i);
    expect_reg(12'h058, {8'h5a, 16'd1, 8'd4}, "packet error logged with its stripe");
    desc_error <= 1'b1;
    desc_error_tag <= tags[1];
    @(posedge clk_i);
    desc_error <= 1'b0;
    @(posedge clk_i);
    expect_reg(12'h058, {8'h5a, 16'd1, 8'd5}, "descriptor error logged");
    expect_reg(12'h090, 32'd2, "lpddr errors counted apart");
    expect_reg(12'h094, 32'd2, "mass-memory errors counted apart");
    expect_reg(12'h070, 32'd4, "bus errors of both ports counted together");

    // statistics taken at the top level
    sample_taken <= 1'b1;
    repeat (4) @(posedge clk_i);
    band_line_taken <= 1'b1;
    @(posedge clk_i);
    sample_taken <= 1'b0;
    band_line_taken <= 1'b0;
    cube_coded <= 4'b1011;
    @(posedge clk_i);
    cube_coded <= 4'b0100;
    @(posedge clk_i);
    cube_coded <= '0;
    dring_wr <= dring_wr + 32'd4096;
    @(posedge clk_i);
    dring_wr <= dring_wr + 32'd48;
    repeat (3) @(posedge clk_i);
    expect_reg(12'h07c, 32'd5, "samples counted");
    expect_reg(12'h080, 32'd1, "band-lines counted");
    expect_reg(12'h088, 32'd4, "cubes of several lanes in one clock counted");
    read_reg(12'h038, value);
    expect_reg(12'h08c, value, "bytes counted up to DRING_WR");
    read_reg(12'h00c, value);
    check(value[4], "job ended with error");
    read_reg(12'h050, value);
    check(value[2], "job error interrupt");

    // abort drops every stripe and drains to idle
    write_reg(12'h050, 32'h3f);
    pipeline_idle = 1'b0;
    fork
      write_reg(12'h008, 32'h2);
      begin
        bit seen;
        seen = 1'b0;
        repeat (8) begin
          @(posedge clk_i);
          if (abort) seen = 1'b1;
        end
        check(seen, "abort reaches every unit");
      end
    join
    repeat (10) @(posedge clk_i);
    check(!grant && !job_valid, "no grant or dispatch while draining");
    read_reg(12'h00c, value);
    check(value[2] == 1'b0 && value[0] == 1'b0, "not idle while a unit drains, job ended");
    pipeline_idle = 1'b1;
    repeat (10) @(posedge clk_i);
    read_reg(12'h00c, value);
    check(value[2] == 1'b1, "engine idle after the drain");
    read_reg(12'h050, value);
    check(value[1], "drained abort raises job done");
    expect_reg(12'h058, {8'h5a, 16'd0, 8'd7}, "abort logged");
    check(records == '0, "every record dropped");
    repeat (3) @(posedge clk_i);
    check(grant && grant_tag == 0 && grant_buffer == 0, "all tags and buffers free again");

    // fixed-rate share and cap through dispatch
    lane_free = 4'b1111;
    jobs_seen.delete();
    start_stripe(0, 1'b1, ModeFixedRate, 32'd100_000, 32, 8'd6, tag, buffer);
    finish_coefficients(tag);
    repeat (300) begin
      @(posedge clk_i);
      lane_free = (lane_free == 0) ? 4'b1111 : 4'b0000;
    end
    begin
      longint unsigned want;
      want = reference_cap(100_000, 32, 6);
      check(
          jobs_seen.size() == 32 && jobs_seen[0].cap_bytes == 32'(want)
            && jobs_seen[31].cap_bytes == 32'(want),
          "fixed-rate cap in every cube job");
    end

    // record events and a stripe dropped while it holds a tag
    begin
      tag_t dropped_tag;
      logic [1:0] dropped_buffer;
      int unsigned dispatched;
      start_stripe(1, 1'b0, ModeLossless, 0, 16, 8'd4, dropped_tag, dropped_buffer);
      flag_valid <= 1'b1;
      flag_tag <= dropped_tag;
      flag_set <= '{fill: 1'b1, default: 1'b0};
      loader_error <= '{valid: 1'b1, tag: dropped_tag};
      @(posedge clk_i);
      flag_valid <= 1'b0;
      loader_error <= '0;
      ecc[EccAlong] <= '{single: 1'b0, double: 1'b1, has_tag: 1'b1, tag: dropped_tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      check(
          records[dropped_tag].flags.fill && records[dropped_tag].flags.lpddr_error
            && records[dropped_tag].flags.ecc_error,
          "event flags OR-ed into the record");
      check(!records[tag].flags.fill, "events leave other records alone");
      read_reg(12'h050, value);
      check(value[4], "uncorrectable ecc interrupt");
      expect_reg(12'h078, 32'd1, "uncorrectable ecc counted");
      expect_reg(12'h058, {8'h5a, 16'd1, 8'd8}, "uncorrectable ecc logged with its stripe");

      // memory errors of several units in one clock
      ecc[EccIngest] <= '{single: 1'b1, default: '0};
      ecc[EccLaneFirst] <= '{single: 1'b1, default: '0};
      ecc[EccLaneFirst+3] <= '{single: 1'b1, default: '0};
      ecc[EccSpectral] <= '{double: 1'b1, default: '0};
      ecc[EccCubeLoader] <= '{single: 1'b0, double: 1'b1, has_tag: 1'b1, tag: dropped_tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      expect_reg(12'h074, 32'd4, "three corrected errors in one clock counted");
      expect_reg(12'h078, 32'd3, "two uncorrectable errors in one clock counted");
      expect_reg(12'h058, {8'h00, 16'd0, 8'd8}, "first unit's untagged error logged");
      check(!records[tag].flags.ecc_error, "untagged error flags no record");
      ecc[EccLaneFirst+2] <= '{single: 1'b0, double: 1'b1, has_tag: 1'b1, tag: tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      check(records[tag].flags.ecc_error, "lane error flags its stripe");
      expect_reg(12'h078, 32'd4, "lane error counted");
      drop_valid <= 1'b1;
      drop_tagged <= 1'b1;
      drop_tag <= dropped_tag;
      log_valid <= 1'b1;
      log_reason <= IngestLogOverflow;
      log_stripe <= 16'd1;
      @(posedge clk_i);
      drop_valid <= 1'b0;
      drop_tagged <= 1'b0;
      log_valid <= 1'b0;
      @(posedge clk_i);
      check(records[dropped_tag].valid && records[dropped_tag].flags.dropped,
            "dropped stripe keeps its slot until the transform has passed it");
      expect_reg(12'h058, {8'h5a, 16'd1, 8'd2}, "overflow drop logged");
      dispatched = jobs_seen.size();
      finish_coefficients(dropped_tag);
      repeat (50) @(posedge clk_i);
      check(!records[dropped_tag].valid, "dropped stripe freed at its coefficient end");
      check(jobs_seen.size() == dispatched, "dropped stripe not dispatched");
      check(grant && grant_tag == dropped_tag && grant_buffer == dropped_buffer,
            "tag and buffer of the dropped stripe offered again");
    end

    // the packetizer is the tenth source, and its tag flags the stripe
    begin
      tag_t packet_tag;
      tag_t second_tag;
      logic [1:0] packet_buffer;
      logic [1:0] second_buffer;
      start_stripe(3, 1'b0, ModeLossless, 0, 16, 8'd4, packet_tag, packet_buffer);
      check(!records[packet_tag].flags.ecc_error, "fresh record has no memory error");
      ecc[EccLaneFirst+1] <= '{single: 1'b0, double: 1'b1, has_tag: 1'b0, tag: '0};
      ecc[EccPacketizer] <= '{single: 1'b1, double: 1'b1, has_tag: 1'b1, tag: packet_tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      check(records[packet_tag].flags.ecc_error, "packetizer error flags its stripe");
      expect_reg(12'h074, 32'd5, "packetizer corrected error counted");
      expect_reg(12'h078, 32'd6, "lane and packetizer errors in one clock both counted");
      expect_reg(12'h058, {8'h00, 16'd0, 8'd8}, "lane error logged ahead of the packetizer");
      ecc[EccPacketizer] <= '{single: 1'b0, double: 1'b1, has_tag: 1'b1, tag: packet_tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd3, 8'd8}, "packetizer error logged with its stripe");
      expect_reg(12'h078, 32'd7, "packetizer error counted");
      read_reg(12'h050, value);
      check(value[4], "packetizer error raises the memory error interrupt");

      // the second stripe of a split buffer word comes as a tag without double
      start_stripe(5, 1'b0, ModeLossless, 0, 16, 8'd4, second_tag, second_buffer);
      write_reg(12'h050, 32'h10);
      ecc[EccPacketizer] <= '{single: 1'b0, double: 1'b0, has_tag: 1'b1, tag: second_tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      check(records[second_tag].flags.ecc_error, "second stripe of a split word flagged");
      expect_reg(12'h058, {8'h5a, 16'd5, 8'd8}, "second stripe of a split word logged");
      expect_reg(12'h078, 32'd7, "second stripe of a split word not counted again");
      read_reg(12'h050, value);
      check(value[4], "second stripe of a split word raises the memory error interrupt");

      drop_valid <= 1'b1;
      drop_tagged <= 1'b1;
      drop_tag <= packet_tag;
      @(posedge clk_i);
      drop_tag <= second_tag;
      @(posedge clk_i);
      drop_valid <= 1'b0;
      drop_tagged <= 1'b0;
      finish_coefficients(packet_tag);
      finish_coefficients(second_tag);
      repeat (50) @(posedge clk_i);
      check(!records[packet_tag].valid && !records[second_tag].valid,
            "stripes of the packetizer test freed");
    end

    // the rate allocator's two histograms, last in the log order, each naming its own stripe
    begin
      tag_t even_tag;
      tag_t odd_tag;
      logic [1:0] even_buffer;
      logic [1:0] odd_buffer;
      start_stripe(6, 1'b0, ModeFixedRate, 4096, 16, 8'd4, even_tag, even_buffer);
      start_stripe(7, 1'b0, ModeFixedRate, 4096, 16, 8'd4, odd_tag, odd_buffer);
      check(!records[even_tag].flags.ecc_error && !records[odd_tag].flags.ecc_error,
            "fresh records of the histogram test have no memory error");
      ecc[EccRateAllocFirst]   <= '{single: 1'b0, double: 1'b1, has_tag: 1'b1, tag: even_tag};
      ecc[EccRateAllocFirst+1] <= '{single: 1'b0, double: 1'b1, has_tag: 1'b1, tag: odd_tag};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      check(records[even_tag].flags.ecc_error && records[odd_tag].flags.ecc_error,
            "errors of both histograms in one clock flag both stripes");
      expect_reg(12'h078, 32'd9, "errors of both histograms in one clock both counted");
      expect_reg(12'h058, {8'h5a, 16'd6, 8'd8}, "even histogram logged ahead of the odd one");
      ecc[EccRateAllocFirst+1] <= '{single: 1'b1, default: '0};
      @(posedge clk_i);
      ecc <= '0;
      @(posedge clk_i);
      expect_reg(12'h074, 32'd6, "histogram corrected error counted");

      drop_valid <= 1'b1;
      drop_tagged <= 1'b1;
      drop_tag <= even_tag;
      @(posedge clk_i);
      drop_tag <= odd_tag;
      @(posedge clk_i);
      drop_valid <= 1'b0;
      drop_tagged <= 1'b0;
      finish_coefficients(even_tag);
      finish_coefficients(odd_tag);
      repeat (50) @(posedge clk_i);
      check(!records[even_tag].valid && !records[odd_tag].valid,
            "stripes of the histogram test freed");
    end

    // job end by the last packet and by a dropped last stripe
    expect_start(1'b1, "second job");
    read_reg(12'h00c, value);
    check(value[0], "second job active");
    write_reg(12'h050, 32'h3f);
    publish <= 1'b1;
    publish_tag <= tag;
    publish_stripe_end <= 1'b1;
    publish_job_end <= 1'b1;
    @(posedge clk_i);
    publish <= 1'b0;
    publish_stripe_end <= 1'b0;
    publish_job_end <= 1'b0;
    @(posedge clk_i);
    read_reg(12'h00c, value);
    check(!value[0], "job ended by its last packet");
    read_reg(12'h050, value);
    check(value[1:0] == 2'b11, "job done and descriptor interrupts");
    check(!records[tag].valid, "last stripe record freed");
    write_reg(12'h014, 32'h0008_0012);
    expect_start(1'b1, "third job, fixed quality in 9/7");
    check(job_rec.filter == Filter97 && job_rec.mode == ModeFixedQuality, "9/7 job context");
    write_reg(12'h050, 32'h3f);
    drop_valid <= 1'b1;
    drop_last  <= 1'b1;
    log_valid  <= 1'b1;
    log_reason <= IngestLogNoBuffer;
    log_stripe <= 16'd2;
    @(posedge clk_i);
    drop_valid <= 1'b0;
    drop_last  <= 1'b0;
    log_valid  <= 1'b0;
    @(posedge clk_i);
    read_reg(12'h00c, value);
    check(!value[0], "job ended by a dropped last stripe");
    read_reg(12'h050, value);
    check(value[3] && value[1], "drop and job done interrupts");
    expect_reg(12'h058, {8'h5a, 16'd2, 8'd1}, "drop without a buffer logged");

    // a last stripe dropped with a tag ends its job at the coefficient end
    begin
      tag_t last_tag;
      logic [1:0] last_buffer;
      expect_start(1'b1, "fourth job");
      start_stripe(0, 1'b1, ModeFixedQuality, 0, 16, 8'd4, last_tag, last_buffer);
      write_reg(12'h050, 32'h3f);
      drop_valid  <= 1'b1;
      drop_tagged <= 1'b1;
      drop_tag    <= last_tag;
      drop_last   <= 1'b1;
      @(posedge clk_i);
      drop_valid  <= 1'b0;
      drop_tagged <= 1'b0;
      drop_last   <= 1'b0;
      @(posedge clk_i);
      read_reg(12'h00c, value);
      check(value[0], "job of a tagged dropped last stripe active until its coefficients end");
      read_reg(12'h050, value);
      check(value[3] && !value[1], "drop interrupt, job done still clear");
      finish_coefficients(last_tag);
      repeat (5) @(posedge clk_i);
      read_reg(12'h00c, value);
      check(!value[0], "job ended by a tagged dropped last stripe");
      read_reg(12'h050, value);
      check(value[1], "job done interrupt for a tagged dropped last stripe");
    end

    // A job of one stripe starts while an earlier job's stripes hold every coefficient buffer, so
    // its only stripe, the last, is dropped at its start without a tag (reason 1). The interface
    // chapter sets IRQ_STATUS bit 1 when a job ends, whether its last stripe was published or
    // dropped, and bit 3 for every dropped stripe; the control chapter ends a last stripe dropped
    // without a tag at the drop. The earlier job is still in flight, so bit 1 can only come from
    // the drop, and the job count shows the dropped job gone once the earlier one ends.
    begin
      tag_t held_tags[$];
      logic [1:0] held_buffers[$];
      tag_t held_tag;
      logic [1:0] held_buffer;
      logic [31:0] stripes_register;
      logic [31:0] dropped_before;
      read_reg(12'h018, stripes_register);
      write_reg(12'h018, 32'd3);
      expect_start(1'b1, "job whose stripes hold every coefficient buffer");
      read_reg(12'h00c, value);
      check(value[0], "job holding the buffers active");
      repeat (2) @(posedge clk_i);
      while (grant) begin
        start_stripe(held_tags.size(), 1'b0, ModeFixedQuality, 0, 16, 8'd4, held_tag,
                     held_buffer);
        held_tags.push_back(held_tag);
        held_buffers.push_back(held_buffer);
        repeat (2) @(posedge clk_i);
      end
      check(held_tags.size() > 0, "the earlier job took at least one buffer");
      check(dut.u_records.buffer_busy_q == '1, "every coefficient buffer held");
      write_reg(12'h018, 32'd1);
      write_reg(12'h020, 32'h5b);
      expect_start(1'b1, "job of one stripe while every buffer is held");
      check(job_stripes == 16'd1, "one-stripe job handed to ingest");
      check(!grant, "no stripe start offered without a free buffer");
      read_reg(12'h068, dropped_before);
      write_reg(12'h050, 32'h3f);
      read_reg(12'h050, value);
      check(value[5:0] == '0, "interrupt status clear before the drop");
      drop_valid <= 1'b1;
      drop_tagged <= 1'b0;
      drop_last <= 1'b1;
      log_valid <= 1'b1;
      log_reason <= IngestLogNoBuffer;
      log_stripe <= 16'd0;
      @(posedge clk_i);
      drop_valid <= 1'b0;
      drop_last <= 1'b0;
      log_valid <= 1'b0;
      @(posedge clk_i);
      read_reg(12'h050, value);
      check(value[1] && value[3] && !value[2] && !value[0],
            $sformatf("IRQ_STATUS %02x after the only stripe dropped untagged", value[5:0]));
      read_reg(12'h00c, value);
      check(value[0] && !value[4], "earlier job still active, no job error");
      expect_reg(12'h058, {8'h5b, 16'd0, 8'd1}, "drop without a buffer logged with job and stripe");
      expect_reg(12'h068, dropped_before + 32'd1, "untagged drop counted");
      check(records[held_tags[0]].valid && !records[held_tags[0]].flags.dropped,
            "untagged drop leaves the held records alone");
      check(dut.u_records.buffer_busy_q == '1, "untagged drop frees no buffer");

      // the earlier job ends at its last packet: no job is left in flight
      write_reg(12'h050, 32'h3f);
      foreach (held_tags[index]) begin
        release_buffer <= 1'b1;
        release_id <= held_buffers[index];
        @(posedge clk_i);
        release_buffer <= 1'b0;
        publish <= 1'b1;
        publish_tag <= held_tags[index];
        publish_stripe_end <= 1'b1;
        publish_job_end <= (index == held_tags.size() - 1);
        @(posedge clk_i);
        publish <= 1'b0;
        publish_stripe_end <= 1'b0;
        publish_job_end <= 1'b0;
      end
      @(posedge clk_i);
      read_reg(12'h00c, value);
      check(!value[0], "no job in flight: the dropped job ended at its drop");
      read_reg(12'h050, value);
      check(value[1] && !value[3], "job done of the earlier job, no further drop");
      check(!records[held_tags[0]].valid && grant, "held records and buffers freed");

      // one job's last packet and the next job's untagged last drop in one clock end both
      write_reg(12'h020, 32'h5c);
      expect_start(1'b1, "job ending at its last packet");
      start_stripe(0, 1'b1, ModeFixedQuality, 0, 16, 8'd4, held_tag, held_buffer);
      write_reg(12'h020, 32'h5d);
      expect_start(1'b1, "job ending at an untagged drop in the same clock");
      write_reg(12'h050, 32'h3f);
      release_buffer <= 1'b1;
      release_id <= held_buffer;
      @(posedge clk_i);
      release_buffer <= 1'b0;
      publish <= 1'b1;
      publish_tag <= held_tag;
      publish_stripe_end <= 1'b1;
      publish_job_end <= 1'b1;
      drop_valid <= 1'b1;
      drop_last <= 1'b1;
      log_valid <= 1'b1;
      log_reason <= IngestLogNoBuffer;
      log_stripe <= 16'd0;
      @(posedge clk_i);
      publish <= 1'b0;
      publish_stripe_end <= 1'b0;
      publish_job_end <= 1'b0;
      drop_valid <= 1'b0;
      drop_last <= 1'b0;
      log_valid <= 1'b0;
      @(posedge clk_i);
      read_reg(12'h00c, value);
      check(!value[0], "two jobs ended in one clock leave no job in flight");
      read_reg(12'h050, value);
      check(value[1] && value[3] && value[0], "job done, drop and published interrupts");
      write_reg(12'h050, 32'h3f);
      write_reg(12'h020, 32'h5a);
      write_reg(12'h018, stripes_register);
    end

    // A job ends only after every packet of its stripes that were not dropped is published. Its
    // last stripe is dropped here while earlier stripes of the same job still wait for their
    // packets, with both drop kinds, and IRQ_STATUS bit 1 must come with the last of those
    // packets, or with the drop when nothing is left. Every record carries JOB_ID 0x5a, so two
    // jobs in flight share it.
    begin
      tag_t first_tag;
      tag_t second_tag;
      tag_t last_tag;
      tag_t later_tag;
      tag_t later_last_tag;
      logic [1:0] first_buffer;
      logic [1:0] second_buffer;
      logic [1:0] last_buffer;
      logic [1:0] later_buffer;
      logic [1:0] later_last_buffer;
      logic [31:0] stripes_register;
      logic [31:0] enable_register;
      logic [2:0] buffers_held;
      buffers_held = dut.u_records.buffer_busy_q;
      read_reg(12'h018, stripes_register);
      read_reg(12'h054, enable_register);
      write_reg(12'h054, 32'h02);

      // tagged drop of the third stripe, two earlier stripes still to publish
      write_reg(12'h018, 32'd3);
      expect_start(1'b1, "job whose tagged last stripe is dropped behind two stripes");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      start_stripe(1, 1'b0, ModeFixedQuality, 0, 16, 8'd4, second_tag, second_buffer);
      release_coefficients(second_buffer);
      start_stripe(2, 1'b1, ModeFixedQuality, 0, 16, 8'd4, last_tag, last_buffer);
      write_reg(12'h050, 32'h3f);
      drop_last_stripe(1'b1, last_tag, 1'b0, "tagged last drop, two stripes pending");
      end_dropped_coefficients(last_tag, 1'b0, "dropped last stripe's coefficient end, pending");
      check(!records[last_tag].valid, "dropped last stripe freed at its coefficient end");
      expect_active(1'b1, "two stripes of the job still to publish");
      publish_packet(first_tag, 1'b0, 1'b0, 1'b0, "first stripe's first packet");
      publish_packet(first_tag, 1'b1, 1'b0, 1'b0, "first stripe's last packet");
      publish_packet(second_tag, 1'b0, 1'b0, 1'b0, "second stripe's first packet");
      expect_active(1'b1, "one stripe of the job still to publish");
      publish_packet(second_tag, 1'b1, 1'b0, 1'b1, "last packet of the last published stripe");
      expect_active(1'b0, "job ended at its last published packet");
      read_reg(12'h050, value);
      check(value[3:0] == 4'b1011, $sformatf("IRQ_STATUS %02x after the deferred end", value));

      // untagged drop of the second stripe, the first still to publish
      write_reg(12'h018, 32'd2);
      expect_start(1'b1, "job whose untagged last stripe is dropped behind one stripe");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      write_reg(12'h050, 32'h3f);
      drop_last_stripe(1'b0, '0, 1'b0, "untagged last drop, one stripe pending");
      expect_active(1'b1, "untagged last drop waits for the first stripe");
      publish_packet(first_tag, 1'b1, 1'b0, 1'b1, "first stripe's last packet ends the job");
      expect_active(1'b0, "job ended after its untagged last drop");

      // nothing left to publish: untagged at the drop, tagged at the coefficient end
      expect_start(1'b1, "job whose first stripe is published before the untagged drop");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      write_reg(12'h050, 32'h3f);
      publish_packet(first_tag, 1'b1, 1'b0, 1'b0, "first stripe published in full");
      drop_last_stripe(1'b0, '0, 1'b1, "untagged last drop with nothing pending");
      expect_active(1'b0, "job ended at its untagged last drop");
      expect_start(1'b1, "job whose first stripe is published before the tagged drop");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      start_stripe(1, 1'b1, ModeFixedQuality, 0, 16, 8'd4, last_tag, last_buffer);
      write_reg(12'h050, 32'h3f);
      drop_last_stripe(1'b1, last_tag, 1'b0, "tagged last drop, first stripe pending");
      publish_packet(first_tag, 1'b1, 1'b0, 1'b0, "first stripe published before the end");
      expect_active(1'b1, "tagged last stripe still in the transform");
      end_dropped_coefficients(last_tag, 1'b1, "coefficient end with nothing pending");
      expect_active(1'b0, "job ended at the coefficient end of its last stripe");

      // Two overlapping jobs of one JOB_ID. The first job's last stripe is dropped with a tag
      // while its first stripe waits, and the second job's packets are published ahead of it.
      expect_start(1'b1, "first of two overlapping jobs");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      start_stripe(1, 1'b1, ModeFixedQuality, 0, 16, 8'd4, last_tag, last_buffer);
      write_reg(12'h050, 32'h3f);
      drop_last_stripe(1'b1, last_tag, 1'b0, "first job's tagged last drop");
      expect_start(1'b1, "second overlapping job with the same JOB_ID");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, later_tag, later_buffer);
      release_coefficients(later_buffer);
      end_dropped_coefficients(last_tag, 1'b0, "first job's dropped stripe passes the transform");
      start_stripe(1, 1'b1, ModeFixedQuality, 0, 16, 8'd4, later_last_tag, later_last_buffer);
      release_coefficients(later_last_buffer);
      write_reg(12'h050, 32'h3f);
      publish_packet(later_tag, 1'b1, 1'b0, 1'b0, "second job's first stripe published");
      publish_packet(later_last_tag, 1'b0, 1'b0, 1'b0, "second job's packet ahead of its last");
      expect_active(1'b1, "both overlapping jobs in flight");
      publish_packet(first_tag, 1'b1, 1'b0, 1'b1, "first job's only published stripe");
      expect_active(1'b1, "second job still in flight after the first ends");
      write_reg(12'h050, 32'h3f);
      publish_packet(later_last_tag, 1'b1, 1'b1, 1'b1, "second job's last packet");
      expect_active(1'b0, "both overlapping jobs ended");

      // The same with an untagged drop, and the second job ends first. The count shows the
      // first job in flight until its own packet.
      expect_start(1'b1, "first of two overlapping jobs, untagged drop");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      write_reg(12'h050, 32'h3f);
      drop_last_stripe(1'b0, '0, 1'b0, "first job's untagged last drop");
      write_reg(12'h018, 32'd1);
      expect_start(1'b1, "second overlapping job of one stripe");
      start_stripe(0, 1'b1, ModeFixedQuality, 0, 16, 8'd4, later_tag, later_buffer);
      release_coefficients(later_buffer);
      write_reg(12'h050, 32'h3f);
      publish_packet(later_tag, 1'b1, 1'b1, 1'b1, "second job's last packet");
      expect_active(1'b1, "first job still waits for its stripe");
      write_reg(12'h050, 32'h3f);
      publish_packet(first_tag, 1'b1, 1'b0, 1'b1, "first job's stripe ends it");
      expect_active(1'b0, "no job left in flight");
      check(dut.u_records.tag_busy_q == '0 && dut.u_records.buffer_busy_q == buffers_held,
            "every tag and buffer of these jobs free");

      // ABORT is written while a job waits for its first stripe after a tagged last drop. The
      // abort ends that job, so the events that would have emptied its set must not set
      // IRQ_STATUS bit 1 when they arrive during the drain. The packetizer and the transform
      // are held busy to keep the drain open for them.
      write_reg(12'h018, 32'd2);
      expect_start(1'b1, "job aborted while it waits for its first stripe");
      start_stripe(0, 1'b0, ModeFixedQuality, 0, 16, 8'd4, first_tag, first_buffer);
      release_coefficients(first_buffer);
      start_stripe(1, 1'b1, ModeFixedQuality, 0, 16, 8'd4, last_tag, last_buffer);
      write_reg(12'h050, 32'h3f);
      drop_last_stripe(1'b1, last_tag, 1'b0, "tagged last drop ahead of the abort");
      expect_active(1'b1, "job waits for its first stripe");
      packetizer_idle = 1'b0;
      dwt_idle = 1'b0;
      write_reg(12'h008, 32'h2);
      expect_active(1'b0, "abort ends the waiting job");
      end_dropped_coefficients(last_tag, 1'b0, "dropped stripe's coefficient end in the drain");
      publish_packet(first_tag, 1'b1, 1'b0, 1'b0, "first stripe's last packet in the drain");
      repeat (8) @(posedge clk_i);
      check(!irq, "no job done while the units drain");
      read_reg(12'h050, value);
      check(!value[1], $sformatf("IRQ_STATUS %02x before the drain ends", value));
      expect_active(1'b0, "no job in flight during the drain");

      // drain end, two clocks ahead of irq_o
      @(negedge clk_i);
      packetizer_idle = 1'b1;
      dwt_idle = 1'b1;
      expect_job_done(1'b1, "drain end after the waiting job's abort");
      read_reg(12'h00c, value);
      check(value[2] && !value[0], $sformatf("STATUS %02x after the drain", value[4:0]));
      read_reg(12'h050, value);
      check(value[1], "job done set by the drain");
      check(dut.u_records.tag_busy_q == '0 && dut.u_records.buffer_busy_q == '0,
            "drain frees every tag and buffer");

      // a job after the drain ends at its own last packet only
      write_reg(12'h050, 32'h3f);
      write_reg(12'h018, 32'd1);
      expect_start(1'b1, "job after the aborted one");
      expect_active(1'b1, "job after the drain active");
      start_stripe(0, 1'b1, ModeFixedQuality, 0, 16, 8'd4, later_tag, later_buffer);
      release_coefficients(later_buffer);
      check(!irq, "no stale job done from the aborted job");
      publish_packet(later_tag, 1'b0, 1'b0, 1'b0, "first packet of the job after the drain");
      expect_active(1'b1, "job after the drain still in flight");
      publish_packet(later_tag, 1'b1, 1'b1, 1'b1, "last packet of the job after the drain");
      expect_active(1'b0, "job after the drain ended");

      write_reg(12'h050, 32'h3f);
      write_reg(12'h054, enable_register);
      write_reg(12'h018, stripes_register);
    end

    // A job with a layout of its own starts while two stripes of the earlier layout wait for
    // dispatch. Their cubes must keep the earlier addresses, and lpddr errors named by a unit's
    // tag are logged with the job and stripe of that record, not with the latest START.
    begin
      tag_t earlier_tag;
      tag_t other_tag;
      logic [1:0] earlier_buffer;
      logic [1:0] other_buffer;
      logic [31:0] log_before;
      bit address_ok;
      jobs_seen.delete();
      lane_free = 4'b1111;
      start_stripe(7, 1'b0, ModeLossless, 0, 16, 8'd4, earlier_tag, earlier_buffer);
      start_stripe(8, 1'b0, ModeLossless, 0, 16, 8'd4, other_tag, other_buffer);
      write_reg(12'h020, 32'h5e);
      write_reg(12'h024, 32'h6000_0000);
      write_reg(12'h028, 32'h7000_0000);
      write_reg(12'h02c, 32'h0008_0000);
      expect_start(1'b1, "job with a slot as large as the data ring");
      check(
          job_rec.job == 8'h5e && job_rec.layout.coef_base == 32'h6000_0000
            && job_rec.layout.stream_base == 32'h7000_0000
            && job_rec.layout.slot_bytes == 32'h0008_0000,
          "later layout in the job context");

      read_reg(12'h058, log_before);
      lpddr_read_error <= 1'b1;
      lpddr_write_error <= 1'b1;
      @(posedge clk_i);
      lpddr_read_error  <= 1'b0;
      lpddr_write_error <= 1'b0;
      repeat (2) @(posedge clk_i);
      expect_reg(12'h058, log_before, "lpddr error responses alone leave the log");
      coef_done <= '{valid: 1'b1, tag: earlier_tag, lpddr_error: 1'b1, saturated: 1'b0};
      @(posedge clk_i);
      coef_done <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd7, 8'd3}, "cube writer lpddr error logged with its stripe");
      check(records[earlier_tag].flags.lpddr_error, "cube writer lpddr error flags its stripe");

      // a loading error from a memory error alone has no error response and is not logged
      loader_error <= '{valid: 1'b1, tag: other_tag};
      @(posedge clk_i);
      loader_error <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd7, 8'd3}, "loading error without an error response");
      check(records[other_tag].flags.lpddr_error, "loading error flags its stripe");

      lpddr_read_error <= 1'b1;
      @(posedge clk_i);
      lpddr_read_error <= 1'b0;
      loader_error <= '{valid: 1'b1, tag: other_tag};
      @(posedge clk_i);
      loader_error <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd8, 8'd3}, "loader lpddr error logged with its stripe");
      lpddr_write_error <= 1'b1;
      @(posedge clk_i);
      lpddr_write_error <= 1'b0;
      stream_error <= '{valid: 1'b1, tag: earlier_tag};
      @(posedge clk_i);
      stream_error <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd7, 8'd3}, "lane lpddr error logged with its stripe");
      lpddr_read_error <= 1'b1;
      @(posedge clk_i);
      lpddr_read_error <= 1'b0;
      read_error <= '{valid: 1'b1, tag: other_tag};
      @(posedge clk_i);
      read_error <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd8, 8'd3}, "packetizer lpddr error logged with its stripe");
      lpddr_read_error <= 1'b1;
      @(posedge clk_i);
      lpddr_read_error <= 1'b0;
      loader_error <= '{valid: 1'b1, tag: earlier_tag};
      read_error <= '{valid: 1'b1, tag: other_tag};
      @(posedge clk_i);
      loader_error <= '0;
      read_error <= '0;
      @(posedge clk_i);
      expect_reg(12'h058, {8'h5a, 16'd7, 8'd3}, "loader error logged ahead of the packetizer's");

      finish_coefficients(other_tag);
      repeat (600) begin
        @(posedge clk_i);
        lane_free = (lane_free == 0) ? 4'b1111 : 4'b0000;
      end
      check(jobs_seen.size() == 32, $sformatf(
            "both stripes of the earlier layout dispatched, saw %0d cubes", jobs_seen.size()));
      address_ok = 1'b1;
      foreach (jobs_seen[index]) begin
        cube_job_t seen;
        logic [1:0] buffer_seen;
        int unsigned area;
        seen = jobs_seen[index];
        buffer_seen = (seen.tag == earlier_tag) ? earlier_buffer : other_buffer;
        area = (seen.tag == earlier_tag) ? 1 : 0;
        if (seen.slot_bytes != 32'd409_600) address_ok = 0;
        if (seen.slot_addr != 32'h5000_0000 + (256 * area + 32'(seen.cube)) * 409_600)
          address_ok = 0;
        if (seen.coef_addr != 32'h4000_0000 + 32'(buffer_seen) * 32'h00a0_0000
            + 32'(seen.cube) * 40960)
          address_ok = 0;
      end
      check(address_ok, "cubes recorded before a later START keep their own layout");
      pulse_abort_and_drain();
      check(records == '0, "records dropped by the abort");
      write_reg(12'h020, 32'h5a);
    end

    // the smallest slot and data ring, 4,096 bytes each, take a fixed rate job
    write_reg(12'h014, 32'h0008_0001);
    write_reg(12'h02c, 32'd4096);
    write_reg(12'h034, 32'd4096);
    expect_start(1'b1, "fixed rate job with the smallest slot and data ring");
    check(job_rec.layout.slot_bytes == 32'd4096 && dring_size == 32'd4096,
          "smallest slot and data ring copied at start");
    pulse_abort_and_drain();
    write_reg(12'h02c, 32'd8192);
    expect_start(1'b0, "smallest data ring below a slot of 8,192 bytes", 8'd10);
    write_reg(12'h034, 32'h0008_0000);
    write_reg(12'h02c, 32'h0008_0000);
    write_reg(12'h014, 32'h0008_0000);

    // share unit against the reference
    for (int unsigned trial = 0; trial < 3000; trial++) begin
      int unsigned budget;
      int unsigned bands;
      int unsigned cap;
      longint unsigned want;
      case (trial % 4)
        0: budget = rng.next();
        1: budget = rng.below(256 * 64);
        2: budget = 32'hffff_ffff - rng.below(16);
        default: budget = rng.below(1 << 20);
      endcase
      bands = 16 * (1 + rng.below(16));
      cap   = (trial % 7 == 0) ? 255 : rng.below(256);
      want  = reference_cap(budget, bands, cap);
      share_budget <= budget;
      share_bands <= 9'(bands);
      share_cap <= 8'(cap);
      share_start <= 1'b1;
      @(posedge clk_i);
      share_start <= 1'b0;
      @(posedge clk_i);
      while (!share_done) @(posedge clk_i);
      check(share_cap_bytes == 32'(want), $sformatf(
            "share of %0d over %0d bands, cap %0d: cap %0d, expected %0d",
            budget,
            bands,
            cap,
            share_cap_bytes,
            want
            ));
    end

    // truncated and overlong packets at their publish, clipped coefficients of every level
    publish_tag <= '0;
    publish <= 1'b1;
    publish_truncated <= 1'b1;
    @(posedge clk_i);
    publish_truncated <= 1'b0;
    publish_overlong <= 1'b1;
    @(posedge clk_i);
    publish <= 1'b0;
    publish_truncated <= 1'b1;
    @(posedge clk_i);
    publish_truncated <= 1'b0;
    publish_overlong <= 1'b0;
    saturated <= 3'd6;
    @(posedge clk_i);
    saturated <= 3'd1;
    @(posedge clk_i);
    saturated <= '0;
    repeat (2) @(posedge clk_i);
    expect_reg(12'h098, 32'd1, "truncated packet counted when published");
    expect_reg(12'h09c, 32'd1, "overlong packet counted when published");
    expect_reg(12'h0a0, 32'd7, "saturated coefficients counted by number");

    // the three counters stop at all ones
    begin
      lmj_ctrl_pkg::stats_t near_full;
      near_full = dut.stats_q;
      near_full[lmj_ctrl_pkg::StatTruncated] = 32'hffff_fffe;
      near_full[lmj_ctrl_pkg::StatOverlong] = 32'hffff_fffe;
      near_full[lmj_ctrl_pkg::StatSaturated] = 32'hffff_fffc;
      @(negedge clk_i);
      force dut.stats_q = near_full;
      @(negedge clk_i);
      release dut.stats_q;
      publish <= 1'b1;
      publish_truncated <= 1'b1;
      publish_overlong <= 1'b1;
      saturated <= 3'd5;
      repeat (3) @(posedge clk_i);
      publish <= 1'b0;
      publish_truncated <= 1'b0;
      publish_overlong <= 1'b0;
      saturated <= '0;
      repeat (2) @(posedge clk_i);
      expect_reg(12'h098, 32'hffff_ffff, "truncated count saturates");
      expect_reg(12'h09c, 32'hffff_ffff, "overlong count saturates");
      expect_reg(12'h0a0, 32'hffff_ffff, "saturated count saturates");
    end

    // bad-pixel map through BADPIX_INDEX and BADPIX_DATA, on an idle engine
    begin
      logic [31:0] expected[MapWords];
      logic [31:0] snapshot[MapWords];
      logic [31:0] data;
      logic [11:0] base;
      int unsigned requests_before;
      bit map_ok;
      read_reg(12'h00c, value);
      check(value[2], "engine idle before the map accesses");
      foreach (map_words[index]) expected[index] = map_words[index];

      // 40 words written from a random index, then read back from it
      base = 12'(16 + rng.below(3000));
      requests_before = map_requests;
      write_reg(12'h0a8, 32'(base));
      expect_reg(12'h0a8, 32'(base), "index written");
      for (int unsigned word = 0; word < 40; word++) begin
        data = rng.next();
        // one write with a single byte strobe still replaces the whole word
        map_access(1'b1, data, (word == 7) ? 4'h1 : 4'hf, value, $sformatf("map write %0d", word));
        expected[base+12'(word)] = data;
      end
      expect_reg(12'h0a8, 32'(base) + 32'd40, "index stepped by every write");
      map_ok = 1'b1;
      foreach (map_words[index]) if (map_words[index] !== expected[index]) map_ok = 1'b0;
      check(map_ok, "map words written at the index, one after another, and nowhere else");
      write_reg(12'h0a8, 32'(base));
      for (int unsigned word = 0; word < 40; word++) begin
        map_access(1'b0, 32'hdead_beef, 4'h0, data, $sformatf("map read %0d", word));
        check(data == expected[base+12'(word)], $sformatf(
              "map word %0d reads %08x, written %08x", base + 12'(word), data,
              expected[base+12'(word)]));
      end
      expect_reg(12'h0a8, 32'(base) + 32'd40, "index stepped by every read");
      check(map_requests == requests_before + 80, $sformatf(
            "one map request per data access, %0d", map_requests - requests_before));

      // the index wraps from 4,095 to 0
      write_reg(12'h0a8, 32'd4094);
      for (int unsigned word = 0; word < 3; word++) begin
        data = rng.next();
        map_access(1'b1, data, 4'hf, value, $sformatf("map write %0d at the wrap", word));
        expected[(4094+word)%4096] = data;
      end
      expect_reg(12'h0a8, 32'd1, "index wrapped past 4,095");
      check(map_words[4094] == expected[4094] && map_words[4095] == expected[4095]
            && map_words[0] == expected[0], "words 4,094, 4,095 and 0 written");
      write_reg(12'h0a8, 32'd4095);
      map_access(1'b0, '0, 4'h0, data, "map read of word 4,095");
      check(data == expected[4095], "word 4,095 read back");
      map_access(1'b0, '0, 4'h0, data, "map read of word 0 after the wrap");
      check(data == expected[0], "word 0 read back after the wrap");
      expect_reg(12'h0a8, 32'd1, "index wrapped on a read");

      // byte strobes of BADPIX_INDEX
      write_reg(12'h0a8, 32'h0000_0abc);
      apb(1'b1, 12'h0a8, 32'hffff_ffff, 4'h2, value, error);
      check(!error, "index written with byte strobe 1");
      expect_reg(12'h0a8, 32'h0000_0fbc, "byte strobe 1 writes bits 11:8 alone");
      apb(1'b1, 12'h0a8, 32'h5555_5512, 4'h1, value, error);
      expect_reg(12'h0a8, 32'h0000_0f12, "byte strobe 0 writes bits 7:0 alone");
      apb(1'b1, 12'h0a8, 32'h0000_0000, 4'hc, value, error);
      expect_reg(12'h0a8, 32'h0000_0f12, "upper byte strobes leave the index");
      apb(1'b1, 12'h0a8, 32'h0000_0000, 4'h0, value, error);
      expect_reg(12'h0a8, 32'h0000_0f12, "no byte strobe leaves the index");
      check(map_timing_errors == 0, $sformatf(
            "%0d clocks with PREADY and the map's done out of step", map_timing_errors));

      // refused while a job runs, with ingest busy, and while a record is held
      foreach (map_words[index]) snapshot[index] = map_words[index];
      requests_before = map_requests;
      write_reg(12'h0a8, 32'h0000_0123);
      expect_start(1'b1, "job during which the map is refused");
      ingest_idle = 1'b0;
      read_reg(12'h00c, value);
      check(value[0] && !value[2], "job in flight, engine busy");
      expect_refused(1'b0, 12'h0a8, "job running");
      expect_refused(1'b1, 12'h0a8, "job running");
      expect_refused(1'b0, 12'h0ac, "job running");
      expect_refused(1'b1, 12'h0ac, "job running");
      ingest_idle = 1'b1;
      start_stripe(0, 1'b0, ModeLossless, 0, 16, 8'd4, tag, buffer);
      read_reg(12'h00c, value);
      check(!value[2], "engine busy while a record is held");
      expect_refused(1'b0, 12'h0a8, "record held");
      expect_refused(1'b1, 12'h0a8, "record held");
      expect_refused(1'b0, 12'h0ac, "record held");
      expect_refused(1'b1, 12'h0ac, "record held");
      pulse_abort_and_drain();
      read_reg(12'h00c, value);
      check(value[2] && !value[0], "engine idle again after the abort");
      expect_reg(12'h0a8, 32'h0000_0123, "refused accesses leave the index");
      check(map_requests == requests_before, "refused accesses raise no map request");
      map_ok = 1'b1;
      foreach (map_words[index]) if (map_words[index] !== snapshot[index]) map_ok = 1'b0;
      check(map_ok, "refused accesses leave the map");
      map_access(1'b0, '0, 4'h0, data, "map read after the job");
      check(data == expected[12'h123], "map word at the index read after the job");
      expect_reg(12'h0a8, 32'h0000_0124, "index stepped after the job");
      check(map_timing_errors == 0, "PREADY and the map's done in step after the refusals");
    end

    // STAT_REPLACED counts one sample a clock and saturates
    sample_replaced <= 1'b1;
    repeat (6) @(posedge clk_i);
    sample_replaced <= 1'b0;
    @(posedge clk_i);
    sample_replaced <= 1'b1;
    @(posedge clk_i);
    sample_replaced <= 1'b0;
    repeat (2) @(posedge clk_i);
    expect_reg(12'h0a4, 32'd7, "replaced samples counted");
    begin
      lmj_ctrl_pkg::stats_t near_full;
      near_full = dut.stats_q;
      near_full[lmj_ctrl_pkg::StatReplaced] = 32'hffff_fffd;
      @(negedge clk_i);
      force dut.stats_q = near_full;
      @(negedge clk_i);
      release dut.stats_q;
      sample_replaced <= 1'b1;
      repeat (5) @(posedge clk_i);
      sample_replaced <= 1'b0;
      repeat (2) @(posedge clk_i);
      expect_reg(12'h0a4, 32'hffff_ffff, "replaced count saturates");
    end

    // JOB_MODE bit 24 goes into the job context and every record of that job only
    begin
      tag_t badpix_tag;
      tag_t later_tag;
      logic [1:0] badpix_buffer;
      logic [1:0] later_buffer;
      write_reg(12'h014, 32'h0108_0000);
      expect_reg(12'h014, 32'h0108_0000, "JOB_MODE bit 24 stored");
      check(!job_rec.badpix, "bit 24 waits for START");
      expect_start(1'b1, "job with bad-pixel replacement");
      check(job_rec.badpix, "bit 24 copied into the job context at START");
      start_stripe(0, 1'b0, ModeLossless, 0, 16, 8'd4, badpix_tag, badpix_buffer);
      check(records[badpix_tag].badpix, "record of the job carries bit 24");
      write_reg(12'h014, 32'h0008_0000);
      check(job_rec.badpix, "a JOB_MODE write leaves the running job's context");
      expect_start(1'b1, "later job without bad-pixel replacement");
      check(!job_rec.badpix, "later START clears the context bit");
      start_stripe(0, 1'b1, ModeLossless, 0, 16, 8'd4, later_tag, later_buffer);
      check(!records[later_tag].badpix, "record of the later job without bit 24");
      check(records[badpix_tag].badpix, "earlier record keeps bit 24");
      pulse_abort_and_drain();
    end

    // priority caps unit against the rule, for tables, band counts and caps at their edges
    begin
      int unsigned band_choices[3];
      int unsigned cap_choices[4];
      int unsigned trial;
      int unsigned clocks;
      int unsigned done_pulses;
      int unsigned first_clocks;
      int unsigned clock_errors;
      int unsigned sum_errors;
      int unsigned bands;
      int unsigned cap;
      weight_table_t table_value;
      weight_caps_t want;
      weight_caps_t held;
      first_clocks = 0;
      clock_errors = 0;
      sum_errors = 0;
      trial = 0;
      for (int unsigned kind = 0; kind < 5; kind++) begin
        band_choices = '{16, 256, 16 * (1 + rng.below(16))};
        foreach (band_choices[band_index]) begin
          cap_choices = '{0, 1, 255, rng.below(256)};
          foreach (cap_choices[cap_index]) begin
            for (int unsigned repeat_index = 0; repeat_index < ((kind >= 2) ? 4 : 1);
                 repeat_index++) begin
              table_value = random_table(kind);
              bands = band_choices[band_index];
              cap = cap_choices[cap_index];
              want = reference_caps(table_value, bands, cap);
              @(negedge clk_i);
              caps_table = table_value;
              caps_bands = 9'(bands);
              caps_cap = 8'(cap);
              caps_start = 1'b1;
              @(negedge clk_i);
              caps_start = 1'b0;
              caps_table = ~table_value;
              caps_bands = 9'(rng.next());
              caps_cap = 8'(rng.next());
              clocks = 1;
              done_pulses = 0;
              while (!caps_done && clocks < 200) begin
                @(negedge clk_i);
                clocks++;
              end
              if (first_clocks == 0) first_clocks = clocks;
              if (clocks != first_clocks) clock_errors++;
              check(caps_done && caps_result == want, $sformatf(
                    "caps of table kind %0d, %0d bands, cap %0d: %0d %0d %0d %0d, expected %0d %0d %0d %0d",
                    kind, bands, cap, caps_result[0], caps_result[1], caps_result[2],
                    caps_result[3], want[0], want[1], want[2], want[3]));
              // the caps of a stripe's cubes never add up to more than B x cube_cap
              begin
                int unsigned total;
                total = 0;
                for (int unsigned cube = 0; cube < bands; cube++) begin
                  total += 32'(caps_result[table_weight(table_value, cube)]);
                end
                if (total > bands * cap) sum_errors++;
              end
              held = caps_result;
              repeat (3) begin
                @(negedge clk_i);
                if (caps_done) done_pulses++;
              end
              check(done_pulses == 0 && !caps_busy && caps_result == held,
                    "caps done for one clock, the caps held after it");
              trial++;
            end
          end
        end
      end
      check(clock_errors == 0 && first_clocks == 23, $sformatf(
            "caps done 23 clocks after start in every trial, first %0d, %0d other counts",
            first_clocks, clock_errors));
      check(sum_errors == 0, $sformatf("%0d tables whose caps add up past B x cube_cap",
                                       sum_errors));
      $display("priority caps: %0d trials, done %0d clocks after start", trial, first_clocks);

      // a start while busy restarts the unit with the new table
      table_value = random_table(2);
      want = reference_caps(table_value, 128, 200);
      @(negedge clk_i);
      caps_table = random_table(1);
      caps_bands = 9'd64;
      caps_cap = 8'd17;
      caps_start = 1'b1;
      @(negedge clk_i);
      caps_start = 1'b0;
      repeat (7) @(negedge clk_i);
      caps_table = table_value;
      caps_bands = 9'd128;
      caps_cap = 8'd200;
      caps_start = 1'b1;
      @(negedge clk_i);
      caps_start = 1'b0;
      clocks = 1;
      done_pulses = 0;
      repeat (40) begin
        if (caps_done) begin
          done_pulses++;
          if (done_pulses == 1) first_clocks = clocks;
          check(caps_result == want, "caps of the second start after a restart");
        end
        @(negedge clk_i);
        clocks++;
      end
      check(done_pulses == 1 && first_clocks == 23, $sformatf(
            "one done, 23 clocks after the second start: %0d pulses, first after %0d",
            done_pulses, first_clocks));

      // clear while busy: back to idle, no done, the caps held
      held = caps_result;
      caps_table = random_table(2);
      caps_bands = 9'd256;
      caps_cap = 8'd99;
      caps_start = 1'b1;
      @(negedge clk_i);
      caps_start = 1'b0;
      repeat (10) @(negedge clk_i);
      check(caps_busy, "caps unit busy before the clear");
      caps_clear = 1'b1;
      @(negedge clk_i);
      caps_clear = 1'b0;
      done_pulses = 0;
      repeat (40) begin
        if (caps_done || caps_busy) done_pulses++;
        @(negedge clk_i);
      end
      check(done_pulses == 0 && caps_result == held, "clear stops the caps unit, caps held");
    end

    // the share unit with four eleven-bit caps against the reference
    for (int unsigned trial = 0; trial < 600; trial++) begin
      int unsigned budget;
      int unsigned bands;
      weight_caps_t caps;
      bit ok;
      case (trial % 3)
        0: budget = rng.next();
        1: budget = 32'hffff_ffff - rng.below(1 << 12);
        default: budget = rng.below(1 << 20);
      endcase
      bands = 16 * (1 + rng.below(16));
      foreach (caps[index]) caps[index] = (trial % 5 == 0) ? 11'h7ff : 11'(rng.below(2048));
      wide_budget <= budget;
      wide_bands <= 9'(bands);
      wide_caps <= caps;
      wide_start <= 1'b1;
      @(posedge clk_i);
      wide_start <= 1'b0;
      @(posedge clk_i);
      while (!wide_done) @(posedge clk_i);
      ok = 1'b1;
      foreach (caps[index]) begin
        if (wide_cap_bytes[index] != 32'(reference_cap(budget, bands, caps[index]))) ok = 1'b0;
      end
      check(ok, $sformatf("four caps of a share of %0d over %0d bands", budget, bands));
    end

    // Priorities through control. Job A starts, its first stripe is recorded before the caps are
    // done, and the registers are rewritten for job B before that stripe and another of job A
    // are dispatched. Job B starts while job A's first stripe waits for its coefficients.
    begin
      weight_table_t table_a;
      weight_table_t table_b;
      weight_caps_t caps_a;
      weight_caps_t caps_b;
      stripe_rec_t record_a;
      stripe_rec_t record_b;
      tag_t tag_a0;
      tag_t tag_a1;
      tag_t tag_b0;
      logic [1:0] buffer_a0;
      logic [1:0] buffer_a1;
      logic [1:0] buffer_b0;
      int unsigned write_clock;
      int unsigned done_clock;
      int unsigned clock_count;

      lane_free = 4'b1111;
      jobs_seen.delete();
      table_a = random_table(2);
      table_b = random_table(4);
      write_reg(12'h010, 32'd64);
      write_reg(12'h014, 32'h00c8_0001);
      write_reg(12'h01c, 32'd64 * 3000);
      write_reg(12'h018, 32'd2);
      write_reg(12'h02c, 32'h0008_0000);
      write_reg(12'h034, 32'h0010_0000);
      write_reg(12'h044, 32'd64);
      write_table(table_a);
      caps_a = reference_caps(table_a, 64, 200);
      caps_b = reference_caps(table_b, 64, 200);
      clock_count = 0;
      write_clock = 0;
      done_clock = 0;
      fork
        write_reg(12'h008, 32'h1);
        begin
          while (!job_start) @(posedge clk_i);
          start_job_stripe(0, 1'b0, tag_a0, buffer_a0);
        end
        begin
          while (!job_start) @(posedge clk_i);
          while (done_clock == 0 && clock_count < 100) begin
            @(negedge clk_i);
            clock_count++;
            if (write_clock == 0 && records[tag_a0].valid && dut.u_records.rec_write_i == 1'b0
                && dut.u_records.records_q[tag_a0].valid)
              write_clock = clock_count;
            if (dut.caps_done) done_clock = clock_count;
          end
        end
      join
      check(write_clock != 0 && done_clock > write_clock, $sformatf(
            "first stripe recorded before the caps are done, clocks %0d and %0d", write_clock,
            done_clock));
      check(job_rec.mode == ModeFixedRate && job_rec.cube_cap == 200 && job_rec.bands == 64,
            "job with priorities started");
      repeat (2) @(posedge clk_i);
      record_a = records[tag_a0];
      check(record_a.weight_caps == caps_a && !dut.caps_missing[tag_a0], $sformatf(
            "early record takes the caps when they are done: %0d %0d %0d %0d",
            record_a.weight_caps[0], record_a.weight_caps[1], record_a.weight_caps[2],
            record_a.weight_caps[3]));

      // registers written after START leave job A alone
      write_table(table_b);
      start_job_stripe(1, 1'b1, tag_a1, buffer_a1);
      check(records[tag_a1].weight_caps == caps_a && !dut.caps_missing[tag_a1],
            "record written after the caps carries them at once");
      check_queries(tag_a0, table_a, "job A, first stripe");
      check_queries(tag_a1, table_a, "job A, second stripe after the registers changed");

      // job B starts while both stripes of job A wait
      write_reg(12'h014, 32'h00c8_0002 | 32'h0000_0400);
      write_reg(12'h010, 32'd64);
      expect_start(1'b1, "job B with another table and fixed quality");
      repeat (30) @(posedge clk_i);
      start_job_stripe(0, 1'b1, tag_b0, buffer_b0);
      record_b = records[tag_b0];
      check(record_b.weight_caps == caps_b, "job B's record carries job B's caps");
      check_queries(tag_a0, table_a, "job A's first stripe after job B started");
      check_queries(tag_b0, table_b, "job B's stripe");

      dispatch_stripe(tag_a0, buffer_a0, 64, 1'b0);
      check_cube_jobs(tag_a0, record_a, table_a, caps_a, "job A, fixed rate, first stripe");
      dispatch_stripe(tag_a1, buffer_a1, 64, 1'b1);
      check_cube_jobs(tag_a1, records[tag_a1], table_a, caps_a, "job A, second stripe");
      dispatch_stripe(tag_b0, buffer_b0, 64, 1'b1);
      check_cube_jobs(tag_b0, record_b, table_b, caps_b, "job B, fixed quality plane 4");
      jobs_seen.delete();

      // quality plane 2 with every priority, lossless, and a fixed rate cap at all ones
      begin
        weight_table_t table_c;
        weight_caps_t caps_c;
        stripe_rec_t record_c;
        tag_t tag_c;
        logic [1:0] buffer_c;
        table_c = random_table(2);
        table_c[0] = 32'he4e4_e4e4;
        write_table(table_c);
        write_reg(12'h010, 32'd256);
        write_reg(12'h014, 32'h0008_0202);
        expect_start(1'b1, "fixed quality plane 2, 256 bands");
        start_job_stripe(0, 1'b1, tag_c, buffer_c);
        record_c = records[tag_c];
        dispatch_stripe(tag_c, buffer_c, 256, 1'b1);
        check_cube_jobs(tag_c, record_c, table_c, reference_caps(table_c, 256, 8),
                        "fixed quality plane 2, planes clamped at 0");
        jobs_seen.delete();

        write_reg(12'h010, 32'd16);
        write_reg(12'h014, 32'h0008_0300);
        write_reg(12'h02c, 32'd409_600);
        expect_start(1'b1, "lossless with priorities");
        start_job_stripe(0, 1'b1, tag_c, buffer_c);
        record_c = records[tag_c];
        dispatch_stripe(tag_c, buffer_c, 16, 1'b1);
        check_cube_jobs(tag_c, record_c, table_c, reference_caps(table_c, 16, 8),
                        "lossless, caps all ones, plane unchanged");
        jobs_seen.delete();

        write_reg(12'h014, 32'h00ff_0001);
        write_reg(12'h01c, 32'hffff_fff0);
        write_reg(12'h02c, 32'h0008_0000);
        caps_c = reference_caps(table_c, 16, 255);
        expect_start(1'b1, "fixed rate, caps past 32 bits");
        start_job_stripe(0, 1'b1, tag_c, buffer_c);
        repeat (30) @(posedge clk_i);
        record_c = records[tag_c];
        check(record_c.weight_caps == caps_c, "caps of a cube cap of 255");
        dispatch_stripe(tag_c, buffer_c, 16, 1'b1);
        check_cube_jobs(tag_c, record_c, table_c, caps_c, "fixed rate, cap bytes saturated");
        jobs_seen.delete();
      end

      // An all-zero table gives the cube jobs of a job without priorities: every cube takes
      // priority 0, the record's cube_cap and the plane of JOB_MODE.
      begin
        weight_table_t zero_table;
        stripe_rec_t record_zero;
        tag_t tag_zero;
        logic [1:0] buffer_zero;
        bit same;
        zero_table = '0;
        write_table(zero_table);
        write_reg(12'h010, 32'd48);
        write_reg(12'h014, 32'h0023_0001);
        write_reg(12'h01c, 32'd48 * 777);
        expect_start(1'b1, "fixed rate with an all-zero table");
        start_job_stripe(0, 1'b1, tag_zero, buffer_zero);
        record_zero = records[tag_zero];
        dispatch_stripe(tag_zero, buffer_zero, 48, 1'b1);
        same = (jobs_seen.size() == 48);
        foreach (jobs_seen[index]) begin
          if (jobs_seen[index].weight != 0 || jobs_seen[index].cap_bytes
              != 32'(reference_cap(48 * 777, 48, 35)))
            same = 1'b0;
        end
        check(same, "all-zero table: priority 0 and the cap of cube_cap 35 in every cube job");
        jobs_seen.delete();
        write_reg(12'h014, 32'h0008_0d02);
        expect_start(1'b1, "fixed quality with an all-zero table");
        start_job_stripe(0, 1'b1, tag_zero, buffer_zero);
        dispatch_stripe(tag_zero, buffer_zero, 48, 1'b1);
        same = (jobs_seen.size() == 48);
        foreach (jobs_seen[index]) begin
          if (jobs_seen[index].weight != 0 || jobs_seen[index].quality_plane != 5'd13
              || jobs_seen[index].cap_bytes != '1)
            same = 1'b0;
        end
        check(same, "all-zero table: quality plane 13 in every cube job");
        jobs_seen.delete();
      end

      // ABORT while the caps of a new job are pending and its stripe is recorded
      begin
        weight_table_t table_d;
        tag_t tag_d;
        logic [1:0] buffer_d;
        int unsigned done_after;
        bit bank_clear;
        table_d = random_table(1);
        write_table(table_d);
        write_reg(12'h010, 32'd256);
        write_reg(12'h014, 32'h00c8_0001);
        write_reg(12'h01c, 32'd256 * 3000);
        fork
          write_reg(12'h008, 32'h1);
          begin
            while (!job_start) @(posedge clk_i);
            start_job_stripe(0, 1'b0, tag_d, buffer_d);
          end
        join
        @(negedge clk_i);
        check(dut.caps_missing[tag_d] && dut.u_weight_caps.busy_o,
              "record held with its caps pending");
        fork
          write_reg(12'h008, 32'h2);
          begin
            done_after = 0;
            while (!dut.clear) begin
              @(posedge clk_i);
            end
            repeat (40) begin
              @(posedge clk_i);
              if (dut.caps_done || dut.u_weight_caps.busy_o) done_after++;
            end
          end
        join
        check(done_after == 0, "no caps computed after the abort cleared the unit");
        check(records == '0 && dut.caps_missing == '0, "records and pending caps cleared");
        bank_clear = 1'b1;
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (dut.u_records.bank_q[slot] != '0 || dut.weighted[slot]) bank_clear = 1'b0;
        end
        check(bank_clear, "priority bank cleared by the abort");
        check_queries(tag_d, '0, "query of the aborted stripe's slot");

        // the next job takes its own table and caps
        table_d = random_table(2);
        write_table(table_d);
        expect_start(1'b1, "job after the abort");
        repeat (30) @(posedge clk_i);
        start_job_stripe(0, 1'b1, tag_d, buffer_d);
        check(records[tag_d].weight_caps == reference_caps(table_d, 256, 200),
              "caps of the job after the abort");
        check_queries(tag_d, table_d, "stripe of the job after the abort");

        // a record written in the clock of job_start_o belongs to the new job
        begin
          weight_table_t table_e;
          tag_t tag_e;
          logic [1:0] buffer_e;
          stripe_rec_t record;
          table_e = random_table(4);
          write_table(table_e);
          while (!grant) @(posedge clk_i);
          tag_e = grant_tag;
          buffer_e = grant_buffer;
          take <= 1'b1;
          @(posedge clk_i);
          take <= 1'b0;
          fork
            write_reg(12'h008, 32'h1);
            begin
              while (!job_start) @(negedge clk_i);
              record = job_rec;
              record.stripe = 16'd0;
              record.coef_buffer = buffer_e;
              record.stream_area = 1'b0;
              rec_write = 1'b1;
              rec_tag = tag_e;
              rec = record;
              @(negedge clk_i);
              rec_write = 1'b0;
            end
          join
          check(dut.caps_missing[tag_e], "record of the start clock waits for the new caps");
          repeat (30) @(posedge clk_i);
          check(records[tag_e].weight_caps == reference_caps(table_e, 256, 200)
                  && !dut.caps_missing[tag_e], "record of the start clock takes the new caps");
          check_queries(tag_e, table_e, "record of the start clock");
        end
        pulse_abort_and_drain();
        write_table('0);
      end
    end

    expect_reg(12'h084, stripes_published, "stripes counted at their last packet");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("control test failed");
    $finish;
  end

  // stripes published, counted apart from the design
  initial stripes_published = 0;

  always @(posedge clk_i) begin
    if (rst_ni && publish && publish_stripe_end) stripes_published++;
  end

  initial begin
    #(64'd10_000_000);
    $display("FAIL: simulation timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("control test timed out");
    $finish;
  end

endmodule
