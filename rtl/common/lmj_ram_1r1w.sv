module lmj_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter bit BankedByMsb = 1'b0,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic                 ecc_single_o,
    output logic                 ecc_double_o
);

  localparam int unsigned CodeWidth = Width + lmj_secded_pkg::check_bits(Width);
  localparam longint unsigned TotalBits = longint'(CodeWidth) * longint'(Depth);
  localparam bit UseFlops = TotalBits <= longint'(lmj_ram_pkg::FlopLimitBits);
  localparam int unsigned RfIndex = lmj_ram_pkg::rf_macro_select(Depth, CodeWidth);
  localparam int unsigned RfTiles = lmj_ram_pkg::ceil_div(
      Depth, lmj_ram_pkg::RfDepth[RfIndex]
  ) * lmj_ram_pkg::ceil_div(
      CodeWidth, lmj_ram_pkg::RfWidth[RfIndex]
  );

  if (UseFlops) begin : gen_flops
    logic [CodeWidth-1:0] storage_q[Depth];
    logic [CodeWidth-1:0] rcode_q;
    logic [CodeWidth-1:0] wcode;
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
        read_valid_q <= rd_req_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_req_i) begin
        storage_q[wr_addr_i] <= wcode;
      end
    end

    // read before write on the same address
    always_ff @(posedge clk_i) begin
      if (rd_req_i) begin
        rcode_q <= storage_q[rd_addr_i];
      end
    end

    lmj_ram_check #(
        .Width(Width)
    ) u_check (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (read_valid_q),
        .code_i      (rcode_q),
        .data_o      (rdata_o),
        .ecc_single_o(ecc_single_o),
        .ecc_double_o(ecc_double_o)
    );
  end else if (BankedByMsb) begin : gen_banks
    // the caller keeps reads and writes in opposite halves
    localparam int unsigned LowDepth = 2 ** (AddrWidth - 1);
    localparam int unsigned HighDepth = Depth - LowDepth;
    localparam int unsigned BankAddrWidth = AddrWidth - 1;

    logic rd_bank;
    logic wr_bank;
    logic read_bank_q;
    logic [1:0] bank_req;
    logic [1:0] bank_we;
    logic [BankAddrWidth-1:0] bank_addr[2];
    logic [Width-1:0] bank_rdata[2];
    logic [1:0] bank_ecc_single;
    logic [1:0] bank_ecc_double;
    logic [Width-1:0] hold_q;
    logic read_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= rd_req_i;
      end
    end


    assign rd_bank = rd_addr_i[AddrWidth-1];
    assign wr_bank = wr_addr_i[AddrWidth-1];

    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      localparam int unsigned BankDepth = (bank == 0) ? LowDepth : HighDepth;
      localparam int unsigned BankPortWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;

      assign bank_req[bank] = (wr_req_i && (wr_bank == 1'(bank)))
                            || (rd_req_i && (rd_bank == 1'(bank)));
      assign bank_we[bank] = wr_req_i && (wr_bank == 1'(bank));
      assign bank_addr[bank] = bank_we[bank] ? wr_addr_i[BankAddrWidth-1:0]
                                             : rd_addr_i[BankAddrWidth-1:0];

      lmj_ram_sp #(
          .Width(Width),
          .Depth(BankDepth)
      ) u_bank (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .req_i       (bank_req[bank]),
          .we_i        (bank_we[bank]),
          .addr_i      (BankPortWidth'(bank_addr[bank])),
          .wdata_i     (wdata_i),
          .rdata_o     (bank_rdata[bank]),
          .ecc_single_o(bank_ecc_single[bank]),
          .ecc_double_o(bank_ecc_double[bank])
      );
    end

    assign ecc_single_o = |bank_ecc_single;
    assign ecc_double_o = |bank_ecc_double;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= 1'b0;
      end else if (rd_req_i) begin
        read_bank_q <= rd_bank;
      end
    end

    // read data holds across idle clocks, as in lmj_ram_sp
    always_ff @(posedge clk_i) begin
      if (read_valid_q) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_o = read_valid_q ? bank_rdata[read_bank_q] : hold_q;

`ifndef SYNTHESIS
    assert_banks_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_i && wr_req_i |-> rd_bank != wr_bank)
    else $error("read and write in the same bank");
`endif
  end else if (RfTiles <= lmj_ram_pkg::RfMaxTiles) begin : gen_regfiles
    localparam int unsigned MacroDepth = lmj_ram_pkg::RfDepth[RfIndex];
    localparam int unsigned MacroWidth = lmj_ram_pkg::RfWidth[RfIndex];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Columns = lmj_ram_pkg::ceil_div(CodeWidth, MacroWidth);
    localparam int unsigned Rows = lmj_ram_pkg::ceil_div(Depth, MacroDepth);
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;
    localparam int unsigned PaddedAddrWidth = MacroAddrWidth + RowWidth;

    logic [PaddedAddrWidth-1:0] rd_padded_addr;
    logic [PaddedAddrWidth-1:0] wr_padded_addr;
    logic [RowWidth-1:0] rd_row;
    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] read_row_q;
    logic [CodeWidth-1:0] wcode;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] row_rdata[2**RowWidth];
    logic [CodeWidth-1:0] rcode;
    logic [CodeWidth-1:0] hold_q;
    logic read_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q <= 1'b0;
      end else begin
        read_valid_q <= rd_req_i;
      end
    end

    lmj_secded_enc #(
        .DataWidth(Width)
    ) u_enc (
        .data_i(wdata_i),
        .code_o(wcode)
    );

    // address split into row and macro word
    assign rd_padded_addr = PaddedAddrWidth'(rd_addr_i);
    assign wr_padded_addr = PaddedAddrWidth'(wr_addr_i);
    assign rd_row = (Rows > 1) ? rd_padded_addr[PaddedAddrWidth-1:MacroAddrWidth] : '0;
    assign wr_row = (Rows > 1) ? wr_padded_addr[PaddedAddrWidth-1:MacroAddrWidth] : '0;
    assign padded_wdata = PaddedWidth'(wcode);

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic row_rd_req;
      logic row_wr_req;

      assign row_rd_req = rd_req_i && (rd_row == RowWidth'(row_index));
      assign row_wr_req = wr_req_i && (wr_row == RowWidth'(row_index));

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        lmj_regfile_macro #(
            .MacroIndex(RfIndex)
        ) u_macro (
            .clk_i    (clk_i),
            .rd_req_i (row_rd_req),
            .rd_addr_i(rd_padded_addr[MacroAddrWidth-1:0]),
            .rdata_o  (row_rdata[row_index][column*MacroWidth+:MacroWidth]),
            .wr_req_i (row_wr_req),
            .wr_addr_i(wr_padded_addr[MacroAddrWidth-1:0]),
            .wdata_i  (padded_wdata[column*MacroWidth+:MacroWidth])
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
      end else if (rd_req_i) begin
        read_row_q <= rd_row;
      end
    end

    // the macros forget read data, so the wrapper holds it
    always_ff @(posedge clk_i) begin
      if (read_valid_q) begin
        hold_q <= rcode;
      end
    end

    assign rcode = read_valid_q ? row_rdata[read_row_q][CodeWidth-1:0] : hold_q;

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
  end else begin : gen_refused
    $error(
        "lmj_ram_1r1w %0dx%0d needs %0d regfile macros, past the limit of %0d",
        Depth,
        Width,
        RfTiles,
        lmj_ram_pkg::RfMaxTiles
    );
  end

`ifndef SYNTHESIS
  assert_rd_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_i |-> (longint'(rd_addr_i) < longint'(Depth)))
  else $error("ram read address %0d past depth %0d", rd_addr_i, Depth);

  assert_wr_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_i |-> (longint'(wr_addr_i) < longint'(Depth)))
  else $error("ram write address %0d past depth %0d", wr_addr_i, Depth);

  assert_control_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rd_req_i, wr_req_i}))
  else $error("ram control unknown");
`endif

endmodule
