package lmj_crc32_ref_pkg;

  localparam int unsigned Bytes = lmj_pkg::AxiStrbWidth;
  localparam int unsigned ShortBytes = 12;
  localparam logic [31:0] Polynomial = 32'hedb8_8320;
  localparam logic [31:0] Seed = 32'hffff_ffff;

  typedef logic [Bytes*8-1:0] word_t;

  // reflected crc one bit at a time, lowest byte and bit first
  function automatic logic [31:0] crc_serial(input logic [31:0] state, input word_t data,
                                             input int unsigned count);
    logic [31:0] crc;
    logic feedback;
    crc = state;
    for (int unsigned index = 0; index < Bytes * 8; index++) begin
      if (index < count * 8) begin
        feedback = crc[0] ^ data[index];
        crc = crc >> 1;
        if (feedback) crc = crc ^ Polynomial;
      end
    end
    return crc;
  endfunction

endpackage
