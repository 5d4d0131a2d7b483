module tb
  import lmj_pkg::*;
  import tb_random::*;
#(
    parameter int unsigned MaxWrites = 16
);

  function automatic cfg_t writer_cfg();
    cfg_t cfg;
    cfg = DefaultCfg;
    cfg.lpddr_max_writes = MaxWrites;
    return cfg;
  endfunction

  localparam cfg_t Cfg = writer_cfg();
  localparam int unsigned Ids = 4;
  localparam int unsigned Stripes = 12;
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
  axi_req_t writer_req;
  axi_rsp_t writer_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  coef_done_t done;
  tag_event_t aborted;
  logic idle;
  logic abort = 1'b0;
  logic draining = 1'b0;

  lmj_pkg::ecc_event_t ecc_event;
  lmj_pkg::saturated_count_t saturated;
  int unsigned saturated_seen = 0;
  int unsigned saturated_made = 0;

  lmj_cube_writer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .abort_i     (abort),
      .draining_i  (draining),
      .records_i   (records),
      .pair_valid_i(pair_valid),
      .pair_ready_o(pair_ready),
      .pair_i      (pair),
      .axi_req_o   (writer_req),
      .axi_rsp_i   (writer_rsp),
      .done_o      (done),
      .aborted_o   (aborted),
      .idle_o      (idle),
      .ecc_o       (ecc_event),
      .saturated_o (saturated)
  );

  always @(posedge clk) begin
    if (rst_n) saturated_seen += saturated;
  end

  // nothing flips a stored bit here, so no memory error may be reported
  assert_no_ecc_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_event.single === 1'b0 && ecc_event.double === 1'b0)
  else $error("memory error reported");

  // with +through_port the writer is client 0 of the LPDDR port and the slave sits
  // on the port's memory side, otherwise the slave takes the writer directly
  bit through_port;
  axi_req_t port_client_req[4];
  axi_rsp_t port_client_rsp[4];
  axi_req_t port_mem_req;
  axi_rsp_t port_mem_rsp;
  logic unused_read_error;
  logic unused_write_error;

  initial through_port = $test$plusargs("through_port");

  lmj_lpddr_port #(
      .Cfg  (Cfg),
      .req_t(axi_req_t),
      .rsp_t(axi_rsp_t)
  ) u_port (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .client_req_i        (port_client_req),
      .client_rsp_o        (port_client_rsp),
      .mem_req_o           (port_mem_req),
      .mem_rsp_i           (port_mem_rsp),
      .read_error_o        (unused_read_error),
      .write_error_o       (unused_write_error)
  );

  always_comb begin
    for (int unsigned client = 0; client < 4; client++) begin
      port_client_req[client] = '0;
      port_client_req[client].r_ready = 1'b1;
      port_client_req[client].b_ready = 1'b1;
    end
    port_mem_rsp = '0;
    if (through_port) begin
      port_client_req[ClientCubeWriter] = writer_req;
      writer_rsp = port_client_rsp[ClientCubeWriter];
      axi_req = port_mem_req;
      port_mem_rsp = axi_rsp;
    end else begin
      writer_rsp = axi_rsp;
      axi_req = writer_req;
    end
  end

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
  int coef[Stripes][3][$];
  int unsigned stripe_buffer[Stripes];
  tag_t stripe_tag[Stripes];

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

  // slave: address queue, data, responses in order per id
  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    int unsigned serial;
    int unsigned id;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0] resp;
    int unsigned buffer;
    int unsigned serial;
  } response_t;

  burst_t aw_queue[$];
  axi_w_t early_beats[$];
  response_t b_queue[Ids][$];
  longint unsigned last_due[Ids];
  int unsigned id_bursts[Ids];
  int unsigned outstanding[3];
  int unsigned in_flight = 0;
  int unsigned max_in_flight = 0;
  int unsigned overtakes = 0;
  int unsigned burst_serial = 0;
  int unsigned error_serial = 32'hFFFF_FFFF;
  int unsigned w_beat = 0;
  int unsigned page_pairs = 0;
  logic [31:0] last_aw_end = '0;
  bit hold_b = 1'b0;
  int unsigned aw_ready_percent = 75;
  int unsigned w_ready_percent = 75;
  longint unsigned cycle = 0;
  int unsigned latency_min = 40;
  int unsigned latency_max = 300;

  function automatic int unsigned buffer_of(input logic [31:0] addr);
    return (addr - CoefBase) / BufferStride;
  endfunction

  function automatic int unsigned responses_waiting();
    int unsigned count;
    count = 0;
    for (int unsigned id = 0; id < Ids; id++) count += b_queue[id].size();
    return count;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // The LPDDR port takes a beat of the oldest granted burst in every clock it has
  // room, without looking at w_valid, so the writer must offer data from the clock
  // after each address until its last beat. Checked on the writer's own bus.
  int unsigned data_gaps = 0;
  int unsigned beats_owed = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (beats_owed != 0 && !writer_req.w_valid) begin
        if (data_gaps < 5) begin
          $display("FAIL: no write data offered with %0d beats owed at cycle %0d", beats_owed,
                   cycle);
        end
        data_gaps++;
      end
      if (writer_req.aw_valid && writer_rsp.aw_ready) begin
        beats_owed += int'(writer_req.aw.len) + 1;
      end
      if (writer_req.w_valid && writer_rsp.w_ready) beats_owed--;
    end
  end

  // a response offered and not taken stays on the bus
  int b_held = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      // address channel
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t burst;
        burst.addr   = axi_req.aw.addr;
        burst.beats  = int'(axi_req.aw.len) + 1;
        burst.serial = burst_serial++;
        burst.id     = int'(axi_req.aw.id[1:0]);
        if (axi_req.aw.size != AxiSize16 || axi_req.aw.burst != AxiBurstIncr
            || axi_req.aw.addr[3:0] != 0 || axi_req.aw.id[3:2] != 0) begin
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
        id_bursts[burst.id]++;
        in_flight++;
        if (in_flight > max_in_flight) max_in_flight = in_flight;
        aw_queue.push_back(burst);
      end

      // data channel, beats matched to addresses in order; the writer never sends
      // data ahead of its address, but the port may pass it on before the address
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        if (aw_queue.size() == 0 && !through_port) begin
          failed++;
          $display("FAIL: write data before its address");
        end else begin
          early_beats.push_back(axi_req.w);
        end
      end
      while (aw_queue.size() != 0 && early_beats.size() != 0) begin
        axi_w_t beat;
        logic [31:0] beat_addr;
        int unsigned buffer;
        beat = early_beats.pop_front();
        beat_addr = aw_queue[0].addr + 16 * w_beat;
        buffer = buffer_of(beat_addr);
        for (int unsigned b = 0; b < 16; b++) begin
          if (beat.strb[b]) begin
            longint offset;
            offset = longint'(beat_addr) + b - longint'(CoefBase) - longint'(buffer) * BufferStride;
            if (buffer > 2 || offset >= StripeBytes) begin
              stray_writes++;
            end else begin
              memory[buffer][offset] = beat.data[8*b+:8];
              write_count[buffer][offset]++;
            end
          end
        end
        if (beat.last != (w_beat + 1 == aw_queue[0].beats)) begin
          failed++;
          $display("FAIL: wlast misplaced at %h", beat_addr);
        end
        if (w_beat + 1 == aw_queue[0].beats) begin
          response_t   response;
          int unsigned id;
          id = aw_queue[0].id;
          response.due = cycle + latency_min + bus_rng.below(latency_max - latency_min + 1);
          if (response.due < last_due[id]) response.due = last_due[id];
          last_due[id] = response.due;
          response.resp = (aw_queue[0].serial == error_serial) ? AxiRespSlvErr : AxiRespOkay;
          response.buffer = buffer_of(aw_queue[0].addr);
          response.serial = aw_queue[0].serial;
          b_queue[id].push_back(response);
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // response channel, an older burst of another id may still wait
      b_held = (axi_rsp.b_valid && !axi_req.b_ready) ? int'(axi_rsp.b.id[1:0]) : -1;
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        response_t   response;
        int unsigned id;
        id = int'(axi_rsp.b.id[1:0]);
        response = b_queue[id].pop_front();
        for (int unsigned other = 0; other < Ids; other++) begin
          if (b_queue[other].size() > 0 && b_queue[other][0].serial < response.serial) begin
            overtakes++;
            break;
          end
        end
        outstanding[response.buffer]--;
        in_flight--;
      end
    end
  end

  // the earliest due head of any id goes first
  always @(negedge clk) begin
    int pick;
    axi_rsp = '0;
    if (rst_n) begin
      axi_rsp.aw_ready = bus_rng.chance(aw_ready_percent);
      axi_rsp.w_ready = bus_rng.chance(w_ready_percent);
      pick = -1;
      for (int unsigned id = 0; id < Ids; id++) begin
        if (b_queue[id].size() > 0 && b_queue[id][0].due <= cycle
            && (pick < 0 || b_queue[id][0].due < b_queue[pick][0].due)) begin
          pick = id;
        end
      end
      if (b_held >= 0) pick = b_held;
      if ((!hold_b || b_held >= 0) && pick >= 0) begin
        axi_rsp.b_valid = 1'b1;
        axi_rsp.b.resp = b_queue[pick][0].resp;
        axi_rsp.b.id = AxiIdWidth'(pick);
      end
    end
  end

  // pair drivers
  int unsigned fed_levels[Stripes];
  int unsigned l1_pairs = 0;
  int unsigned l1_stalls = 0;
  int unsigned valid_percent[3] = '{100, 60, 40};
  int unsigned abort_after = 0;

  function automatic bit over_limit(input int value);
    return value > 524287 || value < -524287;
  endfunction

  function automatic dwt_pair_t make_pair(input int unsigned stripe, input int unsigned level,
                                          input int unsigned band, input int unsigned x,
                                          input int unsigned m);
    dwt_pair_t   beat;
    int unsigned y;
    y = level_y(level);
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
    // every pair built is sent, and only stored coefficients can saturate
    if (beat.lo_valid && over_limit(coef[stripe][level-1][coef_index(level, band, x, m)])) begin
      saturated_made++;
    end
    if (over_limit(coef[stripe][level-1][coef_index(level, band, x, y/2+m)])) saturated_made++;
    return beat;
  endfunction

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
          beat = make_pair(stripe, level, band, x, m);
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

  // each level takes a sample a clock and emits pair m with every sample of line
  // 2m + 2 (the last with line Y - 1), so a stalled pair stalls its input, and
  // levels 2 and 3 take only the LLL samples passed on from the level above.
  // A 9/7 level emits pair m with line 2m + 4, pair Y/2 - 2 with line Y - 1 and
  // pair Y/2 - 1 from its tail after the last line, one a clock. With a next-port
  // limit a level waits while that many LLL samples are queued for the level below.
  int unsigned level_credit[4];
  int unsigned next_limit;
  longint unsigned transform_samples;
  longint unsigned transform_clocks;
  int unsigned transform_pairs;
  int unsigned transform_stalls;

  task automatic emit_pair(input int unsigned stripe, input int unsigned level,
                           input int unsigned band, input int unsigned x, input int unsigned m,
                           input int unsigned total, inout int unsigned sent);
    dwt_pair_t beat;
    if (level < 3 && next_limit != 0 && is_lll(level, band, x, m)) begin
      while (level_credit[level+1] >= next_limit) begin
        if (level == 1) transform_stalls++;
        @(posedge clk);
      end
    end
    beat = make_pair(stripe, level, band, x, m);
    beat.first = (sent == 0);
    beat.last = (sent + 1 == total);
    pair[level-1] <= beat;
    pair_valid[level-1] <= 1'b1;
    @(posedge clk);
    while (!pair_ready[level-1]) begin
      if (level == 1) transform_stalls++;
      @(posedge clk);
    end
    pair_valid[level-1] <= 1'b0;
    if (level == 1) transform_pairs++;
    if (level < 3 && is_lll(level, band, x, m)) level_credit[level+1]++;
    sent++;
  endtask

  task automatic transform_level(input int unsigned stripe, input int unsigned level,
                                 input bit filter97);
    int unsigned nb, w, y, total, sent;
    longint unsigned start;
    nb = level_nb(level);
    w = level_w(level);
    y = level_y(level);
    total = (y / 2) * nb * w;
    sent = 0;
    start = cycle;
    for (int unsigned line = 0; line < y; line++) begin
      bit emits;
      int unsigned m;
      if (filter97) begin
        emits = (line >= 4 && line % 2 == 0) || (line == y - 1);
        m = (line == y - 1) ? y / 2 - 2 : line / 2 - 2;
      end else begin
        emits = (line >= 2 && line % 2 == 0) || (line == y - 1);
        m = (line == y - 1) ? y / 2 - 1 : line / 2 - 1;
      end
      for (int unsigned band = 0; band < nb; band++) begin
        for (int unsigned x = 0; x < w; x++) begin
          if (level > 1) begin
            while (level_credit[level] == 0) @(posedge clk);
            level_credit[level]--;
          end
          if (emits) emit_pair(stripe, level, band, x, m, total, sent);
          else @(posedge clk);
        end
      end
    end
    if (level == 1) begin
      transform_samples = longint'(y) * nb * w;
      transform_clocks  = cycle - start;
    end
    if (filter97) begin
      for (int unsigned band = 0; band < nb; band++) begin
        for (int unsigned x = 0; x < w; x++) begin
          emit_pair(stripe, level, band, x, y / 2 - 1, total, sent);
        end
      end
    end
    fed_levels[stripe]++;
  endtask

  task automatic drive_transform(input int unsigned stripe, input bit filter97,
                                 input int unsigned limit);
    level_credit = '{default: 0};
    next_limit = limit;
    transform_pairs = 0;
    transform_stalls = 0;
    fork
      transform_level(stripe, 1, filter97);
      transform_level(stripe, 2, filter97);
      transform_level(stripe, 3, filter97);
    join
  endtask

  task automatic make_stripe(input int unsigned stripe, input int unsigned buffer, input tag_t tag,
                             input int unsigned saturating);
    stripe_buffer[stripe] = buffer;
    stripe_tag[stripe] = tag;
    records[tag] = '0;
    records[tag].valid = 1'b1;
    records[tag].bands = BandCountWidth'(Bands);
    records[tag].coef_buffer = 2'(buffer);
    records[tag].layout.coef_base = CoefBase;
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
    // Keep the level loops rolled. Unrolled, they make every band and line count a
    // constant, and the unrolled checks came to about 180 MB of C++ in Verilator.
    /*verilator unroll_disable*/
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
    /*verilator unroll_disable*/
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

  // control clears its stripe records when the writer reports idle, so no event may follow idle
  logic idle_before = 1'b0;
  int unsigned events_after_idle = 0;

  always @(posedge clk) begin
    if (rst_n && done.valid) begin
      done_count[done.tag]++;
      last_done[done.tag] = done;
      done_outstanding[done.tag] = outstanding[records[done.tag].coef_buffer];
    end
    if (rst_n && aborted.valid) abort_count[aborted.tag]++;
    if (rst_n && idle_before && (done.valid || aborted.valid)) events_after_idle++;
    idle_before <= rst_n && idle;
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


  // job abort as control gives it: a one-clock pulse, and draining from then until the
  // writer and the transform are idle
  bit was_draining = 1'b0;
  logic writer_aw_held = 1'b0;
  axi_ax_t held_aw;
  bit held_at_abort;
  int unsigned in_flight_at_abort;
  int unsigned writer_aw_after_abort = 0;
  int unsigned memory_aw_after_abort = 0;
  int unsigned new_aw_after_abort = 0;
  int unsigned held_aw_changed = 0;
  int unsigned drain_stalls = 0;
  int unsigned drain_events = 0;
  int unsigned drivers_left = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort) begin
        held_at_abort = writer_aw_held;
        in_flight_at_abort = in_flight;
        writer_aw_after_abort = 0;
        memory_aw_after_abort = 0;
      end
      if (writer_aw_held && (!writer_req.aw_valid || writer_req.aw != held_aw)) held_aw_changed++;
      if (abort || draining) begin
        if (writer_req.aw_valid && !writer_aw_held) new_aw_after_abort++;
        if (writer_req.aw_valid && writer_rsp.aw_ready) writer_aw_after_abort++;
        if (axi_req.aw_valid && axi_rsp.aw_ready) memory_aw_after_abort++;
        for (int unsigned level = 0; level < 3; level++) begin
          if (pair_valid[level] && !pair_ready[level]) drain_stalls++;
        end
      end
      if (was_draining && (done.valid || aborted.valid)) drain_events++;
      was_draining = abort || draining;
      writer_aw_held = writer_req.aw_valid && !writer_rsp.aw_ready;
      held_aw = writer_req.aw;
    end
  end

  task automatic job_abort();
    abort <= 1'b1;
    draining <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
  endtask

  // the drain ends once the pairs have stopped and the writer has been idle four clocks,
  // and control then clears every stripe record
  task automatic end_drain(input string name);
    int unsigned waited, quiet;
    waited = 0;
    quiet  = 0;
    while (quiet < 4 && waited < 400000) begin
      @(posedge clk);
      waited++;
      quiet = (idle && drivers_left == 0 && in_flight == 0) ? quiet + 1 : 0;
    end
    check(quiet == 4, $sformatf("%s: writer idle at the end of the drain", name));
    draining <= 1'b0;
    records  <= '0;
    @(posedge clk);
  endtask

  // checks common to every abort
  task automatic check_abort(input string name);
    check(new_aw_after_abort == 0, $sformatf(
          "%s: %0d write addresses raised after the abort", name, new_aw_after_abort));
    check(writer_aw_after_abort <= int'(held_at_abort), $sformatf(
          "%s: %0d writer bursts started after the abort, %0d held",
          name,
          writer_aw_after_abort,
          held_at_abort
          ));
    check(memory_aw_after_abort <= writer_aw_after_abort + (through_port ? 2 : 0), $sformatf(
          "%s: %0d bursts started on the memory side after the abort", name, memory_aw_after_abort
          ));
    check(held_aw_changed == 0, $sformatf(
          "%s: a held write address changed or dropped %0d times", name, held_aw_changed));
    check(drain_stalls == 0, $sformatf(
          "%s: %0d clocks with a pair left waiting during the drain", name, drain_stalls));
    check(drain_events == 0, $sformatf(
          "%s: %0d done or abort events after the abort", name, drain_events));
  endtask

  // pairs first to first + count - 1 of a level in line, band and pixel order, then the
  // stripe's abort marker if asked
  task automatic drive_span(input int unsigned stripe, input int unsigned level,
                            input int unsigned first, input int unsigned count, input bit marker);
    int unsigned nb, w, total;
    nb = level_nb(level);
    w = level_w(level);
    total = (level_y(level) / 2) * nb * w;
    for (int unsigned index = first; index < first + count && index < total; index++) begin
      dwt_pair_t beat;
      beat = make_pair(stripe, level, (index / w) % nb, index % w, index / (nb * w));
      beat.first = (index == 0);
      beat.last = (index + 1 == total);
      pair[level-1] <= beat;
      pair_valid[level-1] <= 1'b1;
      @(posedge clk);
      while (!pair_ready[level-1]) @(posedge clk);
      pair_valid[level-1] <= 1'b0;
    end
    if (marker) begin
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
    drivers_left--;
  endtask

  // wait until level 1 has been stalled for a number of clocks in a row
  task automatic wait_stalled(input int unsigned clocks, output bit stalled);
    int unsigned run, waited;
    run = 0;
    waited = 0;
    while (run < clocks && waited < 200000) begin
      @(posedge clk);
      waited++;
      run = (pair_valid[0] && !pair_ready[0]) ? run + 1 : 0;
    end
    stalled = (run == clocks);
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
    int unsigned alone_rate, mixed_rate, sample_rate;
    bit case97;
    bit stalled;

    // +case97 runs the 9/7 stripe alone
    case97 = $test$plusargs("case97");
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

    if (!case97) begin
      // stripe 0: level 1 alone at one pair a clock, then levels 2 and 3
      make_stripe(0, 1, 3'd2, 0);
      l1_pairs = 0;
      l1_stalls = 0;
      start_cycle = cycle;
      drive_level(0, 1, 1'b0);
      end_cycle = cycle;
      fork
        drive_level(0, 2, 1'b0);
        drive_level(0, 3, 1'b0);
      join
      wait_done(3'd2, 1, "clean stripe");
      check(!last_done[2].lpddr_error && !last_done[2].saturated, "clean stripe: no flags");
      check(done_outstanding[2] == 0, "clean stripe: done after its last write response");
      check_image(0, "clean stripe");
      crossings = expected_crossings();
      check(crossings > 0 && page_pairs >= crossings, $sformatf(
            "clean stripe: %0d runs cross 4 KB, %0d split bursts seen", crossings, page_pairs));
      alone_rate = (1000 * l1_pairs) / (l1_pairs + l1_stalls);
      $display(
          "level 1 alone: %0d pairs in %0d clocks, %0d stall clocks, %0d pairs per 1000 clocks",
          l1_pairs, end_cycle - start_cycle, l1_stalls, alone_rate);
      check(
          alone_rate >= 500, $sformatf(
          "level 1 alone: %0d pairs per 1000 clocks, one coefficient a clock needs 500", alone_rate
          ));

      // stripe 1: the three levels as the transform emits them
      make_stripe(1, 0, 3'd4, 0);
      drive_transform(1, 1'b0, 0);
      wait_done(3'd4, 1, "transform stripe");
      check(!last_done[4].lpddr_error && !last_done[4].saturated, "transform stripe: no flags");
      check(done_outstanding[4] == 0, "transform stripe: done after its last write response");
      check_image(1, "transform stripe");
      mixed_rate  = (1000 * transform_pairs) / (transform_pairs + transform_stalls);
      sample_rate = int'((1000 * transform_samples) / transform_clocks);
      $display("levels mixed: %0d level-1 pairs per 1000 clocks, %0d input samples per 1000 clocks",
               mixed_rate, sample_rate);
      check(mixed_rate >= 500, $sformatf(
            "levels mixed: %0d level-1 pairs per 1000 clocks, one coefficient a clock needs 500",
            mixed_rate
            ));
      check(transform_pairs == Bands * 512 * 16, $sformatf(
            "transform stripe: %0d level-1 pairs", transform_pairs));
      check(id_bursts[0] > 0 && id_bursts[1] > 0 && id_bursts[2] > 0 && id_bursts[3] > 0, $sformatf(
            "bursts by id: %0d %0d %0d %0d", id_bursts[0], id_bursts[1], id_bursts[2], id_bursts[3]
            ));
      check(max_in_flight <= MaxWrites, $sformatf(
            "%0d writes in flight at most, limit %0d", max_in_flight, MaxWrites));

      // a fixed latency neither reorders responses nor fills the limit
      if (latency_max > latency_min) begin
        check(overtakes > 0, $sformatf("%0d write responses overtook an older burst", overtakes));
        check(max_in_flight == MaxWrites, $sformatf("write limit of %0d reached", MaxWrites));
      end

      // stripe 2: the three levels at once, saturation, an error and held responses
      make_stripe(2, 2, 3'd5, 6);
      error_serial = burst_serial + 500;
      hold_b = 1'b0;
      l1_pairs = 0;
      l1_stalls = 0;
      run_stripe(2, 1'b0);
      $display("levels at once: %0d level-1 pairs per 1000 clocks",
               (1000 * l1_pairs) / (l1_pairs + l1_stalls));
      hold_b = 1'b1;
      repeat (HoldClocks) @(posedge clk);
      check(outstanding[2] > 0, "held responses: writes still outstanding");
      check(done_count[5] == 0, "held responses: no done while responses are held");
      hold_b = 1'b0;
      wait_done(3'd5, 1, "error stripe");
      check(last_done[5].lpddr_error, "error stripe: lpddr_error flagged");
      check(last_done[5].saturated, "error stripe: saturation flagged");
      check(done_outstanding[5] == 0, "error stripe: done after its last write response");
      check_image(2, "error stripe");

      // stripe 3: aborted part way, then stripe 4 on the same tag
      make_stripe(3, 1, 3'd1, 0);
      run_stripe(3, 1'b1);
      repeat (2000) @(posedge clk);
      check(abort_count[1] == 1, "aborted stripe: abort reported");
      check(done_count[1] == 0, "aborted stripe: no done");
      make_stripe(4, 1, 3'd1, 0);
      run_stripe(4, 1'b0);
      wait_done(3'd1, 1, "stripe after abort");
      check(!last_done[1].lpddr_error && !last_done[1].saturated, "stripe after abort: no flags");
      check_image(4, "stripe after abort");

      // stripes 5 and 6 overlap, level 1 still on the first while 2 and 3 are on the second
      make_stripe(5, 0, 3'd6, 0);
      make_stripe(6, 2, 3'd7, 0);
      fork
        begin
          drive_level(5, 1, 1'b0);
          drive_level(6, 1, 1'b0);
        end
        begin
          drive_level(5, 2, 1'b0);
          drive_level(6, 2, 1'b0);
        end
        begin
          drive_level(5, 3, 1'b0);
          drive_level(6, 3, 1'b0);
        end
      join
      wait_done(3'd6, 1, "first overlapped stripe");
      wait_done(3'd7, 1, "second overlapped stripe");
      check(done_outstanding[6] == 0 && done_outstanding[7] == 0,
            "overlapped stripes: done after their last write responses");
      check(!last_done[6].lpddr_error && !last_done[7].lpddr_error, "overlapped stripes: no flags");
      check_image(5, "first overlapped stripe");
      check_image(6, "second overlapped stripe");

      // stripe 8 dropped while its first write address is held by the slave
      make_stripe(8, 2, 3'd5, 0);
      aw_ready_percent = 0;
      drivers_left = 1;
      fork
        drive_span(8, 1, 0, 8192, 1'b1);
      join_none
      wait_stalled(50, stalled);
      check(stalled && writer_aw_held,
            "abort under address backpressure: address held at the abort");
      job_abort();
      repeat (300) @(posedge clk);
      check(writer_aw_after_abort == 0 && writer_req.aw_valid,
            "abort under address backpressure: held address still raised");
      aw_ready_percent = 75;
      end_drain("abort under address backpressure");
      check_abort("abort under address backpressure");
      check(held_at_abort && writer_aw_after_abort == 1,
            "abort under address backpressure: the held address alone started");
      check(done_count[5] == 1 && abort_count[5] == 0,
            "abort under address backpressure: no event for the dropped stripe");

      // stripes 9 and 10 dropped by a job abort. Stripe 10 has ended level 3 with its own
      // abort marker, stripe 9 fills the write limit behind held responses until level 1
      // stalls, and the rest of both arrives in the drain.
      make_stripe(9, 0, 3'd2, 0);
      make_stripe(10, 1, 3'd4, 0);
      // an error response of stripe 10 returns in the drain and must not flag stripe 11
      hold_b = 1'b1;
      error_serial = burst_serial + 2;
      drivers_left = 5;
      drive_span(10, 3, 0, 24, 1'b1);
      repeat (100) @(posedge clk);
      fork
        begin
          drive_span(9, 1, 0, 8192, 1'b0);
          drive_span(10, 1, 0, 3000, 1'b1);
        end
        drive_span(9, 2, 0, 1024, 1'b0);
        drive_span(9, 3, 0, 256, 1'b0);
      join_none
      wait_stalled(50, stalled);
      check(stalled, "abort with runs queued: level 1 stalled by the write limit");
      job_abort();
      repeat (200) @(posedge clk);
      check(in_flight_at_abort == MaxWrites, $sformatf(
            "abort with runs queued: %0d writes in flight at the abort", in_flight_at_abort));
      hold_b = 1'b0;
      end_drain("abort with runs queued");
      check_abort("abort with runs queued");
      check(done_count[2] == 1 && done_count[4] == 1 && abort_count[2] == 0 && abort_count[4] == 0,
            "abort with runs queued: no event for the dropped stripes");

      // stripe 11 on the tag and buffer of stripe 10, whole and exact, with level 3 last
      make_stripe(11, 1, 3'd4, 0);
      fork
        drive_level(11, 1, 1'b0);
        drive_level(11, 2, 1'b0);
      join
      repeat (2000) @(posedge clk);
      check(done_count[4] == 1, "stripe after job abort: no done before level 3");
      drive_level(11, 3, 1'b0);
      wait_done(3'd4, 2, "stripe after job abort");
      check(abort_count[4] == 0, "stripe after job abort: not reported aborted");
      check(!last_done[4].lpddr_error && !last_done[4].saturated,
            "stripe after job abort: no flags");
      check(done_outstanding[4] == 0, "stripe after job abort: done after its last write response");
      check_image(11, "stripe after job abort");
    end else begin
      // stripe 7: 9/7 emission at one sample a clock with the top-level memory model's
      // response delay, each level held by a full next port of 12 LLL samples
      latency_min = 2;
      latency_max = 81;
      make_stripe(7, 1, 3'd3, 0);
      drive_transform(7, 1'b1, 12);
      wait_done(3'd3, 1, "9/7 stripe");
      check(!last_done[3].lpddr_error && !last_done[3].saturated, "9/7 stripe: no flags");
      check_image(7, "9/7 stripe");
      $display("9/7 levels mixed: %0d input samples per 1000 clocks, %0d stall clocks",
               (1000 * transform_samples) / (transform_samples + transform_stalls),
               transform_stalls);
      check(transform_stalls == 0, $sformatf(
            "9/7 stripe: the transform input waited %0d clocks", transform_stalls));
    end

    repeat (100) @(posedge clk);
    check(idle, "writer idle at the end");
    check(
        aw_queue.size() == 0 && early_beats.size() == 0 && responses_waiting() == 0
          && in_flight == 0,
        "no bus traffic left");
    check(data_gaps == 0, $sformatf(
          "%0d clocks with an accepted burst and no write data offered", data_gaps));
    check(events_after_idle == 0, $sformatf(
          "%0d done or abort events in the clock after idle", events_after_idle));
    if (!case97) begin
      check(saturated_made != 0 && saturated_seen == saturated_made, $sformatf(
            "%0d coefficients saturated, %0d counted", saturated_made, saturated_seen));
    end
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
