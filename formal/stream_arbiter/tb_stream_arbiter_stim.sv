module tb_stream_arbiter_stim #(
    parameter int unsigned OrderDepth = 4,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  import lmj_pkg::*;

  localparam int unsigned Lanes = DefaultCfg.num_lanes;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned BeatWidth = 2;
  localparam int unsigned Checks = 3;

  logic [Lanes-1:0] aw_new;
  logic [AxiIdWidth-1:0] aw_id[Lanes];
  logic [TagWidth-1:0] aw_tag[Lanes];
  logic [BeatWidth-1:0] aw_len[Lanes];
  logic [Lanes-1:0] w_valid;
  logic [Lanes-1:0] b_ready;
  logic aw_ready;
  logic w_ready;
  logic b_valid;
  logic [AxiIdWidth-1:0] b_id;
  logic [1:0] b_resp;
  logic pick_aw;
  logic pick_w;
  axi_req_t axi_req;
  logic [Lanes-1:0] aw_pending;
  logic [Lanes-1:0] w_pending;
  logic [Checks-1:0] checked;

  lmj_stream_arbiter_formal #(
      .OrderDepth(OrderDepth)
  ) u_formal (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .aw_new_i    (aw_new),
      .aw_id_i     (aw_id),
      .aw_tag_i    (aw_tag),
      .aw_len_i    (aw_len),
      .w_valid_i   (w_valid),
      .b_ready_i   (b_ready),
      .aw_ready_i  (aw_ready),
      .w_ready_i   (w_ready),
      .b_valid_i   (b_valid),
      .b_id_i      (b_id),
      .b_resp_i    (b_resp),
      .pick_aw_i   (pick_aw),
      .pick_w_i    (pick_w),
      .axi_req_o   (axi_req),
      .aw_pending_o(aw_pending),
      .w_pending_o (w_pending),
      .checked_o   (checked)
  );

  // bus model: a write is answered after its last beat, in address order
  logic [AxiIdWidth-1:0] writes[$];
  int unsigned write_lasts;
  bit b_taken;
  int unsigned counts[Checks];
  int unsigned order_full;

  tb_random::generator random = new(Seed);

  initial begin
    write_lasts = 0;
    b_taken = 1'b0;
    order_full = 0;
    for (int unsigned check = 0; check < Checks; check++) counts[check] = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      write_lasts = 0;
      b_taken = 1'b0;
    end else begin
      b_taken = b_valid && axi_req.b_ready;
      if (axi_req.aw_valid && aw_ready) begin
        writes.push_back(axi_req.aw.id);
      end
      if (axi_req.w_valid && w_ready && axi_req.w.last) begin
        write_lasts++;
      end
      if (b_taken) begin
        void'(writes.pop_front());
        write_lasts--;
      end
      for (int unsigned check = 0; check < Checks; check++) begin
        if (checked[check]) counts[check]++;
      end
      if (u_formal.u_dut.order_count == $bits(u_formal.u_dut.order_count)'(OrderDepth)) begin
        order_full++;
      end
    end
  end

  initial begin
    int unsigned ready_percent;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    aw_new = '0;
    w_valid = '0;
    b_ready = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    b_id = '0;
    b_resp = '0;
    pick_aw = 1'b0;
    pick_w = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      aw_id[lane]  = '0;
      aw_tag[lane] = '0;
      aw_len[lane] = '0;
    end
    ready_percent = 75;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 1000 == 0) ready_percent = 20 + random.below(81);
      @(negedge clk_i);
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        aw_new[lane]  = random.chance(50);
        aw_id[lane]   = AxiIdWidth'(random.next());
        aw_tag[lane]  = TagWidth'(random.next());
        aw_len[lane]  = BeatWidth'(random.next());
        w_valid[lane] = random.chance(80);
        b_ready[lane] = random.chance(75);
      end
      aw_ready = random.chance(ready_percent);
      w_ready  = random.chance(ready_percent);
      pick_aw  = random.chance(30);
      pick_w   = random.chance(30);

      // a response is held until the lane takes it
      if (!rst_ni) begin
        b_valid = 1'b0;
      end else if (!b_valid || b_taken) begin
        b_valid = 1'b0;
        if (writes.size() != 0 && write_lasts != 0 && random.chance(ready_percent)) begin
          b_valid = 1'b1;
          b_id = writes[0];
          b_resp = random.chance(10) ? AxiRespSlvErr : AxiRespOkay;
        end
      end
    end

    passed_o = 0;
    for (int unsigned check = 0; check < Checks; check++) begin
      passed_o += counts[check];
      if (counts[check] == 0) begin
        $display("stream arbiter: check %0d never ran", check);
        failed_o++;
      end
    end
    if (order_full == 0) begin
      $display("stream arbiter: burst order queue never full");
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
