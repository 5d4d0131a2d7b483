module tb;

  localparam int unsigned Units = 10;

  logic clk;
  logic rst_n;
  logic [Units-1:0] done;
  int unsigned passed[Units];
  int unsigned failed[Units];
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // fifos
  tb_fifo_check #(
      .Width(8),
      .Depth(5),
      .UseSram(1'b0),
      .Seed(11),
      .Cycles(20000)
  ) u_fifo_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_fifo_check #(
      .Width(12),
      .Depth(32),
      .UseSram(1'b1),
      .Seed(12),
      .Cycles(20000),
      .CheckRate(1'b1),
      .InjectPercent(2)
  ) u_fifo_sram_small (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_fifo_check #(
      .Width(20),
      .Depth(16384),
      .UseSram(1'b0),
      .Seed(13),
      .Cycles(40000),
      .CheckRate(1'b1)
  ) u_fifo_deep (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  // rams
  tb_ram_check #(
      .Width (24),
      .Depth (100),
      .Seed  (21),
      .Cycles(10000)
  ) u_ram_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  tb_ram_check #(
      .Width        (70),
      .Depth        (600),
      .ExpectedMacro(2),
      .Seed         (22),
      .Cycles       (20000)
  ) u_ram_macros (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  tb_ram_check #(
      .Width  (16),
      .Depth  (64),
      .TwoPort(1'b1),
      .Seed   (23),
      .Cycles (10000)
  ) u_1r1w_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  tb_ram_check #(
      .Width        (64),
      .Depth        (200),
      .TwoPort      (1'b1),
      .ExpectedMacro(0),
      .Seed         (24),
      .Cycles       (20000)
  ) u_1r1w_regfiles (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[6]),
      .passed_o(passed[6]),
      .failed_o(failed[6])
  );

  tb_ram_check #(
      .Width        (32),
      .Depth        (512),
      .TwoPort      (1'b1),
      .BankedByMsb  (1'b1),
      .ExpectedMacro(4),
      .Seed         (25),
      .Cycles       (20000)
  ) u_1r1w_banks (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[7]),
      .passed_o(passed[7]),
      .failed_o(failed[7])
  );

  tb_rst_sync_check u_rst_sync (
      .clk_i   (clk),
      .done_o  (done[8]),
      .passed_o(passed[8]),
      .failed_o(failed[8])
  );

  // memory error events
  tb_ecc_merge_check #(
      .Count (6),
      .Seed  (31),
      .Cycles(5000)
  ) u_ecc_merge (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .done_o  (done[9]),
      .passed_o(passed[9]),
      .failed_o(failed[9])
  );

  // summary
  initial begin
    int unsigned total_passed;
    int unsigned total_failed;
    fork
      wait (&done);
      begin
        #50ms;
        $display("timeout with units %b done", done);
      end
    join_any
    total_passed = 0;
    total_failed = (&done) ? 0 : 1;
    for (int unsigned unit = 0; unit < Units; unit++) begin
      total_passed += passed[unit];
      total_failed += failed[unit];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $error("common tests failed");
    $finish;
  end

endmodule
