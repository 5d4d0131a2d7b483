module tb_rst_sync_check (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  logic rst_n;
  logic rst_sync_n;
  int unsigned passed;
  int unsigned failed;

  assign passed_o = passed;
  assign failed_o = failed;

  lmj_rst_sync u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("rst_sync: %s at %0t", what, $time);
    end
  endtask

  initial begin
    done_o = 1'b0;
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;
    repeat (2) @(posedge clk_i);
    check(rst_sync_n === 1'b0, "output high during reset");
    for (int unsigned trial = 0; trial < 8; trial++) begin
      // release between edges, counted in rising edges
      #3;
      repeat (trial % 4) #1;
      rst_n = 1'b1;
      @(posedge clk_i);
      #1 check(rst_sync_n === 1'b0, "released after one edge");
      @(posedge clk_i);
      #1 check(rst_sync_n === 1'b1, "not released after two edges");
      repeat (trial + 1) @(posedge clk_i);

      // assert away from the clock edge
      #2 rst_n = 1'b0;
      #1 check(rst_sync_n === 1'b0, "assert waited for the clock");
      @(posedge clk_i);
    end
    done_o = 1'b1;
  end

endmodule
