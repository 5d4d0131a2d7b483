module lmj_lift #(
    parameter int unsigned Step = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  lmj_pkg::filter_e filter_i,
    input  lmj_pkg::coef_t   even_i,
    input  lmj_pkg::coef_t   odd_i,
    input  lmj_pkg::coef_t   next_even_i,
    input  logic             mirror_i,
    input  lmj_pkg::coef_t   high_prev_i,
    output lmj_pkg::coef_t   low_o,
    output lmj_pkg::coef_t   high_o,
    output logic             unsupported_o
);

  import lmj_pkg::*;

  // 9/7 constants in units of 2^-14
  localparam int signed Alpha = -25987;
  localparam int signed Beta = -868;
  localparam int signed Gamma = 14466;
  localparam int signed Delta = 7266;
  localparam int signed PredictScale = (Step == 0) ? Alpha : Gamma;
  localparam int signed UpdateScale = (Step == 0) ? Beta : Delta;

  localparam int unsigned SumWidth = CoefWidth + 2;
  localparam int unsigned AccWidth = CoefWidth + LiftFracBits + 4;
  localparam int unsigned ShortWidth = AccWidth - LiftFracBits;

  if (Step > 1) begin : gen_step_check
    $error("lmj_lift has steps 0 and 1 only");
  end

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [ShortWidth-1:0] short_t;

  localparam acc_t Half = acc_t'(1) <<< (LiftFracBits - 1);

  logic    wide_d;
  sum_t    predict_short;
  acc_t    predict_wide;
  short_t  predict;
  coef_t   high_d;

  logic    wide_q;
  logic    mirror_q;
  logic    supported_q;
  coef_t   high_q;
  coef_t   even_q;

  coef_t   high_left;
  sum_t    update_short;
  acc_t    update_wide;
  short_t  update;
  coef_t   low_d;

  // The centre term is scaled up and added with both products and the rounding
  // half, so that each 9/7 step ends in a single carry-propagate addition. The
  // neighbours are multiplied apart to keep a carry-propagate sum of the two
  // out of the path.
  function automatic acc_t lift_sum(coef_t centre, coef_t left, coef_t right, int signed scale);
    return (acc_t'(centre) <<< LiftFracBits) + acc_t'(scale) * acc_t'(left)
         + acc_t'(scale) * acc_t'(right) + Half;
  endfunction

  // predict
  assign wide_d = (Step == 1) || (filter_i == Filter97);
  assign predict_short = sum_t'(odd_i) - ((sum_t'(even_i) + sum_t'(next_even_i)) >>> 1);
  assign predict_wide = lift_sum(odd_i, even_i, next_even_i, PredictScale);
  assign predict = wide_d ? short_t'(predict_wide >>> LiftFracBits) : short_t'(predict_short);
  assign high_d = coef_t'(predict);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_q <= 1'b0;
      mirror_q <= 1'b0;
      supported_q <= 1'b1;
    end else if (enable_i) begin
      wide_q <= wide_d;
      mirror_q <= mirror_i;
      supported_q <= (Step == 0) || (filter_i == Filter97);
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q <= high_d;
      even_q <= even_i;
    end
  end

  // update, the left neighbour arrives one clock after the predict operands
  assign high_left = mirror_q ? high_q : high_prev_i;
  assign update_short = sum_t'(even_q) + ((sum_t'(high_left) + sum_t'(high_q) + sum_t'(2)) >>> 2);
  assign update_wide = lift_sum(even_q, high_left, high_q, UpdateScale);
  assign update = wide_q ? short_t'(update_wide >>> LiftFracBits) : short_t'(update_short);
  assign low_d = coef_t'(update);

  // step 1 has no 5/3 pair, so that filter yields zeros there
  assign low_o = supported_q ? low_d : coef_t'(0);
  assign high_o = supported_q ? high_q : coef_t'(0);
  assign unsupported_o = !supported_q;

`ifndef SYNTHESIS
  logic checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
    end else begin
      checked_q <= enable_i && ((Step == 0) || (filter_i == Filter97));
    end
  end

  assert_high_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && !$isunknown(
      {filter_i, even_i, odd_i, next_even_i}
  ) |-> (predict == short_t'(high_d)))
  else $error("predict result past the coefficient width");

  assert_low_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    checked_q && !$isunknown(
      {wide_q, even_q, high_q, high_left}
  ) |-> (update == short_t'(low_d)))
  else $error("update result past the coefficient width");
`endif

endmodule
