module lmj_hold_check #(
    parameter type T = logic,
    parameter string Name = "channel"
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic ready_i,
    input T     data_i
);

`ifndef SYNTHESIS
  // compare against a register, because $stable misreads inputs driven between edges
  T held_q;
  logic waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= valid_i && !ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    held_q <= data_i;
  end

  assert_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q |-> valid_i)
  else $error("%s dropped valid before ready", Name);

  assert_payload_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q |-> data_i == held_q)
  else $error("%s changed its payload before ready", Name);
`else
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, valid_i, ready_i, data_i};
`endif

endmodule
