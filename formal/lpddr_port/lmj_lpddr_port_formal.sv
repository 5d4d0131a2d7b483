module lmj_lpddr_port_formal #(
    parameter int unsigned MaxReads = 2,
    parameter int unsigned MaxWrites = 2,
    localparam int unsigned Clients = 4,
    localparam int unsigned ClientWidth = 2,
    localparam int unsigned LocalIdWidth = lmj_pkg::AxiIdWidth - ClientWidth,
    localparam int unsigned TagWidth = 4,
    localparam int unsigned BeatWidth = 2
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // clients
    input  logic              [            Clients-1:0] ar_new_i,
    input  logic              [       LocalIdWidth-1:0] ar_id_i       [Clients],
    input  logic              [           TagWidth-1:0] ar_tag_i      [Clients],
    input  logic              [          BeatWidth-1:0] ar_len_i      [Clients],
    input  logic              [            Clients-1:0] aw_new_i,
    input  logic              [       LocalIdWidth-1:0] aw_id_i       [Clients],
    input  logic              [           TagWidth-1:0] aw_tag_i      [Clients],
    input  logic              [          BeatWidth-1:0] aw_len_i      [Clients],
    input  logic              [            Clients-1:0] b_ready_i,
    // controller
    input  logic                                        mem_ar_ready_i,
    input  logic                                        mem_aw_ready_i,
    input  logic                                        mem_w_ready_i,
    input  logic                                        mem_r_valid_i,
    input  logic              [lmj_pkg::AxiIdWidth-1:0] mem_r_id_i,
    input  logic              [           TagWidth-1:0] mem_r_tag_i,
    input  logic              [                    1:0] mem_r_resp_i,
    input  logic                                        mem_r_last_i,
    input  logic                                        mem_b_valid_i,
    input  logic              [lmj_pkg::AxiIdWidth-1:0] mem_b_id_i,
    input  logic              [                    1:0] mem_b_resp_i,
    // scoreboard choices
    input  logic                                        pick_ar_i,
    input  logic                                        pick_aw_i,
    input  logic                                        pick_w_i,
    input  logic                                        pick_b_i,
    // observation for the testbench
    output lmj_pkg::axi_req_t                           mem_req_o,
    output logic              [            Clients-1:0] ar_pending_o,
    output logic              [            Clients-1:0] aw_pending_o,
    output logic              [            Clients-1:0] w_pending_o,
    output logic              [                    4:0] checked_o
);

  import lmj_pkg::*;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [LocalIdWidth-1:0] local_id_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [BeatWidth-1:0] beat_t;

  localparam cfg_t PortCfg = '{
      num_lanes: DefaultCfg.num_lanes,
      max_bands: DefaultCfg.max_bands,
      strip_pixels: DefaultCfg.strip_pixels,
      stripe_lines: DefaultCfg.stripe_lines,
      segment_bands: DefaultCfg.segment_bands,
      levels: DefaultCfg.levels,
      ingest_fifo_depth: DefaultCfg.ingest_fifo_depth,
      lpddr_max_reads: MaxReads,
      lpddr_max_writes: MaxWrites,
      record_slots: DefaultCfg.record_slots,
      coef_buffers: DefaultCfg.coef_buffers,
      hull_record_bytes: DefaultCfg.hull_record_bytes,
      max_hull_points: DefaultCfg.max_hull_points,
      engine_id: DefaultCfg.engine_id
  };

  localparam int unsigned CountWidth = 4;

  axi_req_t client_req[Clients];
  axi_rsp_t client_rsp[Clients];
  axi_rsp_t mem_rsp;
  logic read_error;
  logic write_error;

  lmj_lpddr_port #(
      .Cfg  (PortCfg),
      .req_t(axi_req_t),
      .rsp_t(axi_rsp_t)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .client_req_i (client_req),
      .client_rsp_o (client_rsp),
      .mem_req_o    (mem_req_o),
      .mem_rsp_i    (mem_rsp),
      .read_error_o (read_error),
      .write_error_o(write_error)
  );

  // clients keep to the port's rules by construction
  logic [Clients-1:0] ar_pending_q;
  local_id_t ar_id_q[Clients];
  tag_t ar_tag_q[Clients];
  beat_t ar_len_q[Clients];
  logic [Clients-1:0] aw_pending_q;
  logic [Clients-1:0] w_pending_q;
  local_id_t aw_id_q[Clients];
  tag_t aw_tag_q[Clients];
  beat_t aw_len_q[Clients];
  beat_t w_beat_q[Clients];
  logic [Clients-1:0] ar_take;
  logic [Clients-1:0] aw_take;
  logic [Clients-1:0] w_take;
  logic [Clients-1:0] b_take;
  logic [Clients-1:0] r_seen;

  for (genvar client = 0; client < Clients; client++) begin : gen_client
    assign ar_take[client] = client_req[client].ar_valid && client_rsp[client].ar_ready;
    assign aw_take[client] = client_req[client].aw_valid && client_rsp[client].aw_ready;
    assign w_take[client]  = client_req[client].w_valid && client_rsp[client].w_ready;
    assign b_take[client]  = client_rsp[client].b_valid && client_req[client].b_ready;
    assign r_seen[client]  = client_rsp[client].r_valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ar_pending_q[client] <= 1'b0;
        ar_id_q[client] <= '0;
        ar_tag_q[client] <= '0;
        ar_len_q[client] <= '0;
      end else if (!ar_pending_q[client] || ar_take[client]) begin
        ar_pending_q[client] <= ar_new_i[client];
        ar_id_q[client] <= ar_id_i[client];
        ar_tag_q[client] <= ar_tag_i[client];
        ar_len_q[client] <= ar_len_i[client];
      end
    end

    // one write burst per client, whose data is ready before its address
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aw_pending_q[client] <= 1'b0;
        w_pending_q[client] <= 1'b0;
        aw_id_q[client] <= '0;
        aw_tag_q[client] <= '0;
        aw_len_q[client] <= '0;
        w_beat_q[client] <= '0;
      end else begin
        if (!aw_pending_q[client] && !w_pending_q[client]) begin
          aw_pending_q[client] <= aw_new_i[client];
          aw_id_q[client] <= aw_id_i[client];
          aw_tag_q[client] <= aw_tag_i[client];
          aw_len_q[client] <= aw_len_i[client];
        end else if (aw_take[client]) begin
          aw_pending_q[client] <= 1'b0;
          w_pending_q[client]  <= 1'b1;
        end
        if (w_take[client]) begin
          if (w_beat_q[client] == aw_len_q[client]) begin
            w_pending_q[client] <= 1'b0;
            w_beat_q[client] <= '0;
          end else begin
            w_beat_q[client] <= w_beat_q[client] + 1'b1;
          end
        end
      end
    end

    always_comb begin
      client_req[client] = '0;
      client_req[client].ar_valid = ar_pending_q[client];
      client_req[client].ar.id = AxiIdWidth'(ar_id_q[client]);
      client_req[client].ar.addr = {ar_tag_q[client], (AxiAddrWidth - TagWidth)'(0)};
      client_req[client].ar.len = AxiLenWidth'(ar_len_q[client]);
      client_req[client].ar.size = AxiSize16;
      client_req[client].ar.burst = AxiBurstIncr;
      client_req[client].r_ready = 1'b1;
      client_req[client].aw_valid = aw_pending_q[client];
      client_req[client].aw.id = AxiIdWidth'(aw_id_q[client]);
      client_req[client].aw.addr = {aw_tag_q[client], (AxiAddrWidth - TagWidth)'(0)};
      client_req[client].aw.len = AxiLenWidth'(aw_len_q[client]);
      client_req[client].aw.size = AxiSize16;
      client_req[client].aw.burst = AxiBurstIncr;
      client_req[client].w_valid = aw_pending_q[client] || w_pending_q[client];
      client_req[client].w.data = AxiDataWidth'({w_beat_q[client], client_t'(client)});
      client_req[client].w.strb = '1;
      client_req[client].w.last = (w_beat_q[client] == aw_len_q[client]);
      client_req[client].b_ready = b_ready_i[client];
    end
  end

  assign ar_pending_o = ar_pending_q;
  assign aw_pending_o = aw_pending_q;
  assign w_pending_o  = w_pending_q;

  // controller
  always_comb begin
    mem_rsp = '0;
    mem_rsp.ar_ready = mem_ar_ready_i;
    mem_rsp.aw_ready = mem_aw_ready_i;
    mem_rsp.w_ready = mem_w_ready_i;
    mem_rsp.r_valid = mem_r_valid_i;
    mem_rsp.r.id = mem_r_id_i;
    mem_rsp.r.data = AxiDataWidth'(mem_r_tag_i);
    mem_rsp.r.resp = mem_r_resp_i;
    mem_rsp.r.last = mem_r_last_i;
    mem_rsp.b_valid = mem_b_valid_i;
    mem_rsp.b.id = mem_b_id_i;
    mem_rsp.b.resp = mem_b_resp_i;
  end

  // handshakes
  logic client_ar;
  logic client_aw;
  logic client_b;
  client_t ar_client;
  client_t aw_client;
  logic mem_ar;
  logic mem_aw;
  logic mem_w;
  logic mem_w_last;
  logic mem_r_last;
  logic mem_b;

  assign client_ar = (ar_take != '0);
  assign client_aw = (aw_take != '0);
  assign client_b = (b_take != '0);
  assign mem_ar = mem_req_o.ar_valid && mem_ar_ready_i;
  assign mem_aw = mem_req_o.aw_valid && mem_aw_ready_i;
  assign mem_w = mem_req_o.w_valid && mem_w_ready_i;
  assign mem_w_last = mem_w && mem_req_o.w.last;
  assign mem_r_last = mem_r_valid_i && mem_r_last_i;
  assign mem_b = mem_b_valid_i && mem_req_o.b_ready;

  always_comb begin
    ar_client = '0;
    aw_client = '0;
    for (int unsigned client = 0; client < Clients; client++) begin
      if (ar_take[client]) ar_client = client_t'(client);
      if (aw_take[client]) aw_client = client_t'(client);
    end
  end

  // outstanding counts
  logic [CountWidth-1:0] reads_q;
  logic [CountWidth-1:0] writes_q;
  logic [CountWidth-1:0] mem_reads_q;
  logic [CountWidth-1:0] mem_writes_q;
  logic [CountWidth-1:0] ar_queued_q;
  logic [CountWidth-1:0] aw_queued_q;
  logic [CountWidth-1:0] w_bursts_q;
  logic [CountWidth-1:0] b_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
      writes_q <= '0;
      mem_reads_q <= '0;
      mem_writes_q <= '0;
      ar_queued_q <= '0;
      aw_queued_q <= '0;
      w_bursts_q <= '0;
      b_queued_q <= '0;
    end else begin
      reads_q <= reads_q + CountWidth'(client_ar) - CountWidth'(mem_r_last);
      writes_q <= writes_q + CountWidth'(client_aw) - CountWidth'(mem_b);
      mem_reads_q <= mem_reads_q + CountWidth'(mem_ar) - CountWidth'(mem_r_last);
      mem_writes_q <= mem_writes_q + CountWidth'(mem_aw) - CountWidth'(mem_b);
      ar_queued_q <= ar_queued_q + CountWidth'(client_ar) - CountWidth'(mem_ar);
      aw_queued_q <= aw_queued_q + CountWidth'(client_aw) - CountWidth'(mem_aw);
      w_bursts_q <= w_bursts_q + CountWidth'(client_aw) - CountWidth'(mem_w_last);
      b_queued_q <= b_queued_q + CountWidth'(mem_b) - CountWidth'(client_b);
    end
  end

  // read data one clock later
  logic r_seen_q;
  logic [AxiIdWidth-1:0] r_id_q;
  tag_t r_tag_q;
  logic [1:0] r_resp_q;
  logic r_last_q;
  client_t r_client;
  logic [Clients-1:0] r_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_seen_q <= 1'b0;
      r_id_q   <= '0;
      r_tag_q  <= '0;
      r_resp_q <= '0;
      r_last_q <= 1'b0;
    end else begin
      r_seen_q <= mem_r_valid_i;
      r_id_q   <= mem_r_id_i;
      r_tag_q  <= mem_r_tag_i;
      r_resp_q <= mem_r_resp_i;
      r_last_q <= mem_r_last_i;
    end
  end

  assign r_client   = r_id_q[AxiIdWidth-1-:ClientWidth];
  assign r_expected = r_seen_q ? (Clients'(1) << r_client) : '0;

  logic r_payload_ok;
  assign r_payload_ok = !r_seen_q
      || ((client_rsp[r_client].r.id == AxiIdWidth'(r_id_q[LocalIdWidth-1:0]))
          && (client_rsp[r_client].r.data == AxiDataWidth'(r_tag_q))
          && (client_rsp[r_client].r.resp == r_resp_q)
          && (client_rsp[r_client].r.last == r_last_q));

  // one chosen read address
  logic ar_held_q;
  client_t ar_pick_client_q;
  axi_ax_t ar_pick_q;
  logic [CountWidth-1:0] ar_ahead_q;
  logic ar_due;
  logic ar_match;
  axi_ax_t ar_expected;

  assign ar_due = ar_held_q && (ar_ahead_q == '0);
  always_comb begin
    ar_expected = ar_pick_q;
    ar_expected.id = {ar_pick_client_q, ar_pick_q.id[LocalIdWidth-1:0]};
  end
  assign ar_match = (mem_req_o.ar == ar_expected);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_pick_client_q <= '0;
      ar_pick_q <= '0;
      ar_ahead_q <= '0;
    end else if (!ar_held_q) begin
      if (client_ar && pick_ar_i) begin
        ar_held_q <= 1'b1;
        ar_pick_client_q <= ar_client;
        ar_pick_q <= client_req[ar_client].ar;
        ar_ahead_q <= ar_queued_q - CountWidth'(mem_ar);
      end
    end else if (mem_ar) begin
      if (ar_due) begin
        ar_held_q <= 1'b0;
      end else begin
        ar_ahead_q <= ar_ahead_q - 1'b1;
      end
    end
  end

  // one chosen write address
  logic aw_held_q;
  client_t aw_pick_client_q;
  axi_ax_t aw_pick_q;
  logic [CountWidth-1:0] aw_ahead_q;
  logic aw_due;
  logic aw_match;
  axi_ax_t aw_expected;

  assign aw_due = aw_held_q && (aw_ahead_q == '0);
  always_comb begin
    aw_expected = aw_pick_q;
    aw_expected.id = {aw_pick_client_q, aw_pick_q.id[LocalIdWidth-1:0]};
  end
  assign aw_match = (mem_req_o.aw == aw_expected);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_pick_client_q <= '0;
      aw_pick_q <= '0;
      aw_ahead_q <= '0;
    end else if (!aw_held_q) begin
      if (client_aw && pick_aw_i) begin
        aw_held_q <= 1'b1;
        aw_pick_client_q <= aw_client;
        aw_pick_q <= client_req[aw_client].aw;
        aw_ahead_q <= aw_queued_q - CountWidth'(mem_aw);
      end
    end else if (mem_aw) begin
      if (aw_due) begin
        aw_held_q <= 1'b0;
      end else begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end
    end
  end

  // helpers on the address queues, so that the order proofs close
  localparam int unsigned AddressQueueDepth = 2;

  typedef logic [$clog2(AddressQueueDepth+1)-1:0] address_count_t;

  address_count_t ar_queue_count;
  logic ar_queue_read_ptr;
  logic ar_queue_ok;
  logic ar_held_ok;
  address_count_t aw_queue_count;
  logic aw_queue_read_ptr;
  logic aw_queue_ok;
  logic aw_held_ok;

  assign ar_queue_count = u_dut.u_ar_queue.gen_flops.count_q;
  assign ar_queue_read_ptr = u_dut.u_ar_queue.gen_flops.read_ptr_q;

  assign ar_queue_ok = (ar_queued_q == CountWidth'(ar_queue_count))
      && (ar_queue_count <= address_count_t'(AddressQueueDepth))
      && (u_dut.u_ar_queue.gen_flops.write_ptr_q == (ar_queue_read_ptr ^ ar_queue_count[0]));
  assign ar_held_ok = !ar_held_q || ((ar_ahead_q < CountWidth'(ar_queue_count))
      && (u_dut.u_ar_queue.gen_flops.storage_q[ar_queue_read_ptr ^ ar_ahead_q[0]]
      == ar_expected));

  assign aw_queue_count = u_dut.u_aw_queue.gen_flops.count_q;
  assign aw_queue_read_ptr = u_dut.u_aw_queue.gen_flops.read_ptr_q;

  assign aw_queue_ok = (aw_queued_q == CountWidth'(aw_queue_count))
      && (aw_queue_count <= address_count_t'(AddressQueueDepth))
      && (u_dut.u_aw_queue.gen_flops.write_ptr_q == (aw_queue_read_ptr ^ aw_queue_count[0]));
  assign aw_held_ok = !aw_held_q || ((aw_ahead_q < CountWidth'(aw_queue_count))
      && (u_dut.u_aw_queue.gen_flops.storage_q[aw_queue_read_ptr ^ aw_ahead_q[0]]
      == aw_expected));

`ifdef FORMAL
  ar_order_queue :
  assert property (@(posedge clk_i) !rst_ni || ar_queue_ok);

  ar_order_held :
  assert property (@(posedge clk_i) !rst_ni || ar_held_ok);

  aw_order_queue :
  assert property (@(posedge clk_i) !rst_ni || aw_queue_ok);

  aw_order_held :
  assert property (@(posedge clk_i) !rst_ni || aw_held_ok);
`else
  ar_order_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_queue_ok)
  else $error("read address queue out of step with the grants");

  ar_order_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_held_ok)
  else $error("chosen read address not in its queue slot");

  aw_order_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_queue_ok)
  else $error("write address queue out of step with the grants");

  aw_order_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_held_ok)
  else $error("chosen write address not in its queue slot");
`endif

  // one chosen write burst, its beats counted on the controller side
  logic w_held_q;
  client_t w_pick_client_q;
  beat_t w_pick_len_q;
  beat_t w_pick_beat_q;
  logic [CountWidth-1:0] w_ahead_q;
  logic w_due;
  logic w_match;
  beat_t mem_w_beat;
  client_t mem_w_client;

  assign w_due = w_held_q && (w_ahead_q == '0);
  assign {mem_w_beat, mem_w_client} = mem_req_o.w.data[BeatWidth+ClientWidth-1:0];
  assign w_match = (mem_w_client == w_pick_client_q) && (mem_w_beat == w_pick_beat_q)
      && (mem_req_o.w.last == (w_pick_beat_q == w_pick_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_held_q <= 1'b0;
      w_pick_client_q <= '0;
      w_pick_len_q <= '0;
      w_pick_beat_q <= '0;
      w_ahead_q <= '0;
    end else if (!w_held_q) begin
      if (client_aw && pick_w_i) begin
        w_held_q <= 1'b1;
        w_pick_client_q <= aw_client;
        w_pick_len_q <= aw_len_q[aw_client];
        w_pick_beat_q <= '0;
        w_ahead_q <= w_bursts_q - CountWidth'(mem_w_last);
      end
    end else if (mem_w) begin
      if (w_due) begin
        if (mem_req_o.w.last) begin
          w_held_q <= 1'b0;
        end
        w_pick_beat_q <= w_pick_beat_q + 1'b1;
      end else if (mem_req_o.w.last) begin
        w_ahead_q <= w_ahead_q - 1'b1;
      end
    end
  end

  // helpers on the write data path, so that the proofs close
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderPtrWidth = $clog2(OrderDepth);
  localparam int unsigned QueueDepth = 2;

  typedef struct packed {
    beat_t   beat;
    client_t client;
  } beat_tag_t;

  logic [$clog2(OrderDepth+1)-1:0] order_count;
  client_t order_client[OrderDepth];
  logic [AxiLenWidth-1:0] order_len[OrderDepth];
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  beat_tag_t queue_tag[QueueDepth];
  logic [QueueDepth-1:0] queue_last;

  assign order_count = u_dut.u_write_order.gen_flops.count_q;
  assign queue_count = u_dut.u_w_queue.gen_flops.count_q;

  for (genvar position = 0; position < OrderDepth; position++) begin : gen_order_view
    logic [OrderPtrWidth-1:0] slot;

    assign slot = OrderPtrWidth'(u_dut.u_write_order.gen_flops.read_ptr_q + position);
    assign order_client[position] = u_dut.u_write_order.gen_flops.storage_q[slot].client;
    assign order_len[position] = u_dut.u_write_order.gen_flops.storage_q[slot].len;
  end

  for (genvar position = 0; position < QueueDepth; position++) begin : gen_queue_view
    logic slot;

    assign slot = u_dut.u_w_queue.gen_flops.read_ptr_q ^ 1'(position);
    assign queue_tag[position] = beat_tag_t'(u_dut.u_w_queue.gen_flops.storage_q[slot].data);
    assign queue_last[position] = u_dut.u_w_queue.gen_flops.storage_q[slot].last;
  end

  // beats in the data queue run on into the head burst
  logic w_stream_ok;
  beat_tag_t newest_tag;
  logic newest_last;

  assign newest_tag  = (queue_count == 2'd2) ? queue_tag[1] : queue_tag[0];
  assign newest_last = (queue_count == 2'd2) ? queue_last[1] : queue_last[0];

  always_comb begin
    w_stream_ok = 1'b1;
    if ((queue_count == 2'd2) && !queue_last[0]
        && ((queue_tag[1].client != queue_tag[0].client)
            || (queue_tag[1].beat != queue_tag[0].beat + 1'b1))) begin
      w_stream_ok = 1'b0;
    end
    if (queue_count != '0) begin
      if (newest_last) begin
        if (u_dut.beat_q != '0) w_stream_ok = 1'b0;
      end else if ((order_count == '0) || (order_client[0] != newest_tag.client)
                   || (u_dut.beat_q != AxiLenWidth'(newest_tag.beat) + 1'b1)) begin
        w_stream_ok = 1'b0;
      end
    end
  end

  // queue pointers against their counts
  logic w_queues_ok;

  assign w_queues_ok = w_stream_ok && (order_count <= 3'(OrderDepth))
      && (queue_count <= 2'(QueueDepth))
      && (u_dut.u_write_order.gen_flops.write_ptr_q
      == OrderPtrWidth'(u_dut.u_write_order.gen_flops.read_ptr_q + order_count))
      && (u_dut.u_w_queue.gen_flops.write_ptr_q
      == 1'(u_dut.u_w_queue.gen_flops.read_ptr_q + queue_count));

  // each client with open write data sits once in the order queue
  logic [Clients-1:0] in_order;
  logic order_entries_ok;
  logic w_clients_ok;

  always_comb begin
    in_order = '0;
    order_entries_ok = 1'b1;
    for (int unsigned position = 0; position < OrderDepth; position++) begin
      if (position < 32'(order_count)) begin
        if (in_order[order_client[position]]
            || (order_len[position] != AxiLenWidth'(aw_len_q[order_client[position]]))
            || (AxiLenWidth'(w_beat_q[order_client[position]])
                != ((position == 0) ? u_dut.beat_q : '0))) begin
          order_entries_ok = 1'b0;
        end
        in_order[order_client[position]] = 1'b1;
      end
    end
    if ((order_count == '0) && (u_dut.beat_q != '0)) begin
      order_entries_ok = 1'b0;
    end
    for (int unsigned client = 0; client < Clients; client++) begin
      if ((aw_pending_q[client] && w_pending_q[client])
          || (!w_pending_q[client] && (w_beat_q[client] != '0))
          || (w_beat_q[client] > aw_len_q[client])) begin
        order_entries_ok = 1'b0;
      end
    end
  end

  assign w_clients_ok = order_entries_ok && (in_order == w_pending_q);

  // open bursts end in the data queue or wait in the order queue
  logic [CountWidth-1:0] queued_lasts;
  logic w_count_ok;

  assign queued_lasts = CountWidth'((queue_count != '0) && queue_last[0])
      + CountWidth'((queue_count == 2'd2) && queue_last[1]);
  assign w_count_ok = (w_bursts_q == CountWidth'(order_count) + queued_lasts);

  // where the beats of the chosen burst are
  logic w_track_ok;

  always_comb begin
    int unsigned skip;
    logic seen;
    logic complete;
    beat_t expected;
    skip = 32'(w_ahead_q);
    seen = 1'b0;
    complete = 1'b0;
    expected = w_pick_beat_q;
    w_track_ok = 1'b1;
    if (w_held_q) begin
      for (int unsigned position = 0; position < QueueDepth; position++) begin
        if ((position < 32'(queue_count)) && !complete) begin
          if (skip == 0) begin
            if ((queue_tag[position].client != w_pick_client_q)
                || (queue_tag[position].beat != expected)
                || (queue_last[position] != (expected == w_pick_len_q))) begin
              w_track_ok = 1'b0;
            end
            complete = queue_last[position];
            seen = 1'b1;
            expected = expected + 1'b1;
          end else if (queue_last[position]) begin
            skip = skip - 1;
          end
        end
      end
      if (!complete) begin
        if (skip >= 32'(order_count)) begin
          w_track_ok = 1'b0;
        end else begin
          for (int unsigned position = 0; position < OrderDepth; position++) begin
            if (position == skip) begin
              if ((order_client[position] != w_pick_client_q)
                  || (order_len[position] != AxiLenWidth'(w_pick_len_q))
                  || ((position == 0) ? (u_dut.beat_q != AxiLenWidth'(expected))
                                      : (seen || (expected != '0)))) begin
                w_track_ok = 1'b0;
              end
            end
          end
        end
      end
    end
  end

`ifdef FORMAL
  w_burst_queues :
  assert property (@(posedge clk_i) !rst_ni || w_queues_ok);

  w_burst_clients :
  assert property (@(posedge clk_i) !rst_ni || w_clients_ok);

  w_burst_count :
  assert property (@(posedge clk_i) !rst_ni || w_count_ok);

  w_burst_track :
  assert property (@(posedge clk_i) !rst_ni || w_track_ok);
`else
  w_burst_queues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_queues_ok)
  else $error("write queue pointers disagree with their counts");

  w_burst_clients :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_clients_ok)
  else $error("write order queue disagrees with the clients");

  w_burst_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_count_ok)
  else $error("open bursts disagree with the write order and data queues");

  w_burst_track :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_track_ok)
  else $error("chosen burst of client %0d not where its beats belong", w_pick_client_q);
`endif

  // one chosen write response
  logic b_held_q;
  logic [AxiIdWidth-1:0] b_pick_id_q;
  logic [1:0] b_pick_resp_q;
  logic [CountWidth-1:0] b_ahead_q;
  logic b_due;
  client_t b_pick_client;
  logic b_match;

  assign b_due = b_held_q && (b_ahead_q == '0);
  assign b_pick_client = b_pick_id_q[AxiIdWidth-1-:ClientWidth];
  assign b_match = (client_rsp[b_pick_client].b_valid)
      && (client_rsp[b_pick_client].b.id == AxiIdWidth'(b_pick_id_q[LocalIdWidth-1:0]))
      && (client_rsp[b_pick_client].b.resp == b_pick_resp_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_held_q <= 1'b0;
      b_pick_id_q <= '0;
      b_pick_resp_q <= '0;
      b_ahead_q <= '0;
    end else if (!b_held_q) begin
      if (mem_b && pick_b_i) begin
        b_held_q <= 1'b1;
        b_pick_id_q <= mem_b_id_i;
        b_pick_resp_q <= mem_b_resp_i;
        b_ahead_q <= b_queued_q - CountWidth'(client_b);
      end
    end else if (client_b) begin
      if (b_due) begin
        b_held_q <= 1'b0;
      end else begin
        b_ahead_q <= b_ahead_q - 1'b1;
      end
    end
  end

  // controller side payloads while stalled
  logic mem_ar_wait_q;
  logic mem_aw_wait_q;
  logic mem_w_wait_q;
  axi_ax_t mem_ar_q;
  axi_ax_t mem_aw_q;
  axi_w_t mem_w_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_ar_wait_q <= 1'b0;
      mem_aw_wait_q <= 1'b0;
      mem_w_wait_q <= 1'b0;
      mem_ar_q <= '0;
      mem_aw_q <= '0;
      mem_w_q <= '0;
    end else begin
      mem_ar_wait_q <= mem_req_o.ar_valid && !mem_ar_ready_i;
      mem_aw_wait_q <= mem_req_o.aw_valid && !mem_aw_ready_i;
      mem_w_wait_q <= mem_req_o.w_valid && !mem_w_ready_i;
      mem_ar_q <= mem_req_o.ar;
      mem_aw_q <= mem_req_o.aw;
      mem_w_q <= mem_req_o.w;
    end
  end

  logic [Clients-1:0] r_valids;
  logic [Clients-1:0] b_valids;

  for (genvar client = 0; client < Clients; client++) begin : gen_valids
    assign r_valids[client] = client_rsp[client].r_valid;
    assign b_valids[client] = client_rsp[client].b_valid;
  end

  assign checked_o = {
    b_due && client_b, w_due && mem_w_last, aw_due && mem_aw, ar_due && mem_ar, r_seen_q
  };

  // error outputs are checked by the unit testbench
  logic unused_error;
  assign unused_error = read_error ^ write_error ^ (^r_seen);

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

  // the controller completes only bursts it has accepted
  reads_accepted :
  assume property (@(posedge clk_i) !rst_ni || !mem_r_last || (mem_reads_q != '0));

  writes_accepted :
  assume property (@(posedge clk_i) !rst_ni || !mem_b_valid_i || (mem_writes_q != '0));

  r_ready_high :
  assert property (@(posedge clk_i) !rst_ni || mem_req_o.r_ready);

  reads_limit :
  assert property (@(posedge clk_i) !rst_ni || (reads_q <= CountWidth'(MaxReads)));

  writes_limit :
  assert property (@(posedge clk_i) !rst_ni || (writes_q <= CountWidth'(MaxWrites)));

  r_routed :
  assert property (@(posedge clk_i) !rst_ni || (r_valids == r_expected));

  r_payload :
  assert property (@(posedge clk_i) !rst_ni || r_payload_ok);

  ar_order :
  assert property (@(posedge clk_i) !rst_ni || !(ar_due && mem_ar) || ar_match);

  aw_order :
  assert property (@(posedge clk_i) !rst_ni || !(aw_due && mem_aw) || aw_match);

  w_burst :
  assert property (@(posedge clk_i) !rst_ni || !(w_due && mem_w) || w_match);

  b_one_client :
  assert property (@(posedge clk_i) !rst_ni || ((b_valids & (b_valids - 1'b1)) == '0));

  b_routed :
  assert property (@(posedge clk_i) !rst_ni || !b_due || b_match);

  ar_hold :
  assert property (@(posedge clk_i) !rst_ni || !mem_ar_wait_q
                   || (mem_req_o.ar_valid && (mem_req_o.ar == mem_ar_q)));

  aw_hold :
  assert property (@(posedge clk_i) !rst_ni || !mem_aw_wait_q
                   || (mem_req_o.aw_valid && (mem_req_o.aw == mem_aw_q)));

  w_hold :
  assert property (@(posedge clk_i) !rst_ni || !mem_w_wait_q
                   || (mem_req_o.w_valid && (mem_req_o.w == mem_w_q)));
`else
  completes_accepted :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_r_last |-> mem_reads_q != '0) and (mem_b_valid_i |-> mem_writes_q != '0))
  else $error("testbench controller completed a burst it never accepted");

  r_ready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_req_o.r_ready)
  else $error("r_ready low toward the controller");

  reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= CountWidth'(MaxReads))
  else $error("%0d reads outstanding", reads_q);

  writes_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= CountWidth'(MaxWrites))
  else $error("%0d writes outstanding", writes_q);

  r_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valids == r_expected)
  else $error("read beat reached clients %b, expected %b", r_valids, r_expected);

  r_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_seen_q |-> r_payload_ok)
  else $error("read beat changed on its way to client %0d", r_client);

  ar_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_due && mem_ar |-> ar_match)
  else $error("read address out of order or wrong id");

  aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_due && mem_aw |-> aw_match)
  else $error("write address out of order or wrong id");

  w_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_due && mem_w |-> w_match)
  else
    $error(
        "write beat of client %0d beat %0d where client %0d beat %0d was due",
        mem_w_client,
        mem_w_beat,
        w_pick_client_q,
        w_pick_beat_q
    );

  b_one_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(b_valids))
  else $error("write response to clients %b", b_valids);

  b_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_due |-> b_match)
  else $error("write response %0h not at client %0d", b_pick_id_q, b_pick_client);

  ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_ar_wait_q |-> mem_req_o.ar_valid && (mem_req_o.ar == mem_ar_q))
  else $error("read address changed while stalled");

  aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_aw_wait_q |-> mem_req_o.aw_valid && (mem_req_o.aw == mem_aw_q))
  else $error("write address changed while stalled");

  w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_w_wait_q |-> mem_req_o.w_valid && (mem_req_o.w == mem_w_q))
  else $error("write data changed while stalled");
`endif

endmodule
