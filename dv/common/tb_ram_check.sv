module tb_ram_check #(
    parameter int unsigned Width = 24,
    parameter int unsigned Depth = 100,
    parameter bit TwoPort = 1'b0,
    parameter bit BankedByMsb = 1'b0,
    parameter int ExpectedMacro = -1,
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

  tb_random::generator random = new(Seed);
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  bit expect_valid;
  int unsigned passed;
  int unsigned failed;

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

  // stimulus between edges
  initial begin
    done_o  = 1'b0;
    rd_req  = 1'b0;
    wr_req  = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wdata   = '0;
    passed  = 0;
    failed  = 0;
    wait (rst_ni);

    // every word gets a value first
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      @(negedge clk_i);
      wr_req  = 1'b1;
      wr_addr = AddrWidth'(addr);
      wdata   = random_word();
    end

    for (int unsigned step = 0; step < Cycles; step++) begin
      @(negedge clk_i);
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
    @(negedge clk_i);
    rd_req = 1'b0;
    wr_req = 1'b0;
    repeat (3) @(negedge clk_i);
    done_o = 1'b1;
  end

  // reference array, read before write
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      if (rd_req) begin
        expected <= model[rd_addr];
        expect_valid <= 1'b1;
      end
      if (wr_req) begin
        model[wr_addr] = wdata;
      end
    end
  end

  // read data after the edge, held while idle
  always @(negedge clk_i) begin
    if (rst_ni && !done_o && expect_valid) begin
      check(rdata === expected, $sformatf("read %h, expected %h", rdata, expected));
      check(!ecc_single && !ecc_double, "ecc flag raised");
    end
  end

  initial expect_valid = 1'b0;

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
