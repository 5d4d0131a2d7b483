module lmj_dwt_along #(
    parameter lmj_pkg::cfg_t Cfg   = lmj_pkg::DefaultCfg,
    parameter int unsigned   Level = 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  lmj_pkg::stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  lmj_pkg::dwt_beat_t                          in_i,
    output logic                                        pair_valid_o,
    input  logic                                        pair_ready_i,
    output lmj_pkg::dwt_pair_t                          pair_o,
    output logic                                        next_valid_o,
    input  logic                                        next_ready_i,
    output lmj_pkg::dwt_beat_t                          next_o,
    output logic                                        idle_o,
    output lmj_pkg::ecc_event_t                         ecc_o
);

  import lmj_pkg::*;

  // level geometry
  localparam int unsigned Lines = Cfg.stripe_lines >> (Level - 1);
  localparam int unsigned HalfLines = Lines / 2;
  localparam int unsigned Pixels = Cfg.strip_pixels >> (Level - 1);
  localparam int unsigned PixelShift = $clog2(Pixels);
  localparam int unsigned SegmentBands = Cfg.segment_bands >> (Level - 1);
  localparam int unsigned SegmentShift = $clog2(SegmentBands);
  localparam int unsigned MaxPositions = (Cfg.max_bands >> (Level - 1)) * Pixels;
  localparam int unsigned PositionWidth = $clog2(MaxPositions);
  localparam bit HasNext = Level < Cfg.levels;

  // line stores, two coefficients a word
  localparam int unsigned StoreDepth = MaxPositions / 2;
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned WordWidth = 2 * CoefWidth;
  localparam int unsigned LineStores = 3;
  localparam int unsigned StoreEven = 0;
  localparam int unsigned StoreOdd = 1;
  localparam int unsigned StoreHigh = 2;

  // pipeline and output queues
  localparam int unsigned Stages = 4;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam logic [OutCountWidth-1:0] OutRoom = OutCountWidth'(OutDepth - Stages - 1);
  localparam int unsigned WriteDepth = 4;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);

  localparam logic [LineWidth-1:0] LastLine = LineWidth'(Lines - 1);
  localparam logic [LineWidth-1:0] FirstPairLine = LineWidth'(2);
  localparam logic [WriteCountWidth-1:0] WriteBacklog = WriteCountWidth'(1);

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [StoreAddrWidth-1:0] store_addr_t;
  typedef logic [WordWidth-1:0] word_t;

  typedef struct packed {
    logic marker;
    logic odd_position;
    logic read_word;
    logic make_pair;
    logic last_line;
    logic self_previous;
    logic to_next;
    logic pair_first;
    logic pair_last;
    logic next_first;
    logic next_last;
    logic write_even;
    logic write_odd;
    logic write_high;
    store_addr_t word;
    coef_t sample;
    logic [LineWidth-1:0] pair_line;
    logic [BandWidth-1:0] band;
    logic [PixelWidth-1:0] pixel;
    tag_t tag;
  } info_t;

  typedef struct packed {
    store_addr_t word;
    logic write_even;
    logic write_odd;
    logic write_high;
    word_t sample_word;
    word_t high_word;
  } write_req_t;

  // stripe position
  position_t position_q;
  position_t last_position_q;
  logic [LineWidth-1:0] line_q;
  position_t lll_count_q;
  position_t last_lll_q;
  logic next_started_q;

  logic accept;
  logic marker;
  logic stripe_start;
  logic line_end;
  logic stripe_end;
  logic odd_line;
  logic position_lll;
  logic [PositionWidth:0] line_positions;
  tag_t stripe_tag_q;
  info_t entry;

  // pipeline
  logic [Stages-1:0] stage_valid_q;
  info_t info_q[Stages];
  coef_t even_old_q;
  coef_t odd_old_q;
  coef_t high_old_q;
  coef_t even_upper_q;
  coef_t odd_upper_q;
  coef_t high_upper_q;
  coef_t lift_left;
  coef_t lift_odd;
  coef_t lift_right;
  coef_t previous_high_q;
  coef_t lift_low;
  coef_t lift_high;
  logic lift_unsupported;
  filter_e stripe_filter_q;
  coef_t low_q;
  coef_t high_q;
  coef_t sample_lower_q;
  coef_t high_lower_q;

  // stores
  logic read_cycle;
  word_t store_rdata[LineStores];
  logic [LineStores-1:0] store_req;
  logic [LineStores-1:0] store_we;
  store_addr_t store_addr;
  word_t store_wdata[LineStores];
  logic [LineStores-1:0] store_ecc_single;
  logic [LineStores-1:0] store_ecc_double;

  write_req_t write_in;
  write_req_t write_out;
  logic write_push;
  logic write_in_ready;
  logic write_valid;
  logic write_pop;
  logic [WriteCountWidth-1:0] write_count;

  // outputs
  dwt_pair_t pair_in;
  dwt_beat_t next_in;
  logic pair_push;
  logic next_push;
  logic pair_in_ready;
  logic next_in_ready;
  logic [OutCountWidth-1:0] pair_count;
  logic [OutCountWidth-1:0] next_count;
  logic idle_q;

  // input side
  assign in_ready_o = (pair_count <= OutRoom) && (next_count <= OutRoom);
  assign accept = in_valid_i && in_ready_o;
  assign marker = in_i.abort;

  assign stripe_start = (line_q == '0) && (position_q == '0);
  assign line_end = !stripe_start && (position_q == last_position_q);
  assign stripe_end = line_end && (line_q == LastLine);
  assign odd_line = line_q[0];
  assign position_lll = (in_i.band[SegmentShift-1] == 1'b0) && (in_i.pixel[PixelShift-1] == 1'b0);
  assign line_positions = (PositionWidth + 1)'(records_i[in_i.tag].bands >> (Level - 1))
                        << PixelShift;

  always_comb begin
    entry = '0;
    entry.marker = marker;
    entry.odd_position = position_q[0];
    entry.word = position_q[PositionWidth-1:1];
    entry.sample = in_i.data;
    entry.band = in_i.band;
    entry.pixel = in_i.pixel;
    entry.tag = in_i.tag;
    entry.pair_line = (line_q - 1'b1) >> 1;
    if (!marker) begin
      entry.last_line = (line_q == LastLine);
      entry.make_pair = (line_q != '0) && (!odd_line || entry.last_line);
      entry.read_word = entry.make_pair && !position_q[0];
      entry.self_previous = (line_q == FirstPairLine);
      entry.write_even = !odd_line;
      entry.write_odd = odd_line && !entry.last_line;
      entry.write_high = entry.make_pair && !entry.last_line;
      entry.to_next = HasNext && entry.make_pair && position_lll;
      entry.pair_first = entry.make_pair && (line_q == FirstPairLine) && (position_q == '0);
      entry.pair_last = stripe_end;
      entry.next_first = entry.to_next && !next_started_q;
      entry.next_last = entry.to_next && entry.last_line && (lll_count_q == last_lll_q);
    end
  end

  // position counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
      last_position_q <= '0;
      line_q <= '0;
      lll_count_q <= '0;
      last_lll_q <= '0;
      next_started_q <= 1'b0;
      stripe_tag_q <= '0;
      stripe_filter_q <= Filter53;
    end else if (accept) begin
      if (marker || stripe_end) begin
        position_q <= '0;
        line_q <= '0;
        lll_count_q <= '0;
        next_started_q <= 1'b0;
      end else if (line_end) begin
        position_q <= '0;
        line_q <= line_q + 1'b1;
        lll_count_q <= '0;
      end else begin
        position_q <= position_q + 1'b1;
        if (position_lll) begin
          lll_count_q <= lll_count_q + 1'b1;
        end
      end
      if (entry.to_next && !stripe_end) begin
        next_started_q <= 1'b1;
      end
      if (stripe_start && !marker) begin
        last_position_q <= position_t'(line_positions - 1'b1);
        last_lll_q <= position_t'((line_positions >> 2) - 1'b1);
        stripe_tag_q <= in_i.tag;
        stripe_filter_q <= records_i[in_i.tag].filter;
      end
    end
  end

  // store port, reads first
  assign read_cycle = accept && entry.read_word;
  assign write_pop  = write_valid && !read_cycle;
  assign store_addr = read_cycle ? entry.word : write_out.word;

  always_comb begin
    store_req = '0;
    store_we  = '0;
    if (read_cycle) begin
      store_req[StoreEven] = 1'b1;
      store_req[StoreOdd]  = !entry.last_line;
      store_req[StoreHigh] = !entry.self_previous;
    end else if (write_pop) begin
      store_req = {write_out.write_high, write_out.write_odd, write_out.write_even};
      store_we  = store_req;
    end
  end

  assign store_wdata[StoreEven] = write_out.sample_word;
  assign store_wdata[StoreOdd]  = write_out.sample_word;
  assign store_wdata[StoreHigh] = write_out.high_word;

  for (genvar store = 0; store < LineStores; store++) begin : gen_store
    lmj_ram_sp #(
        .Width(WordWidth),
        .Depth(StoreDepth)
    ) u_store (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (store_req[store]),
        .we_i        (store_we[store]),
        .addr_i      (store_addr),
        .wdata_i     (store_wdata[store]),
        .rdata_o     (store_rdata[store]),
        .ecc_single_o(store_ecc_single[store]),
        .ecc_double_o(store_ecc_double[store])
    );
  end

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    info_q[0] <= entry;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // stage 1: old values out of the stores
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[0] && info_q[0].read_word) begin
      even_upper_q <= coef_t'(store_rdata[StoreEven][WordWidth-1:CoefWidth]);
      odd_upper_q  <= coef_t'(store_rdata[StoreOdd][WordWidth-1:CoefWidth]);
      high_upper_q <= coef_t'(store_rdata[StoreHigh][WordWidth-1:CoefWidth]);
    end
    if (info_q[0].odd_position) begin
      even_old_q <= even_upper_q;
      odd_old_q  <= odd_upper_q;
      high_old_q <= high_upper_q;
    end else begin
      even_old_q <= coef_t'(store_rdata[StoreEven][CoefWidth-1:0]);
      odd_old_q  <= coef_t'(store_rdata[StoreOdd][CoefWidth-1:0]);
      high_old_q <= coef_t'(store_rdata[StoreHigh][CoefWidth-1:0]);
    end
  end

  // stage 2: lifting operands, the last line mirrors its even neighbour
  always_comb begin
    lift_left = even_old_q;
    if (info_q[1].last_line) begin
      lift_odd   = info_q[1].sample;
      lift_right = even_old_q;
    end else begin
      lift_odd   = odd_old_q;
      lift_right = info_q[1].sample;
    end
  end

  always_ff @(posedge clk_i) begin
    previous_high_q <= high_old_q;
  end

  lmj_lift u_lift (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (stage_valid_q[1]),
      .filter_i     (stripe_filter_q),
      .even_i       (lift_left),
      .odd_i        (lift_odd),
      .next_even_i  (lift_right),
      .mirror_i     (info_q[1].self_previous),
      .high_prev_i  (previous_high_q),
      .low_o        (lift_low),
      .high_o       (lift_high),
      .unsupported_o(lift_unsupported)
  );

  // stage 3: results
  always_ff @(posedge clk_i) begin
    low_q  <= lift_low;
    high_q <= lift_high;
  end

  // store write of the word once both halves are known, which puts it on the
  // clocks of odd positions, clear of the reads
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2] && !info_q[2].odd_position) begin
      sample_lower_q <= info_q[2].sample;
      high_lower_q   <= lift_high;
    end
  end

  assign write_push = stage_valid_q[2] && info_q[2].odd_position
                    && (info_q[2].write_even || info_q[2].write_odd || info_q[2].write_high);

  always_comb begin
    write_in.word = info_q[2].word;
    write_in.write_even = info_q[2].write_even;
    write_in.write_odd = info_q[2].write_odd;
    write_in.write_high = info_q[2].write_high;
    write_in.sample_word = {info_q[2].sample, sample_lower_q};
    write_in.high_word = {lift_high, high_lower_q};
  end

  lmj_fifo #(
      .T    (write_req_t),
      .Depth(WriteDepth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (write_push),
      .in_ready_o (write_in_ready),
      .in_data_i  (write_in),
      .out_valid_o(write_valid),
      .out_ready_i(write_pop),
      .out_data_o (write_out),
      .count_o    (write_count)
  );

  // results to the output queues
  always_comb begin
    pair_in = '0;
    pair_in.band = info_q[Stages-1].band;
    pair_in.pixel = info_q[Stages-1].pixel;
    pair_in.tag = info_q[Stages-1].tag;
    pair_in.abort = info_q[Stages-1].marker;
    if (!info_q[Stages-1].marker) begin
      pair_in.lo_valid = !info_q[Stages-1].to_next;
      pair_in.lo = low_q;
      pair_in.lo_line = info_q[Stages-1].pair_line;
      pair_in.hi_valid = 1'b1;
      pair_in.hi = high_q;
      pair_in.hi_line = info_q[Stages-1].pair_line + LineWidth'(HalfLines);
      pair_in.first = info_q[Stages-1].pair_first;
      pair_in.last = info_q[Stages-1].pair_last;
    end
  end

  // the next level numbers its bands k * (n/2) + s, with half as many per segment
  logic [BandWidth-1:0] next_band;

  assign next_band = ((info_q[Stages-1].band >> SegmentShift) << (SegmentShift - 1))
                   | (info_q[Stages-1].band & BandWidth'((SegmentBands / 2) - 1));

  always_comb begin
    next_in = '0;
    next_in.band = next_band;
    next_in.pixel = info_q[Stages-1].pixel;
    next_in.tag = info_q[Stages-1].tag;
    next_in.abort = info_q[Stages-1].marker;
    if (!info_q[Stages-1].marker) begin
      next_in.data  = low_q;
      next_in.line  = info_q[Stages-1].pair_line;
      next_in.first = info_q[Stages-1].next_first;
      next_in.last  = info_q[Stages-1].next_last;
    end
  end

  assign pair_push = stage_valid_q[Stages-1]
                   && (info_q[Stages-1].make_pair || info_q[Stages-1].marker);
  assign next_push = HasNext && stage_valid_q[Stages-1]
                   && (info_q[Stages-1].to_next || info_q[Stages-1].marker);

  lmj_fifo #(
      .T    (dwt_pair_t),
      .Depth(OutDepth)
  ) u_pair_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pair_push),
      .in_ready_o (pair_in_ready),
      .in_data_i  (pair_in),
      .out_valid_o(pair_valid_o),
      .out_ready_i(pair_ready_i),
      .out_data_o (pair_o),
      .count_o    (pair_count)
  );

  if (HasNext) begin : gen_next
    lmj_fifo #(
        .T    (dwt_beat_t),
        .Depth(OutDepth)
    ) u_next_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (next_push),
        .in_ready_o (next_in_ready),
        .in_data_i  (next_in),
        .out_valid_o(next_valid_o),
        .out_ready_i(next_ready_i),
        .out_data_o (next_o),
        .count_o    (next_count)
    );
  end else begin : gen_no_next
    assign next_in_ready = 1'b1;
    assign next_valid_o = 1'b0;
    assign next_o = '0;
    assign next_count = '0;
  end

  // idle once the stripe and every queue are done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= stripe_start && !accept && (stage_valid_q == '0) && !write_valid
              && (pair_count == '0) && (next_count == '0);
    end
  end

  assign idle_o = idle_q;

  // memory errors, tagged with the line read a clock before
  lmj_pkg::ecc_event_t ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= '{
          single: |store_ecc_single,
          double: |store_ecc_double,
          has_tag: |store_ecc_double,
          tag: info_q[1].tag
      };
    end
  end

  assign ecc_o = ecc_q;

  // unused inputs and status
  logic unused_signals;
  assign unused_signals = ^{in_i.first, in_i.last, in_i.line,
                            next_ready_i, next_in, next_push, next_in_ready, write_count,
                            lift_unsupported};

