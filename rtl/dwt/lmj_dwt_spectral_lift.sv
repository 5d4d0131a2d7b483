module lmj_dwt_spectral_lift (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  lmj_pkg::filter_e filter_i,
    input  logic             last_i,
    input  logic             mirror_i,
    input  logic             second_i,
    input  lmj_pkg::coef_t   even_i,
    input  lmj_pkg::coef_t   odd_i,
    input  lmj_pkg::coef_t   next_even_i,
    input  lmj_pkg::coef_t   high_prev_i,
    input  lmj_pkg::coef_t   prev_low_i,
    input  lmj_pkg::coef_t   prev_high_i,
    input  lmj_pkg::coef_t   older_high_i,
    output lmj_pkg::coef_t   low_o,
    output lmj_pkg::coef_t   high_o,
    output lmj_pkg::coef_t   pair_low_o,
    output lmj_pkg::coef_t   pair_high_o,
    output lmj_pkg::coef_t   last_low_o,
    output lmj_pkg::coef_t   last_high_o
);

  import lmj_pkg::*;

  logic  first_step_q;
  logic  pair_step;
  logic  last_step;
  logic  pair_step_q;
  logic  last_step_q;
  logic  wide_q[2];
  logic  last_q[2];
  logic  mirror_q[2];
  logic  second_q[2];

  coef_t step0_low;
  coef_t step0_high;
  logic  step0_unsupported;
  coef_t low_q;
  coef_t high_q;

  coef_t pair_low;
  coef_t pair_high;
  logic  pair_unsupported;
  coef_t last_low;
  coef_t last_high;
  logic  last_unsupported;
  coef_t pair_low_q;
  coef_t pair_high_q;
  coef_t last_low_q;
  coef_t last_high_q;

  // control, two clocks to the step 1 operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_step_q <= 1'b0;
      pair_step_q <= 1'b0;
      last_step_q <= 1'b0;
      for (int unsigned stage = 0; stage < 2; stage++) begin
        wide_q[stage] <= 1'b0;
        last_q[stage] <= 1'b0;
        mirror_q[stage] <= 1'b0;
        second_q[stage] <= 1'b0;
      end
    end else begin
      first_step_q <= enable_i;
      wide_q[0] <= enable_i && (filter_i == Filter97);
      last_q[0] <= last_i;
      mirror_q[0] <= mirror_i;
      second_q[0] <= second_i;
      wide_q[1] <= wide_q[0];
      last_q[1] <= last_q[0];
      mirror_q[1] <= mirror_q[0];
      second_q[1] <= second_q[0];
      pair_step_q <= pair_step;
      last_step_q <= last_step;
    end
  end

  // step 0, 5/3 pair or D1 and S1
  lmj_lift #(
      .Step(0)
  ) u_step0 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .filter_i     (filter_i),
      .even_i       (even_i),
      .odd_i        (odd_i),
      .next_even_i  (next_even_i),
      .mirror_i     (mirror_i),
      .high_prev_i  (high_prev_i),
      .low_o        (step0_low),
      .high_o       (step0_high),
      .unsupported_o(step0_unsupported)
  );

  always_ff @(posedge clk_i) begin
    if (first_step_q) begin
      low_q  <= step0_low;
      high_q <= step0_high;
    end
  end

  // step 1 of pair i-1 once S1[i] is known; the segment's last pair also runs
  // at once on a second unit, with S1 repeated on its right
  assign pair_step = wide_q[1] && (!mirror_q[1] || last_q[1]);
  assign last_step = wide_q[1] && last_q[1];

  lmj_lift #(
      .Step(1)
  ) u_step1_pair (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (pair_step),
      .filter_i     (Filter97),
      .even_i       (prev_low_i),
      .odd_i        (prev_high_i),
      .next_even_i  (low_q),
      .mirror_i     (second_q[1]),
      .high_prev_i  (older_high_i),
      .low_o        (pair_low),
      .high_o       (pair_high),
      .unsupported_o(pair_unsupported)
  );

  lmj_lift #(
      .Step(1)
  ) u_step1_last (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (last_step),
      .filter_i     (Filter97),
      .even_i       (low_q),
      .odd_i        (high_q),
      .next_even_i  (low_q),
      .mirror_i     (1'b0),
      .high_prev_i  (pair_high),
      .low_o        (last_low),
      .high_o       (last_high),
      .unsupported_o(last_unsupported)
  );

  always_ff @(posedge clk_i) begin
    if (pair_step_q) begin
      pair_low_q  <= pair_low;
      pair_high_q <= pair_high;
    end
    if (last_step_q) begin
      last_low_q  <= last_low;
      last_high_q <= last_high;
    end
  end

  assign low_o = low_q;
  assign high_o = high_q;
  assign pair_low_o = pair_low_q;
  assign pair_high_o = pair_high_q;
  assign last_low_o = last_low_q;
  assign last_high_o = last_high_q;

  // step 0 serves both filters and step 1 sees 9/7 pairs only
  logic unused_status;
  assign unused_status = step0_unsupported ^ pair_unsupported ^ last_unsupported;

`ifndef SYNTHESIS
  // a segment has at least two pairs, so the last pair is never the first
  assert_last_not_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_i && last_i |-> !mirror_i)
  else $error("segment of a single pair");
`endif

endmodule
