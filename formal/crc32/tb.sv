module tb;

  import lmj_crc32_ref_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned PhaseCycles = 500;

  logic clk;
  logic rst_n;
  logic valid;
  logic first;
  logic last;
  logic short_word;
  word_t data;
  logic crc_valid;
  logic [31:0] crc;
  logic checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_crc32_formal u_formal (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid),
      .first_i    (first),
      .last_i     (last),
      .short_i    (short_word),
      .data_i     (data),
      .crc_valid_o(crc_valid),
      .crc_o      (crc),
      .checked_o  (checked)
  );

  tb_random::generator random = new(21);
  int unsigned packets = 0;
  int unsigned short_packets = 0;
  int unsigned single_word_packets = 0;

  always @(posedge clk) begin
    if (rst_n && checked) packets <= packets + 1;
  end

  initial begin
    int unsigned failed;
    int unsigned words;
    int unsigned gap_percent;
    word_t check_word;

    failed = 0;
    // the reference against the standard check value of "123456789"
    check_word = '0;
    for (int unsigned index = 0; index < 9; index++) begin
      check_word[index*8+:8] = 8'(8'h31 + index);
    end
    if (~crc_serial(Seed, check_word, 9) != 32'hcbf4_3926) begin
      $display("reference crc of 123456789 is %h", ~crc_serial(Seed, check_word, 9));
      failed++;
    end

    rst_n = 1'b0;
    valid = 1'b0;
    first = 1'b0;
    last = 1'b0;
    short_word = 1'b0;
    data = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    gap_percent = 0;
    for (int unsigned cycle = 0; cycle < Cycles;) begin
      words = 1 + random.below(random.chance(20) ? 1 : 12);
      for (int unsigned word = 0; word < words; word++) begin
        if (cycle % PhaseCycles == 0)
          gap_percent = (cycle / PhaseCycles % 2 == 0) ? 0 : random.below(60);
        while (random.chance(
            gap_percent
        )) begin
          @(negedge clk);
          valid = 1'b0;
          first = random.chance(50);
          last = random.chance(50);
          short_word = random.chance(50);
          data = {random.next64(), random.next64()};
          cycle++;
        end
        @(negedge clk);
        valid = 1'b1;
        first = (word == 0);
        last = (word == words - 1);
        short_word = last && random.chance(50);
        data = {random.next64(), random.next64()};
        cycle++;
      end
      if (short_word) short_packets++;
      if (words == 1) single_word_packets++;
      // a second reset in mid-stream
      if (cycle >= Cycles / 2 && cycle < Cycles / 2 + 16) begin
        @(negedge clk);
        valid = 1'b0;
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
        cycle += 32;
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (4) @(posedge clk);

    if (packets < 500) begin
      $display("only %0d packets checked", packets);
      failed++;
    end
    if (short_packets < 100 || single_word_packets < 100) begin
      $display("%0d short and %0d single-word packets", short_packets, single_word_packets);
      failed++;
    end
    $display("%0d passed, %0d failed", packets, failed);
    $finish;
  end

endmodule
