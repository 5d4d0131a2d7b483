module tb_apb
  import lmj_pkg::*;
  import tb_top_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output apb_req_t req_o,
    input apb_rsp_t rsp_i
);

  localparam int unsigned TimeoutCycles = 2000;

  bit busy = 0;
  int unsigned timeouts = 0;
  int unsigned transfers = 0;

  // An internal reset net that starts low has no edge, so the engine's flops behind it keep
  // their initial values until the first clock edge in reset. Checks start after that edge.
  bit armed = 0;
  always @(posedge clk_i) if (!rst_ni) armed <= 1'b1;

  initial req_o = '0;

  always @(negedge rst_ni) begin
    req_o = '0;
    busy  = 1'b0;
  end

  // one transfer, driven on falling edges; now starts it without waiting for one
  task automatic transfer(input logic [11:0] address, input bit write, input logic [31:0] wdata,
                          output logic [31:0] rdata, output bit slverr, input bit now = 1'b0);
    int unsigned waited;
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    if (!now) @(negedge clk_i);
    req_o.paddr = address;
    req_o.pwrite = write;
    req_o.pwdata = write ? wdata : '0;
    req_o.pstrb = write ? 4'hF : 4'h0;
    req_o.pprot = 3'b000;
    req_o.psel = 1'b1;
    req_o.penable = 1'b0;
    @(negedge clk_i);
    req_o.penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!rsp_i.pready && waited < TimeoutCycles && rst_ni);
    rdata  = rsp_i.prdata;
    slverr = rsp_i.pslverr;
    if (!rsp_i.pready) begin
      timeouts++;
      $display("%m: no pready at %03x", address);
    end
    transfers++;
    @(negedge clk_i);
    req_o.psel = 1'b0;
    req_o.penable = 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    transfer(address, 1'b1, data, unused, slverr);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data, output bit slverr,
                      input bit now = 1'b0);
    transfer(address, 1'b0, '0, data, slverr, now);
  endtask

`ifndef SYNTHESIS
  int unsigned assert_failures = 0;

  a_quiet_in_reset :
  assert property (@(posedge clk_i) armed && !rst_ni |-> !rsp_i.pready)
  else begin
    assert_failures++;
    $error("%m: pready high in reset");
  end

  a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      req_o.psel && req_o.penable && !rsp_i.pready |=> $stable(
      req_o
  ))
  else begin
    assert_failures++;
    $error("%m: request changed inside a transfer");
  end
`endif

endmodule
