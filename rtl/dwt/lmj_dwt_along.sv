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

  // Line stores keep 21-bit values, because no value inside an along-track
  // pass reaches 2^20 in magnitude. Eight values share a word at levels 1 and
  // 2 and four at level 3, so the words fill 2,048-word macros with few
  // spare bits. Every line is a whole number of words.
  localparam int unsigned StoreCoefWidth = 21;
  localparam int unsigned PlaceWidth = BandWidth + PixelWidth;
  localparam int unsigned Pack = (Level < 3) ? 8 : 4;
  localparam int unsigned SlotWidth = $clog2(Pack);
  localparam int unsigned StoreDepth = MaxPositions / Pack;
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned CoefWordWidth = Pack * StoreCoefWidth;
  localparam int unsigned PlaceWordWidth = Pack * PlaceWidth;
  localparam int unsigned WordWidth = CoefWordWidth;
  localparam int unsigned LineStores = 6;
  localparam int unsigned StoreEven = 0;
  localparam int unsigned StoreOdd = 1;
  localparam int unsigned StoreDetail = 2;
  localparam int unsigned StoreSmooth = 3;
  localparam int unsigned StoreSecondDetail = 4;
  localparam int unsigned StorePosition = 5;
  localparam logic [LineStores-1:0] TailStores = 6'b111100;

  // pipeline and output queues
  localparam int unsigned Stages = 7;
  localparam int unsigned WriteStage = 4;
  localparam int unsigned OutStage = Stages - 1;
  localparam int unsigned OutDepth = 12;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam logic [OutCountWidth-1:0] OutRoom = OutCountWidth'(OutDepth - Stages - 1);
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);

  localparam logic [LineWidth-1:0] LastLine = LineWidth'(Lines - 1);
  localparam logic [LineWidth-1:0] FirstLiftLine = LineWidth'(2);
  localparam logic [LineWidth-1:0] FirstSecondLine = LineWidth'(4);
  localparam logic [LineWidth-1:0] TailLowLine = LineWidth'(HalfLines - 1);
  localparam logic [LineWidth-1:0] TailHighLine = LineWidth'(Lines - 1);
  localparam logic [WriteCountWidth-1:0] WriteBacklog = WriteCountWidth'(1);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(Pack - 1);

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [StoreAddrWidth-1:0] store_addr_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic signed [StoreCoefWidth-1:0] store_value_t;
  typedef logic [PlaceWidth-1:0] place_t;

  typedef struct packed {
    logic marker;
    logic filter97;
    slot_t slot;
    logic read_word;
    logic lift_first;
    logic first_mirror;
    logic last_line;
    logic lift_second;
    logic second_mirror;
    logic make_pair;
    logic to_next;
    logic pair_first;
    logic pair_last;
    logic next_first;
    logic next_last;
    logic [LineStores-1:0] write;
    store_addr_t word;
    coef_t sample;
    logic [LineWidth-1:0] pair_line;
    logic [BandWidth-1:0] band;
    logic [PixelWidth-1:0] pixel;
    tag_t tag;
  } info_t;

  typedef struct packed {
    slot_t slot;
    logic last;
    logic [BandWidth-1:0] band;
    logic [PixelWidth-1:0] pixel;
  } tail_t;

  typedef struct packed {
    store_addr_t word;
    logic [LineStores-1:0] write;
    word_t sample_word;
    word_t detail_word;
    word_t smooth_word;
    word_t second_detail_word;
    logic [PlaceWordWidth-1:0] position_word;
  } write_req_t;

  // stripe position
  position_t position_q;
  position_t last_position_q;
  logic [LineWidth-1:0] line_q;
  position_t lll_count_q;
  position_t last_lll_q;
  logic next_started_q;
  tag_t stripe_tag_q;
  filter_e stripe_filter_q;

  logic room;
  logic tail_hold;
  logic accept;
  logic marker;
  logic stripe_start;
  logic line_end;
  logic stripe_end;
  logic odd_line;
  logic position_lll;
  logic [PositionWidth:0] line_positions;
  logic [LineStores-1:0] entry_read;
  logic tail_start;
  info_t entry;

  // last pair of a 9/7 stripe
  logic tail_busy_q;
  position_t tail_position_q;
  position_t tail_last_position_q;
  position_t tail_lll_count_q;
  position_t tail_last_lll_q;
  tag_t tail_tag_q;
  logic tail_write_conflict;
  logic tail_issue;
  logic tail_read;
  tail_t tail_entry;

  // pipeline
  logic [Stages-1:0] stage_valid_q;
  info_t info_q[Stages];
  logic [Stages-1:0] tail_valid_q;
  tail_t tail_q[Stages];

  slot_t column_slot;
  logic second_enable;
  logic second_mirror;
  logic column_scaled;
  place_t position_old;
  logic first_unsupported;
  coef_t detail;
  coef_t smooth;
  coef_t second_detail;
  coef_t result_low;
  coef_t result_high;

  store_value_t sample_held_q[Pack-1];
  store_value_t detail_held_q[Pack-1];
  store_value_t smooth_held_q[Pack-1];
  store_value_t second_detail_held_q[Pack-1];
  place_t position_held_q[Pack-1];
  place_t position_here;
  logic write_stage_valid;
  logic write_stage_last;

  // stores
  logic read_cycle;
  word_t store_rdata[LineStores];
  logic [LineStores-1:0] store_req;
  logic [LineStores-1:0] store_we;
  store_addr_t store_addr[LineStores];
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
  logic main_pair_push;
  logic main_next_push;
  logic tail_push;
  logic tail_lll;
  logic [BandWidth-1:0] out_band;
  logic [PixelWidth-1:0] out_pixel;
  logic [BandWidth-1:0] next_band;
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
  assign room = (pair_count <= OutRoom) && (next_count <= OutRoom);
  // a stripe after a 9/7 stripe waits at line 2, or at a marker, until the tail
  // is issued, because line 2 overwrites the stores that the tail still reads
  assign tail_hold = tail_busy_q && ((line_q >= FirstLiftLine) || (in_valid_i && in_i.abort));
  assign in_ready_o = room && !tail_hold;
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
    entry_read = '0;
    entry.marker = marker;
    entry.slot = position_q[SlotWidth-1:0];
    entry.word = position_q[PositionWidth-1:SlotWidth];
    entry.sample = in_i.data;
    entry.band = in_i.band;
    entry.pixel = in_i.pixel;
    entry.tag = in_i.tag;
    if (!marker) begin
      entry.filter97 = stripe_start ? (records_i[in_i.tag].filter == Filter97)
                                    : (stripe_filter_q == Filter97);
      entry.last_line = (line_q == LastLine);
      entry.lift_first = (line_q != '0) && (!odd_line || entry.last_line);
      entry.lift_second = entry.filter97
                        && ((!odd_line && (line_q >= FirstSecondLine)) || entry.last_line);
      entry.first_mirror = (line_q == FirstLiftLine);
      entry.second_mirror = (line_q == FirstSecondLine);
      entry.make_pair = entry.filter97 ? entry.lift_second : entry.lift_first;
      entry.read_word = entry.lift_first && (entry.slot == '0);
      entry.pair_line = (line_q - 1'b1) >> 1;
      if (entry.filter97) begin
        entry.pair_line = entry.pair_line - 1'b1;
      end

      // store reads and writes
      entry_read[StoreEven] = entry.read_word;
      entry_read[StoreOdd] = entry.read_word && !entry.last_line;
      entry_read[StoreDetail] = entry.read_word && !entry.first_mirror;
      entry_read[StoreSmooth] = entry_read[StoreDetail] && entry.filter97;
      entry_read[StoreSecondDetail] = entry_read[StoreSmooth] && !entry.second_mirror;
      entry.write[StoreEven] = !odd_line;
      entry.write[StoreOdd] = odd_line && !entry.last_line;
      entry.write[StoreDetail] = entry.lift_first && (entry.filter97 || !entry.last_line);
      entry.write[StoreSmooth] = entry.lift_first && entry.filter97;
      entry.write[StoreSecondDetail] = entry.lift_second;
      entry.write[StorePosition] = entry.filter97 && entry.last_line;

      // flags
      entry.to_next = HasNext && entry.make_pair && position_lll;
      entry.pair_first = entry.make_pair && (position_q == '0)
                       && (line_q == (entry.filter97 ? FirstSecondLine : FirstLiftLine));
      entry.pair_last = stripe_end && !entry.filter97;
      entry.next_first = entry.to_next && !next_started_q;
      entry.next_last = entry.to_next && entry.last_line && !entry.filter97
                      && (lll_count_q == last_lll_q);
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

  // last pair of a 9/7 stripe, sent from the stores after the stripe
  assign tail_start = accept && !marker && stripe_end && entry.filter97;
  assign tail_write_conflict = write_pop && ((write_out.write & TailStores) != '0);
  assign tail_issue = tail_busy_q && room
                    && ((tail_position_q[SlotWidth-1:0] != '0) || !tail_write_conflict);
  assign tail_read = tail_issue && (tail_position_q[SlotWidth-1:0] == '0);

  always_comb begin
    tail_entry = '0;
    tail_entry.slot = tail_position_q[SlotWidth-1:0];
    tail_entry.last = (tail_position_q == tail_last_position_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_busy_q <= 1'b0;
      tail_position_q <= '0;
      tail_last_position_q <= '0;
      tail_last_lll_q <= '0;
      tail_tag_q <= '0;
    end else if (tail_start) begin
      tail_busy_q <= 1'b1;
      tail_position_q <= '0;
      tail_last_position_q <= last_position_q;
      tail_last_lll_q <= last_lll_q;
      tail_tag_q <= stripe_tag_q;
    end else if (tail_issue) begin
      tail_position_q <= tail_position_q + 1'b1;
      if (tail_entry.last) begin
        tail_busy_q <= 1'b0;
      end
    end
  end

  // store ports, reads first, then the write queue, then the tail
  assign read_cycle = accept && entry.read_word;
  assign write_pop  = write_valid && !read_cycle;

  always_comb begin
    store_req = '0;
    store_we  = '0;
    for (int unsigned store = 0; store < LineStores; store++) begin
      store_addr[store] = write_out.word;
      if (read_cycle) begin
        store_req[store]  = entry_read[store];
        store_addr[store] = entry.word;
      end else if (write_pop && write_out.write[store]) begin
        store_req[store] = 1'b1;
        store_we[store]  = 1'b1;
      end else if (tail_read && TailStores[store]) begin
        store_req[store]  = 1'b1;
        store_addr[store] = tail_position_q[PositionWidth-1:SlotWidth];
      end
    end
  end

  assign store_wdata[StoreEven] = write_out.sample_word;
  assign store_wdata[StoreOdd] = write_out.sample_word;
  assign store_wdata[StoreDetail] = write_out.detail_word;
  assign store_wdata[StoreSmooth] = write_out.smooth_word;
  assign store_wdata[StoreSecondDetail] = write_out.second_detail_word;
  assign store_wdata[StorePosition] = word_t'(write_out.position_word);

  // the position store is narrower than the others
  for (genvar store = 0; store < LineStores; store++) begin : gen_store
    localparam int unsigned Width = (store == StorePosition) ? PlaceWordWidth : CoefWordWidth;

    logic [Width-1:0] rdata;

    lmj_ram_sp #(
        .Width(Width),
        .Depth(StoreDepth)
    ) u_store (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (store_req[store]),
        .we_i        (store_we[store]),
        .addr_i      (store_addr[store]),
        .wdata_i     (store_wdata[store][Width-1:0]),
        .rdata_o     (rdata),
        .ecc_single_o(store_ecc_single[store]),
        .ecc_double_o(store_ecc_double[store])
    );

    assign store_rdata[store] = word_t'(rdata);
  end

  // stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      tail_valid_q  <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], accept};
      tail_valid_q  <= {tail_valid_q[Stages-2:0], tail_issue};
    end
  end

  // the tail takes its band and pixel from the position store in stage 2
  always_ff @(posedge clk_i) begin
    info_q[0] <= entry;
    tail_q[0] <= tail_entry;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      info_q[stage] <= info_q[stage-1];
      tail_q[stage] <= tail_q[stage-1];
    end
    tail_q[2].band  <= position_old[PixelWidth+:BandWidth];
    tail_q[2].pixel <= position_old[PixelWidth-1:0];
  end

  // lifting datapath
  assign column_slot = tail_valid_q[0] ? tail_q[0].slot : info_q[0].slot;
  assign second_enable = (stage_valid_q[3] && info_q[3].lift_second) || tail_valid_q[3];
  assign second_mirror = !tail_valid_q[3] && info_q[3].second_mirror;
  assign column_scaled = (stage_valid_q[WriteStage] && info_q[WriteStage].filter97
                          && info_q[WriteStage].make_pair) || tail_valid_q[WriteStage];

  lmj_dwt_along_datapath #(
      .Pack          (Pack),
      .StoreCoefWidth(StoreCoefWidth),
      .PlaceWidth    (PlaceWidth)
  ) u_datapath (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .slot_i              (column_slot),
      .even_word_i         (store_rdata[StoreEven]),
      .odd_word_i          (store_rdata[StoreOdd]),
      .detail_word_i       (store_rdata[StoreDetail]),
      .smooth_word_i       (store_rdata[StoreSmooth]),
      .second_detail_word_i(store_rdata[StoreSecondDetail]),
      .position_word_i     (store_rdata[StorePosition][PlaceWordWidth-1:0]),
      .first_enable_i      (stage_valid_q[1] && info_q[1].lift_first),
      .first_filter_i      (info_q[1].filter97 ? Filter97 : Filter53),
      .first_mirror_i      (info_q[1].first_mirror),
      .last_line_i         (info_q[0].last_line),
      .sample_i            (info_q[0].sample),
      .position_o          (position_old),
      .first_unsupported_o (first_unsupported),
      .second_enable_i     (second_enable),
      .second_mirror_i     (second_mirror),
      .tail_i              (tail_valid_q[3]),
      .detail_o            (detail),
      .smooth_o            (smooth),
      .second_detail_o     (second_detail),
      .scaled_i            (column_scaled),
      .low_o               (result_low),
      .high_o              (result_high)
  );

  // store write of the word once its last value is known, which puts it on a
  // clock clear of the reads at one beat per clock
  assign position_here = {info_q[WriteStage].band, info_q[WriteStage].pixel};
  assign write_stage_valid = stage_valid_q[WriteStage] && !info_q[WriteStage].marker;
  assign write_stage_last = info_q[WriteStage].slot == LastSlot;

  always_ff @(posedge clk_i) begin
    if (write_stage_valid && !write_stage_last) begin
      sample_held_q[info_q[WriteStage].slot] <= store_value_t'(info_q[WriteStage].sample);
      detail_held_q[info_q[WriteStage].slot] <= store_value_t'(detail);
      smooth_held_q[info_q[WriteStage].slot] <= store_value_t'(smooth);
      second_detail_held_q[info_q[WriteStage].slot] <= store_value_t'(second_detail);
      position_held_q[info_q[WriteStage].slot] <= position_here;
    end
  end

  assign write_push = write_stage_valid && write_stage_last && (info_q[WriteStage].write != '0);

  // slot 0 in the low bits
  always_comb begin
    write_in.word  = info_q[WriteStage].word;
    write_in.write = info_q[WriteStage].write;
    for (int unsigned slot = 0; slot < Pack - 1; slot++) begin
      write_in.sample_word[slot*StoreCoefWidth+:StoreCoefWidth] = sample_held_q[slot];
      write_in.detail_word[slot*StoreCoefWidth+:StoreCoefWidth] = detail_held_q[slot];
      write_in.smooth_word[slot*StoreCoefWidth+:StoreCoefWidth] = smooth_held_q[slot];
      write_in.second_detail_word[slot*StoreCoefWidth+:StoreCoefWidth] = second_detail_held_q[slot];
      write_in.position_word[slot*PlaceWidth+:PlaceWidth] = position_held_q[slot];
    end
    write_in.sample_word[LastSlot*StoreCoefWidth+:StoreCoefWidth] =
        store_value_t'(info_q[WriteStage].sample);
    write_in.detail_word[LastSlot*StoreCoefWidth+:StoreCoefWidth] = store_value_t'(detail);
    write_in.smooth_word[LastSlot*StoreCoefWidth+:StoreCoefWidth] = store_value_t'(smooth);
    write_in.second_detail_word[LastSlot*StoreCoefWidth+:StoreCoefWidth] =
        store_value_t'(second_detail);
    write_in.position_word[LastSlot*PlaceWidth+:PlaceWidth] = position_here;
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
  assign main_pair_push = stage_valid_q[OutStage] && (info_q[OutStage].make_pair || info_q[OutStage].marker);
  assign main_next_push = stage_valid_q[OutStage] && (info_q[OutStage].to_next || info_q[OutStage].marker);
  assign tail_push = tail_valid_q[OutStage];
  assign tail_lll = HasNext && (tail_q[OutStage].band[SegmentShift-1] == 1'b0)
                  && (tail_q[OutStage].pixel[PixelShift-1] == 1'b0);
  assign out_band = tail_push ? tail_q[OutStage].band : info_q[OutStage].band;
  assign out_pixel = tail_push ? tail_q[OutStage].pixel : info_q[OutStage].pixel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_lll_count_q <= '0;
    end else if (tail_start) begin
      tail_lll_count_q <= '0;
    end else if (tail_push && tail_lll) begin
      tail_lll_count_q <= tail_lll_count_q + 1'b1;
    end
  end

  always_comb begin
    pair_in = '0;
    pair_in.band = out_band;
    pair_in.pixel = out_pixel;
    if (tail_push) begin
      pair_in.tag = tail_tag_q;
      pair_in.lo_valid = !tail_lll;
      pair_in.lo = result_low;
      pair_in.lo_line = TailLowLine;
      pair_in.hi_valid = 1'b1;
      pair_in.hi = result_high;
      pair_in.hi_line = TailHighLine;
      pair_in.last = tail_q[OutStage].last;
    end else begin
      pair_in.tag   = info_q[OutStage].tag;
      pair_in.abort = info_q[OutStage].marker;
      if (!info_q[OutStage].marker) begin
        pair_in.lo_valid = !info_q[OutStage].to_next;
        pair_in.lo = result_low;
        pair_in.lo_line = info_q[OutStage].pair_line;
        pair_in.hi_valid = 1'b1;
        pair_in.hi = result_high;
        pair_in.hi_line = info_q[OutStage].pair_line + LineWidth'(HalfLines);
        pair_in.first = info_q[OutStage].pair_first;
        pair_in.last = info_q[OutStage].pair_last;
      end
    end
  end

  // the next level numbers its bands k * (n/2) + s, with half as many per segment
  assign next_band = ((out_band >> SegmentShift) << (SegmentShift - 1))
                   | (out_band & BandWidth'((SegmentBands / 2) - 1));

  always_comb begin
    next_in = '0;
    next_in.band = next_band;
    next_in.pixel = out_pixel;
    next_in.data = result_low;
    if (tail_push) begin
      next_in.tag  = tail_tag_q;
      next_in.line = TailLowLine;
      next_in.last = (tail_lll_count_q == tail_last_lll_q);
    end else begin
      next_in.tag   = info_q[OutStage].tag;
      next_in.abort = info_q[OutStage].marker;
      if (!info_q[OutStage].marker) begin
        next_in.line  = info_q[OutStage].pair_line;
        next_in.first = info_q[OutStage].next_first;
        next_in.last  = info_q[OutStage].next_last;
      end else begin
        next_in.data = '0;
      end
    end
  end

  assign pair_push = main_pair_push || tail_push;
  assign next_push = HasNext && (main_next_push || (tail_push && tail_lll));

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

  // idle once the stripe, its tail and every queue are done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= stripe_start && !accept && (stage_valid_q == '0) && !write_valid
              && !tail_busy_q && (tail_valid_q == '0) && (pair_count == '0) && (next_count == '0);
    end
  end

  assign idle_o = idle_q;

  // memory errors, tagged with the stripe of the word read two clocks before, when the
  // store's check reports it. A tail read belongs to the stripe that has ended, while the
  // entry beside it already comes from the next one.
  lmj_pkg::ecc_event_t ecc_q;
  logic [1:0] tail_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_read_q <= '0;
    end else begin
      tail_read_q <= {tail_read_q[0], tail_read};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= '{
          single: |store_ecc_single,
          double: |store_ecc_double,
          has_tag: |store_ecc_double,
          tag: tail_read_q[1] ? tail_tag_q : info_q[1].tag
      };
    end
  end

  assign ecc_o = ecc_q;

  // unused inputs and status
  logic unused_signals;
  assign unused_signals = ^{in_i.first, in_i.last, in_i.line,
                            next_ready_i, next_in, next_push, next_in_ready, write_count};

`ifndef SYNTHESIS
  function automatic bit fits_store(input coef_t value);
    return coef_t'(store_value_t'(value)) == value;
  endfunction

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stage_valid_q[2] && info_q[2].lift_first |-> !first_unsupported)
  else $error("stripe record selects a filter the lifting unit lacks");

  assert_tail_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_start |-> !tail_busy_q)
  else $error("9/7 stripe ended while the previous tail was still held");

  assert_tail_read_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_read |-> !read_cycle)
  else $error("tail read in a clock of a stripe read");

  assert_tail_second_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_valid_q[3] |-> !(stage_valid_q[3] && info_q[3].lift_second))
  else $error("tail and stripe share the second lifting step");

  assert_tail_output_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_push |-> !main_pair_push && !main_next_push)
  else $error("tail and stripe share an output clock");

  assert_sample_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_stage_valid && (info_q[WriteStage].write[StoreOdd:StoreEven] != '0)
    |-> fits_store(
      info_q[WriteStage].sample
  ))
  else $error("sample %0d too wide for the line store", info_q[WriteStage].sample);

  assert_detail_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_stage_valid && info_q[WriteStage].write[StoreDetail] |-> fits_store(
      detail
  ))
  else $error("detail %0d too wide for the line store", detail);

  assert_smooth_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_stage_valid && info_q[WriteStage].write[StoreSmooth] |-> fits_store(
      smooth
  ))
  else $error("smooth value %0d too wide for the line store", smooth);

  assert_second_detail_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_stage_valid && info_q[WriteStage].write[StoreSecondDetail]
    |-> fits_store(
      second_detail
  ))
  else $error("second detail %0d too wide for the line store", second_detail);

  assert_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i))
  else $error("input valid unknown");
`endif

endmodule
