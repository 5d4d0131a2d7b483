module lmj_stream_arbiter_formal #(
    parameter int unsigned OrderDepth = 4,
    localparam int unsigned Lanes = lmj_pkg::DefaultCfg.num_lanes,
    localparam int unsigned LaneWidth = $clog2(Lanes),
    localparam int unsigned TagWidth = 4,
    localparam int unsigned BeatWidth = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // lanes
    input  logic              [              Lanes-1:0] aw_new_i,
    input  logic              [lmj_pkg::AxiIdWidth-1:0] aw_id_i     [Lanes],
    input  logic              [           TagWidth-1:0] aw_tag_i    [Lanes],
    input  logic              [          BeatWidth-1:0] aw_len_i    [Lanes],
    input  logic              [              Lanes-1:0] w_valid_i,
    input  logic              [              Lanes-1:0] b_ready_i,
    // bus
    input  logic                                        aw_ready_i,
    input  logic                                        w_ready_i,
    input  logic                                        b_valid_i,
    input  logic              [lmj_pkg::AxiIdWidth-1:0] b_id_i,
    input  logic              [                    1:0] b_resp_i,
    // scoreboard choices
    input  logic                                        pick_aw_i,
    input  logic                                        pick_w_i,
    // observation for the testbench
    output lmj_pkg::axi_req_t                           axi_req_o,
    output logic              [              Lanes-1:0] aw_pending_o,
    output logic              [              Lanes-1:0] w_pending_o,
    output logic              [                    2:0] checked_o
);

  import lmj_pkg::*;

  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [BeatWidth-1:0] beat_t;

  localparam int unsigned CountWidth = 4;

  axi_req_t lane_req[Lanes];
  axi_rsp_t lane_rsp[Lanes];
  axi_rsp_t axi_rsp;

  lmj_stream_arbiter #(
      .Cfg       (DefaultCfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .OrderDepth(OrderDepth)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .lane_req_i(lane_req),
      .lane_rsp_o(lane_rsp),
      .axi_req_o (axi_req_o),
      .axi_rsp_i (axi_rsp)
  );

  // lanes hold their address and send one burst at a time
  logic [Lanes-1:0] aw_pending_q;
  logic [Lanes-1:0] w_pending_q;
  logic [AxiIdWidth-1:0] aw_id_q[Lanes];
  tag_t aw_tag_q[Lanes];
  beat_t aw_len_q[Lanes];
  beat_t w_beat_q[Lanes];
  logic [Lanes-1:0] aw_take;
  logic [Lanes-1:0] w_take;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    assign aw_take[lane] = lane_req[lane].aw_valid && lane_rsp[lane].aw_ready;
    assign w_take[lane]  = lane_req[lane].w_valid && lane_rsp[lane].w_ready;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_pending_q[lane] <= 1'b0;
        w_pending_q[lane] <= 1'b0;
        aw_id_q[lane] <= '0;
        aw_tag_q[lane] <= '0;
        aw_len_q[lane] <= '0;
        w_beat_q[lane] <= '0;
      end else begin
        if (!aw_pending_q[lane] && !w_pending_q[lane]) begin
          aw_pending_q[lane] <= aw_new_i[lane];
          aw_id_q[lane] <= aw_id_i[lane];
          aw_tag_q[lane] <= aw_tag_i[lane];
          aw_len_q[lane] <= aw_len_i[lane];
        end else if (aw_take[lane]) begin
          aw_pending_q[lane] <= 1'b0;
          w_pending_q[lane]  <= 1'b1;
        end
        if (w_take[lane]) begin
          if (w_beat_q[lane] == aw_len_q[lane]) begin
            w_pending_q[lane] <= 1'b0;
            w_beat_q[lane] <= '0;
          end else begin
            w_beat_q[lane] <= w_beat_q[lane] + 1'b1;
          end
        end
      end
    end

    always_comb begin
      lane_req[lane] = '0;
      lane_req[lane].aw_valid = aw_pending_q[lane];
      lane_req[lane].aw.id = aw_id_q[lane];
      lane_req[lane].aw.addr = {aw_tag_q[lane], (AxiAddrWidth - TagWidth)'(0)};
      lane_req[lane].aw.len = AxiLenWidth'(aw_len_q[lane]);
      lane_req[lane].aw.size = AxiSize16;
      lane_req[lane].aw.burst = AxiBurstIncr;
      lane_req[lane].w_valid = w_pending_q[lane] && w_valid_i[lane];
      lane_req[lane].w.data = AxiDataWidth'({w_beat_q[lane], lane_t'(lane)});
      lane_req[lane].w.strb = '1;
      lane_req[lane].w.last = (w_beat_q[lane] == aw_len_q[lane]);
      lane_req[lane].b_ready = b_ready_i[lane];
    end
  end

  assign aw_pending_o = aw_pending_q;
  assign w_pending_o  = w_pending_q;

  always_comb begin
    axi_rsp = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready = w_ready_i;
    axi_rsp.b_valid = b_valid_i;
    axi_rsp.b.id = b_id_i;
    axi_rsp.b.resp = b_resp_i;
  end

  // handshakes
  logic  lane_aw;
  lane_t aw_lane;
  logic  bus_aw;
  logic  bus_w;
  logic  bus_w_last;

  assign lane_aw = (aw_take != '0);
  assign bus_aw = axi_req_o.aw_valid && aw_ready_i;
  assign bus_w = axi_req_o.w_valid && w_ready_i;
  assign bus_w_last = bus_w && axi_req_o.w.last;

  always_comb begin
    aw_lane = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (aw_take[lane]) aw_lane = lane_t'(lane);
    end
  end

  logic [CountWidth-1:0] aw_queued_q;
  logic [CountWidth-1:0] w_bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queued_q <= '0;
      w_bursts_q  <= '0;
    end else begin
      aw_queued_q <= aw_queued_q + CountWidth'(lane_aw) - CountWidth'(bus_aw);
      w_bursts_q  <= w_bursts_q + CountWidth'(bus_aw) - CountWidth'(bus_w_last);
    end
  end

  // one chosen lane address
  logic aw_held_q;
  axi_ax_t aw_expected_q;
  logic [CountWidth-1:0] aw_ahead_q;
  logic aw_due;
  logic aw_match;

  assign aw_due   = aw_held_q && (aw_ahead_q == '0);
  assign aw_match = (axi_req_o.aw == aw_expected_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_expected_q <= '0;
      aw_ahead_q <= '0;
    end else if (!aw_held_q) begin
      if (lane_aw && pick_aw_i) begin
        aw_held_q <= 1'b1;
        aw_expected_q <= lane_req[aw_lane].aw;
        aw_expected_q.id <= AxiIdWidth'(aw_lane);
        aw_ahead_q <= aw_queued_q - CountWidth'(bus_aw);
      end
    end else if (bus_aw) begin
      if (aw_due) begin
        aw_held_q <= 1'b0;
      end else begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
    end
  end

  // one chosen burst, picked when the bus takes its address
  logic w_held_q;
  lane_t w_pick_lane_q;
  beat_t w_pick_len_q;
  beat_t w_pick_beat_q;
  logic [CountWidth-1:0] w_ahead_q;
  logic w_due;
  logic w_match;
  beat_t bus_w_beat;
  lane_t bus_w_lane;

  assign w_due = w_held_q && (w_ahead_q == '0);
  assign {bus_w_beat, bus_w_lane} = axi_req_o.w.data[BeatWidth+LaneWidth-1:0];
  assign w_match = (bus_w_lane == w_pick_lane_q) && (bus_w_beat == w_pick_beat_q)
      && (axi_req_o.w.last == (w_pick_beat_q == w_pick_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_held_q <= 1'b0;
      w_pick_lane_q <= '0;
      w_pick_len_q <= '0;
      w_pick_beat_q <= '0;
      w_ahead_q <= '0;
    end else if (!w_held_q) begin
      if (bus_aw && pick_w_i) begin
        w_held_q <= 1'b1;
        w_pick_lane_q <= lane_t'(axi_req_o.aw.id);
        w_pick_len_q <= beat_t'(axi_req_o.aw.len);
        w_pick_beat_q <= '0;
        w_ahead_q <= w_bursts_q - CountWidth'(bus_w_last);
      end
    end else if (bus_w) begin
      if (w_due) begin
        if (axi_req_o.w.last) begin
          w_held_q <= 1'b0;
        end
        w_pick_beat_q <= w_pick_beat_q + 1'b1;
      end else if (axi_req_o.w.last) begin
        w_ahead_q <= w_ahead_q - 1'b1;
      end
    end
  end

  // write responses
  logic [Lanes-1:0] b_valids;
  logic [Lanes-1:0] b_expected;
  lane_t b_lane;
  logic b_payload_ok;

  assign b_lane = lane_t'(b_id_i);
  assign b_expected = b_valid_i ? (Lanes'(1) << b_lane) : '0;
  assign b_payload_ok = !b_valid_i || ((lane_rsp[b_lane].b.id == b_id_i)
      && (lane_rsp[b_lane].b.resp == b_resp_i) && (axi_req_o.b_ready == b_ready_i[b_lane]));

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_valids
    assign b_valids[lane] = lane_rsp[lane].b_valid;
  end

  // bus address while stalled
  logic aw_wait_q;
  axi_ax_t aw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= 1'b0;
      aw_q <= '0;
    end else begin
      aw_wait_q <= axi_req_o.aw_valid && !aw_ready_i;
      aw_q <= axi_req_o.aw;
    end
  end

  assign checked_o = {b_valid_i, w_due && bus_w_last, aw_due && bus_aw};

  // helpers on the address register, so that the proof closes quickly
  logic aw_register_ok;
  logic aw_held_ok;

  assign aw_register_ok = (aw_queued_q == CountWidth'(u_dut.aw_valid_q));
  assign aw_held_ok = !aw_held_q || ((aw_ahead_q == '0) && u_dut.aw_valid_q
      && (axi_ax_t'(u_dut.aw_q) == aw_expected_q));

`ifdef FORMAL
  aw_order_queued :
  assert property (@(posedge clk_i) !rst_ni || aw_register_ok);

  aw_order_held :
  assert property (@(posedge clk_i) !rst_ni || aw_held_ok);
`else
  aw_order_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_register_ok)
  else $error("address register out of step with the lane handshakes");

  aw_order_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_held_ok)
  else $error("chosen address not in the address register");
`endif

  // helpers on the burst order queue, so that the burst proofs close
  localparam int unsigned OrderPtrWidth = (OrderDepth > 1) ? $clog2(OrderDepth) : 1;

  typedef logic [OrderPtrWidth-1:0] order_ptr_t;
  typedef logic [OrderPtrWidth:0] order_sum_t;
  typedef logic [$clog2(OrderDepth+1)-1:0] order_count_t;

  order_count_t order_count;
  order_ptr_t order_read_ptr;
  order_sum_t order_write_sum;
  order_ptr_t order_write_ptr;
  lane_t order_lane[OrderDepth];

  assign order_count = u_dut.u_order_fifo.gen_flops.count_q;
  assign order_read_ptr = u_dut.u_order_fifo.gen_flops.read_ptr_q;
  assign order_write_sum = order_sum_t'(order_read_ptr) + order_sum_t'(order_count);
  assign order_write_ptr = (order_write_sum >= order_sum_t'(OrderDepth))
      ? order_ptr_t'(order_write_sum - order_sum_t'(OrderDepth)) : order_ptr_t'(order_write_sum);

  for (genvar position = 0; position < OrderDepth; position++) begin : gen_order_view
    order_sum_t sum;
    order_ptr_t slot;

    assign sum = order_sum_t'(order_read_ptr) + order_sum_t'(position);
    assign slot = (sum >= order_sum_t'(OrderDepth))
        ? order_ptr_t'(sum - order_sum_t'(OrderDepth)) : order_ptr_t'(sum);
    assign order_lane[position] = u_dut.u_order_fifo.gen_flops.storage_q[slot];
  end

  // the order queue holds one entry per open burst
  logic w_queue_ok;

  assign w_queue_ok = (order_count <= order_count_t'(OrderDepth))
      && (u_dut.u_order_fifo.gen_flops.write_ptr_q == order_write_ptr)
      && (w_bursts_q == CountWidth'(order_count));

  // a lane with an open burst sits once in the address register or the order queue
  logic [Lanes-1:0] in_order;
  axi_ax_t register_aw;
  logic w_lanes_ok;

  assign register_aw = axi_ax_t'(u_dut.aw_q);

  always_comb begin
    in_order   = '0;
    w_lanes_ok = 1'b1;
    for (int unsigned position = 0; position < OrderDepth; position++) begin
      if (position < 32'(order_count)) begin
        if (in_order[order_lane[position]] || !w_pending_q[order_lane[position]]
            || aw_pending_q[order_lane[position]]) begin
          w_lanes_ok = 1'b0;
        end
        in_order[order_lane[position]] = 1'b1;
      end
    end
    if (u_dut.aw_valid_q) begin
      if (in_order[u_dut.aw_lane_q] || !w_pending_q[u_dut.aw_lane_q]
          || aw_pending_q[u_dut.aw_lane_q]
          || (register_aw.id != AxiIdWidth'(u_dut.aw_lane_q))
          || (register_aw.len != AxiLenWidth'(aw_len_q[u_dut.aw_lane_q]))) begin
        w_lanes_ok = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if ((w_beat_q[lane] > aw_len_q[lane])
          || ((w_beat_q[lane] != '0)
              && (!w_pending_q[lane] || (order_count == '0) || (order_lane[0] != lane_t'(lane))))) begin
        w_lanes_ok = 1'b0;
      end
    end
  end

  // the chosen burst waits at its place in the order queue
  logic w_track_ok;

  always_comb begin
    w_track_ok = 1'b1;
    if (w_held_q) begin
      if ((w_ahead_q >= CountWidth'(order_count))
          || (w_pick_len_q != aw_len_q[w_pick_lane_q])
          || ((w_ahead_q == '0) ? (w_beat_q[w_pick_lane_q] != w_pick_beat_q)
                                : (w_pick_beat_q != '0))) begin
        w_track_ok = 1'b0;
      end
      for (int unsigned position = 0; position < OrderDepth; position++) begin
        if ((position == 32'(w_ahead_q)) && (order_lane[position] != w_pick_lane_q)) begin
          w_track_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  w_burst_queue :
  assert property (@(posedge clk_i) !rst_ni || w_queue_ok);

  w_burst_lanes :
  assert property (@(posedge clk_i) !rst_ni || w_lanes_ok);

  w_burst_track :
  assert property (@(posedge clk_i) !rst_ni || w_track_ok);
`else
  w_burst_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_queue_ok)
  else $error("burst order queue out of step with the bus handshakes");

  w_burst_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_lanes_ok)
  else $error("address register or order queue disagrees with the lanes");

  w_burst_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_track_ok)
  else $error("chosen burst of lane %0d not at its place in the order queue", w_pick_lane_q);
`endif

`ifdef FORMAL
  // reset in the first step only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  b_known_lane :
  assume property (@(posedge clk_i) !rst_ni || !b_valid_i || (b_id_i < AxiIdWidth'(Lanes)));

  aw_order :
  assert property (@(posedge clk_i) !rst_ni || !(aw_due && bus_aw) || aw_match);

  w_after_aw :
  assert property (@(posedge clk_i) !rst_ni || !bus_w || (w_bursts_q != '0));

  w_burst :
  assert property (@(posedge clk_i) !rst_ni || !(w_due && bus_w) || w_match);

  b_routed :
  assert property (@(posedge clk_i) !rst_ni || (b_valids == b_expected));

  b_payload :
  assert property (@(posedge clk_i) !rst_ni || b_payload_ok);

  aw_hold :
  assert property (@(posedge clk_i) !rst_ni || !aw_wait_q
                   || (axi_req_o.aw_valid && (axi_req_o.aw == aw_q)));
`else
  b_known_lane :
  assume property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> b_id_i < AxiIdWidth'(Lanes))
  else $error("testbench bus answered an unknown lane");

  aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_due && bus_aw |-> aw_match)
  else $error("bus address out of order or with the wrong id");

  w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bus_w |-> w_bursts_q != '0)
  else $error("write data ahead of its address");

  w_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_due && bus_w |-> w_match)
  else
    $error(
        "write beat of lane %0d beat %0d where lane %0d beat %0d was due",
        bus_w_lane,
        bus_w_beat,
        w_pick_lane_q,
        w_pick_beat_q
    );

  b_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valids == b_expected)
  else $error("write response to lanes %b, expected %b", b_valids, b_expected);

  b_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> b_payload_ok)
  else $error("write response to lane %0d changed on its way", b_lane);

  aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_wait_q |-> axi_req_o.aw_valid && (axi_req_o.aw == aw_q))
  else $error("bus address changed while stalled");
`endif

endmodule
