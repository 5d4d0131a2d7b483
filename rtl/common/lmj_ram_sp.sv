module lmj_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o,
    output logic                 ecc_single_o,
    output logic                 ecc_double_o
);

  localparam int unsigned CodeWidth = Width + lmj_secded_pkg::check_bits(Width);
  localparam longint unsigned TotalBits = longint'(CodeWidth) * longint'(Depth);

  logic [CodeWidth-1:0] wcode;
  logic [CodeWidth-1:0] rcode;
  logic read_valid_q;

  lmj_secded_enc #(
      .DataWidth(Width)
  ) u_enc (
      .data_i(wdata_i),
      .code_o(wcode)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= req_i && !we_i;
    end
  end

  if (TotalBits <= longint'(lmj_ram_pkg::FlopLimitBits)) begin : gen_flops
    logic [CodeWidth-1:0] storage_q[Depth];
    logic [CodeWidth-1:0] rcode_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        storage_q[addr_i] <= wcode;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rcode_q <= storage_q[addr_i];
      end
    end

    assign rcode = rcode_q;
  end else begin : gen_macros
    localparam int unsigned MacroIndex = lmj_ram_pkg::sp_macro_select(Depth, CodeWidth);
    localparam int unsigned MacroDepth = lmj_ram_pkg::SpDepth[MacroIndex];
    localparam int unsigned MacroWidth = lmj_ram_pkg::SpWidth[MacroIndex];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Columns = lmj_ram_pkg::ceil_div(CodeWidth, MacroWidth);
    localparam int unsigned Rows = lmj_ram_pkg::ceil_div(Depth, MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned PaddedAddrWidth = MacroAddrWidth + RowWidth;

    logic [PaddedAddrWidth-1:0] padded_addr;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[2**RowWidth];
    logic [CodeWidth-1:0] hold_q;

    // address split into row and macro word
    assign padded_addr = PaddedAddrWidth'(addr_i);
    assign macro_addr = padded_addr[MacroAddrWidth-1:0];
    assign row = (Rows > 1) ? padded_addr[PaddedAddrWidth-1:MacroAddrWidth] : '0;
    assign padded_wdata = PaddedWidth'(wcode);

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic row_req;

      assign row_req = req_i && (row == RowWidth'(row_index));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        lmj_ram_macro #(
            .MacroIndex(MacroIndex)
        ) u_macro (
            .clk_i  (clk_i),
            .req_i  (row_req),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(padded_wdata[column*MacroWidth+:MacroWidth]),
            .rdata_o(row_rdata[row_index][column*MacroWidth+:MacroWidth])
        );
      end
    end

    // rows past the last macro read as zero
    for (genvar row_index = Rows; row_index < 2 ** RowWidth; row_index++) begin : gen_spare_row
      assign row_rdata[row_index] = '0;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    // the macros forget read data, so the wrapper holds it
    always_ff @(posedge clk_i) begin
      if (read_valid_q) begin
        hold_q <= rcode;
      end
    end

    assign rcode = read_valid_q ? row_rdata[read_row_q][CodeWidth-1:0] : hold_q;
  end

  lmj_ram_check #(
      .Width(Width)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (read_valid_q),
      .code_i      (rcode),
      .data_o      (rdata_o),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o)
  );

`ifndef SYNTHESIS
  assert_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_i |-> (longint'(addr_i) < longint'(Depth)))
  else $error("ram address %0d past depth %0d", addr_i, Depth);

  assert_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      req_i
  ) && (!req_i || !$isunknown(
      {we_i, addr_i}
  )))
  else $error("ram control unknown");
`endif

endmodule
