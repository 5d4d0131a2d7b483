module lmj_lift_scale (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           enable_i,
    input  lmj_pkg::coef_t low_i,
    input  lmj_pkg::coef_t high_i,
    output lmj_pkg::coef_t low_o,
    output lmj_pkg::coef_t high_o
);

  import lmj_pkg::*;

  // 1/K and K in units of 2^-14
  localparam int signed LowScale = 13318;
  localparam int signed HighScale = 20155;

  localparam int unsigned AccWidth = CoefWidth + LiftFracBits + 2;
  localparam int unsigned ShortWidth = AccWidth - LiftFracBits;

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [ShortWidth-1:0] short_t;

  localparam acc_t Half = acc_t'(1) <<< (LiftFracBits - 1);

  short_t low_d;
  short_t high_d;
  coef_t  low_q;
  coef_t  high_q;

  assign low_d = short_t'((acc_t'(LowScale) * acc_t'(low_i) + Half) >>> LiftFracBits);
  assign high_d = short_t'((acc_t'(HighScale) * acc_t'(high_i) + Half) >>> LiftFracBits);

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      low_q  <= coef_t'(low_d);
      high_q <= coef_t'(high_d);
    end
  end

  assign low_o  = low_q;
  assign high_o = high_q;

`ifndef SYNTHESIS
  assert_scaled_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && !$isunknown(
      {low_i, high_i}
  ) |-> (low_d == short_t'(coef_t'(low_d))) && (high_d == short_t'(coef_t'(high_d))))
  else $error("scaled result past the coefficient width");
`endif

endmodule
