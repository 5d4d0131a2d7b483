module tb;

  // every data width of the RAM wrappers in the engine, as in formal.mk
  localparam int unsigned Widths[26] = '{
      3,
      6,
      9,
      12,
      14,
      18,
      20,
      24,
      28,
      38,
      40,
      42,
      43,
      48,
      64,
      68,
      80,
      84,
      104,
      129,
      136,
      168,
      192,
      240,
      256,
      258
  };
  localparam int unsigned Units = $size(Widths);
  localparam int unsigned Cycles = 4000;

  logic clk;
  logic [Units-1:0] done;
  int unsigned passed[Units];
  int unsigned failed[Units];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar unit = 0; unit < Units; unit++) begin : gen_width
    tb_secded_stim #(
        .DataWidth(Widths[unit]),
        .Seed     (40 + unit),
        .Cycles   (Cycles)
    ) u_stim (
        .clk_i   (clk),
        .done_o  (done[unit]),
        .passed_o(passed[unit]),
        .failed_o(failed[unit])
    );
  end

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