`ifndef SYNTHESIS
  assert_pair_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_push |-> pair_in_ready)
  else $error("pair queue overflow");

  assert_next_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) next_push |-> next_in_ready)
  else $error("next queue overflow");

  assert_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_push |-> write_in_ready)
  else $error("store write queue overflow");

  assert_write_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_count <= WriteBacklog)
  else $error("store writes fall behind the reads");

  assert_first_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !marker |-> in_i.first == stripe_start)
  else $error("first flag away from the stripe start");

  assert_last_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !marker |-> in_i.last == stripe_end)
  else $error("last flag away from the stripe end");

  assert_tag_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && !marker && !stripe_start |-> in_i.tag == stripe_tag_q)
  else $error("tag changed inside a stripe");

  assert_line_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept && stripe_start && !marker |-> line_positions >= (PositionWidth + 1)'(2 * Pixels))
  else $error("stripe record gives a line shorter than two band-lines");

  assert_pair_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_o && !pair_ready_i |=> pair_valid_o && $stable(
      pair_o
  ))
  else $error("pair output changed while stalled");

  assert_next_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    next_valid_o && !next_ready_i |=> next_valid_o && $stable(
      next_o
  ))
  else $error("next output changed while stalled");

  assert_filter_fitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q[2] |-> !lift_unsupported)
  else $error("stripe record selects a filter the lifting unit lacks");

  assert_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i))
  else $error("input valid unknown");
`endif

endmodule
