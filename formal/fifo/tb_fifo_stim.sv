module tb_fifo_stim #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4,
    parameter bit UseSram = 1'b0,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PhaseCycles = 400;

  logic flush;
  logic in_valid;
  logic [Width-1:0] in_data;
  logic out_ready;
  logic pick;
  logic in_ready;
  logic out_valid;
  logic [Width-1:0] out_data;
  logic [CountWidth-1:0] count;
  logic checked;

  lmj_fifo_formal #(
      .Depth  (Depth),
      .Width  (Width),
      .UseSram(UseSram)
  ) u_formal (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready),
      .pick_i     (pick),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .count_o    (count),
      .checked_o  (checked)
  );

  tb_random::generator random = new(Seed);
  int unsigned checks = 0;
  int unsigned full_cycles = 0;
  int unsigned empty_cycles = 0;
  int unsigned flushes = 0;
  int unsigned push_percent;
  int unsigned pop_percent;

  // coverage of the corners the properties talk about
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (checked) checks <= checks + 1;
      if (count == CountWidth'(Depth)) full_cycles <= full_cycles + 1;
      if (count == '0) empty_cycles <= empty_cycles + 1;
      if (flush && count != '0) flushes <= flushes + 1;
    end
  end

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pick = 1'b0;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        case ((cycle / PhaseCycles) % 4)
          0: begin
            push_percent = 85;
            pop_percent  = 25;
          end
          1: begin
            push_percent = 25;
            pop_percent  = 85;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 100;
          end
          default: begin
            push_percent = random.below(101);
            pop_percent  = random.below(101);
          end
        endcase
      end
      @(negedge clk_i);
      in_valid = random.chance(push_percent);
      in_data = Width'(random.next());
      out_ready = random.chance(pop_percent);
      flush = (random.below(500) == 0);
      pick = random.chance(40);
    end

    // every property must have been exercised
    passed_o = checks;
    failed_o = 0;
    if (checks < Cycles / 100) begin
      $display("fifo %0d: only %0d tracked entries checked", Depth, checks);
      failed_o++;
    end
    if (full_cycles == 0) begin
      $display("fifo %0d: never full", Depth);
      failed_o++;
    end
    if (empty_cycles == 0) begin
      $display("fifo %0d: never empty", Depth);
      failed_o++;
    end
    if (flushes == 0) begin
      $display("fifo %0d: never flushed while holding entries", Depth);
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
