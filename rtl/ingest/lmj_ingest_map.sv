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

  logic take;
  logic busy_q;
  logic ram_req_q;
  logic ram_write_q;
  logic [MapAddrWidth-1:0] ram_addr_q;
  logic [MapWordWidth-1:0] ram_wdata_q;
  logic [MapWordWidth-1:0] ram_rdata;
  logic ram_single;
  logic ram_double;

  // stage reads first, a register access waits for a free clock
  assign take = map_req_i.valid && !busy_q && !read_i;

  // RAM port, one clock behind the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q   <= 1'b0;
      ram_write_q <= 1'b0;
    end else begin
      ram_req_q   <= read_i || take;
      ram_write_q <= take && map_req_i.write;
    end
  end

  // The map keeps its contents through a reset, and control's request register is cleared by a
  // different branch of the reset tree. Address and data therefore sit in flops without reset,
  // and the reset can only clear the request and write enable, so a write that it cuts can spoil
  // no word but its own.
  always_ff @(posedge clk_i) begin
    if (read_i || take) begin
      ram_addr_q <= read_i ? read_index_i : map_req_i.index;
    end
    if (take) begin
      ram_wdata_q <= map_req_i.data;
    end
  end

  lmj_ram_sp #(
      .Width(MapWordWidth),
      .Depth(MapWords)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (ram_req_q),
      .we_i        (ram_write_q),
      .addr_i      (ram_addr_q),
      .wdata_i     (ram_wdata_q),
      .rdata_o     (ram_rdata),
      .ecc_single_o(ram_single),
      .ecc_double_o(ram_double)
  );

  // read data one clock after the access, error flags one clock later
  logic stage_access_q;
  logic read_q;
  logic read_data_q;
  logic lookup_q;
  logic access_q;
  logic access_data_q;
  logic access_write_q;
  logic [MapWordWidth-1:0] word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      stage_access_q <= 1'b0;
      read_q <= 1'b0;
      read_data_q <= 1'b0;
      lookup_q <= 1'b0;
      access_q <= 1'b0;
      access_data_q <= 1'b0;
      access_write_q <= 1'b0;
      word_q <= '0;
    end else begin
      stage_access_q <= read_i;
      read_q <= stage_access_q;
      read_data_q <= read_q;
      lookup_q <= take;
      access_q <= lookup_q;
      access_data_q <= access_q;
      access_write_q <= ram_write_q;
      if (take) begin
        busy_q <= 1'b1;
      end else if (access_data_q) begin
        busy_q <= 1'b0;
      end
      // a register write returns no data
      if (read_q || (access_q && !access_write_q)) begin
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
    busy_q && !access_data_q |-> map_req_i.valid && $stable(
      map_req_i
  ))
  else $error("bad-pixel map request dropped or changed before done");

  assert_request_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(map_req_i.valid))
  else $error("bad-pixel map request valid unknown");

  assert_write_as_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_write_q |-> ram_req_q && lookup_q && ram_addr_q == map_req_i.index
                 && ram_wdata_q == map_req_i.data)
  else $error("bad-pixel map written at another index or with other data than requested");
`endif

endmodule
