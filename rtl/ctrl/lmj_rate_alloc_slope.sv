module lmj_rate_alloc_slope #(
    parameter type user_t = logic
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     flush_i,
    input  logic                                     in_valid_i,
    input  logic                                     in_first_i,
    input  logic                                     in_tail_i,
    input  logic  [        lmj_pkg::LengthWidth-1:0] in_length_i,
    input  logic  [lmj_pkg::HullDistortionWidth-1:0] in_distortion_i,
    input  lmj_pkg::weight_t                         in_weight_i,
    input  user_t                                    in_user_i,
    output logic                                     out_valid_o,
    output logic  [           lmj_pkg::BinWidth-1:0] out_bin_o,
    output logic  [        lmj_pkg::LengthWidth-1:0] out_bytes_o,
    output logic  [        lmj_pkg::LengthWidth-1:0] out_length_o,
    output logic                                     out_tail_o,
    output user_t                                    out_user_o,
    output logic                                     busy_o
);

  import lmj_pkg::*;

  localparam int unsigned DistWidth = HullDistortionWidth;
  localparam int unsigned DistLeadWidth = $clog2(DistWidth);
  localparam int unsigned LenLeadWidth = $clog2(LengthWidth);
  localparam int unsigned MantissaWidth = 3;
  localparam int unsigned LogWidth = DistLeadWidth + MantissaWidth + 1;
  localparam logic [LengthWidth-1:0] PadMask = ~LengthWidth'(15);
  localparam logic [BinWidth-1:0] TopBin = BinWidth'(SlopeBins - 1);
  localparam logic [LogWidth:0] Offset = (LogWidth + 1)'(SlopeOffset);

  function automatic logic [DistLeadWidth-1:0] lead_dist(input logic [DistWidth-1:0] value);
    logic [DistLeadWidth-1:0] position;
    position = '0;
    for (int unsigned index = 0; index < DistWidth; index++) begin
      if (value[index]) position = DistLeadWidth'(index);
    end
    return position;
  endfunction

  function automatic logic [LenLeadWidth-1:0] lead_len(input logic [LengthWidth-1:0] value);
    logic [LenLeadWidth-1:0] position;
    position = '0;
    for (int unsigned index = 0; index < LengthWidth; index++) begin
      if (value[index]) position = LenLeadWidth'(index);
    end
    return position;
  endfunction

  // previous point of the record
  logic [LengthWidth-1:0] prev_length_q;
  logic [  DistWidth-1:0] prev_distortion_q;
  logic [LengthWidth-1:0] prev_padded_q;
  logic [LengthWidth-1:0] in_padded;

  assign in_padded = (in_length_i + LengthWidth'(15)) & PadMask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_length_q <= '0;
      prev_distortion_q <= '0;
      prev_padded_q <= '0;
    end else if (in_valid_i) begin
      prev_length_q <= in_length_i;
      prev_distortion_q <= in_distortion_i;
      prev_padded_q <= in_padded;
    end
  end

  // stage 1, length difference and the low half of the distortion difference
  localparam int unsigned HalfWidth = DistWidth / 2;

  logic s0_valid_q;
  logic s0_first_q;
  logic s0_tail_q;
  weight_t s0_weight_q;
  user_t s0_user_q;
  logic [LengthWidth-1:0] s0_length_q;
  logic [LengthWidth-1:0] s0_delta_length_q;
  logic [HalfWidth:0] s0_low_q;
  logic [HalfWidth-1:0] s0_high_q;
  logic [HalfWidth-1:0] s0_prev_high_q;
  logic [LengthWidth-1:0] s0_padded_q;
  logic [LengthWidth-1:0] s0_prev_padded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_first_q <= 1'b0;
      s0_tail_q <= 1'b0;
      s0_weight_q <= '0;
      s0_user_q <= '0;
      s0_length_q <= '0;
      s0_delta_length_q <= '0;
      s0_low_q <= '0;
      s0_high_q <= '0;
      s0_prev_high_q <= '0;
      s0_padded_q <= '0;
      s0_prev_padded_q <= '0;
    end else begin
      s0_valid_q <= in_valid_i && !flush_i;
      if (in_valid_i) begin
        s0_first_q <= in_first_i;
        s0_tail_q <= in_tail_i;
        s0_weight_q <= in_weight_i;
        s0_user_q <= in_user_i;
        s0_length_q <= in_length_i;
        s0_delta_length_q <= in_length_i - prev_length_q;
        s0_low_q <= {1'b0, in_distortion_i[HalfWidth-1:0]}
                  - {1'b0, prev_distortion_q[HalfWidth-1:0]};
        s0_high_q <= in_distortion_i[DistWidth-1:HalfWidth];
        s0_prev_high_q <= prev_distortion_q[DistWidth-1:HalfWidth];
        s0_padded_q <= in_padded;
        s0_prev_padded_q <= prev_padded_q;
      end
    end
  end

  // stage 2, the high half with the borrow of the low half
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_tail_q;
  weight_t s1_weight_q;
  user_t s1_user_q;
  logic [LengthWidth-1:0] s1_length_q;
  logic [LengthWidth-1:0] s1_delta_length_q;
  logic [DistWidth-1:0] s1_delta_distortion_q;
  logic [LengthWidth-1:0] s1_padded_q;
  logic [LengthWidth-1:0] s1_prev_padded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_tail_q <= 1'b0;
      s1_weight_q <= '0;
      s1_user_q <= '0;
      s1_length_q <= '0;
      s1_delta_length_q <= '0;
      s1_delta_distortion_q <= '0;
      s1_padded_q <= '0;
      s1_prev_padded_q <= '0;
    end else begin
      s1_valid_q <= s0_valid_q && !flush_i;
      if (s0_valid_q) begin
        s1_first_q <= s0_first_q;
        s1_tail_q <= s0_tail_q;
        s1_weight_q <= s0_weight_q;
        s1_user_q <= s0_user_q;
        s1_length_q <= s0_length_q;
        s1_delta_length_q <= s0_delta_length_q;
        s1_delta_distortion_q <= {
          s0_high_q - s0_prev_high_q - HalfWidth'(s0_low_q[HalfWidth]), s0_low_q[HalfWidth-1:0]
        };
        s1_padded_q <= s0_padded_q;
        s1_prev_padded_q <= s0_prev_padded_q;
      end
    end
  end

  // stage 3, leading ones and padded bytes
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_tail_q;
  weight_t s2_weight_q;
  user_t s2_user_q;
  logic [LengthWidth-1:0] s2_length_q;
  logic [LengthWidth-1:0] s2_delta_length_q;
  logic [DistWidth-1:0] s2_delta_distortion_q;
  logic [LenLeadWidth-1:0] s2_lead_length_q;
  logic [DistLeadWidth-1:0] s2_lead_distortion_q;
  logic [LengthWidth-1:0] s2_bytes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_tail_q <= 1'b0;
      s2_weight_q <= '0;
      s2_user_q <= '0;
      s2_length_q <= '0;
      s2_delta_length_q <= '0;
      s2_delta_distortion_q <= '0;
      s2_lead_length_q <= '0;
      s2_lead_distortion_q <= '0;
      s2_bytes_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q && !flush_i;
      if (s1_valid_q) begin
        s2_first_q <= s1_first_q;
        s2_tail_q <= s1_tail_q;
        s2_weight_q <= s1_weight_q;
        s2_user_q <= s1_user_q;
        s2_length_q <= s1_length_q;
        s2_delta_length_q <= s1_delta_length_q;
        s2_delta_distortion_q <= s1_delta_distortion_q;
        s2_lead_length_q <= lead_len(s1_delta_length_q);
        s2_lead_distortion_q <= lead_dist(s1_delta_distortion_q);
        s2_bytes_q <= s1_padded_q - s1_prev_padded_q;
      end
    end
  end

  // stage 4, quantized logarithms
  logic [DistWidth-1:0] distortion_aligned;
  logic [LengthWidth-1:0] length_aligned;
  logic [LogWidth-1:0] log_distortion;
  logic [LogWidth-1:0] log_length;

  // the three bits below the leading one, zero filled under bit 0
  assign distortion_aligned = s2_delta_distortion_q << (DistLeadWidth'(DistWidth - 1)
                                                       - s2_lead_distortion_q);
  assign length_aligned = s2_delta_length_q << (LenLeadWidth'(LengthWidth - 1) - s2_lead_length_q);
  assign log_distortion = {
    1'b0, s2_lead_distortion_q, distortion_aligned[DistWidth-2-:MantissaWidth]
  };
  assign log_length = LogWidth'({s2_lead_length_q, length_aligned[LengthWidth-2-:MantissaWidth]});

  logic s3_valid_q;
  logic s3_first_q;
  logic s3_tail_q;
  weight_t s3_weight_q;
  user_t s3_user_q;
  logic [LengthWidth-1:0] s3_length_q;
  logic [LengthWidth-1:0] s3_bytes_q;
  logic [LogWidth-1:0] s3_log_distortion_q;
  logic [LogWidth-1:0] s3_log_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_tail_q <= 1'b0;
      s3_weight_q <= '0;
      s3_user_q <= '0;
      s3_length_q <= '0;
      s3_bytes_q <= '0;
      s3_log_distortion_q <= '0;
      s3_log_length_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q && !flush_i;
      if (s2_valid_q) begin
        s3_first_q <= s2_first_q;
        s3_tail_q <= s2_tail_q;
        s3_weight_q <= s2_weight_q;
        s3_user_q <= s2_user_q;
        s3_length_q <= s2_length_q;
        s3_bytes_q <= s2_bytes_q;
        s3_log_distortion_q <= log_distortion;
        s3_log_length_q <= log_length;
      end
    end
  end

  // Stage 5, shifted bin and running minimum. The minimum starts every record at the top
  // bin, so a bin that the shift lifts past the histogram is clamped there without a
  // compare of its own.
  localparam int unsigned WeightShift = $clog2(WeightBinStep);

  logic [  LogWidth:0] bin_wide;
  logic [  LogWidth:0] weight_offset;
  logic [  LogWidth:0] bin;
  logic [BinWidth-1:0] min_q;
  logic [BinWidth-1:0] bin_min;

  assign weight_offset = Offset + ((LogWidth + 1)'(s3_weight_q) << WeightShift);
  assign bin_wide = (LogWidth + 1)'(s3_log_distortion_q) + weight_offset
                  - (LogWidth + 1)'(s3_log_length_q);
  assign bin = s3_tail_q ? '0 : bin_wide;
  assign bin_min = (bin < (LogWidth + 1)'(min_q)) ? bin[BinWidth-1:0] : min_q;

  logic out_valid_q;
  logic [BinWidth-1:0] out_bin_q;
  logic [LengthWidth-1:0] out_bytes_q;
  logic [LengthWidth-1:0] out_length_q;
  logic out_tail_q;
  user_t out_user_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_q <= TopBin;
      out_valid_q <= 1'b0;
      out_bin_q <= '0;
      out_bytes_q <= '0;
      out_length_q <= '0;
      out_tail_q <= 1'b0;
      out_user_q <= '0;
    end else begin
      out_valid_q <= s3_valid_q && !s3_first_q && !flush_i;
      if (s3_valid_q) begin
        min_q <= s3_first_q ? TopBin : bin_min;
        out_bin_q <= bin_min;
        out_bytes_q <= s3_bytes_q;
        out_length_q <= s3_length_q;
        out_tail_q <= s3_tail_q;
        out_user_q <= s3_user_q;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_bin_o = out_bin_q;
  assign out_bytes_o = out_bytes_q;
  assign out_length_o = out_length_q;
  assign out_tail_o = out_tail_q;
  assign out_user_o = out_user_q;
  assign busy_o = s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q || out_valid_q;

  logic unused_bits;
  assign unused_bits = ^{bin[LogWidth:BinWidth], distortion_aligned[DistWidth-1],
                         distortion_aligned[DistWidth-2-MantissaWidth:0],
                         length_aligned[LengthWidth-1], length_aligned[LengthWidth-2-MantissaWidth:0]};

`ifndef SYNTHESIS
  // only the priority's shift lifts a bin past the histogram
  assert_bin_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && !s3_first_q && !s3_tail_q
      |-> bin_wide - ((LogWidth + 1)'(s3_weight_q) << WeightShift) < (LogWidth + 1)'(SlopeBins))
  else $error("slope bin past the histogram");

  // a record keeps one priority from its first beat to its last
  assert_weight_per_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s3_valid_q && !s3_first_q |-> s3_weight_q == s2_weight_q || !s2_valid_q || s2_first_q)
  else $error("priority changed within a record");
`endif

endmodule
