module lmj_secded_enc #(
    parameter  int unsigned DataWidth   = 32,
    localparam int unsigned HammingBits = lmj_secded_pkg::hamming_bits(DataWidth),
    localparam int unsigned CodeWidth   = DataWidth + HammingBits + 1
) (
    input  logic [DataWidth-1:0] data_i,
    output logic [CodeWidth-1:0] code_o
);

  typedef logic [HammingBits-1:0][DataWidth-1:0] masks_t;

  // data bits covered by each hamming bit
  function automatic masks_t build_masks();
    masks_t masks;
    masks = '0;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      for (int unsigned check = 0; check < HammingBits; check++) begin
        masks[check][index] = 1'(lmj_secded_pkg::data_position(index) >> check);
      end
    end
    return masks;
  endfunction

  // A data bit reaches the overall parity directly and once more through each Hamming bit that
  // covers it, so only bits covered by an even number of Hamming bits count. Taking the parity
  // from the data alone keeps it beside the Hamming bits instead of after them.
  function automatic logic [DataWidth-1:0] build_parity_mask();
    logic [DataWidth-1:0] mask;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      mask[index] = !(^HammingBits'(lmj_secded_pkg::data_position(index)));
    end
    return mask;
  endfunction

  localparam masks_t Masks = build_masks();
  localparam logic [DataWidth-1:0] ParityMask = build_parity_mask();

  logic [HammingBits-1:0] hamming;

  for (genvar check = 0; check < HammingBits; check++) begin : gen_check
    assign hamming[check] = ^(data_i & Masks[check]);
  end

  assign code_o = {^(data_i & ParityMask), hamming, data_i};

endmodule
