module lmj_ctrl_weight_caps_formal
  import lmj_pkg::*;
  import lmj_weight_caps_ref_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  logic                      start_i,
    input  weight_table_t             table_i,
    input  logic [BandCountWidth-1:0] bands_i,
    input  logic [               7:0] cap_i,
    // observation for the testbench
    output logic                      busy_o,
    output logic                      done_o,
    output weight_caps_t              caps_o,
    output logic [               3:0] checked_o
);

  localparam int unsigned Columns = 16;
  localparam int unsigned SegmentShift = $clog2(Columns);
  localparam int unsigned TopWeight = Weights - 1;
  localparam int unsigned SegmentSumWidth = 8;
  localparam int unsigned AgeWidth = 5;
  localparam logic [AgeWidth-1:0] Latency = AgeWidth'(23);

  // the unit's state encoding, for the helpers
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateSum = 2'd1;
  localparam logic [1:0] StateDivide = 2'd2;
  localparam logic [1:0] StateCaps = 2'd3;

  lmj_ctrl_weight_caps u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear_i),
      .start_i(start_i),
      .table_i(table_i),
      .bands_i(bands_i),
      .cap_i  (cap_i),
      .busy_o (busy_o),
      .done_o (done_o),
      .caps_o (caps_o)
  );

  // job taken at start
  weight_table_t table_q;
  logic [BandCountWidth-1:0] bands_q;
  logic [7:0] cap_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      table_q <= table_i;
      bands_q <= bands_i;
      cap_q <= cap_i;
    end
  end

  // clocks since start, up to done or clear
  logic running_q;
  logic [AgeWidth-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      age_q <= '0;
    end else if (start_i) begin
      running_q <= 1'b1;
      age_q <= AgeWidth'(1);
    end else if (clear_i || (age_q == Latency)) begin
      running_q <= 1'b0;
    end else if (running_q) begin
      age_q <= age_q + 1'b1;
    end
  end

  // S by segments of 16 cubes, over the first B/16 segments
  logic [WeightRegs-1:0][SegmentSumWidth-1:0] segment_sums;
  logic [WeightRegs-1:0][SegmentSumWidth-1:0] segment_sums_q;
  logic [SumWidth-1:0] weight_sum;

  always_comb begin
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      segment_sums[segment] = '0;
      for (int unsigned column = 0; column < Columns; column++) begin
        segment_sums[segment] += SegmentSumWidth'(1) << table_i[segment][2*column+:WeightWidth];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) segment_sums_q <= segment_sums;
  end

  always_comb begin
    weight_sum = '0;
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      if (BandCountWidth'(segment) < bands_q[BandCountWidth-1:SegmentShift]) begin
        weight_sum += SumWidth'(segment_sums_q[segment]);
      end
    end
  end

  // cap x 2^w x B
  logic [Weights-1:0][DividendWidth-1:0] dividends;

  always_comb begin
    for (int unsigned weight = 0; weight < Weights; weight++) begin
      dividends[weight] = (DividendWidth'(cap_q) * DividendWidth'(bands_q)) << weight;
    end
  end

  // Restoring division of cap x 8B by S, one bit a clock in step with the unit's divider.
  // Its quotient shifted right by 3 - w is cap_w.
  logic [AgeWidth-1:0] step;
  logic [DividendWidth-1:0] reference_quotient_q;
  remainder_t reference_remainder_q;
  weight_caps_t expected_caps;

  assign step = age_q - AgeWidth'(2);

  always_ff @(posedge clk_i) begin
    if (running_q && (age_q == AgeWidth'(1))) begin
      reference_quotient_q <= dividends[TopWeight];
      reference_remainder_q <= '0;
    end else if (running_q && (age_q < Latency - AgeWidth'(1))) begin
      reference_quotient_q <= {reference_quotient_q[DividendWidth-2:0],
                               divide_fits(reference_remainder_q,
                                           reference_quotient_q[DividendWidth-1], weight_sum)};
      reference_remainder_q <= divide_step(reference_remainder_q,
                                           reference_quotient_q[DividendWidth-1], weight_sum);
    end
  end

  always_comb begin
    for (int unsigned weight = 0; weight < Weights; weight++) begin
      expected_caps[weight] = WeightCapWidth'(reference_quotient_q >> (TopWeight - weight));
    end
  end

  // caps held from done to the next start
  logic held_q;
  weight_caps_t held_caps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_caps_q <= '0;
    end else begin
      held_q <= !start_i && (done_o || held_q);
      if (done_o) held_caps_q <= caps_o;
    end
  end

  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  logic [Weights-1:0] cap_ok;
  logic latency_ok;
  logic busy_ok;
  logic clear_ok;
  logic hold_ok;
  logic job_ok;

  for (genvar weight = 0; weight < Weights; weight++) begin : gen_cap
    assign cap_ok[weight] = !done_o || (caps_o[weight] == expected_caps[weight]);
  end

  assign latency_ok = (done_o == (running_q && (age_q == Latency)));
  assign busy_ok = (busy_o == (running_q && (age_q < Latency)));
  assign clear_ok = !clear_q || (!busy_o && !done_o);
  assign hold_ok = !held_q || (caps_o == held_caps_q);

  // legal band counts, and start and clear never together
  function automatic logic legal(input logic [BandCountWidth-1:0] bands);
    return (bands[SegmentShift-1:0] == '0) && (bands >= BandCountWidth'(16))
        && (bands <= BandCountWidth'(256));
  endfunction

  assign job_ok = !start_i || (!clear_i && legal(bands_i));

  // helpers on the unit's state
  logic phase_ok;
  logic taken_ok;
  logic divide_ok;

  always_comb begin
    phase_ok = 1'b1;
    if (!running_q || (age_q == Latency)) begin
      phase_ok = (2'(u_dut.state_q) == StateIdle);
    end else if (age_q == AgeWidth'(1)) begin
      phase_ok = (2'(u_dut.state_q) == StateSum);
    end else if (age_q < Latency - AgeWidth'(1)) begin
      phase_ok = (2'(u_dut.state_q) == StateDivide) && (AgeWidth'(u_dut.step_q) == step);
    end else begin
      phase_ok = (2'(u_dut.state_q) == StateCaps);
    end
    phase_ok = phase_ok && (!running_q || ((age_q != '0) && (age_q <= Latency)))
        && (u_dut.done_q == (running_q && (age_q == Latency)));
  end

  always_comb begin
    taken_ok = legal(bands_q) && (BandCountWidth'(u_dut.segments_q) == (bands_q >> SegmentShift))
        && (u_dut.cap_q == cap_q);
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      taken_ok = taken_ok && (u_dut.segment_sums_q[segment] == segment_sums_q[segment])
          && (segment_sums_q[segment] >= SegmentSumWidth'(Columns))
          && (segment_sums_q[segment] <= SegmentSumWidth'(Columns << TopWeight));
    end
    taken_ok = !busy_o || taken_ok;
  end

  always_comb begin
    divide_ok = 1'b1;
    if (running_q && (age_q > AgeWidth'(1)) && (age_q < Latency)) begin
      divide_ok = (u_dut.divisor_q == weight_sum)
          && (u_dut.remainder_q == reference_remainder_q)
          && (u_dut.quotient_q == reference_quotient_q);
    end
  end

  assign checked_o = {held_q && start_i, clear_i && busy_o, done_o && (caps_o[TopWeight] != '0),
                      done_o};

`ifdef FORMAL
  // reset in the first step only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  job :
  assume property (@(posedge clk_i) !rst_ni || job_ok);

  cap0 :
  assert property (@(posedge clk_i) !rst_ni || cap_ok[0]);

  cap1 :
  assert property (@(posedge clk_i) !rst_ni || cap_ok[1]);

  cap2 :
  assert property (@(posedge clk_i) !rst_ni || cap_ok[2]);

  cap3 :
  assert property (@(posedge clk_i) !rst_ni || cap_ok[3]);

  latency :
  assert property (@(posedge clk_i) !rst_ni || latency_ok);

  latency_busy :
  assert property (@(posedge clk_i) !rst_ni || busy_ok);

  clear :
  assert property (@(posedge clk_i) !rst_ni || clear_ok);

  hold :
  assert property (@(posedge clk_i) !rst_ni || hold_ok);

  helper_phase :
  assert property (@(posedge clk_i) !rst_ni || phase_ok);

  helper_taken :
  assert property (@(posedge clk_i) !rst_ni || taken_ok);

  helper_divide :
  assert property (@(posedge clk_i) !rst_ni || divide_ok);
`else
  // the floor by products, apart from the division above
  logic [Weights-1:0] product_ok;

  for (genvar weight = 0; weight < Weights; weight++) begin : gen_product
    logic [31:0] low;
    assign low = 32'(caps_o[weight]) * 32'(weight_sum);
    assign product_ok[weight] = !done_o || ((low <= 32'(dividends[weight]))
        && (32'(dividends[weight]) < low + 32'(weight_sum)));
  end

  job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_ok)
  else $error("start with %0d bands or with clear", bands_i);

  cap0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_ok[0])
  else $error("cap at priority 0 is %0d, expected %0d", caps_o[0], expected_caps[0]);

  cap1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_ok[1])
  else $error("cap at priority 1 is %0d, expected %0d", caps_o[1], expected_caps[1]);

  cap2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_ok[2])
  else $error("cap at priority 2 is %0d, expected %0d", caps_o[2], expected_caps[2]);

  cap3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_ok[3])
  else $error("cap at priority 3 is %0d, expected %0d", caps_o[3], expected_caps[3]);

  cap_product :
  assert property (@(posedge clk_i) disable iff (!rst_ni) product_ok == '1)
  else $error("caps %p are not the floor of cap x 2^w x B / %0d", caps_o, weight_sum);

  latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latency_ok)
  else $error("done %b, %0d clocks after start", done_o, age_q);

  latency_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_ok)
  else $error("busy %b, %0d clocks after start", busy_o, age_q);

  clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_ok)
  else $error("busy or done after clear");

  hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_ok)
  else $error("caps changed after done");

  helper_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_ok)
  else $error("unit state %0d, %0d clocks after start", u_dut.state_q, age_q);

  helper_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_ok)
  else $error("unit holds another table, band count or cap");

  helper_divide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_ok)
  else $error("divider step %0d holds remainder %0d, expected %0d", step, u_dut.remainder_q,
              reference_remainder_q);
`endif

endmodule
