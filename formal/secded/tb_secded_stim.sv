module tb_secded_stim #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 4000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned CodeWidth = DataWidth + lmj_secded_pkg::check_bits(DataWidth);
  localparam int unsigned PositionWidth = $clog2(CodeWidth);

  logic [DataWidth-1:0] data;
  logic [PositionWidth-1:0] first;
  logic [PositionWidth-1:0] second;
  logic single_checked;
  logic double_checked;

  lmj_secded_formal #(
      .DataWidth(DataWidth)
  ) u_formal (
      .clk_i           (clk_i),
      .data_i          (data),
      .first_i         (first),
      .second_i        (second),
      .single_checked_o(single_checked),
      .double_checked_o(double_checked)
  );

  tb_random::generator random = new(Seed);
  int unsigned singles = 0;
  int unsigned doubles = 0;
  int unsigned check_flips = 0;

  always @(posedge clk_i) begin
    if (single_checked) singles <= singles + 1;
    if (double_checked) doubles <= doubles + 1;
    if (single_checked && 32'(first) >= DataWidth) check_flips <= check_flips + 1;
  end

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    data = '0;
    first = '0;
    second = '0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      for (int unsigned chunk = 0; chunk < DataWidth; chunk += 32) begin
        data = (data << 32) | DataWidth'(random.next());
      end
      // positions past the code word now and then, which the properties must ignore
      first  = PositionWidth'(random.below(random.chance(95) ? CodeWidth : (1 << PositionWidth)));
      second = PositionWidth'(random.below(random.chance(95) ? CodeWidth : (1 << PositionWidth)));
    end
    @(negedge clk_i);

    passed_o = singles + doubles + Cycles;
    if (singles < Cycles / 2 || doubles < Cycles / 2) begin
      $display("width %0d: %0d single and %0d double flips", DataWidth, singles, doubles);
      failed_o++;
    end
    if (check_flips == 0) begin
      $display("width %0d: no check bit flipped", DataWidth);
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
