module lmj_stream_writer #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t,
    parameter type token_t = lmj_ac_pkg::ac_token_t,
    parameter type beat_t = lmj_ac_pkg::record_beat_t,
    parameter int unsigned BeatDepth = 32
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 start_i,
    input  logic                                 abort_i,
    input  logic     [lmj_pkg::AxiAddrWidth-1:0] slot_addr_i,
    input  logic     [ lmj_pkg::LengthWidth-1:0] capacity_i,
    input  logic                                 token_valid_i,
    output logic                                 token_ready_o,
    input  token_t                               token_i,
    input  logic                                 record_valid_i,
    output logic                                 record_ready_o,
    input  beat_t                                record_i,
    output axi_req_t                             axi_req_o,
    // verilator lint_off UNUSEDSIGNAL
    // a write-only master ignores the read channel and the response id
    input  axi_rsp_t                             axi_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 done_valid_o,
    input  logic                                 done_ready_i,
    output logic                                 write_error_o,
    output logic                                 busy_o
);

  import lmj_ac_pkg::*;

  localparam int unsigned AddrWidth = lmj_pkg::AxiAddrWidth;
  localparam int unsigned LengthWidth = lmj_pkg::LengthWidth;
  localparam int unsigned DataWidth = lmj_pkg::AxiDataWidth;
  localparam int unsigned StrbWidth = lmj_pkg::AxiStrbWidth;
  localparam int unsigned LaneWidth = $clog2(BeatBytes);
  localparam int unsigned BurstBits = $clog2(BurstBeats);
  localparam int unsigned BurstByteBits = LaneWidth + BurstBits;
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned RecordIndexWidth = 8;
  localparam int unsigned BeatCountWidth = BurstBits + 1;

  if (BeatDepth < 2 * BurstBeats) begin : gen_depth_check
    $error("beat fifo must hold two whole bursts");
  end

  if (Cfg.hull_record_bytes != RecordAreaBytes) begin : gen_cfg_check
    $error("stream area offset differs from the hull record size");
  end

  typedef logic [DataWidth-1:0] data_t;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [BurstBits-1:0] beats_less_one;
    logic [StrbWidth-1:0] last_strb;
  } burst_t;

  typedef enum logic [2:0] {
    WrIdle,
    WrStream,
    WrClose,
    WrRecord,
    WrFinish,
    WrAbort
  } wr_state_e;

  wr_state_e state_q;
  logic [AddrWidth-1:0] slot_q;
  logic [AddrWidth-1:0] stream_base_q;
  logic [LengthWidth-1:0] capacity_q;
  logic write_error_q;

  // token expansion
  logic current_valid_q;
  token_t current_q;
  logic byte_available;
  logic [7:0] byte_value;
  logic byte_fire;
  logic token_finishing;
  logic token_done;

  // byte packing
  logic [LengthWidth-1:0] position_q;
  data_t beat_q;
  data_t beat_merged;
  logic [BeatCountWidth-1:0] burst_beats_q;
  logic [RecordIndexWidth-1:0] record_index_q;
  logic pack_ready;
  logic in_slot;
  logic partial_beat;
  logic [LengthWidth-1:0] last_position;

  // beat and burst queues
  logic beat_push;
  data_t beat_push_data;
  logic beat_in_ready;
  logic beat_out_valid;
  logic beat_pop;
  data_t beat_out;
  logic burst_push;
  burst_t burst_push_data;
  logic burst_in_ready;
  logic burst_out_valid;
  logic burst_pop;
  burst_t burst_out;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  logic [$clog2(4+1)-1:0] burst_count;

  // bus side
  logic in_data_phase_q;
  logic [BurstBits-1:0] beat_index_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic aw_fire;
  logic w_fire;
  logic w_last;
  logic b_fire;
  logic discard;

  // expand one token into its bytes
  assign byte_available = current_valid_q && (current_q.has_byte || current_q.run_count != '0);
  assign byte_value = current_q.has_byte ? current_q.data : (current_q.run_carry ? 8'h00 : RunByte);
  assign byte_fire = byte_available && pack_ready;
  assign token_finishing = current_q.has_byte ? (current_q.run_count == '0) :
      (current_q.run_count == LengthWidth'(1'b1));
  assign token_done = current_valid_q && (!byte_available || (byte_fire && token_finishing));
  assign token_ready_o = (state_q == WrStream) &&
      (!current_valid_q || (token_done && !current_q.last));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_q <= '0;
    end else if (start_i || abort_i) begin
      current_valid_q <= 1'b0;
    end else if (token_ready_o && token_valid_i) begin
      current_valid_q <= 1'b1;
      current_q <= token_i;
    end else if (token_done) begin
      current_valid_q <= 1'b0;
    end else if (byte_fire) begin
      if (current_q.has_byte) begin
        current_q.has_byte <= 1'b0;
      end else begin
        current_q.run_count <= current_q.run_count - 1'b1;
      end
    end
  end

  // pack bytes into beats, dropping everything at or past the slot end
  assign pack_ready = (state_q == WrStream) && beat_in_ready && burst_in_ready;
  assign in_slot = (position_q < capacity_q);
  assign last_position = position_q - 1'b1;
  assign partial_beat = (position_q[LaneWidth-1:0] != '0) && (last_position < capacity_q);

  always_comb begin
    beat_merged = beat_q;
    beat_merged[position_q[LaneWidth-1:0]*8+:8] = byte_value;
  end

  always_comb begin
    beat_push = 1'b0;
    beat_push_data = beat_merged;
    burst_push = 1'b0;
    burst_push_data = '0;
    // nothing is pushed outside a cube, whose state is unknown before the first reset
    if (state_q != WrIdle) begin
      unique case (state_q)
        WrStream: begin
          if (byte_fire && in_slot && (position_q[LaneWidth-1:0] == '1)) begin
            beat_push = 1'b1;
            burst_push = (position_q[BurstByteBits-1:LaneWidth] == '1);
            burst_push_data.addr = stream_base_q + {position_q[AddrWidth-1:BurstByteBits],
                                                    BurstByteBits'(0)};
            burst_push_data.beats_less_one = BurstBits'(burst_beats_q);
            burst_push_data.last_strb = '1;
          end
        end
        WrClose: begin
          beat_push = partial_beat && beat_in_ready && burst_in_ready;
          beat_push_data = beat_q;
          burst_push = (partial_beat || burst_beats_q != '0) && beat_in_ready && burst_in_ready;
          burst_push_data.addr = stream_base_q + {last_position[AddrWidth-1:BurstByteBits],
                                                  BurstByteBits'(0)};
          burst_push_data.beats_less_one = partial_beat ? BurstBits'(burst_beats_q) :
              BurstBits'(burst_beats_q - 1'b1);
          burst_push_data.last_strb = partial_beat ?
              ~(StrbWidth'('1) << position_q[LaneWidth-1:0]) : '1;
        end
        WrRecord: begin
          beat_push = record_valid_i && beat_in_ready && burst_in_ready;
          beat_push_data = record_i.data;
          burst_push = beat_push && (record_i.last || record_index_q[BurstBits-1:0] == '1);
          burst_push_data.addr = slot_q + AddrWidth'({record_index_q[RecordIndexWidth-1:BurstBits],
                                                      BurstByteBits'(0)});
          burst_push_data.beats_less_one = record_index_q[BurstBits-1:0];
          burst_push_data.last_strb = '1;
        end
        WrIdle, WrFinish, WrAbort: begin
          beat_push = 1'b0;
        end
        default: begin
          beat_push = 1'b0;
        end
      endcase
    end
  end

  assign record_ready_o = (state_q == WrRecord) && beat_in_ready && burst_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WrIdle;
      slot_q <= '0;
      stream_base_q <= '0;
      capacity_q <= '0;
      position_q <= '0;
      beat_q <= '0;
      burst_beats_q <= '0;
      record_index_q <= '0;
    end else if (start_i) begin
      state_q <= WrStream;
      slot_q <= slot_addr_i;
      stream_base_q <= slot_addr_i + AddrWidth'(RecordAreaBytes);
      capacity_q <= capacity_i;
      position_q <= '0;
      burst_beats_q <= '0;
      record_index_q <= '0;
    end else begin
      unique case (state_q)
        WrStream: begin
          if (byte_fire) begin
            position_q <= position_q + 1'b1;
            beat_q <= beat_merged;
            if (beat_push) begin
              burst_beats_q <= burst_push ? '0 : burst_beats_q + 1'b1;
            end
          end
          if (token_done && current_q.last) begin
            state_q <= WrClose;
          end
        end
        WrClose: begin
          if (beat_in_ready && burst_in_ready) begin
            burst_beats_q <= '0;
            state_q <= WrRecord;
          end
        end
        WrRecord: begin
          if (beat_push) begin
            record_index_q <= record_index_q + 1'b1;
            if (record_i.last) begin
              state_q <= WrFinish;
            end
          end
        end
        WrFinish: begin
          if (done_valid_o && done_ready_i) begin
            state_q <= WrIdle;
          end
        end
        // the burst already handed on keeps its data, and every write is answered
        WrAbort: begin
          if (!in_data_phase_q && !burst_out_valid && !beat_out_valid && outstanding_q == '0) begin
            state_q <= WrIdle;
          end
        end
        WrIdle: begin
          state_q <= state_q;
        end
      endcase
      if (abort_i) begin
        state_q <= WrAbort;
      end
    end
  end

  lmj_fifo #(
      .T    (data_t),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (beat_push),
      .in_ready_o (beat_in_ready),
      .in_data_i  (beat_push_data),
      .out_valid_o(beat_out_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  lmj_fifo #(
      .T    (burst_t),
      .Depth(4)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (burst_push),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_push_data),
      .out_valid_o(burst_out_valid),
      .out_ready_i(burst_pop),
      .out_data_o (burst_out),
      .count_o    (burst_count)
  );

  // A burst leaves only once all its beats are queued. An address not yet taken is withdrawn
  // on an abort, which the stream arbiter allows, so no new address follows the abort.
  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw_valid = !in_data_phase_q && burst_out_valid && !abort_i && (state_q != WrAbort);
    axi_req_o.aw.id = '0;
    axi_req_o.aw.addr = burst_out.addr;
    axi_req_o.aw.len = lmj_pkg::AxiLenWidth'(burst_out.beats_less_one);
    axi_req_o.aw.size = lmj_pkg::AxiSize16;
    axi_req_o.aw.burst = lmj_pkg::AxiBurstIncr;
    axi_req_o.w_valid = in_data_phase_q && beat_out_valid;
    axi_req_o.w.data = beat_out;
    axi_req_o.w.strb = w_last ? burst_out.last_strb : '1;
    axi_req_o.w.last = w_last;
    axi_req_o.b_ready = 1'b1;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = 1'b1;
  end

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_last = (beat_index_q == burst_out.beats_less_one);
  assign b_fire = axi_rsp_i.b_valid;

  // queued bursts of an aborted cube are dropped one a clock
  assign discard = (state_q == WrAbort) && !in_data_phase_q;
  assign beat_pop = w_fire || (discard && beat_out_valid);
  assign burst_pop = (w_fire && w_last) || (discard && burst_out_valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_data_phase_q <= 1'b0;
      beat_index_q <= '0;
      outstanding_q <= '0;
      write_error_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        in_data_phase_q <= 1'b1;
        beat_index_q <= '0;
      end else if (w_fire) begin
        beat_index_q <= beat_index_q + 1'b1;
        if (w_last) begin
          in_data_phase_q <= 1'b0;
        end
      end
      outstanding_q <= outstanding_q + OutstandingWidth'(aw_fire) - OutstandingWidth'(b_fire);
      if (start_i) begin
        write_error_q <= 1'b0;
      end else if (b_fire && axi_rsp_i.b.resp != lmj_pkg::AxiRespOkay) begin
        write_error_q <= 1'b1;
      end
    end
  end

  assign done_valid_o = (state_q == WrFinish) && !burst_out_valid && !in_data_phase_q &&
      (outstanding_q == '0) && !abort_i;
  assign write_error_o = write_error_q;
  assign busy_o = (state_q != WrIdle);

`ifndef SYNTHESIS
  logic [AddrWidth:0] burst_end;
  assign burst_end = {1'b0, burst_out.addr} +
      ({1'b0, AddrWidth'(burst_out.beats_less_one)} + 1'b1) * BeatBytes;

  assert_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("aw changed while stalled");

  assert_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("w changed while stalled");

  assert_no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> (burst_end - 1'b1) >> 12 == {1'b0, burst_out.addr} >> 12)
  else $error("burst crosses a 4 KB page");

  assert_inside_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> burst_out.addr >= slot_q &&
      burst_end <= {1'b0, stream_base_q} + {1'b0, capacity_q})
  else $error("burst outside the slot");

  assert_whole_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid |-> beat_count > $bits(
      beat_count
  )'(burst_out.beats_less_one))
  else $error("address issued before its data was queued");

  assert_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_data_phase_q |-> beat_out_valid)
  else $error("write data ran out inside a burst");

  assert_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> outstanding_q != '0)
  else $error("write response without a write");

  assert_slot_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> slot_addr_i[11:0] == '0 && capacity_i[LaneWidth+BurstBits-1:0] == '0)
  else $error("slot not page aligned");

  assert_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == WrIdle)
  else $error("writer started while busy");

  assert_burst_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_push |-> burst_in_ready)
  else $error("burst queue overrun");

  assert_beat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_in_ready)
  else $error("beat queue overrun");

  assert_burst_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_count <= 3'd4)
  else $error("burst queue count out of range");

  // abort
  assert_no_aw_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i || state_q == WrAbort |-> !axi_req_o.aw_valid)
  else $error("address raised after an abort");

  assert_no_done_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i || state_q == WrAbort |-> !done_valid_o)
  else $error("done raised for an aborted cube");

  assert_abort_keeps_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == WrAbort && in_data_phase_q |-> !discard && beat_out_valid)
  else $error("data of a burst already handed on dropped by the abort");

  assert_idle_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == WrIdle |-> outstanding_q == '0 && !in_data_phase_q && !burst_out_valid)
  else $error("writer idle with a write not answered");
`endif

endmodule
