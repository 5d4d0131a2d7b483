module lmj_ingest_replace #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type beat_t = lmj_ingest_pkg::sample_beat_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 job_start_i,
    input  logic                   [lmj_pkg::BandCountWidth-1:0] job_bands_i,
    input  logic                                                 job_badpix_i,
    input  logic                                                 abort_i,
    input  logic                                                 in_valid_i,
    output logic                                                 in_ready_o,
    input  beat_t                                                in_i,
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output lmj_pkg::dwt_beat_t                                   out_o,
    output logic                                                 read_o,
    output logic                   [  lmj_pkg::MapAddrWidth-1:0] read_index_o,
    input  logic                                                 word_valid_i,
    input  logic                   [  lmj_pkg::MapWordWidth-1:0] word_i,
    input  logic                                                 word_double_i,
    output lmj_pkg::stripe_flags_t                               flag_set_o,
    output lmj_pkg::tag_t                                        flag_tag_o,
    output logic                   [                       15:0] fill_segments_o,
    output logic                   [                       15:0] fill_columns_o,
    output logic                                                 stat_fill_o,
    output logic                                                 stat_replaced_o,
    output logic                                                 ecc_double_o,
    output logic                                                 ecc_has_tag_o,
    output lmj_pkg::tag_t                                        ecc_tag_o,
    output logic                                                 busy_o
);

  import lmj_pkg::*;
  import lmj_ingest_pkg::*;

  localparam int unsigned Reach = 4;
  localparam int unsigned HeldDepth = Reach + 2;
  localparam int unsigned HeldCountWidth = $clog2(HeldDepth + 1);
  localparam int unsigned WordsAhead = 2;
  localparam int unsigned WordCountWidth = $clog2(WordsAhead + 1);
  localparam int unsigned WordSlotWidth = $clog2(WordsAhead);
  localparam int unsigned BitWidth = $clog2(MapWordWidth);
  localparam int unsigned GroupWidth = PixelWidth - BitWidth;
  localparam logic [PixelWidth-1:0] LastPixel = PixelWidth'(Cfg.strip_pixels - 1);
  localparam logic [GroupWidth-1:0] LastGroup = '1;
  localparam logic [BitWidth-1:0] LastBit = '1;
  localparam int unsigned SegmentShift = $clog2(Cfg.segment_bands);
  localparam int unsigned ColumnShift = $clog2(Cfg.strip_pixels / 16);

  if (BandWidth + GroupWidth != MapAddrWidth || Cfg.strip_pixels != 2 ** PixelWidth) begin : gen_map_check
    $error(
        "bad-pixel map layout needs %0d-pixel band-lines and %0d bands",
        2 ** PixelWidth,
        2 ** BandWidth
    );
  end

  typedef struct packed {
    beat_t beat;
    logic  good;
    logic  bad;
    logic  closes;
    logic  word_error;
  } held_t;

  // job
  logic enable_q;
  logic [BandCountWidth-1:0] bands_q;

  // map words, the head one for the group of the next input beat
  logic [MapWordWidth-1:0] word_q[WordsAhead];
  logic [WordsAhead-1:0] word_error_q;
  logic [WordCountWidth-1:0] word_count_q;
  logic head_used_q;
  logic [BandWidth-1:0] fetch_band_q;
  logic [GroupWidth-1:0] fetch_group_q;
  logic read_pending_q;
  logic read_cancel_q;

  // beats waiting for their right-hand neighbours, and the left-hand samples already sent
  held_t held_q[HeldDepth];
  logic [HeldCountWidth-1:0] held_count_q;
  logic [SampleWidth-1:0] left_sample_q[Reach];
  logic [Reach-1:0] left_good_q;

  logic out_valid_q;
  dwt_beat_t out_q;

  logic push;
  logic pop;
  logic flush;
  logic use_map;
  logic word_take;
  logic word_arrive;
  logic word_lost;
  logic [WordCountWidth-1:0] words_kept;
  logic [WordSlotWidth-1:0] arrive_slot;
  held_t incoming;
  logic closed;
  logic decidable;
  logic [HeldCountWidth-1:0] kept;

  // input
  assign in_ready_o = (held_count_q < HeldCountWidth'(HeldDepth))
                    && (!enable_q || word_count_q != '0);
  assign push = in_valid_i && in_ready_o;
  assign flush = job_start_i || abort_i || (push && in_i.marker);
  assign use_map = enable_q && !abort_i && !in_i.marker;

  always_comb begin
    incoming = '0;
    incoming.beat = in_i;
    incoming.closes = in_i.marker || (in_i.pixel == LastPixel);
    if (!in_i.marker && !in_i.fill) begin
      // an uncorrectable word marks no element bad
      incoming.bad  = use_map && !word_error_q[0] && word_q[0][in_i.pixel[BitWidth-1:0]];
      incoming.good = !incoming.bad;
    end
    incoming.word_error = use_map && word_error_q[0] && !head_used_q;
  end

  // map reads
  assign word_take = push && use_map && (in_i.pixel[BitWidth-1:0] == LastBit);
  assign word_arrive = word_valid_i && !read_cancel_q && !flush;
  assign word_lost = word_valid_i && word_double_i && (read_cancel_q || flush);
  assign read_o = enable_q && !read_pending_q && !flush
                && (word_count_q < WordCountWidth'(WordsAhead));
  assign read_index_o = {fetch_band_q, fetch_group_q};
  assign words_kept = word_count_q - WordCountWidth'(word_take);
  assign arrive_slot = words_kept[WordSlotWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      bands_q <= '0;
      fetch_band_q <= '0;
      fetch_group_q <= '0;
      read_pending_q <= 1'b0;
      read_cancel_q <= 1'b0;
      word_error_q <= '0;
      word_count_q <= '0;
      head_used_q <= 1'b0;
    end else begin
      if (job_start_i) begin
        enable_q <= job_badpix_i;
        bands_q  <= job_bands_i;
      end else if (abort_i) begin
        enable_q <= 1'b0;
      end

      if (word_valid_i) begin
        read_pending_q <= 1'b0;
        read_cancel_q  <= 1'b0;
      end
      if (read_o) begin
        read_pending_q <= 1'b1;
      end
      if (flush && read_pending_q && !word_valid_i) begin
        read_cancel_q <= 1'b1;
      end

      if (flush) begin
        fetch_band_q  <= '0;
        fetch_group_q <= '0;
        word_count_q  <= '0;
        head_used_q   <= 1'b0;
      end else begin
        if (read_o) begin
          fetch_group_q <= fetch_group_q + 1'b1;
          if (fetch_group_q == LastGroup) begin
            fetch_band_q <= (BandCountWidth'(fetch_band_q) == bands_q - 1'b1)
                          ? '0 : fetch_band_q + 1'b1;
          end
        end

        if (word_take) begin
          word_error_q[0] <= word_error_q[1];
          head_used_q <= 1'b0;
        end else if (push && use_map) begin
          head_used_q <= 1'b1;
        end
        if (word_arrive) begin
          word_error_q[arrive_slot] <= word_double_i;
        end
        word_count_q <= words_kept + WordCountWidth'(word_arrive);
      end
    end
  end

  // map words are data, not control
  always_ff @(posedge clk_i) begin
    if (!flush) begin
      if (word_take) begin
        word_q[0] <= word_q[1];
      end
      if (word_arrive) begin
        word_q[arrive_slot] <= word_i;
      end
    end
  end

  // a beat leaves once its four right-hand neighbours are held or its band-line has ended
  always_comb begin
    closed = 1'b0;
    for (int unsigned index = 0; index < Reach; index++) begin
      if (HeldCountWidth'(index) < held_count_q && held_q[index].closes) begin
        closed = 1'b1;
      end
    end
  end

  assign decidable = (held_count_q > HeldCountWidth'(Reach)) || closed;
  assign pop = (held_count_q != '0) && decidable && (!out_valid_q || out_ready_i);
  assign kept = held_count_q - HeldCountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
    end else begin
      held_count_q <= kept + HeldCountWidth'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < HeldDepth; index++) begin
      if (push && HeldCountWidth'(index) == kept) begin
        held_q[index] <= incoming;
      end else if (pop && index + 1 < HeldDepth) begin
        held_q[index] <= held_q[index+1];
      end
    end
  end

  // nearest good sample on each side
  held_t head;
  logic has_left;
  logic has_right;
  logic [SampleWidth-1:0] left_sample;
  logic [SampleWidth-1:0] right_sample;
  logic [SampleWidth:0] pair_sum;
  logic unused_half;
  logic [SampleWidth-1:0] replacement;
  logic [SampleWidth-1:0] sample;
  logic filled;
  logic replaced;

  assign head = held_q[0];

  always_comb begin
    has_left = 1'b0;
    left_sample = '0;
    for (int index = Reach - 1; index >= 0; index--) begin
      if (left_good_q[index]) begin
        has_left = 1'b1;
        left_sample = left_sample_q[index];
      end
    end
  end

  always_comb begin
    logic blocked;
    has_right = 1'b0;
    right_sample = '0;
    blocked = head.closes;
    for (int unsigned index = 1; index <= Reach; index++) begin
      if (!has_right && !blocked && HeldCountWidth'(index) < held_count_q
          && held_q[index].good) begin
        has_right = 1'b1;
        right_sample = held_q[index].beat.sample;
      end
      blocked = blocked || held_q[index].closes;
    end
  end

  // the mean rounds down
  assign pair_sum = {1'b0, left_sample} + {1'b0, right_sample};
  assign unused_half = pair_sum[0];

  always_comb begin
    case ({
      has_left, has_right
    })
      2'b11:   replacement = pair_sum[SampleWidth:1];
      2'b10:   replacement = left_sample;
      2'b01:   replacement = right_sample;
      default: replacement = FillSample;
    endcase
  end

  assign sample   = head.bad ? replacement : head.beat.sample;
  assign replaced = head.bad && (has_left || has_right);
  assign filled   = !head.beat.marker && (head.beat.fill || (head.bad && !has_left && !has_right));

  // left-hand samples keep their received values and end with the band-line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_good_q <= '0;
    end else if (job_start_i) begin
      left_good_q <= '0;
    end else if (pop) begin
      left_good_q <= head.closes ? '0 : {left_good_q[Reach-2:0], head.good};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      left_sample_q[0] <= head.beat.sample;
      for (int unsigned index = 1; index < Reach; index++) begin
        left_sample_q[index] <= left_sample_q[index-1];
      end
    end
  end

  // output, level shifted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q <= '0;
    end else if (pop) begin
      out_valid_q <= 1'b1;
      out_q <= '0;
      out_q.tag <= head.beat.tag;
      out_q.abort <= head.beat.marker;
      if (!head.beat.marker) begin
        out_q.data <= coef_t'({{(CoefWidth - SampleWidth) {1'b0}}, sample}) - coef_t'(SampleOffset);
        out_q.band <= head.beat.band;
        out_q.pixel <= head.beat.pixel;
        out_q.line <= head.beat.line;
        out_q.first <= head.beat.first;
        out_q.last <= head.beat.last;
      end
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // events of the beats sent
  logic stat_fill_q;
  logic stat_replaced_q;
  stripe_flags_t flag_set_q;
  tag_t flag_tag_q;
  logic [15:0] fill_segments_q;
  logic [15:0] fill_columns_q;
  logic ecc_double_q;
  logic ecc_has_tag_q;
  tag_t ecc_tag_q;
  logic words_lost;

  // uncorrectable words dropped before a beat used them have no stripe
  assign words_lost = word_lost || (flush && (
      (word_count_q != '0 && word_error_q[0] && !head_used_q)
      || (word_count_q == WordCountWidth'(WordsAhead) && word_error_q[1])));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_fill_q <= 1'b0;
      stat_replaced_q <= 1'b0;
      flag_set_q <= '0;
      flag_tag_q <= '0;
      fill_segments_q <= '0;
      fill_columns_q <= '0;
      ecc_double_q <= 1'b0;
      ecc_has_tag_q <= 1'b0;
      ecc_tag_q <= '0;
    end else begin
      stat_fill_q <= pop && filled;
      stat_replaced_q <= pop && replaced;
      flag_set_q <= '0;
      fill_segments_q <= '0;
      fill_columns_q <= '0;
      ecc_double_q <= words_lost || (pop && head.word_error);
      ecc_has_tag_q <= pop && head.word_error;
      if (pop) begin
        flag_tag_q <= head.beat.tag;
        ecc_tag_q  <= head.beat.tag;
        if (filled) begin
          flag_set_q.fill <= 1'b1;
          fill_segments_q[head.beat.band[BandWidth-1:SegmentShift]] <= 1'b1;
          fill_columns_q[head.beat.pixel[PixelWidth-1:ColumnShift]] <= 1'b1;
        end
        flag_set_q.ecc_error <= head.word_error;
      end
    end
  end

  assign stat_fill_o = stat_fill_q;
  assign stat_replaced_o = stat_replaced_q;
  assign flag_set_o = flag_set_q;
  assign flag_tag_o = flag_tag_q;
  assign fill_segments_o = fill_segments_q;
  assign fill_columns_o = fill_columns_q;
  assign ecc_double_o = ecc_double_q;
  assign ecc_has_tag_o = ecc_has_tag_q;
  assign ecc_tag_o = ecc_tag_q;

  // refilling the map words after a marker counts as work, so the engine is not idle for it
  assign busy_o = (held_count_q != '0) || out_valid_q || read_pending_q
                || (enable_q && word_count_q < WordCountWidth'(WordsAhead));

`ifndef SYNTHESIS
  localparam int unsigned CountWidth = 32;

  // beats of each kind taken and sent
  logic [CountWidth-1:0] taken_samples_q;
  logic [CountWidth-1:0] taken_fills_q;
  logic [CountWidth-1:0] taken_markers_q;
  logic [CountWidth-1:0] sent_samples_q;
  logic [CountWidth-1:0] sent_fills_q;
  logic [CountWidth-1:0] sent_markers_q;
  logic badpix_q;
  logic [MapAddrWidth-1:0] word_index_q[WordsAhead];
  logic [MapAddrWidth-1:0] read_index_q;
  logic sent_any_q;
  logic sent_closed_q;
  logic sent_last_q;
  logic [PixelWidth-1:0] sent_pixel_q;
  logic [BandWidth-1:0] sent_band_q;
  logic [LineWidth-1:0] sent_line_q;
  tag_t sent_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_samples_q <= '0;
      taken_fills_q <= '0;
      taken_markers_q <= '0;
      sent_samples_q <= '0;
      sent_fills_q <= '0;
      sent_markers_q <= '0;
      badpix_q <= 1'b0;
      read_index_q <= '0;
      sent_any_q <= 1'b0;
      sent_closed_q <= 1'b0;
      sent_last_q <= 1'b0;
      sent_pixel_q <= '0;
      sent_band_q <= '0;
      sent_line_q <= '0;
      sent_tag_q <= '0;
    end else begin
      if (push) begin
        taken_samples_q <= taken_samples_q + CountWidth'(!in_i.marker && !in_i.fill);
        taken_fills_q   <= taken_fills_q + CountWidth'(!in_i.marker && in_i.fill);
        taken_markers_q <= taken_markers_q + CountWidth'(in_i.marker);
      end
      if (pop) begin
        sent_samples_q <= sent_samples_q + CountWidth'(!head.beat.marker && !head.beat.fill);
        sent_fills_q <= sent_fills_q + CountWidth'(!head.beat.marker && head.beat.fill);
        sent_markers_q <= sent_markers_q + CountWidth'(head.beat.marker);
        sent_any_q <= 1'b1;
        sent_closed_q <= head.closes;
        sent_last_q <= head.beat.last || head.beat.marker;
        sent_pixel_q <= head.beat.pixel;
        sent_band_q <= head.beat.band;
        sent_line_q <= head.beat.line;
        sent_tag_q <= head.beat.tag;
      end
      if (job_start_i) begin
        badpix_q <= job_badpix_i;
      end
      if (read_o) begin
        read_index_q <= read_index_o;
      end
    end
  end

  // index of each word held, for the check against the beats that use it
  always_ff @(posedge clk_i) begin
    if (!flush) begin
      if (word_take) begin
        word_index_q[0] <= word_index_q[1];
      end
      if (word_arrive) begin
        word_index_q[arrive_slot] <= read_index_q;
      end
    end
  end

  function automatic int unsigned held_of(input logic [CountWidth-1:0] taken,
                                          input logic [CountWidth-1:0] sent);
    return int'(taken - sent);
  endfunction

  assert_counts_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_of(
      taken_samples_q, sent_samples_q
  ) + held_of(
      taken_fills_q, sent_fills_q
  ) + held_of(
      taken_markers_q, sent_markers_q
  ) == int'(held_count_q))
  else $error("bad-pixel stage holds %0d beats against its counts", held_count_q);

  assert_counts_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_count_q == '0 |-> taken_samples_q == sent_samples_q && taken_fills_q == sent_fills_q
    && taken_markers_q == sent_markers_q)
  else $error("bad-pixel stage lost or repeated a beat");

  // a beat follows the one before it, or starts a band-line after a closed one
  assert_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && !head.beat.marker && sent_any_q && !sent_closed_q
    |-> head.beat.pixel == sent_pixel_q + 1'b1 && head.beat.band == sent_band_q
    && head.beat.line == sent_line_q && head.beat.tag == sent_tag_q)
  else $error("bad-pixel stage sent a beat out of order");

  assert_order_band :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && !head.beat.marker && sent_any_q && sent_closed_q && !sent_last_q
    |-> head.beat.pixel == '0 && head.beat.tag == sent_tag_q)
  else $error("bad-pixel stage sent a band-line out of order");

  assert_order_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop && !head.beat.marker && sent_last_q |-> head.beat.first)
  else $error("bad-pixel stage sent a stripe without its first beat");

  assert_no_read_without_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_o |-> badpix_q)
  else $error("bad-pixel map read for a job without replacement");

  assert_word_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && use_map |-> word_index_q[0] == {in_i.band, in_i.pixel[PixelWidth-1:BitWidth]})
  else
    $error(
        "bad-pixel map word %0d used for band %0d pixel %0d", word_index_q[0], in_i.band, in_i.pixel
    );

  assert_word_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_arrive |-> words_kept < WordCountWidth'(WordsAhead))
  else $error("bad-pixel map word arrived without room");

  assert_word_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && use_map |-> word_count_q != '0)
  else $error("beat took a bad-pixel map word that was not there");

  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("output changed while stalled");

  assert_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(in_valid_i))
  else $error("bad-pixel stage input valid unknown");
`endif

endmodule
