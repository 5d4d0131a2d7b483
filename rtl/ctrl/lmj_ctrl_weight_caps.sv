module lmj_ctrl_weight_caps (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 clear_i,
    input  logic                                                 start_i,
    input  lmj_pkg::weight_table_t                               table_i,
    input  logic                   [lmj_pkg::BandCountWidth-1:0] bands_i,
    input  logic                   [                        7:0] cap_i,
    output logic                                                 busy_o,
    output logic                                                 done_o,
    output lmj_pkg::weight_caps_t                                caps_o
);

  import lmj_pkg::*;

  localparam int unsigned Columns = 16;
  localparam int unsigned SegmentShift = 4;
  localparam int unsigned SegmentCountWidth = BandCountWidth - SegmentShift;
  localparam int unsigned TopWeight = Weights - 1;
  localparam int unsigned SegmentSumWidth = $clog2(Columns * (1 << TopWeight)) + 1;
  localparam int unsigned DivisorWidth = $clog2(WeightRegs * Columns * (1 << TopWeight)) + 1;
  localparam int unsigned RemainderWidth = DivisorWidth + 1;
  localparam int unsigned CapWidth = 8;
  localparam int unsigned ProductWidth = CapWidth + SegmentCountWidth;
  localparam int unsigned DividendWidth = ProductWidth + SegmentShift + TopWeight;
  localparam int unsigned StepWidth = $clog2(DividendWidth);

  typedef enum logic [1:0] {
    StateIdle,
    StateSum,
    StateDivide,
    StateCaps
  } state_e;

  state_e state_q;
  logic [WeightRegs-1:0][SegmentSumWidth-1:0] segment_sums_q;
  logic [SegmentCountWidth-1:0] segments_q;
  logic [CapWidth-1:0] cap_q;
  logic [DivisorWidth-1:0] divisor_q;
  logic [DividendWidth-1:0] quotient_q;
  logic [RemainderWidth-1:0] remainder_q;
  logic [StepWidth-1:0] step_q;
  weight_caps_t caps_q;
  logic done_q;

  // 2^w of every cube, summed per segment as the table is taken
  logic [WeightRegs-1:0][SegmentSumWidth-1:0] segment_sums;

  always_comb begin
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      segment_sums[segment] = '0;
      for (int unsigned column = 0; column < Columns; column++) begin
        segment_sums[segment] += SegmentSumWidth'(1) << table_i[segment][2*column+:WeightWidth];
      end
    end
  end

  // B/16 segments of 16 cubes, at most 16 of them
  logic [SegmentCountWidth-1:0] segments;

  assign segments = (bands_i[BandCountWidth-1:SegmentShift] > SegmentCountWidth'(WeightRegs))
                  ? SegmentCountWidth'(WeightRegs) : bands_i[BandCountWidth-1:SegmentShift];

  // S over the stripe's segments, and cap x B x 8 as the dividend
  logic [DivisorWidth-1:0] weight_sum;
  logic [ProductWidth-1:0] cap_segments;

  always_comb begin
    weight_sum = '0;
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      if (SegmentCountWidth'(segment) < segments_q) begin
        weight_sum += DivisorWidth'(segment_sums_q[segment]);
      end
    end
  end

  assign cap_segments = ProductWidth'(cap_q) * ProductWidth'(segments_q);

  // Restoring division, one quotient bit a clock. The quotient of cap x B x 8 by S holds
  // every cap: a shift right by 3 - w gives floor(cap x 2^w x B / S).
  logic [RemainderWidth-1:0] trial;
  logic trial_fits;

  assign trial = {remainder_q[RemainderWidth-2:0], quotient_q[DividendWidth-1]};
  assign trial_fits = (trial >= RemainderWidth'(divisor_q)) && (divisor_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      segment_sums_q <= '0;
      segments_q <= '0;
      cap_q <= '0;
      divisor_q <= '0;
      quotient_q <= '0;
      remainder_q <= '0;
      step_q <= '0;
      caps_q <= '0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      state_q <= StateIdle;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        segment_sums_q <= segment_sums;
        segments_q <= segments;
        cap_q <= cap_i;
        state_q <= StateSum;
      end else begin
        unique case (state_q)
          StateIdle: ;

          StateSum: begin
            divisor_q <= weight_sum;
            quotient_q <= {cap_segments, {(SegmentShift + TopWeight) {1'b0}}};
            remainder_q <= '0;
            step_q <= '0;
            state_q <= StateDivide;
          end

          StateDivide: begin
            remainder_q <= trial_fits ? trial - RemainderWidth'(divisor_q) : trial;
            quotient_q <= {quotient_q[DividendWidth-2:0], trial_fits};
            step_q <= step_q + 1'b1;
            if (step_q == StepWidth'(DividendWidth - 1)) begin
              state_q <= StateCaps;
            end
          end

          StateCaps: begin
            for (int unsigned weight = 0; weight < Weights; weight++) begin
              caps_q[weight] <= WeightCapWidth'(quotient_q >> (TopWeight - weight));
            end
            done_q  <= 1'b1;
            state_q <= StateIdle;
          end
        endcase
      end
    end
  end

  assign busy_o = (state_q != StateIdle);
  assign done_o = done_q;
  assign caps_o = caps_q;

  // only the segment count of the band count is used
  logic unused_low_bits;
  assign unused_low_bits = ^bands_i[SegmentShift-1:0];

`ifndef SYNTHESIS
  assert_remainder_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateDivide && divisor_q != '0 |-> remainder_q < RemainderWidth'(divisor_q))
  else $error("priority cap divider remainder not below the divisor");

  // S lies between B and 8B, so the top cap fits eleven bits
  assert_divisor_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateDivide |-> divisor_q >= DivisorWidth'({segments_q, 4'b0})
                               && divisor_q <= DivisorWidth'({segments_q, 7'b0}))
  else $error("priority weight sum outside B to 8B");

  assert_top_cap_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateCaps |-> (quotient_q >> WeightCapWidth) == '0)
  else $error("priority cap past eleven bits");
`endif

endmodule
