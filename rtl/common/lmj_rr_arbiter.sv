module lmj_rr_arbiter #(
    parameter int unsigned Count = 4,
    localparam int unsigned IndexWidth = (Count > 1) ? $clog2(Count) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Count-1:0] request_i,
    input  logic                  enable_i,
    output logic [     Count-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(Count - 1);
  localparam int unsigned PaddedCount = 2 ** IndexWidth;

  logic [PaddedCount-1:0] request_padded;
  logic [IndexWidth-1:0] last_q;
  logic [IndexWidth-1:0] candidate[Count];
  logic found;

  // Requests are padded to a power of two, so an index from a last winner that
  // reset cannot produce still reads a defined zero.
  assign request_padded = PaddedCount'(request_i);

  // search starts after the last winner
  for (genvar offset = 0; offset < Count; offset++) begin : gen_candidate
    localparam logic [IndexWidth:0] Step = (IndexWidth + 1)'(offset + 1);
    logic [IndexWidth:0] sum;

    assign sum = (IndexWidth + 1)'(last_q) + Step;
    assign candidate[offset] = (sum > (IndexWidth + 1)'(LastIndex))
                             ? IndexWidth'(sum - (IndexWidth + 1)'(Count)) : sum[IndexWidth-1:0];
  end

  always_comb begin
    found = 1'b0;
    grant_index_o = '0;
    for (int unsigned offset = 0; offset < Count; offset++) begin
      if (!found && request_padded[candidate[offset]]) begin
        found = 1'b1;
        grant_index_o = candidate[offset];
      end
    end
  end

  always_comb begin
    grant_o = '0;
    grant_o[grant_index_o] = found && enable_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= LastIndex;
    end else if (found && enable_i) begin
      last_q <= grant_index_o;
    end
  end

`ifndef SYNTHESIS
  assert_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o))
  else $error("arbiter granted more than one request");

  assert_granted_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0)
  else $error("arbiter granted an idle requester");

  assert_no_idle_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    enable_i && (request_i != '0) |-> grant_o != '0)
  else $error("arbiter left pending requests without a grant");
`endif

endmodule
