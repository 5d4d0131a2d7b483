module tb_lpddr_client #(
    parameter int unsigned Index = 0,
    parameter int unsigned Seed = 1,
    parameter int unsigned MaxReads = 8,
    parameter int unsigned MaxWrites = 8
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              run_i,
    input  logic              first_i,
    output lmj_pkg::axi_req_t req_o,
    input  lmj_pkg::axi_rsp_t rsp_i,
    output logic              idle_o,
    output int unsigned       reads_done_o,
    output int unsigned       writes_done_o,
    output int unsigned       read_errors_o,
    output int unsigned       write_errors_o,
    output int unsigned       passed_o,
    output int unsigned       failed_o
);

  import lmj_pkg::*;
  import tb_lpddr_pkg::*;

  localparam int unsigned LocalIds = 2 ** (AxiIdWidth - 2);
  localparam int unsigned BlockBytes = 256;
  localparam int unsigned Blocks = 128;
  localparam logic [AxiAddrWidth-1:0] Base = AxiAddrWidth'(32'h0010_0000 * (Index + 1));

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    int unsigned beats;
    int unsigned block;
    bit error;
    beat_t data[$];
    logic [AxiStrbWidth-1:0] strobe[$];
  } burst_t;

  tb_random::generator random = new(Seed);
  beat_t shadow[logic [AxiAddrWidth-1:0]];
  bit busy[Blocks];
  burst_t reads[LocalIds][$];
  burst_t writes[LocalIds][$];
  axi_w_t w_queue[$];
  int unsigned reads_open;
  int unsigned writes_open;
  int unsigned read_beat[LocalIds];
  bit ar_pending;
  bit aw_pending;
  int unsigned beats_granted;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned read_errors;
  int unsigned write_errors;
  int unsigned passed;
  int unsigned failed;

  assign reads_done_o = reads_done;
  assign writes_done_o = writes_done;
  assign read_errors_o = read_errors;
  assign write_errors_o = write_errors;
  assign passed_o = passed;
  assign failed_o = failed;
  assign idle_o = (reads_open == 0) && (writes_open == 0) && !ar_pending && !aw_pending;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $display("client %0d: %s at %0t", Index, what, $time);
    end
  endtask

  function automatic beat_t expected_word(input logic [AxiAddrWidth-1:0] addr);
    if (shadow.exists(addr)) return shadow[addr];
    return fresh_word(addr);
  endfunction

  task automatic clear();
    shadow.delete();
    for (int unsigned block = 0; block < Blocks; block++) busy[block] = 1'b0;
    for (int unsigned id = 0; id < LocalIds; id++) begin
      reads[id].delete();
      writes[id].delete();
      read_beat[id] = 0;
    end
    beats_granted = 0;
    w_queue.delete();
    reads_open   = 0;
    writes_open  = 0;
    ar_pending   = 1'b0;
    aw_pending   = 1'b0;
    read_errors  = 0;
    write_errors = 0;
  endtask

  // a free block, mostly on good pages
  function automatic int pick_block(input bit want_error);
    for (int unsigned attempt = 0; attempt < 16; attempt++) begin
      int unsigned block;
      block = random.below(Blocks);
      if (!busy[block] && bad_page(Base + AxiAddrWidth'(block * BlockBytes)) == want_error) begin
        return int'(block);
      end
    end
    return -1;
  endfunction

  function automatic burst_t new_burst(input int unsigned block);
    burst_t burst;
    int unsigned first_beat;
    first_beat  = random.below(BlockBytes / BeatBytes);
    burst.beats = 1 + random.below(BlockBytes / BeatBytes - first_beat);
    burst.block = block;
    burst.addr  = Base + AxiAddrWidth'(block * BlockBytes + first_beat * BeatBytes);
    burst.error = bad_page(burst.addr);
    return burst;
  endfunction

  function automatic axi_ax_t address_of(input burst_t burst, input int unsigned id);
    axi_ax_t address;
    address = '0;
    address.id = AxiIdWidth'(id);
    address.addr = burst.addr;
    address.len = AxiLenWidth'(burst.beats - 1);
    address.size = AxiSize16;
    address.burst = AxiBurstIncr;
    address.cache = 4'b0011;
    return address;
  endfunction

  // new requests between edges
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      req_o = '0;
      req_o.r_ready = 1'b1;
    end else begin
      req_o.r_ready  = 1'b1;
      req_o.b_ready  = random.chance(75);
      req_o.ar_valid = ar_pending;
      req_o.aw_valid = aw_pending;

      if (!ar_pending && (first_i || (run_i && reads_open < MaxReads && random.chance(30)))) begin
        int block;
        block = pick_block(!first_i && random.chance(6));
        if (block >= 0) begin
          burst_t burst;
          int unsigned id;
          burst = new_burst(block);
          id = random.below(LocalIds);
          busy[block] = 1'b1;
          reads[id].push_back(burst);
          reads_open++;
          req_o.ar = address_of(burst, id);
          req_o.ar_valid = 1'b1;
          ar_pending = 1'b1;
        end
      end

      if (!aw_pending && (first_i || (run_i && writes_open < MaxWrites && random.chance(25)))) begin
        int block;
        block = pick_block(!first_i && random.chance(6));
        if (block >= 0) begin
          burst_t burst;
          int unsigned id;
          burst = new_burst(block);
          id = random.below(LocalIds);
          for (int unsigned beat = 0; beat < burst.beats; beat++) begin
            axi_w_t data;
            data.data = beat_t'({random.next64(), random.next64()});
            data.strb = random.chance(80) ? '1 : AxiStrbWidth'(random.next());
            data.last = (beat + 1 == burst.beats);
            burst.data.push_back(data.data);
            burst.strobe.push_back(data.strb);
            w_queue.push_back(data);
          end
          busy[block] = 1'b1;
          writes[id].push_back(burst);
          writes_open++;
          req_o.aw = address_of(burst, id);
          req_o.aw_valid = 1'b1;
          aw_pending = 1'b1;
        end
      end

      // whole write data is queued before its address goes out
      req_o.w_valid = (w_queue.size() != 0);
      req_o.w = (w_queue.size() != 0) ? w_queue[0] : '0;
    end
  end

  // responses at the edge
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
    end else begin
      if (req_o.ar_valid && rsp_i.ar_ready) ar_pending = 1'b0;

      // the port takes a beat only when it is offered and only for an address it
      // granted at an earlier edge
      if (rsp_i.w_ready) begin
        check(req_o.w_valid, "write beat taken while none was offered");
        check(beats_granted != 0, "write beat taken ahead of its address");
      end
      if (rsp_i.w_ready && beats_granted != 0) beats_granted--;
      if (req_o.aw_valid && rsp_i.aw_ready) begin
        aw_pending = 1'b0;
        beats_granted += int'(req_o.aw.len) + 1;
      end
      if (req_o.w_valid && rsp_i.w_ready) void'(w_queue.pop_front());

      if (rsp_i.r_valid) begin
        int unsigned id;
        id = int'(rsp_i.r.id);
        check(rsp_i.r.id < AxiIdWidth'(LocalIds), "read id with client bits");
        if (reads[id].size() == 0) begin
          check(1'b0, $sformatf("read data for idle id %0d", id));
        end else begin
          burst_t burst;
          logic [AxiAddrWidth-1:0] addr;
          burst = reads[id][0];
          addr  = burst.addr + AxiAddrWidth'(read_beat[id] * BeatBytes);
          check(rsp_i.r.resp == (burst.error ? AxiRespSlvErr : AxiRespOkay), "read response code");
          if (rsp_i.r.resp != AxiRespOkay) read_errors++;
          if (!burst.error) begin
            check(rsp_i.r.data == expected_word(addr), $sformatf(
                  "read %h at %h, expected %h", rsp_i.r.data, addr, expected_word(addr)));
          end
          check(rsp_i.r.last == (read_beat[id] + 1 == burst.beats), "read last out of place");
          read_beat[id]++;
          if (read_beat[id] == burst.beats) begin
            read_beat[id] = 0;
            busy[burst.block] = 1'b0;
            void'(reads[id].pop_front());
            reads_open--;
            reads_done++;
          end
        end
      end

      if (rsp_i.b_valid && req_o.b_ready) begin
        int unsigned id;
        id = int'(rsp_i.b.id);
        if (writes[id].size() == 0) begin
          check(1'b0, $sformatf("write response for idle id %0d", id));
        end else begin
          burst_t burst;
          burst = writes[id].pop_front();
          check(rsp_i.b.resp == (burst.error ? AxiRespSlvErr : AxiRespOkay), "write response code");
          if (rsp_i.b.resp != AxiRespOkay) write_errors++;
          if (!burst.error) begin
            for (int unsigned beat = 0; beat < burst.beats; beat++) begin
              logic [AxiAddrWidth-1:0] addr;
              addr = burst.addr + AxiAddrWidth'(beat * BeatBytes);
              shadow[addr] =
                  apply_strobe(expected_word(addr), burst.data[beat], burst.strobe[beat]);
            end
          end
          busy[burst.block] = 1'b0;
          writes_open--;
          writes_done++;
        end
      end
    end
  end

  initial begin
    req_o = '0;
    passed = 0;
    failed = 0;
    reads_done = 0;
    writes_done = 0;
    clear();
  end

endmodule
