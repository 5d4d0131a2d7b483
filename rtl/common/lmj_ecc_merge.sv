module lmj_ecc_merge #(
    parameter int unsigned Count = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  lmj_pkg::ecc_event_t [Count-1:0] events_i,
    output lmj_pkg::ecc_event_t             event_o
);

  localparam int unsigned Tags = 2 ** lmj_pkg::TagWidth;

  logic single;
  logic double;
  logic [Tags-1:0] named;
  logic [Tags-1:0] owed;
  logic [Tags-1:0] sent;
  lmj_pkg::tag_t sent_tag;
  logic [Tags-1:0] owed_q;
  lmj_pkg::ecc_event_t event_q;

  // counts of the clock, and every stripe named in it
  always_comb begin
    single = 1'b0;
    double = 1'b0;
    named  = '0;
    for (int unsigned source = 0; source < Count; source++) begin
      single = single || events_i[source].single;
      double = double || events_i[source].double;
      if (events_i[source].has_tag) begin
        named[events_i[source].tag] = 1'b1;
      end
    end
  end

  assign owed = owed_q | named;

  // An event names one stripe, so stripes named in one clock are sent one a clock, in
  // turn over the tags. A tag named again while it waits is sent once, which flags and
  // logs the same stripe as sending it twice.
  lmj_rr_arbiter #(
      .Count(Tags)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (owed),
      .enable_i     (1'b1),
      .grant_o      (sent),
      .grant_index_o(sent_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q  <= '0;
      event_q <= '0;
    end else begin
      owed_q  <= owed & ~sent;
      event_q <= '{single: single, double: double, has_tag: owed != '0, tag: sent_tag};
    end
  end

  assign event_o = event_q;

`ifndef SYNTHESIS
  localparam int unsigned WaitWidth = lmj_pkg::TagWidth + 1;

  logic [WaitWidth-1:0] wait_q[Tags];

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[tag] <= '0;
      end else begin
        wait_q[tag] <= owed_q[tag] && !sent[tag] ? wait_q[tag] + 1'b1 : '0;
      end
    end

    assert_tag_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[tag] < WaitWidth'(Tags - 1))
    else $error("stripe tag %0d waited %0d clocks after its first", tag, wait_q[tag]);
  end
`endif

endmodule
