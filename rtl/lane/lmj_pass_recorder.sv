module lmj_pass_recorder #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type event_t = lmj_ac_pkg::ac_event_t,
    parameter type beat_t = lmj_ac_pkg::record_beat_t,
    parameter type point_t = lmj_ac_pkg::hull_point_t,
    parameter type hull_t = lmj_pkg::hull_beat_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     start_i,
    input  logic                                     abort_i,
    input  logic          [ lmj_pkg::PlaneWidth-1:0] top_planes_i,
    input  logic                                     load_error_i,
    input  lmj_pkg::tag_t                            tag_i,
    input  logic                                     event_valid_i,
    input  event_t                                   event_i,
    output logic                                     record_valid_o,
    input  logic                                     record_ready_i,
    output beat_t                                    record_o,
    output logic                                     hull_valid_o,
    input  logic                                     hull_ready_i,
    output hull_t                                    hull_o,
    output logic          [lmj_pkg::LengthWidth-1:0] stream_bytes_o,
    output logic                                     slot_overflow_o,
    output logic                                     busy_o,
    output logic                                     ecc_single_o,
    output logic                                     ecc_double_o
);

  import lmj_ac_pkg::*;

  localparam int unsigned Points = Cfg.max_hull_points;
  localparam int unsigned IndexWidth = $clog2(Points + 1);
  localparam int unsigned RamAddrWidth = $clog2(Points);
  localparam int unsigned PointWidth = $bits(point_t);
  localparam int unsigned LengthWidth = lmj_pkg::LengthWidth;
  localparam int unsigned BeatWidth = lmj_pkg::AxiDataWidth;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam logic [IndexWidth-1:0] PointLimit = IndexWidth'(Points);

  typedef enum logic [3:0] {
    RecIdle,
    RecCollect,
    RecRead,
    RecLoad,
    RecCompare,
    RecCheck,
    RecSlope,
    RecSlopeWait,
    RecPopRead,
    RecPopLoad,
    RecPush,
    RecVerify,
    RecHeader,
    RecPoints,
    RecDrain
  } rec_state_e;

  rec_state_e state_q;

  // job
  logic [lmj_pkg::PlaneWidth-1:0] top_planes_q;
  logic load_error_q;
  lmj_pkg::tag_t tag_q;
  logic overflow_q;

  // distortion pipeline
  logic inc_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the distortion fields are consumed one stage earlier
  event_t inc_event_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [DistortionWidth-1:0] increment_q;
  logic [DistortionWidth-1:0] increment_d;
  // The distortion is kept in 16-bit chunks, each with the carry still owed to the next
  // one, because a 64-bit carry chain misses the clock. A new point's chunks are resolved
  // one a clock on the way to its write.
  localparam int unsigned Chunks = 4;
  localparam int unsigned ChunkWidth = DistortionWidth / Chunks;
  localparam int unsigned Stages = Chunks;

  typedef struct packed {
    logic [Chunks-1:0][ChunkWidth-1:0] chunk;
    logic [Chunks-2:0] owed;
    logic carry;
    logic [RamAddrWidth-1:0] addr;
    logic [PassCountWidth-1:0] passes;
    logic [LengthWidth-1:0] length;
  } pending_t;

  logic [Chunks-1:0][ChunkWidth-1:0] chunk_q;
  logic [Chunks-2:0] owed_q;
  logic [Chunks-1:0][ChunkWidth-1:0] chunk_sum;
  logic [Chunks-2:0] owed_sum;
  logic [Stages-1:0] pending_valid_q;
  pending_t pending_q[Stages];
  pending_t pending_next[Stages];
  logic write_busy;
  logic [PassCountWidth-1:0] passes_q;
  logic [PassCountWidth-1:0] passes_sum;
  logic [IndexWidth-1:0] count_q;
  logic [LengthWidth-1:0] stream_bytes_q;
  logic [PassCountWidth-1:0] passes_coded_q;
  logic point_write;

  // hull stack, kept in place at the bottom of the point ram
  logic [IndexWidth-1:0] index_q;
  logic [IndexWidth-1:0] stack_q;
  point_t top_q;
  point_t prev_q;
  point_t next_q;
  point_t rdata_point;
  logic falls_q;
  logic same_length_q;
  logic slope_start;
  logic slope_busy;
  logic slope_done;
  logic slope_remove;

  // entry 0 still holds the start point, which is known and never read
  logic origin_q;
  logic origin_pop;

  // reread of the finished hull, two reads in flight
  logic [IndexWidth-1:0] verify_q;
  logic verify_issue;
  logic [1:0] verify_valid_q;
  logic [IndexWidth-1:0] verify_addr_q[2];

  // point ram port
  logic ram_req;
  logic ram_we;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [PointWidth-1:0] ram_wdata;
  logic [PointWidth-1:0] ram_rdata;
  logic ram_ecc_single;
  logic ram_ecc_double;

  // record output
  logic [IndexWidth-1:0] emit_q;
  logic emit_read_q;
  logic emit_last_q;
  logic emit_origin_q;
  point_t emit_point;
  logic out_push;
  beat_t out_beat;
  logic out_ready;
  logic [OutCountWidth-1:0] out_count;
  logic emit_issue;
  logic header_go;
  beat_t header_beat;
  beat_t point_beat;

  // hull copy for the rate allocator
  logic hull_ready;
  logic [OutCountWidth-1:0] hull_count;
  logic [OutCountWidth-1:0] fill_count;
  hull_t hull_beat;
  logic hull_out_valid;
  logic hull_open_q;
  logic record_dropped_q;

  // An abort drops the record unless the allocator has taken its header, because the
  // allocator holds its input to one lane until the last beat. Such a record is sent whole.
  logic drop;
  assign drop = abort_i && !hull_open_q;

  // weighted distortion of each coded item
  always_comb begin
    logic [DistortionWidth-1:0] weight;
    logic [6:0] shift;
    weight = '0;
    if (event_i.events.subband < lmj_pkg::SubbandWidth'(lmj_tables_pkg::WeightCount)) begin
      weight = DistortionWidth'(lmj_tables_pkg::SubbandWeight[event_i.events.subband]);
    end
    shift = 7'({event_i.events.plane, 1'b1}) + 7'(event_i.events.new_significant &&
                                                  event_i.events.refine_one);
    increment_d = '0;
    if (event_i.events.new_significant || event_i.events.refine_one) begin
      increment_d = weight << shift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_valid_q <= 1'b0;
      inc_event_q <= '0;
      increment_q <= '0;
    end else begin
      inc_valid_q <= event_valid_i && (state_q == RecCollect) && !abort_i;
      if (event_valid_i) begin
        inc_event_q <= event_i;
        increment_q <= increment_d;
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < Chunks; index++) begin
      logic [ChunkWidth:0] total;
      total = {1'b0, chunk_q[index]} + {1'b0, increment_q[index*ChunkWidth+:ChunkWidth]} +
          (ChunkWidth + 1)'((index == 0) ? 1'b0 : owed_q[index-1]);
      chunk_sum[index] = total[ChunkWidth-1:0];
      if (index < Chunks - 1) begin
        owed_sum[index] = total[ChunkWidth];
      end
    end
  end

  assign passes_sum = passes_q + PassCountWidth'(inc_event_q.pass_end);
  assign point_write = inc_valid_q && inc_event_q.pass_end && inc_event_q.recorded &&
      (count_q < PointLimit);

  // a new point is taken as it is, then stage s settles chunk s with the carries owed to it
  always_comb begin
    pending_next[0] = '0;
    pending_next[0].chunk = chunk_sum;
    pending_next[0].owed = owed_sum;
    pending_next[0].addr = RamAddrWidth'(count_q);
    pending_next[0].passes = passes_sum;
    pending_next[0].length = inc_event_q.length;
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      pending_t item;
      logic [ChunkWidth:0] total;
      item = pending_q[stage-1];
      total = {1'b0, item.chunk[stage]} + (ChunkWidth + 1)'(item.owed[stage-1]) +
          (ChunkWidth + 1)'(item.carry);
      item.chunk[stage] = total[ChunkWidth-1:0];
      item.carry = total[ChunkWidth];
      pending_next[stage] = item;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_valid_q <= '0;
      pending_q <= '{default: '0};
    end else begin
      pending_valid_q <= {
        pending_valid_q[Stages-2:0], point_write && (state_q == RecCollect) && !start_i
      } & {Stages{!drop}};
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        pending_q[stage] <= pending_next[stage];
      end
    end
  end

  assign write_busy = |pending_valid_q;

  // state machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RecIdle;
      top_planes_q <= '0;
      load_error_q <= 1'b0;
      tag_q <= '0;
      overflow_q <= 1'b0;
      chunk_q <= '0;
      owed_q <= '0;
      passes_q <= '0;
      count_q <= '0;
      stream_bytes_q <= '0;
      passes_coded_q <= '0;
      index_q <= '0;
      stack_q <= '0;
      top_q <= '0;
      prev_q <= '0;
      next_q <= '0;
      falls_q <= 1'b0;
      same_length_q <= 1'b0;
      emit_q <= '0;
      verify_q <= '0;
      origin_q <= 1'b1;
    end else if (start_i) begin
      state_q <= RecCollect;
      top_planes_q <= top_planes_i;
      load_error_q <= load_error_i;
      tag_q <= tag_i;
      overflow_q <= 1'b0;
      chunk_q <= '0;
      owed_q <= '0;
      passes_q <= '0;
      count_q <= IndexWidth'(1'b1);
      stream_bytes_q <= '0;
      passes_coded_q <= '0;
    end else begin
      unique case (state_q)
        RecCollect: begin
          if (inc_valid_q) begin
            chunk_q  <= chunk_sum;
            owed_q   <= owed_sum;
            passes_q <= passes_sum;
            if (point_write) begin
              count_q <= count_q + 1'b1;
              stream_bytes_q <= inc_event_q.length;
              passes_coded_q <= passes_sum;
            end
            if (inc_event_q.finished) begin
              overflow_q <= inc_event_q.overflow;
              top_q <= '0;
              prev_q <= '0;
              stack_q <= IndexWidth'(1'b1);
              index_q <= IndexWidth'(1'b1);
              verify_q <= IndexWidth'(1'b1);
              origin_q <= 1'b1;
              state_q <= (count_q == IndexWidth'(1'b1)) ? RecHeader : RecRead;
            end
          end
        end
        RecRead: begin
          if (!write_busy) begin
            state_q <= RecLoad;
          end
        end
        RecLoad: begin
          next_q  <= rdata_point;
          state_q <= RecCompare;
        end
        // the 64-bit compare gets a clock of its own, and the hull ends before a point
        // read with an uncorrectable error
        RecCompare: begin
          falls_q <= next_q.distortion <= top_q.distortion;
          same_length_q <= next_q.length == top_q.length;
          state_q <= ram_ecc_double ? RecVerify : RecCheck;
        end
        RecCheck: begin
          if (falls_q) begin
            index_q <= index_q + 1'b1;
            state_q <= (index_q + 1'b1 == count_q) ? RecVerify : RecRead;
          end else if (same_length_q) begin
            top_q   <= prev_q;
            stack_q <= stack_q - 1'b1;
            state_q <= (stack_q > IndexWidth'(2'd2)) ? RecPopRead : RecSlope;
          end else begin
            state_q <= RecSlope;
          end
        end
        // the hull also ends below a stack entry read back with an uncorrectable error
        RecSlope: begin
          if (ram_ecc_double) begin
            if (stack_q == IndexWidth'(2'd2)) begin
              stack_q  <= IndexWidth'(1'b1);
              origin_q <= 1'b1;
            end else begin
              stack_q <= stack_q - IndexWidth'(2'd2);
            end
            state_q <= RecVerify;
          end else begin
            state_q <= (stack_q >= IndexWidth'(2'd2)) ? RecSlopeWait : RecPush;
          end
        end
        RecSlopeWait: begin
          if (slope_done) begin
            if (slope_remove) begin
              top_q   <= prev_q;
              stack_q <= stack_q - 1'b1;
              state_q <= (stack_q > IndexWidth'(2'd2)) ? RecPopRead : RecPush;
            end else begin
              state_q <= RecPush;
            end
          end
        end
        RecPopRead: begin
          state_q <= RecPopLoad;
        end
        RecPopLoad: begin
          prev_q  <= origin_pop ? '0 : rdata_point;
          state_q <= RecSlope;
        end
        // a first point of length 0 takes the start point's place
        RecPush: begin
          if (stack_q == '0) begin
            origin_q <= 1'b0;
            verify_q <= '0;
          end
          prev_q  <= top_q;
          top_q   <= next_q;
          stack_q <= stack_q + 1'b1;
          index_q <= index_q + 1'b1;
          state_q <= (index_q + 1'b1 == count_q) ? RecVerify : RecRead;
        end
        // every stored entry is read once more before the header commits to the point
        // count, and the hull ends before the first one that fails
        RecVerify: begin
          if (verify_issue) begin
            verify_q <= verify_q + 1'b1;
          end
          if (verify_valid_q[1] && ram_ecc_double) begin
            if (verify_addr_q[1] == '0) begin
              stack_q  <= IndexWidth'(1'b1);
              origin_q <= 1'b1;
            end else begin
              stack_q <= verify_addr_q[1];
            end
            state_q <= RecHeader;
          end else if (!verify_issue && verify_valid_q == '0) begin
            state_q <= RecHeader;
          end
        end
        RecHeader: begin
          if (header_go) begin
            emit_q  <= '0;
            state_q <= RecPoints;
          end
        end
        RecPoints: begin
          if (emit_issue) begin
            emit_q <= emit_q + 1'b1;
            if (emit_q + 1'b1 == stack_q) begin
              state_q <= RecDrain;
            end
          end
        end
        RecDrain: begin
          if (!emit_read_q && out_count == '0 && hull_count == '0) begin
            state_q <= RecIdle;
          end
        end
        RecIdle: begin
          state_q <= state_q;
        end
      endcase
      if (drop) begin
        state_q <= RecIdle;
      end
    end
  end

  // the ram port serves collection, the hull and the record in turn
  assign slope_start = (state_q == RecSlope) && (stack_q >= IndexWidth'(2'd2)) && !ram_ecc_double;
  assign verify_issue = (state_q == RecVerify) && (verify_q < stack_q) &&
      !(verify_valid_q[1] && ram_ecc_double);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_valid_q <= '0;
      verify_addr_q  <= '{default: '0};
    end else if (drop) begin
      verify_valid_q <= '0;
    end else begin
      verify_valid_q <= {verify_valid_q[0], verify_issue};
      verify_addr_q  <= '{verify_q, verify_addr_q[0]};
    end
  end
  // both record fifos take every beat, so the fuller one sets the pace
  assign fill_count = (hull_count > out_count) ? hull_count : out_count;
  assign header_go = out_ready && hull_ready;
  assign emit_issue = (state_q == RecPoints) &&
      ((fill_count + OutCountWidth'(emit_read_q)) < OutCountWidth'(OutDepth));

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    if (pending_valid_q[Stages-1]) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = pending_q[Stages-1].addr;
      ram_wdata = point_t'{
          distortion: pending_q[Stages-1].chunk,
          passes: pending_q[Stages-1].passes,
          length: pending_q[Stages-1].length
      };
    end else if (state_q == RecRead && !write_busy) begin
      ram_req  = 1'b1;
      ram_addr = RamAddrWidth'(index_q);
    end else if (state_q == RecPopRead && !origin_pop) begin
      ram_req  = 1'b1;
      ram_addr = RamAddrWidth'(stack_q - IndexWidth'(2'd2));
    end else if (state_q == RecPush) begin
      ram_req = 1'b1;
      ram_we = 1'b1;
      ram_addr = RamAddrWidth'(stack_q);
      ram_wdata = next_q;
    end else if (verify_issue) begin
      ram_req  = 1'b1;
      ram_addr = RamAddrWidth'(verify_q);
    end else if (emit_issue && !(origin_q && emit_q == '0)) begin
      ram_req  = 1'b1;
      ram_addr = RamAddrWidth'(emit_q);
    end
  end

  lmj_ram_sp #(
      .Width(PointWidth),
      .Depth(Points)
  ) u_point_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (ram_req),
      .we_i        (ram_we),
      .addr_i      (ram_addr),
      .wdata_i     (ram_wdata),
      .rdata_o     (ram_rdata),
      .ecc_single_o(ram_ecc_single),
      .ecc_double_o(ram_ecc_double)
  );

  assign rdata_point = point_t'(ram_rdata);

  assign origin_pop  = origin_q && (stack_q == IndexWidth'(2'd2));
  assign emit_point  = emit_origin_q ? '0 : rdata_point;

  lmj_pass_slope #(
      .Cfg    (Cfg),
      .point_t(point_t)
  ) u_slope (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (slope_start),
      .abort_i (drop),
      .prev_i  (prev_q),
      .top_i   (top_q),
      .next_i  (next_q),
      .busy_o  (slope_busy),
      .done_o  (slope_done),
      .remove_o(slope_remove)
  );

  // record beats
  always_comb begin
    header_beat = '0;
    header_beat.data[31:0] = HullMagic;
    header_beat.data[39:32] = 8'(stack_q);
    header_beat.data[47:40] = 8'(top_planes_q);
    header_beat.data[55:48] = 8'(passes_coded_q);
    header_beat.data[56] = overflow_q;
    header_beat.data[57] = load_error_q;
    header_beat.data[95:64] = stream_bytes_q;
    header_beat.last = 1'b0;
    point_beat = '0;
    point_beat.data[31:0] = emit_point.length;
    point_beat.data[39:32] = 8'(emit_point.passes);
    point_beat.data[BeatWidth-1:64] = emit_point.distortion;
    point_beat.last = emit_last_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_read_q   <= 1'b0;
      emit_last_q   <= 1'b0;
      emit_origin_q <= 1'b0;
    end else if (drop) begin
      emit_read_q   <= 1'b0;
      emit_last_q   <= 1'b0;
      emit_origin_q <= 1'b0;
    end else begin
      emit_read_q   <= emit_issue;
      emit_origin_q <= emit_issue && (emit_q == '0) && origin_q;
      emit_last_q   <= emit_issue && (emit_q + 1'b1 == stack_q);
    end
  end

  assign out_push = ((state_q == RecHeader) && header_go) || emit_read_q;
  assign out_beat = emit_read_q ? point_beat : header_beat;

  always_comb begin
    hull_beat = '0;
    hull_beat.tag = tag_q;
    if (emit_read_q) begin
      hull_beat.last = emit_last_q;
      hull_beat.length = emit_point.length;
      hull_beat.distortion = emit_point.distortion;
    end else begin
      hull_beat.header = 1'b1;
      hull_beat.length = stream_bytes_q;
    end
  end

  lmj_fifo #(
      .T    (hull_t),
      .Depth(OutDepth)
  ) u_hull_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (drop),
      .in_valid_i (out_push),
      .in_ready_o (hull_ready),
      .in_data_i  (hull_beat),
      .out_valid_o(hull_out_valid),
      .out_ready_i(hull_ready_i),
      .out_data_o (hull_o),
      .count_o    (hull_count)
  );

  lmj_fifo #(
      .T    (beat_t),
      .Depth(OutDepth)
  ) u_record_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (abort_i || record_dropped_q),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(record_valid_o),
      .out_ready_i(record_ready_i),
      .out_data_o (record_o),
      .count_o    (out_count)
  );

  // the allocator's side of the record in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hull_open_q <= 1'b0;
      record_dropped_q <= 1'b0;
    end else begin
      if (hull_valid_o && hull_ready_i) begin
        hull_open_q <= !hull_o.last;
      end
      if (start_i) begin
        record_dropped_q <= 1'b0;
      end else if (abort_i) begin
        record_dropped_q <= 1'b1;
      end
    end
  end

  assign hull_valid_o = hull_out_valid && !drop;

  assign stream_bytes_o = stream_bytes_q;
  assign slot_overflow_o = overflow_q;
  assign busy_o = (state_q != RecIdle);
  assign ecc_single_o = ram_ecc_single;
  assign ecc_double_o = ram_ecc_double;

