module tb_axi_mem
  import lmj_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int Memory = MemLpddr,
    parameter bit ReadsAllowed = 1'b1,
    parameter int unsigned MaxReads = 16,
    parameter int unsigned MaxWrites = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  localparam int unsigned MessageLimit = 10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int unsigned address;
    int unsigned beats;
    int unsigned received;
    int token;
    bit error;
    bit complete;
    longint unsigned ready_at;
  } write_burst_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    int unsigned address;
    int unsigned beats;
    bit error;
    longint unsigned ready_at;
  } read_burst_t;

  // knobs, set by the testbench
  int unsigned ready_percent = 75;
  int unsigned ar_ready_percent = 90;
  int unsigned b_percent = 75;
  int unsigned read_latency_min = 40;
  int unsigned read_latency_max = 300;
  int unsigned b_delay_min = 2;
  int unsigned b_delay_max = 81;
  int unsigned write_error_lo = 0;
  int unsigned write_error_hi = 0;
  bit write_error_once = 1'b1;
  // errors are answered with DECERR instead of SLVERR
  bit decode_errors = 1'b0;
  int unsigned read_error_lo = 0;
  int unsigned read_error_hi = 0;
  int unsigned slow_lo = 0;
  int unsigned slow_hi = 0;
  int unsigned slow_delay = 0;
  // Address ready is held low while these are set. The hold is applied after the random draw,
  // so the draws of tests that never hold are unchanged.
  bit ar_hold = 1'b0;
  bit aw_hold = 1'b0;

  // counters read by the testbench
  int unsigned reads_accepted = 0;
  int unsigned writes_accepted = 0;
  int unsigned write_errors_sent = 0;
  int unsigned read_errors_sent = 0;
  int unsigned hazards = 0;
  int unsigned protocol_errors = 0;
  int unsigned slow_responses = 0;
  int unsigned peak_reads = 0;
  int unsigned peak_writes = 0;
  longint unsigned last_write_cycle = 0;

  write_burst_t writes[$];
  read_burst_t reads[$];
  longint unsigned cycle = 0;
  bit read_active = 0;
  int unsigned read_index = 0;
  int unsigned read_beat = 0;
  int unsigned b_index = 0;

  // An internal reset net that starts low has no edge, so the engine's flops behind it keep
  // their initial values until the first clock edge in reset. Checks start after that edge.
  bit armed = 0;
  always @(posedge clk_i) if (!rst_ni) armed <= 1'b1;

  initial rsp_o = '0;

  function automatic int unsigned burst_bytes(input axi_ax_t ax);
    return (int'(ax.len) + 1) << ax.size;
  endfunction

  function automatic bit in_window(input int unsigned address, input int unsigned bytes,
                                   input int unsigned lo, input int unsigned hi);
    return hi > lo && address < hi && lo < address + bytes;
  endfunction

  function automatic int unsigned draw(input int unsigned low, input int unsigned high);
    return low + tb_random(high - low + 1);
  endfunction

  function automatic logic [1:0] error_response();
    return decode_errors ? AxiRespDecErr : AxiRespSlvErr;
  endfunction

  // the oldest burst of an ID goes first
  function automatic bit write_first_of_id(input int unsigned index);
    for (int unsigned other = 0; other < index; other++) begin
      if (writes[other].id == writes[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit read_first_of_id(input int unsigned index);
    for (int unsigned other = 0; other < index; other++) begin
      if (reads[other].id == reads[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned data_burst();
    foreach (writes[index]) begin
      if (!writes[index].complete) return index;
    end
    return writes.size();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes.delete();
      reads.delete();
      tb_mem_reset(Memory);
      read_active = 1'b0;
      read_index = 0;
      read_beat = 0;
      b_index = 0;
      rsp_o <= '0;
    end else if (armed) begin
      axi_rsp_t next;
      int unsigned index;
      cycle++;
      next = rsp_o;

      // write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        write_burst_t burst;
        int unsigned  bytes;
        bytes = burst_bytes(req_i.aw);
        burst.id = req_i.aw.id;
        burst.address = req_i.aw.addr;
        burst.beats = int'(req_i.aw.len) + 1;
        burst.received = 0;
        burst.token = tb_burst_open(Memory, req_i.aw.addr, bytes);
        burst.error = in_window(req_i.aw.addr, bytes, write_error_lo, write_error_hi);
        burst.complete = 1'b0;
        burst.ready_at = 0;
        if (burst.error && write_error_once) write_error_hi = write_error_lo;
        writes.push_back(burst);
        writes_accepted++;
        if (writes.size() > peak_writes) peak_writes = writes.size();
      end

      // write data, in address order of the bursts
      if (req_i.w_valid && rsp_o.w_ready) begin
        index = data_burst();
        if (index < writes.size()) begin
          int unsigned address;
          address = (writes[index].address & ~32'hF) + 16 * writes[index].received;
          if (!writes[index].error) begin
            tb_mem_write(Memory, address, req_i.w.data, req_i.w.strb, writes[index].token);
          end
          writes[index].received++;
          if (req_i.w.last != (writes[index].received == writes[index].beats)) begin
            protocol_errors++;
            if (protocol_errors <= MessageLimit) begin
              $error("%m: w_last %0b on beat %0d of %0d", req_i.w.last, writes[index].received,
                     writes[index].beats);
            end
          end
          if (writes[index].received == writes[index].beats) begin
            int unsigned delay;
            delay = draw(b_delay_min, b_delay_max);
            if (in_window(writes[index].address, 16 * writes[index].beats, slow_lo, slow_hi)) begin
              delay = slow_delay;
              slow_responses++;
            end
            writes[index].complete = 1'b1;
            writes[index].ready_at = cycle + 64'(delay);
            tb_burst_data_done(writes[index].token);
            last_write_cycle = cycle;
          end
        end else begin
          protocol_errors++;
          if (protocol_errors <= MessageLimit) $error("%m: write data without a write address");
        end
      end

      // write response
      if (rsp_o.b_valid && req_i.b_ready) begin
        tb_burst_close(writes[b_index].token);
        if (writes[b_index].error) write_errors_sent++;
        writes.delete(b_index);
        next.b_valid = 1'b0;
      end
      if (!next.b_valid && chance(b_percent)) begin
        foreach (writes[candidate]) begin
          if (writes[candidate].complete && writes[candidate].ready_at <= cycle &&
              write_first_of_id(
                  candidate
              )) begin
            b_index = candidate;
            next.b_valid = 1'b1;
            next.b.id = writes[candidate].id;
            next.b.resp = writes[candidate].error ? error_response() : AxiRespOkay;
            break;
          end
        end
      end

      // read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        read_burst_t burst;
        int unsigned bytes;
        longint unsigned ready;
        bytes = burst_bytes(req_i.ar);
        if (!ReadsAllowed) begin
          protocol_errors++;
          if (protocol_errors <= MessageLimit) begin
            $error("%m: read issued to a write-only memory at %08x", req_i.ar.addr);
          end
        end
        if (tb_read_hazard(Memory, req_i.ar.addr, bytes) != 0) begin
          hazards++;
          if (hazards <= MessageLimit) begin
            $display("%m: read of %08x+%0d before its write response", req_i.ar.addr, bytes);
          end
        end
        ready = cycle + 64'(draw(read_latency_min, read_latency_max));
        foreach (reads[other]) begin
          if (reads[other].id == req_i.ar.id && reads[other].ready_at >= ready) begin
            ready = reads[other].ready_at + 1;
          end
        end
        burst.id = req_i.ar.id;
        burst.address = req_i.ar.addr;
        burst.beats = int'(req_i.ar.len) + 1;
        burst.error = in_window(req_i.ar.addr, bytes, read_error_lo, read_error_hi);
        burst.ready_at = ready;
        reads.push_back(burst);
        reads_accepted++;
        if (reads.size() > peak_reads) peak_reads = reads.size();
      end

      // read data, one burst at a time, rready is always high
      if (rsp_o.r_valid) begin
        read_beat++;
        if (read_beat == reads[read_index].beats) begin
          reads.delete(read_index);
          read_active = 1'b0;
        end
      end
      next.r_valid = 1'b0;
      if (!read_active) begin
        foreach (reads[candidate]) begin
          if (reads[candidate].ready_at <= cycle && read_first_of_id(candidate)) begin
            read_active = 1'b1;
            read_index  = candidate;
            read_beat   = 0;
            break;
          end
        end
      end
      if (read_active) begin
        bit [127:0] data;
        tb_mem_read(Memory, (reads[read_index].address & ~32'hF) + 16 * read_beat, data);
        next.r_valid = 1'b1;
        next.r.id = reads[read_index].id;
        next.r.data = data;
        next.r.resp = reads[read_index].error ? error_response() : AxiRespOkay;
        next.r.last = read_beat + 1 == reads[read_index].beats;
        if (reads[read_index].error) read_errors_sent++;
      end

      // ready signals
      next.aw_ready = writes.size() < MaxWrites && chance(ready_percent) && !aw_hold;
      next.w_ready  = data_burst() < writes.size() && chance(ready_percent);
      next.ar_ready = reads.size() < MaxReads && chance(ar_ready_percent) && !ar_hold;
      rsp_o <= next;
    end
  end

`ifndef SYNTHESIS
  int unsigned assert_failures = 0;

  // protocol rules of the master
  property p_held(logic valid, logic ready, logic [255:0] payload);
    @(posedge clk_i) disable iff (!rst_ni || !armed) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_held :
  assert property (p_held(req_i.aw_valid, rsp_o.aw_ready, 256'(req_i.aw)))
  else begin
    assert_failures++;
    $error("%m: AW changed while waiting");
  end
  a_w_held :
  assert property (p_held(req_i.w_valid, rsp_o.w_ready, 256'(req_i.w)))
  else begin
    assert_failures++;
    $error("%m: W changed while waiting");
  end
  a_ar_held :
  assert property (p_held(req_i.ar_valid, rsp_o.ar_ready, 256'(req_i.ar)))
  else begin
    assert_failures++;
    $error("%m: AR changed while waiting");
  end

  a_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      req_i.aw_valid |-> 32'(req_i.aw.addr[11:0]) + burst_bytes(
      req_i.aw
  ) <= 4096)
  else begin
    assert_failures++;
    $error("%m: write burst at %08x crosses 4 KB", req_i.aw.addr);
  end
  a_ar_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      req_i.ar_valid |-> 32'(req_i.ar.addr[11:0]) + burst_bytes(
      req_i.ar
  ) <= 4096)
  else begin
    assert_failures++;
    $error("%m: read burst at %08x crosses 4 KB", req_i.ar.addr);
  end

  a_aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      req_i.aw_valid |-> req_i.aw.burst == AxiBurstIncr && req_i.aw.size == AxiSize16)
  else begin
    assert_failures++;
    $error("%m: write burst type %0d size %0d", req_i.aw.burst, req_i.aw.size);
  end
  a_ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      req_i.ar_valid |-> req_i.ar.burst == AxiBurstIncr && req_i.ar.size == AxiSize16)
  else begin
    assert_failures++;
    $error("%m: read burst type %0d size %0d", req_i.ar.burst, req_i.ar.size);
  end

  a_r_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed) rsp_o.r_valid |-> req_i.r_ready)
  else begin
    assert_failures++;
    $error("%m: rready low with read data");
  end

  if (!ReadsAllowed) begin : gen_write_only
    a_no_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !armed) !req_i.ar_valid)
    else begin
      assert_failures++;
      $error("%m: read request to a write-only memory");
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) armed && !rst_ni |->
      !req_i.aw_valid && !req_i.w_valid && !req_i.ar_valid && !req_i.b_ready && !req_i.r_ready)
  else begin
    assert_failures++;
    $error("%m: bus active in reset: aw_valid %b w_valid %b ar_valid %b b_ready %b r_ready %b",
           req_i.aw_valid, req_i.w_valid, req_i.ar_valid, req_i.b_ready, req_i.r_ready);
  end
`endif

endmodule
