module tb;

  import lmj_pkg::*;
  import tb_random::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Bands = 16;
  localparam int unsigned Cubes = Bands;
  localparam int unsigned StripeBytes = Cubes * CubeBytes;
  localparam logic [31:0] CoefBase = 32'h2000_0000;
  localparam logic [31:0] BufferStride = 32'h00A0_0000;
  localparam int unsigned HoldClocks = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  stripe_rec_t [Cfg.record_slots-1:0] records;
  logic pair_valid[3];
  logic pair_ready[3];
  dwt_pair_t pair[3];
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  coef_done_t done;
  tag_event_t aborted;
  logic idle;

  lmj_cube_writer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .records_i   (records),
      .pair_valid_i(pair_valid),
      .pair_ready_o(pair_ready),
      .pair_i      (pair),
      .coef_base_i (CoefBase),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .done_o      (done),
      .aborted_o   (aborted),
      .idle_o      (idle)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  generator rng;
  generator bus_rng;

  // stripe data by level: index ((band * W) + pixel) * Y + line
  int coef[4][3][$];
  int unsigned stripe_buffer[4];
  tag_t stripe_tag[4];

  function automatic int unsigned level_w(input int unsigned level);
    return 512 >> (level - 1);
  endfunction

  function automatic int unsigned level_y(input int unsigned level);
    return 32 >> (level - 1);
  endfunction

  function automatic int unsigned level_nb(input int unsigned level);
    return Bands >> (level - 1);
  endfunction

  function automatic int unsigned coef_index(input int unsigned level, input int unsigned band,
                                             input int unsigned pixel, input int unsigned line);
    return ((band * level_w(level)) + pixel) * level_y(level) + line;
  endfunction

  // layout model
  function automatic bit is_lll(input int unsigned level, input int unsigned band,
                                input int unsigned pixel, input int unsigned line);
    int unsigned n;
    n = 16 >> (level - 1);
    return (band % n) < n / 2 && pixel < level_w(level) / 2 && line < level_y(level) / 2;
  endfunction

  function automatic int unsigned subband_base(input int unsigned t);
    if (t < 8) return 32 * t;
    if (t < 15) return 256 + 256 * (t - 8);
    return 2048 + 2048 * (t - 15);
  endfunction

  // cube and coefficient index of a Mallat position
  function automatic void place(input int unsigned level, input int unsigned band,
                                input int unsigned pixel, input int unsigned line,
                                output int unsigned cube, output int unsigned index);
    int unsigned n, w, y, k, s, sigma, chi, alpha, tau, t, ds, dx, dy, s1, x1, y1, j;
    n = 16 >> (level - 1);
    w = level_w(level);
    y = level_y(level);
    k = band / n;
    s = band % n;
    sigma = (s >= n / 2);
    chi = (pixel >= w / 2);
    alpha = (line >= y / 2);
    tau = 4 * sigma + 2 * alpha + chi;
    t = (level == 3) ? tau : (level == 2) ? tau + 7 : tau + 14;
    ds = n / 2;
    dx = 16 >> (level - 1);
    dy = 16 >> (level - 1);
    s1 = s - sigma * (n / 2);
    x1 = pixel - chi * (w / 2);
    j = x1 / dx;
    x1 = x1 % dx;
    y1 = line - alpha * (y / 2);
    cube = 16 * k + j;
    index = subband_base(t) + ((s1 * (dy / 2) + y1 / 2) * 2 + (y1 % 2)) * dx + x1;
    if (s1 >= ds) $fatal(1, "layout model band out of range");
  endfunction

  function automatic logic [19:0] stored_word(input int value);
    int magnitude;
    magnitude = (value < 0) ? -value : value;
    if (magnitude > 524287) magnitude = 524287;
    return {value < 0, 19'(magnitude)};
  endfunction

  // lpddr image of the three stripe buffers
  byte unsigned memory[3][];
  byte unsigned write_count[3][];
  int unsigned stray_writes = 0;

  function automatic logic [19:0] read_word(input int unsigned buffer, input int unsigned cube,
                                            input int unsigned index);
    int unsigned group, position, byte_start;
    logic [159:0] bits;
    group = index / 8;
    position = index % 8;
    byte_start = cube * CubeBytes + 20 * group;
    for (int unsigned b = 0; b < 20; b++) bits[8*b+:8] = memory[buffer][byte_start+b];
    return bits[20*position+:20];
  endfunction

  // slave: address queue, data, responses
  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    int unsigned serial;
  } burst_t;

  burst_t aw_queue[$];
  longint unsigned b_due[$];
  logic [1:0] b_resp[$];
  int unsigned b_buffer[$];
  int unsigned outstanding[3];
  int unsigned burst_serial = 0;
  int unsigned error_serial = 32'hFFFF_FFFF;
  int unsigned w_beat = 0;
  int unsigned page_pairs = 0;
  logic [31:0] last_aw_end = '0;
  bit hold_b = 1'b0;
  int unsigned aw_ready_percent = 80;
  int unsigned w_ready_percent = 75;
  longint unsigned cycle = 0;
  longint unsigned last_b_due = 0;
  int unsigned latency_min = 40;
  int unsigned latency_max = 300;

  function automatic int unsigned buffer_of(input logic [31:0] addr);
    return (addr - CoefBase) / BufferStride;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      // address channel
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t burst;
        burst.addr   = axi_req.aw.addr;
        burst.beats  = int'(axi_req.aw.len) + 1;
        burst.serial = burst_serial++;
        if (axi_req.aw.size != AxiSize16 || axi_req.aw.burst != AxiBurstIncr
            || axi_req.aw.addr[3:0] != 0 || axi_req.aw.id[1:0] != 0) begin
          failed++;
          $display("FAIL: bad aw fields at %h", axi_req.aw.addr);
        end
        if ((axi_req.aw.addr & 32'hFFF) + 16 * burst.beats > 4096) begin
          failed++;
          $display("FAIL: burst at %h crosses a 4 KB page", axi_req.aw.addr);
        end
        if (axi_req.aw.addr[11:0] == 0 && last_aw_end == axi_req.aw.addr) page_pairs++;
        last_aw_end = axi_req.aw.addr + 16 * burst.beats;
        outstanding[buffer_of(burst.addr)]++;
        aw_queue.push_back(burst);
      end

      // data channel
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_queue.size() == 0) begin
          failed++;
          $display("FAIL: write data before its address");
        end else begin
          logic [31:0] beat_addr;
          int unsigned buffer;
          beat_addr = aw_queue[0].addr + 16 * w_beat;
          buffer = buffer_of(beat_addr);
          for (int unsigned b = 0; b < 16; b++) begin
            if (axi_req.w.strb[b]) begin
              longint offset;
              offset = longint'(beat_addr) + b - longint'(CoefBase) - longint'(buffer) * BufferStride;
              if (buffer > 2 || offset >= StripeBytes) begin
                stray_writes++;
              end else begin
                memory[buffer][offset] = axi_req.w.data[8*b+:8];
                write_count[buffer][offset]++;
              end
            end
          end
          if (axi_req.w.last != (w_beat + 1 == aw_queue[0].beats)) begin
            failed++;
            $display("FAIL: wlast misplaced at %h", beat_addr);
          end
          if (w_beat + 1 == aw_queue[0].beats) begin
            longint unsigned due;
            due = cycle + latency_min + bus_rng.below(latency_max - latency_min + 1);
            if (due < last_b_due) due = last_b_due;
            last_b_due = due;
            b_due.push_back(due);
            b_resp.push_back(aw_queue[0].serial == error_serial ? AxiRespSlvErr : AxiRespOkay);
            b_buffer.push_back(buffer_of(aw_queue[0].addr));
            void'(aw_queue.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // response channel, in order
      if (axi_rsp.b_valid) begin
        outstanding[b_buffer[0]]--;
        void'(b_due.pop_front());
        void'(b_resp.pop_front());
        void'(b_buffer.pop_front());
      end
    end
  end

  always @(negedge clk) begin
    axi_rsp = '0;
    if (rst_n) begin
      axi_rsp.aw_ready = bus_rng.chance(aw_ready_percent);
      axi_rsp.w_ready  = bus_rng.chance(w_ready_percent);
      if (!hold_b && b_due.size() > 0 && b_due[0] <= cycle) begin
        axi_rsp.b_valid = 1'b1;
        axi_rsp.b.resp = b_resp[0];
        axi_rsp.b.id = '0;
      end
    end
  end

  // pair drivers
  int unsigned fed_levels[4];
  int unsigned l1_pairs = 0;
  int unsigned l1_stalls = 0;
  int unsigned valid_percent[3] = '{100, 60, 40};
  int unsigned abort_after = 0;

  task automatic drive_level(input int unsigned stripe, input int unsigned level,
                             input bit abort_stripe);
    int unsigned nb, w, y, order[$], total, sent;
    nb = level_nb(level);
    w = level_w(level);
    y = level_y(level);
    total = (y / 2) * nb * w;
    sent = 0;
    for (int unsigned m = 0; m < y / 2; m++) begin
      for (int unsigned band = 0; band < nb; band++) begin
        order.delete();
        for (int unsigned x = 0; x < w; x++) order.push_back(x);
        for (int unsigned x = w - 1; x > 0; x--) begin
          int unsigned other, keep;
          other = rng.below(x + 1);
          keep = order[x];
          order[x] = order[other];
          order[other] = keep;
        end
        for (int unsigned position = 0; position < w; position++) begin
          dwt_pair_t   beat;
          int unsigned x;
          if (abort_stripe && sent == total / (3 + level)) break;
          x = order[position];
          while (!rng.chance(valid_percent[level-1])) @(posedge clk);
          beat = '0;
          beat.band = BandWidth'(band);
          beat.pixel = PixelWidth'(x);
          beat.tag = stripe_tag[stripe];
          beat.lo_valid = (level == 3) || !is_lll(level, band, x, m);
          beat.lo = CoefWidth'(coef[stripe][level-1][coef_index(level, band, x, m)]);
          beat.lo_line = LineWidth'(m);
          beat.hi_valid = 1'b1;
          beat.hi = CoefWidth'(coef[stripe][level-1][coef_index(level, band, x, y/2+m)]);
          beat.hi_line = LineWidth'(y / 2 + m);
          beat.first = (sent == 0);
          beat.last = (sent + 1 == total);
          pair[level-1] <= beat;
          pair_valid[level-1] <= 1'b1;
          @(posedge clk);
          while (!pair_ready[level-1]) begin
            if (level == 1) l1_stalls++;
            @(posedge clk);
          end
          if (level == 1) l1_pairs++;
          pair_valid[level-1] <= 1'b0;
          sent++;
        end
      end
    end
    if (abort_stripe) begin
      dwt_pair_t beat;
      beat = '0;
      beat.tag = stripe_tag[stripe];
      beat.abort = 1'b1;
      pair[level-1] <= beat;
      pair_valid[level-1] <= 1'b1;
      @(posedge clk);
      while (!pair_ready[level-1]) @(posedge clk);
      pair_valid[level-1] <= 1'b0;
    end
    fed_levels[stripe]++;
  endtask

  task automatic make_stripe(input int unsigned stripe, input int unsigned buffer, input tag_t tag,
                             input int unsigned saturating);
    stripe_buffer[stripe] = buffer;
    stripe_tag[stripe] = tag;
    records[tag] = '0;
    records[tag].valid = 1'b1;
    records[tag].bands = BandCountWidth'(Bands);
    records[tag].coef_buffer = 2'(buffer);
    for (int unsigned level = 1; level <= 3; level++) begin
      int unsigned size;
      coef[stripe][level-1].delete();
      size = level_nb(level) * level_w(level) * level_y(level);
      for (int unsigned i = 0; i < size; i++) begin
        int value;
        value = int'(rng.below(2 * 170368 + 1)) - 170368;
        if (rng.chance(10)) value = int'(rng.below(9)) - 4;
        coef[stripe][level-1].push_back(value);
      end
    end
    for (int unsigned i = 0; i < saturating; i++) begin
      int unsigned level;
      level = 1 + rng.below(3);
      coef[stripe][level-1][rng.below(coef[stripe][level-1].size())] = rng.chance(50) ?
          600000 + int'(rng.below(1000)) : -8000000;
    end
    for (int unsigned b = 0; b < StripeBytes; b++) begin
      memory[buffer][b] = 8'hA5;
      write_count[buffer][b] = 0;
    end
    fed_levels[stripe] = 0;
  endtask

  // image check against the layout model
  task automatic check_image(input int unsigned stripe, input string name);
    int unsigned buffer, mismatches, coefficients, once, cube, index;
    buffer = stripe_buffer[stripe];
    mismatches = 0;
    coefficients = 0;
    for (int unsigned level = 1; level <= 3; level++) begin
      for (int unsigned band = 0; band < level_nb(level); band++) begin
        for (int unsigned x = 0; x < level_w(level); x++) begin
          for (int unsigned line = 0; line < level_y(level); line++) begin
            logic [19:0] expected, actual;
            if (level < 3 && is_lll(level, band, x, line)) continue;
            place(level, band, x, line, cube, index);
            expected = stored_word(coef[stripe][level-1][coef_index(level, band, x, line)]);
            actual   = read_word(buffer, cube, index);
            coefficients++;
            if (actual !== expected) begin
              if (mismatches < 8) begin
                $display(
                    "  level %0d band %0d pixel %0d line %0d: cube %0d index %0d got %h want %h",
                    level, band, x, line, cube, index, actual, expected);
              end
              mismatches++;
            end
          end
        end
      end
    end
    once = 0;
    for (int unsigned b = 0; b < StripeBytes; b++) once += (write_count[buffer][b] == 1);
    check(coefficients == Cubes * CubeCoefs, $sformatf(
          "%s: %0d coefficients placed", name, coefficients));
    check(mismatches == 0, $sformatf(
          "%s: %0d coefficients differ from the layout model", name, mismatches));
    check(once == StripeBytes, $sformatf(
          "%s: %0d of %0d bytes written exactly once", name, once, StripeBytes));
    check(stray_writes == 0, $sformatf(
          "%s: %0d bytes written outside the stripe buffers", name, stray_writes));
  endtask

  // expected 4 KB crossings from the layout model
  function automatic int unsigned expected_crossings();
    int unsigned count, cube, index, start, length;
    count = 0;
    for (int unsigned level = 1; level <= 3; level++) begin
      for (int unsigned band = 0; band < level_nb(level); band++) begin
        for (int unsigned x = 0; x < level_w(level); x += (16 >> (level - 1))) begin
          for (int unsigned line = 0; line < level_y(level); line++) begin
            if (level < 3 && is_lll(level, band, x, line)) continue;
            place(level, band, x, line, cube, index);
            start  = cube * CubeBytes + (index * 5) / 2;
            length = (16 >> (level - 1)) * 5 / 2;
            if (start / 4096 != (start + length - 1) / 4096) count++;
          end
        end
      end
    end
    return count;
  endfunction

  // done and abort monitors
  int unsigned done_count[8];
  int unsigned abort_count[8];
  coef_done_t last_done[8];
  int unsigned done_outstanding[8];

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      done_count[done.tag]++;
      last_done[done.tag] = done;
      done_outstanding[done.tag] = outstanding[records[done.tag].coef_buffer];
    end
    if (rst_n && aborted.valid) abort_count[aborted.tag]++;
  end

  task automatic wait_done(input tag_t tag, input int unsigned count, input string name);
    int unsigned waited;
    waited = 0;
    while (done_count[tag] < count && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    check(done_count[tag] == count, $sformatf("%s: done reported for tag %0d", name, tag));
  endtask

  task automatic run_stripe(input int unsigned stripe, input bit abort_stripe);
    fork
      drive_level(stripe, 1, abort_stripe);
      drive_level(stripe, 2, abort_stripe);
      drive_level(stripe, 3, abort_stripe);
    join
  endtask

  initial begin
    int unsigned seed;
    longint unsigned start_cycle, end_cycle;
    int unsigned crossings;

    if (!$value$plusargs("seed=%d", seed)) seed = 20260;
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    rng = new(seed);
    bus_rng = new(seed ^ 32'h5a5a_0f0f);
    for (int unsigned b = 0; b < 3; b++) begin
      memory[b] = new[StripeBytes];
      write_count[b] = new[StripeBytes];
    end
    records = '0;
    for (int level = 0; level < 3; level++) begin
      pair_valid[level] = 1'b0;
      pair[level] = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(idle, "writer idle after reset");

    // stripe 0: clean stripe at full level-1 rate
    make_stripe(0, 1, 3'd2, 0);
    start_cycle = cycle;
    run_stripe(0, 1'b0);
    end_cycle = cycle;
    wait_done(3'd2, 1, "clean stripe");
    check(!last_done[2].lpddr_error && !last_done[2].saturated, "clean stripe: no flags");
    check(done_outstanding[2] == 0, "clean stripe: done after its last write response");
    check_image(0, "clean stripe");
    crossings = expected_crossings();
    check(crossings > 0 && page_pairs >= crossings, $sformatf(
          "clean stripe: %0d runs cross 4 KB, %0d split bursts seen", crossings, page_pairs));
    $display("level-1 rate: %0d pairs in %0d clocks, %0d stall clocks (%0d pairs per 1000 clocks)",
             l1_pairs, end_cycle - start_cycle, l1_stalls,
             (1000 * l1_pairs) / (l1_pairs + l1_stalls));

    // stripe 1: saturation, an error response and held responses
    make_stripe(1, 0, 3'd5, 6);
    error_serial = burst_serial + 500;
    hold_b = 1'b0;
    run_stripe(1, 1'b0);
    hold_b = 1'b1;
    repeat (HoldClocks) @(posedge clk);
    check(outstanding[0] > 0, "held responses: writes still outstanding");
    check(done_count[5] == 0, "held responses: no done while responses are held");
    hold_b = 1'b0;
    wait_done(3'd5, 1, "error stripe");
    check(last_done[5].lpddr_error, "error stripe: lpddr_error flagged");
    check(last_done[5].saturated, "error stripe: saturation flagged");
    check(done_outstanding[5] == 0, "error stripe: done after its last write response");
    check_image(1, "error stripe");

    // stripe 2: aborted part way, then the same tag again
    make_stripe(2, 2, 3'd1, 0);
    run_stripe(2, 1'b1);
    repeat (2000) @(posedge clk);
    check(abort_count[1] == 1, "aborted stripe: abort reported");
    check(done_count[1] == 0, "aborted stripe: no done");
    make_stripe(3, 2, 3'd1, 0);
    run_stripe(3, 1'b0);
    wait_done(3'd1, 1, "stripe after abort");
    check(!last_done[1].lpddr_error && !last_done[1].saturated, "stripe after abort: no flags");
    check_image(3, "stripe after abort");

    repeat (100) @(posedge clk);
    check(idle, "writer idle at the end");
    check(aw_queue.size() == 0 && b_due.size() == 0, "no bus traffic left");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #100000000;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
