module lmj_crc32 #(
    localparam int unsigned Bytes = lmj_pkg::AxiStrbWidth,
    localparam int unsigned ShortBytes = 12
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  logic               first_i,
    input  logic               last_i,
    input  logic               short_i,
    input  logic [Bytes*8-1:0] data_i,
    output logic               crc_valid_o,
    output logic [       31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hedb8_8320;
  localparam logic [31:0] Seed = 32'hffff_ffff;

  // reflected shift register over whole bytes, lowest byte first
  function automatic logic [31:0] advance(input logic [31:0] state, input logic [Bytes*8-1:0] data,
                                          input int unsigned count);
    logic [31:0] value;
    logic feedback;
    value = state;
    for (int unsigned bit_index = 0; bit_index < Bytes * 8; bit_index++) begin
      if (bit_index < count * 8) begin
        feedback = value[0] ^ data[bit_index];
        value = value >> 1;
        if (feedback) value = value ^ Polynomial;
      end
    end
    return value;
  endfunction

  // data term, linear in the word alone
  logic        term_valid_q;
  logic        term_first_q;
  logic        term_last_q;
  logic        term_short_q;
  logic [31:0] term_q;
  logic [31:0] term_d;

  assign term_d = short_i ? advance('0, data_i, ShortBytes) : advance('0, data_i, Bytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
      term_first_q <= 1'b0;
      term_last_q  <= 1'b0;
      term_short_q <= 1'b0;
    end else begin
      term_valid_q <= valid_i;
      term_first_q <= first_i;
      term_last_q  <= last_i;
      term_short_q <= short_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      term_q <= term_d;
    end
  end

  // state term closes the loop
  logic [31:0] state_q;
  logic [31:0] state_base;
  logic [31:0] state_d;
  logic        done_q;

  assign state_base = term_first_q ? Seed : state_q;
  assign state_d = (term_short_q ? advance(
      state_base, '0, ShortBytes
  ) : advance(
      state_base, '0, Bytes
  )) ^ term_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= Seed;
      done_q  <= 1'b0;
    end else begin
      done_q <= term_valid_q && term_last_q;
      if (term_valid_q) begin
        state_q <= state_d;
      end
    end
  end

  assign crc_valid_o = done_q;
  assign crc_o = ~state_q;

`ifndef SYNTHESIS
  assert_short_only_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i && short_i |-> last_i)
  else $error("short crc word before the end of a packet");

  assert_controls_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {valid_i, valid_i && first_i, valid_i && last_i}
  ))
  else $error("crc control unknown");
`endif

endmodule
