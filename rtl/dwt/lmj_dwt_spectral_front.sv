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
  localparam int unsigned HalfBands = SegmentBands / 2;
  localparam int unsigned SegmentShift = $clog2(SegmentBands);
  localparam int unsigned RecordShift = $clog2(Cfg.segment_bands);
  localparam int unsigned MaxSegments = Cfg.max_bands / Cfg.segment_bands;
  localparam int unsigned SegmentWidth = (MaxSegments > 1) ? $clog2(MaxSegments) : 1;
  localparam int unsigned PixelShift = $clog2(Pixels);
  localparam int unsigned TailWidth = PixelShift + 2;

  localparam logic [PixelWidth-1:0] LastPixel = PixelWidth'(Pixels - 1);
  localparam logic [SegmentShift-1:0] LastSegmentBand = SegmentShift'(SegmentBands - 1);
  localparam logic [SegmentShift-1:0] SecondSegmentBand = SegmentShift'(1);
  localparam logic [SegmentShift-1:0] ThirdSegmentBand = SegmentShift'(2);
  localparam logic [SegmentShift-1:0] FourthSegmentBand = SegmentShift'(3);
  localparam logic [SegmentShift:0] FifthSegmentBand = (SegmentShift + 1)'(4);
  localparam logic [SegmentShift:0] SixthSegmentBand = (SegmentShift + 1)'(5);
  localparam logic [SegmentShift-1:0] LastLowBand = SegmentShift'(HalfBands - 1);
  localparam logic [SegmentShift-1:0] FirstHighBand = SegmentShift'(HalfBands);
  localparam logic [LineWidth-1:0] LastLine = LineWidth'(Lines - 1);
  localparam logic [ReserveWidth-1:0] FullReserve = ReserveWidth'(OutDepth);

  // pairs by which an own output trails the input pair of its slot
  localparam logic [SegmentShift-1:0] NarrowLag = SegmentShift'(1);
  localparam logic [SegmentShift-1:0] WideLag = SegmentShift'(2);

  typedef logic [SegmentWidth-1:0] segment_t;

  // stripe position
  logic active_q;
  logic [PixelWidth-1:0] pixel_q;
  logic [SegmentShift-1:0] segment_band_q;
  segment_t segment_q;
  segment_t last_segment_q;
  logic [LineWidth-1:0] line_q;
  tag_t stripe_tag_q;
  filter_e stripe_filter_q;
  logic pixel_end;
  logic band_end;
  logic segment_end;
  logic line_end;
  logic stripe_end;
  segment_t record_last_segment;
  filter_e beat_filter;
  logic beat_wide;
  coef_t beat_sample;
  role_e role;
  logic own_next;
  logic [SegmentShift:0] segment_band;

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

  // position of the next input beat
  assign pixel_end = (pixel_q == LastPixel);
  assign band_end = pixel_end && (segment_band_q == LastSegmentBand);
  assign segment_end = band_end && (segment_q == last_segment_q);
  assign line_end = segment_end;
  assign stripe_end = line_end && (line_q == LastLine);
  assign record_last_segment = segment_t'((records_i[in_i.tag].bands >> RecordShift) - 1'b1);
  assign beat_filter = active_q ? stripe_filter_q : records_i[in_i.tag].filter;
  assign beat_wide = (beat_filter == Filter97);
  // one bit wider, so that band 4 exists in a segment of four bands
  assign segment_band = {1'b0, segment_band_q};
  assign own_next = (segment_band >= (beat_wide ? FifthSegmentBand : {1'b0, ThirdSegmentBand}));

  // Level-1 9/7 samples are tripled before the lifting, which keeps the
  // rounding of the lifting steps small against the signal.
  assign beat_sample = ((Level == 1) && beat_wide) ? in_i.data + (in_i.data <<< 1) : in_i.data;

  always_comb begin
    if (segment_band_q == '0) begin
      role = RoleFirstEven;
    end else if (segment_band_q == SecondSegmentBand) begin
      role = RoleFirstOdd;
    end else if (segment_band_q == LastSegmentBand) begin
      role = RoleLast;
    end else if (!segment_band_q[0]) begin
      role = RoleEven;
    end else begin
      role = RoleOdd;
    end
  end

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

  // position counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      pixel_q <= '0;
      segment_band_q <= '0;
      segment_q <= '0;
      last_segment_q <= '0;
      line_q <= '0;
      stripe_tag_q <= '0;
      stripe_filter_q <= Filter53;
    end else if (marker_accept) begin
      active_q <= 1'b0;
      pixel_q <= '0;
      segment_band_q <= '0;
      segment_q <= '0;
      line_q <= '0;
    end else if (data_fire) begin
      if (!active_q) begin
        last_segment_q <= record_last_segment;
        stripe_tag_q <= in_i.tag;
        stripe_filter_q <= beat_filter;
      end
      active_q <= !stripe_end;
      pixel_q  <= pixel_end ? '0 : pixel_q + 1'b1;
      if (pixel_end) begin
        segment_band_q <= segment_band_q + 1'b1;
      end
      if (band_end) begin
        segment_q <= segment_end ? '0 : segment_q + 1'b1;
      end
      if (line_end) begin
        line_q <= stripe_end ? '0 : line_q + 1'b1;
      end
    end
  end

  // tail bookkeeping, two kinds for 5/3 and four for 9/7
  assign tail_final = {tail_wide_q, 1'b1, PixelShift'(Pixels - 1)};
  assign tail_kind = tail_count_q[TailWidth-1-:2];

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
      tail_segment_q <= segment_q;
      tail_line_q <= line_q;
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
    lane_o.odd = pixel_q[0];
    lane_o.mirror = (role == RoleEven) && (segment_band_q == ThirdSegmentBand);
    lane_o.second = (segment_band == FifthSegmentBand)
                  || ((role == RoleLast) && (SegmentBands == 4));
    lane_o.word = pixel_q[PixelShift-1:1];
    lane_o.sample = beat_sample;
    lane_o.filter = beat_filter;

    slot_o = '0;
    slot_o.valid = slot_issue;
    if (own_fire) begin
      slot_o.source = SourceOwn;
      slot_o.high = (role != RoleEven);
      slot_o.wide = beat_wide;
      slot_o.beat.band[SegmentShift+:SegmentWidth] = segment_q;
      if (role == RoleEven) begin
        slot_o.beat.band[SegmentShift-1:0] = (segment_band_q >> 1) - (beat_wide ? WideLag : NarrowLag);
      end else begin
        slot_o.beat.band[SegmentShift-1:0] = FirstHighBand + SegmentShift'(
            (segment_band - (beat_wide ? SixthSegmentBand : {1'b0, FourthSegmentBand})) >> 1);
      end
      slot_o.beat.pixel = pixel_q;
      slot_o.beat.line = line_q;
      slot_o.beat.tag = in_i.tag;
      slot_o.beat.first = (line_q == '0) && (segment_q == '0) && (pixel_q == '0)
                        && (segment_band == (beat_wide ? FifthSegmentBand : {1'b0, ThirdSegmentBand}));
    end else if (tail_fire) begin
      slot_o.source = SourceTail;
      slot_o.kind = tail_kind;
      slot_o.high = tail_kind[0];
      slot_o.wide = tail_wide_q;
      slot_o.odd = tail_count_q[0];
      slot_o.word = tail_count_q[PixelShift-1:1];
      slot_o.beat.band[SegmentShift+:SegmentWidth] = tail_segment_q;
      case ({tail_wide_q, tail_kind})
        3'b0_00: slot_o.beat.band[SegmentShift-1:0] = LastLowBand;
        3'b1_00: slot_o.beat.band[SegmentShift-1:0] = LastLowBand - 1'b1;
        3'b1_01: slot_o.beat.band[SegmentShift-1:0] = LastSegmentBand - 1'b1;
        3'b1_10: slot_o.beat.band[SegmentShift-1:0] = LastLowBand;
        default: slot_o.beat.band[SegmentShift-1:0] = LastSegmentBand;
      endcase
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
  assign busy_o = active_q || tail_valid_q || marker_valid_q || (reserved_q != '0);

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
    data_fire |-> (in_i.pixel == pixel_q) && (in_i.line == line_q)
                  && (in_i.band[SegmentShift-1:0] == segment_band_q)
                  && ((in_i.band >> SegmentShift) == BandWidth'(segment_q)))
  else
    $error(
        "input beat at pixel %0d band %0d line %0d out of order", in_i.pixel, in_i.band, in_i.line
    );

  assert_in_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_fire |-> (in_i.first == !active_q))
  else $error("first marker out of place");

  assert_in_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_fire |-> (in_i.last == stripe_end))
  else $error("last marker out of place");

  assert_in_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire && active_q |-> (in_i.tag == stripe_tag_q))
  else $error("tag changed inside a stripe");

  // the tripled level-1 sample must stay exact
  assert_sample_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire && (Level == 1) |-> (in_i.data >= -coef_t'(SampleOffset))
                                  && (in_i.data < coef_t'(SampleOffset)))
  else $error("level-1 sample %0d outside the sample range", in_i.data);

  assert_band_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire && !active_q |-> (records_i[in_i.tag].bands >= BandCountWidth'(Cfg.segment_bands))
                               && (records_i[in_i.tag].bands <= BandCountWidth'(Cfg.max_bands)))
  else $error("stripe band count out of range");
`endif

endmodule
