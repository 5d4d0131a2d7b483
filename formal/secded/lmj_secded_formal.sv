module lmj_secded_formal #(
    parameter  int unsigned DataWidth     = 64,
    localparam int unsigned CodeWidth     = DataWidth + lmj_secded_pkg::check_bits(DataWidth),
    localparam int unsigned PositionWidth = $clog2(CodeWidth)
) (
    input  logic                     clk_i,
    input  logic [    DataWidth-1:0] data_i,
    input  logic [PositionWidth-1:0] first_i,
    input  logic [PositionWidth-1:0] second_i,
    output logic                     single_checked_o,
    output logic                     double_checked_o
);

  typedef logic [CodeWidth-1:0] code_t;

  // one code word, clean and with one and two bits flipped
  code_t code;
  code_t first_mask;
  code_t second_mask;
  code_t single_code;
  code_t double_code;

  lmj_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  assign first_mask  = code_t'(1) << first_i;
  assign second_mask = code_t'(1) << second_i;
  assign single_code = code ^ first_mask;
  assign double_code = code ^ first_mask ^ second_mask;

  logic [DataWidth-1:0] clean_data;
  logic                 clean_single;
  logic                 clean_double;
  logic [DataWidth-1:0] single_data;
  logic                 single_single;
  logic                 single_double;
  logic [DataWidth-1:0] double_data;
  logic                 double_single;
  logic                 double_double;

  lmj_secded_dec #(
      .DataWidth(DataWidth)
  ) u_clean (
      .code_i  (code),
      .data_o  (clean_data),
      .single_o(clean_single),
      .double_o(clean_double)
  );

  lmj_secded_dec #(
      .DataWidth(DataWidth)
  ) u_single (
      .code_i  (single_code),
      .data_o  (single_data),
      .single_o(single_single),
      .double_o(single_double)
  );

  lmj_secded_dec #(
      .DataWidth(DataWidth)
  ) u_double (
      .code_i  (double_code),
      .data_o  (double_data),
      .single_o(double_single),
      .double_o(double_double)
  );

  // data is free, so only the flags count after a double flip
  logic unused_double_data;
  assign unused_double_data = ^double_data;

  logic first_valid;
  logic second_valid;
  logic clean_ok;
  logic single_ok;
  logic double_ok;

  assign first_valid = 32'(first_i) < CodeWidth;
  assign second_valid = 32'(second_i) < CodeWidth && second_i != first_i;
  assign single_checked_o = first_valid;
  assign double_checked_o = first_valid && second_valid;

  assign clean_ok = (clean_data == data_i) && !clean_single && !clean_double;
  assign single_ok = !first_valid || ((single_data == data_i) && single_single && !single_double);
  assign double_ok = !(first_valid && second_valid) || (double_double && !double_single);

`ifdef FORMAL
  // no state, so the proof checks the expressions themselves rather than their sampled values
  logic unused_clock;
  assign unused_clock = clk_i;

  always_comb begin
    clean_passes : assert (clean_ok);
    single_corrected : assert (single_ok);
    double_detected : assert (double_ok);
  end
`else
  clean_passes :
  assert property (@(posedge clk_i) clean_ok)
  else
    $error(
        "width %0d: clean word %0h read as %0h, flags %b%b",
        DataWidth,
        data_i,
        clean_data,
        clean_single,
        clean_double
    );

  single_corrected :
  assert property (@(posedge clk_i) single_ok)
  else
    $error(
        "width %0d: bit %0d flipped in %0h read as %0h, flags %b%b",
        DataWidth,
        first_i,
        data_i,
        single_data,
        single_single,
        single_double
    );

  double_detected :
  assert property (@(posedge clk_i) double_ok)
  else
    $error(
        "width %0d: bits %0d and %0d flipped, flags %b%b",
        DataWidth,
        first_i,
        second_i,
        double_single,
        double_double
    );
`endif

endmodule