`ifndef SYNTHESIS
  assert_point_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inc_valid_q && inc_event_q.pass_end && inc_event_q.recorded |-> count_q < PointLimit)
  else $error("more recorded pass ends than hull points");

  assert_point_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit_read_q |-> out_ready && hull_ready)
  else $error("record beat pushed into a full fifo");

  assert_stack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q inside {RecRead, RecCompare, RecCheck, RecPush} |-> stack_q <= index_q)
  else $error("hull stack overtook the point being read");

  assert_slope_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != RecSlopeWait |-> !slope_busy)
  else $error("slope compare running outside its wait state");

  assert_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == RecIdle)
  else $error("recorder started before its record was taken");

  assert_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_busy |-> !start_i)
  else $error("point write pending at a cube start");

  // only points read without an uncorrectable error reach the stack
  assert_stack_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == RecPush && stack_q != '0 |->
      next_q.length > top_q.length && next_q.distortion > top_q.distortion)
  else $error("hull point pushed that does not rise");

  // abort
  logic hull_dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hull_dropped_q <= 1'b0;
    end else if (start_i) begin
      hull_dropped_q <= 1'b0;
    end else if (abort_i) begin
      hull_dropped_q <= drop;
    end
  end

  assert_hull_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hull_dropped_q |-> !hull_out_valid)
  else $error("hull beat of a dropped record");

  assert_record_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_dropped_q |-> !record_valid_o)
  else $error("record beat of an aborted cube queued for the writer");

  assert_drop_idles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop |=> state_q == RecIdle && !write_busy && !slope_busy)
  else $error("recorder still working after an abort");

  assert_open_record_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == RecIdle |-> !hull_open_q && hull_count == '0)
  else $error("recorder idle inside a hull record");

  assert_lengths_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    point_write |-> inc_event_q.length >= stream_bytes_q)
  else $error("recorded lengths went down");
`endif

endmodule
