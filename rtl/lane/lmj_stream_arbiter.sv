module lmj_stream_arbiter #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t,
    parameter int unsigned OrderDepth = 4,
    localparam int unsigned Lanes = Cfg.num_lanes
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // lanes write only, so their read requests are dropped
    input  axi_req_t lane_req_i[Lanes],
    // verilator lint_on UNUSEDSIGNAL
    output axi_rsp_t lane_rsp_o[Lanes],
    output axi_req_t axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // the read channel is never used
    input  axi_rsp_t axi_rsp_i
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned LaneWidth = (Lanes > 1) ? unsigned'($clog2(Lanes)) : 1;
  localparam int unsigned IdWidth = unsigned'($bits(axi_rsp_i.b.id));
  localparam int unsigned OrderCountWidth = unsigned'($clog2(OrderDepth + 1));

  if (LaneWidth > IdWidth) begin : gen_id_check
    $error("bus id too narrow for the lane number");
  end

  typedef logic [$bits(axi_req_o.aw)-1:0] ax_bits_t;
  typedef logic [LaneWidth-1:0] lane_t;

  // address holding register
  logic aw_valid_q;
  ax_bits_t aw_q;
  lane_t aw_lane_q;
  logic aw_fire;
  logic aw_load;
  logic [Lanes-1:0] aw_request;
  logic [Lanes-1:0] aw_grant;
  lane_t grant_lane;
  // verilator lint_off UNUSEDSIGNAL
  // only the address channel of this copy is kept
  axi_req_t granted_req;
  // verilator lint_on UNUSEDSIGNAL

  // burst order for the write data
  logic order_push;
  logic order_in_ready;
  logic order_valid;
  logic order_pop;
  lane_t order_lane;
  logic [OrderCountWidth-1:0] order_count;
  logic w_fire;

  // response routing
  lane_t b_lane;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_request
    assign aw_request[lane] = lane_req_i[lane].aw_valid;
  end

  assign aw_fire = aw_valid_q && axi_rsp_i.aw_ready;
  assign aw_load = (!aw_valid_q || aw_fire) &&
      ((order_count + OrderCountWidth'(aw_valid_q)) < OrderCountWidth'(OrderDepth));

  lmj_rr_arbiter #(
      .Count(Lanes)
  ) u_aw_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (aw_request),
      .enable_i     (aw_load),
      .grant_o      (aw_grant),
      .grant_index_o(grant_lane)
  );

  // the lane number replaces the lane's own id
  always_comb begin
    granted_req = lane_req_i[grant_lane];
    granted_req.aw.id = IdWidth'(grant_lane);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
      aw_lane_q <= '0;
    end else if (aw_load) begin
      aw_valid_q <= (aw_grant != '0);
      if (aw_grant != '0) begin
        aw_q <= granted_req.aw;
        aw_lane_q <= grant_lane;
      end
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign order_push = aw_fire;

  lmj_fifo #(
      .T    (lane_t),
      .Depth(OrderDepth)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (order_push),
      .in_ready_o (order_in_ready),
      .in_data_i  (aw_lane_q),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_lane),
      .count_o    (order_count)
  );

  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign order_pop = w_fire && axi_req_o.w.last;
  assign b_lane = lane_t'(axi_rsp_i.b.id);

  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = aw_valid_q;
    axi_req_o.aw = aw_q;
    axi_req_o.w_valid = order_valid && lane_req_i[order_lane].w_valid;
    axi_req_o.w = lane_req_i[order_lane].w;
    axi_req_o.b_ready = lane_req_i[b_lane].b_ready;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = 1'b1;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_response
    always_comb begin
      lane_rsp_o[lane] = '0;
      lane_rsp_o[lane].aw_ready = aw_grant[lane];
      lane_rsp_o[lane].w_ready = order_valid && (order_lane == lane_t'(lane)) && axi_rsp_i.w_ready;
      lane_rsp_o[lane].b = axi_rsp_i.b;
      lane_rsp_o[lane].b_valid = axi_rsp_i.b_valid && (b_lane == lane_t'(lane));
      lane_rsp_o[lane].ar_ready = 1'b0;
      lane_rsp_o[lane].r_valid = 1'b0;
    end
  end

`ifndef SYNTHESIS
  assert_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push |-> order_in_ready)
  else $error("burst order queue overrun");

  assert_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q && !axi_rsp_i.aw_ready |=> aw_valid_q && $stable(
      aw_q
  ))
  else $error("aw changed while stalled");

  assert_b_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_rsp_i.b_valid |-> axi_rsp_i.b.id < IdWidth'(Lanes))
  else $error("write response for an unknown lane");

  assert_lane_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> order_valid)
  else $error("write data without an accepted address");

  assert_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(aw_grant))
  else $error("more than one lane granted");
`endif

endmodule
