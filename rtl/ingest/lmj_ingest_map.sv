module lmj_ingest_map #(
    parameter type map_req_t = lmj_pkg::map_req_t,
    parameter type map_rsp_t = lmj_pkg::map_rsp_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  map_req_t                             map_req_i,
    output map_rsp_t                             map_rsp_o,
    input  logic                                 read_i,
    input  logic     [lmj_pkg::MapAddrWidth-1:0] read_index_i,
    output logic                                 word_valid_o,
    output logic     [lmj_pkg::MapWordWidth-1:0] word_o,
    output logic                                 word_double_o,
    output logic                                 ecc_single_o,
    output logic                                 ecc_double_o
);

  import lmj_pkg::*;

  logic access_busy_q;
  logic access;
  logic ram_req;
  logic ram_write;
  logic [MapAddrWidth-1:0] ram_addr;
  logic [MapWordWidth-1:0] ram_rdata;
  logic ram_single;
  logic ram_double;

  // stage reads first, a register access waits for a free clock
  assign access = map_req_i.valid && !access_busy_q && !read_i;
  assign ram_req = read_i || access;
  assign ram_write = access && map_req_i.write;
  assign ram_addr = read_i ? read_index_i : map_req_i.index;

  lmj_ram_sp #(
      .Width(MapWordWidth),
      .Depth(MapWords)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (ram_req),
      .we_i        (ram_write),
      .addr_i      (ram_addr),
      .wdata_i     (map_req_i.data),
      .rdata_o     (ram_rdata),
      .ecc_single_o(ram_single),
      .ecc_double_o(ram_double)
  );

  // read data one clock after the access, error flags one clock later
  logic read_q;
  logic read_data_q;
  logic access_q;
  logic access_data_q;
  logic ram_write_q;
  logic [MapWordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_busy_q <= 1'b0;
      read_q <= 1'b0;
      read_data_q <= 1'b0;
      access_q <= 1'b0;
      access_data_q <= 1'b0;
      ram_write_q <= 1'b0;
      word_q <= '0;
    end else begin
      read_q <= read_i;
      read_data_q <= read_q;
      access_q <= access;
      access_data_q <= access_q;
      ram_write_q <= ram_write;
      if (access) begin
        access_busy_q <= 1'b1;
      end else if (access_data_q) begin
        access_busy_q <= 1'b0;
      end
      // a register write returns no data
      if (read_q || (access_q && !ram_write_q)) begin
        word_q <= ram_rdata;
      end
    end
  end

  assign word_valid_o = read_data_q;
  assign word_o = word_q;
  assign word_double_o = read_data_q && ram_double;

  assign map_rsp_o.done = access_data_q;
  assign map_rsp_o.data = word_q;

  // A register read with an uncorrectable error returns the word as read and has no stripe.
  assign ecc_single_o = ram_single;
  assign ecc_double_o = ram_double && access_data_q;

`ifndef SYNTHESIS
  assert_port_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && map_req_i.valid))
  else $error("bad-pixel map read by the stage while a register access is raised");

  assert_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access_busy_q && !access_data_q |-> map_req_i.valid && $stable(
      map_req_i
  ))
  else $error("bad-pixel map request dropped or changed before done");

  assert_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(map_req_i.valid))
  else $error("bad-pixel map request valid unknown");
`endif

endmodule
