module lmj_crc32_chain
  import lmj_crc32_ref_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           enable_i,
    input  inputs_t        inputs_i,
    output logic    [31:0] short_step_o,
    output logic    [31:0] full_step_o
);

  localparam chain_t Chain = chain_rows();

  // remainder after each bit, as the parity of the rows of its step
  logic [DataWidth:0][31:0] remainder;
  logic [DataWidth-1:0] step_ok;
  logic start_ok;
  logic split_ok;

  for (genvar step = 0; step <= DataWidth; step++) begin : g_remainder
    assign remainder[step] = product(Chain[step], inputs_i);
  end

  assign start_ok = (remainder[0] == inputs_i[31:0]);

  for (genvar step = 0; step < DataWidth; step++) begin : g_step
    assign step_ok[step] = (remainder[step+1] == crc_bit(remainder[step], inputs_i[32+step]));
  end

  // a word step is the state's share plus the word's share
  inputs_t state_only;
  inputs_t word_only;
  logic [31:0] short_split;
  logic [31:0] full_split;

  assign state_only = {DataWidth'(0), inputs_i[31:0]};
  assign word_only = {inputs_i[DataWidth+31:32], 32'h0};
  assign short_split = product(
      Chain[ShortBytes*8], state_only
  ) ^ product(
      Chain[ShortBytes*8], word_only
  );
  assign full_split = product(Chain[DataWidth], state_only) ^ product(Chain[DataWidth], word_only);
  assign split_ok = (remainder[ShortBytes*8] == short_split) && (remainder[DataWidth] == full_split);

  assign short_step_o = remainder[ShortBytes*8];
  assign full_step_o = remainder[DataWidth];

`ifdef FORMAL
  // no state, so the proof checks the expressions themselves for every input
  always_comb begin
    start_matches : assert (start_ok);
    steps_match : assert (&step_ok);
    shares_add : assert (split_ok);
  end
`else
  start_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i || start_ok)
  else $error("first row set is not the state");

  steps_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i || (&step_ok))
  else $error("row sets disagree with the serial step at bits %b", ~step_ok);

  shares_add :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i || split_ok)
  else $error("state and word shares do not add up to the word step");
`endif

endmodule
