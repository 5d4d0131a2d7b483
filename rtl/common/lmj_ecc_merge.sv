module lmj_ecc_merge #(
    parameter int unsigned Count = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  lmj_pkg::ecc_event_t [Count-1:0] events_i,
    output lmj_pkg::ecc_event_t             event_o
);

  lmj_pkg::ecc_event_t merged;
  lmj_pkg::ecc_event_t event_q;

  // the lowest source with a tagged double error names the stripe
  always_comb begin
    merged = '0;
    for (int source = Count - 1; source >= 0; source--) begin
      merged.single = merged.single || events_i[source].single;
      merged.double = merged.double || events_i[source].double;
      if (events_i[source].double && events_i[source].has_tag) begin
        merged.has_tag = 1'b1;
        merged.tag = events_i[source].tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= merged;
    end
  end

  assign event_o = event_q;

endmodule
