module tb_fifo_check #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 5,
    parameter bit UseSram = 1'b0,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000,
    parameter bit CheckRate = 1'b0,
    parameter int unsigned InjectPercent = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned MaxLatency = 6;

  typedef struct packed {
    logic [Width-2:0] body;
    logic flag;
  } entry_t;

  logic flush;
  logic in_valid;
  logic in_ready;
  entry_t in_data;
  logic out_valid;
  logic out_ready;
  entry_t out_data;
  logic [CountWidth-1:0] count;

  if (UseSram) begin : gen_sram
    logic ecc_single;
    logic ecc_double;

    lmj_fifo_sram #(
        .T    (entry_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count),
        .out_error_o(),
        .out_error_first_o(),
        .error_dropped_o(),
        .ecc_single_o(ecc_single),
        .ecc_double_o(ecc_double)
    );

    if (InjectPercent == 0) begin : gen_no_flips
      // nothing flips a stored bit here, so no memory error may be reported
      assert_no_ecc_event :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        ecc_single === 1'b0 && ecc_double === 1'b0)
      else $error("memory error reported");
    end else begin : gen_flips
      // One bit of a word is flipped at most once between writes, so every error is
      // correctable and the data checks below must still pass.
      localparam int unsigned RamDepth = Depth / 2;
      localparam int unsigned CodeWidth = 2 * Width + lmj_secded_pkg::check_bits(2 * Width);

      tb_random::generator flip_random = new(Seed + 100);
      bit flipped[RamDepth];
      int unsigned singles_seen;

      initial begin
        singles_seen = 0;
        for (int unsigned word = 0; word < RamDepth; word++) flipped[word] = 1'b0;
      end

      always @(negedge clk_i) begin
        int unsigned word;
        int unsigned index;
        if (rst_ni && !done_o && flip_random.chance(InjectPercent)) begin
          word  = flip_random.below(RamDepth);
          index = flip_random.below(CodeWidth);
          if (!flipped[word]) begin
            flipped[word] = 1'b1;
            u_dut.u_ram.gen_flops.storage_q[word][index] <=
                ~u_dut.u_ram.gen_flops.storage_q[word][index];
          end
        end
      end

      always @(posedge clk_i) begin
        if (rst_ni && u_dut.u_ram.req_i && u_dut.u_ram.we_i) flipped[u_dut.u_ram.addr_i] = 1'b0;
        if (rst_ni && ecc_single) singles_seen++;
      end

      assert_no_double :
      assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_double === 1'b0)
      else $error("uncorrectable error from single flips");

      initial begin
        wait (done_o);
        check(singles_seen != 0, "no corrected error seen");
        $display("fifo %0dx%0d: %0d corrected errors", Depth, Width, singles_seen);
      end
    end
  end else begin : gen_fifo
    lmj_fifo #(
        .T    (entry_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  // flop storage answers at once, the ram path takes a few clocks
  localparam bit Exact = !UseSram && (Depth * Width <= 4096);

  tb_random::generator random = new(Seed);
  entry_t model[$];
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned flush_percent;
  int unsigned wait_cycles;
  int unsigned full_wait;
  bit rate_phase;
  int unsigned rate_stalls;
  int unsigned rate_cycles;

  assign passed_o = passed;
  assign failed_o = failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) $display("fifo %0dx%0d: %s at cycle %0d", Depth, Width, what, cycle);
    end
  endtask

  // stimulus between edges
  initial begin
    done_o = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    rate_phase = 1'b0;
    rate_stalls = 0;
    rate_cycles = 0;
    wait (rst_ni);
    for (int unsigned phase = 0; phase < Cycles / 1000; phase++) begin
      case (phase % 4)
        0: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        1: begin
          push_percent = 20;
          pop_percent  = 90;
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
      flush_percent = (phase % 5 == 4) ? 1 : 0;
      for (int unsigned step = 0; step < 1000; step++) begin
        @(negedge clk_i);
        in_valid = random.chance(push_percent);
        in_data = entry_t'(random.next64());
        out_ready = random.chance(pop_percent);
        flush = random.chance(flush_percent);
      end
    end

    // long fill, then one push and one pop every clock
    if (CheckRate) begin
      @(negedge clk_i);
      flush = 1'b0;
      out_ready = 1'b0;
      while (model.size() < Depth / 2) begin
        in_valid = 1'b1;
        in_data  = entry_t'(random.next64());
        @(negedge clk_i);
      end
      in_valid = 1'b0;
      repeat (8) @(negedge clk_i);
      rate_phase = 1'b1;
      for (int unsigned step = 0; step < 4000; step++) begin
        in_valid  = 1'b1;
        in_data   = entry_t'(random.next64());
        out_ready = 1'b1;
        @(negedge clk_i);
      end
      rate_phase = 1'b0;
      check(rate_stalls == 0, $sformatf(
            "%0d stalls in %0d clocks at full rate", rate_stalls, rate_cycles));
    end

    // drain
    in_valid = 1'b0;
    flush = 1'b0;
    out_ready = 1'b1;
    repeat (Depth + 20) @(negedge clk_i);
    check(model.size() == 0, "entries left after drain");
    check(count == '0, "count not zero after drain");
    done_o = 1'b1;
  end

  // reference queue and checks at the edge
  always @(posedge clk_i) begin
    if (rst_ni && !done_o) begin
      cycle++;
      check(32'(count) == model.size(), $sformatf("count %0d, expected %0d", count, model.size()));
      if (Exact) begin
        check(out_valid == (model.size() != 0), "out_valid does not match the occupancy");
        check(in_ready == (model.size() < Depth), "in_ready does not match the occupancy");
      end else begin
        if (out_valid) check(model.size() != 0, "out_valid while empty");
        if (in_ready) check(model.size() < Depth, "in_ready while full");
        wait_cycles = (model.size() != 0 && !out_valid) ? wait_cycles + 1 : 0;
        full_wait   = (model.size() < Depth - 4 && !in_ready) ? full_wait + 1 : 0;
        check(wait_cycles <= MaxLatency, "entries held back from the output");
        check(full_wait <= MaxLatency, "input refused with room left");
      end
      if (rate_phase) begin
        rate_cycles++;
        if (!(in_ready && out_valid)) rate_stalls++;
      end
      if (flush) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          if (model.size() != 0) begin
            check(out_data == model[0], $sformatf("data %h, expected %h", out_data, model[0]));
            void'(model.pop_front());
          end
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end
      end
    end
  end

  initial begin
    wait_cycles = 0;
    full_wait   = 0;
  end

endmodule
