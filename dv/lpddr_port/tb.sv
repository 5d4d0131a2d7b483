module tb;

  import lmj_pkg::*;

  localparam int unsigned Clients = 4;
  localparam int unsigned PhaseCycles = 20000;

  logic clk;
  logic rst_n;
  logic run;
  logic [Clients-1:0] first;
  axi_req_t client_req[Clients];
  axi_rsp_t client_rsp[Clients];
  axi_req_t mem_req;
  axi_rsp_t mem_rsp;
  logic read_error;
  logic write_error;

  logic [Clients-1:0] idle;
  int unsigned reads_done[Clients];
  int unsigned writes_done[Clients];
  int unsigned read_errors[Clients];
  int unsigned write_errors[Clients];
  int unsigned client_passed[Clients];
  int unsigned client_failed[Clients];
  int unsigned slave_passed;
  int unsigned slave_failed;
  int unsigned read_pulses;
  int unsigned write_pulses;
  int unsigned passed;
  int unsigned failed;
  bit reads_full_seen;
  bit writes_full_seen;
  bit first_accepted;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_lpddr_port #(
      .Cfg  (DefaultCfg),
      .req_t(axi_req_t),
      .rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .client_req_i        (client_req),
      .client_rsp_o        (client_rsp),
      .mem_req_o           (mem_req),
      .mem_rsp_i           (mem_rsp),
      .read_error_o        (read_error),
      .write_error_o       (write_error)
  );

  tb_lpddr_slave #(
      .Seed(99)
  ) u_slave (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .req_i   (mem_req),
      .rsp_o   (mem_rsp),
      .passed_o(slave_passed),
      .failed_o(slave_failed)
  );

  for (genvar client = 0; client < Clients; client++) begin : gen_client
    tb_lpddr_client #(
        .Index(client),
        .Seed (101 + 17 * client)
    ) u_client (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .run_i         (run),
        .first_i       (first[client]),
        .req_o         (client_req[client]),
        .rsp_i         (client_rsp[client]),
        .idle_o        (idle[client]),
        .reads_done_o  (reads_done[client]),
        .writes_done_o (writes_done[client]),
        .read_errors_o (read_errors[client]),
        .write_errors_o(write_errors[client]),
        .passed_o      (client_passed[client]),
        .failed_o      (client_failed[client])
    );
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("tb: %s at %0t", what, $time);
    end
  endtask

  // error pulses, counted since the last reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pulses  = 0;
      write_pulses = 0;
    end else begin
      if (read_error) read_pulses++;
      if (write_error) write_pulses++;
      if (u_dut.reads_q == 5'(DefaultCfg.lpddr_max_reads)) reads_full_seen = 1'b1;
      if (u_dut.writes_q == 5'(DefaultCfg.lpddr_max_writes)) writes_full_seen = 1'b1;
    end
  end

  // the requests raised in the first clock after reset must be taken at that edge
  task automatic release_reset();
    @(posedge clk);
    #1 rst_n = 1'b1;
    first = 4'b0101;
    @(posedge clk);
    first_accepted = client_req[0].ar_valid && client_rsp[0].ar_ready;
    #1 first = '0;
    check(first_accepted, "read in the first clock after reset not granted");
  endtask

  initial begin
    int unsigned waited;
    passed = 0;
    failed = 0;
    reads_full_seen = 1'b0;
    writes_full_seen = 1'b0;
    rst_n = 1'b0;
    run = 1'b0;
    first = '0;
    repeat (4) @(posedge clk);
    release_reset();
    run = 1'b1;
    repeat (PhaseCycles) @(posedge clk);

    // reset in the middle of traffic, away from the clock edge
    #3 rst_n = 1'b0;
    #1;
    check(!mem_req.ar_valid && !mem_req.aw_valid && !mem_req.w_valid,
          "requests to memory survive reset");
    repeat (4) @(posedge clk);
    release_reset();
    repeat (PhaseCycles) @(posedge clk);

    // drain
    run = 1'b0;
    waited = 0;
    while (!(&idle) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    check(&idle, "clients still waiting after drain");
    repeat (10) @(posedge clk);

    check(read_pulses == read_errors.sum(), $sformatf(
          "read error pulses %0d, responses %0d", read_pulses, read_errors.sum()));
    check(write_pulses == write_errors.sum(), $sformatf(
          "write error pulses %0d, responses %0d", write_pulses, write_errors.sum()));
    for (int unsigned client = 0; client < Clients; client++) begin
      check(read_errors[client] != 0 && write_errors[client] != 0, $sformatf(
            "client %0d saw no error response", client));
      check(reads_done[client] > 200 && writes_done[client] > 200, $sformatf(
            "client %0d finished only %0d reads and %0d writes",
            client,
            reads_done[client],
            writes_done[client]
            ));
      passed += client_passed[client];
      failed += client_failed[client];
    end
    check(reads_full_seen, "read limit never reached");
    check(writes_full_seen, "write limit never reached");
    passed += slave_passed;
    failed += slave_failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("lpddr port test failed");
    $finish;
  end

endmodule
