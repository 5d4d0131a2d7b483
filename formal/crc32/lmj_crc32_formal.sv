module lmj_crc32_formal
  import lmj_crc32_ref_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  logic         first_i,
    input  logic         last_i,
    input  logic         short_i,
    input  word_t        data_i,
    output logic         crc_valid_o,
    output logic  [31:0] crc_o,
    output logic         checked_o
);

  lmj_crc32 u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (valid_i),
      .first_i    (first_i),
      .last_i     (last_i),
      .short_i    (short_i),
      .data_i     (data_i),
      .crc_valid_o(crc_valid_o),
      .crc_o      (crc_o)
  );

  // words in step with the unit's data term register
  logic        word_valid_q;
  logic        word_first_q;
  logic        word_short_q;
  word_t       word_q;
  logic  [1:0] last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_first_q <= 1'b0;
      word_short_q <= 1'b0;
      last_q <= '0;
    end else begin
      word_valid_q <= valid_i;
      word_first_q <= first_i;
      word_short_q <= short_i;
      last_q <= {last_q[0], valid_i && last_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      word_q <= data_i;
    end
  end

  // Rows of the whole word steps. The steps task proves them equal to the serial step
  // bit by bit and proves that the state's and the word's shares add up to the step.
  localparam chain_t Chain = chain_rows();
  localparam rows_t ShortRows = Chain[ShortBytes*8];
  localparam rows_t FullRows = Chain[DataWidth];
  localparam logic [31:0] ShortSeedShare = product(ShortRows, {DataWidth'(0), Seed});
  localparam logic [31:0] FullSeedShare = product(FullRows, {DataWidth'(0), Seed});

  // The word's share is registered with the word, as the unit registers its data term, so
  // that the two registers follow the same next-state function.
  logic [31:0] input_share;
  logic [31:0] word_share_q;
  logic [31:0] state_share;
  logic [31:0] step_next;
  logic [31:0] expected_q;

  always_comb begin
    input_share = short_i ? product(ShortRows, {data_i, 32'h0}) :
        product(FullRows, {data_i, 32'h0});
    if (first_i) begin
      input_share = input_share ^ (short_i ? ShortSeedShare : FullSeedShare);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      word_share_q <= input_share;
    end
  end

  assign state_share = word_short_q ? product(
      ShortRows, {DataWidth'(0), u_dut.state_q}
  ) : product(
      FullRows, {DataWidth'(0), u_dut.state_q}
  );
  assign step_next = word_first_q ? word_share_q : (state_share ^ word_share_q);

  // the state the reference expects from the unit's own state one clock earlier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= Seed;
    end else begin
      expected_q <= word_valid_q ? step_next : u_dut.state_q;
    end
  end

  assign checked_o = crc_valid_o;

  logic done_ok;
  logic crc_ok;
  logic state_ok;
  logic term_ok;

  assign done_ok = (crc_valid_o == last_q[1]);
  assign crc_ok = !crc_valid_o || (crc_o == ~expected_q);
  assign state_ok = (u_dut.state_q == expected_q);
  assign term_ok = (last_q[0] == (u_dut.term_valid_q && u_dut.term_last_q))
      && (word_valid_q == u_dut.term_valid_q) && (!word_valid_q || ((word_first_q == u_dut.term_first_q)
      && (word_short_q == u_dut.term_short_q) && (u_dut.term_q == word_share_q)));

`ifdef FORMAL
  // reset in the first step only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  done_follows_last :
  assert property (@(posedge clk_i) !rst_ni || done_ok);

  crc_matches :
  assert property (@(posedge clk_i) !rst_ni || crc_ok);

  state_matches :
  assert property (@(posedge clk_i) !rst_ni || state_ok);

  term_matches :
  assert property (@(posedge clk_i) !rst_ni || term_ok);
`else
  // the chain's own assertions, which the steps task proves apart
  logic [31:0] short_step;
  logic [31:0] full_step;

  lmj_crc32_chain u_chain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (word_valid_q),
      .inputs_i    ({word_q, word_first_q ? Seed : u_dut.state_q}),
      .short_step_o(short_step),
      .full_step_o (full_step)
  );

  // packet remainder of the serial reference, from the seed at each first word
  logic [31:0] packet_base;
  logic [31:0] packet_q;

  assign packet_base = word_first_q ? Seed : packet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_q <= Seed;
    end else if (word_valid_q) begin
      packet_q <= crc_serial(packet_base, word_q, word_short_q ? ShortBytes : Bytes);
    end
  end

  done_follows_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_ok)
  else $error("crc_valid_o %b, expected two clocks after the last word", crc_valid_o);

  crc_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_ok)
  else $error("crc %h, expected %h", crc_o, ~expected_q);

  state_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok)
  else $error("crc state %h, expected %h", u_dut.state_q, expected_q);

  term_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) term_ok)
  else $error("crc input register does not hold the last word");

  step_serial :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !word_valid_q || (step_next == (word_short_q ?
      short_step : full_step)))
  else $error("word step %h, chain %h %h", step_next, short_step, full_step);

  packet_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !crc_valid_o || (crc_o == ~packet_q))
  else $error("crc %h, serial reference %h", crc_o, ~packet_q);
`endif

endmodule
