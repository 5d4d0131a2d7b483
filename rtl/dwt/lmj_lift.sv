module lmj_lift (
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

  localparam int unsigned SumWidth = CoefWidth + 2;

  typedef logic signed [SumWidth-1:0] sum_t;

  sum_t  even_sum;
  sum_t  predict;
  coef_t high_d;
  coef_t high_q;
  coef_t even_q;
  logic  mirror_q;
  logic  supported_q;
  coef_t high_left;
  sum_t  update_sum;
  sum_t  update;

  // predict step
  assign even_sum = sum_t'(even_i) + sum_t'(next_even_i);
  assign predict  = sum_t'(odd_i) - (even_sum >>> 1);
  assign high_d   = coef_t'(predict);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      supported_q <= 1'b1;
      mirror_q <= 1'b0;
    end else if (enable_i) begin
      supported_q <= (filter_i == Filter53);
      mirror_q <= mirror_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      high_q <= high_d;
      even_q <= even_i;
    end
  end

  // update step, the left neighbour arrives one clock after the predict operands
  assign high_left = mirror_q ? high_q : high_prev_i;
  assign update_sum = sum_t'(high_left) + sum_t'(high_q) + sum_t'(2);
  assign update = sum_t'(even_q) + (update_sum >>> 2);

  // the 9/7 steps are not fitted, so that filter yields zeros
  assign low_o = supported_q ? coef_t'(update) : coef_t'(0);
  assign high_o = supported_q ? high_q : coef_t'(0);
  assign unsupported_o = !supported_q;

`ifndef SYNTHESIS
  logic checked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q <= 1'b0;
    end else begin
      checked_q <= enable_i && (filter_i == Filter53);
    end
  end

  assert_high_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && (filter_i == Filter53) && !$isunknown(
      {even_i, odd_i, next_even_i}
  ) |-> (predict == sum_t'(high_d)))
  else $error("predict result past the coefficient width");

  assert_low_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) checked_q && !$isunknown(
      {even_q, high_q, high_left}
  ) |-> (update == sum_t'(low_o)))
  else $error("update result past the coefficient width");
`endif

endmodule
