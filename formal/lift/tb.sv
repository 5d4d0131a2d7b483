module tb;

  import lmj_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic  clk;
  logic  rst_n;
  logic  enable;
  coef_t even;
  coef_t odd;
  coef_t next_even;
  logic  mirror;
  coef_t high_prev;
  coef_t low;
  coef_t high;
  logic  checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_lift_formal u_formal (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .even_i     (even),
      .odd_i      (odd),
      .next_even_i(next_even),
      .mirror_i   (mirror),
      .high_prev_i(high_prev),
      .low_o      (low),
      .high_o     (high),
      .checked_o  (checked)
  );

  tb_random::generator random = new(17);
  int unsigned checks = 0;
  int unsigned extremes = 0;

  always @(posedge clk) begin
    if (rst_n && checked) checks <= checks + 1;
  end

  // The unit asserts that its results fit a coefficient, which holds for operands of
  // magnitude up to Limit. The proof covers the whole range, where results wrap.
  localparam int signed Limit = 2 ** (CoefWidth - 2);

  function automatic coef_t draw();
    case (random.below(
        8
    ))
      0: return coef_t'(Limit - 1);
      1: return coef_t'(-Limit);
      default: return coef_t'(int'(random.below(2 * Limit)) - Limit);
    endcase
  endfunction

  initial begin
    int unsigned failed;
    failed = 0;
    rst_n = 1'b0;
    enable = 1'b0;
    even = '0;
    odd = '0;
    next_even = '0;
    mirror = 1'b0;
    high_prev = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      enable = random.chance(70);
      even = draw();
      odd = draw();
      next_even = draw();
      mirror = random.chance(20);
      high_prev = draw();
      if (even == coef_t'(-Limit) && odd == coef_t'(Limit - 1)) extremes++;
    end
    @(negedge clk);
    enable = 1'b0;
    repeat (2) @(posedge clk);

    if (checks < Cycles / 2) begin
      $display("only %0d pairs checked", checks);
      failed++;
    end
    if (extremes == 0) begin
      $display("no pair at the ends of the range");
      failed++;
    end
    $display("%0d passed, %0d failed", checks, failed);
    $finish;
  end

endmodule
