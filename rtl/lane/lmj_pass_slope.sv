module lmj_pass_slope #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type point_t = lmj_ac_pkg::hull_point_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   start_i,
    input  logic   abort_i,
    // verilator lint_off UNUSEDSIGNAL
    // the pass counts play no part in a slope
    input  point_t prev_i,
    input  point_t top_i,
    input  point_t next_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic   busy_o,
    output logic   done_o,
    output logic   remove_o
);

  localparam int unsigned DistortionWidth = $bits(top_i.distortion);
  localparam int unsigned LengthWidth = $bits(top_i.length);
  localparam int unsigned HalfWidth = DistortionWidth / 2;
  localparam int unsigned HighWidth = DistortionWidth - HalfWidth;
  localparam int unsigned DigitWidth = 4;
  localparam int unsigned Digits = LengthWidth / DigitWidth;
  localparam int unsigned DigitCountWidth = (Digits > 1) ? $clog2(Digits) : 1;
  // both products and a sign
  localparam int unsigned SumWidth = DistortionWidth + LengthWidth + 2;
  localparam int unsigned Rows = 2 * DigitWidth + 2;
  localparam int unsigned ChunkWidth = (SumWidth + 2) / 3;

  if (LengthWidth % DigitWidth != 0) begin : gen_width_check
    $error("length width must be a whole number of digits");
  end

  if (Cfg.max_hull_points < 2) begin : gen_cfg_check
    $error("a hull needs room for two points");
  end

  typedef enum logic [2:0] {
    SlopeIdle,
    SlopeSplit,
    SlopeBorrow,
    SlopeMultiply,
    SlopeCarryLow,
    SlopeCarryMiddle,
    SlopeSign
  } slope_state_e;

  typedef logic [SumWidth-1:0] sum_t;

  slope_state_e state_q;
  logic [DigitCountWidth-1:0] digit_q;

  // the three points, copied in every idle clock
  logic [DistortionWidth-1:0] prev_distortion_q;
  logic [DistortionWidth-1:0] top_distortion_q;
  logic [DistortionWidth-1:0] next_distortion_q;
  logic [LengthWidth-1:0] prev_length_q;
  logic [LengthWidth-1:0] top_length_q;
  logic [LengthWidth-1:0] next_length_q;

  // right rise and the negated left rise, each split into a high half and a low half
  logic [HalfWidth:0] right_low;
  logic [HalfWidth:0] left_low;
  logic [HighWidth:0] right_high;
  logic [HighWidth:0] left_high;
  logic [HalfWidth-1:0] right_low_q;
  logic [HalfWidth-1:0] left_low_q;
  logic [HighWidth:0] right_high_q;
  logic [HighWidth:0] left_high_q;
  logic right_borrow_q;
  logic left_borrow_q;
  sum_t right_rise;
  sum_t left_fall;
  logic [LengthWidth-1:0] left_run_q;
  logic [LengthWidth-1:0] right_run_q;
  logic [LengthWidth:0] left_run_negated_q;
  logic [LengthWidth:0] right_run_negated_q;

  // carry-save sum of right rise x left run - left rise x right run
  sum_t sum_q;
  sum_t carry_q;
  sum_t row[Rows];
  sum_t sum_next;
  sum_t carry_next;
  logic chunk_carry_q;
  logic [ChunkWidth:0] chunk_low;
  logic [ChunkWidth:0] chunk_middle;
  logic [SumWidth-2*ChunkWidth-1:0] chunk_high;
  logic done_q;
  logic remove_q;

  function automatic sum_t csa_sum(input sum_t a, input sum_t b, input sum_t c);
    csa_sum = a ^ b ^ c;
  endfunction

  function automatic sum_t csa_carry(input sum_t a, input sum_t b, input sum_t c);
    csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
  endfunction

  // A 64-bit subtraction misses the clock as a ripple chain, so each rise is taken as
  // its two halves subtracted apart. The borrow between them is owed by the product, and
  // the sum starts from minus the run for it, which the eight digit steps scale by 2^32.
  assign right_low = {1'b0, next_distortion_q[HalfWidth-1:0]} -
      {1'b0, top_distortion_q[HalfWidth-1:0]};
  assign left_low = {1'b0, prev_distortion_q[HalfWidth-1:0]} -
      {1'b0, top_distortion_q[HalfWidth-1:0]};
  assign right_high = {1'b0, next_distortion_q[DistortionWidth-1:HalfWidth]} -
      {1'b0, top_distortion_q[DistortionWidth-1:HalfWidth]};
  assign left_high = {1'b0, prev_distortion_q[DistortionWidth-1:HalfWidth]} -
      {1'b0, top_distortion_q[DistortionWidth-1:HalfWidth]};

  assign right_rise = {
    {(SumWidth - DistortionWidth - 1) {right_high_q[HighWidth]}}, right_high_q, right_low_q
  };
  assign left_fall = {
    {(SumWidth - DistortionWidth - 1) {left_high_q[HighWidth]}}, left_high_q, left_low_q
  };

  // one digit of each run a clock, most significant first
  always_comb begin
    row[0] = sum_q << DigitWidth;
    row[1] = carry_q << DigitWidth;
    for (int unsigned bit_index = 0; bit_index < DigitWidth; bit_index++) begin
      row[2+bit_index] = left_run_q[LengthWidth-DigitWidth+bit_index] ?
          (right_rise << bit_index) : '0;
      row[2+DigitWidth+bit_index] = right_run_q[LengthWidth-DigitWidth+bit_index] ?
          (left_fall << bit_index) : '0;
    end
  end

  // ten rows down to two in five levels of full adders
  always_comb begin
    sum_t level1[7];
    sum_t level2[5];
    sum_t level3[4];
    sum_t level4[3];
    level1[0]  = csa_sum(row[0], row[1], row[2]);
    level1[1]  = csa_carry(row[0], row[1], row[2]);
    level1[2]  = csa_sum(row[3], row[4], row[5]);
    level1[3]  = csa_carry(row[3], row[4], row[5]);
    level1[4]  = csa_sum(row[6], row[7], row[8]);
    level1[5]  = csa_carry(row[6], row[7], row[8]);
    level1[6]  = row[9];
    level2[0]  = csa_sum(level1[0], level1[1], level1[2]);
    level2[1]  = csa_carry(level1[0], level1[1], level1[2]);
    level2[2]  = csa_sum(level1[3], level1[4], level1[5]);
    level2[3]  = csa_carry(level1[3], level1[4], level1[5]);
    level2[4]  = level1[6];
    level3[0]  = csa_sum(level2[0], level2[1], level2[2]);
    level3[1]  = csa_carry(level2[0], level2[1], level2[2]);
    level3[2]  = level2[3];
    level3[3]  = level2[4];
    level4[0]  = csa_sum(level3[0], level3[1], level3[2]);
    level4[1]  = csa_carry(level3[0], level3[1], level3[2]);
    level4[2]  = level3[3];
    sum_next   = csa_sum(level4[0], level4[1], level4[2]);
    carry_next = csa_carry(level4[0], level4[1], level4[2]);
  end

  // the sign of the sum, resolved a third of the width a clock
  assign chunk_low = {1'b0, sum_q[ChunkWidth-1:0]} + {1'b0, carry_q[ChunkWidth-1:0]};
  assign chunk_middle = {1'b0, sum_q[2*ChunkWidth-1:ChunkWidth]} +
      {1'b0, carry_q[2*ChunkWidth-1:ChunkWidth]} + (ChunkWidth + 1)'(chunk_carry_q);
  assign chunk_high = sum_q[SumWidth-1:2*ChunkWidth] + carry_q[SumWidth-1:2*ChunkWidth] +
      (SumWidth - 2 * ChunkWidth)'(chunk_carry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SlopeIdle;
      digit_q <= '0;
      prev_distortion_q <= '0;
      top_distortion_q <= '0;
      next_distortion_q <= '0;
      prev_length_q <= '0;
      top_length_q <= '0;
      next_length_q <= '0;
      right_low_q <= '0;
      left_low_q <= '0;
      right_high_q <= '0;
      left_high_q <= '0;
      right_borrow_q <= 1'b0;
      left_borrow_q <= 1'b0;
      left_run_negated_q <= '0;
      right_run_negated_q <= '0;
      left_run_q <= '0;
      right_run_q <= '0;
      sum_q <= '0;
      carry_q <= '0;
      chunk_carry_q <= 1'b0;
      done_q <= 1'b0;
      remove_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        // The points load in every idle clock, so the start pulse enables no wide register,
        // and no arithmetic follows the recorder's registers in the same clock.
        SlopeIdle: begin
          prev_distortion_q <= prev_i.distortion;
          top_distortion_q <= top_i.distortion;
          next_distortion_q <= next_i.distortion;
          prev_length_q <= prev_i.length;
          top_length_q <= top_i.length;
          next_length_q <= next_i.length;
          if (start_i) begin
            state_q <= SlopeSplit;
          end
        end
        SlopeSplit: begin
          right_low_q <= right_low[HalfWidth-1:0];
          left_low_q <= left_low[HalfWidth-1:0];
          right_high_q <= right_high;
          left_high_q <= left_high;
          right_borrow_q <= right_low[HalfWidth];
          left_borrow_q <= left_low[HalfWidth];
          left_run_q <= top_length_q - prev_length_q;
          right_run_q <= next_length_q - top_length_q;
          left_run_negated_q <= {1'b0, prev_length_q} - {1'b0, top_length_q};
          right_run_negated_q <= {1'b0, top_length_q} - {1'b0, next_length_q};
          state_q <= SlopeBorrow;
        end
        SlopeBorrow: begin
          sum_q <= right_borrow_q ?
              {{(SumWidth - LengthWidth - 1) {left_run_negated_q[LengthWidth]}}, left_run_negated_q} :
              '0;
          carry_q <= left_borrow_q ?
              {{(SumWidth - LengthWidth - 1) {right_run_negated_q[LengthWidth]}}, right_run_negated_q} :
              '0;
          digit_q <= '0;
          state_q <= SlopeMultiply;
        end
        SlopeMultiply: begin
          sum_q <= sum_next;
          carry_q <= carry_next;
          left_run_q <= left_run_q << DigitWidth;
          right_run_q <= right_run_q << DigitWidth;
          digit_q <= digit_q + 1'b1;
          if (digit_q == DigitCountWidth'(Digits - 1)) begin
            state_q <= SlopeCarryLow;
          end
        end
        SlopeCarryLow: begin
          chunk_carry_q <= chunk_low[ChunkWidth];
          state_q <= SlopeCarryMiddle;
        end
        SlopeCarryMiddle: begin
          chunk_carry_q <= chunk_middle[ChunkWidth];
          state_q <= SlopeSign;
        end
        SlopeSign: begin
          // the left product is at most the right one when the difference is not negative
          remove_q <= !chunk_high[SumWidth-2*ChunkWidth-1];
          done_q   <= 1'b1;
          state_q  <= SlopeIdle;
        end
      endcase
      // only the control registers, so the wide ones keep their enables
      if (abort_i) begin
        state_q <= SlopeIdle;
        done_q  <= 1'b0;
      end
    end
  end

  assign busy_o   = (state_q != SlopeIdle);
  assign done_o   = done_q;
  assign remove_o = remove_q;

`ifndef SYNTHESIS
  assert_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == SlopeIdle)
  else $error("slope compare started while busy");

  assert_rising_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> prev_i.length < top_i.length && top_i.length < next_i.length &&
      prev_i.distortion < top_i.distortion && top_i.distortion < next_i.distortion)
  else $error("slope compare on points out of order");
`endif

endmodule
