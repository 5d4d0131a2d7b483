module tb_ram_check #(
    parameter int unsigned Width = 24,
    parameter int unsigned Depth = 100,
    parameter bit TwoPort = 1'b0,
    parameter bit BankedByMsb = 1'b0,
    parameter int ExpectedMacro = -1,
    parameter int unsigned InjectPercent = 2,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  // stored word and tiling, worked out apart from the wrapper
  localparam int unsigned CodeWidth = Width + lmj_secded_pkg::check_bits(Width);
  localparam int unsigned TileDepth = BankedByMsb ? Depth / 2 : Depth;
  localparam bit UseFlops = CodeWidth * TileDepth <= lmj_ram_pkg::FlopLimitBits;
  localparam bit UseRegfiles = TwoPort && !BankedByMsb && !UseFlops;
  localparam int unsigned SpIndex = lmj_ram_pkg::sp_macro_select(TileDepth, CodeWidth);
  localparam int unsigned RfIndex = lmj_ram_pkg::rf_macro_select(Depth, CodeWidth);
  localparam int unsigned MacroDepth =
      UseRegfiles ? lmj_ram_pkg::RfDepth[RfIndex] : lmj_ram_pkg::SpDepth[SpIndex];
  localparam int unsigned MacroWidth =
      UseRegfiles ? lmj_ram_pkg::RfWidth[RfIndex] : lmj_ram_pkg::SpWidth[SpIndex];
  localparam int unsigned Rows = lmj_ram_pkg::ceil_div(TileDepth, MacroDepth);
  localparam int unsigned Columns = lmj_ram_pkg::ceil_div(CodeWidth, MacroWidth);
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned IndexWidth = $clog2(MacroWidth);

  if (BankedByMsb && (Depth != 2 ** AddrWidth)) begin : gen_bad_depth
    $error("the banked test needs a power of two depth");
  end

  logic rd_req;
  logic [AddrWidth-1:0] rd_addr;
  logic wr_req;
  logic [AddrWidth-1:0] wr_addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic ecc_single;
  logic ecc_double;

  if (TwoPort) begin : gen_1r1w
    lmj_ram_1r1w #(
        .Width      (Width),
        .Depth      (Depth),
        .BankedByMsb(BankedByMsb)
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_req_i    (rd_req),
        .rd_addr_i   (rd_addr),
        .rdata_o     (rdata),
        .wr_req_i    (wr_req),
        .wr_addr_i   (wr_addr),
        .wdata_i     (wdata),
        .ecc_single_o(ecc_single),
        .ecc_double_o(ecc_double)
    );
  end else begin : gen_sp
    lmj_ram_sp #(
        .Width(Width),
        .Depth(Depth)
    ) u_dut (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (rd_req || wr_req),
        .we_i        (wr_req),
        .addr_i      (wr_req ? wr_addr : rd_addr),
        .wdata_i     (wdata),
        .rdata_o     (rdata),
        .ecc_single_o(ecc_single),
        .ecc_double_o(ecc_double)
    );
  end

  // bit flips in the stored words
  event flip_request;
  int unsigned flip_bank;
  int unsigned flip_row;
  int unsigned flip_word;
  logic [CodeWidth-1:0] flip_mask;
  logic [MacroAddrWidth-1:0] flip_tile_word;

  assign flip_tile_word = MacroAddrWidth'(flip_word);

  if (UseFlops && !BankedByMsb && TwoPort) begin : gen_flip_1r1w_flops
    always @(flip_request) begin
      gen_1r1w.u_dut.gen_flops.storage_q[flip_word] <=
          gen_1r1w.u_dut.gen_flops.storage_q[flip_word] ^ flip_mask;
    end
  end else if (UseFlops && !BankedByMsb) begin : gen_flip_sp_flops
    always @(flip_request) begin
      gen_sp.u_dut.gen_flops.storage_q[flip_word] <=
          gen_sp.u_dut.gen_flops.storage_q[flip_word] ^ flip_mask;
    end
  end else if (UseFlops) begin : gen_flip_bank_flops
    for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
      always @(flip_request) begin
        if (flip_bank == bank) begin
          gen_1r1w.u_dut.gen_banks.gen_bank[bank].u_bank.gen_flops.storage_q[flip_word] <=
              gen_1r1w.u_dut.gen_banks.gen_bank[bank].u_bank.gen_flops.storage_q[flip_word]
              ^ flip_mask;
        end
      end
    end
  end else begin : gen_flip_macros
    for (genvar bank = 0; bank < (BankedByMsb ? 2 : 1); bank++) begin : gen_bank
      for (genvar row = 0; row < Rows; row++) begin : gen_row
        for (genvar column = 0; column < Columns; column++) begin : gen_column
          // the flips of one tile
          for (genvar index = 0; index < MacroWidth; index++) begin : gen_bit
            localparam int unsigned Position = column * MacroWidth + index;
            localparam logic [IndexWidth-1:0] Index = IndexWidth'(index);

            if (Position < CodeWidth && UseRegfiles) begin : gen_regfile
              always @(flip_request) begin
                if (flip_row == row && flip_mask[Position]) begin
                  gen_1r1w.u_dut.gen_regfiles.gen_row[row].gen_column[column].u_macro.gen_macro
                      .u_macro.flip_bit(
                      flip_tile_word, Index);
                end
              end
            end else if (Position < CodeWidth && TwoPort) begin : gen_bank_macro
              always @(flip_request) begin
                if (flip_bank == bank && flip_row == row && flip_mask[Position]) begin
                  gen_1r1w.u_dut.gen_banks.gen_bank[bank].u_bank.gen_macros.gen_row[row]
                      .gen_column[column].u_macro.gen_macro.u_macro.flip_bit(
                      flip_tile_word, Index);
                end
              end
            end else if (Position < CodeWidth) begin : gen_sp_macro
              always @(flip_request) begin
                if (flip_row == row && flip_mask[Position]) begin
                  gen_sp.u_dut.gen_macros.gen_row[row].gen_column[column].u_macro.gen_macro
                      .u_macro.flip_bit(
                      flip_tile_word, Index);
                end
              end
            end
          end
        end
      end
    end
  end

  tb_random::generator random = new(Seed);
  logic [Width-1:0] model[Depth];
  int unsigned flipped[Depth];
  logic [Width-1:0] expected;
  int unsigned expected_flips;
  bit expect_valid;
  bit read_q;
  bit expect_single_q;
  bit expect_double_q;
  int unsigned passed;
  int unsigned failed;
  int unsigned singles_seen;
  int unsigned doubles_seen;

  assign passed_o = passed;
  assign failed_o = failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $display("ram %0dx%0d: %s at %0t", Depth, Width, what, $time);
    end
  endtask

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'(random.next());
    end
    return word;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr(input int half);
    int unsigned low;
    int unsigned span;
    low  = 0;
    span = Depth;
    if (half == 0) span = 2 ** (AddrWidth - 1);
    if (half == 1) begin
      low  = 2 ** (AddrWidth - 1);
      span = Depth - low;
    end
    return AddrWidth'(low + random.below(span));
  endfunction

  // flip one or two distinct bits of a word, between edges
  task automatic inject(input int unsigned addr, input int unsigned first,
                        input int unsigned second, input bit two);
    int unsigned word;
    word = addr;
    flip_bank = 0;
    if (BankedByMsb) begin
      flip_bank = addr / TileDepth;
      word = addr % TileDepth;
    end
    flip_row = word / MacroDepth;
    flip_word = UseFlops ? word : word % MacroDepth;
    flip_mask = '0;
    flip_mask[first] = 1'b1;
    if (two) flip_mask[second] = 1'b1;
    ->flip_request;
    flipped[addr] = two ? 2 : 1;
  endtask

  task automatic inject_random(input int unsigned addr, input bit two);
    int unsigned first;
    int unsigned second;
    first  = random.below(CodeWidth);
    second = (first + 1 + random.below(CodeWidth - 1)) % CodeWidth;
    inject(addr, first, second, two);
  endtask

  task automatic idle_clock();
    @(negedge clk_i);
    rd_req = 1'b0;
    wr_req = 1'b0;
  endtask

  // stimulus between edges
  initial begin
    int unsigned target;
    done_o  = 1'b0;
    rd_req  = 1'b0;
    wr_req  = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wdata   = '0;
    passed  = 0;
    failed  = 0;
    for (int unsigned addr = 0; addr < Depth; addr++) flipped[addr] = 0;
    wait (rst_ni);

    // every word gets a value first
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      @(negedge clk_i);
      wr_req  = 1'b1;
      wr_addr = AddrWidth'(addr);
      wdata   = random_word();
    end

    // random traffic with random flips
    for (int unsigned step = 0; step < Cycles; step++) begin
      @(negedge clk_i);
      if (random.chance(InjectPercent)) begin
        target = random.below(Depth);
        if (flipped[target] == 0) inject_random(target, random.chance(50));
      end
      rd_req = random.chance(60);
      wr_req = random.chance(TwoPort ? 60 : 35);
      if (!TwoPort && rd_req && wr_req) rd_req = 1'b0;
      if (BankedByMsb && rd_req && wr_req) begin
        rd_addr = random_addr(random.below(2));
        wr_addr = random_addr(rd_addr[AddrWidth-1] ? 0 : 1);
      end else begin
        rd_addr = random_addr(-1);
        wr_addr = random.chance(20) ? rd_addr : random_addr(-1);
      end
      wdata = random_word();
    end
    idle_clock();

    // every bit position of the stored word, alone and with a neighbour
    if (InjectPercent != 0) begin
      for (int unsigned addr = 0; addr < Depth; addr++) begin
        for (int unsigned two = 0; two < 2; two++) begin
          @(negedge clk_i);
          rd_req  = 1'b0;
          wr_req  = 1'b1;
          wr_addr = AddrWidth'(addr);
          wdata   = random_word();
          idle_clock();
          inject(addr, addr % CodeWidth, (addr + 1) % CodeWidth, two[0]);
          rd_req  = 1'b1;
          rd_addr = AddrWidth'(addr);
        end
      end
    end
    idle_clock();
    repeat (3) @(negedge clk_i);
    done_o = 1'b1;
  end

  // reference array, read before write
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      read_q <= rd_req;
      expect_single_q <= read_q && (expected_flips == 1);
      expect_double_q <= read_q && (expected_flips == 2);
      if (rd_req) begin
        expected <= model[rd_addr];
        expected_flips <= flipped[rd_addr];
        expect_valid <= 1'b1;
      end
      if (wr_req) begin
        model[wr_addr]   = wdata;
        flipped[wr_addr] = 0;
      end
    end
  end

  // read data after the edge, held while idle, events a clock later
  always @(negedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (expect_valid && expected_flips < 2) begin
        check(rdata === expected, $sformatf("read %h, expected %h", rdata, expected));
      end
      check(ecc_single === expect_single_q, $sformatf("single error flag %b", ecc_single));
      check(ecc_double === expect_double_q, $sformatf("double error flag %b", ecc_double));
      if (ecc_single && expect_single_q) singles_seen++;
      if (ecc_double && expect_double_q) doubles_seen++;
    end
  end

  initial begin
    expect_valid = 1'b0;
    read_q = 1'b0;
    expected_flips = 0;
    expect_single_q = 1'b0;
    expect_double_q = 1'b0;
    singles_seen = 0;
    doubles_seen = 0;
  end

  // every position was hit by the sweep
  if (InjectPercent != 0) begin : gen_seen
    initial begin
      wait (done_o);
      check(singles_seen >= Depth && doubles_seen >= Depth, $sformatf(
            "only %0d single and %0d double errors seen", singles_seen, doubles_seen));
    end
  end

  // macro choice against the footprint table worked by hand
  if (ExpectedMacro >= 0 && !TwoPort) begin : gen_sp_choice
    initial begin
      wait (rst_ni);
      check(gen_sp.u_dut.gen_macros.MacroIndex == ExpectedMacro, "macro choice");
    end
  end else if (ExpectedMacro >= 0 && BankedByMsb) begin : gen_bank_choice
    initial begin
      wait (rst_ni);
      check(gen_1r1w.u_dut.gen_banks.gen_bank[0].u_bank.gen_macros.MacroIndex == ExpectedMacro,
            "bank macro choice");
    end
  end else if (ExpectedMacro >= 0) begin : gen_rf_choice
    initial begin
      wait (rst_ni);
      check(gen_1r1w.u_dut.RfIndex == ExpectedMacro, "regfile choice");
    end
  end

endmodule
