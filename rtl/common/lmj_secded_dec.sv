module lmj_secded_dec #(
    parameter  int unsigned DataWidth   = 32,
    localparam int unsigned HammingBits = lmj_secded_pkg::hamming_bits(DataWidth),
    localparam int unsigned CodeWidth   = DataWidth + HammingBits + 1
) (
    input  logic [CodeWidth-1:0] code_i,
    output logic [DataWidth-1:0] data_o,
    output logic                 single_o,
    output logic                 double_o
);

  localparam int unsigned LastPosition = DataWidth + HammingBits;

  typedef logic [HammingBits-1:0][DataWidth-1:0] masks_t;
  typedef logic [DataWidth-1:0][HammingBits-1:0] positions_t;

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

  function automatic positions_t build_positions();
    positions_t positions;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      positions[index] = HammingBits'(lmj_secded_pkg::data_position(index));
    end
    return positions;
  endfunction

  localparam masks_t Masks = build_masks();
  localparam positions_t Positions = build_positions();

  logic [DataWidth-1:0] data;
  logic [HammingBits-1:0] stored;
  logic [HammingBits-1:0] syndrome;
  logic parity;
  logic position_valid;

  assign data   = code_i[DataWidth-1:0];
  assign stored = code_i[DataWidth+:HammingBits];
  assign parity = ^code_i;

  for (genvar check = 0; check < HammingBits; check++) begin : gen_syndrome
    assign syndrome[check] = stored[check] ^ (^(data & Masks[check]));
  end

  for (genvar index = 0; index < DataWidth; index++) begin : gen_correct
    assign data_o[index] = data[index] ^ (parity && (syndrome == Positions[index]));
  end

  // An odd-parity syndrome past the last code position needs three or more flipped bits,
  // so it is reported as uncorrectable and nothing is corrected.
  assign position_valid = 32'(syndrome) <= LastPosition;

  assign single_o = parity && position_valid;
  assign double_o = (!parity && (syndrome != '0)) || (parity && !position_valid);

endmodule
