module lmj_ecc_merge_formal #(
    parameter int unsigned Count = 3,
    localparam int unsigned Tags = 2 ** lmj_pkg::TagWidth,
    localparam int unsigned WaitWidth = lmj_pkg::TagWidth + 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  lmj_pkg::ecc_event_t [Count-1:0] events_i,
    output lmj_pkg::ecc_event_t             event_o,
    output logic                            checked_o
);

  localparam logic [WaitWidth-1:0] MaxWait = WaitWidth'(Tags - 1);

  lmj_ecc_merge #(
      .Count(Count)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(events_i),
      .event_o (event_o)
  );

  // stripes named by the inputs and not yet sent
  logic [Tags-1:0] named;
  logic [Tags-1:0] shown;
  logic [Tags-1:0] owed_q;
  logic single;
  logic double;
  logic single_q;
  logic double_q;
  logic [WaitWidth-1:0] waits_q[Tags];

  always_comb begin
    named  = '0;
    single = 1'b0;
    double = 1'b0;
    for (int unsigned source = 0; source < Count; source++) begin
      if (events_i[source].has_tag) named[events_i[source].tag] = 1'b1;
      single = single || events_i[source].single;
      double = double || events_i[source].double;
    end
  end

  assign shown = event_o.has_tag ? Tags'(1) << event_o.tag : '0;
  assign checked_o = event_o.has_tag && (owed_q != shown);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      single_q <= 1'b0;
      double_q <= 1'b0;
    end else begin
      owed_q   <= (owed_q & ~shown) | named;
      single_q <= single;
      double_q <= double;
    end
  end

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waits_q[tag] <= '0;
      end else if (!owed_q[tag] || shown[tag]) begin
        waits_q[tag] <= '0;
      end else if (waits_q[tag] != '1) begin
        waits_q[tag] <= waits_q[tag] + 1'b1;
      end
    end
  end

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

  counts :
  assert property (@(posedge clk_i) !rst_ni || (event_o.single == single_q
                                                && event_o.double == double_q));

  sent_named :
  assert property (@(posedge clk_i) !rst_ni || ((shown & ~owed_q) == '0));

  sent_while_owed :
  assert property (@(posedge clk_i) !rst_ni || (event_o.has_tag == (owed_q != '0)));

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_wait_check
    wait_bound :
    assert property (@(posedge clk_i) !rst_ni || (waits_q[tag] <= MaxWait));
  end
`else
  counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    event_o.single == single_q && event_o.double == double_q)
  else $error("counts %b %b after %b %b", event_o.single, event_o.double, single_q, double_q);

  sent_named :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (shown & ~owed_q) == '0)
  else $error("tag %0d sent, named %b", event_o.tag, owed_q);

  sent_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_o.has_tag == (owed_q != '0))
  else $error("has_tag %b with tags %b waiting", event_o.has_tag, owed_q);

  for (genvar tag = 0; tag < Tags; tag++) begin : gen_wait_check
    wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waits_q[tag] <= MaxWait)
    else $error("tag %0d waited %0d clocks", tag, waits_q[tag]);
  end
`endif

endmodule
