package lmj_crc32_ref_pkg;

  localparam int unsigned Bytes = lmj_pkg::AxiStrbWidth;
  localparam int unsigned ShortBytes = 12;
  localparam int unsigned DataWidth = Bytes * 8;
  localparam logic [31:0] Polynomial = 32'hedb8_8320;
  localparam logic [31:0] Seed = 32'hffff_ffff;

  typedef logic [DataWidth-1:0] word_t;

  // one step of the reflected shift register
  function automatic logic [31:0] crc_bit(input logic [31:0] state, input logic data);
    logic feedback;
    feedback = state[0] ^ data;
    return (state >> 1) ^ (feedback ? Polynomial : 32'h0);
  endfunction

  // lowest byte and bit first
  function automatic logic [31:0] crc_serial(input logic [31:0] state, input word_t data,
                                             input int unsigned count);
    logic [31:0] crc;
    crc = state;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      if (index < count * 8) crc = crc_bit(crc, data[index]);
    end
    return crc;
  endfunction

  // Inputs of a word step are {word, state}. Row r of a step's matrix marks the inputs whose
  // parity is bit r of the remainder after that step. The matrices come from the one-bit
  // step applied to rows, and the proof checks each one against crc_bit on the values.
  typedef logic [DataWidth+31:0] inputs_t;
  typedef inputs_t [31:0] rows_t;
  typedef rows_t [DataWidth:0] chain_t;

  function automatic chain_t chain_rows();
    chain_t  chain;
    inputs_t feedback;
    for (int unsigned row = 0; row < 32; row++) chain[0][row] = inputs_t'(1) << row;
    for (int unsigned step = 0; step < DataWidth; step++) begin
      feedback = chain[step][0] ^ (inputs_t'(1) << (32 + step));
      for (int unsigned row = 0; row < 32; row++) begin
        chain[step+1][row] = (row < 31) ? chain[step][row+1] : '0;
        if (Polynomial[row]) chain[step+1][row] = chain[step+1][row] ^ feedback;
      end
    end
    return chain;
  endfunction

  function automatic logic [31:0] product(input rows_t rows, input inputs_t inputs);
    logic [31:0] parity;
    for (int unsigned row = 0; row < 32; row++) parity[row] = ^(inputs & rows[row]);
    return parity;
  endfunction

endpackage
