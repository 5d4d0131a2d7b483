module tb;

  localparam int unsigned Units = 2;
  localparam int unsigned Cycles = 200000;

  logic clk;
  logic rst_n;
  logic [Units-1:0] done;
  int unsigned passed[Units];
  int unsigned failed[Units];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reset at the start and once in mid-traffic
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  tb_ingest_replace_stim #(
      .MapLatency (2),
      .Bands      (16),
      .StripeLines(1),
      .Seed       (71),
      .Cycles     (Cycles)
  ) u_latency2 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_ingest_replace_stim #(
      .MapLatency (3),
      .Bands      (16),
      .StripeLines(2),
      .Seed       (72),
      .Cycles     (Cycles)
  ) u_latency3 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    wait (done == '1);
    total_passed = 0;
    total_failed = 0;
    for (int unsigned unit = 0; unit < Units; unit++) begin
      total_passed += passed[unit];
      total_failed += failed[unit];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
