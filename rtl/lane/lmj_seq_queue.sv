module lmj_seq_queue #(
    parameter int unsigned EntryWidth = 14,
    parameter int unsigned Depth = 16384,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  swap_i,
    input  logic                  rd_req_i,
    output logic [EntryWidth-1:0] rdata_o,
    output logic                  rd_more_o,
    input  logic                  wr_req_i,
    input  logic [EntryWidth-1:0] wdata_i,
    output logic [CountWidth-1:0] count_o,
    output logic [CountWidth-1:0] next_count_o,
    output logic                  ecc_single_o,
    output logic                  ecc_double_o
);

  // two entries a RAM word, so narrow entries fill the macro columns
  localparam int unsigned WordWidth = 2 * EntryWidth;
  localparam int unsigned Words = Depth / 2;
  localparam int unsigned WordAddrWidth = (Words > 1) ? $clog2(Words) : 1;

  if (Depth % 2 != 0) begin : gen_odd_depth
    $error("lmj_seq_queue needs an even depth, got %0d", Depth);
  end

  logic read_bank_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] next_count_q;
  logic [CountWidth-1:0] read_index_q;
  logic [WordWidth-1:0] bank_rdata[2];
  logic [WordWidth-1:0] write_word;
  logic [EntryWidth-1:0] low_entry_q;
  logic rdata_upper_q;
  logic [1:0] bank_ecc_single;
  logic [1:0] bank_ecc_double;
  logic rdata_bank_q;

  assign rd_more_o = read_index_q != count_q;
  assign count_o = count_q;
  assign next_count_o = next_count_q;

  // list pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
      count_q <= '0;
      next_count_q <= '0;
      read_index_q <= '0;
    end else if (clear_i) begin
      read_bank_q <= 1'b0;
      count_q <= '0;
      next_count_q <= '0;
      read_index_q <= '0;
    end else if (swap_i) begin
      read_bank_q <= !read_bank_q;
      count_q <= next_count_q;
      next_count_q <= '0;
      read_index_q <= '0;
    end else begin
      if (rd_req_i) begin
        read_index_q <= read_index_q + 1'b1;
      end
      if (wr_req_i) begin
        next_count_q <= next_count_q + 1'b1;
      end
    end
  end

  // An append writes the whole word, with the entry before it as the lower
  // half, because the macros have no write mask. An even append leaves the
  // upper half for the next one to fill.
  always_ff @(posedge clk_i) begin
    if (wr_req_i && !next_count_q[0]) begin
      low_entry_q <= wdata_i;
    end
  end

  assign write_word = {wdata_i, next_count_q[0] ? low_entry_q : wdata_i};

  // reads from the current bank, appends to the other. An odd read takes the
  // upper half of the word that the even read before it left in the bank.
  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    logic is_read_bank;
    logic bank_req;
    logic bank_we;
    logic [WordAddrWidth-1:0] bank_addr;

    assign is_read_bank = read_bank_q == 1'(bank);
    assign bank_req = is_read_bank ? (rd_req_i && !read_index_q[0]) : wr_req_i;
    assign bank_we = !is_read_bank;
    assign bank_addr = is_read_bank ? WordAddrWidth'(read_index_q >> 1)
                                    : WordAddrWidth'(next_count_q >> 1);

    lmj_ram_sp #(
        .Width(WordWidth),
        .Depth(Words)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (bank_req),
        .we_i        (bank_we),
        .addr_i      (bank_addr),
        .wdata_i     (write_word),
        .rdata_o     (bank_rdata[bank]),
        .ecc_single_o(bank_ecc_single[bank]),
        .ecc_double_o(bank_ecc_double[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_bank_q  <= 1'b0;
      rdata_upper_q <= 1'b0;
    end else if (rd_req_i) begin
      rdata_bank_q  <= read_bank_q;
      rdata_upper_q <= read_index_q[0];
    end
  end

  assign rdata_o = rdata_upper_q ? bank_rdata[rdata_bank_q][WordWidth-1:EntryWidth]
                                 : bank_rdata[rdata_bank_q][EntryWidth-1:0];

  // memory errors
  logic ecc_single_q;
  logic ecc_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_single_q <= 1'b0;
      ecc_double_q <= 1'b0;
    end else begin
      ecc_single_q <= |bank_ecc_single;
      ecc_double_q <= |bank_ecc_double;
    end
  end

  assign ecc_single_o = ecc_single_q;
  assign ecc_double_o = ecc_double_q;

`ifndef SYNTHESIS
  assert_read_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i |-> rd_more_o)
  else $error("read of an empty queue");

  assert_write_in_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_i |-> next_count_q < CountWidth'(Depth))
  else $error("queue append past its depth %0d", Depth);

  assert_swap_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (swap_i || clear_i) |-> !rd_req_i && !wr_req_i)
  else $error("queue swapped during an access");

  assert_read_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_index_q <= count_q)
  else $error("queue read past the current list");
`endif

endmodule
