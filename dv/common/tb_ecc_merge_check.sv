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

  localparam int unsigned Tags = 2 ** lmj_pkg::TagWidth;

  lmj_pkg::ecc_event_t [Count-1:0] events;
  lmj_pkg::ecc_event_t [Count-1:0] events_q;
  lmj_pkg::ecc_event_t merged;
  bit [Tags-1:0] owed;
  int unsigned waited[Tags];
  int unsigned longest_wait;
  int unsigned collisions;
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

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $display("ecc merge: %s at %0t", message, $time);
    end
  endfunction

  // Quiet stretches let waiting tags drain, and bursts name up to Count stripes a clock.
  initial begin
    int unsigned burst;
    done_o = 1'b0;
    events = '0;
    burst  = 0;
    wait (rst_ni);
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(negedge clk_i);
      if (burst == 0 && random.chance(2)) burst = 1 + random.below(3 * Tags);
      for (int unsigned source = 0; source < Count; source++) begin
        if (burst != 0) begin
          events[source].single  = random.chance(50);
          events[source].double  = random.chance(80);
          events[source].has_tag = events[source].double || random.chance(30);
        end else begin
          events[source].single  = random.chance(20);
          events[source].double  = !events[source].single && random.chance(10);
          events[source].has_tag = random.chance(events[source].double ? 70 : 5);
        end
        events[source].tag = lmj_pkg::tag_t'(random.next());
      end
      if (burst != 0) burst--;
    end
    @(negedge clk_i);
    events = '0;
    repeat (Tags + 2) @(negedge clk_i);
    done_o = 1'b1;
    $display("ecc merge: %0d clocks named two stripes or more, longest wait %0d clocks",
             collisions, longest_wait);
  end

  // Counts are the OR of the previous clock's events. A tag is sent only when an event named it
  // and it was not sent since, every waiting tag is sent within Tags clocks, and an output
  // without a tag leaves none waiting.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      owed <= '0;
      events_q <= '0;
      longest_wait <= 0;
      collisions <= 0;
      foreach (waited[tag]) waited[tag] <= 0;
    end else if (!done_o) begin
      bit [Tags-1:0] next_owed;
      bit single;
      bit double;
      int unsigned names;
      single = 1'b0;
      double = 1'b0;
      for (int unsigned source = 0; source < Count; source++) begin
        single |= events_q[source].single;
        double |= events_q[source].double;
      end
      check(merged.single === single && merged.double === double, $sformatf(
            "counts %p after events %p", merged, events_q));
      check(merged.has_tag === (owed != '0), $sformatf(
            "has_tag %b with tags %b waiting", merged.has_tag, owed));
      next_owed = owed;
      if (merged.has_tag === 1'b1) begin
        check(owed[merged.tag], $sformatf("tag %0d sent without an event naming it", merged.tag));
        next_owed[merged.tag] = 1'b0;
      end
      names = 0;
      for (int unsigned source = 0; source < Count; source++) begin
        if (events[source].has_tag && !next_owed[events[source].tag]) names++;
        if (events[source].has_tag) next_owed[events[source].tag] = 1'b1;
      end
      if (names > 1) collisions <= collisions + 1;
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (owed[tag] && next_owed[tag] && !(merged.has_tag && int'(merged.tag) == tag)) begin
          waited[tag] <= waited[tag] + 1;
          if (waited[tag] + 1 > longest_wait) longest_wait <= waited[tag] + 1;
          check(waited[tag] + 1 < Tags, $sformatf("tag %0d waited %0d clocks", tag, waited[tag] + 1
                ));
        end else begin
          waited[tag] <= 0;
        end
      end
      owed <= next_owed;
      events_q <= events;
    end
  end

endmodule
