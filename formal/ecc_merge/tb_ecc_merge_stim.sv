module tb_ecc_merge_stim #(
    parameter int unsigned Count  = 3,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  lmj_pkg::ecc_event_t [Count-1:0] events;
  lmj_pkg::ecc_event_t merged;
  logic checked;

  lmj_ecc_merge_formal #(
      .Count(Count)
  ) u_formal (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .events_i (events),
      .event_o  (merged),
      .checked_o(checked)
  );

  tb_random::generator random = new(Seed);
  int unsigned waited = 0;
  int unsigned longest = 0;

  always @(posedge clk_i) begin
    if (rst_ni && checked) waited <= waited + 1;
    for (int unsigned tag = 0; tag < 2 ** lmj_pkg::TagWidth; tag++) begin
      if (rst_ni && 32'(u_formal.waits_q[tag]) > longest) longest <= 32'(u_formal.waits_q[tag]);
    end
  end

  // quiet stretches with rare events, and bursts that name a stripe from most sources a clock
  initial begin
    int unsigned percent;
    done_o   = 1'b0;
    passed_o = 0;
    failed_o = 0;
    events   = '0;
    percent  = 5;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 300 == 0) percent = random.chance(30) ? 60 + random.below(41) : random.below(10);
      @(negedge clk_i);
      for (int unsigned source = 0; source < Count; source++) begin
        events[source].single = random.chance(percent);
        events[source].double = random.chance(percent);
        events[source].has_tag = events[source].double ? random.chance(90) : random.chance(5);
        events[source].tag = lmj_pkg::tag_t'(random.next());
      end
    end

    passed_o = waited;
    if (waited < Cycles / 20) begin
      $display("ecc merge %0d: a tag waited behind another in only %0d clocks", Count, waited);
      failed_o++;
    end
    if (longest < 2 ** lmj_pkg::TagWidth - 1) begin
      $display("ecc merge %0d: longest wait %0d clocks, the bound never reached", Count, longest);
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
