module lmj_ram_check #(
    parameter int unsigned Width = 32,
    localparam int unsigned CodeWidth = Width + lmj_secded_pkg::check_bits(Width)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [CodeWidth-1:0] code_i,
    output logic [    Width-1:0] data_o,
    output logic                 ecc_single_o,
    output logic                 ecc_double_o
);

  logic single;
  logic double;
  logic single_q;
  logic double_q;

  lmj_secded_dec #(
      .DataWidth(Width)
  ) u_dec (
      .code_i  (code_i),
      .data_o  (data_o),
      .single_o(single),
      .double_o(double)
  );

  // events count once per read, not while the word is held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_q <= 1'b0;
      double_q <= 1'b0;
    end else begin
      single_q <= valid_i && single;
      double_q <= valid_i && double;
    end
  end

  assign ecc_single_o = single_q;
  assign ecc_double_o = double_q;

`ifndef SYNTHESIS
  assert_events_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(single_q && double_q))
  else $error("single and double error on one read");
`endif

endmodule
