module tb_standin_master
  import lmj_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output axi_req_t req_o,
    input axi_rsp_t rsp_i
);

  localparam logic [1:0] Aborted = 2'b11;

  logic [AxiDataWidth-1:0] buffer[16];
  axi_req_t request;

  initial request = '0;

  always @(negedge rst_ni) request = '0;

  always_comb begin
    req_o = '0;
    if (rst_ni) begin
      req_o = request;
      req_o.r_ready = 1'b1;
    end
  end

  function automatic axi_ax_t command(input int unsigned address, input int beats);
    axi_ax_t ax;
    ax = '0;
    ax.addr = address;
    ax.len = 8'(beats - 1);
    ax.size = AxiSize16;
    ax.burst = AxiBurstIncr;
    return ax;
  endfunction

  task automatic write_burst(input int unsigned address, input int beats, output logic [1:0] resp);
    resp = Aborted;
    @(negedge clk_i);
    request.aw = command(address, beats);
    request.aw_valid = 1'b1;
    do @(posedge clk_i); while (rst_ni && !rsp_i.aw_ready);
    if (!rst_ni) return;
    @(negedge clk_i);
    request.aw_valid = 1'b0;
    for (int beat = 0; beat < beats; beat++) begin
      request.w.data  = buffer[beat];
      request.w.strb  = '1;
      request.w.last  = beat == beats - 1;
      request.w_valid = 1'b1;
      do @(posedge clk_i); while (rst_ni && !rsp_i.w_ready);
      if (!rst_ni) return;
      @(negedge clk_i);
    end
    request.w_valid = 1'b0;
    request.b_ready = 1'b1;
    do @(posedge clk_i); while (rst_ni && !rsp_i.b_valid);
    if (!rst_ni) return;
    resp = rsp_i.b.resp;
    @(negedge clk_i);
    request.b_ready = 1'b0;
  endtask

  task automatic read_burst(input int unsigned address, input int beats, output logic [1:0] resp);
    int beat;
    resp = Aborted;
    @(negedge clk_i);
    request.ar = command(address, beats);
    request.ar_valid = 1'b1;
    do @(posedge clk_i); while (rst_ni && !rsp_i.ar_ready);
    if (!rst_ni) return;
    @(negedge clk_i);
    request.ar_valid = 1'b0;
    beat = 0;
    resp = AxiRespOkay;
    while (beat < beats) begin
      @(posedge clk_i);
      if (!rst_ni) begin
        resp = Aborted;
        return;
      end
      if (rsp_i.r_valid) begin
        buffer[beat] = rsp_i.r.data;
        if (rsp_i.r.resp != AxiRespOkay) resp = rsp_i.r.resp;
        beat++;
      end
    end
  endtask

endmodule
