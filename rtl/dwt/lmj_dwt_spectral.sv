module lmj_dwt_spectral #(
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
    output logic                                        idle_o,
    output lmj_pkg::ecc_event_t                         ecc_o
);

  import lmj_pkg::*;

  // level geometry
  localparam int unsigned Lines = Cfg.stripe_lines >> (Level - 1);
  localparam int unsigned Pixels = Cfg.strip_pixels >> (Level - 1);
  localparam int unsigned SegmentBands = Cfg.segment_bands >> (Level - 1);
  localparam int unsigned HalfBands = SegmentBands / 2;
  localparam int unsigned SegmentShift = $clog2(SegmentBands);
  localparam int unsigned RecordShift = $clog2(Cfg.segment_bands);
  localparam int unsigned MaxSegments = Cfg.max_bands / Cfg.segment_bands;
  localparam int unsigned SegmentWidth = (MaxSegments > 1) ? $clog2(MaxSegments) : 1;
  localparam int unsigned Words = Pixels / 2;
  localparam int unsigned WordWidth = $clog2(Words);
  localparam int unsigned Tails = 2 * Pixels;
  localparam int unsigned TailWidth = $clog2(Tails);

  // pipeline and output queue
  localparam int unsigned Stages = 5;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned ReserveWidth = OutCountWidth;

  localparam logic [PixelWidth-1:0] LastPixel = PixelWidth'(Pixels - 1);
  localparam logic [SegmentShift-1:0] LastSegmentBand = SegmentShift'(SegmentBands - 1);
  localparam logic [SegmentShift-1:0] SecondSegmentBand = SegmentShift'(1);
  localparam logic [SegmentShift-1:0] ThirdSegmentBand = SegmentShift'(2);
  localparam logic [SegmentShift-1:0] FourthSegmentBand = SegmentShift'(3);
  localparam logic [SegmentShift-1:0] LastLowBand = SegmentShift'(HalfBands - 1);
  localparam logic [SegmentShift-1:0] FirstHighBand = SegmentShift'(HalfBands);
  localparam logic [LineWidth-1:0] LastLine = LineWidth'(Lines - 1);
  localparam logic [TailWidth-1:0] LastTail = TailWidth'(Tails - 1);
  localparam logic [ReserveWidth-1:0] FullReserve = ReserveWidth'(OutDepth);

  if (SegmentBands < 4) begin : gen_segment_check
    $error("the spectral stage needs at least four bands a segment");
  end

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [SegmentWidth-1:0] segment_t;

  // role of a band-line within its segment
  typedef enum logic [2:0] {
    RoleFirstEven = 3'd0,
    RoleFirstOdd = 3'd1,
    RoleEven = 3'd2,
    RoleOdd = 3'd3,
    RoleLast = 3'd4
  } role_e;

  typedef enum logic [1:0] {
    SourceOwn = 2'd0,
    SourceTail = 2'd1,
    SourceMarker = 2'd2
  } source_e;

  // column of one pixel in the segment store
  typedef struct packed {
    coef_t high;
    coef_t odd;
    coef_t even;
  } column_t;

  typedef struct packed {
    coef_t high;
    coef_t low;
  } tail_t;

  typedef column_t [1:0] column_word_t;
  typedef tail_t [1:0] tail_word_t;

  localparam int unsigned ColumnWordWidth = $bits(column_word_t);
  localparam int unsigned TailWordWidth = $bits(tail_word_t);

  typedef struct packed {
    logic valid;
    role_e role;
    logic odd;
    logic mirror;
    word_t word;
    coef_t sample;
    filter_e filter;
  } lane_t;

  typedef struct packed {
    logic valid;
    source_e source;
    logic high;
    logic odd;
    word_t word;
    dwt_beat_t beat;
  } slot_t;

  typedef struct packed {
    logic valid;
    word_t word;
    logic [ColumnWordWidth-1:0] data;
  } column_write_t;

  typedef struct packed {
    logic valid;
    word_t word;
    logic [TailWordWidth-1:0] data;
  } tail_write_t;

  // stripe position
  logic active_q;
  logic [PixelWidth-1:0] pixel_q;
  logic [SegmentShift-1:0] segment_band_q;
  segment_t segment_q;
  segment_t last_segment_q;
  logic [LineWidth-1:0] line_q;
  tag_t stripe_tag_q;
  logic pixel_end;
  logic band_end;
  logic segment_end;
  logic line_end;
  logic stripe_end;
  segment_t record_last_segment;
  role_e role;
  logic own_next;

  // deferred tail of the last segment
  logic tail_valid_q;
  logic [TailWidth-1:0] tail_count_q;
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
  logic pop;
  logic credit;
  logic in_fire;
  logic marker_accept;
  logic data_fire;
  logic own_fire;
  logic tail_fire;
  logic marker_fire;
  logic slot_issue;
  logic [ReserveWidth-1:0] reserved_q;

  // pipeline
  lane_t lane_d;
  slot_t slot_d;
  lane_t lane_q[Stages];
  slot_t slot_q[Stages];
  column_t column_operand;
  column_t operand_q[2:Stages-1];
  coef_t tail_value;
  coef_t slot_value_q[2:Stages-1];
  coef_t low_q;
  coef_t high_q;
  coef_t lift_low;
  coef_t lift_high;
  logic lift_unsupported;
  logic lift_enable;
  coef_t predict_odd;
  coef_t predict_next;

  // stores
  logic column_read;
  logic column_read_q;
  column_word_t column_rdata;
  logic [ColumnWordWidth-1:0] column_read_data;
  column_t column_hold_q;
  column_write_t column_write;
  column_write_t column_pending_q;
  column_t column_half_q;
  column_t column_new;
  logic column_grant;
  logic column_write_go;
  column_write_t column_write_out;
  logic column_ecc_single;
  logic column_ecc_double;

  logic tail_read;
  logic tail_read_q;
  tail_word_t tail_rdata;
  logic [TailWordWidth-1:0] tail_read_data;
  tail_t tail_hold_q;
  tail_write_t tail_write;
  tail_write_t tail_pending_q;
  tail_t tail_half_q;
  tail_t tail_new;
  logic tail_grant;
  logic tail_write_go;
  tail_write_t tail_write_out;
  logic tail_ecc_single;
  logic tail_ecc_double;

  // output queue
  logic push;
  dwt_beat_t push_beat;
  logic fifo_in_ready;
  logic [OutCountWidth-1:0] fifo_count;
  logic lanes_busy;

  // position of the next input beat
  assign pixel_end = (pixel_q == LastPixel);
  assign band_end = pixel_end && (segment_band_q == LastSegmentBand);
  assign segment_end = band_end && (segment_q == last_segment_q);
  assign line_end = segment_end;
  assign stripe_end = line_end && (line_q == LastLine);
  assign record_last_segment = segment_t'((records_i[in_i.tag].bands >> RecordShift) - 1'b1);
  assign own_next = (segment_band_q >= ThirdSegmentBand);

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
  assign tail_start = data_fire && band_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (slot_issue != pop) begin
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
    end else if (marker_accept) begin
      active_q <= 1'b0;
      pixel_q <= '0;
      segment_band_q <= '0;
      segment_q <= '0;
      line_q <= '0;
    end else if (data_fire) begin
      if (!active_q) begin
        last_segment_q <= record_last_segment;
        stripe_tag_q   <= in_i.tag;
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

  // tail bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
      tail_count_q <= '0;
      tail_tag_q <= '0;
      tail_segment_q <= '0;
      tail_line_q <= '0;
      tail_stripe_end_q <= 1'b0;
    end else if (tail_start) begin
      tail_valid_q <= 1'b1;
      tail_count_q <= '0;
      tail_tag_q <= in_i.tag;
      tail_segment_q <= segment_q;
      tail_line_q <= line_q;
      tail_stripe_end_q <= stripe_end;
    end else if (tail_drop) begin
      tail_valid_q <= 1'b0;
      tail_count_q <= '0;
    end else if (tail_fire) begin
      tail_valid_q <= (tail_count_q != LastTail);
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
    lane_d.odd = pixel_q[0];
    lane_d.mirror = (role == RoleEven) && (segment_band_q == ThirdSegmentBand);
    lane_d.word = word_t'(pixel_q >> 1);
    lane_d.sample = in_i.data;
    lane_d.filter = records_i[in_i.tag].filter;

    slot_d = '0;
    slot_d.valid = slot_issue;
    if (own_fire) begin
      slot_d.source = SourceOwn;
      slot_d.high = (role != RoleEven);
      slot_d.beat.band[SegmentShift+:SegmentWidth] = segment_q;
      if (role == RoleEven) begin
        slot_d.beat.band[SegmentShift-1:0] = (segment_band_q >> 1) - 1'b1;
      end else begin
        slot_d.beat.band[SegmentShift-1:0] = FirstHighBand + ((segment_band_q - FourthSegmentBand) >> 1);
      end
      slot_d.beat.pixel = pixel_q;
      slot_d.beat.line = line_q;
      slot_d.beat.tag = in_i.tag;
      slot_d.beat.first = (line_q == '0) && (segment_q == '0) && (segment_band_q == ThirdSegmentBand)
                        && (pixel_q == '0);
    end else if (tail_fire) begin
      slot_d.source = SourceTail;
      slot_d.high = tail_count_q[TailWidth-1];
      slot_d.odd = tail_count_q[0];
      slot_d.word = word_t'(tail_count_q[TailWidth-2:1]);
      slot_d.beat.band[SegmentShift+:SegmentWidth] = tail_segment_q;
      slot_d.beat.band[SegmentShift-1:0] = slot_d.high ? LastSegmentBand : LastLowBand;
      slot_d.beat.pixel[TailWidth-2:0] = tail_count_q[TailWidth-2:0];
      slot_d.beat.line = tail_line_q;
      slot_d.beat.tag = tail_tag_q;
      slot_d.beat.last = tail_stripe_end_q && (tail_count_q == LastTail);
    end else if (marker_fire) begin
      slot_d.source = SourceMarker;
      slot_d.beat.tag = marker_tag_q;
      slot_d.beat.abort = 1'b1;
    end
  end

  // control shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        lane_q[stage] <= '0;
        slot_q[stage] <= '0;
      end
    end else begin
      lane_q[0] <= lane_d;
      slot_q[0] <= slot_d;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        lane_q[stage] <= lane_q[stage-1];
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  // stage one, store reads
  assign column_read = lane_q[0].valid && !lane_q[0].odd && (lane_q[0].role != RoleFirstEven);
  assign tail_read   = slot_q[0].valid && (slot_q[0].source == SourceTail) && !slot_q[0].odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_read_q <= 1'b0;
      tail_read_q   <= 1'b0;
    end else begin
      column_read_q <= column_read;
      tail_read_q   <= tail_read;
    end
  end

  // stage two, read data and operands
  always_ff @(posedge clk_i) begin
    if (column_read_q) begin
      column_hold_q <= column_rdata[1];
    end
    if (tail_read_q) begin
      tail_hold_q <= tail_rdata[1];
    end
  end

  always_comb begin
    if (lane_q[1].odd) begin
      column_operand = column_hold_q;
    end else if (lane_q[1].role == RoleFirstEven) begin
      column_operand = '0;
    end else begin
      column_operand = column_rdata[0];
    end
  end

  always_comb begin
    tail_t tail_entry;
    tail_entry = slot_q[1].odd ? tail_hold_q : tail_rdata[0];
    tail_value = slot_q[1].high ? tail_entry.high : tail_entry.low;
  end

  always_ff @(posedge clk_i) begin
    if (lane_q[1].valid) begin
      operand_q[2] <= column_operand;
    end
    if (slot_q[1].valid && (slot_q[1].source == SourceTail)) begin
      slot_value_q[2] <= tail_value;
    end
    for (int unsigned stage = 3; stage < Stages; stage++) begin
      operand_q[stage] <= operand_q[stage-1];
      slot_value_q[stage] <= slot_value_q[stage-1];
    end
  end

  // stages three and four, lifting
  assign lift_enable = lane_q[2].valid && ((lane_q[2].role == RoleEven)
                                        || (lane_q[2].role == RoleLast));
  assign predict_odd = (lane_q[2].role == RoleLast) ? lane_q[2].sample : operand_q[2].odd;
  assign predict_next = (lane_q[2].role == RoleLast) ? operand_q[2].even : lane_q[2].sample;

  lmj_lift u_lift (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (lift_enable),
      .filter_i     (lane_q[2].filter),
      .even_i       (operand_q[2].even),
      .odd_i        (predict_odd),
      .next_even_i  (predict_next),
      .mirror_i     (lane_q[2].mirror),
      .high_prev_i  (operand_q[3].high),
      .low_o        (lift_low),
      .high_o       (lift_high),
      .unsupported_o(lift_unsupported)
  );

  always_ff @(posedge clk_i) begin
    if (lane_q[3].valid) begin
      low_q  <= lift_low;
      high_q <= lift_high;
    end
  end

  // stage five, results
  always_comb begin
    push_beat = slot_q[4].beat;
    push_beat.data = '0;
    case (slot_q[4].source)
      SourceOwn: push_beat.data = slot_q[4].high ? operand_q[4].high : low_q;
      SourceTail: push_beat.data = slot_value_q[4];
      default: push_beat.data = '0;
    endcase
  end

  assign push = slot_q[4].valid;

  always_comb begin
    column_new = operand_q[4];
    case (lane_q[4].role)
      RoleFirstEven: begin
        column_new = '0;
        column_new.even = lane_q[4].sample;
      end
      RoleFirstOdd, RoleOdd: column_new.odd = lane_q[4].sample;
      RoleEven: begin
        column_new.even = lane_q[4].sample;
        column_new.high = high_q;
      end
      default: column_new = operand_q[4];
    endcase
  end

  assign tail_new = '{high: high_q, low: low_q};

  always_ff @(posedge clk_i) begin
    if (lane_q[4].valid && !lane_q[4].odd) begin
      column_half_q <= column_new;
      tail_half_q   <= tail_new;
    end
  end

  always_comb begin
    column_write = '0;
    column_write.valid = lane_q[4].valid && lane_q[4].odd && (lane_q[4].role != RoleLast);
    column_write.word = lane_q[4].word;
    column_write.data = {column_new, column_half_q};

    tail_write = '0;
    tail_write.valid = lane_q[4].valid && lane_q[4].odd && (lane_q[4].role == RoleLast);
    tail_write.word = lane_q[4].word;
    tail_write.data = {tail_new, tail_half_q};
  end

  // store ports, a read wins and the write waits one clock
  assign column_grant = !column_read;
  assign column_write_out = column_pending_q.valid ? column_pending_q : column_write;
  assign column_write_go = column_grant && column_write_out.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_pending_q <= '0;
    end else if (column_grant) begin
      column_pending_q <= column_pending_q.valid ? column_write : '0;
    end else if (column_write.valid) begin
      column_pending_q <= column_write;
    end
  end

  assign tail_grant = !tail_read;
  assign tail_write_out = tail_pending_q.valid ? tail_pending_q : tail_write;
  assign tail_write_go = tail_grant && tail_write_out.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_pending_q <= '0;
    end else if (tail_grant) begin
      tail_pending_q <= tail_pending_q.valid ? tail_write : '0;
    end else if (tail_write.valid) begin
      tail_pending_q <= tail_write;
    end
  end

  lmj_ram_sp #(
      .Width(ColumnWordWidth),
      .Depth(Words)
  ) u_column_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (column_read || column_write_go),
      .we_i        (!column_read),
      .addr_i      (column_read ? lane_q[0].word : column_write_out.word),
      .wdata_i     (column_write_out.data),
      .rdata_o     (column_read_data),
      .ecc_single_o(column_ecc_single),
      .ecc_double_o(column_ecc_double)
  );

  lmj_ram_sp #(
      .Width(TailWordWidth),
      .Depth(Words)
  ) u_tail_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (tail_read || tail_write_go),
      .we_i        (!tail_read),
      .addr_i      (tail_read ? slot_q[0].word : tail_write_out.word),
      .wdata_i     (tail_write_out.data),
      .rdata_o     (tail_read_data),
      .ecc_single_o(tail_ecc_single),
      .ecc_double_o(tail_ecc_double)
  );

  assign column_rdata = column_word_t'(column_read_data);
  assign tail_rdata   = tail_word_t'(tail_read_data);

  // output queue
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
    lanes_busy = column_pending_q.valid || tail_pending_q.valid;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      lanes_busy = lanes_busy || lane_q[stage].valid || slot_q[stage].valid;
    end
  end

  assign idle_o = !active_q && !tail_valid_q && !marker_valid_q && (reserved_q == '0) && !lanes_busy;

  // memory errors, tagged with the stripe of each store
  lmj_pkg::ecc_event_t ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= '{
          single: column_ecc_single || tail_ecc_single,
          double: column_ecc_double || tail_ecc_double,
          has_tag: column_ecc_double || tail_ecc_double,
          tag: column_ecc_double ? stripe_tag_q : tail_tag_q
      };
    end
  end

  assign ecc_o = ecc_q;

