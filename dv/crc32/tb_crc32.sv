module tb;

  import lmj_pkg::*;

  import "DPI-C" function int unsigned tb_crc_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int unsigned Bytes = AxiStrbWidth;
  localparam int unsigned ShortBytes = 12;
  localparam int unsigned Packets = 400;
  localparam int unsigned Watchdog = 200_000;

  logic clk;
  logic rst_n;
  logic valid;
  logic first;
  logic last;
  logic short_word;
  logic [Bytes*8-1:0] data;
  logic crc_valid;
  logic [31:0] crc;

  int unsigned seed;
  int unsigned passed;
  int unsigned failed;
  int unsigned results;
  tb_random::generator random;

  // expected results, in the clock they are due
  logic [31:0] running;
  logic [31:0] due_crc[3];
  logic due_valid[3];
  logic fresh;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_crc32 u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .valid_i    (valid),
      .first_i    (first),
      .last_i     (last),
      .short_i    (short_word),
      .data_i     (data),
      .crc_valid_o(crc_valid),
      .crc_o      (crc)
  );

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic logic [31:0] serial(input logic [31:0] start, input logic [Bytes*8-1:0] word,
                                         input int unsigned count);
    logic [31:0] value;
    value = start;
    for (int unsigned index = 0; index < count; index++) value = tb_crc_byte(value, word[8*index+:8]);
    return value;
  endfunction

  // Outputs are checked as a consumer samples them at each edge, ahead of the
  // reference update, so the clock that ends with the first edge after reset counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid = '{default: 1'b0};
      fresh = 1'b1;
    end else begin
      check(crc_valid === due_valid[2], $sformatf("crc_valid_o %b, expected %b", crc_valid, due_valid[2]));
      if (due_valid[2]) begin
        check(crc === due_crc[2], $sformatf("crc %h, expected %h", crc, due_crc[2]));
        results++;
      end
      if (fresh) begin
        check(crc === 32'h0, $sformatf("crc %h before the first word after reset", crc));
      end

      due_valid[2] = due_valid[1];
      due_crc[2] = due_crc[1];
      due_valid[1] = 1'b0;
      if (valid) begin
        running = serial(first ? 32'hffff_ffff : running, data, short_word ? ShortBytes : Bytes);
        fresh = 1'b0;
        if (last) begin
          due_valid[1] = 1'b1;
          due_crc[1] = ~running;
        end
      end
    end
  end

  task automatic idle();
    valid = 1'b0;
    first = 1'bx;
    last = 1'bx;
    short_word = 1'bx;
    data = 'x;
  endtask

  task automatic drive_word(input int unsigned index, input int unsigned words);
    valid = 1'b1;
    first = (index == 0);
    last = (index + 1 == words);
    short_word = last && random.chance(50);
    for (int unsigned part = 0; part < Bytes / 4; part++) data[32*part+:32] = random.next();
  endtask

  // one packet of random words, the last one full or short
  task automatic send_packet(input int unsigned gap_percent, input int unsigned words);
    for (int unsigned index = 0; index < words; index++) begin
      while (random.chance(gap_percent)) begin
        @(negedge clk);
        idle();
      end
      @(negedge clk);
      drive_word(index, words);
    end
    @(negedge clk);
    idle();
  endtask

  // Reset is asserted in the given clock of the packet, counted from one, in place of
  // that clock's word. Stimulus and reset come from this one thread, so every
  // simulator draws the same numbers in the same order.
  task automatic send_cut_packet(input int unsigned words, input int unsigned cut);
    for (int unsigned index = 0; index < words; index++) begin
      @(negedge clk);
      if (index + 1 == cut) begin
        rst_n = 1'b0;
        idle();
        return;
      end
      drive_word(index, words);
    end
    @(negedge clk);
    rst_n = 1'b0;
    idle();
  endtask

  task automatic reset_for(input int unsigned clocks);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog after %0d clocks", Watchdog);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random = new(seed);
    passed = 0;
    failed = 0;
    results = 0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // quiet clocks after reset, then a packet in the first clock after the next reset
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    valid = 1'b1;
    first = 1'b1;
    last = 1'b1;
    short_word = 1'b0;
    data = {Bytes / 4{random.next()}};
    @(negedge clk);
    idle();
    repeat (4) @(negedge clk);

    // reference against the standard check value of "123456789"
    check(serial(32'hffff_ffff, {{(Bytes - 9) * 8{1'b0}}, 72'h39_3837_3635_3433_3231}, 9)
          == ~32'hcbf4_3926, "reference check value");

    // traffic with resets in mid-packet and in the clocks just after each packet
    for (int unsigned packet = 0; packet < Packets; packet++) begin
      send_packet(random.below(4) == 0 ? 50 : 0, 1 + random.below(6));
      if (packet % 40 == 17) begin
        send_cut_packet(8, 1 + random.below(6));
        repeat (1 + random.below(3)) @(negedge clk);
        rst_n = 1'b1;
        repeat (random.below(3)) @(negedge clk);
      end else if (packet % 40 == 31) begin
        @(negedge clk);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (4) @(negedge clk);

    check(results > Packets / 2, $sformatf("only %0d results", results));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
