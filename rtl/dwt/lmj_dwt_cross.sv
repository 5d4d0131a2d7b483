module lmj_dwt_cross #(
    parameter lmj_pkg::cfg_t Cfg   = lmj_pkg::DefaultCfg,
    parameter int unsigned   Level = 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  lmj_pkg::stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  lmj_pkg::dwt_beat_t                          in_i,
    output logic                                        out_valid_o,
    input  logic                                        out_ready_i,
    output lmj_pkg::dwt_beat_t                          out_o,
    output logic                                        idle_o
);

  import lmj_pkg::*;
  import lmj_dwt_spectral_pkg::*;

  // level geometry
  localparam int unsigned Lines = Cfg.stripe_lines >> (Level - 1);
  localparam int unsigned Pixels = Cfg.strip_pixels >> (Level - 1);
  localparam int unsigned PixelShift = $clog2(Pixels);

  // Every output leaves the same number of clocks after its slot is issued.
  // The 5/3 results wait in a delay line for the 9/7 cascade, so stripes of
  // either filter can follow each other without reordering.
  localparam int unsigned Stages = 7;
  localparam int unsigned LaneStages = 3;
  localparam int unsigned ResultStage = Stages - 2;
  localparam int unsigned NarrowDelay = ResultStage - 1;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  localparam logic [OutCountWidth-1:0] FullReserve = OutCountWidth'(OutDepth);

  if (Pixels < 8) begin : gen_width_check
    $error("the cross-track stage needs at least eight pixels a band-line");
  end

  // a slot is reserved from its issue until it is taken from the queue
  if (OutDepth < Stages + 1) begin : gen_depth_check
    $error("the output queue must cover the pipeline at full rate");
  end

  typedef logic [PixelShift-1:0] pixel_t;

  // what a 9/7 step 1 pair produces
  typedef enum logic [1:0] {
    PairNone = 2'd0,
    PairOwn = 2'd1,
    PairTailFirst = 2'd2,
    PairTailSecond = 2'd3
  } pair_e;

  typedef struct packed {
    logic valid;
    role_e role;
    logic mirror;
    logic second;
    coef_t sample;
    filter_e filter;
  } lane_t;

  typedef struct packed {
    logic valid;
    source_e source;
    logic high;
    logic [1:0] index;
    logic wide;
    dwt_beat_t beat;
  } slot_t;

  // stripe position
  logic active;
  pixel_t pixel;
  logic [LineWidth-1:0] line;
  logic unused_inner;
  // band-lines arrive in the spectral stage's Mallat order, so the band is
  // taken from the beat
  logic [BandWidth-1:0] unused_band_line;
  logic pixel_end;
  logic stripe_end;
  filter_e beat_filter;
  logic beat_wide;
  role_e role;
  logic mirror;
  logic second;
  logic own_next;
  logic own_first;
  pixel_t own_pixel;
  pixel_t tail_pixel;

  // deferred tail of the last band-line
  logic tail_valid_q;
  logic [1:0] tail_count_q;
  logic tail_wide_q;
  logic [1:0] tail_final;
  tag_t tail_tag_q;
  logic [BandWidth-1:0] tail_band_q;
  logic [LineWidth-1:0] tail_line_q;
  logic tail_stripe_end_q;
  coef_t tail_low_q;
  coef_t tail_high_q;
  logic tail_start;
  logic tail_drop;

  // abort marker waiting for the previous stripe's tail
  logic marker_valid_q;
  tag_t marker_tag_q;

  // slot arbitration
  logic pop;
  logic credit;
  logic in_fire;
  logic marker_accept;
  logic data_fire;
  logic own_fire;
  logic tail_fire;
  logic marker_fire;
  logic slot_issue;
  logic [OutCountWidth-1:0] reserved_q;

  // pipeline
  lane_t lane_d;
  slot_t slot_d;
  lane_t lane_q[LaneStages];
  slot_t slot_q[Stages];
  coef_t even_q;
  coef_t odd_q;
  coef_t high_keep_q;
  coef_t result_q;
  coef_t result_d;
  coef_t narrow_d;
  coef_t narrow_q[NarrowDelay];
  coef_t wide_result;
  coef_t predict_odd;
  coef_t predict_next;
  logic lift_enable;
  coef_t lift_low;
  coef_t lift_high;
  logic lift_unsupported;

  // 9/7 cascade
  logic step0_done;
  coef_t s1_q;
  coef_t d1_q;
  coef_t s1_prev_q;
  coef_t d1_prev_q;
  logic closing_q;
  pair_e step1_pair;
  logic step1_enable;
  coef_t step1_even;
  coef_t step1_odd;
  coef_t step1_next;
  logic step1_mirror;
  coef_t step1_low;
  coef_t step1_high;
  logic step1_unsupported;
  pair_e step1_pair_q;
  coef_t s2_q;
  coef_t d2_q;
  pair_e scale_pair_q;
  pair_e scaled_pair_q;
  coef_t scaled_low;
  coef_t scaled_high;
  coef_t scaled_high_keep_q;
  coef_t tail_values_q[4];

  // output queue
  logic push;
  dwt_beat_t push_beat;
  logic fifo_in_ready;
  logic [OutCountWidth-1:0] fifo_count;
  logic lanes_busy;

  // position and lifting role of the next input beat
  lmj_dwt_position #(
      .Cfg           (Cfg),
      .InnerCount    (1),
      .SequenceLength(Pixels),
      .GroupShift    (Level - 1),
      .GroupWidth    (BandWidth),
      .Lines         (Lines)
  ) u_position (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .records_i     (records_i),
      .tag_i         (in_i.tag),
      .first_i       (in_i.first),
      .last_i        (in_i.last),
      .advance_i     (data_fire),
      .restart_i     (marker_accept),
      .active_o      (active),
      .inner_o       (unused_inner),
      .sequence_o    (pixel),
      .group_o       (unused_band_line),
      .line_o        (line),
      .sequence_end_o(pixel_end),
      .stripe_end_o  (stripe_end),
      .filter_o      (beat_filter),
      .wide_o        (beat_wide),
      .role_o        (role),
      .mirror_o      (mirror),
      .second_o      (second),
      .own_next_o    (own_next),
      .own_first_o   (own_first),
      .own_index_o   (own_pixel),
      .tail_wide_i   (tail_wide_q),
      .tail_kind_i   (tail_count_q),
      .tail_index_o  (tail_pixel)
  );

  // slot arbitration
  assign pop = out_valid_o && out_ready_i;
  assign credit = (reserved_q != FullReserve) || pop;
  assign in_ready_o = credit && !((tail_valid_q || marker_valid_q) && own_next)
                    && !(marker_valid_q && in_i.abort);
  assign in_fire = in_valid_i && in_ready_o;
  assign marker_accept = in_fire && in_i.abort;
  assign data_fire = in_fire && !in_i.abort;
  assign own_fire = data_fire && own_next;
  assign tail_drop = marker_accept && tail_valid_q && !tail_stripe_end_q;
  assign tail_fire = tail_valid_q && credit && !own_fire && !tail_drop;
  assign marker_fire = marker_valid_q && !tail_valid_q && credit;
  assign slot_issue = own_fire || tail_fire || marker_fire;
  assign tail_start = data_fire && pixel_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (slot_issue != pop) begin
      reserved_q <= slot_issue ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  // tail bookkeeping, two beats for 5/3 and four for 9/7
  assign tail_final = tail_wide_q ? 2'd3 : 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_count_q <= '0;
      tail_wide_q <= 1'b0;
      tail_tag_q <= '0;
      tail_band_q <= '0;
      tail_line_q <= '0;
      tail_stripe_end_q <= 1'b0;
    end else if (tail_start) begin
      tail_valid_q <= 1'b1;
      tail_count_q <= '0;
      tail_wide_q <= beat_wide;
      tail_tag_q <= in_i.tag;
      tail_band_q <= in_i.band;
      tail_line_q <= line;
      tail_stripe_end_q <= stripe_end;
    end else if (tail_drop) begin
      tail_valid_q <= 1'b0;
      tail_count_q <= '0;
    end else if (tail_fire) begin
      tail_valid_q <= (tail_count_q != tail_final);
      tail_count_q <= tail_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_valid_q <= 1'b0;
      marker_tag_q   <= '0;
    end else if (marker_accept) begin
      marker_valid_q <= 1'b1;
      marker_tag_q   <= in_i.tag;
    end else if (marker_fire) begin
      marker_valid_q <= 1'b0;
    end
  end

  // stage one entry
  always_comb begin
    lane_d = '0;
    lane_d.valid = data_fire;
    lane_d.role = role;
    lane_d.mirror = mirror;
    lane_d.second = second;
    lane_d.sample = in_i.data;
    lane_d.filter = beat_filter;

    slot_d = '0;
    slot_d.valid = slot_issue;
    if (own_fire) begin
      slot_d.source = SourceOwn;
      slot_d.high = (role != RoleEven);
      slot_d.wide = beat_wide;
      slot_d.beat.pixel[PixelShift-1:0] = own_pixel;
      slot_d.beat.band = in_i.band;
      slot_d.beat.line = line;
      slot_d.beat.tag = in_i.tag;
      slot_d.beat.first = own_first;
    end else if (tail_fire) begin
      slot_d.source = SourceTail;
      slot_d.index = tail_count_q;
      slot_d.wide = tail_wide_q;
      slot_d.beat.pixel[PixelShift-1:0] = tail_pixel;
      slot_d.beat.band = tail_band_q;
      slot_d.beat.line = tail_line_q;
      slot_d.beat.tag = tail_tag_q;
      slot_d.beat.last = tail_stripe_end_q && (tail_count_q == tail_final);
    end else if (marker_fire) begin
      slot_d.source = SourceMarker;
      slot_d.beat.tag = marker_tag_q;
      slot_d.beat.abort = 1'b1;
    end
  end

  // control shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < LaneStages; stage++) begin
        lane_q[stage] <= '0;
      end
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        slot_q[stage] <= '0;
      end
    end else begin
      lane_q[0] <= lane_d;
      slot_q[0] <= slot_d;
      for (int unsigned stage = 1; stage < LaneStages; stage++) begin
        lane_q[stage] <= lane_q[stage-1];
      end
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  // stage one, samples kept and predict
  always_ff @(posedge clk_i) begin
    if (lane_q[0].valid) begin
      case (lane_q[0].role)
        RoleFirstEven, RoleEven: even_q <= lane_q[0].sample;
        RoleFirstOdd, RoleOdd: odd_q <= lane_q[0].sample;
        default: ;
      endcase
    end
  end

  assign lift_enable = lane_q[0].valid && ((lane_q[0].role == RoleEven)
                                        || (lane_q[0].role == RoleLast));
  assign predict_odd = (lane_q[0].role == RoleLast) ? lane_q[0].sample : odd_q;
  assign predict_next = (lane_q[0].role == RoleLast) ? even_q : lane_q[0].sample;

  lmj_lift u_lift (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (lift_enable),
      .filter_i     (lane_q[0].filter),
      .even_i       (even_q),
      .odd_i        (predict_odd),
      .next_even_i  (predict_next),
      .mirror_i     (lane_q[0].mirror),
      .high_prev_i  (high_keep_q),
      .low_o        (lift_low),
      .high_o       (lift_high),
      .unsupported_o(lift_unsupported)
  );

  // stage two, update and 5/3 results
  assign step0_done = lane_q[1].valid && ((lane_q[1].role == RoleEven)
                                       || (lane_q[1].role == RoleLast));

  always_ff @(posedge clk_i) begin
    if (lane_q[1].valid && (lane_q[1].role == RoleEven)) begin
      high_keep_q <= lift_high;
    end
    if (lane_q[1].valid && (lane_q[1].role == RoleLast)) begin
      tail_low_q  <= lift_low;
      tail_high_q <= lift_high;
    end
  end

  always_comb begin
    case (slot_q[1].source)
      SourceOwn: narrow_d = slot_q[1].high ? high_keep_q : lift_low;
      SourceTail: narrow_d = slot_q[1].index[0] ? tail_high_q : tail_low_q;
      default: narrow_d = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    narrow_q[0] <= narrow_d;
    for (int unsigned stage = 1; stage < NarrowDelay; stage++) begin
      narrow_q[stage] <= narrow_q[stage-1];
    end
  end

  // 9/7 step 1, pair i-1 once S1[i] is known
  always_ff @(posedge clk_i) begin
    if (step0_done) begin
      s1_q <= lift_low;
      d1_q <= lift_high;
      s1_prev_q <= s1_q;
      d1_prev_q <= d1_q;
    end
  end

  always_comb begin
    step1_pair = PairNone;
    if (closing_q) begin
      step1_pair = PairTailSecond;
    end else if (lane_q[2].valid && (lane_q[2].filter == Filter97)) begin
      if (lane_q[2].role == RoleLast) begin
        step1_pair = PairTailFirst;
      end else if ((lane_q[2].role == RoleEven) && !lane_q[2].mirror) begin
        step1_pair = PairOwn;
      end
    end
  end

  // the band-line's last pair repeats S1[N/2-1] on its right, one clock after
  // the pair before it
  assign step1_enable = (step1_pair != PairNone);
  assign step1_even = closing_q ? s1_q : s1_prev_q;
  assign step1_odd = closing_q ? d1_q : d1_prev_q;
  assign step1_next = s1_q;
  assign step1_mirror = !closing_q && lane_q[2].second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closing_q <= 1'b0;
      step1_pair_q <= PairNone;
      scale_pair_q <= PairNone;
      scaled_pair_q <= PairNone;
    end else begin
      closing_q <= lane_q[2].valid && (lane_q[2].filter == Filter97) && (lane_q[2].role == RoleLast);
      step1_pair_q <= step1_pair;
      scale_pair_q <= step1_pair_q;
      scaled_pair_q <= scale_pair_q;
    end
  end

  lmj_lift #(
      .Step(1)
  ) u_lift_second (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (step1_enable),
      .filter_i     (Filter97),
      .even_i       (step1_even),
      .odd_i        (step1_odd),
      .next_even_i  (step1_next),
      .mirror_i     (step1_mirror),
      .high_prev_i  (d2_q),
      .low_o        (step1_low),
      .high_o       (step1_high),
      .unsupported_o(step1_unsupported)
  );

  always_ff @(posedge clk_i) begin
    if (step1_pair_q != PairNone) begin
      s2_q <= step1_low;
      d2_q <= step1_high;
    end
  end

  lmj_lift_scale u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(scale_pair_q != PairNone),
      .low_i   (s2_q),
      .high_i  (d2_q),
      .low_o   (scaled_low),
      .high_o  (scaled_high)
  );

  always_ff @(posedge clk_i) begin
    case (scaled_pair_q)
      PairOwn: scaled_high_keep_q <= scaled_high;
      PairTailFirst: begin
        tail_values_q[0] <= scaled_low;
        tail_values_q[1] <= scaled_high;
      end
      PairTailSecond: begin
        tail_values_q[2] <= scaled_low;
        tail_values_q[3] <= scaled_high;
      end
      default: ;
    endcase
  end

  // result stage, both filters meet here
  always_comb begin
    case (slot_q[ResultStage].source)
      SourceOwn: wide_result = slot_q[ResultStage].high ? scaled_high_keep_q : scaled_low;
      SourceTail: wide_result = tail_values_q[slot_q[ResultStage].index];
      default: wide_result = '0;
    endcase
    result_d = slot_q[ResultStage].wide ? wide_result : narrow_q[NarrowDelay-1];
  end

  always_ff @(posedge clk_i) begin
    if (slot_q[ResultStage].valid) begin
      result_q <= result_d;
    end
  end

  // output
  always_comb begin
    push_beat = slot_q[Stages-1].beat;
    push_beat.data = (slot_q[Stages-1].source == SourceMarker) ? coef_t'(0) : result_q;
  end

  assign push = slot_q[Stages-1].valid;

  lmj_fifo #(
      .T    (dwt_beat_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (fifo_count)
  );

  // idle
  always_comb begin
    lanes_busy = closing_q || (step1_pair_q != PairNone) || (scale_pair_q != PairNone)
               || (scaled_pair_q != PairNone);
    for (int unsigned stage = 0; stage < LaneStages; stage++) begin
      lanes_busy = lanes_busy || lane_q[stage].valid;
    end
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      lanes_busy = lanes_busy || slot_q[stage].valid;
    end
  end

  assign idle_o = !active && !tail_valid_q && !marker_valid_q && (reserved_q == '0) && !lanes_busy;

  // step 0 serves both filters and step 1 sees 9/7 pairs only
  logic unused_status;
  assign unused_status = lift_unsupported ^ step1_unsupported;

`ifndef SYNTHESIS
  assert_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_in_ready)
  else $error("output queue overflow");

  assert_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved_q <= FullReserve && fifo_count <= reserved_q)
  else $error("output reservations out of step with the queue");

  // a 5/3 stripe right after a 9/7 stripe waits while the longer tail drains
  assert_ready_with_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_ready_i && !(marker_valid_q && in_i.abort) && !(tail_valid_q && tail_wide_q && !beat_wide)
    |-> in_ready_o)
  else $error("input stalled while the output is accepted");

  assert_single_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {own_fire, tail_fire, marker_fire}
  ))
  else $error("two sources in one output slot");

  assert_tail_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_start |-> !tail_valid_q)
  else $error("band-line tail started while the previous one drains");

  assert_closing_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    closing_q |-> !(lane_q[2].valid && (lane_q[2].filter == Filter97)
                    && ((lane_q[2].role == RoleEven) || (lane_q[2].role == RoleLast))))
  else $error("closing step 1 pair met another pair");

  assert_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("input changed while stalled");

  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("output changed while stalled");

  assert_in_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire |-> (in_i.pixel == PixelWidth'(pixel)) && (in_i.line == line))
  else
    $error(
        "input beat at pixel %0d band %0d line %0d out of order", in_i.pixel, in_i.band, in_i.line
    );

  assert_out_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_o.abort |-> BandCountWidth'(out_o.band)
                                    < (records_i[out_o.tag].bands >> (Level - 1)))
  else $error("output position out of range");
`endif

endmodule
