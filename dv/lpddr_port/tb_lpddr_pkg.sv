package tb_lpddr_pkg;

  import lmj_pkg::*;

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned MinReadLatency = 40;
  localparam int unsigned MaxReadLatency = 300;

  typedef logic [AxiDataWidth-1:0] beat_t;

  // one 4 KB page in eight answers with an error
  function automatic bit bad_page(input logic [AxiAddrWidth-1:0] addr);
    return addr[14:12] == 3'd7;
  endfunction

  // contents of a word never written since reset
  function automatic beat_t fresh_word(input logic [AxiAddrWidth-1:0] addr);
    logic [31:0] word;
    word = addr & ~32'(BeatBytes - 1);
    return {word ^ 32'h5a5a_0f0f, ~word, word * 32'd2654435761, word + 32'd17};
  endfunction

  function automatic beat_t apply_strobe(input beat_t old_word, input beat_t new_word,
                                         input logic [AxiStrbWidth-1:0] strobe);
    beat_t merged;
    merged = old_word;
    for (int unsigned byte_index = 0; byte_index < AxiStrbWidth; byte_index++) begin
      if (strobe[byte_index]) merged[byte_index*8+:8] = new_word[byte_index*8+:8];
    end
    return merged;
  endfunction

endpackage
