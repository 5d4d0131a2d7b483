module lmj_pkt_reports #(
    parameter  lmj_pkg::cfg_t Cfg   = lmj_pkg::DefaultCfg,
    localparam int unsigned   Lanes = Cfg.num_lanes,
    localparam int unsigned   Slots = Cfg.record_slots
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          flush_i,
    input  logic                                          discard_i,
    input  lmj_pkg::stripe_rec_t [             Slots-1:0] records_i,
    input  logic                 [             Lanes-1:0] done_valid_i,
    output logic                 [             Lanes-1:0] done_ready_o,
    input  lmj_pkg::cube_done_t  [             Lanes-1:0] done_i,
    input  logic                                          read_parity_i,
    input  logic                 [lmj_pkg::CubeWidth-1:0] read_cube_i,
    output logic                                          stored_o,
    input  logic                                          read_i,
    output lmj_pkg::cube_done_t                           report_o,
    output logic                                          empty_o,
    output logic                                          ecc_single_o,
    output logic                                          ecc_double_o
);

  import lmj_pkg::*;

  localparam int unsigned ReportDepth = 2;
  localparam int unsigned ReportCountWidth = $clog2(ReportDepth + 1);
  localparam int unsigned LaneIndexWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned StoreDepth = 2 * (2 ** CubeWidth);
  localparam int unsigned StoreAddrWidth = CubeWidth + 1;

  // the ECC flag sits on top, so the other fields keep their code bit positions
  typedef struct packed {
    logic ecc_error;
    tag_t tag;
    logic [LengthWidth-1:0] stream_bytes;
    logic [PlaneWidth-1:0] top_planes;
    logic slot_overflow;
    logic lpddr_error;
  } stored_report_t;

  // two reports per lane so a lane can move on
  logic [Lanes-1:0] report_valid;
  logic [Lanes-1:0] report_pop;
  cube_done_t report_head[Lanes];
  logic [ReportCountWidth-1:0] report_count[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_report
    lmj_fifo #(
        .T    (cube_done_t),
        .Depth(ReportDepth)
    ) u_report (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (done_valid_i[lane]),
        .in_ready_o (done_ready_o[lane]),
        .in_data_i  (done_i[lane]),
        .out_valid_o(report_valid[lane]),
        .out_ready_i(report_pop[lane] || flush_i),
        .out_data_o (report_head[lane]),
        .count_o    (report_count[lane])
    );
  end

  // one report a clock into the store
  logic [Lanes-1:0] report_grant;
  logic [LaneIndexWidth-1:0] report_grant_index;
  cube_done_t report_granted;

  lmj_rr_arbiter #(
      .Count(Lanes)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (report_valid),
      .enable_i     (!discard_i && !flush_i),
      .grant_o      (report_grant),
      .grant_index_o(report_grant_index)
  );

  assign report_granted = report_head[report_grant_index];

  always_comb begin
    report_pop = report_grant;
    if (discard_i) begin
      report_pop = report_valid;
    end
  end

  // write stage
  logic write_q;
  logic [StoreAddrWidth-1:0] write_addr_q;
  stored_report_t write_data_q;
  logic write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
    end else begin
      write_q <= |report_grant;
      if (|report_grant) begin
        write_addr_q <= {records_i[report_granted.tag].stream_area, report_granted.cube};
        write_data_q <= '{
            tag: report_granted.tag,
            stream_bytes: report_granted.stream_bytes,
            top_planes: report_granted.top_planes,
            slot_overflow: report_granted.slot_overflow,
            lpddr_error: report_granted.lpddr_error,
            ecc_error: report_granted.ecc_error
        };
      end
    end
  end

  assign write = write_q && !discard_i && !flush_i;

  // store and its valid bits
  logic [StoreDepth-1:0] stored_q;
  logic [StoreAddrWidth-1:0] read_addr;
  logic read;
  stored_report_t read_data;
  logic [CubeWidth-1:0] read_cube_q;

  assign read_addr = {read_parity_i, read_cube_i};
  assign read = read_i && !discard_i && !flush_i;
  assign stored_o = stored_q[read_addr];

  lmj_ram_1r1w #(
      .Width($bits(stored_report_t)),
      .Depth(StoreDepth)
  ) u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rd_req_i    (read),
      .rd_addr_i   (read_addr),
      .rdata_o     (read_data),
      .wr_req_i    (write),
      .wr_addr_i   (write_addr_q),
      .wdata_i     (write_data_q),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o)
  );

  // A valid bit rises with its write, so a read of that entry always comes a
  // clock after the write and never meets the macro's same-address collision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else if (flush_i || discard_i) begin
      stored_q <= '0;
    end else begin
      if (write) begin
        stored_q[write_addr_q] <= 1'b1;
      end
      if (read) begin
        stored_q[read_addr] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cube_q <= '0;
    end else if (read) begin
      read_cube_q <= read_cube_i;
    end
  end

  assign report_o = '{
          tag: read_data.tag,
          cube: read_cube_q,
          stream_bytes: read_data.stream_bytes,
          top_planes: read_data.top_planes,
          slot_overflow: read_data.slot_overflow,
          lpddr_error: read_data.lpddr_error,
          ecc_error: read_data.ecc_error
      };

  // empty
  logic lanes_empty;

  always_comb begin
    lanes_empty = 1'b1;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lanes_empty &= (report_count[lane] == '0);
    end
  end

  assign empty_o = lanes_empty && !write_q && (stored_q == '0);

`ifndef SYNTHESIS
  assert_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !stored_q[write_addr_q])
  else
    $error(
        "report for parity %0d cube %0d landed on a stored report",
        write_addr_q[CubeWidth],
        write_addr_q[CubeWidth-1:0]
    );

  assert_read_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> stored_q[read_addr])
  else $error("report store read at an empty entry");

  assert_no_same_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write && read |-> write_addr_q != read_addr)
  else $error("report store written and read at the same entry");
`endif

endmodule
