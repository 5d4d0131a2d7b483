module lmj_dwt_spectral_store #(
    parameter int unsigned  Width = 32,
    parameter int unsigned  Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    output logic                 pending_o,
    output logic                 ecc_single_o,
    output logic                 ecc_double_o
);

  typedef struct packed {
    logic valid;
    logic [AddrWidth-1:0] addr;
    logic [Width-1:0] data;
  } write_t;

  write_t write;
  write_t pending_q;
  write_t write_out;
  logic   grant;
  logic   write_go;

  // a read wins and the write waits one clock, which is free of reads because
  // reads never fall on two clocks in a row
  assign write = '{valid: write_i, addr: write_addr_i, data: write_data_i};
  assign grant = !read_i;
  assign write_out = pending_q.valid ? pending_q : write;
  assign write_go = grant && write_out.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (grant) begin
      pending_q <= pending_q.valid ? write : '0;
    end else if (write.valid) begin
      pending_q <= write;
    end
  end

  lmj_ram_sp #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (read_i || write_go),
      .we_i        (!read_i),
      .addr_i      (read_i ? read_addr_i : write_out.addr),
      .wdata_i     (write_out.data),
      .rdata_o     (read_data_o),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o)
  );

  assign pending_o = pending_q.valid;

`ifndef SYNTHESIS
  assert_write_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write.valid && pending_q.valid |-> grant)
  else $error("store write lost");

  assert_reads_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |=> !read_i)
  else $error("store read on two clocks in a row");
`endif

endmodule
