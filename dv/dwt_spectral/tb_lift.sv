module tb_lift;

  import lmj_pkg::*;

  localparam int unsigned MaxSequences = 4096;
  localparam int unsigned MaxValues = 1 << 20;

  logic clk;
  logic rst_n;

  // run settings
  int unsigned seed;
  int unsigned gap_percent;
  string in_path;
  string out_path;

  // stimulus and collected results
  int unsigned sequences;
  filter_e sequence_filter[MaxSequences];
  int unsigned sequence_length[MaxSequences];
  int unsigned sequence_start[MaxSequences];
  int samples[MaxValues];
  int lows[MaxSequences][$];
  int highs[MaxSequences][$];
  bit driver_done;

  int unsigned passed;
  int unsigned failed;

  tb_random::generator issue_random;

  // step 0 operands, driven between clock edges
  logic issue;
  filter_e issue_filter;
  coef_t issue_even;
  coef_t issue_odd;
  coef_t issue_next;
  logic issue_first;
  logic issue_second;
  logic issue_last;
  int unsigned issue_sequence;

  coef_t step0_low;
  coef_t step0_high;
  logic step0_unsupported;
  coef_t step1_low;
  coef_t step1_high;
  logic step1_unsupported;
  coef_t scale_low;
  coef_t scale_high;

  // step 0 results and the cascade
  logic result0_valid;
  filter_e result0_filter;
  logic result0_first;
  logic result0_second;
  logic result0_last;
  int unsigned result0_sequence;
  coef_t high0_keep;
  coef_t low0_keep;

  logic step1_issue;
  logic step1_mirror;
  coef_t step1_next;
  logic closing_pending;
  logic closing_mirror;
  int unsigned closing_sequence;
  int unsigned step1_sequence;
  filter_e step1_filter;
  logic probe_53;

  logic result1_valid;
  int unsigned result1_sequence;
  coef_t high1_keep;
  logic result2_valid;
  int unsigned result2_sequence;
  logic step1_refused;

  // step 0 unit with its own reset for the directed reset case
  logic probe_rst_n;
  logic probe_enable;
  logic probe_mirror;
  coef_t probe_even;
  coef_t probe_odd;
  coef_t probe_next;
  coef_t probe_prev;
  coef_t probe_low;
  coef_t probe_high;
  logic probe_unsupported;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  lmj_lift #(
      .Step(0)
  ) u_step0 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (issue),
      .filter_i     (issue_filter),
      .even_i       (issue_even),
      .odd_i        (issue_odd),
      .next_even_i  (issue_next),
      .mirror_i     (issue_first),
      .high_prev_i  (high0_keep),
      .low_o        (step0_low),
      .high_o       (step0_high),
      .unsupported_o(step0_unsupported)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result0_valid <= 1'b0;
      result0_filter <= Filter53;
      result0_first <= 1'b0;
      result0_second <= 1'b0;
      result0_last <= 1'b0;
      result0_sequence <= 0;
    end else begin
      result0_valid <= issue;
      result0_filter <= issue_filter;
      result0_first <= issue_first;
      result0_second <= issue_second;
      result0_last <= issue_last;
      result0_sequence <= issue_sequence;
    end
  end

  always_ff @(posedge clk) begin
    if (result0_valid) begin
      high0_keep <= step0_high;
      low0_keep  <= step0_low;
    end
  end

  // Step 1 pair i waits for S1[i+1]. The last step 0 pair also releases the
  // sequence's last step 1 pair one clock later, with S1 repeated on the right.
  assign step1_issue = (result0_valid && (result0_filter == Filter97) && !result0_first)
                     || closing_pending || probe_53;
  assign step1_mirror = closing_pending ? closing_mirror : result0_second;
  assign step1_next = closing_pending ? low0_keep : step0_low;
  assign step1_filter = probe_53 ? Filter53 : Filter97;
  assign step1_sequence = closing_pending ? closing_sequence : result0_sequence;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing_pending <= 1'b0;
      closing_mirror <= 1'b0;
      closing_sequence <= 0;
    end else begin
      closing_pending <= result0_valid && (result0_filter == Filter97) && result0_last;
      closing_mirror <= result0_first;
      closing_sequence <= result0_sequence;
    end
  end

  lmj_lift #(
      .Step(1)
  ) u_step1 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (step1_issue),
      .filter_i     (step1_filter),
      .even_i       (low0_keep),
      .odd_i        (high0_keep),
      .next_even_i  (step1_next),
      .mirror_i     (step1_mirror),
      .high_prev_i  (high1_keep),
      .low_o        (step1_low),
      .high_o       (step1_high),
      .unsupported_o(step1_unsupported)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result1_valid <= 1'b0;
      result1_sequence <= 0;
    end else begin
      result1_valid <= step1_issue && !probe_53;
      result1_sequence <= step1_sequence;
    end
  end

  always_ff @(posedge clk) begin
    if (result1_valid) begin
      high1_keep <= step1_high;
    end
  end

  lmj_lift #(
      .Step(0)
  ) u_probe (
      .clk_i        (clk),
      .rst_ni       (probe_rst_n),
      .enable_i     (probe_enable),
      .filter_i     (Filter53),
      .even_i       (probe_even),
      .odd_i        (probe_odd),
      .next_even_i  (probe_next),
      .mirror_i     (probe_mirror),
      .high_prev_i  (probe_prev),
      .low_o        (probe_low),
      .high_o       (probe_high),
      .unsupported_o(probe_unsupported)
  );

  lmj_lift_scale u_scale (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(result1_valid),
      .low_i   (step1_low),
      .high_i  (step1_high),
      .low_o   (scale_low),
      .high_o  (scale_high)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result2_valid <= 1'b0;
      result2_sequence <= 0;
    end else begin
      result2_valid <= result1_valid;
      result2_sequence <= result1_sequence;
    end
  end

  // collection, pairs of a sequence leave in order
  always @(posedge clk) begin
    if (rst_n && result0_valid && (result0_filter == Filter53)) begin
      lows[result0_sequence].push_back(int'(step0_low));
      highs[result0_sequence].push_back(int'(step0_high));
    end
    if (rst_n && result2_valid) begin
      lows[result2_sequence].push_back(int'(scale_low));
      highs[result2_sequence].push_back(int'(scale_high));
    end
    if (rst_n && result0_valid && step0_unsupported) begin
      $error("step 0 flagged a %s pair", result0_filter.name());
      failed++;
    end
    if (rst_n && result1_valid && step1_unsupported) begin
      $error("step 1 flagged a 9/7 pair");
      failed++;
    end
    if (rst_n && step0_unsupported) begin
      $error("step 0 raised unsupported_o");
      failed++;
    end
    if (rst_n && (step1_unsupported !== step1_refused)) begin
      $error("step 1 unsupported_o is %b, the last pair since reset gives %b", step1_unsupported,
             step1_refused);
      failed++;
    end
  end

  // the flag follows the last pair that step 1 took since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step1_refused <= 1'b0;
    end else if (step1_issue) begin
      step1_refused <= (step1_filter == Filter53);
    end
  end

  function automatic int predict53(int even, int odd, int next);
    return odd - ((even + next) >>> 1);
  endfunction

  function automatic int update53(int even, int left, int high);
    return even + ((left + high + 2) >>> 2);
  endfunction

  task automatic check_probe(int high, int low, string what);
    if ((probe_high === coef_t'(high)) && (probe_low === coef_t'(low)) && (probe_unsupported === 1'b0)) begin
      passed++;
    end else begin
      $error("%s: high %0d low %0d unsupported %b, expected %0d and %0d", what, probe_high, probe_low,
             probe_unsupported, high, low);
      failed++;
    end
  endtask

  task automatic probe_pair(bit mirror, output int even, output int high);
    int odd;
    int next;
    even = int'(issue_random.below(16384)) - 8192;
    odd = int'(issue_random.below(16384)) - 8192;
    next = int'(issue_random.below(16384)) - 8192;
    probe_enable = 1'b1;
    probe_mirror = mirror;
    probe_even = coef_t'(even);
    probe_odd = coef_t'(odd);
    probe_next = coef_t'(next);
    high = predict53(even, odd, next);
  endtask

  // a reset between two pairs, then the clock after it with and without a new pair
  task automatic reset_case();
    int even[3];
    int high[3];
    int left;
    @(negedge clk);
    probe_pair(1'b1, even[0], high[0]);
    @(negedge clk);
    #1 check_probe(high[0], update53(even[0], high[0], high[0]), "first pair");
    probe_pair(1'b0, even[1], high[1]);
    @(negedge clk);
    probe_prev = coef_t'(high[0]);
    probe_enable = 1'b0;
    probe_even = 'x;
    probe_odd = 'x;
    probe_next = 'x;
    #1 check_probe(high[1], update53(even[1], high[0], high[1]), "second pair");
    probe_rst_n = 1'b0;
    @(negedge clk);
    probe_rst_n = 1'b1;

    // Reset clears the mirror flag but not the operands, so the held pair is
    // updated with the neighbour on the port, which differs from its own high.
    left = high[1] + 1000;
    probe_prev = coef_t'(left);
    #1 check_probe(high[1], update53(even[1], left, high[1]), "held pair in the first clock after reset");
    probe_pair(1'b0, even[2], high[2]);
    @(negedge clk);
    left = high[2] - 700;
    probe_prev = coef_t'(left);
    probe_enable = 1'b0;
    #1 check_probe(high[2], update53(even[2], left, high[2]), "pair taken in the first clock after reset");
  endtask

  task automatic idle_operands();
    issue = 1'b0;
    issue_filter = Filter53;
    issue_even = 'x;
    issue_odd = 'x;
    issue_next = 'x;
    issue_first = 1'b0;
    issue_second = 1'b0;
    issue_last = 1'b0;
    issue_sequence = 0;
  endtask

  task automatic read_stimulus();
    int handle;
    int code;
    int unsigned filter_code;
    int unsigned total;
    handle = $fopen(in_path, "r");
    if (handle == 0) begin
      $fatal(1, "cannot open %s", in_path);
    end
    code = $fscanf(handle, "%d", sequences);
    total = 0;
    for (int unsigned index = 0; index < sequences; index++) begin
      code = $fscanf(handle, "%d %d", filter_code, sequence_length[index]);
      if (code != 2 || sequence_length[index] < 4 || sequence_length[index] % 2 != 0) begin
        $fatal(1, "sequence %0d has a bad header", index);
      end
      sequence_filter[index] = filter_e'(filter_code);
      sequence_start[index]  = total;
      for (int unsigned position = 0; position < sequence_length[index]; position++) begin
        code = $fscanf(handle, "%d", samples[total+position]);
      end
      total += sequence_length[index];
    end
    $fclose(handle);
  endtask

  task automatic write_results();
    int handle;
    handle = $fopen(out_path, "w");
    for (int unsigned index = 0; index < sequences; index++) begin
      for (int position = 0; position < lows[index].size(); position++) begin
        $fwrite(handle, "%0d ", lows[index][position]);
      end
      for (int position = 0; position < highs[index].size(); position++) begin
        $fwrite(handle, "%0d ", highs[index][position]);
      end
      $fwrite(handle, "\n");
    end
    $fclose(handle);
  endtask

  // driver
  initial begin
    int unsigned complete;
    rst_n = 1'b0;
    driver_done = 1'b0;
    probe_53 = 1'b0;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("in=%s", in_path)) $fatal(1, "+in= is required");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "+out= is required");
    issue_random = new(seed);
    idle_operands();
    read_stimulus();
    probe_rst_n = 1'b0;
    probe_enable = 1'b0;
    probe_mirror = 1'b0;
    probe_prev = '0;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    probe_rst_n = 1'b1;

    for (int unsigned index = 0; index < sequences; index++) begin
      int unsigned base;
      int unsigned half;
      base = sequence_start[index];
      half = sequence_length[index] / 2;
      for (int unsigned pair = 0; pair < half; pair++) begin
        while (issue_random.chance(gap_percent)) begin
          @(negedge clk);
          idle_operands();
        end
        @(negedge clk);
        issue = 1'b1;
        issue_filter = sequence_filter[index];
        issue_even = coef_t'(samples[base+2*pair]);
        issue_odd = coef_t'(samples[base+2*pair+1]);
        issue_next = coef_t'(samples[base+2*pair+((pair+1 < half) ? 2 : 0)]);
        issue_first = (pair == 0);
        issue_second = (pair == 1);
        issue_last = (pair + 1 == half);
        issue_sequence = index;
      end
    end
    @(negedge clk);
    idle_operands();
    repeat (6) @(negedge clk);

    // a 5/3 pair at step 1 gives zeros and the flag
    probe_53 = 1'b1;
    @(negedge clk);
    probe_53 = 1'b0;
    #1;
    if (step1_unsupported && (step1_low == '0) && (step1_high == '0)) begin
      passed++;
    end else begin
      $error("step 1 did not refuse a 5/3 pair");
      failed++;
    end

    reset_case();

    complete = 0;
    for (int unsigned index = 0; index < sequences; index++) begin
      if (lows[index].size() == sequence_length[index] / 2) begin
        complete++;
      end else begin
        $error("sequence %0d gave %0d pairs of %0d", index, lows[index].size(),
               sequence_length[index] / 2);
      end
    end
    if (complete == sequences) begin
      passed++;
    end else begin
      failed++;
    end

    write_results();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
