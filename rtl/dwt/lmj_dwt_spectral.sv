module lmj_dwt_spectral #(
    parameter lmj_pkg::cfg_t Cfg   = lmj_pkg::DefaultCfg,
    parameter int unsigned   Level = 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  lmj_pkg::stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  logic                                        in_valid_i,
    output logic                                        in_ready_o,
    input  lmj_pkg::dwt_beat_t                          in_i,
    output logic                                        out_valid_o,
    input  logic                                        out_ready_i,
    output lmj_pkg::dwt_beat_t                          out_o,
    output logic                                        idle_o,
    output lmj_pkg::ecc_event_t                         ecc_o
);

  import lmj_pkg::*;
  import lmj_dwt_spectral_pkg::*;

  // level geometry
  localparam int unsigned Pixels = Cfg.strip_pixels >> (Level - 1);
  localparam int unsigned SegmentBands = Cfg.segment_bands >> (Level - 1);
  localparam int unsigned SegmentShift = $clog2(SegmentBands);
  localparam int unsigned RecordShift = $clog2(Cfg.segment_bands);
  localparam int unsigned Words = Pixels / 2;
  localparam int unsigned WordWidth = $clog2(Words);

  // Every output leaves the same number of clocks after its slot is issued.
  // The 5/3 results wait in a delay line for the 9/7 steps, so stripes of
  // either filter can follow each other without reordering.
  localparam int unsigned Stages = 8;
  localparam int unsigned LiftStage = 2;
  localparam int unsigned NarrowStage = 4;
  localparam int unsigned WideStage = 6;
  localparam int unsigned CheckStage = 2;
  localparam int unsigned NarrowDelay = Stages - 1 - NarrowStage;
  localparam int unsigned OutDepth = Stages + 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  if (SegmentBands < 4) begin : gen_segment_check
    $error("the spectral stage needs at least four bands a segment");
  end

  // a slot is reserved from its issue until it is taken from the queue
  if (OutDepth < Stages + 1) begin : gen_depth_check
    $error("the output queue must cover the pipeline at full rate");
  end

  typedef logic [WordWidth-1:0] word_t;

  // column of one pixel in the segment store; high is H[i-1] for 5/3 and
  // D1[i-1] for 9/7, s1 and d2 hold S1[i-1] and D2[i-2]
  typedef struct packed {
    coef_t d2;
    coef_t s1;
    coef_t high;
    coef_t odd;
    coef_t even;
  } column_t;

  // tail of one pixel, L and H of the last pair for 5/3, S2 and D2 of the
  // last two pairs for 9/7
  typedef struct packed {
    coef_t extra_high;
    coef_t extra_low;
    coef_t high;
    coef_t low;
  } tail_t;

  typedef column_t [1:0] column_word_t;
  typedef tail_t [1:0] tail_word_t;

  localparam int unsigned ColumnWordWidth = $bits(column_word_t);
  localparam int unsigned TailWordWidth = $bits(tail_word_t);

  typedef struct packed {
    logic valid;
    role_e role;
    logic odd;
    logic mirror;
    logic second;
    word_t word;
    coef_t sample;
    filter_e filter;
    tag_t tag;
  } lane_t;

  typedef struct packed {
    logic valid;
    source_e source;
    logic high;
    logic wide;
    logic [1:0] kind;
    logic odd;
    word_t word;
    dwt_beat_t beat;
  } slot_t;

  // pipeline
  lane_t lane_d;
  slot_t slot_d;
  lane_t lane_q[Stages];
  slot_t slot_q[Stages];
  logic [OutCountWidth-1:0] reserved;
  logic front_busy;
  column_t column_operand;
  column_t operand_q[LiftStage:WideStage];
  coef_t tail_value;
  coef_t slot_value_q[LiftStage:WideStage];
  logic pop;

  // lifting
  logic lift_enable;
  logic lift_last;
  coef_t predict_odd;
  coef_t predict_next;
  coef_t lift_low;
  coef_t lift_high;
  coef_t pair_low;
  coef_t pair_high;
  coef_t last_low;
  coef_t last_high;
  coef_t low_late_q[2];
  coef_t high_late_q[2];

  // results
  coef_t narrow_value;
  coef_t narrow_q[NarrowDelay];
  coef_t wide_value;
  logic scale_enable;
  coef_t scaled_low;
  coef_t scaled_high;

  // stores
  logic column_read;
  logic column_read_q;
  column_word_t column_rdata;
  logic [ColumnWordWidth-1:0] column_read_data;
  column_t column_hold_q;
  column_t column_half_q;
  column_t column_new;
  logic column_write;
  logic column_pending;
  logic column_ecc_single;
  logic column_ecc_double;

  logic tail_read;
  logic tail_read_q;
  tail_word_t tail_rdata;
  logic [TailWordWidth-1:0] tail_read_data;
  tail_t tail_hold_q;
  tail_t tail_half_q;
  tail_t tail_new;
  logic tail_write;
  logic tail_pending;
  logic tail_ecc_single;
  logic tail_ecc_double;

  // output queue
  logic push;
  dwt_beat_t push_beat;
  logic fifo_in_ready;
  logic [OutCountWidth-1:0] fifo_count;
  logic lanes_busy;

  // positions, slots and tails
  assign pop = out_valid_o && out_ready_i;

  lmj_dwt_spectral_front #(
      .Cfg     (Cfg),
      .Level   (Level),
      .lane_t  (lane_t),
      .slot_t  (slot_t),
      .OutDepth(OutDepth)
  ) u_front (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .records_i  (records_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_i       (in_i),
      .pop_i      (pop),
      .out_ready_i(out_ready_i),
      .lane_o     (lane_d),
      .slot_o     (slot_d),
      .reserved_o (reserved),
      .busy_o     (front_busy)
  );

  // control shift register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        lane_q[stage] <= '0;
        slot_q[stage] <= '0;
      end
    end else begin
      lane_q[0] <= lane_d;
      slot_q[0] <= slot_d;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        lane_q[stage] <= lane_q[stage-1];
        slot_q[stage] <= slot_q[stage-1];
      end
    end
  end

  // stage one, store reads
  assign column_read = lane_q[0].valid && !lane_q[0].odd && (lane_q[0].role != RoleFirstEven);
  assign tail_read   = slot_q[0].valid && (slot_q[0].source == SourceTail) && !slot_q[0].odd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_read_q <= 1'b0;
      tail_read_q   <= 1'b0;
    end else begin
      column_read_q <= column_read;
      tail_read_q   <= tail_read;
    end
  end

  // stage two, read data and operands
  always_ff @(posedge clk_i) begin
    if (column_read_q) begin
      column_hold_q <= column_rdata[1];
    end
    if (tail_read_q) begin
      tail_hold_q <= tail_rdata[1];
    end
  end

  always_comb begin
    if (lane_q[1].odd) begin
      column_operand = column_hold_q;
    end else if (lane_q[1].role == RoleFirstEven) begin
      column_operand = '0;
    end else begin
      column_operand = column_rdata[0];
    end
  end

  always_comb begin
    tail_t tail_entry;
    tail_entry = slot_q[1].odd ? tail_hold_q : tail_rdata[0];
    case (slot_q[1].kind)
      2'd0: tail_value = tail_entry.low;
      2'd1: tail_value = tail_entry.high;
      2'd2: tail_value = tail_entry.extra_low;
      default: tail_value = tail_entry.extra_high;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (lane_q[1].valid) begin
      operand_q[LiftStage] <= column_operand;
    end
    if (slot_q[1].valid && (slot_q[1].source == SourceTail)) begin
      slot_value_q[LiftStage] <= tail_value;
    end
    for (int unsigned stage = LiftStage + 1; stage <= WideStage; stage++) begin
      operand_q[stage] <= operand_q[stage-1];
      slot_value_q[stage] <= slot_value_q[stage-1];
    end
  end

  // stages three to six, lifting
  assign lift_enable = lane_q[LiftStage].valid && ((lane_q[LiftStage].role == RoleEven)
                                                || (lane_q[LiftStage].role == RoleLast));
  assign lift_last = (lane_q[LiftStage].role == RoleLast);
  assign predict_odd = lift_last ? lane_q[LiftStage].sample : operand_q[LiftStage].odd;
  assign predict_next = lift_last ? operand_q[LiftStage].even : lane_q[LiftStage].sample;

  lmj_dwt_spectral_lift u_lift (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (lift_enable),
      .filter_i    (lane_q[LiftStage].filter),
      .last_i      (lift_last),
      .mirror_i    (lane_q[LiftStage].mirror),
      .second_i    (lane_q[LiftStage].second),
      .even_i      (operand_q[LiftStage].even),
      .odd_i       (predict_odd),
      .next_even_i (predict_next),
      .high_prev_i (operand_q[LiftStage+1].high),
      .prev_low_i  (operand_q[LiftStage+2].s1),
      .prev_high_i (operand_q[LiftStage+2].high),
      .older_high_i(operand_q[LiftStage+3].d2),
      .low_o       (lift_low),
      .high_o      (lift_high),
      .pair_low_o  (pair_low),
      .pair_high_o (pair_high),
      .last_low_o  (last_low),
      .last_high_o (last_high)
  );

  always_ff @(posedge clk_i) begin
    low_late_q[0]  <= lift_low;
    high_late_q[0] <= lift_high;
    low_late_q[1]  <= low_late_q[0];
    high_late_q[1] <= high_late_q[0];
  end

  // stage five, 5/3 results into their delay line
  always_comb begin
    case (slot_q[NarrowStage].source)
      SourceOwn: narrow_value = slot_q[NarrowStage].high ? operand_q[NarrowStage].high : lift_low;
      SourceTail: narrow_value = slot_value_q[NarrowStage];
      default: narrow_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    narrow_q[0] <= narrow_value;
    for (int unsigned stage = 1; stage < NarrowDelay; stage++) begin
      narrow_q[stage] <= narrow_q[stage-1];
    end
  end

  // stage seven, 9/7 results are scaled
  always_comb begin
    case (slot_q[WideStage].source)
      SourceOwn: wide_value = slot_q[WideStage].high ? operand_q[WideStage].d2 : pair_low;
      SourceTail: wide_value = slot_value_q[WideStage];
      default: wide_value = '0;
    endcase
  end

  assign scale_enable = slot_q[WideStage].valid && slot_q[WideStage].wide;

  lmj_lift_scale u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(scale_enable),
      .low_i   (wide_value),
      .high_i  (wide_value),
      .low_o   (scaled_low),
      .high_o  (scaled_high)
  );

  // stage eight, output
  always_comb begin
    push_beat = slot_q[Stages-1].beat;
    if (slot_q[Stages-1].source == SourceMarker) begin
      push_beat.data = '0;
    end else if (slot_q[Stages-1].wide) begin
      push_beat.data = slot_q[Stages-1].high ? scaled_high : scaled_low;
    end else begin
      push_beat.data = narrow_q[NarrowDelay-1];
    end
  end

  assign push = slot_q[Stages-1].valid;

  // store writes of stage seven
  always_comb begin
    column_new = operand_q[WideStage];
    case (lane_q[WideStage].role)
      RoleFirstEven: begin
        column_new = '0;
        column_new.even = lane_q[WideStage].sample;
      end
      RoleFirstOdd, RoleOdd: column_new.odd = lane_q[WideStage].sample;
      RoleEven: begin
        column_new.even = lane_q[WideStage].sample;
        column_new.high = high_late_q[1];
        column_new.s1 = low_late_q[1];
        // D2 exists only for 9/7 past the mirror band. Store zero otherwise, because an
        // undefined field would leave the check bits of the whole word undefined.
        column_new.d2 = ((lane_q[WideStage].filter == Filter97) && !lane_q[WideStage].mirror)
                      ? pair_high : '0;
      end
      default: column_new = operand_q[WideStage];
    endcase
  end

  always_comb begin
    if (lane_q[WideStage].filter == Filter97) begin
      tail_new = '{extra_high: last_high, extra_low: last_low, high: pair_high, low: pair_low};
    end else begin
      tail_new = '{extra_high: '0, extra_low: '0, high: high_late_q[1], low: low_late_q[1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_q[WideStage].valid && !lane_q[WideStage].odd) begin
      column_half_q <= column_new;
      tail_half_q   <= tail_new;
    end
  end

  assign column_write = lane_q[WideStage].valid && lane_q[WideStage].odd
                      && (lane_q[WideStage].role != RoleLast);
  assign tail_write = lane_q[WideStage].valid && lane_q[WideStage].odd
                    && (lane_q[WideStage].role == RoleLast);

  lmj_dwt_spectral_store #(
      .Width(ColumnWordWidth),
      .Depth(Words)
  ) u_column_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (column_read),
      .read_addr_i (lane_q[0].word),
      .read_data_o (column_read_data),
      .write_i     (column_write),
      .write_addr_i(lane_q[WideStage].word),
      .write_data_i({column_new, column_half_q}),
      .pending_o   (column_pending),
      .ecc_single_o(column_ecc_single),
      .ecc_double_o(column_ecc_double)
  );

  lmj_dwt_spectral_store #(
      .Width(TailWordWidth),
      .Depth(Words)
  ) u_tail_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (tail_read),
      .read_addr_i (slot_q[0].word),
      .read_data_o (tail_read_data),
      .write_i     (tail_write),
      .write_addr_i(lane_q[WideStage].word),
      .write_data_i({tail_new, tail_half_q}),
      .pending_o   (tail_pending),
      .ecc_single_o(tail_ecc_single),
      .ecc_double_o(tail_ecc_double)
  );

  assign column_rdata = column_word_t'(column_read_data);
  assign tail_rdata   = tail_word_t'(tail_read_data);

  // output queue
  lmj_fifo #(
      .T    (dwt_beat_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (push_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (fifo_count)
  );

  // idle
  always_comb begin
    lanes_busy = column_pending || tail_pending;
    for (int unsigned stage = 0; stage < Stages; stage++) begin
      lanes_busy = lanes_busy || lane_q[stage].valid || slot_q[stage].valid;
    end
  end

  assign idle_o = !front_busy && !lanes_busy;

  // memory errors, tagged with the stripe whose word was read
  ecc_event_t ecc_d;
  ecc_event_t ecc_q;
  logic column_deferred_q;
  tag_t column_deferred_tag_q;

  // A store reports a read two clocks after it, while the reading lane or slot is at
  // CheckStage, so the tag is taken from there. The tail store's rows can belong to the
  // stripe before the one at the input.
  always_comb begin
    ecc_d = '{
        single: column_ecc_single || tail_ecc_single,
        double: 1'b0,
        has_tag: 1'b0,
        tag: '0
    };
    if (tail_ecc_double) begin
      ecc_d.double = 1'b1;
      ecc_d.has_tag = 1'b1;
      ecc_d.tag = slot_q[CheckStage].beat.tag;
    end else if (column_ecc_double) begin
      ecc_d.double = 1'b1;
      ecc_d.has_tag = 1'b1;
      ecc_d.tag = lane_q[CheckStage].tag;
    end else if (column_deferred_q) begin
      ecc_d.double = 1'b1;
      ecc_d.has_tag = 1'b1;
      ecc_d.tag = column_deferred_tag_q;
    end
  end

  // Both stores can fail in one clock on words of different stripes. The column event then
  // follows one clock later, which is always free because neither store reads twice in a row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
      column_deferred_q <= 1'b0;
      column_deferred_tag_q <= '0;
    end else begin
      ecc_q <= ecc_d;
      column_deferred_q <= column_ecc_double && tail_ecc_double;
      column_deferred_tag_q <= lane_q[CheckStage].tag;
    end
  end

  assign ecc_o = ecc_q;

`ifndef SYNTHESIS
  assert_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fifo_in_ready)
  else $error("output queue overflow");

  assert_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    reserved <= OutCountWidth'(OutDepth) && fifo_count <= reserved)
  else $error("output reservations out of step with the queue");

  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("output changed while stalled");

  assert_out_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_o.abort |-> BandCountWidth'(out_o.band >> SegmentShift)
                                    < (records_i[out_o.tag].bands >> RecordShift))
  else $error("output position out of range");

  assert_column_check_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    column_ecc_single || column_ecc_double |-> $past(
      column_read, CheckStage
  ) && lane_q[CheckStage].valid)
  else $error("column store check without its read");

  assert_tail_check_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_ecc_single || tail_ecc_double |-> $past(
      tail_read, CheckStage
  ) && slot_q[CheckStage].valid && (slot_q[CheckStage].source == SourceTail))
  else $error("tail store check without its read");

  assert_deferred_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    column_deferred_q |-> !column_ecc_double && !tail_ecc_double)
  else $error("deferred column error met a new store error");
`endif

endmodule
