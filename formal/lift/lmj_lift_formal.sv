module lmj_lift_formal
  import lmj_pkg::*;
(
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  enable_i,
    input  coef_t even_i,
    input  coef_t odd_i,
    input  coef_t next_even_i,
    input  logic  mirror_i,
    input  coef_t high_prev_i,
    output coef_t low_o,
    output coef_t high_o,
    output logic  checked_o
);

  localparam int unsigned SumWidth = CoefWidth + 2;

  typedef logic signed [SumWidth-1:0] sum_t;

  logic unsupported;

  lmj_lift #(
      .Step(0)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .filter_i     (Filter53),
      .even_i       (even_i),
      .odd_i        (odd_i),
      .next_even_i  (next_even_i),
      .mirror_i     (mirror_i),
      .high_prev_i  (high_prev_i),
      .low_o        (low_o),
      .high_o       (high_o),
      .unsupported_o(unsupported)
  );

  // operands of the last pair
  logic  held_q;
  coef_t even_q;
  coef_t odd_q;
  coef_t next_even_q;
  logic  mirror_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= 1'b0;
      mirror_q <= 1'b0;
    end else if (enable_i) begin
      held_q   <= 1'b1;
      mirror_q <= mirror_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      even_q <= even_i;
      odd_q <= odd_i;
      next_even_q <= next_even_i;
    end
  end

  // inverse 5/3 lifting: undo the update, then the predict
  coef_t high_left;
  coef_t even_back;
  coef_t odd_back;

  assign high_left = mirror_q ? high_o : high_prev_i;
  assign even_back = coef_t'(sum_t'(low_o) - ((sum_t'(high_left) + sum_t'(high_o) + sum_t'(2)) >>> 2));
  assign odd_back = coef_t'(sum_t'(high_o) + ((sum_t'(even_back) + sum_t'(next_even_q)) >>> 1));

  assign checked_o = held_q;

  // the unit's registers hold the last pair, with its predict result
  coef_t high_expected;
  logic  registers_ok;

  assign high_expected = coef_t'(sum_t'(odd_q) - ((sum_t'(even_q) + sum_t'(next_even_q)) >>> 1));
  assign registers_ok = !held_q || ((u_dut.even_q == even_q) && (u_dut.high_q == high_expected)
      && (u_dut.mirror_q == mirror_q) && !u_dut.wide_q && u_dut.supported_q);

  logic supported_ok;
  logic reconstructed_ok;

  assign supported_ok = !unsupported;
  assign reconstructed_ok = !held_q || ((even_back == even_q) && (odd_back == odd_q));

`ifdef FORMAL
  // reset in the first step only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  supported :
  assert property (@(posedge clk_i) !rst_ni || supported_ok);

  reconstructed :
  assert property (@(posedge clk_i) !rst_ni || reconstructed_ok);

  registers :
  assert property (@(posedge clk_i) !rst_ni || registers_ok);
`else
  supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) supported_ok)
  else $error("5/3 pair reported as unsupported");

  reconstructed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reconstructed_ok)
  else
    $error(
        "pair %0d, %0d (next even %0d) came back as %0d, %0d",
        even_q,
        odd_q,
        next_even_q,
        even_back,
        odd_back
    );

  registers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) registers_ok)
  else $error("lifting registers do not hold the last pair");
`endif

endmodule
