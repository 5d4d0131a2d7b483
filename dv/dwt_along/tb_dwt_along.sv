module tb;

  import lmj_pkg::*;

  parameter int unsigned Level = 1;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned MaxStripes = 4;
  localparam int unsigned TimeoutCycles = 40_000_000;
  localparam bit HasNext = Level < Cfg.levels;
  localparam int SegmentBandsHere = int'(Cfg.segment_bands >> (Level - 1));

  logic clk;
  logic rst_n;

  stripe_rec_t [Cfg.record_slots-1:0] records;
  logic in_valid;
  logic in_ready;
  dwt_beat_t in_beat;
  logic pair_valid;
  logic pair_ready;
  dwt_pair_t pair;
  logic next_valid;
  logic next_ready;
  dwt_beat_t next_beat;
  logic idle;

  // run settings
  int unsigned bands;
  int unsigned stripe_bands[MaxStripes];
  bit stripe97[MaxStripes];
  int unsigned stripes;
  int unsigned stall;
  int unsigned order;
  int unsigned seed;
  string in_path[MaxStripes];
  string ref_path[MaxStripes];
  string out_path[MaxStripes];
  string float_path[MaxStripes];
  string tolerance_path[MaxStripes];
  int unsigned cut[MaxStripes];
  int unsigned flip_bits;

  // stripe arrays, indexed line, band, pixel
  int unsigned lines;
  int unsigned band_lines[MaxStripes];
  int unsigned pixels;
  int stimulus[MaxStripes][];
  int expected[MaxStripes][];
  int got[MaxStripes][];
  byte writes[MaxStripes][];
  bit expected_ok[MaxStripes];

  // flag bookkeeping per stripe
  int unsigned pair_beats[MaxStripes];
  int unsigned next_beats[MaxStripes];
  int unsigned pair_first_errors[MaxStripes];
  int unsigned pair_last_seen[MaxStripes];
  int unsigned next_first_errors[MaxStripes];
  int unsigned next_last_seen[MaxStripes];
  int unsigned pair_markers[MaxStripes];
  int unsigned next_markers[MaxStripes];
  int unsigned late_beats[MaxStripes];
  int unsigned last_pair_index[MaxStripes];
  int unsigned last_next_index[MaxStripes];
  bit pair_done[MaxStripes];
  bit next_done[MaxStripes];

  int unsigned ready_drops;
  int unsigned allowed_drops;
  int unsigned bad_positions;
  int unsigned passed;
  int unsigned failed;
  bit sending_done;
  bit idle_seen_busy;

  tb_random::generator rng;

  lmj_pkg::ecc_event_t ecc_event;

  // line stores, numbered as the stage's store array
  localparam int unsigned LineStores = 6;
  localparam int unsigned StoreEven = 0;
  localparam int unsigned StoreOdd = 1;
  localparam int unsigned StoreDetail = 2;
  localparam int unsigned StoreSmooth = 3;
  localparam int unsigned StoreSecondDetail = 4;
  localparam int unsigned StorePosition = 5;
  localparam string StoreNames[LineStores] = '{
      "even",
      "odd",
      "detail",
      "smooth",
      "second detail",
      "position"
  };

  // store words and their tiling into 2,048 x 39 macros
  localparam int unsigned Pack = (Level == 3) ? 4 : 8;
  localparam int unsigned CoefField = 21;
  localparam int unsigned PositionField = 17;
  localparam int unsigned MacroBits = 39;
  localparam int unsigned MacroAddressBits = 11;
  localparam int unsigned MacroIndexBits = 6;

  function automatic int unsigned stored_bits(input int unsigned data_bits);
    int unsigned hamming;
    hamming = 1;
    while ((1 << hamming) < data_bits + hamming + 1) hamming++;
    return data_bits + hamming + 1;
  endfunction

  function automatic int unsigned field_bits(input int unsigned store);
    return (store == StorePosition) ? PositionField : CoefField;
  endfunction

  // memory-error flips
  localparam int unsigned MaxFlips = 40;
  localparam int unsigned FlipLine = 6;
  localparam int unsigned EventWindow = 16;

  typedef struct packed {
    int unsigned stripe;
    int unsigned store;
    int unsigned word;
    bit tail;
    bit due;
    bit flipped;
    bit read_known;
    int unsigned read_clock;
    int unsigned events;
    int unsigned delay;
    lmj_pkg::ecc_event_t seen;
  } flip_t;

  flip_t flips[MaxFlips];
  int unsigned flip_count;
  int unsigned stray_events;
  int unsigned clocks;
  event flip_request;

  // driver position, for the flips
  int unsigned drive_stripe = 0;
  int unsigned drive_line = 0;
  int unsigned drive_position = 0;

  lmj_dwt_along #(
      .Cfg  (Cfg),
      .Level(Level)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .records_i   (records),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_i        (in_beat),
      .pair_valid_o(pair_valid),
      .pair_ready_i(pair_ready),
      .pair_o      (pair),
      .next_valid_o(next_valid),
      .next_ready_i(next_ready),
      .next_o      (next_beat),
      .idle_o      (idle),
      .ecc_o       (ecc_event)
  );

  // without flips no memory error may be reported
  assert_no_ecc_event :
  assert property (@(posedge clk) disable iff (!rst_n || flip_bits != 0)
    ecc_event.single === 1'b0 && ecc_event.double === 1'b0)
  else $error("memory error reported");

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // handshakes are judged on the values before the edge
  clocking cb @(posedge clk);
    input rst_n, in_valid, in_ready, pair_valid, pair_ready, pair, next_valid, next_ready;
    input next_beat, idle, ecc_event;
  endclocking

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  function automatic int unsigned index_of(input int unsigned stripe, input int unsigned line,
                                           input int unsigned band, input int unsigned pixel);
    return (line * band_lines[stripe] + band) * pixels + pixel;
  endfunction

  function automatic int tag_stripe(input tag_t tag);
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      if (tag == tag_t'(stripe + 1)) return int'(stripe);
    end
    return -1;
  endfunction

  // text array files: "Y NB W" and then the values
  function automatic bit read_array(input int unsigned stripe, input string path,
                                    output int values[]);
    int fd;
    int code;
    int y;
    int nb;
    int w;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 1'b0;
    end
    code = $fscanf(fd, "%d %d %d", y, nb, w);
    if (code != 3 || y != int'(lines) || nb != int'(band_lines[stripe]) || w != int'(pixels)) begin
      $display("FAIL %s: shape %0d %0d %0d, expected %0d %0d %0d", path, y, nb, w, lines,
               band_lines[stripe], pixels);
      $fclose(fd);
      return 1'b0;
    end
    values = new[lines * band_lines[stripe] * pixels];
    foreach (values[index]) begin
      code = $fscanf(fd, "%d", values[index]);
      if (code != 1) begin
        $display("FAIL %s: short at value %0d", path, index);
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // the floating-point reference has the same layout with real values
  function automatic bit read_real_array(input int unsigned stripe, input string path,
                                         output real values[]);
    int fd;
    int code;
    int y;
    int nb;
    int w;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 1'b0;
    end
    code = $fscanf(fd, "%d %d %d", y, nb, w);
    if (code != 3 || y != int'(lines) || nb != int'(band_lines[stripe]) || w != int'(pixels)) begin
      $display("FAIL %s: wrong shape", path);
      $fclose(fd);
      return 1'b0;
    end
    values = new[lines * band_lines[stripe] * pixels];
    foreach (values[index]) begin
      code = $fscanf(fd, "%f", values[index]);
      if (code != 1) begin
        $display("FAIL %s: short at value %0d", path, index);
        $fclose(fd);
        return 1'b0;
      end
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic bit read_tolerance(input string path, output real tolerance);
    int fd;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      return 1'b0;
    end
    code = $fscanf(fd, "%f", tolerance);
    $fclose(fd);
    return code == 1;
  endfunction

  // a whole 9/7 stripe against the floating-point lifting without rounding
  task automatic check_float(input int unsigned stripe);
    real exact[];
    real tolerance;
    real difference;
    real largest;
    int unsigned outside;
    bit ok;
    ok = read_tolerance(tolerance_path[stripe], tolerance);
    ok = ok && read_real_array(stripe, float_path[stripe], exact);
    check(ok, $sformatf("stripe %0d floating-point reference read", stripe));
    if (!ok) return;
    largest = 0.0;
    outside = 0;
    foreach (exact[index]) begin
      difference = real'(got[stripe][index]) - exact[index];
      if (difference < 0.0) difference = -difference;
      if (difference > largest) largest = difference;
      if (difference > tolerance) outside++;
    end
    $display("stripe %0d: largest difference from the floating-point reference %0.3f, bound %0.3f",
             stripe, largest, tolerance);
    check(outside == 0, $sformatf(
          "stripe %0d: %0d values outside the floating-point bound", stripe, outside));
  endtask

  function automatic void write_array(input int unsigned stripe, input string path,
                                      input int values[]);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("FAIL cannot write %s", path);
      failed++;
      return;
    end
    $fdisplay(fd, "%0d %0d %0d", lines, band_lines[stripe], pixels);
    for (int unsigned row = 0; row < lines * band_lines[stripe]; row++) begin
      for (int unsigned pixel = 0; pixel < pixels; pixel++) begin
        $fwrite(fd, "%0d%s", values[row*pixels+pixel], (pixel == pixels - 1) ? "\n" : " ");
      end
    end
    $fclose(fd);
  endfunction

  // driver
  task automatic send_stripe(input int unsigned stripe);
    int unsigned beat;
    int unsigned total;
    int unsigned band;
    int unsigned pixel;
    int unsigned line_positions;
    dwt_beat_t   next_in;
    line_positions = band_lines[stripe] * pixels;
    total = (cut[stripe] != 0) ? cut[stripe] : lines * line_positions;
    beat = 0;
    for (int unsigned line = 0; line < lines && beat < total; line++) begin
      for (int unsigned outer = 0; outer < line_positions && beat < total; outer++) begin
        // order 1 walks pixels outermost to show that the stage ignores position fields
        if (order == 1) begin
          band  = outer % band_lines[stripe];
          pixel = outer / band_lines[stripe];
        end else begin
          band  = outer / pixels;
          pixel = outer % pixels;
        end
        while (stall != 0 && rng.chance(
            20
        )) begin
          in_valid <= 1'b0;
          @(cb);
        end
        next_in = '0;
        next_in.data = coef_t'(stimulus[stripe][index_of(stripe, line, band, pixel)]);
        next_in.band = BandWidth'(band);
        next_in.pixel = PixelWidth'(pixel);
        next_in.line = LineWidth'(line);
        next_in.tag = tag_t'(stripe + 1);
        next_in.first = (beat == 0);
        next_in.last = (beat == lines * band_lines[stripe] * pixels - 1);
        drive_stripe = stripe;
        drive_line = line;
        drive_position = outer;
        in_valid <= 1'b1;
        in_beat  <= next_in;
        do @(cb); while (!cb.in_ready);
        if (flip_bits != 0) note_read(stripe, line, outer);
        beat++;
      end
    end
    if (cut[stripe] != 0) begin
      next_in = '0;
      next_in.tag = tag_t'(stripe + 1);
      next_in.abort = 1'b1;
      in_valid <= 1'b1;
      in_beat  <= next_in;
      do @(cb); while (!cb.in_ready);
    end
  endtask

  // output readiness
  always @(cb) begin
    if (stall != 0) begin
      pair_ready <= rng.chance(70);
      next_ready <= rng.chance(70);
    end else begin
      pair_ready <= 1'b1;
      next_ready <= 1'b1;
    end
  end

  // in_ready must hold while every output is taken
  always @(cb) begin
    if (cb.rst_n && stall == 0 && cb.in_valid && !cb.in_ready) begin
      ready_drops++;
    end
    if (cb.rst_n && cb.in_valid && !cb.idle) begin
      idle_seen_busy = 1'b1;
    end
  end

  task automatic place(input int stripe, input int unsigned line, input int unsigned band,
                       input int unsigned pixel, input int value);
    int unsigned index;
    if (line >= lines || band >= band_lines[stripe] || pixel >= pixels) begin
      bad_positions++;
      return;
    end
    index = index_of(stripe, line, band, pixel);
    got[stripe][index] = value;
    if (writes[stripe][index] != 8'd127) begin
      writes[stripe][index]++;
    end
  endtask

  // pair monitor
  always @(cb) begin
    int stripe;
    dwt_pair_t pair_seen;
    pair_seen = cb.pair;
    if (cb.rst_n && cb.pair_valid && cb.pair_ready) begin
      stripe = tag_stripe(pair_seen.tag);
      if (stripe < 0) begin
        bad_positions++;
      end else if (pair_markers[stripe] != 0 || pair_done[stripe]) begin
        late_beats[stripe]++;
      end else if (pair_seen.abort) begin
        pair_markers[stripe]++;
      end else begin
        if (pair_seen.first != (pair_beats[stripe] == 0)) begin
          pair_first_errors[stripe]++;
        end
        if (pair_seen.last) begin
          pair_last_seen[stripe]++;
          last_pair_index[stripe] = pair_beats[stripe];
          pair_done[stripe] = 1'b1;
        end
        if (pair_seen.lo_valid) begin
          place(stripe, int'(pair_seen.lo_line), int'(pair_seen.band), int'(pair_seen.pixel),
                int'(pair_seen.lo));
        end
        if (pair_seen.hi_valid) begin
          place(stripe, int'(pair_seen.hi_line), int'(pair_seen.band), int'(pair_seen.pixel),
                int'(pair_seen.hi));
        end
        pair_beats[stripe]++;
      end
    end
  end

  // next-level monitor
  always @(cb) begin
    int stripe;
    dwt_beat_t next_seen;
    next_seen = cb.next_beat;
    if (cb.rst_n && cb.next_valid && cb.next_ready) begin
      stripe = tag_stripe(next_seen.tag);
      if (!HasNext || stripe < 0) begin
        bad_positions++;
      end else if (next_markers[stripe] != 0 || next_done[stripe]) begin
        late_beats[stripe]++;
      end else if (next_seen.abort) begin
        next_markers[stripe]++;
      end else begin
        if (next_seen.first != (next_beats[stripe] == 0)) begin
          next_first_errors[stripe]++;
        end
        if (next_seen.last) begin
          next_last_seen[stripe]++;
          last_next_index[stripe] = next_beats[stripe];
          next_done[stripe] = 1'b1;
        end
        // the next level counts k * (n/2) + s; map back to this level's band k * n + s
        place(stripe, int'(next_seen.line),
              (int'(next_seen.band) / (SegmentBandsHere / 2)) * SegmentBandsHere
              + (int'(next_seen.band) % (SegmentBandsHere / 2)),
              int'(next_seen.pixel), int'(next_seen.data));
        next_beats[stripe]++;
      end
    end
  end

  // flip plan
  function automatic void add_flip(input int unsigned stripe, input int unsigned store,
                                   input int unsigned word, input bit tail);
    if (flip_count == MaxFlips) begin
      $display("FAIL more than %0d flips", MaxFlips);
      failed++;
      return;
    end
    flips[flip_count] = '0;
    flips[flip_count].stripe = stripe;
    flips[flip_count].store = store;
    flips[flip_count].word = word;
    flips[flip_count].tail = tail;
    flip_count++;
  endfunction

  // Every whole stripe gets a flip in each store that line 6 reads, and a 9/7 stripe one in each
  // store that its tail reads and one more in the first tail word. A line-6 flip is made as the
  // line starts, long after the word's last write, and a tail flip at the stripe's last beat,
  // after line Y-1 wrote the word. Either word is read once before it is written again. The words
  // of one line or tail are at least 8 apart, so no two events share a clock or a window.
  function automatic void plan_flips();
    int unsigned words;
    int unsigned last_store;
    flip_count = 0;
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      if (cut[stripe] == 0) begin
        words = band_lines[stripe] * pixels / Pack;
        last_store = stripe97[stripe] ? StoreSecondDetail : StoreDetail;
        for (int unsigned store = StoreEven; store <= last_store; store++) begin
          add_flip(stripe, store, words / 4 + 8 * store, 1'b0);
        end
        if (stripe97[stripe]) begin
          add_flip(stripe, StoreDetail, 0, 1'b1);
          for (int unsigned store = StoreDetail; store <= StorePosition; store++) begin
            add_flip(stripe, store, words / 2 + 8 * (store - StoreDetail), 1'b1);
          end
        end
      end
    end
  endfunction

  // One flip inverts the top bit of the word's second field, so an uncorrected read shows in
  // the output. Two flips invert Hamming bits 0 and 1, so the data read stays exact and every
  // stripe can still be compared with the reference.
  function automatic int unsigned flip_index(input int unsigned store, input int unsigned which);
    if (flip_bits == 1) return 2 * field_bits(store) - 1;
    return Pack * field_bits(store) + which;
  endfunction

  for (genvar store = 0; store < LineStores; store++) begin : gen_flip_store
    localparam int unsigned Columns = (stored_bits(
        Pack * field_bits(store)
    ) + MacroBits - 1) / MacroBits;

    for (genvar column = 0; column < Columns; column++) begin : gen_flip_column
      always @(flip_request) begin
        int unsigned bit_index;
        for (int unsigned flip = 0; flip < flip_count; flip++) begin
          if (flips[flip].due && flips[flip].store == store) begin
            for (int unsigned which = 0; which < flip_bits; which++) begin
              bit_index = flip_index(store, which);
              if (bit_index / MacroBits == column) begin
                dut.gen_store[store].u_store.gen_macros.gen_row[0].gen_column[column].u_macro
                    .gen_macro.u_macro.flip_bit(
                    MacroAddressBits'(flips[flip].word), MacroIndexBits'(bit_index % MacroBits));
              end
            end
          end
        end
      end
    end
  end

  // flips are made between clock edges
  always @(negedge clk) begin
    bit any;
    clocks++;
    if (rst_n && flip_bits != 0) begin
      any = 1'b0;
      for (int unsigned flip = 0; flip < flip_count; flip++) begin
        if (!flips[flip].flipped && flips[flip].stripe == drive_stripe && (flips[flip].tail ?
            drive_line == lines - 1 && drive_position == band_lines[drive_stripe] * pixels - 1 :
            drive_line == FlipLine && drive_position == 0)) begin
          flips[flip].due = 1'b1;
          any = 1'b1;
        end
      end
      if (any) begin
        ->flip_request;
        #1;
        for (int unsigned flip = 0; flip < flip_count; flip++) begin
          if (flips[flip].due) begin
            flips[flip].due = 1'b0;
            flips[flip].flipped = 1'b1;
          end
        end
      end
    end
  end

  // A line-6 word is read when its first position is taken. The tail starts in the clock after
  // the stripe's last beat and reads word k at its position Pk.
  function automatic void note_read(input int unsigned stripe, input int unsigned line,
                                    input int unsigned position);
    for (int unsigned flip = 0; flip < flip_count; flip++) begin
      if (flips[flip].stripe == stripe && !flips[flip].read_known) begin
        if (!flips[flip].tail && line == FlipLine && position == Pack * flips[flip].word) begin
          flips[flip].read_clock = clocks;
          flips[flip].read_known = 1'b1;
        end
        if (flips[flip].tail && line == lines - 1
            && position == band_lines[stripe] * pixels - 1) begin
          flips[flip].read_clock = clocks + 1 + Pack * flips[flip].word;
          flips[flip].read_known = 1'b1;
        end
      end
    end
  endfunction

  // memory error monitor
  always @(cb) begin
    lmj_pkg::ecc_event_t seen;
    int found;
    seen = cb.ecc_event;
    if (cb.rst_n && flip_bits != 0 && (seen.single || seen.double)) begin
      found = -1;
      for (int flip = 0; flip < int'(flip_count); flip++) begin
        if (found < 0 && flips[flip].read_known && flips[flip].events == 0
            && clocks >= flips[flip].read_clock
            && clocks - flips[flip].read_clock <= EventWindow) begin
          found = flip;
        end
      end
      if (found < 0) begin
        stray_events++;
        $display(
            "clock %0d: event single %0b double %0b has_tag %0b tag %0d without a flipped read",
            clocks, seen.single, seen.double, seen.has_tag, seen.tag);
      end else begin
        flips[found].events++;
        flips[found].seen  = seen;
        flips[found].delay = clocks - flips[found].read_clock;
      end
    end
  end

  // A corrected error names no stripe, because an event with a tag and without the double bit
  // flags the named stripe. An uncorrectable one names the stripe whose word was read.
  task automatic check_flips();
    lmj_pkg::ecc_event_t expected;
    lmj_pkg::ecc_event_t seen;
    string where;
    bit as_expected;
    int unsigned shortest;
    int unsigned longest;
    check(flip_bits <= 2, $sformatf("%0d bits flipped in a word", flip_bits));
    check(stall == 0 && order == 0 && lines > FlipLine,
          "flips at one beat per clock in band order");
    check(flip_count != 0, "flips planned");
    shortest = EventWindow;
    longest  = 0;
    for (int unsigned flip = 0; flip < flip_count; flip++) begin
      expected = '0;
      expected.single = (flip_bits == 1);
      expected.double = (flip_bits == 2);
      expected.has_tag = (flip_bits == 2);
      expected.tag = expected.has_tag ? tag_t'(flips[flip].stripe + 1) : '0;
      seen = flips[flip].seen;
      where = $sformatf(
          "stripe %0d %s store word %0d%s",
          flips[flip].stripe,
          StoreNames[flips[flip].store],
          flips[flip].word,
          flips[flip].tail ? " in the tail" : ""
      );
      check(flips[flip].flipped && flips[flip].read_known, $sformatf("%s flipped", where));
      check(flips[flip].events == 1, $sformatf("%s: %0d events", where, flips[flip].events));
      as_expected = seen.single == expected.single && seen.double == expected.double
          && seen.has_tag == expected.has_tag && (!expected.has_tag || seen.tag == expected.tag);
      check(flips[flip].events == 0 || as_expected, $sformatf(
            "%s: single %0b double %0b has_tag %0b tag %0d, expected %0b %0b %0b %0d",
            where,
            seen.single,
            seen.double,
            seen.has_tag,
            seen.tag,
            expected.single,
            expected.double,
            expected.has_tag,
            expected.tag
            ));
      if (flips[flip].events != 0 && flips[flip].delay < shortest) shortest = flips[flip].delay;
      if (flips[flip].events != 0 && flips[flip].delay > longest) longest = flips[flip].delay;
    end
    check(stray_events == 0, $sformatf("%0d memory error events without a flip", stray_events));
    $display("%0d words flipped, events %0d to %0d clocks after the read", flip_count, shortest,
             longest);
  endtask

  // a pair leaves on every even line from 2 (5/3) or 4 (9/7) and on the last line
  function automatic int unsigned written_before(input int unsigned stripe,
                                                 input int unsigned beats);
    int unsigned count;
    int unsigned line_positions;
    int unsigned in_line;
    int unsigned first_line;
    line_positions = band_lines[stripe] * pixels;
    first_line = stripe97[stripe] ? 4 : 2;
    count = 0;
    for (int unsigned line = 1; line < lines; line++) begin
      in_line = (beats > line * line_positions) ? beats - line * line_positions : 0;
      if (in_line > line_positions) in_line = line_positions;
      if ((line % 2 == 0 && line >= first_line) || line == lines - 1) count += 2 * in_line;
    end
    return count;
  endfunction

  // a stripe after a whole 9/7 stripe waits at its line 2 until the last pair
  // of the stripe before has left, one position a clock
  function automatic int unsigned tail_wait(input int unsigned stripe);
    int unsigned tail_positions;
    int unsigned line_positions;
    if (stripe == 0 || !stripe97[stripe-1] || cut[stripe-1] != 0) return 0;
    tail_positions = band_lines[stripe-1] * pixels;
    line_positions = band_lines[stripe] * pixels;
    return (tail_positions > 2 * line_positions) ? tail_positions - 2 * line_positions : 0;
  endfunction

  // results of one stripe against the reference
  task automatic check_stripe(input int unsigned stripe);
    int unsigned mismatches;
    int unsigned missing;
    int unsigned doubles;
    int unsigned shown;
    int unsigned total;
    int unsigned lll_per_line;
    total = lines * band_lines[stripe] * pixels;
    lll_per_line = band_lines[stripe] * pixels / 4;
    mismatches = 0;
    missing = 0;
    doubles = 0;
    shown = 0;
    for (int unsigned index = 0; index < total; index++) begin
      if (writes[stripe][index] == 0) begin
        missing++;
      end else begin
        if (writes[stripe][index] > 1) doubles++;
        if (!expected_ok[stripe] || got[stripe][index] != expected[stripe][index]) begin
          mismatches++;
          if (shown < 8 && expected_ok[stripe]) begin
            shown++;
            $display("stripe %0d line %0d band %0d pixel %0d: got %0d, expected %0d", stripe,
                     index / (band_lines[stripe] * pixels), (index / pixels) % band_lines[stripe],
                     index % pixels, got[stripe][index], expected[stripe][index]);
          end
        end
      end
    end
    check(expected_ok[stripe], $sformatf("stripe %0d reference read", stripe));
    check(doubles == 0, $sformatf("stripe %0d: %0d positions written twice", stripe, doubles));
    check(mismatches == 0, $sformatf("stripe %0d: %0d values differ", stripe, mismatches));
    check(late_beats[stripe] == 0, $sformatf(
          "stripe %0d: %0d beats after its end", stripe, late_beats[stripe]));
    if (cut[stripe] == 0) begin
      check(missing == 0, $sformatf("stripe %0d: %0d positions never written", stripe, missing));
      check(pair_beats[stripe] == lines / 2 * band_lines[stripe] * pixels, $sformatf(
            "stripe %0d: %0d pair beats", stripe, pair_beats[stripe]));
      check(pair_first_errors[stripe] == 0, $sformatf("stripe %0d pair first flags", stripe));
      check(pair_last_seen[stripe] == 1 && last_pair_index[stripe] == pair_beats[stripe] - 1,
            $sformatf("stripe %0d pair last flag", stripe));
      check(pair_markers[stripe] == 0 && next_markers[stripe] == 0, $sformatf(
            "stripe %0d: marker on a whole stripe", stripe));
      if (HasNext) begin
        check(next_beats[stripe] == lines / 2 * lll_per_line, $sformatf(
              "stripe %0d: %0d next beats", stripe, next_beats[stripe]));
        check(next_first_errors[stripe] == 0, $sformatf("stripe %0d next first flags", stripe));
        check(next_last_seen[stripe] == 1 && last_next_index[stripe] == next_beats[stripe] - 1,
              $sformatf("stripe %0d next last flag", stripe));
      end
      write_array(stripe, out_path[stripe], got[stripe]);
      if (stripe97[stripe]) check_float(stripe);
    end else begin
      // an aborted stripe keeps what was complete and ends with markers
      check(pair_markers[stripe] == 1, $sformatf("stripe %0d pair marker", stripe));
      check(!HasNext || next_markers[stripe] == 1, $sformatf("stripe %0d next marker", stripe));
      check(pair_last_seen[stripe] == 0 && next_last_seen[stripe] == 0, $sformatf(
            "stripe %0d: last flag on an aborted stripe", stripe));
      check(total - missing == written_before(stripe, cut[stripe]), $sformatf(
            "stripe %0d: %0d positions before the abort, expected %0d",
            stripe,
            total - missing,
            written_before(
                stripe, cut[stripe]
            )
            ));
    end
  endtask

  initial begin
    int unsigned cycles;
    int unsigned filter_number;
    if (!$value$plusargs("bands=%d", bands)) bands = 256;
    if (!$value$plusargs("stripes=%d", stripes)) stripes = 2;
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("order=%d", order)) order = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("flip=%d", flip_bits)) flip_bits = 0;
    rng = new(seed);
    lines = Cfg.stripe_lines >> (Level - 1);
    pixels = Cfg.strip_pixels >> (Level - 1);
    passed = 0;
    failed = 0;
    ready_drops = 0;
    bad_positions = 0;
    idle_seen_busy = 1'b0;
    sending_done = 1'b0;

    check(stripes >= 1 && stripes <= MaxStripes, "stripe count");
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      if (!$value$plusargs($sformatf("in%0d=%%s", stripe), in_path[stripe])) in_path[stripe] = "";
      if (!$value$plusargs($sformatf("ref%0d=%%s", stripe), ref_path[stripe])) begin
        ref_path[stripe] = "";
      end
      if (!$value$plusargs($sformatf("out%0d=%%s", stripe), out_path[stripe])) begin
        out_path[stripe] = $sformatf("along_out%0d.txt", stripe);
      end
      if (!$value$plusargs($sformatf("cut%0d=%%d", stripe), cut[stripe])) cut[stripe] = 0;
      if (!$value$plusargs($sformatf("float%0d=%%s", stripe), float_path[stripe])) begin
        float_path[stripe] = "";
      end
      if (!$value$plusargs($sformatf("tol%0d=%%s", stripe), tolerance_path[stripe])) begin
        tolerance_path[stripe] = "";
      end
      if (!$value$plusargs($sformatf("bands%0d=%%d", stripe), stripe_bands[stripe])) begin
        stripe_bands[stripe] = bands;
      end
      if (!$value$plusargs($sformatf("filter%0d=%%d", stripe), filter_number)) filter_number = 53;
      check(filter_number == 53 || filter_number == 97, $sformatf("stripe %0d filter", stripe));
      stripe97[stripe]   = (filter_number == 97);
      band_lines[stripe] = stripe_bands[stripe] >> (Level - 1);
      check(read_array(stripe, in_path[stripe], stimulus[stripe]), $sformatf(
            "stripe %0d input", stripe));
      expected_ok[stripe] = read_array(stripe, ref_path[stripe], expected[stripe]);
      got[stripe] = new[lines * band_lines[stripe] * pixels];
      writes[stripe] = new[lines * band_lines[stripe] * pixels];
      pair_beats[stripe] = 0;
      next_beats[stripe] = 0;
      pair_first_errors[stripe] = 0;
      next_first_errors[stripe] = 0;
      pair_last_seen[stripe] = 0;
      next_last_seen[stripe] = 0;
      pair_markers[stripe] = 0;
      next_markers[stripe] = 0;
      late_beats[stripe] = 0;
      pair_done[stripe] = 1'b0;
      next_done[stripe] = 1'b0;
    end

    records = '0;
    for (int unsigned slot = 0; slot < Cfg.record_slots; slot++) begin
      records[slot].valid = 1'b1;
      records[slot].bands = BandCountWidth'(bands);
    end
    allowed_drops = 0;
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      records[stripe+1].bands  = BandCountWidth'(stripe_bands[stripe]);
      records[stripe+1].filter = stripe97[stripe] ? Filter97 : Filter53;
      allowed_drops += tail_wait(stripe);
    end
    stray_events = 0;
    flip_count   = 0;
    if (flip_bits != 0) plan_flips();

    in_valid = 1'b0;
    in_beat = '0;
    rst_n = 1'b0;
    repeat (3) @(cb);
    #1 rst_n = 1'b1;
    @(cb);
    check(idle, "idle after reset");

    fork
      begin
        for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
          if (stimulus[stripe].size() != 0) send_stripe(stripe);
        end
        in_valid <= 1'b0;
        sending_done = 1'b1;
      end
      begin
        cycles = 0;
        while (cycles < TimeoutCycles && !(sending_done && cb.idle)) begin
          @(cb);
          cycles++;
        end
      end
    join

    check(sending_done && idle, "stage drains to idle");
    check(idle_seen_busy, "idle low while a stripe is in the stage");
    if (allowed_drops != 0) begin
      $display("in_ready low for %0d clocks of input, %0d allowed", ready_drops, allowed_drops);
    end
    check(stall != 0 || ready_drops <= allowed_drops, $sformatf(
          "in_ready fell %0d times, %0d allowed by the tail waits", ready_drops, allowed_drops));
    check(bad_positions == 0, $sformatf("%0d beats with a bad tag or position", bad_positions));
    if (flip_bits != 0) check_flips();
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      check_stripe(stripe);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
