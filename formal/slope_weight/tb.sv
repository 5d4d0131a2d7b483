module tb;

  import lmj_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned PhaseCycles = 400;

  logic clk;
  logic rst_n;
  logic flush;
  logic valid;
  logic first;
  logic tail;
  logic [LengthWidth-1:0] length;
  logic [HullDistortionWidth-1:0] distortion;
  weight_t weight;
  logic out_valid;
  logic [BinWidth-1:0] out_bin;
  logic [BinWidth-1:0] reference_bin;
  weight_t out_weight;
  logic [3:0] checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_rate_alloc_slope_formal u_formal (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (flush),
      .in_valid_i     (valid),
      .in_first_i     (first),
      .in_tail_i      (tail),
      .in_length_i    (length),
      .in_distortion_i(distortion),
      .in_weight_i    (weight),
      .out_valid_o    (out_valid),
      .out_bin_o      (out_bin),
      .reference_bin_o(reference_bin),
      .out_weight_o   (out_weight),
      .checked_o      (checked)
  );

  tb_random::generator random = new(33);
  int unsigned outputs = 0;
  int unsigned falls = 0;
  int unsigned tails = 0;
  int unsigned clamps = 0;
  int unsigned weights[Weights];
  int unsigned flushes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (checked[0]) outputs <= outputs + 1;
      if (checked[1]) falls <= falls + 1;
      if (checked[2]) tails <= tails + 1;
      if (checked[3]) clamps <= clamps + 1;
      if (checked[0]) weights[out_weight] <= weights[out_weight] + 1;
    end
  end

  // idle clocks between beats
  int unsigned gap_percent;

  task automatic beat();
    while (random.chance(gap_percent)) begin
      @(negedge clk);
      valid = 1'b0;
      first = random.chance(50);
      tail = random.chance(50);
    end
    @(negedge clk);
    valid = 1'b1;
  endtask

  initial begin
    int unsigned failed;
    int unsigned points;
    int unsigned cut;
    logic steep;
    logic [HullDistortionWidth-1:0] step;

    failed = 0;
    gap_percent = 0;
    weights = '{default: 0};
    rst_n = 1'b0;
    flush = 1'b0;
    valid = 1'b0;
    first = 1'b0;
    tail = 1'b0;
    length = '0;
    distortion = '0;
    weight = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle += points + 2) begin
      if (cycle / PhaseCycles % 2 == 1) gap_percent = random.below(50);
      else gap_percent = 0;

      // one record, steep ones reach the top bin at the higher priorities
      points = 1 + random.below(random.chance(20) ? 3 : 12);
      steep = random.chance(25);
      cut = random.chance(10) ? random.below(points + 1) : points + 1;
      weight = weight_t'(random.below(Weights));
      length = random.next();
      distortion = random.next64();
      beat();
      first = 1'b1;
      tail = 1'b0;
      for (int unsigned point = 0; point < points; point++) begin
        if (point == cut) begin
          @(negedge clk);
          valid = random.chance(50);
          flush = 1'b1;
          flushes++;
          @(negedge clk);
          valid = 1'b0;
          flush = 1'b0;
          break;
        end
        beat();
        first = 1'b0;
        tail = (point == points - 1) && random.chance(40);
        if (steep) begin
          length += LengthWidth'(1 + random.below(15));
          step = {random.next64()} >> random.below(5);
          step[HullDistortionWidth-1] = 1'b0;
          step[HullDistortionWidth-2-random.below(4)] = 1'b1;
        end else begin
          length += LengthWidth'(1 + random.below(1 << random.below(20)));
          step = random.next64() >> random.below(HullDistortionWidth);
        end
        distortion += step;
      end
      @(negedge clk);
      valid = 1'b0;

      // a second reset in mid-traffic
      if (cycle >= Cycles / 2 && cycle < Cycles / 2 + 16) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (8) @(posedge clk);

    if (outputs < Cycles / 4) begin
      $display("only %0d bins checked", outputs);
      failed++;
    end
    if (falls < 100 || tails < 100 || clamps < 100 || flushes < 50) begin
      $display("%0d falling bins, %0d tails, %0d clamped bins, %0d flushes", falls, tails,
               clamps, flushes);
      failed++;
    end
    foreach (weights[index]) begin
      if (weights[index] < 500) begin
        $display("only %0d bins at priority %0d", weights[index], index);
        failed++;
      end
    end
    $display("%0d passed, %0d failed", outputs, failed);
    $finish;
  end

endmodule
