module lmj_ctrl_dispatch #(
    parameter  lmj_pkg::cfg_t Cfg   = lmj_pkg::DefaultCfg,
    localparam int unsigned   Slots = Cfg.record_slots,
    localparam int unsigned   Lanes = Cfg.num_lanes
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          clear_i,
    input  logic                                          ready_valid_i,
    input  lmj_pkg::tag_t                                 ready_tag_i,
    output logic                                          ready_pop_o,
    input  lmj_pkg::stripe_rec_t [             Slots-1:0] records_i,
    input  logic                 [             Slots-1:0] weighted_i,
    output lmj_pkg::tag_t                                 weight_tag_o,
    output logic                 [lmj_pkg::CubeWidth-1:0] weight_cube_o,
    input  lmj_pkg::weight_t                              weight_i,
    input  logic                 [                   1:0] area_busy_i,
    output logic                                          area_take_o,
    output logic                                          area_take_id_o,
    output logic                                          order_valid_o,
    input  logic                                          order_ready_i,
    output lmj_pkg::tag_t                                 order_tag_o,
    input  logic                 [             Lanes-1:0] lane_free_i,
    output logic                                          job_valid_o,
    input  logic                                          job_ready_i,
    output lmj_pkg::cube_job_t                            job_o,
    output logic                                          idle_o
);

  import lmj_pkg::*;

  localparam logic [AxiAddrWidth-1:0] BufferBytes = 32'h00a0_0000;
  localparam logic [AxiAddrWidth-1:0] CubeStride = CubeBytes;
  localparam int unsigned AreaShift = 8;
  localparam int unsigned LaneIndexWidth = LaneWidth;

  typedef enum logic [2:0] {
    StateIdle,
    StateShare,
    StateSetup,
    StatePick,
    StateSend
  } state_e;

  state_e state_q;
  tag_t tag_q;
  stripe_rec_t record;
  logic [CubeWidth-1:0] cube_q;
  logic [AxiAddrWidth-1:0] coef_addr_q;
  logic [AxiAddrWidth-1:0] slot_addr_q;
  logic [Weights-1:0][LengthWidth-1:0] cap_bytes_q;
  logic [Lanes-1:0] promised_q;
  logic [LaneIndexWidth-1:0] last_lane_q;
  logic job_valid_q;
  cube_job_t job_q;

  assign record = records_i[tag_q];

  // Share and caps for fixed rate, one cap for each priority. A stripe whose table is all zeros
  // takes its record's cube_cap for every priority, which is what the caps unit gives for it.
  logic share_start;
  logic share_done;
  logic share_busy;
  weight_caps_t share_caps;
  logic [Weights-1:0][LengthWidth-1:0] cap_bytes;

  always_comb begin
    for (int unsigned weight = 0; weight < Weights; weight++) begin
      share_caps[weight] = weighted_i[ready_tag_i] ? records_i[ready_tag_i].weight_caps[weight]
                         : WeightCapWidth'(records_i[ready_tag_i].cube_cap);
    end
  end

  lmj_ctrl_share #(
      .Caps    (Weights),
      .CapWidth(WeightCapWidth)
  ) u_share (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (share_start),
      .budget_i   (records_i[ready_tag_i].budget),
      .bands_i    (records_i[ready_tag_i].bands),
      .cap_i      (share_caps),
      .busy_o     (share_busy),
      .done_o     (share_done),
      .cap_bytes_o(cap_bytes)
  );

  // Priority of the cube to send, read from the bank a clock ahead: the next cube while one
  // waits for its handshake, cube 0 before the stripe's first.
  logic [PlaneWidth-1:0] quality_plane;

  assign weight_tag_o = tag_q;
  assign weight_cube_o = (state_q == StateSend) ? cube_q + 1'b1
                       : (state_q == StatePick) ? cube_q : '0;

  always_comb begin
    quality_plane = record.quality_plane;
    if (record.mode == ModeFixedQuality) begin
      quality_plane = (record.quality_plane > PlaneWidth'(weight_i))
                    ? record.quality_plane - PlaneWidth'(weight_i) : '0;
    end
  end

  // a stripe starts once its stream area is clear
  logic head_area;

  assign head_area = records_i[ready_tag_i].stream_area;
  assign share_start = (state_q == StateIdle) && ready_valid_i && !area_busy_i[head_area]
                     && order_ready_i && !share_busy && !clear_i;
  assign area_take_o = share_start;
  assign area_take_id_o = head_area;
  assign order_valid_o = share_start;
  assign order_tag_o = ready_tag_i;

  // lane choice, round robin over lanes with a free idle buffer
  logic [Lanes-1:0] lane_open;
  logic lane_found;
  logic [LaneIndexWidth-1:0] lane_pick;

  assign lane_open = lane_free_i & ~promised_q;

  always_comb begin
    lane_found = 1'b0;
    lane_pick  = '0;
    for (int unsigned step = 1; step <= Lanes; step++) begin
      logic [LaneIndexWidth-1:0] candidate;
      candidate = last_lane_q + LaneIndexWidth'(step);
      if (!lane_found && lane_open[candidate]) begin
        lane_found = 1'b1;
        lane_pick  = candidate;
      end
    end
  end

  logic job_fire;
  logic last_cube;

  assign job_fire = job_valid_q && job_ready_i;
  assign last_cube = (BandCountWidth'(cube_q) == record.bands - 1'b1);
  assign ready_pop_o = job_fire && last_cube;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      tag_q <= '0;
      cube_q <= '0;
      coef_addr_q <= '0;
      slot_addr_q <= '0;
      cap_bytes_q <= '0;
      last_lane_q <= LaneIndexWidth'(Lanes - 1);
      job_valid_q <= 1'b0;
      job_q <= '0;
    end else if (clear_i) begin
      state_q <= StateIdle;
      job_valid_q <= 1'b0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (share_start) begin
            tag_q   <= ready_tag_i;
            state_q <= StateShare;
          end
        end

        StateShare: begin
          if (share_done) begin
            for (int unsigned weight = 0; weight < Weights; weight++) begin
              cap_bytes_q[weight] <= (record.mode == ModeFixedRate) ? cap_bytes[weight] : '1;
            end
            state_q <= StateSetup;
          end
        end

        StateSetup: begin
          cube_q <= '0;
          coef_addr_q <= record.layout.coef_base + ((record.coef_buffer == 2'd0) ? '0
                       : (record.coef_buffer == 2'd1) ? BufferBytes : (BufferBytes << 1));
          slot_addr_q <= record.layout.stream_base
                       + (record.stream_area ? (record.layout.slot_bytes << AreaShift) : '0);
          state_q <= StatePick;
        end

        StatePick: begin
          if (lane_found) begin
            job_valid_q <= 1'b1;
            job_q <= '{
                tag: tag_q,
                cube: cube_q,
                lane: lane_pick,
                coef_addr: coef_addr_q,
                slot_addr: slot_addr_q,
                slot_bytes: record.layout.slot_bytes,
                mode: record.mode,
                cap_bytes: cap_bytes_q[weight_i],
                quality_plane: quality_plane,
                weight: weight_i
            };
            last_lane_q <= lane_pick;
            state_q <= StateSend;
          end
        end

        StateSend: begin
          if (job_fire) begin
            job_valid_q <= 1'b0;
            cube_q <= cube_q + 1'b1;
            coef_addr_q <= coef_addr_q + CubeStride;
            slot_addr_q <= slot_addr_q + record.layout.slot_bytes;
            state_q <= last_cube ? StateIdle : StatePick;
          end
        end

        default: state_q <= StateIdle;
      endcase
    end
  end

  // a promise lasts until the loader starts filling that buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promised_q <= '0;
    end else if (clear_i) begin
      promised_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (job_fire && job_q.lane == LaneIndexWidth'(lane)) begin
          promised_q[lane] <= 1'b1;
        end else if (!lane_free_i[lane]) begin
          promised_q[lane] <= 1'b0;
        end
      end
    end
  end

  assign job_valid_o = job_valid_q;
  assign job_o = job_q;
  assign idle_o = (state_q == StateIdle) && !job_valid_q;

  logic unused_record;
  assign unused_record = ^record;

`ifndef SYNTHESIS
  assert_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
    job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ))
  else $error("cube job changed while waiting");

  assert_lane_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StatePick && lane_found |-> lane_free_i[lane_pick] && !promised_q[lane_pick])
  else $error("cube sent to a lane without a free buffer");

  assert_cube_in_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_o |-> BandCountWidth'(job_o.cube) < record.bands)
  else $error("cube index past the stripe");
`endif

endmodule
