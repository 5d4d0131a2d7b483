module tb;

  import lmj_pkg::*;
  import lmj_weight_caps_ref_pkg::*;

  localparam int unsigned Jobs = 2000;

  logic clk;
  logic rst_n;
  logic clear;
  logic start;
  weight_table_t table_in;
  logic [BandCountWidth-1:0] bands;
  logic [7:0] cap;
  logic busy;
  logic done;
  weight_caps_t caps;
  logic [3:0] checked;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_ctrl_weight_caps_formal u_formal (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .start_i(start),
      .table_i(table_in),
      .bands_i(bands),
      .cap_i  (cap),
      .busy_o (busy),
      .done_o (done),
      .caps_o (caps),
      .checked_o(checked)
  );

  tb_random::generator random = new(45);
  int unsigned runs = 0;
  int unsigned clears = 0;
  int unsigned restarts = 0;
  int unsigned held = 0;
  int unsigned top_caps = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (checked[0]) runs <= runs + 1;
      if (checked[1]) top_caps <= top_caps + 1;
      if (checked[2]) clears <= clears + 1;
      if (checked[3]) held <= held + 1;
    end
  end

  // the proofs take restoring division as the reference, so check it against the quotient
  // for every cap, band count and S between B and 8B
  function automatic int unsigned check_division();
    int unsigned wrong;
    dividend_t dividend;
    wrong = 0;
    for (int unsigned segments = 1; segments <= WeightRegs; segments++) begin
      for (int unsigned cube_cap = 0; cube_cap < 256; cube_cap++) begin
        dividend = dividend_t'(cube_cap * segments * 16 * 8);
        for (int unsigned sum = segments * 16; sum <= segments * 128; sum++) begin
          if ((divide(dividend, sum_t'(sum)) != dividend_t'(int'(dividend) / sum))
              || (int'(divide(dividend, sum_t'(sum))) >= (1 << WeightCapWidth))) begin
            if (wrong < 8) begin
              $display("restoring division of %0d by %0d gives %0d", dividend, sum,
                       divide(dividend, sum_t'(sum)));
            end
            wrong++;
          end
        end
      end
    end
    return wrong;
  endfunction

  // all cubes at one priority, a few raised, or at random
  function automatic weight_table_t draw_table();
    weight_table_t drawn;
    int unsigned kind;
    kind = random.below(4);
    for (int unsigned segment = 0; segment < WeightRegs; segment++) begin
      drawn[segment] = random.next();
    end
    case (kind)
      0: drawn = {WeightRegs{{16{2'(random.below(Weights))}}}};
      1: begin
        drawn = '0;
        for (int unsigned cube = 0; cube < 8; cube++) begin
          drawn[random.below(WeightRegs)][2*random.below(16)+:2] = 2'(random.below(Weights));
        end
      end
      default: ;
    endcase
    return drawn;
  endfunction

  initial begin
    int unsigned failed;
    int unsigned wrong;

    failed = 0;
    wrong = check_division();
    if (wrong != 0) begin
      $display("%0d quotients wrong", wrong);
      failed++;
    end

    rst_n = 1'b0;
    clear = 1'b0;
    start = 1'b0;
    table_in = '0;
    bands = BandCountWidth'(16);
    cap = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned job = 0; job < Jobs; job++) begin
      @(negedge clk);
      start = 1'b1;
      table_in = draw_table();
      bands = BandCountWidth'(16 * (1 + random.below(WeightRegs)));
      cap = random.chance(10) ? (random.chance(50) ? 8'd0 : 8'd255) : 8'(random.next());
      @(negedge clk);
      start = 1'b0;
      table_in = draw_table();
      bands = BandCountWidth'(random.next());
      cap = 8'(random.next());

      // cut by clear or by another start now and then
      repeat (random.below(30)) begin
        @(negedge clk);
        if (busy && random.chance(3)) begin
          clear = 1'b1;
          @(negedge clk);
          clear = 1'b0;
        end
      end
      if (random.chance(5)) begin
        restarts++;
        continue;
      end
      while (busy) @(negedge clk);
      repeat (random.below(4)) @(negedge clk);

      if (job == Jobs / 2) begin
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    repeat (30) @(posedge clk);

    if (runs < Jobs / 2 || clears < 20 || restarts < 20 || held < Jobs / 2 || top_caps < 100)
    begin
      $display("%0d runs, %0d clears, %0d restarts, %0d held, %0d nonzero top caps", runs,
               clears, restarts, held, top_caps);
      failed++;
    end
    $display("%0d passed, %0d failed", runs, failed);
    $finish;
  end

endmodule
