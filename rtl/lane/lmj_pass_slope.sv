module lmj_pass_slope #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type point_t = lmj_ac_pkg::hull_point_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   start_i,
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
  localparam int unsigned DigitWidth = 2;
  localparam int unsigned Digits = LengthWidth / DigitWidth;
  localparam int unsigned TripleWidth = DistortionWidth + DigitWidth;
  localparam int unsigned ProductWidth = DistortionWidth + LengthWidth;
  localparam int unsigned DigitCountWidth = $clog2(Digits);

  if (LengthWidth % DigitWidth != 0) begin : gen_width_check
    $error("length width must be a whole number of digits");
  end

  if (Cfg.max_hull_points < 2) begin : gen_cfg_check
    $error("a hull needs room for two points");
  end

  typedef enum logic [1:0] {
    SlopeIdle,
    SlopeTriple,
    SlopeMultiply,
    SlopeCompare
  } slope_state_e;

  slope_state_e state_q;
  logic [DigitCountWidth-1:0] digit_q;
  logic [DistortionWidth-1:0] left_rise_q;
  logic [DistortionWidth-1:0] right_rise_q;
  logic [LengthWidth-1:0] left_run_q;
  logic [LengthWidth-1:0] right_run_q;
  logic [TripleWidth-1:0] left_triple_q;
  logic [TripleWidth-1:0] right_triple_q;
  logic [ProductWidth-1:0] left_product_q;
  logic [ProductWidth-1:0] right_product_q;
  logic [TripleWidth-1:0] left_triple;
  logic [TripleWidth-1:0] right_triple;
  logic [TripleWidth-1:0] left_first;
  logic [TripleWidth-1:0] right_first;
  logic [TripleWidth-1:0] left_next;
  logic [TripleWidth-1:0] right_next;
  logic [TripleWidth-1:0] left_term_q;
  logic [TripleWidth-1:0] right_term_q;
  logic done_q;
  logic remove_q;

  function automatic logic [TripleWidth-1:0] digit_term(input logic [DigitWidth-1:0] digit,
                                                        input logic [DistortionWidth-1:0] rise,
                                                        input logic [TripleWidth-1:0] triple);
    case (digit)
      2'd0: return '0;
      2'd1: return TripleWidth'(rise);
      2'd2: return TripleWidth'(rise) << 1;
      default: return triple;
    endcase
  endfunction

  // left product is rise(prev, top) * run(top, next), right the other pair
  assign left_triple = TripleWidth'(left_rise_q) + (TripleWidth'(left_rise_q) << 1);
  assign right_triple = TripleWidth'(right_rise_q) + (TripleWidth'(right_rise_q) << 1);

  // Each partial product is chosen one clock ahead of its add, so the digit
  // select and its fan-out stay out of the accumulator's carry path.
  assign left_first = digit_term(right_run_q[LengthWidth-1-:DigitWidth], left_rise_q, left_triple);
  assign right_first = digit_term(
      left_run_q[LengthWidth-1-:DigitWidth], right_rise_q, right_triple
  );
  assign left_next = digit_term(
      right_run_q[LengthWidth-DigitWidth-1-:DigitWidth], left_rise_q, left_triple_q
  );
  assign right_next = digit_term(
      left_run_q[LengthWidth-DigitWidth-1-:DigitWidth], right_rise_q, right_triple_q
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SlopeIdle;
      digit_q <= '0;
      left_rise_q <= '0;
      right_rise_q <= '0;
      left_run_q <= '0;
      right_run_q <= '0;
      left_triple_q <= '0;
      right_triple_q <= '0;
      left_term_q <= '0;
      right_term_q <= '0;
      left_product_q <= '0;
      right_product_q <= '0;
      done_q <= 1'b0;
      remove_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      unique case (state_q)
        SlopeIdle: begin
          if (start_i) begin
            left_rise_q <= top_i.distortion - prev_i.distortion;
            right_rise_q <= next_i.distortion - top_i.distortion;
            left_run_q <= top_i.length - prev_i.length;
            right_run_q <= next_i.length - top_i.length;
            state_q <= SlopeTriple;
          end
        end
        SlopeTriple: begin
          left_triple_q <= left_triple;
          right_triple_q <= right_triple;
          left_term_q <= left_first;
          right_term_q <= right_first;
          left_product_q <= '0;
          right_product_q <= '0;
          digit_q <= '0;
          state_q <= SlopeMultiply;
        end
        SlopeMultiply: begin
          left_product_q <= (left_product_q << DigitWidth) + ProductWidth'(left_term_q);
          right_product_q <= (right_product_q << DigitWidth) + ProductWidth'(right_term_q);
          left_term_q <= left_next;
          right_term_q <= right_next;
          left_run_q <= left_run_q << DigitWidth;
          right_run_q <= right_run_q << DigitWidth;
          digit_q <= digit_q + 1'b1;
          if (digit_q == DigitCountWidth'(Digits - 1)) begin
            state_q <= SlopeCompare;
          end
        end
        SlopeCompare: begin
          remove_q <= (left_product_q <= right_product_q);
          done_q   <= 1'b1;
          state_q  <= SlopeIdle;
        end
      endcase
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
