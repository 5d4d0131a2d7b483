module lmj_dwt_along_datapath #(
    parameter int unsigned Pack = 8,
    parameter int unsigned StoreCoefWidth = 21,
    parameter int unsigned PlaceWidth = 17,
    localparam int unsigned SlotWidth = $clog2(Pack),
    localparam int unsigned CoefWordWidth = Pack * StoreCoefWidth,
    localparam int unsigned PlaceWordWidth = Pack * PlaceWidth
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic             [     SlotWidth-1:0] slot_i,
    input  logic             [ CoefWordWidth-1:0] even_word_i,
    input  logic             [ CoefWordWidth-1:0] odd_word_i,
    input  logic             [ CoefWordWidth-1:0] detail_word_i,
    input  logic             [ CoefWordWidth-1:0] smooth_word_i,
    input  logic             [ CoefWordWidth-1:0] second_detail_word_i,
    input  logic             [PlaceWordWidth-1:0] position_word_i,
    input  logic                                  first_enable_i,
    input  lmj_pkg::filter_e                      first_filter_i,
    input  logic                                  first_mirror_i,
    input  logic                                  last_line_i,
    input  lmj_pkg::coef_t                        sample_i,
    output logic             [    PlaceWidth-1:0] position_o,
    output logic                                  first_unsupported_o,
    input  logic                                  second_enable_i,
    input  logic                                  second_mirror_i,
    input  logic                                  tail_i,
    output lmj_pkg::coef_t                        detail_o,
    output lmj_pkg::coef_t                        smooth_o,
    output lmj_pkg::coef_t                        second_detail_o,
    input  logic                                  scaled_i,
    output lmj_pkg::coef_t                        low_o,
    output lmj_pkg::coef_t                        high_o
);

  import lmj_pkg::*;

  typedef logic signed [StoreCoefWidth-1:0] store_value_t;
  typedef logic [PlaceWidth-1:0] place_t;

  // stage 1: old values out of the stores. The RAM wrapper holds the word of
  // its last read, and no other read of a store comes before the last position
  // of the word, so the later positions take their values from the same word.
  coef_t  even_old;
  coef_t  odd_old;
  coef_t  even_old_q;
  coef_t  first_odd_q;
  coef_t  first_right_q;
  coef_t  detail_old_q;
  coef_t  smooth_old_q;
  coef_t  second_detail_old_q;
  place_t position_old_q;

  assign even_old = coef_t'(store_value_t'(even_word_i[slot_i*StoreCoefWidth+:StoreCoefWidth]));
  assign odd_old  = coef_t'(store_value_t'(odd_word_i[slot_i*StoreCoefWidth+:StoreCoefWidth]));

  // The last line mirrors its even neighbour. The operands are swapped ahead
  // of the register, so the line flag stays off the path into the first step.
  always_ff @(posedge clk_i) begin
    even_old_q <= even_old;
    if (last_line_i) begin
      first_odd_q   <= sample_i;
      first_right_q <= even_old;
    end else begin
      first_odd_q   <= odd_old;
      first_right_q <= sample_i;
    end
  end

  always_ff @(posedge clk_i) begin
    detail_old_q <= coef_t'(store_value_t'(detail_word_i[slot_i*StoreCoefWidth+:StoreCoefWidth]));
    smooth_old_q <= coef_t'(store_value_t'(smooth_word_i[slot_i*StoreCoefWidth+:StoreCoefWidth]));
    second_detail_old_q <= coef_t'(store_value_t'(
        second_detail_word_i[slot_i*StoreCoefWidth+:StoreCoefWidth]));
    position_old_q <= position_word_i[slot_i*PlaceWidth+:PlaceWidth];
  end

  assign position_o = position_old_q;

  // old values lined up with the steps that use them
  coef_t detail_old_d1_q;
  coef_t detail_old_d2_q;
  coef_t smooth_old_d1_q;
  coef_t smooth_old_d2_q;
  coef_t second_detail_old_d1_q;
  coef_t second_detail_old_d2_q;
  coef_t second_detail_old_d3_q;

  always_ff @(posedge clk_i) begin
    detail_old_d1_q <= detail_old_q;
    detail_old_d2_q <= detail_old_d1_q;
    smooth_old_d1_q <= smooth_old_q;
    smooth_old_d2_q <= smooth_old_d1_q;
    second_detail_old_d1_q <= second_detail_old_q;
    second_detail_old_d2_q <= second_detail_old_d1_q;
    second_detail_old_d3_q <= second_detail_old_d2_q;
  end

  // stage 2: first step
  coef_t first_low;
  coef_t first_high;

  lmj_lift #(
      .Step(0)
  ) u_first (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (first_enable_i),
      .filter_i     (first_filter_i),
      .even_i       (even_old_q),
      .odd_i        (first_odd_q),
      .next_even_i  (first_right_q),
      .mirror_i     (first_mirror_i),
      .high_prev_i  (detail_old_d1_q),
      .low_o        (first_low),
      .high_o       (first_high),
      .unsupported_o(first_unsupported_o)
  );

  // stages 3 and 4: first results, second step
  coef_t first_low_q;
  coef_t first_high_q;
  coef_t second_right;
  coef_t second_low;
  coef_t second_high;
  logic  second_unsupported;

  always_ff @(posedge clk_i) begin
    first_low_q  <= first_low;
    first_high_q <= first_high;
  end

  // the tail pair repeats its own smooth value, S1[N/2] = S1[N/2-1]
  assign second_right = tail_i ? smooth_old_d2_q : first_low_q;

  lmj_lift #(
      .Step(1)
  ) u_second (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (second_enable_i),
      .filter_i     (Filter97),
      .even_i       (smooth_old_d2_q),
      .odd_i        (detail_old_d2_q),
      .next_even_i  (second_right),
      .mirror_i     (second_mirror_i),
      .high_prev_i  (second_detail_old_d3_q),
      .low_o        (second_low),
      .high_o       (second_high),
      .unsupported_o(second_unsupported)
  );

  // stage 5: store write values
  coef_t first_low_d1_q;
  coef_t first_high_d1_q;

  always_ff @(posedge clk_i) begin
    first_low_d1_q  <= first_low_q;
    first_high_d1_q <= first_high_q;
  end

  assign detail_o = first_high_d1_q;
  assign smooth_o = first_low_d1_q;
  assign second_detail_o = second_high;

  // stage 6: 9/7 results scaled, 5/3 results carried
  coef_t low_q;
  coef_t high_q;
  coef_t scaled_low;
  coef_t scaled_high;
  coef_t carried_low_q;
  coef_t carried_high_q;
  logic  scale_enable_q;
  logic  scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_enable_q <= 1'b0;
      scaled_q <= 1'b0;
    end else begin
      scale_enable_q <= scaled_i;
      scaled_q <= scale_enable_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scaled_i) begin
      low_q  <= second_low;
      high_q <= second_high;
    end else begin
      low_q  <= first_low_d1_q;
      high_q <= first_high_d1_q;
    end
  end

  lmj_lift_scale u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(scale_enable_q),
      .low_i   (low_q),
      .high_i  (high_q),
      .low_o   (scaled_low),
      .high_o  (scaled_high)
  );

  // stage 7: results
  always_ff @(posedge clk_i) begin
    carried_low_q  <= low_q;
    carried_high_q <= high_q;
  end

  assign low_o  = scaled_q ? scaled_low : carried_low_q;
  assign high_o = scaled_q ? scaled_high : carried_high_q;

  logic unused_signals;
  assign unused_signals = second_unsupported;

endmodule
