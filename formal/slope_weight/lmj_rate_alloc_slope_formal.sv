module lmj_rate_alloc_slope_formal
  import lmj_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           in_valid_i,
    input  logic                           in_first_i,
    input  logic                           in_tail_i,
    input  logic [        LengthWidth-1:0] in_length_i,
    input  logic [HullDistortionWidth-1:0] in_distortion_i,
    input  weight_t                        in_weight_i,
    // observation for the testbench
    output logic                           out_valid_o,
    output logic [           BinWidth-1:0] out_bin_o,
    output logic [           BinWidth-1:0] reference_bin_o,
    output weight_t                        out_weight_o,
    output logic [                    3:0] checked_o
);

  localparam logic [BinWidth-1:0] TopBin = BinWidth'(SlopeBins - 1);
  localparam int unsigned WeightShift = $clog2(WeightBinStep);

  typedef struct packed {
    logic    opens;
    logic    tail_seen;
    weight_t weight;
  } tag_t;

  // record of each beat
  logic accept;
  logic open_q;
  logic first_q;
  logic tail_q;
  weight_t weight_q;
  tag_t in_tag;

  assign accept = in_valid_i && !flush_i;
  assign in_tag = '{opens: first_q && !in_first_i,
                    tail_seen: !in_first_i && (tail_q || in_tail_i),
                    weight: in_weight_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      first_q <= 1'b0;
      tail_q <= 1'b0;
      weight_q <= '0;
    end else if (flush_i) begin
      open_q <= 1'b0;
      first_q <= 1'b0;
    end else if (in_valid_i) begin
      open_q <= 1'b1;
      first_q <= in_first_i;
      tail_q <= !in_first_i && (tail_q || in_tail_i);
      if (in_first_i) weight_q <= in_weight_i;
    end
  end

  // weighted unit and the same beats at priority 0
  logic reference_valid;
  logic reference_tail;
  tag_t out_tag;
  tag_t reference_tag;
  logic out_tail;
  logic [LengthWidth-1:0] out_bytes;
  logic [LengthWidth-1:0] out_length;
  logic [LengthWidth-1:0] reference_bytes;
  logic [LengthWidth-1:0] reference_length;
  logic busy;
  logic reference_busy;

  lmj_rate_alloc_slope #(
      .user_t(tag_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .in_valid_i     (in_valid_i),
      .in_first_i     (in_first_i),
      .in_tail_i      (in_tail_i),
      .in_length_i    (in_length_i),
      .in_distortion_i(in_distortion_i),
      .in_weight_i    (in_weight_i),
      .in_user_i      (in_tag),
      .out_valid_o    (out_valid_o),
      .out_bin_o      (out_bin_o),
      .out_bytes_o    (out_bytes),
      .out_length_o   (out_length),
      .out_tail_o     (out_tail),
      .out_user_o     (out_tag),
      .busy_o         (busy)
  );

  lmj_rate_alloc_slope #(
      .user_t(tag_t)
  ) u_reference (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .in_valid_i     (in_valid_i),
      .in_first_i     (in_first_i),
      .in_tail_i      (in_tail_i),
      .in_length_i    (in_length_i),
      .in_distortion_i(in_distortion_i),
      .in_weight_i    ('0),
      .in_user_i      (in_tag),
      .out_valid_o    (reference_valid),
      .out_bin_o      (reference_bin_o),
      .out_bytes_o    (reference_bytes),
      .out_length_o   (reference_length),
      .out_tail_o     (reference_tail),
      .out_user_o     (reference_tag),
      .busy_o         (reference_busy)
  );

  logic unused_outputs;
  assign unused_outputs = ^{out_bytes, out_length, reference_bytes, reference_length, busy,
                            reference_busy};

  assign out_weight_o = out_tag.weight;

  // last bin out
  logic [BinWidth-1:0] last_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_bin_q <= TopBin;
    end else if (out_valid_o) begin
      last_bin_q <= out_bin_o;
    end
  end

  // the bin expected from the unweighted one
  logic [BinWidth:0] shifted;
  logic [BinWidth-1:0] expected_bin;

  assign shifted = (BinWidth + 1)'(reference_bin_o)
      + ((BinWidth + 1)'(out_tag.weight) << WeightShift);
  assign expected_bin = out_tag.tail_seen ? '0
      : (shifted > (BinWidth + 1)'(TopBin)) ? TopBin : shifted[BinWidth-1:0];

  logic order_ok;
  logic tail_ok;
  logic range_ok;
  logic range_step_ok;
  logic shift_ok;
  logic weight_ok;
  logic record_ok;

  assign order_ok = !(out_valid_o && !out_tag.opens) || (out_bin_o <= last_bin_q);
  assign tail_ok = !(out_valid_o && out_tail) || (out_bin_o == '0);
  assign range_ok = !out_valid_o || ((out_bin_o <= TopBin) && (out_bin_o >= reference_bin_o));
  assign range_step_ok = (out_valid_o == reference_valid)
      && (!out_valid_o || ((out_tail == reference_tail) && (out_tag == reference_tag)));
  assign shift_ok = !out_valid_o || (out_bin_o == expected_bin);

  // every record begins with its first point and keeps one priority
  assign record_ok = !accept || in_first_i || open_q;
  assign weight_ok = !accept || in_first_i || (in_weight_i == weight_q);

  assign checked_o = {out_valid_o && (out_bin_o == TopBin) && (reference_bin_o != TopBin),
                      out_valid_o && out_tail,
                      out_valid_o && !out_tag.opens && (out_bin_o < last_bin_q),
                      out_valid_o};

`ifdef FORMAL
  // reset in the first step only
  logic first_step_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_step_q <= 1'b0;
  end

  always_comb begin
    if (first_step_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  record_begins :
  assume property (@(posedge clk_i) !rst_ni || record_ok);

  record_weight :
  assume property (@(posedge clk_i) !rst_ni || weight_ok);

  order :
  assert property (@(posedge clk_i) !rst_ni || order_ok);

  tail :
  assert property (@(posedge clk_i) !rst_ni || tail_ok);

  range :
  assert property (@(posedge clk_i) !rst_ni || range_ok);

  range_step :
  assert property (@(posedge clk_i) !rst_ni || range_step_ok);

  shift :
  assert property (@(posedge clk_i) !rst_ni || shift_ok);
`else
  record_begins :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_ok)
  else $error("record without its first point");

  record_weight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) weight_ok)
  else $error("priority %0d within a record of priority %0d", in_weight_i, weight_q);

  order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok)
  else $error("bin rose from %0d to %0d within a record", last_bin_q, out_bin_o);

  tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_ok)
  else $error("tail segment in bin %0d", out_bin_o);

  range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) range_ok)
  else $error("bin %0d at priority %0d, %0d at priority 0", out_bin_o, out_tag.weight,
              reference_bin_o);

  range_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) range_step_ok)
  else $error("weighted and unweighted units out of step");

  shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shift_ok)
  else $error("bin %0d at priority %0d, expected %0d", out_bin_o, out_tag.weight, expected_bin);
`endif

endmodule
