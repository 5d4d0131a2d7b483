module tb_gates_reset;

  import lmj_pkg::*;

  localparam time HalfPeriod = 1500ps;
  localparam int unsigned StartClocks = 4;
  localparam int unsigned ResetClocks = 16;
  localparam int unsigned RunClocks = 200;
  localparam int unsigned Controls = 14;

  logic clk;
  logic rst_n;
  axis_req_t sensor_req;
  axis_rsp_t sensor_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  axi_req_t lpddr_req;
  axi_rsp_t lpddr_rsp;
  axi_req_t mass_req;
  axi_rsp_t mass_rsp;
  logic irq;

  int unsigned passed = 0;
  int unsigned failed = 0;

  lmj_engine u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .sensor_req_i(sensor_req),
      .sensor_rsp_o(sensor_rsp),
      .apb_req_i   (apb_req),
      .apb_rsp_o   (apb_rsp),
      .lpddr_req_o (lpddr_req),
      .lpddr_rsp_i (lpddr_rsp),
      .mass_req_o  (mass_req),
      .mass_rsp_i  (mass_rsp),
      .irq_o       (irq)
  );

  // every valid, ready, error and interrupt output, in the order of control_name
  function automatic logic [Controls-1:0] controls();
    return {
      sensor_rsp.tready,
      apb_rsp.pready,
      apb_rsp.pslverr,
      lpddr_req.aw_valid,
      lpddr_req.w_valid,
      lpddr_req.b_ready,
      lpddr_req.ar_valid,
      lpddr_req.r_ready,
      mass_req.aw_valid,
      mass_req.w_valid,
      mass_req.b_ready,
      mass_req.ar_valid,
      mass_req.r_ready,
      irq
    };
  endfunction

  function automatic string control_name(input int unsigned index);
    string names[Controls] = '{
        "sensor tready",
        "apb pready",
        "apb pslverr",
        "lpddr aw_valid",
        "lpddr w_valid",
        "lpddr b_ready",
        "lpddr ar_valid",
        "lpddr r_ready",
        "mass aw_valid",
        "mass w_valid",
        "mass b_ready",
        "mass ar_valid",
        "mass r_ready",
        "irq"
    };
    return names[index];
  endfunction

  task automatic check_known(input string phase, input int unsigned clock);
    logic [Controls-1:0] value;
    value = controls();
    for (int unsigned index = 0; index < Controls; index++) begin
      if ($isunknown(value[Controls-1-index])) begin
        failed++;
        if (failed <= 20) begin
          $display("FAIL: %s unknown %s, clock %0d", control_name(index), phase, clock);
        end
      end else begin
        passed++;
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    // idle ports throughout
    sensor_req = '0;
    apb_req = '0;
    lpddr_rsp = '0;
    mass_rsp = '0;

    // Without a reset the outputs must still be unknown, or the checks below
    // would show nothing about the reset.
    rst_n = 1'b1;
    repeat (StartClocks) @(negedge clk);
    if ($isunknown(controls())) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: every control output known before the first reset");
    end

    rst_n = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    check_known("at the end of reset", ResetClocks);

    rst_n = 1'b1;
    for (int unsigned clock = 1; clock <= RunClocks; clock++) begin
      @(negedge clk);
      check_known("after reset", clock);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("control outputs unknown");
    $finish;
  end

endmodule
