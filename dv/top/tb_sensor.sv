module tb_sensor
  import lmj_pkg::*;
  import tb_top_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output axis_req_t req_o,
    input axis_rsp_t rsp_i
);

  localparam int Pixels = 512;

  // knobs, set by the testbench
  int unsigned rate_permille = 295;
  int fault_kind = FaultNone;
  int fault_line = -1;
  int fault_band = 0;
  int fault_length = 0;

  // counters
  longint unsigned beats = 0;
  longint unsigned cycle = 0;
  longint unsigned first_beat_cycle = 0;
  longint unsigned last_beat_cycle = 0;
  int unsigned cycles_out_of_reset = 0;
  bit stopped = 0;

  // An internal reset net that starts low has no edge, so the engine's flops behind it keep
  // their initial values until the first clock edge in reset. Checks start after that edge.
  bit armed = 0;
  always @(posedge clk_i) if (!rst_ni) armed <= 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles_out_of_reset <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycles_out_of_reset < 1000) cycles_out_of_reset <= cycles_out_of_reset + 1;
      if (req_o.tvalid && rsp_i.tready) begin
        if (beats == 0) first_beat_cycle <= cycle;
        last_beat_cycle <= cycle;
        beats <= beats + 1;
      end
    end
  end

  // reset drops the beat on the wire
  always @(negedge rst_ni) begin
    req_o   = '0;
    stopped = 1'b1;
  end

  initial req_o = '0;

  // one beat, driven on a falling edge and held until taken, after the gaps of the rate
  task automatic beat(input logic [13:0] sample, input bit first, input bit last);
    while (rst_ni && tb_random(
        1000
    ) >= rate_permille) begin
      req_o.tvalid = 1'b0;
      @(negedge clk_i);
    end
    if (!rst_ni || stopped) return;
    req_o.tdata  = {2'(tb_random(4)), sample};
    req_o.tuser  = first;
    req_o.tlast  = last;
    req_o.tvalid = 1'b1;
    @(posedge clk_i);
    while (rst_ni && !rsp_i.tready) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  task automatic idle();
    req_o.tvalid = 1'b0;
  endtask

  // lines [first_line, first_line + lines) of a prepared job, band-interleaved by line
  task automatic send_lines(input int slot, input int first_line, input int lines, input int bands,
                            input bit now = 1'b0);
    if (!now) @(negedge clk_i);
    stopped = 1'b0;
    for (int line = first_line; line < first_line + lines; line++) begin
      int band_lines;
      band_lines = bands;
      if (line == fault_line && fault_kind == FaultMissingBands) band_lines = fault_band;
      if (line == fault_line && fault_kind == FaultExtraBands) band_lines = bands + fault_length;
      for (int band = 0; band < band_lines; band++) begin
        int length;
        length = Pixels;
        if (line == fault_line && band == fault_band) begin
          if (fault_kind == FaultShort) length = fault_length;
          if (fault_kind == FaultLong) length = Pixels + fault_length;
        end
        for (int pixel = 0; pixel < length; pixel++) begin
          beat(14'(tb_sample(slot, line, band, pixel % Pixels)), band == 0 && pixel == 0,
               pixel == length - 1);
          if (stopped || !rst_ni) begin
            idle();
            return;
          end
        end
      end
    end
    idle();
  endtask

`ifndef SYNTHESIS
  int unsigned assert_failures = 0;

  // the sensor is never stalled once the engine is out of reset
  a_never_stalled :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed) cycles_out_of_reset >= 3 |-> rsp_i.tready)
  else begin
    assert_failures++;
    $error("%m: tready low outside reset");
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) armed && !rst_ni |-> !rsp_i.tready)
  else begin
    assert_failures++;
    $error("%m: tready high in reset");
  end
`endif

endmodule
