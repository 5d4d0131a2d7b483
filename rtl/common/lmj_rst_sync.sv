module lmj_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  // asynchronous assert, synchronous release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

`ifndef SYNTHESIS
  property p_release_after_two;
    @(posedge clk_i) disable iff (!rst_ni) $rose(
        rst_no
    ) |-> $past(
        rst_ni, 2
    );
  endproperty

  assert_release :
  assert property (p_release_after_two)
  else $error("reset released less than two clocks after the input");
`endif

endmodule
