module lmj_ctrl_share #(
    parameter int unsigned Caps = 1,
    parameter int unsigned CapWidth = 8
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         start_i,
    input  logic [   lmj_pkg::LengthWidth-1:0]                           budget_i,
    input  logic [lmj_pkg::BandCountWidth-1:0]                           bands_i,
    input  logic [                   Caps-1:0][            CapWidth-1:0] cap_i,
    output logic                                                         busy_o,
    output logic                                                         done_o,
    output logic [                   Caps-1:0][lmj_pkg::LengthWidth-1:0] cap_bytes_o
);

  import lmj_pkg::*;

  localparam int unsigned SegmentShift = 4;
  localparam int unsigned DividendWidth = LengthWidth - SegmentShift;
  localparam int unsigned DivisorWidth = BandCountWidth - SegmentShift;
  localparam int unsigned RemainderWidth = DivisorWidth + 1;
  localparam int unsigned ProductWidth = LengthWidth + CapWidth;
  localparam int unsigned StepWidth = 5;
  localparam logic [LengthWidth-1:0] OverheadBytes = PacketOverheadBytes;

  typedef enum logic [2:0] {
    StateIdle,
    StateDivide,
    StateLimit,
    StateMultiply,
    StateCap
  } state_e;

  state_e state_q;
  logic [StepWidth-1:0] step_q;
  logic [DividendWidth-1:0] quotient_q;
  logic [RemainderWidth-1:0] remainder_q;
  logic [DivisorWidth-1:0] divisor_q;
  logic [Caps-1:0][CapWidth-1:0] cap_q;
  logic [LengthWidth-1:0] share;
  logic [LengthWidth-1:0] limit;
  logic [ProductWidth-1:0] limit_q;
  logic [Caps-1:0][ProductWidth-1:0] product_q;
  logic [Caps-1:0][LengthWidth-1:0] cap_bytes_q;
  logic done_q;

  // one quotient bit a clock, divisor B/16 from 1 to 16
  logic [RemainderWidth-1:0] trial;
  logic trial_fits;

  assign trial = {remainder_q[RemainderWidth-2:0], quotient_q[DividendWidth-1]};
  assign trial_fits = (trial >= RemainderWidth'(divisor_q)) && (divisor_q != '0);
  assign share = LengthWidth'({quotient_q[DividendWidth-1:SegmentShift], {SegmentShift{1'b0}}});
  assign limit = (share < OverheadBytes) ? '0 : share - OverheadBytes;

  // Cap products, one bit of every cap a clock. The limit shifts left with each step, so no
  // shifter sits ahead of the four adders.
  logic [Caps-1:0][ProductWidth-1:0] addend;

  always_comb begin
    for (int unsigned index = 0; index < Caps; index++) begin
      addend[index] = cap_q[index][0] ? limit_q : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      step_q <= '0;
      quotient_q <= '0;
      remainder_q <= '0;
      divisor_q <= '0;
      cap_q <= '0;
      limit_q <= '0;
      product_q <= '0;
      cap_bytes_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        StateIdle: begin
          if (start_i) begin
            quotient_q <= budget_i[LengthWidth-1:SegmentShift];
            divisor_q <= bands_i[BandCountWidth-1:SegmentShift];
            cap_q <= cap_i;
            remainder_q <= '0;
            step_q <= '0;
            state_q <= StateDivide;
          end
        end

        StateDivide: begin
          remainder_q <= trial_fits ? trial - RemainderWidth'(divisor_q) : trial;
          quotient_q <= {quotient_q[DividendWidth-2:0], trial_fits || (divisor_q == '0)};
          step_q <= step_q + 1'b1;
          if (step_q == StepWidth'(DividendWidth - 1)) begin
            state_q <= StateLimit;
          end
        end

        StateLimit: begin
          limit_q <= ProductWidth'(limit);
          product_q <= '0;
          step_q <= '0;
          state_q <= StateMultiply;
        end

        StateMultiply: begin
          for (int unsigned index = 0; index < Caps; index++) begin
            product_q[index] <= product_q[index] + addend[index];
            cap_q[index] <= cap_q[index] >> 1;
          end
          limit_q <= limit_q << 1;
          step_q  <= step_q + 1'b1;
          if (step_q == StepWidth'(CapWidth - 1)) begin
            state_q <= StateCap;
          end
        end

        StateCap: begin
          for (int unsigned index = 0; index < Caps; index++) begin
            cap_bytes_q[index] <= (product_q[index][ProductWidth-1:LengthWidth+2] != '0) ? '1
                                : product_q[index][LengthWidth+1:2];
          end
          done_q  <= 1'b1;
          state_q <= StateIdle;
        end

        default: state_q <= StateIdle;
      endcase
    end
  end

  // budget and band count enter in units of 16
  logic unused_low_bits;
  assign unused_low_bits = ^{budget_i[SegmentShift-1:0], bands_i[SegmentShift-1:0]};

  assign busy_o = (state_q != StateIdle);
  assign done_o = done_q;
  assign cap_bytes_o = cap_bytes_q;

`ifndef SYNTHESIS
  assert_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StateIdle)
  else $error("share computation started while busy");

  assert_remainder_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateDivide && divisor_q != '0 |-> remainder_q < RemainderWidth'(divisor_q))
  else $error("divider remainder not below the divisor");
`endif

endmodule
