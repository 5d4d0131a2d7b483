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

  localparam int unsigned DataWidth = Bytes * 8;
  localparam logic [31:0] Polynomial = 32'hedb8_8320;
  localparam logic [31:0] Seed = 32'hffff_ffff;

  typedef logic [31:0][31:0] state_matrix_t;
  typedef logic [31:0][DataWidth-1:0] data_matrix_t;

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

  // Row r of a matrix marks the input bits whose parity gives result bit r. The rows are
  // built at elaboration from the shift register, one input bit at a time, and the
  // products below are flat parity trees that synthesis can balance.
  function automatic state_matrix_t state_rows(input int unsigned count);
    state_matrix_t rows;
    logic [31:0] column;
    for (int unsigned place = 0; place < 32; place++) begin
      column = advance(32'(1) << place, '0, count);
      for (int unsigned row = 0; row < 32; row++) rows[row][place] = column[row];
    end
    return rows;
  endfunction

  function automatic data_matrix_t data_rows(input int unsigned count);
    data_matrix_t rows;
    logic [31:0] column;
    for (int unsigned place = 0; place < DataWidth; place++) begin
      column = advance('0, DataWidth'(1) << place, count);
      for (int unsigned row = 0; row < 32; row++) rows[row][place] = column[row];
    end
    return rows;
  endfunction

  localparam state_matrix_t FullState = state_rows(Bytes);
  localparam state_matrix_t ShortState = state_rows(ShortBytes);
  localparam data_matrix_t FullData = data_rows(Bytes);
  localparam data_matrix_t ShortData = data_rows(ShortBytes);
  localparam logic [31:0] FullSeed = advance(Seed, '0, Bytes);
  localparam logic [31:0] ShortSeed = advance(Seed, '0, ShortBytes);

  // data term
  logic        term_valid_q;
  logic        term_first_q;
  logic        term_last_q;
  logic        term_short_q;
  logic [31:0] term_q;
  logic [31:0] term_d;
  logic [31:0] full_term;
  logic [31:0] short_term;

  for (genvar row = 0; row < 32; row++) begin : g_term
    assign full_term[row]  = ^(data_i & FullData[row]);
    assign short_term[row] = ^(data_i & ShortData[row]);
  end

  // A first word starts from the seed, whose share is a constant, so it is added here and
  // the state register is left out of the first step.
  always_comb begin
    term_d = short_i ? short_term : full_term;
    if (first_i) begin
      term_d = term_d ^ (short_i ? ShortSeed : FullSeed);
    end
  end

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

  // state term, the only parity tree that closes on the state register
  logic [31:0] state_q;
  logic [31:0] state_d;
  logic [31:0] full_share;
  logic [31:0] short_share;
  logic        done_q;

  for (genvar row = 0; row < 32; row++) begin : g_share
    assign full_share[row]  = ^(state_q & FullState[row]);
    assign short_share[row] = ^(state_q & ShortState[row]);
  end

  // at most one share is kept, and none on a first word
  logic keep_full;
  logic keep_short;

  assign keep_full = !term_first_q && !term_short_q;
  assign keep_short = !term_first_q && term_short_q;
  assign state_d = (full_share & {32{keep_full}}) ^ (short_share & {32{keep_short}}) ^ term_q;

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
