module tb_ecc_merge_check #(
    parameter int unsigned Count  = 6,
    parameter int unsigned Seed   = 31,
    parameter int unsigned Cycles = 5000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  lmj_pkg::ecc_event_t [Count-1:0] events;
  lmj_pkg::ecc_event_t merged;
  lmj_pkg::ecc_event_t expected;
  bit expect_valid;
  int unsigned passed;
  int unsigned failed;
  tb_random::generator random = new(Seed);

  assign passed_o = passed;
  assign failed_o = failed;

  lmj_ecc_merge #(
      .Count(Count)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(events),
      .event_o (merged)
  );

  // reference: any error counts, the first tagged double error names the stripe
  function automatic lmj_pkg::ecc_event_t reference(input lmj_pkg::ecc_event_t [Count-1:0] inputs);
    lmj_pkg::ecc_event_t result;
    bit named;
    result = '0;
    named  = 1'b0;
    for (int unsigned source = 0; source < Count; source++) begin
      if (inputs[source].single) result.single = 1'b1;
      if (inputs[source].double) result.double = 1'b1;
      if (!named && inputs[source].double && inputs[source].has_tag) begin
        named = 1'b1;
        result.has_tag = 1'b1;
        result.tag = inputs[source].tag;
      end
    end
    return result;
  endfunction

  initial begin
    done_o = 1'b0;
    events = '0;
    expect_valid = 1'b0;
    passed = 0;
    failed = 0;
    wait (rst_ni);
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(negedge clk_i);
      for (int unsigned source = 0; source < Count; source++) begin
        events[source].single = random.chance(20);
        events[source].double = !events[source].single && random.chance(20);
        events[source].has_tag = random.chance(70);
        events[source].tag = lmj_pkg::tag_t'(random.next());
      end
    end
    @(negedge clk_i);
    events = '0;
    repeat (2) @(negedge clk_i);
    done_o = 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      expected <= reference(events);
      expect_valid <= 1'b1;
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni && !done_o && expect_valid) begin
      if (merged.single === expected.single && merged.double === expected.double
          && merged.has_tag === expected.has_tag
          && (!expected.has_tag || merged.tag === expected.tag)) begin
        passed++;
      end else begin
        failed++;
        if (failed < 10) $display("ecc merge: %p, expected %p at %0t", merged, expected, $time);
      end
    end
  end

endmodule
