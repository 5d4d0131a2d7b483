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

  // reference in step with the unit's state register
  logic         word_valid_q;
  logic         word_first_q;
  logic         word_short_q;
  word_t        word_q;
  logic  [31:0] reference_base;
  logic  [31:0] reference_next;
  logic  [31:0] reference_joint;
  logic  [31:0] reference_q;
  logic  [ 1:0] last_q;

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

  // The solver cannot show that a 128-bit crc step is linear in its state and data, so the
  // reference steps both parts apart and simulation compares that with the joint step.
  assign reference_base = word_first_q ? Seed : reference_q;
  assign reference_next = word_short_q ? crc_serial(
      reference_base, '0, ShortBytes
  ) ^ crc_serial(
      '0, word_q, ShortBytes
  ) : crc_serial(
      reference_base, '0, Bytes
  ) ^ crc_serial(
      '0, word_q, Bytes
  );
  assign reference_joint = word_short_q ? crc_serial(
      reference_base, word_q, ShortBytes
  ) : crc_serial(
      reference_base, word_q, Bytes
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= Seed;
    end else if (word_valid_q) begin
      reference_q <= reference_next;
    end
  end

  assign checked_o = crc_valid_o;

  logic done_ok;
  logic crc_ok;
  logic state_ok;
  logic term_ok;

  assign done_ok = (crc_valid_o == last_q[1]);
  assign crc_ok = !crc_valid_o || (crc_o == ~reference_q);
  assign state_ok = (u_dut.state_q == reference_q);
  assign term_ok = (last_q[0] == (u_dut.term_valid_q && u_dut.term_last_q))
      && (word_valid_q == u_dut.term_valid_q) && (!word_valid_q || ((word_first_q == u_dut.term_first_q)
      && (word_short_q == u_dut.term_short_q) && (u_dut.term_q == crc_serial(
      '0, word_q, word_short_q ? ShortBytes : Bytes
  ))));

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
  done_follows_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_ok)
  else $error("crc_valid_o %b, expected two clocks after the last word", crc_valid_o);

  crc_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_ok)
  else $error("crc %h, expected %h", crc_o, ~reference_q);

  state_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok)
  else $error("crc state %h, expected %h", u_dut.state_q, reference_q);

  term_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) term_ok)
  else $error("crc input register does not hold the last word");

  reference_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !word_valid_q || (reference_next == reference_joint))
  else $error("split reference %h, joint %h", reference_next, reference_joint);
`endif

endmodule
