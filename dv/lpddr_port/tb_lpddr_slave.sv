module tb_lpddr_slave #(
    parameter int unsigned Seed = 7
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  lmj_pkg::axi_req_t req_i,
    output lmj_pkg::axi_rsp_t rsp_o,
    output int unsigned       passed_o,
    output int unsigned       failed_o
);

  import lmj_pkg::*;
  import tb_lpddr_pkg::*;

  localparam int unsigned Ids = 2 ** AxiIdWidth;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [AxiAddrWidth-1:0] addr;
    int unsigned beats;
    longint unsigned ready_at;
    bit error;
  } read_job_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
    longint unsigned ready_at;
  } write_job_t;

  tb_random::generator random = new(Seed);
  beat_t memory[logic [AxiAddrWidth-1:0]];
  read_job_t read_jobs[Ids][$];
  longint unsigned last_ready[Ids];
  axi_ax_t write_addresses[$];
  axi_w_t write_beats[$];
  write_job_t write_jobs[$];
  longint unsigned now;
  bit read_active;
  read_job_t read_current;
  int unsigned read_beat;
  int unsigned passed;
  int unsigned failed;

  assign passed_o = passed;
  assign failed_o = failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $display("slave: %s at %0t", what, $time);
    end
  endtask

  function automatic beat_t read_word(input logic [AxiAddrWidth-1:0] addr);
    if (memory.exists(addr)) return memory[addr];
    return fresh_word(addr);
  endfunction

  task automatic clear();
    memory.delete();
    for (int unsigned id = 0; id < Ids; id++) begin
      read_jobs[id].delete();
      last_ready[id] = 0;
    end
    write_addresses.delete();
    write_beats.delete();
    write_jobs.delete();
    read_active = 1'b0;
  endtask

  // complete writes whose beats are all in
  task automatic retire_writes();
    while (write_addresses.size() != 0
           && write_beats.size() >= int'(write_addresses[0].len) + 1) begin
      axi_ax_t address;
      bit error;
      address = write_addresses.pop_front();
      error   = bad_page(address.addr);
      check(address.burst == AxiBurstIncr && address.size == AxiSize16, "write burst form");
      for (int unsigned beat = 0; beat <= address.len; beat++) begin
        axi_w_t data;
        logic [AxiAddrWidth-1:0] addr;
        data = write_beats.pop_front();
        addr = address.addr + AxiAddrWidth'(beat * BeatBytes);
        check(data.last == (beat == 32'(address.len)), "write last out of place");
        if (!error) memory[addr] = apply_strobe(read_word(addr), data.data, data.strb);
      end
      write_jobs.push_back('{id: address.id, resp: error ? AxiRespSlvErr : AxiRespOkay,
                           ready_at: now + 2 + 64'(random.below(80))});
    end
  endtask

  // handshakes at the edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
      now = 0;
    end else begin
      now++;
      check(req_i.r_ready, "r_ready low");
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        longint unsigned ready_at;
        logic [AxiIdWidth-1:0] id;
        id = req_i.ar.id;
        check(req_i.ar.burst == AxiBurstIncr && req_i.ar.size == AxiSize16, "read burst form");
        ready_at = now + 64'(MinReadLatency) +
            64'(random.below(MaxReadLatency - MinReadLatency + 1));
        if (ready_at <= last_ready[id]) ready_at = last_ready[id] + 1;
        last_ready[id] = ready_at;
        read_jobs[id].push_back('{id: id, addr: req_i.ar.addr, beats: int'(req_i.ar.len) + 1,
                                ready_at: ready_at, error: bad_page(req_i.ar.addr)});
      end
      if (req_i.aw_valid && rsp_o.aw_ready) write_addresses.push_back(req_i.aw);
      if (req_i.w_valid && rsp_o.w_ready) write_beats.push_back(req_i.w);
      retire_writes();
      if (rsp_o.b_valid && req_i.b_ready) void'(write_jobs.pop_front());
      if (rsp_o.r_valid) begin
        read_beat++;
        if (read_beat == read_current.beats) begin
          read_active = 1'b0;
          void'(read_jobs[read_current.id].pop_front());
        end
      end
    end
  end

  // responses between edges
  always @(negedge clk_i) begin
    rsp_o = '0;
    if (rst_ni) begin
      rsp_o.ar_ready = random.chance(90);
      rsp_o.aw_ready = random.chance(75);
      rsp_o.w_ready  = random.chance(75);
      if (write_jobs.size() != 0 && write_jobs[0].ready_at <= now) begin
        rsp_o.b_valid = 1'b1;
        rsp_o.b.id = write_jobs[0].id;
        rsp_o.b.resp = write_jobs[0].resp;
      end

      // whole bursts, oldest ready id first from a random start
      if (!read_active) begin
        int unsigned start;
        start = random.below(Ids);
        for (int unsigned offset = 0; offset < Ids && !read_active; offset++) begin
          int unsigned id;
          id = (start + offset) % Ids;
          if (read_jobs[id].size() != 0 && read_jobs[id][0].ready_at <= now) begin
            read_active = 1'b1;
            read_current = read_jobs[id][0];
            read_beat = 0;
          end
        end
      end
      if (read_active) begin
        logic [AxiAddrWidth-1:0] addr;
        addr = read_current.addr + AxiAddrWidth'(read_beat * BeatBytes);
        rsp_o.r_valid = 1'b1;
        rsp_o.r.id = read_current.id;
        rsp_o.r.data = read_current.error ? '0 : read_word(addr);
        rsp_o.r.resp = read_current.error ? AxiRespSlvErr : AxiRespOkay;
        rsp_o.r.last = (read_beat + 1 == read_current.beats);
      end
    end
  end

  initial begin
    passed = 0;
    failed = 0;
    now = 0;
    read_beat = 0;
    clear();
  end

endmodule
