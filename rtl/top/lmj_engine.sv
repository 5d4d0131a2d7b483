module lmj_engine #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t,
    parameter type axis_req_t = lmj_pkg::axis_req_t,
    parameter type axis_rsp_t = lmj_pkg::axis_rsp_t,
    parameter type apb_req_t = lmj_pkg::apb_req_t,
    parameter type apb_rsp_t = lmj_pkg::apb_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  axis_req_t sensor_req_i,
    output axis_rsp_t sensor_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output axi_req_t  lpddr_req_o,
    input  axi_rsp_t  lpddr_rsp_i,
    output axi_req_t  mass_req_o,
    input  axi_rsp_t  mass_rsp_i,
    output logic      irq_o
);

  import lmj_pkg::*;

  localparam int unsigned Lanes = Cfg.num_lanes;
  localparam int unsigned Slots = Cfg.record_slots;
  localparam int unsigned Levels = 3;

  // reset
  logic rst_n;
  logic in_reset;

  lmj_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // control and stripe records
  apb_rsp_t apb_rsp;
  logic irq;
  stripe_rec_t [Slots-1:0] records;
  logic abort;
  logic draining;
  logic job_start;
  stripe_rec_t job_rec;
  logic [StripeNumWidth-1:0] job_stripes;
  logic [LengthWidth-1:0] idle_timeout;
  logic stripe_grant;
  tag_t stripe_grant_tag;
  logic [1:0] stripe_grant_buffer;
  logic stripe_take;
  logic rec_write;
  tag_t rec_tag;
  stripe_rec_t rec;
  stripe_flags_t ingest_flags;
  tag_t ingest_flag_tag;
  logic [15:0] fill_segments;
  logic [15:0] fill_columns;
  logic ingest_active;
  logic ingest_idle;
  logic stat_discard;
  logic stat_fill;
  logic stat_drop;
  logic stat_replaced;
  tag_t ingest_drop_tag;
  map_req_t map_req;
  map_rsp_t map_rsp;
  weight_query_t weight_query;
  weight_t weight;
  logic log_valid;
  ingest_log_e log_reason;
  logic [StripeNumWidth-1:0] log_stripe;
  logic drop_tagged;
  logic drop_last;
  ecc_event_t [EccUnits-1:0] ecc_events;
  logic [Lanes-1:0] done_valid;
  logic [Lanes-1:0] done_ready;

  ecc_event_t [Levels-1:0] spectral_ecc;
  ecc_event_t [Levels-1:0] along_ecc;

  // memory errors of the three levels of each transform step
  lmj_ecc_merge #(
      .Count(Levels)
  ) u_spectral_ecc (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .events_i(spectral_ecc),
      .event_o (ecc_events[EccSpectral])
  );

  lmj_ecc_merge #(
      .Count(Levels)
  ) u_along_ecc (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .events_i(along_ecc),
      .event_o (ecc_events[EccAlong])
  );

  logic dwt_idle;
  logic pipeline_idle;
  logic [Lanes-1:0] lane_free;
  logic dispatch_valid;
  logic dispatch_ready;
  cube_job_t dispatch_job;
  logic order_valid;
  logic order_ready;
  tag_t order_tag;
  logic [AxiAddrWidth-1:0] dring_base;
  logic [LengthWidth-1:0] dring_size;
  logic [LengthWidth-1:0] dring_rd;
  logic [AxiAddrWidth-1:0] desc_base;
  logic [LengthWidth-1:0] desc_count;
  logic [15:0] desc_cons;
  logic [LengthWidth-1:0] dring_wr;
  logic [15:0] desc_prod;
  logic publish;
  tag_t publish_tag;
  logic publish_stripe_end;
  logic publish_job_end;
  logic publish_truncated;
  logic publish_overlong;
  logic packet_error;
  tag_t packet_error_tag;
  logic desc_error;
  tag_t desc_error_tag;
  logic packetizer_idle;

  coef_done_t coef_done;
  saturated_count_t coef_saturated;
  tag_event_t coef_aborted;
  coef_done_t coef_event;
  tag_event_t buffer_release;
  tag_event_t loader_error;
  tag_event_t stream_error;
  tag_event_t packet_read_error;
  logic lpddr_read_error;
  logic lpddr_write_error;

  // drop of the job's last stripe
  assign drop_last = log_stripe == job_stripes - StripeNumWidth'(1);

  // a stripe aborted in the transform frees its buffer like a completed one
  assign coef_event = coef_done.valid ? coef_done : '{
          valid: coef_aborted.valid,
          tag: coef_aborted.tag,
          lpddr_error: 1'b0,
          saturated: 1'b0
      };

  lmj_control #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_control (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .apb_req_i            (apb_req_i),
      .apb_rsp_o            (apb_rsp),
      .irq_o                (irq),
      .abort_o              (abort),
      .draining_o           (draining),
      .ingest_idle_i        (ingest_idle),
      .dwt_idle_i           (dwt_idle),
      .pipeline_idle_i      (pipeline_idle),
      .job_start_o          (job_start),
      .job_rec_o            (job_rec),
      .job_stripes_o        (job_stripes),
      .idle_timeout_o       (idle_timeout),
      .stripe_grant_o       (stripe_grant),
      .stripe_grant_tag_o   (stripe_grant_tag),
      .stripe_grant_buffer_o(stripe_grant_buffer),
      .stripe_take_i        (stripe_take),
      .rec_write_i          (rec_write),
      .rec_tag_i            (rec_tag),
      .rec_i                (rec),
      .flag_valid_i         (ingest_flags != '0),
      .flag_tag_i           (ingest_flag_tag),
      .flag_set_i           (ingest_flags),
      .fill_segments_i      (fill_segments),
      .fill_columns_i       (fill_columns),
      .drop_valid_i         (stat_drop),
      .drop_tagged_i        (drop_tagged),
      .drop_tag_i           (ingest_drop_tag),
      .drop_last_i          (drop_last),
      .ingest_log_valid_i   (log_valid),
      .ingest_log_reason_i  (log_reason),
      .ingest_log_stripe_i  (log_stripe),
      .sample_taken_i       (sensor_req_i.tvalid && sensor_rsp_o.tready),
      .band_line_taken_i    (sensor_req_i.tvalid && sensor_rsp_o.tready && sensor_req_i.tlast),
      .cube_coded_i         (done_valid & done_ready),
      .sample_discarded_i   (stat_discard),
      .sample_filled_i      (stat_fill),
      .sample_replaced_i    (stat_replaced),
      .coef_done_i          (coef_event),
      .saturated_i          (coef_saturated),
      .loader_error_i       (loader_error),
      .stream_error_i       (stream_error),
      .read_error_i         (packet_read_error),
      .buffer_release_i     (buffer_release.valid),
      .buffer_release_id_i  (records[buffer_release.tag].coef_buffer),
      .ecc_i                (ecc_events),
      .lpddr_read_error_i   (lpddr_read_error),
      .lpddr_write_error_i  (lpddr_write_error),
      .records_o            (records),
      .lane_free_i          (lane_free),
      .job_valid_o          (dispatch_valid),
      .job_ready_i          (dispatch_ready),
      .job_o                (dispatch_job),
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
      .weight_o             (weight)
  );

  // ingest
  axis_rsp_t sensor_rsp;
  logic ingest_valid;
  logic ingest_ready;
  dwt_beat_t ingest_beat;

  lmj_ingest #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_ingest (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .sensor_req_i   (sensor_req_i),
      .sensor_rsp_o   (sensor_rsp),
      .job_start_i    (job_start),
      .job_rec_i      (job_rec),
      .job_stripes_i  (job_stripes),
      .abort_i        (abort),
      .idle_timeout_i (idle_timeout),
      .stripe_grant_i (stripe_grant),
      .grant_tag_i    (stripe_grant_tag),
      .grant_buffer_i (stripe_grant_buffer),
      .stripe_take_o  (stripe_take),
      .rec_write_o    (rec_write),
      .rec_tag_o      (rec_tag),
      .rec_o          (rec),
      .flag_set_o     (ingest_flags),
      .flag_tag_o     (ingest_flag_tag),
      .fill_segments_o(fill_segments),
      .fill_columns_o (fill_columns),
      .out_valid_o    (ingest_valid),
      .out_ready_i    (ingest_ready),
      .out_o          (ingest_beat),
      .job_active_o   (ingest_active),
      .ingest_idle_o  (ingest_idle),
      .stat_discard_o (stat_discard),
      .stat_fill_o    (stat_fill),
      .stat_drop_o    (stat_drop),
      .stat_replaced_o(stat_replaced),
      .drop_tagged_o  (drop_tagged),
      .drop_tag_o     (ingest_drop_tag),
      .map_req_i      (map_req),
      .map_rsp_o      (map_rsp),
      .log_valid_o    (log_valid),
      .log_reason_o   (log_reason),
      .log_stripe_o   (log_stripe),
      .ecc_o          (ecc_events[EccIngest])
  );

  // three transform levels
  logic [Levels:0] level_valid;
  logic [Levels:0] level_ready;
  dwt_beat_t level_beat[Levels+1];
  logic pair_valid[Levels];
  logic pair_ready[Levels];
  dwt_pair_t pair[Levels];
  logic [3*Levels-1:0] stage_idle;

  assign level_valid[0] = ingest_valid;
  assign ingest_ready = level_ready[0];
  assign level_beat[0] = ingest_beat;
  // the level-3 along-track stage sends everything to the cube writer
  assign level_ready[Levels] = 1'b1;
  assign dwt_idle = &stage_idle;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    logic spectral_valid;
    logic spectral_ready;
    dwt_beat_t spectral_beat;
    logic cross_valid;
    logic cross_ready;
    dwt_beat_t cross_beat;

    lmj_dwt_spectral #(
        .Cfg  (Cfg),
        .Level(level + 1)
    ) u_spectral (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .records_i  (records),
        .in_valid_i (level_valid[level]),
        .in_ready_o (level_ready[level]),
        .in_i       (level_beat[level]),
        .out_valid_o(spectral_valid),
        .out_ready_i(spectral_ready),
        .out_o      (spectral_beat),
        .idle_o     (stage_idle[3*level]),
        .ecc_o      (spectral_ecc[level])
    );

    lmj_dwt_cross #(
        .Cfg  (Cfg),
        .Level(level + 1)
    ) u_cross (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .records_i  (records),
        .in_valid_i (spectral_valid),
        .in_ready_o (spectral_ready),
        .in_i       (spectral_beat),
        .out_valid_o(cross_valid),
        .out_ready_i(cross_ready),
        .out_o      (cross_beat),
        .idle_o     (stage_idle[3*level+1])
    );

    lmj_dwt_along #(
        .Cfg  (Cfg),
        .Level(level + 1)
    ) u_along (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .records_i   (records),
        .in_valid_i  (cross_valid),
        .in_ready_o  (cross_ready),
        .in_i        (cross_beat),
        .pair_valid_o(pair_valid[level]),
        .pair_ready_i(pair_ready[level]),
        .pair_o      (pair[level]),
        .next_valid_o(level_valid[level+1]),
        .next_ready_i(level_ready[level+1]),
        .next_o      (level_beat[level+1]),
        .idle_o      (stage_idle[3*level+2]),
        .ecc_o       (along_ecc[level])
    );
  end

  // lpddr clients
  axi_req_t lpddr_req;
  axi_req_t mass_req;
  axi_req_t client_req[4];
  axi_rsp_t client_rsp[4];

  lmj_lpddr_port #(
      .Cfg  (Cfg),
      .req_t(axi_req_t),
      .rsp_t(axi_rsp_t)
  ) u_lpddr_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .client_req_i (client_req),
      .client_rsp_o (client_rsp),
      .mem_req_o    (lpddr_req),
      .mem_rsp_i    (lpddr_rsp_i),
      .read_error_o (lpddr_read_error),
      .write_error_o(lpddr_write_error)
  );

  // cube writer
  logic cube_writer_idle;

  lmj_cube_writer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_cube_writer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .abort_i     (abort),
      .draining_i  (draining),
      .records_i   (records),
      .pair_valid_i(pair_valid),
      .pair_ready_o(pair_ready),
      .pair_i      (pair),
      .axi_req_o   (client_req[ClientCubeWriter]),
      .axi_rsp_i   (client_rsp[ClientCubeWriter]),
      .done_o      (coef_done),
      .aborted_o   (coef_aborted),
      .idle_o      (cube_writer_idle),
      .ecc_o       (ecc_events[EccCubeWriter]),
      .saturated_o (coef_saturated)
  );

  // cube loader
  fill_req_t fill[Lanes];
  fill_rsp_t fill_rsp[Lanes];
  logic loaded_valid[Lanes];
  loaded_cube_t loaded;
  logic cube_read_done;
  tag_t cube_read_tag;
  logic [CubeWidth-1:0] cube_read_cube;
  logic loader_idle;
  logic any_loaded;

  lmj_cube_loader #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_cube_loader (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .records_i       (records),
      .job_valid_i     (dispatch_valid),
      .job_ready_o     (dispatch_ready),
      .job_i           (dispatch_job),
      .axi_req_o       (client_req[ClientCubeLoader]),
      .axi_rsp_i       (client_rsp[ClientCubeLoader]),
      .fill_o          (fill),
      .fill_rsp_i      (fill_rsp),
      .loaded_valid_o  (loaded_valid),
      .loaded_o        (loaded),
      .buffer_release_o(buffer_release),
      .cube_read_done_o(cube_read_done),
      .cube_read_tag_o (cube_read_tag),
      .cube_read_cube_o(cube_read_cube),
      .idle_o          (loader_idle),
      .ecc_o           (ecc_events[EccCubeLoader])
  );

  always_comb begin
    any_loaded = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      any_loaded = any_loaded || loaded_valid[lane];
    end
  end

  assign loader_error = '{valid: any_loaded && loaded.lpddr_error, tag: loaded.job.tag};

  // coder lanes
  axi_req_t lane_req[Lanes];
  axi_rsp_t lane_rsp[Lanes];
  cube_done_t [Lanes-1:0] done;
  logic [Lanes-1:0] lane_busy;
  logic [Lanes-1:0] hull_valid;
  logic [Lanes-1:0] hull_ready;
  hull_beat_t [Lanes-1:0] hull;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    lmj_lane #(
        .Cfg      (Cfg),
        .axi_req_t(axi_req_t),
        .axi_rsp_t(axi_rsp_t)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .abort_i       (abort),
        .fill_i        (fill[lane]),
        .fill_rsp_o    (fill_rsp[lane]),
        .loaded_valid_i(loaded_valid[lane]),
        .loaded_i      (loaded),
        .axi_req_o     (lane_req[lane]),
        .axi_rsp_i     (lane_rsp[lane]),
        .done_valid_o  (done_valid[lane]),
        .done_ready_i  (done_ready[lane]),
        .done_o        (done[lane]),
        .hull_valid_o  (hull_valid[lane]),
        .hull_ready_i  (hull_ready[lane]),
        .hull_o        (hull[lane]),
        .busy_o        (lane_busy[lane]),
        .ecc_o         (ecc_events[EccLaneFirst+lane])
    );

    assign lane_free[lane] = fill_rsp[lane].buffer_free;
  end

  assign pipeline_idle = cube_writer_idle && loader_idle && (lane_busy == '0);

  lmj_stream_arbiter #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_stream_arbiter (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .lane_req_i(lane_req),
      .lane_rsp_o(lane_rsp),
      .axi_req_o (client_req[ClientStreamWriter]),
      .axi_rsp_i (client_rsp[ClientStreamWriter])
  );

  // rate allocator
  logic [1:0] alloc_valid;
  alloc_result_t [1:0] alloc;
  logic [1:0] alloc_release;
  logic alloc_idle;
  logic packet_idle;

  lmj_rate_alloc #(
      .Cfg(Cfg)
  ) u_rate_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .lanes_idle_i    (loader_idle && (lane_busy == '0)),
      .records_i       (records),
      .hull_valid_i    (hull_valid),
      .hull_ready_o    (hull_ready),
      .hull_i          (hull),
      .result_valid_o  (alloc_valid),
      .result_o        (alloc),
      .result_release_i(alloc_release),
      .idle_o          (alloc_idle),
      .ecc_o           (ecc_events[EccRateAllocFirst+:2])
  );

  assign packetizer_idle = packet_idle && alloc_idle;

  // the lowest lane that reports an lpddr error in a clock names the logged stripe
  always_comb begin
    stream_error = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (done_valid[lane] && done_ready[lane] && done[lane].lpddr_error) begin
        stream_error = '{valid: 1'b1, tag: done[lane].tag};
      end
    end
  end

  // packetizer
  lmj_packetizer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_packetizer (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .abort_i             (abort),
      .draining_i          (draining),
      .records_i           (records),
      .order_valid_i       (order_valid),
      .order_ready_o       (order_ready),
      .order_tag_i         (order_tag),
      .done_valid_i        (done_valid),
      .done_ready_o        (done_ready),
      .done_i              (done),
      .dring_base_i        (dring_base),
      .dring_size_i        (dring_size),
      .dring_rd_i          (dring_rd),
      .desc_base_i         (desc_base),
      .desc_count_i        (desc_count),
      .desc_cons_i         (desc_cons),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .alloc_release_o     (alloc_release),
      .dring_wr_o          (dring_wr),
      .desc_prod_o         (desc_prod),
      .lpddr_req_o         (client_req[ClientPacketizer]),
      .lpddr_rsp_i         (client_rsp[ClientPacketizer]),
      .mass_req_o          (mass_req),
      .mass_rsp_i          (mass_rsp_i),
      .publish_o           (publish),
      .publish_tag_o       (publish_tag),
      .publish_stripe_end_o(publish_stripe_end),
      .publish_job_end_o   (publish_job_end),
      .publish_truncated_o (publish_truncated),
      .publish_overlong_o  (publish_overlong),
      .packet_error_o      (packet_error),
      .packet_error_tag_o  (packet_error_tag),
      .desc_error_o        (desc_error),
      .desc_error_tag_o    (desc_error_tag),
      .read_error_o        (packet_read_error),
      .idle_o              (packet_idle),
      .ecc_o               (ecc_events[EccPacketizer]),
      .weight_query_o      (weight_query),
      .weight_i            (weight)
  );

  // Control outputs are held low by the input reset as well as the synchronized
  // one. A simulation that starts from random state without a falling reset edge
  // keeps that state until the first clock, and the clients keep ready high.
  assign in_reset = !rst_ni || !rst_n;

  always_comb begin
    lpddr_req_o = lpddr_req;
    mass_req_o = mass_req;
    sensor_rsp_o = sensor_rsp;
    apb_rsp_o = apb_rsp;
    irq_o = irq;
    if (in_reset) begin
      lpddr_req_o.aw_valid = 1'b0;
      lpddr_req_o.w_valid = 1'b0;
      lpddr_req_o.w.last = 1'b0;
      lpddr_req_o.b_ready = 1'b0;
      lpddr_req_o.ar_valid = 1'b0;
      lpddr_req_o.r_ready = 1'b0;
      mass_req_o.aw_valid = 1'b0;
      mass_req_o.w_valid = 1'b0;
      mass_req_o.w.last = 1'b0;
      mass_req_o.b_ready = 1'b0;
      mass_req_o.ar_valid = 1'b0;
      mass_req_o.r_ready = 1'b0;
      sensor_rsp_o.tready = 1'b0;
      apb_rsp_o.pready = 1'b0;
      apb_rsp_o.pslverr = 1'b0;
      irq_o = 1'b0;
    end
  end

  // unit outputs that no other unit takes
  logic unused_top;
  assign unused_top = ^{
    ingest_active,
    cube_read_done,
    cube_read_tag,
    cube_read_cube,
    level_beat[Levels],
    level_valid[Levels]
  };

`ifndef SYNTHESIS
  assert_writer_events_apart :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(coef_done.valid && coef_aborted.valid))
  else $error("cube writer reported a done and an abort in one clock");

  assert_one_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_n) $onehot0(loaded_valid_packed()))
  else $error("loader reported two lanes loaded in one clock");

  function automatic logic [Lanes-1:0] loaded_valid_packed();
    logic [Lanes-1:0] packed_valid;
    for (int unsigned lane = 0; lane < Lanes; lane++) packed_valid[lane] = loaded_valid[lane];
    return packed_valid;
  endfunction
`endif

endmodule
