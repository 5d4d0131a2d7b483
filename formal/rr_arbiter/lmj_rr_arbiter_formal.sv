module lmj_rr_arbiter_formal #(
    parameter int unsigned Count = 4,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1,
    localparam int unsigned WaitWidth = $clog2(Count + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Count-1:0] request_i,
    input  logic                  enable_i,
    output logic [     Count-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o,
    output logic                  checked_o
);

  localparam logic [WaitWidth-1:0] MaxWait = WaitWidth'(Count - 1);

  lmj_rr_arbiter #(
      .Count(Count)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (request_i),
      .enable_i     (enable_i),
      .grant_o      (grant_o),
      .grant_index_o(grant_index_o)
  );

  // grants to others while a request waits
  logic [WaitWidth-1:0] waits_q[Count];
  logic any_grant;
  logic [Count-1:0] index_grant;

  assign any_grant   = (grant_o != '0);
  assign index_grant = Count'(1) << grant_index_o;
  assign checked_o   = any_grant;

  for (genvar requester = 0; requester < Count; requester++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waits_q[requester] <= '0;
      end else if (!request_i[requester] || grant_o[requester]) begin
        waits_q[requester] <= '0;
      end else if (any_grant && (waits_q[requester] != '1)) begin
        waits_q[requester] <= waits_q[requester] + 1'b1;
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

  one_grant :
  assert property (@(posedge clk_i) !rst_ni || ((grant_o & (grant_o - 1'b1)) == '0));

  grant_requested :
  assert property (@(posedge clk_i) !rst_ni || ((grant_o & ~request_i) == '0));

  grant_when_enabled :
  assert property (@(posedge clk_i) !rst_ni || (any_grant == (enable_i && (request_i != '0))));

  index_matches :
  assert property (@(posedge clk_i) !rst_ni || !any_grant || (grant_o == index_grant));

  for (genvar requester = 0; requester < Count; requester++) begin : gen_wait_check
    wait_bound :
    assert property (@(posedge clk_i) !rst_ni || (waits_q[requester] <= MaxWait));
  end
`else
  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("grants %b", grant_o);

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0)
  else $error("grant %b without request %b", grant_o, request_i);

  grant_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    any_grant == (enable_i && (request_i != '0)))
  else $error("grant %b for request %b, enable %b", grant_o, request_i, enable_i);

  index_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_grant |-> grant_o == index_grant)
  else $error("grant %b at index %0d", grant_o, grant_index_o);

  for (genvar requester = 0; requester < Count; requester++) begin : gen_wait_check
    wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waits_q[requester] <= MaxWait)
    else $error("request %0d passed over %0d times", requester, waits_q[requester]);
  end
`endif

endmodule
