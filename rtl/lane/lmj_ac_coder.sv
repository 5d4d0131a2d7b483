module lmj_ac_coder #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type decision_t = lmj_ac_pkg::ac_decision_t,
    parameter type token_t = lmj_ac_pkg::ac_token_t,
    parameter type event_t = lmj_ac_pkg::ac_event_t,
    parameter int unsigned TokenDepth = 16
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      start_i,
    input  logic                                      abort_i,
    input  lmj_pkg::mode_e                            mode_i,
    input  logic           [lmj_pkg::LengthWidth-1:0] cap_bytes_i,
    input  logic           [lmj_pkg::LengthWidth-1:0] capacity_i,
    input  logic                                      dec_valid_i,
    output logic                                      dec_ready_o,
    input  decision_t                                 dec_i,
    output logic                                      stop_o,
    output logic                                      event_valid_o,
    output event_t                                    event_o,
    output logic                                      token_valid_o,
    input  logic                                      token_ready_i,
    output token_t                                    token_o
);

  import lmj_ac_pkg::*;

  localparam int unsigned Contexts = lmj_pkg::AcContexts;
  localparam int unsigned StateWidth = lmj_pkg::AcStateWidth;
  localparam int unsigned ContextWidth = lmj_pkg::AcContextWidth;
  localparam int unsigned LengthWidth = lmj_pkg::LengthWidth;
  localparam int unsigned TokenCountWidth = $clog2(TokenDepth + 1);

  // the lossless bound of 407,509 stream bytes fits in 20 bits, with room for
  // the two look-ahead counts
  localparam int unsigned PositionWidth = 20;
  localparam int unsigned LeadShiftWidth = BitCountWidth + 1;
  localparam logic [BitCountWidth-1:0] ByteBits = 4'd8;
  localparam logic [BitCountWidth-1:0] MaxWaiting = 4'd14;
  localparam int unsigned States = lmj_tables_pkg::AcTableStates;

  localparam int unsigned TableRows = 2 ** StateWidth;
  localparam int unsigned ContextRows = 2 ** ContextWidth;

  typedef logic [RangeWidth-1:0] range_table_t[TableRows];
  typedef logic [ShiftWidth-1:0] shift_table_t[TableRows];
  typedef logic [StateWidth-1:0] state_table_t[TableRows];
  typedef logic switch_table_t[TableRows];

  // rows past the last state repeat it, so every index reads a defined value
  function automatic int unsigned row_state(int unsigned row);
    return (row < States) ? row : States - 1;
  endfunction

  function automatic range_table_t qe_table(bit normalized);
    range_table_t table_value;
    for (int unsigned row = 0; row < TableRows; row++) begin
      table_value[row] = lmj_tables_pkg::AcQe[row_state(row)];
      if (normalized) table_value[row] = table_value[row] << leading_zeros(table_value[row]);
    end
    return table_value;
  endfunction

  function automatic shift_table_t zeros_table();
    shift_table_t table_value;
    for (int unsigned row = 0; row < TableRows; row++) begin
      table_value[row] = leading_zeros(lmj_tables_pkg::AcQe[row_state(row)]);
    end
    return table_value;
  endfunction

  function automatic state_table_t next_table(bit after_lps);
    state_table_t table_value;
    for (int unsigned row = 0; row < TableRows; row++) begin
      table_value[row] = after_lps ? lmj_tables_pkg::AcNextLps[row_state(row)] :
          lmj_tables_pkg::AcNextMps[row_state(row)];
    end
    return table_value;
  endfunction

  function automatic switch_table_t switch_table();
    switch_table_t table_value;
    for (int unsigned row = 0; row < TableRows; row++) begin
      table_value[row] = lmj_tables_pkg::AcSwitch[row_state(row)];
    end
    return table_value;
  endfunction

  // lps interval after renormalization is a constant per state
  localparam range_table_t Qe = qe_table(1'b0);
  localparam range_table_t QeNorm = qe_table(1'b1);
  localparam shift_table_t QeZeros = zeros_table();
  localparam state_table_t NextMps = next_table(1'b0);
  localparam state_table_t NextLps = next_table(1'b1);
  localparam switch_table_t Switch = switch_table();

  // accepted items that may still push a token, plus the final release
  localparam int unsigned TokensInFlight = 6;
  localparam logic [TokenCountWidth-1:0] CreditLimit = TokenCountWidth'(TokenDepth - TokensInFlight);

  if (TokenDepth <= TokensInFlight) begin : gen_depth_check
    $error("token fifo must be deeper than the coder pipeline");
  end

  if (Cfg.num_lanes == 0) begin : gen_cfg_check
    $error("configuration has no lanes");
  end

  // cube control
  lmj_pkg::mode_e mode_q;
  logic [LengthWidth-1:0] cap_q;
  logic [LengthWidth-1:0] last_position_q;
  logic open_q;
  logic discard_q;

  // stage 0 context read
  logic [StateWidth-1:0] context_state_q[Contexts];
  logic [Contexts-1:0] context_mps_q;
  logic [StateWidth-1:0] state_view[ContextRows];
  logic [ContextRows-1:0] mps_view;
  logic accept;
  logic take;
  logic forward;
  logic [StateWidth-1:0] read_state;
  logic read_mps;
  logic [StateWidth-1:0] select_state;
  logic select_mps;
  logic [TokenCountWidth-1:0] token_count;

  // stage 1 interval
  logic s1_valid_q;
  lmj_pkg::dec_kind_e s1_kind_q;
  logic s1_bit_q;
  logic [ContextWidth-1:0] s1_context_q;
  logic s1_mps_q;
  logic [RangeWidth-1:0] s1_qe_q;
  logic [RangeWidth-1:0] s1_qe_norm_q;
  logic [ShiftWidth-1:0] s1_qe_zeros_q;
  logic [StateWidth-1:0] s1_state_mps_q;
  logic [StateWidth-1:0] s1_state_lps_q;
  logic s1_switch_q;
  ac_dist_t s1_dist_q;
  logic s1_is_mps;
  logic s1_is_context;
  logic [StateWidth-1:0] s1_next_state;
  logic s1_next_mps;
  logic [RangeWidth-1:0] range_q;
  logic [RangeWidth-1:0] range_less;
  logic [ShiftWidth-1:0] less_zeros;
  logic [RangeWidth-1:0] range_d;
  ac_op_e s1_op;
  logic [ShiftWidth-1:0] s1_shift;
  logic [RangeWidth-1:0] s1_addend;

  // stage 2 low register and byte count
  logic s2_valid_q;
  logic s2_add_q;
  logic s2_align_q;
  logic s2_bypass_q;
  logic s2_flush_q;
  logic s2_add;
  logic s2_align;
  logic s2_bypass;
  logic s2_flush;
  logic [ShiftWidth-1:0] s2_shift_q;
  logic [RangeWidth-1:0] s2_addend_q;
  ac_dist_t s2_dist_q;
  logic [LowWidth-1:0] low_q;
  logic [BitCountWidth-1:0] bits_q;
  logic [PositionWidth-1:0] position_q;
  logic [PositionWidth-1:0] position_next_q;
  logic [PositionWidth-1:0] position_far_q;
  logic [PositionWidth-1:0] length;
  logic ended_q;
  logic flush_pending_q;
  logic overflow_q;
  logic s2_active;
  logic [ShiftWidth-1:0] s2_shift;
  logic [LowWideWidth-1:0] low_wide;
  logic [LowWideWidth-1:0] low_sum;
  logic [LowWideWidth-1:0] low_coded;
  logic [LowWideWidth-1:0] low_bypass;
  logic [LowWideWidth-1:0] low_new;
  logic [BitCountWidth-1:0] bits_new;
  logic [LowWideWidth-1:0] keep_mask;
  logic byte_out;
  logic [2:0] lead_offset;
  logic [LeadWidth-1:0] lead;
  logic reached;
  logic recorded;
  logic cap_hit;
  logic end_early;
  event_t event_d;
  event_t event_q;
  logic event_valid_q;

  // stage 3 carry resolution
  logic s3_valid_q;
  logic [LeadWidth-1:0] s3_lead_q;
  logic s3_final_q;
  logic buffered_valid_q;
  logic [7:0] buffered_q;
  logic [LengthWidth-1:0] pending_q;
  logic release_q;
  logic token_push;
  logic token_in_ready;
  token_t token_d;

  // input side
  assign accept = dec_valid_i && dec_ready_o;
  assign take = accept && !discard_q && open_q;
  assign dec_ready_o = discard_q || (open_q && (token_count <= CreditLimit));
  assign stop_o = discard_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= lmj_pkg::ModeLossless;
      cap_q <= '0;
      last_position_q <= '0;
      open_q <= 1'b0;
      discard_q <= 1'b0;
    end else if (abort_i) begin
      open_q <= 1'b0;
      discard_q <= 1'b0;
    end else if (start_i) begin
      mode_q <= mode_i;
      cap_q <= cap_bytes_i;
      last_position_q <= capacity_i - 1'b1;
      open_q <= 1'b1;
      discard_q <= 1'b0;
    end else begin
      if (take && dec_i.kind == lmj_pkg::DecCubeEnd) begin
        open_q <= 1'b0;
      end
      if (s2_active && end_early) begin
        open_q <= 1'b0;
        discard_q <= 1'b1;
      end
    end
  end

  // Rows past the last context read as a fresh context. The view spans every
  // index value, so no read passes the end of the state array.
  for (genvar row = 0; row < ContextRows; row++) begin : gen_state_view
    if (row < Contexts) begin : gen_context
      assign state_view[row] = context_state_q[row];
    end else begin : gen_spare
      assign state_view[row] = '0;
    end
  end
  assign mps_view = {(ContextRows - Contexts)'(0), context_mps_q};

  // context state read ahead, forwarded from stage 1 for back-to-back use
  assign read_state = state_view[dec_i.context_index];
  assign read_mps = mps_view[dec_i.context_index];
  assign forward = s1_valid_q && s1_is_context && (s1_context_q == dec_i.context_index);
  assign select_state = forward ? s1_next_state : read_state;
  assign select_mps = forward ? s1_next_mps : read_mps;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q <= lmj_pkg::DecContext;
      s1_bit_q <= 1'b0;
      s1_context_q <= '0;
      s1_mps_q <= 1'b0;
      s1_qe_q <= '0;
      s1_qe_norm_q <= '0;
      s1_qe_zeros_q <= '0;
      s1_state_mps_q <= '0;
      s1_state_lps_q <= '0;
      s1_switch_q <= 1'b0;
      s1_dist_q <= '0;
    end else begin
      s1_valid_q <= take && !abort_i;
      if (take) begin
        s1_kind_q <= dec_i.kind;
        s1_bit_q <= dec_i.bit_value;
        s1_context_q <= dec_i.context_index;
        s1_mps_q <= select_mps;
        s1_qe_q <= Qe[select_state];
        s1_qe_norm_q <= QeNorm[select_state];
        s1_qe_zeros_q <= QeZeros[select_state];
        s1_state_mps_q <= NextMps[select_state];
        s1_state_lps_q <= NextLps[select_state];
        s1_switch_q <= Switch[select_state];
        s1_dist_q <= '{
            new_significant: dec_i.new_significant,
            refine_one: dec_i.refine_one,
            subband: dec_i.subband,
            plane: dec_i.plane
        };
      end
    end
  end

  // probability state update
  assign s1_is_context = (s1_kind_q == lmj_pkg::DecContext);
  assign s1_is_mps = (s1_bit_q == s1_mps_q);
  assign s1_next_state = s1_is_mps ? s1_state_mps_q : s1_state_lps_q;
  assign s1_next_mps = s1_mps_q ^ (!s1_is_mps && s1_switch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        context_state_q[index] <= '0;
      end
      context_mps_q <= '0;
    end else if (start_i) begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        context_state_q[index] <= '0;
      end
      context_mps_q <= '0;
    end else if (s1_valid_q && s1_is_context && (s1_context_q < ContextWidth'(Contexts))) begin
      context_state_q[s1_context_q] <= s1_next_state;
      context_mps_q[s1_context_q]   <= s1_next_mps;
    end
  end

  // interval register, the only single-clock loop
  assign range_less = range_q - s1_qe_q;
  assign less_zeros = leading_zeros(range_less);

  always_comb begin
    range_d = range_q;
    s1_op = OpFlush;
    s1_shift = '0;
    s1_addend = '0;
    // the kind means nothing without a valid item, and is unknown before the first reset
    if (s1_valid_q) begin
      unique case (s1_kind_q)
        lmj_pkg::DecContext: begin
          if (s1_is_mps) begin
            range_d = range_less << less_zeros;
            s1_op = OpMps;
            s1_shift = less_zeros;
          end else begin
            range_d = s1_qe_norm_q;
            s1_op = OpLps;
            s1_shift = s1_qe_zeros_q;
            s1_addend = range_less;
          end
        end
        lmj_pkg::DecBypass: begin
          s1_op = OpBypass;
          s1_shift = ShiftWidth'(1);
          s1_addend = s1_bit_q ? range_q : '0;
        end
        lmj_pkg::DecPassEnd: begin
          range_d = RangeAligned;
          s1_op = OpPassEnd;
          s1_shift = ShiftWidth'(1);
          s1_addend = RangeWidth'(AlignRound);
        end
        lmj_pkg::DecCubeEnd: begin
          s1_op = OpFlush;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= RangeStart;
    end else if (start_i) begin
      range_q <= RangeStart;
    end else if (s1_valid_q) begin
      range_q <= range_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_add_q <= 1'b0;
      s2_align_q <= 1'b0;
      s2_bypass_q <= 1'b0;
      s2_flush_q <= 1'b0;
      s2_shift_q <= '0;
      s2_addend_q <= '0;
      s2_dist_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !abort_i;
      if (s1_valid_q) begin
        s2_add_q <= (s1_op == OpLps) || (s1_op == OpPassEnd);
        s2_align_q <= (s1_op == OpPassEnd);
        s2_bypass_q <= (s1_op == OpBypass);
        s2_flush_q <= (s1_op == OpFlush);
        s2_shift_q <= s1_shift;
        s2_addend_q <= s1_addend;
        s2_dist_q <= s1_dist_q;
      end
    end
  end

  // low register one clock behind, flush injected after an early end
  assign s2_active = (s2_valid_q && !ended_q) || flush_pending_q;
  assign s2_flush = flush_pending_q || s2_flush_q;
  assign s2_add = !flush_pending_q && s2_add_q;
  assign s2_align = !flush_pending_q && s2_align_q;
  assign s2_bypass = !flush_pending_q && s2_bypass_q;
  assign s2_shift = s2_flush ? ShiftWidth'(4'd8 - bits_q) : s2_shift_q;
  assign low_wide = LowWideWidth'(low_q);

  always_comb begin
    low_sum = low_wide;
    if (s2_add) begin
      low_sum = low_wide + LowWideWidth'(s2_addend_q);
    end
    if (s2_align) begin
      low_sum = low_sum & AlignMask;
    end
  end

  assign low_coded = low_sum << s2_shift;
  assign low_bypass = (low_wide << 1) + LowWideWidth'(s2_addend_q);
  assign low_new = s2_bypass ? low_bypass : low_coded;
  assign bits_new = s2_flush ? ByteBits : bits_q + BitCountWidth'(s2_shift);
  assign byte_out = (bits_new >= ByteBits);
  // a byte leaves with 8 to 14 bits waiting, so the lead sits at 16 plus bits_new[2:0]
  assign lead_offset = bits_new[2:0];
  assign lead = LeadWidth'(low_new[LowWideWidth-1:RangeWidth] >> lead_offset);
  assign keep_mask = {~((LowWideWidth - RangeWidth)'('1) << lead_offset), RangeWidth'('1)};
  // position counters run ahead, so no carry chain follows the byte decision
  assign length = byte_out ? position_far_q : position_next_q;

  // the end checks apply to coding, not to the flush
  assign reached = byte_out && (LengthWidth'(position_q) == last_position_q) && !s2_flush;
  assign recorded = s2_align && !reached;
  assign cap_hit = recorded && (mode_q == lmj_pkg::ModeFixedRate) &&
      (byte_out ? (LengthWidth'(position_far_q) >= cap_q) :
                  (LengthWidth'(position_next_q) >= cap_q));
  assign end_early = reached || cap_hit;

  always_comb begin
    event_d = '0;
    event_d.events = flush_pending_q ? '0 : s2_dist_q;
    event_d.pass_end = s2_align;
    event_d.recorded = recorded;
    event_d.length = LengthWidth'(length);
    event_d.finished = s2_flush;
    event_d.overflow = overflow_q || reached;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q <= '0;
      bits_q <= '0;
      position_q <= '0;
      position_next_q <= PositionWidth'(1'b1);
      position_far_q <= PositionWidth'(2'd2);
      ended_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (start_i) begin
      low_q <= '0;
      bits_q <= '0;
      position_q <= '0;
      position_next_q <= PositionWidth'(1'b1);
      position_far_q <= PositionWidth'(2'd2);
      ended_q <= 1'b0;
      overflow_q <= 1'b0;
    end else if (s2_active) begin
      low_q  <= LowWidth'(byte_out ? (low_new & keep_mask) : low_new);
      bits_q <= byte_out ? bits_new - ByteBits : bits_new;
      if (byte_out) begin
        position_q <= position_next_q;
        position_next_q <= position_far_q;
        position_far_q <= position_far_q + 1'b1;
      end
      if (s2_flush || end_early) begin
        ended_q <= 1'b1;
      end
      if (reached) begin
        overflow_q <= 1'b1;
      end
    end
  end

  // an abort drops the flush of an early end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pending_q <= 1'b0;
    end else if (start_i || abort_i) begin
      flush_pending_q <= 1'b0;
    end else if (s2_active) begin
      flush_pending_q <= !s2_flush && end_early;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
      s3_valid_q <= 1'b0;
      s3_lead_q <= '0;
      s3_final_q <= 1'b0;
    end else begin
      event_valid_q <= s2_active && !abort_i;
      s3_valid_q <= s2_active && byte_out && !abort_i;
      s3_final_q <= s2_active && s2_flush && !abort_i;
      if (s2_active) begin
        event_q   <= event_d;
        s3_lead_q <= lead;
      end
    end
  end

  assign event_valid_o = event_valid_q;
  assign event_o = event_q;

  // buffered byte and pending 0xff run
  always_comb begin
    token_push = 1'b0;
    token_d = '0;
    if (release_q) begin
      token_push = 1'b1;
      token_d.has_byte = buffered_valid_q;
      token_d.data = buffered_q;
      token_d.run_count = pending_q;
      token_d.last = 1'b1;
    end else if (s3_valid_q && (s3_lead_q != LeadWidth'(RunByte))) begin
      token_push = buffered_valid_q || (pending_q != '0);
      token_d.has_byte = buffered_valid_q;
      token_d.data = buffered_q + 8'(s3_lead_q[8]);
      token_d.run_count = pending_q;
      token_d.run_carry = s3_lead_q[8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered_valid_q <= 1'b0;
      buffered_q <= '0;
      pending_q <= '0;
      release_q <= 1'b0;
    end else if (start_i || abort_i) begin
      buffered_valid_q <= 1'b0;
      buffered_q <= '0;
      pending_q <= '0;
      release_q <= 1'b0;
    end else if (release_q) begin
      buffered_valid_q <= 1'b0;
      pending_q <= '0;
      release_q <= 1'b0;
    end else if (s3_valid_q) begin
      if (s3_lead_q == LeadWidth'(RunByte)) begin
        pending_q <= pending_q + 1'b1;
      end else begin
        pending_q <= '0;
        buffered_q <= s3_lead_q[7:0];
        buffered_valid_q <= 1'b1;
      end
      release_q <= s3_final_q;
    end
  end

  lmj_fifo #(
      .T    (token_t),
      .Depth(TokenDepth)
  ) u_token_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (abort_i),
      .in_valid_i (token_push),
      .in_ready_o (token_in_ready),
      .in_data_i  (token_d),
      .out_valid_o(token_valid_o),
      .out_ready_i(token_ready_i),
      .out_data_o (token_o),
      .count_o    (token_count)
  );

`ifndef SYNTHESIS
  assert_range_normalized :
  assert property (@(posedge clk_i) disable iff (!rst_ni) range_q[RangeWidth-1])
  else $error("interval register lost its top bit");

  assert_bits_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bits_q < ByteBits)
  else $error("more than seven bits waiting in the low register");

  assert_lead_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_active && byte_out |-> bits_new >= ByteBits && bits_new <= MaxWaiting)
  else $error("byte left with an unexpected count of waiting bits");

  assert_one_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_active |-> bits_new <= MaxWaiting)
  else $error("one item produced more than one byte");

  assert_low_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s2_active |-> (low_new >> (LeadShiftWidth'(bits_new) + LeadShiftWidth'(5'd17))) == '0)
  else $error("low register holds more than a carry above its lead byte");

  assert_position_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    position_next_q == position_q + 1'b1 && position_far_q == position_q + PositionWidth'(2'd2) &&
      position_far_q != '0)
  else $error("position counters out of step");

  assert_token_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_push |-> token_in_ready)
  else $error("token pushed into a full fifo");

  assert_context_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && dec_i.kind == lmj_pkg::DecContext |-> dec_i.context_index < ContextWidth'(Contexts))
  else $error("context %0d out of range", dec_i.context_index);

  assert_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !s1_valid_q && !s2_valid_q && !s3_valid_q && !release_q && !flush_pending_q)
  else $error("cube started while the coder was still working");

  assert_abort_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i |=> !s1_valid_q && !s2_valid_q && !s3_valid_q && !release_q && !flush_pending_q &&
      !event_valid_o && !token_valid_o && !dec_ready_o && !stop_o)
  else $error("coder still working after an abort");

  assert_input_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !$isunknown(dec_i))
  else $error("decision with unknown bits");
`endif

endmodule
