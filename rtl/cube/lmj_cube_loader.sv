module lmj_cube_loader
  import lmj_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                abort_i,
    input  stripe_rec_t  [Cfg.record_slots-1:0] records_i,
    input  logic                                job_valid_i,
    output logic                                job_ready_o,
    input  cube_job_t                           job_i,
    output axi_req_t                            axi_req_o,
    input  axi_rsp_t                            axi_rsp_i,
    output fill_req_t                           fill_o          [Cfg.num_lanes],
    input  fill_rsp_t                           fill_rsp_i      [Cfg.num_lanes],
    output logic                                loaded_valid_o  [Cfg.num_lanes],
    output loaded_cube_t                        loaded_o,
    output tag_event_t                          buffer_release_o,
    output logic                                cube_read_done_o,
    output tag_t                                cube_read_tag_o,
    output logic         [       CubeWidth-1:0] cube_read_cube_o,
    output logic                                idle_o,
    output ecc_event_t                          ecc_o
);

  localparam int unsigned Lanes = Cfg.num_lanes;
  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstBytes = BurstBeats * AxiStrbWidth;
  localparam int unsigned CubeBursts = CubeBytes / BurstBytes;
  localparam int unsigned CubeBeats = CubeBytes / AxiStrbWidth;
  localparam int unsigned MaxReads = Cfg.lpddr_max_reads;
  localparam int unsigned StagingBeats = MaxReads * BurstBeats;
  localparam int unsigned StagingAddrWidth = $clog2(StagingBeats);
  localparam int unsigned StagingCountWidth = StagingAddrWidth + 1;
  localparam int unsigned BurstCountWidth = $clog2(CubeBursts + 1);
  localparam int unsigned BeatCountWidth = $clog2(CubeBeats + 1);
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);
  localparam int unsigned JobDepth = 2;
  localparam logic [AxiIdWidth-1:0] ReadId = '0;

  // abort
  logic aborting_q;
  logic discard;
  logic ar_held_q;

  // job queue and read engine
  logic job_queued;
  logic job_valid;
  cube_job_t job_head;
  logic job_pop;
  logic started_q;
  logic [BurstCountWidth-1:0] bursts_q;
  logic start_cube;
  logic unpack_job_ready;
  logic flight_ready;
  logic ar_fire;
  logic [StagingCountWidth-1:0] reserved_q;
  logic [ReadCountWidth-1:0] reads_q;
  logic r_fire;
  logic r_burst_end;

  // staging buffer
  logic [StagingAddrWidth-1:0] write_ptr_q;
  logic [StagingAddrWidth-1:0] read_ptr_q;
  logic [StagingCountWidth-1:0] stored_q;
  logic staging_read;
  logic staging_valid_q;
  logic [AxiDataWidth:0] staging_rdata;
  logic staging_ecc_single;
  logic staging_ecc_double;

  // cubes whose data is returning
  typedef struct packed {
    tag_t tag;
    logic [CubeWidth-1:0] cube;
  } flight_t;

  logic flight_valid;
  flight_t flight_in;
  flight_t flight_head;
  logic [BeatCountWidth-1:0] returned_q;
  logic cube_returned;

  // unpack and sweep
  logic unpack_valid;
  logic unpack_take;
  logic unpack_ready;
  cube_job_t unpack_job;
  logic [Lanes-1:0] lane_ready;
  logic unpack_room;
  logic unpack_fill_valid;
  fill_req_t unpack_fill;
  logic [LaneWidth-1:0] unpack_lane;
  logic handoff_valid;
  logic handoff_ready;
  cube_job_t handoff_job;
  logic handoff_error;
  logic unpack_idle;
  logic sweep_fill_valid;
  fill_req_t sweep_fill;
  logic [LaneWidth-1:0] sweep_lane;
  logic sweep_busy;
  logic sweep_loaded_valid;
  logic sweep_ecc_double;
  tag_t sweep_ecc_tag;
  logic reporting;
  logic unused_rsp;
  logic [1:0] unused_count;
  logic [1:0] unused_flight_count;
  logic [1:0] unused_unpack_count;

  lmj_fifo #(
      .T    (cube_job_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (discard && !axi_req_o.ar_valid),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_queued),
      .out_ready_i(job_pop),
      .out_data_o (job_head),
      .count_o    (unused_count)
  );

  // An address raised before the abort stays up until it is taken, because AXI lets no valid
  // fall, so the job queue whose head supplies it is emptied only then. Read data returning
  // during the abort is dropped.
  assign discard = abort_i || aborting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
      ar_held_q  <= 1'b0;
    end else begin
      ar_held_q <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      if (abort_i) begin
        aborting_q <= 1'b1;
      end else if (aborting_q && (reads_q == '0) && !axi_req_o.ar_valid) begin
        aborting_q <= 1'b0;
      end
    end
  end

  assign job_valid = job_queued && !discard;

  // a cube is handed on before its first burst
  assign start_cube = job_valid && !started_q && unpack_job_ready && flight_ready;
  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign job_pop = ar_fire && (bursts_q == BurstCountWidth'(CubeBursts - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      bursts_q  <= '0;
    end else if (start_cube) begin
      started_q <= 1'b1;
      bursts_q  <= '0;
    end else if (discard && !axi_req_o.ar_valid) begin
      started_q <= 1'b0;
    end else if (ar_fire) begin
      bursts_q <= bursts_q + 1'b1;
      if (job_pop) started_q <= 1'b0;
    end
  end

  // room for the whole burst is reserved at the address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
      reads_q <= '0;
    end else begin
      if (discard) begin
        reserved_q <= '0;
      end else begin
        reserved_q <= reserved_q + (ar_fire ? StagingCountWidth'(BurstBeats) : '0)
                    - StagingCountWidth'(staging_read);
      end
      reads_q <= reads_q + ReadCountWidth'(ar_fire) - ReadCountWidth'(r_burst_end);
    end
  end

  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = ReadId;
    axi_req_o.ar.addr = job_head.coef_addr + AxiAddrWidth'({bursts_q, 8'h00});
    axi_req_o.ar.len = AxiLenWidth'(BurstBeats - 1);
    axi_req_o.ar.size = AxiSize16;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar_valid = ar_held_q
                      || (started_q && !discard
                          && (32'(reserved_q) + BurstBeats <= StagingBeats)
                          && (32'(reads_q) < MaxReads));
    axi_req_o.r_ready = 1'b1;
    axi_req_o.b_ready = 1'b1;
  end

  assign r_fire = axi_rsp_i.r_valid;
  assign r_burst_end = r_fire && axi_rsp_i.r.last;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.id};

  // staging ring
  lmj_ram_1r1w #(
      .Width(AxiDataWidth + 1),
      .Depth(StagingBeats)
  ) u_staging (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_req_i    (staging_read),
      .rd_addr_i   (read_ptr_q),
      .rdata_o     (staging_rdata),
      .wr_req_i    (r_fire && !discard),
      .wr_addr_i   (write_ptr_q),
      .wdata_i     ({axi_rsp_i.r.resp != AxiRespOkay, axi_rsp_i.r.data}),
      .ecc_single_o(staging_ecc_single),
      .ecc_double_o(staging_ecc_double)
  );

  // memory errors, tagged with the cube that took the word
  ecc_event_t [1:0] ecc_source;

  assign ecc_source[0] = '{
          single: staging_ecc_single,
          double: staging_ecc_double,
          has_tag: staging_ecc_double,
          tag: handoff_job.tag
      };
  assign ecc_source[1] = '{
          single: 1'b0,
          double: sweep_ecc_double,
          has_tag: sweep_ecc_double,
          tag: sweep_ecc_tag
      };

  // A staging word and a swept leaf word can fail in one clock for cubes of two stripes.
  // The error counts once, and the second stripe is named a clock later.
  lmj_ecc_merge #(
      .Count(2)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(ecc_source),
      .event_o (ecc_o)
  );

  assign staging_read = unpack_room && (stored_q != '0) && !discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      staging_valid_q <= 1'b0;
    end else if (discard) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      staging_valid_q <= 1'b0;
    end else begin
      if (r_fire) write_ptr_q <= write_ptr_q + 1'b1;
      if (staging_read) read_ptr_q <= read_ptr_q + 1'b1;
      stored_q <= stored_q + StagingCountWidth'(r_fire) - StagingCountWidth'(staging_read);
      staging_valid_q <= staging_read;
    end
  end

  // read completion per cube
  lmj_fifo #(
      .T    (flight_t),
      .Depth(JobDepth)
  ) u_flight_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (discard),
      .in_valid_i (start_cube),
      .in_ready_o (flight_ready),
      .in_data_i  (flight_in),
      .out_valid_o(flight_valid),
      .out_ready_i(cube_returned),
      .out_data_o (flight_head),
      .count_o    (unused_flight_count)
  );

  assign flight_in.tag  = job_head.tag;
  assign flight_in.cube = job_head.cube;
  assign cube_returned  = r_fire && !discard && (returned_q == BeatCountWidth'(CubeBeats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
      cube_read_done_o <= 1'b0;
      cube_read_tag_o <= '0;
      cube_read_cube_o <= '0;
      buffer_release_o <= '0;
    end else begin
      if (discard) begin
        returned_q <= '0;
      end else if (r_fire) begin
        returned_q <= cube_returned ? '0 : returned_q + 1'b1;
      end
      cube_read_done_o <= cube_returned;
      cube_read_tag_o <= flight_head.tag;
      cube_read_cube_o <= flight_head.cube;
      buffer_release_o.valid <= cube_returned
          && (BandCountWidth'(flight_head.cube) + 1'b1 == records_i[flight_head.tag].bands);
      buffer_release_o.tag <= flight_head.tag;
    end
  end

  // unpack into leaf words
  lmj_fifo #(
      .T    (cube_job_t),
      .Depth(JobDepth)
  ) u_unpack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (discard),
      .in_valid_i (start_cube),
      .in_ready_o (unpack_job_ready),
      .in_data_i  (job_head),
      .out_valid_o(unpack_valid),
      .out_ready_i(unpack_take),
      .out_data_o (unpack_job),
      .count_o    (unused_unpack_count)
  );

  assign unpack_take = unpack_valid && unpack_ready;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_ready
    assign lane_ready[lane] = fill_rsp_i[lane].buffer_free
                           && !(sweep_busy && (sweep_lane == LaneWidth'(lane)));
  end

  lmj_cube_loader_unpack #(
      .Cfg(Cfg)
  ) u_unpack (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .abort_i             (abort_i),
      .job_valid_i         (unpack_valid),
      .job_ready_o         (unpack_ready),
      .job_i               (unpack_job),
      .lane_ready_i        (lane_ready),
      .room_o              (unpack_room),
      .beat_request_i      (staging_read),
      .beat_valid_i        (staging_valid_q),
      .beat_i              (staging_rdata[AxiDataWidth-1:0]),
      .beat_error_i        (staging_rdata[AxiDataWidth]),
      .beat_uncorrectable_i(staging_ecc_double && !aborting_q),
      .fill_valid_o        (unpack_fill_valid),
      .fill_o              (unpack_fill),
      .lane_o              (unpack_lane),
      .done_valid_o        (handoff_valid),
      .done_ready_i        (handoff_ready),
      .done_job_o          (handoff_job),
      .done_error_o        (handoff_error),
      .idle_o              (unpack_idle)
  );

  // octree sweep of the filled buffer
  lmj_cube_loader_sweep u_sweep (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .abort_i              (abort_i),
      .start_valid_i        (handoff_valid),
      .start_ready_o        (handoff_ready),
      .start_job_i          (handoff_job),
      .start_error_i        (handoff_error),
      .fill_valid_o         (sweep_fill_valid),
      .fill_o               (sweep_fill),
      .lane_o               (sweep_lane),
      .busy_o               (sweep_busy),
      .rdata_i              (fill_rsp_i[sweep_lane].rdata),
      .rdata_uncorrectable_i(fill_rsp_i[sweep_lane].uncorrectable),
      .loaded_valid_o       (sweep_loaded_valid),
      .loaded_o             (loaded_o),
      .ecc_double_o         (sweep_ecc_double),
      .ecc_tag_o            (sweep_ecc_tag)
  );

  // lane ports
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    always_comb begin
      fill_o[lane] = '0;
      if (sweep_fill_valid && (sweep_lane == LaneWidth'(lane))) begin
        fill_o[lane] = sweep_fill;
      end else if (unpack_fill_valid && (unpack_lane == LaneWidth'(lane))) begin
        fill_o[lane] = unpack_fill;
      end
    end

    assign loaded_valid_o[lane] = sweep_loaded_valid && (loaded_o.job.lane == LaneWidth'(lane));
  end

  // no abort, job, read, staged beat, unpack, sweep or report left
  assign reporting = sweep_loaded_valid || cube_read_done_o || buffer_release_o.valid;
  assign idle_o = !aborting_q && !job_queued && !unpack_valid && !flight_valid && (reads_q == '0)
               && (reserved_q == '0) && !staging_valid_q && unpack_idle && !sweep_busy
               && !reporting;

`ifndef SYNTHESIS
  assert_no_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !axi_req_o.aw_valid && !axi_req_o.w_valid && axi_req_o.b_ready && axi_req_o.r_ready)
  else $error("loader raised a write or dropped r_ready");

  assert_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("ar changed while stalled");

  assert_staging_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(reserved_q) <= StagingBeats && stored_q <= reserved_q)
  else $error("staging buffer overrun");

  assert_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire |-> (flight_valid || discard) && reads_q != '0)
  else $error("read data without a read");

  assert_lanes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sweep_fill_valid && unpack_fill_valid |-> sweep_lane != unpack_lane)
  else $error("unpack and sweep on one lane");

  assert_page_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.ar_valid |-> axi_req_o.ar.addr[7:0] == 8'h00)
  else $error("read burst not on a 256-byte boundary");

  assert_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    idle_o |-> !axi_req_o.ar_valid && !r_fire && !unpack_fill_valid && !sweep_fill_valid)
  else $error("idle loader still reads or fills");

  assert_idle_unpack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unpack_idle |-> !unpack_fill_valid)
  else $error("idle unpacker wrote a leaf");

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane_check
    assert_uncorrectable_swept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_rsp_i[lane].uncorrectable |-> sweep_busy && sweep_lane == LaneWidth'(lane))
    else $error("uncorrectable read of lane %0d outside its sweep", lane);
  end
`endif

endmodule
