module lmj_lpddr_port #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type req_t = lmj_pkg::axi_req_t,
    parameter type rsp_t = lmj_pkg::axi_rsp_t,
    localparam int unsigned Clients = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  req_t client_req_i [Clients],
    output rsp_t client_rsp_o [Clients],
    output req_t mem_req_o,
    input  rsp_t mem_rsp_i,
    output logic read_error_o,
    output logic write_error_o
);

  import lmj_pkg::*;

  localparam int unsigned ClientWidth = 2;
  localparam int unsigned LocalIdWidth = AxiIdWidth - ClientWidth;
  localparam int unsigned MaxReads = Cfg.lpddr_max_reads;
  localparam int unsigned MaxWrites = Cfg.lpddr_max_writes;
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);
  localparam int unsigned WriteCountWidth = $clog2(MaxWrites + 1);
  localparam int unsigned RequestQueueDepth = 2;
  localparam int unsigned WriteOrderDepth = 4;

  typedef logic [ClientWidth-1:0] client_t;

  typedef struct packed {
    client_t client;
    logic [AxiLenWidth-1:0] len;
  } write_order_t;

  // client channels flattened
  logic [Clients-1:0] ar_valid;
  logic [Clients-1:0] aw_valid;
  axi_ax_t client_ar[Clients];
  axi_ax_t client_aw[Clients];
  axi_w_t client_w[Clients];
  logic [Clients-1:0] client_w_valid;
  logic [Clients-1:0] client_b_ready;

  for (genvar client = 0; client < Clients; client++) begin : gen_client_in
    assign ar_valid[client] = client_req_i[client].ar_valid;
    assign aw_valid[client] = client_req_i[client].aw_valid;
    assign client_ar[client] = client_req_i[client].ar;
    assign client_aw[client] = client_req_i[client].aw;
    assign client_w[client] = client_req_i[client].w;
    assign client_w_valid[client] = client_req_i[client].w_valid;
    assign client_b_ready[client] = client_req_i[client].b_ready;
  end

  // read address arbitration
  logic [ReadCountWidth-1:0] reads_q;
  logic ar_queue_ready;
  logic ar_enable;
  logic [Clients-1:0] ar_grant;
  client_t ar_client;
  axi_ax_t ar_granted;
  logic ar_push;
  logic read_done;

  assign ar_enable = ar_queue_ready && (reads_q < ReadCountWidth'(MaxReads));

  lmj_rr_arbiter #(
      .Count(Clients)
  ) u_ar_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ar_valid),
      .enable_i     (ar_enable),
      .grant_o      (ar_grant),
      .grant_index_o(ar_client)
  );

  assign ar_push = |ar_grant;

  always_comb begin
    ar_granted = client_ar[ar_client];
    ar_granted.id = {ar_client, client_ar[ar_client].id[LocalIdWidth-1:0]};
  end

  lmj_fifo #(
      .T    (axi_ax_t),
      .Depth(RequestQueueDepth)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_push),
      .in_ready_o (ar_queue_ready),
      .in_data_i  (ar_granted),
      .out_valid_o(mem_req_o.ar_valid),
      .out_ready_i(mem_rsp_i.ar_ready),
      .out_data_o (mem_req_o.ar),
      .count_o    ()
  );

  // read bursts in flight
  assign read_done = mem_rsp_i.r_valid && mem_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + ReadCountWidth'(ar_push) - ReadCountWidth'(read_done);
    end
  end

  // read data, always accepted
  logic r_valid_q;
  axi_r_t r_q;
  client_t r_client_q;

  assign mem_req_o.r_ready = 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= mem_rsp_i.r_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rsp_i.r_valid) begin
      r_q <= mem_rsp_i.r;
      r_q.id <= {{ClientWidth{1'b0}}, mem_rsp_i.r.id[LocalIdWidth-1:0]};
      r_client_q <= mem_rsp_i.r.id[AxiIdWidth-1-:ClientWidth];
    end
  end

  assign read_error_o = r_valid_q && r_q.resp[1];

  // write address arbitration
  logic [WriteCountWidth-1:0] writes_q;
  logic aw_queue_ready;
  logic order_ready;
  logic aw_enable;
  logic [Clients-1:0] aw_grant;
  client_t aw_client;
  axi_ax_t aw_granted;
  logic aw_push;
  write_order_t order_in;
  logic b_accept;

  assign aw_enable = aw_queue_ready && order_ready && (writes_q < WriteCountWidth'(MaxWrites));

  lmj_rr_arbiter #(
      .Count(Clients)
  ) u_aw_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (aw_valid),
      .enable_i     (aw_enable),
      .grant_o      (aw_grant),
      .grant_index_o(aw_client)
  );

  assign aw_push = |aw_grant;

  always_comb begin
    aw_granted = client_aw[aw_client];
    aw_granted.id = {aw_client, client_aw[aw_client].id[LocalIdWidth-1:0]};
  end

  lmj_fifo #(
      .T    (axi_ax_t),
      .Depth(RequestQueueDepth)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (aw_queue_ready),
      .in_data_i  (aw_granted),
      .out_valid_o(mem_req_o.aw_valid),
      .out_ready_i(mem_rsp_i.aw_ready),
      .out_data_o (mem_req_o.aw),
      .count_o    ()
  );

  // write data follows the address order
  write_order_t order_head;
  logic order_valid;
  logic order_pop;
  logic [AxiLenWidth-1:0] beat_q;
  logic w_queue_ready;
  logic w_push;
  logic [Clients-1:0] w_ready;

  assign order_in = '{client: aw_client, len: client_aw[aw_client].len};

  lmj_fifo #(
      .T    (write_order_t),
      .Depth(WriteOrderDepth)
  ) u_write_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    ()
  );

  // clients hold the whole burst before the address, so beats need no wait
  assign w_push = order_valid && w_queue_ready;
  assign order_pop = w_push && (beat_q == order_head.len);

  always_comb begin
    w_ready = '0;
    w_ready[order_head.client] = w_push;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (order_pop) begin
      beat_q <= '0;
    end else if (w_push) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  lmj_fifo #(
      .T    (axi_w_t),
      .Depth(RequestQueueDepth)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_push),
      .in_ready_o (w_queue_ready),
      .in_data_i  (client_w[order_head.client]),
      .out_valid_o(mem_req_o.w_valid),
      .out_ready_i(mem_rsp_i.w_ready),
      .out_data_o (mem_req_o.w),
      .count_o    ()
  );

  // write responses
  logic b_queue_ready;
  logic b_valid;
  axi_b_t b_head;
  client_t b_client;
  logic b_pop;
  axi_b_t b_client_data;
  logic write_error_q;

  assign mem_req_o.b_ready = b_queue_ready;
  assign b_accept = mem_rsp_i.b_valid && b_queue_ready;

  lmj_fifo #(
      .T    (axi_b_t),
      .Depth(RequestQueueDepth)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mem_rsp_i.b_valid),
      .in_ready_o (b_queue_ready),
      .in_data_i  (mem_rsp_i.b),
      .out_valid_o(b_valid),
      .out_ready_i(b_pop),
      .out_data_o (b_head),
      .count_o    ()
  );

  assign b_client = b_head.id[AxiIdWidth-1-:ClientWidth];
  assign b_pop = b_valid && client_b_ready[b_client];

  always_comb begin
    b_client_data = b_head;
    b_client_data.id = {{ClientWidth{1'b0}}, b_head.id[LocalIdWidth-1:0]};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
      write_error_q <= 1'b0;
    end else begin
      writes_q <= writes_q + WriteCountWidth'(aw_push) - WriteCountWidth'(b_accept);
      write_error_q <= b_accept && mem_rsp_i.b.resp[1];
    end
  end

  assign write_error_o = write_error_q;

  // responses to the clients
  always_comb begin
    for (int unsigned client = 0; client < Clients; client++) begin
      client_rsp_o[client] = '0;
      client_rsp_o[client].ar_ready = ar_grant[client];
      client_rsp_o[client].aw_ready = aw_grant[client];
      client_rsp_o[client].w_ready = w_ready[client];
      client_rsp_o[client].r = r_q;
      client_rsp_o[client].r_valid = r_valid_q && (r_client_q == client_t'(client));
      client_rsp_o[client].b = b_client_data;
      client_rsp_o[client].b_valid = b_valid && (b_client == client_t'(client));
    end
  end

  // unused request fields
  logic unused_request;
  always_comb begin
    unused_request = 1'b0;
    for (int unsigned client = 0; client < Clients; client++) begin
      unused_request |= client_req_i[client].r_ready;
    end
  end

`ifndef SYNTHESIS
  // axi rules on the client side
  for (genvar client = 0; client < Clients; client++) begin : gen_client_checks
    lmj_hold_check #(
        .T   (axi_ax_t),
        .Name("client read address")
    ) u_ar_hold (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(ar_valid[client]),
        .ready_i(ar_grant[client]),
        .data_i (client_ar[client])
    );

    lmj_hold_check #(
        .T   (axi_ax_t),
        .Name("client write address")
    ) u_aw_hold (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(aw_valid[client]),
        .ready_i(aw_grant[client]),
        .data_i (client_aw[client])
    );

    lmj_hold_check #(
        .T   (axi_w_t),
        .Name("client write data")
    ) u_w_hold (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(client_w_valid[client]),
        .ready_i(w_ready[client]),
        .data_i (client_w[client])
    );

    assert_ar_4k :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_req_i[client].ar_valid |->
        (32'(client_req_i[client].ar.addr[11:0])
         + ((32'(client_req_i[client].ar.len) + 1) << client_req_i[client].ar.size)) <= 4096)
    else $error("client %0d read burst crosses 4 KB", client);

    assert_aw_4k :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_req_i[client].aw_valid |->
        (32'(client_req_i[client].aw.addr[11:0])
         + ((32'(client_req_i[client].aw.len) + 1) << client_req_i[client].aw.size)) <= 4096)
    else $error("client %0d write burst crosses 4 KB", client);

    assert_ar_id :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_req_i[client].ar_valid |->
        client_req_i[client].ar.id[AxiIdWidth-1-:ClientWidth] == '0)
    else $error("client %0d read id uses the client bits", client);

    assert_aw_id :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      client_req_i[client].aw_valid |->
        client_req_i[client].aw.id[AxiIdWidth-1-:ClientWidth] == '0)
    else $error("client %0d write id uses the client bits", client);

    assert_r_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) client_req_i[client].r_ready)
    else $error("client %0d dropped r_ready", client);

    lmj_hold_check #(
        .T   (axi_b_t),
        .Name("client write response")
    ) u_b_hold (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(b_valid && (b_client == client_t'(client))),
        .ready_i(client_b_ready[client]),
        .data_i (b_client_data)
    );
  end

  assert_w_ready_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid |-> client_w_valid[order_head.client])
  else $error("client %0d did not hold its write data", order_head.client);

  assert_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_push |-> client_w[order_head.client].last == (beat_q == order_head.len))
  else $error("client %0d write last does not match the burst length", order_head.client);

  // axi rules on the memory side
  lmj_hold_check #(
      .T   (axi_ax_t),
      .Name("memory read address")
  ) u_mem_ar_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mem_req_o.ar_valid),
      .ready_i(mem_rsp_i.ar_ready),
      .data_i (mem_req_o.ar)
  );

  lmj_hold_check #(
      .T   (axi_ax_t),
      .Name("memory write address")
  ) u_mem_aw_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mem_req_o.aw_valid),
      .ready_i(mem_rsp_i.aw_ready),
      .data_i (mem_req_o.aw)
  );

  lmj_hold_check #(
      .T   (axi_w_t),
      .Name("memory write data")
  ) u_mem_w_hold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mem_req_o.w_valid),
      .ready_i(mem_rsp_i.w_ready),
      .data_i (mem_req_o.w)
  );

  assert_reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q <= ReadCountWidth'(MaxReads))
  else $error("more than %0d reads outstanding", MaxReads);

  assert_writes_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_q <= WriteCountWidth'(MaxWrites))
  else $error("more than %0d writes outstanding", MaxWrites);

  // responses only for ids in flight, passed on in arrival order
  localparam int unsigned Ids = 2 ** AxiIdWidth;

  int unsigned reads_per_id [Ids];
  int unsigned writes_per_id[Ids];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < Ids; id++) begin
        reads_per_id[id]  <= 0;
        writes_per_id[id] <= 0;
      end
    end else begin
      for (int unsigned id = 0; id < Ids; id++) begin
        reads_per_id[id] <= reads_per_id[id]
            + ((mem_req_o.ar_valid && mem_rsp_i.ar_ready && mem_req_o.ar.id == AxiIdWidth'(id)) ? 1 : 0)
            - ((read_done && mem_rsp_i.r.id == AxiIdWidth'(id)) ? 1 : 0);
        writes_per_id[id] <= writes_per_id[id]
            + ((mem_req_o.aw_valid && mem_rsp_i.aw_ready && mem_req_o.aw.id == AxiIdWidth'(id)) ? 1 : 0)
            - ((b_accept && mem_rsp_i.b.id == AxiIdWidth'(id)) ? 1 : 0);
      end
    end
  end

  assert_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_rsp_i.r_valid |-> reads_per_id[mem_rsp_i.r.id] != 0)
  else $error("read data for id %0d with no read in flight", mem_rsp_i.r.id);

  assert_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_rsp_i.b_valid |-> writes_per_id[mem_rsp_i.b.id] != 0)
  else $error("write response for id %0d with no write in flight", mem_rsp_i.b.id);

  assert_r_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_rsp_i.r_valid |=> r_valid_q && (r_client_q == $past(
      mem_rsp_i.r.id[AxiIdWidth-1-:ClientWidth]
  )) && (r_q.data == $past(
      mem_rsp_i.r.data
  )) && (r_q.last == $past(
      mem_rsp_i.r.last
  )))
  else $error("read data not passed on in arrival order");
`endif

endmodule
