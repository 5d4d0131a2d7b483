module lmj_dwt_spectral_front #(
    parameter lmj_pkg::cfg_t Cfg    = lmj_pkg::DefaultCfg,
    parameter int unsigned   Level  = 1,
    parameter type           lane_t = logic,
    parameter type           slot_t = logic,
    parameter int unsigned   OutDepth = 8,
    localparam int unsigned  ReserveWidth = $clog2(OutDepth + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  lmj_pkg::stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  lmj_pkg::dwt_beat_t                          in_i,
    input  logic                                        pop_i,
    input  logic                                        out_ready_i,
    output lane_t                                       lane_o,
    output slot_t                                       slot_o,
    output logic [ReserveWidth-1:0]                     reserved_o,
    output logic                                        busy_o
);

  import lmj_pkg::*;
  import lmj_dwt_spectral_pkg::*;

  // level geometry
  localparam int unsigned Lines = Cfg.stripe_lines >> (Level - 1);
  localparam int unsigned Pixels = Cfg.strip_pixels >> (Level - 1);
  localparam int unsigned SegmentBands = Cfg.segment_bands >> (Level - 1);
  localparam int unsigned SegmentShift = $clog2(SegmentBands);
  localparam int unsigned RecordShift = $clog2(Cfg.segment_bands);
  localparam int unsigned MaxSegments = Cfg.max_bands / Cfg.segment_bands;
  localparam int unsigned SegmentWidth = (MaxSegments > 1) ? $clog2(MaxSegments) : 1;
  localparam int unsigned PixelShift = $clog2(Pixels);
  localparam int unsigned TailWidth = PixelShift + 2;

  localparam logic [ReserveWidth-1:0] FullReserve = ReserveWidth'(OutDepth);

  typedef logic [SegmentWidth-1:0] segment_t;

  // stripe position
  logic active;
  logic [PixelShift-1:0] pixel;
  logic [SegmentShift-1:0] segment_band;
  segment_t segment;
  logic [LineWidth-1:0] line;
  logic band_end;
  logic stripe_end;
  filter_e beat_filter;
  logic beat_wide;
  coef_t beat_sample;
  role_e role;
  logic mirror;
  logic second;
  logic own_next;
  logic own_first;
  logic [SegmentShift-1:0] own_band;
  logic [SegmentShift-1:0] tail_band;

  // deferred tail of the last segment, pixel in the low bits and kind above
  logic tail_valid_q;
  logic [TailWidth-1:0] tail_count_q;
  logic [TailWidth-1:0] tail_final;
  logic [1:0] tail_kind;
  logic tail_wide_q;
  tag_t tail_tag_q;
  segment_t tail_segment_q;
  logic [LineWidth-1:0] tail_line_q;
  logic tail_stripe_end_q;
  logic tail_start;
  logic tail_drop;

  // abort marker waiting for the previous stripe's tail
  logic marker_valid_q;
  tag_t marker_tag_q;

  // slot arbitration
  logic credit;
  logic in_fire;
  logic marker_accept;
  logic data_fire;
  logic own_fire;
  logic tail_fire;
  logic marker_fire;
  logic slot_issue;
  logic [ReserveWidth-1:0] reserved_q;

  // position and lifting role of the next input beat
  lmj_dwt_position #(
      .Cfg           (Cfg),
      .InnerCount    (Pixels),
      .SequenceLength(SegmentBands),
      .GroupShift    (RecordShift),
      .GroupWidth    (SegmentWidth),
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
      .inner_o       (pixel),
      .sequence_o    (segment_band),
      .group_o       (segment),
      .line_o        (line),
      .sequence_end_o(band_end),
      .stripe_end_o  (stripe_end),
      .filter_o      (beat_filter),
      .wide_o        (beat_wide),
      .role_o        (role),
      .mirror_o      (mirror),
      .second_o      (second),
      .own_next_o    (own_next),
      .own_first_o   (own_first),
      .own_index_o   (own_band),
      .tail_wide_i   (tail_wide_q),
      .tail_kind_i   (tail_kind),
      .tail_index_o  (tail_band)
  );

  // Level-1 9/7 samples are tripled before the lifting, which keeps the
  // rounding of the lifting steps small against the signal.
  assign beat_sample = ((Level == 1) && beat_wide) ? in_i.data + (in_i.data <<< 1) : in_i.data;

  // slot arbitration
  assign credit = (reserved_q != FullReserve) || pop_i;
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
  assign tail_start = data_fire && band_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (slot_issue != pop_i) begin
      reserved_q <= slot_issue ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  // tail bookkeeping, two kinds for 5/3 and four for 9/7
  assign tail_final = {tail_wide_q, 1'b1, PixelShift'(Pixels - 1)};
  assign tail_kind  = tail_count_q[TailWidth-1-:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_count_q <= '0;
      tail_wide_q <= 1'b0;
      tail_tag_q <= '0;
      tail_segment_q <= '0;
      tail_line_q <= '0;
      tail_stripe_end_q <= 1'b0;
    end else if (tail_start) begin
      tail_valid_q <= 1'b1;
      tail_count_q <= '0;
      tail_wide_q <= beat_wide;
      tail_tag_q <= in_i.tag;
      tail_segment_q <= segment;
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

  // pipeline entry
  always_comb begin
    lane_o = '0;
    lane_o.valid = data_fire;
    lane_o.role = role;
    lane_o.odd = pixel[0];
    lane_o.mirror = mirror;
    lane_o.second = second;
    lane_o.word = pixel[PixelShift-1:1];
    lane_o.sample = beat_sample;
    lane_o.filter = beat_filter;
    lane_o.tag = in_i.tag;

    slot_o = '0;
    slot_o.valid = slot_issue;
    if (own_fire) begin
      slot_o.source = SourceOwn;
      slot_o.high = (role != RoleEven);
      slot_o.wide = beat_wide;
      slot_o.beat.band[SegmentShift+:SegmentWidth] = segment;
      slot_o.beat.band[SegmentShift-1:0] = own_band;
      slot_o.beat.pixel = PixelWidth'(pixel);
      slot_o.beat.line = line;
      slot_o.beat.tag = in_i.tag;
      slot_o.beat.first = own_first;
    end else if (tail_fire) begin
      slot_o.source = SourceTail;
      slot_o.kind = tail_kind;
      slot_o.high = tail_kind[0];
      slot_o.wide = tail_wide_q;
      slot_o.odd = tail_count_q[0];
      slot_o.word = tail_count_q[PixelShift-1:1];
      slot_o.beat.band[SegmentShift+:SegmentWidth] = tail_segment_q;
      slot_o.beat.band[SegmentShift-1:0] = tail_band;
      slot_o.beat.pixel[PixelShift-1:0] = tail_count_q[PixelShift-1:0];
      slot_o.beat.line = tail_line_q;
      slot_o.beat.tag = tail_tag_q;
      slot_o.beat.last = tail_stripe_end_q && (tail_count_q == tail_final);
      // a 9/7 segment of four bands has no own outputs, so its stripe starts
      // with a tail beat
      slot_o.beat.first = (SegmentBands == 4) && tail_wide_q && (tail_count_q == '0)
                        && (tail_segment_q == '0) && (tail_line_q == '0);
    end else if (marker_fire) begin
      slot_o.source = SourceMarker;
      slot_o.beat.tag = marker_tag_q;
      slot_o.beat.abort = 1'b1;
    end
  end

  assign reserved_o = reserved_q;
  assign busy_o = active || tail_valid_q || marker_valid_q || (reserved_q != '0);

`ifndef SYNTHESIS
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

  // A 9/7 segment of four bands sends its whole tail during the next segment,
  // so the last tail beat may leave in the clock that starts the next tail.
  assert_tail_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_start |-> !tail_valid_q || (tail_fire && (tail_count_q == tail_final)))
  else $error("segment tail started while the previous one drains");

  assert_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ))
  else $error("input changed while stalled");

  assert_in_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire |-> (in_i.pixel == PixelWidth'(pixel)) && (in_i.line == line)
                  && (in_i.band[SegmentShift-1:0] == segment_band)
                  && ((in_i.band >> SegmentShift) == BandWidth'(segment)))
  else
    $error(
        "input beat at pixel %0d band %0d line %0d out of order", in_i.pixel, in_i.band, in_i.line
    );

  // the tripled level-1 sample must stay exact
  assert_sample_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire && (Level == 1) |-> (in_i.data >= -coef_t'(SampleOffset))
                                  && (in_i.data < coef_t'(SampleOffset)))
  else $error("level-1 sample %0d outside the sample range", in_i.data);
`endif

endmodule
