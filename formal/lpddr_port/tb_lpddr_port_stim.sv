module tb_lpddr_port_stim #(
    parameter int unsigned MaxReads = 2,
    parameter int unsigned MaxWrites = 2,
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

  localparam int unsigned Clients = 4;
  localparam int unsigned LocalIdWidth = 2;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned BeatWidth = 2;
  localparam int unsigned Checks = 5;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int unsigned beats;
  } read_t;

  logic [Clients-1:0] ar_new;
  logic [LocalIdWidth-1:0] ar_id[Clients];
  logic [TagWidth-1:0] ar_tag[Clients];
  logic [BeatWidth-1:0] ar_len[Clients];
  logic [Clients-1:0] aw_new;
  logic [LocalIdWidth-1:0] aw_id[Clients];
  logic [TagWidth-1:0] aw_tag[Clients];
  logic [BeatWidth-1:0] aw_len[Clients];
  logic [Clients-1:0] b_ready;
  logic mem_ar_ready;
  logic mem_aw_ready;
  logic mem_w_ready;
  logic mem_r_valid;
  logic [AxiIdWidth-1:0] mem_r_id;
  logic [TagWidth-1:0] mem_r_tag;
  logic [1:0] mem_r_resp;
  logic mem_r_last;
  logic mem_b_valid;
  logic [AxiIdWidth-1:0] mem_b_id;
  logic [1:0] mem_b_resp;
  logic pick_ar;
  logic pick_aw;
  logic pick_w;
  logic pick_b;
  axi_req_t mem_req;
  logic [Clients-1:0] ar_pending;
  logic [Clients-1:0] aw_pending;
  logic [Clients-1:0] w_pending;
  logic [Checks-1:0] checked;

  lmj_lpddr_port_formal #(
      .MaxReads (MaxReads),
      .MaxWrites(MaxWrites)
  ) u_formal (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ar_new_i      (ar_new),
      .ar_id_i       (ar_id),
      .ar_tag_i      (ar_tag),
      .ar_len_i      (ar_len),
      .aw_new_i      (aw_new),
      .aw_id_i       (aw_id),
      .aw_tag_i      (aw_tag),
      .aw_len_i      (aw_len),
      .b_ready_i     (b_ready),
      .mem_ar_ready_i(mem_ar_ready),
      .mem_aw_ready_i(mem_aw_ready),
      .mem_w_ready_i (mem_w_ready),
      .mem_r_valid_i (mem_r_valid),
      .mem_r_id_i    (mem_r_id),
      .mem_r_tag_i   (mem_r_tag),
      .mem_r_resp_i  (mem_r_resp),
      .mem_r_last_i  (mem_r_last),
      .mem_b_valid_i (mem_b_valid),
      .mem_b_id_i    (mem_b_id),
      .mem_b_resp_i  (mem_b_resp),
      .pick_ar_i     (pick_ar),
      .pick_aw_i     (pick_aw),
      .pick_w_i      (pick_w),
      .pick_b_i      (pick_b),
      .mem_req_o     (mem_req),
      .ar_pending_o  (ar_pending),
      .aw_pending_o  (aw_pending),
      .w_pending_o   (w_pending),
      .checked_o     (checked)
  );

  // controller model: reads answered in order, a write answered after its last beat
  read_t reads[$];
  logic [AxiIdWidth-1:0] writes[$];
  int unsigned write_lasts;
  int unsigned read_beat;
  bit b_taken;
  int unsigned counts[Checks];
  int unsigned full_reads;
  int unsigned full_writes;

  tb_random::generator random = new(Seed);

  initial begin
    write_lasts = 0;
    b_taken = 1'b0;
    full_reads = 0;
    full_writes = 0;
    for (int unsigned check = 0; check < Checks; check++) counts[check] = 0;
  end

  // handshakes seen at the edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      write_lasts = 0;
      b_taken = 1'b0;
    end else begin
      b_taken = mem_b_valid && mem_req.b_ready;
      if (mem_req.ar_valid && mem_ar_ready) begin
        reads.push_back('{id: mem_req.ar.id, beats: int'(mem_req.ar.len) + 1});
      end
      if (mem_r_valid && mem_r_last) begin
        void'(reads.pop_front());
      end
      if (mem_req.aw_valid && mem_aw_ready) begin
        writes.push_back(mem_req.aw.id);
      end
      if (mem_req.w_valid && mem_w_ready && mem_req.w.last) begin
        write_lasts++;
      end
      if (mem_b_valid && mem_req.b_ready) begin
        void'(writes.pop_front());
        write_lasts--;
      end
      for (int unsigned check = 0; check < Checks; check++) begin
        if (checked[check]) counts[check]++;
      end
      if (u_formal.reads_q == 4'(MaxReads)) full_reads++;
      if (u_formal.writes_q == 4'(MaxWrites)) full_writes++;
    end
  end

  initial begin
    int unsigned ready_percent;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    read_beat = 0;
    ar_new = '0;
    aw_new = '0;
    b_ready = '0;
    mem_ar_ready = 1'b0;
    mem_aw_ready = 1'b0;
    mem_w_ready = 1'b0;
    mem_r_valid = 1'b0;
    mem_r_id = '0;
    mem_r_tag = '0;
    mem_r_resp = '0;
    mem_r_last = 1'b0;
    mem_b_valid = 1'b0;
    mem_b_id = '0;
    mem_b_resp = '0;
    pick_ar = 1'b0;
    pick_aw = 1'b0;
    pick_w = 1'b0;
    pick_b = 1'b0;
    for (int unsigned client = 0; client < Clients; client++) begin
      ar_id[client]  = '0;
      ar_tag[client] = '0;
      ar_len[client] = '0;
      aw_id[client]  = '0;
      aw_tag[client] = '0;
      aw_len[client] = '0;
    end
    ready_percent = 75;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 1000 == 0) ready_percent = 20 + random.below(81);
      @(negedge clk_i);
      for (int unsigned client = 0; client < Clients; client++) begin
        ar_new[client]  = random.chance(40);
        ar_id[client]   = LocalIdWidth'(random.next());
        ar_tag[client]  = TagWidth'(random.next());
        ar_len[client]  = BeatWidth'(random.next());
        aw_new[client]  = random.chance(40);
        aw_id[client]   = LocalIdWidth'(random.next());
        aw_tag[client]  = TagWidth'(random.next());
        aw_len[client]  = BeatWidth'(random.next());
        b_ready[client] = random.chance(75);
      end
      mem_ar_ready = random.chance(ready_percent);
      mem_aw_ready = random.chance(ready_percent);
      mem_w_ready = random.chance(ready_percent);
      pick_ar = random.chance(30);
      pick_aw = random.chance(30);
      pick_w = random.chance(30);
      pick_b = random.chance(30);

      // read data of the oldest read, one beat per clock at most
      mem_r_valid = 1'b0;
      mem_r_last = 1'b0;
      if (!rst_ni) begin
        read_beat = 0;
      end else if (reads.size() != 0 && random.chance(ready_percent)) begin
        mem_r_valid = 1'b1;
        mem_r_id = reads[0].id;
        mem_r_tag = TagWidth'(random.next());
        mem_r_resp = random.chance(10) ? AxiRespSlvErr : AxiRespOkay;
        read_beat++;
        mem_r_last = (read_beat == reads[0].beats);
        if (mem_r_last) read_beat = 0;
      end

      // a response is held until the port takes it
      if (!rst_ni) begin
        mem_b_valid = 1'b0;
      end else if (!mem_b_valid || b_taken) begin
        mem_b_valid = 1'b0;
        if (writes.size() != 0 && write_lasts != 0 && random.chance(ready_percent)) begin
          mem_b_valid = 1'b1;
          mem_b_id = writes[0];
          mem_b_resp = random.chance(10) ? AxiRespSlvErr : AxiRespOkay;
        end
      end
    end

    passed_o = 0;
    for (int unsigned check = 0; check < Checks; check++) begin
      passed_o += counts[check];
      if (counts[check] == 0) begin
        $display("lpddr port: check %0d never ran", check);
        failed_o++;
      end
    end
    if (full_reads == 0 || full_writes == 0) begin
      $display("lpddr port: limits never reached (%0d, %0d)", full_reads, full_writes);
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