`ifndef SYNTHESIS
  assert_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_in_ready)
  else $error("output queue overflow");

  assert_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= FullReserve && fifo_count <= reserved_q)
  else $error("output reservations out of step with the queue");

  assert_ready_with_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_ready_i && !(marker_valid_q && in_i.abort) |-> in_ready_o)
  else $error("input stalled while the output is accepted");

  assert_single_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {own_fire, tail_fire, marker_fire}
  ))
  else $error("two sources in one output slot");

  assert_tail_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_start |-> !tail_valid_q)
  else $error("segment tail started while the previous one drains");

  assert_column_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    column_write.valid && column_pending_q.valid |-> column_grant)
  else $error("column store write lost");

  assert_tail_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_write.valid && tail_pending_q.valid |-> tail_grant)
  else $error("tail store write lost");

  assert_reads_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) column_read |=> !column_read)
  else $error("column store read on two clocks in a row");

  assert_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_q[3].valid |-> !lift_unsupported)
  else $error("9/7 stripe reached the spectral stage");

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

  assert_band_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    data_fire && !active_q |-> (records_i[in_i.tag].bands >= BandCountWidth'(Cfg.segment_bands))
                               && (records_i[in_i.tag].bands <= BandCountWidth'(Cfg.max_bands)))
  else $error("stripe band count out of range");

  assert_out_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_o.abort |-> BandCountWidth'(out_o.band >> SegmentShift)
                                    < (records_i[out_o.tag].bands >> RecordShift))
  else $error("output position out of range");
`endif

endmodule
