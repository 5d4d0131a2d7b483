module tb;

  import lmj_pkg::*;

`ifdef LMJ_TB_LEVEL
  localparam int unsigned Level = `LMJ_TB_LEVEL;
`else
  localparam int unsigned Level = 3;
`endif
`ifdef LMJ_TB_CROSS
  localparam bit Cross = 1'b1;
`else
  localparam bit Cross = 1'b0;
`endif

  localparam lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg;
  localparam int unsigned Lines = Cfg.stripe_lines >> (Level - 1);
  localparam int unsigned Pixels = Cfg.strip_pixels >> (Level - 1);
  localparam int unsigned Slots = Cfg.record_slots;
  localparam int unsigned MaxStripes = 4;

  logic clk;
  logic rst_n;
  stripe_rec_t [Slots-1:0] records;
  logic in_valid;
  logic in_ready;
  dwt_beat_t in_beat;
  logic out_valid;
  logic out_ready;
  dwt_beat_t out_beat;
  logic idle;

  // run settings
  int unsigned bands;
  int unsigned other_bands;
  string filters;
  int unsigned band_lines[MaxStripes];
  filter_e stripe_filter[MaxStripes];
  int unsigned base[MaxStripes];
  int unsigned total_beats;
  int unsigned allowed_drops;
  int unsigned stripes;
  int unsigned seed;
  int unsigned stall_percent;
  int unsigned gap_percent;
  int abort_stripe;
  int unsigned abort_after;
  string data_dir;
  string flip_mode;
  int unsigned beats_per_stripe[MaxStripes];

  // stimulus and collected results
  int stimulus[];
  int collected[];
  int unsigned hits[];
  int unsigned seen[MaxStripes];
  bit first_ok[MaxStripes];
  bit last_ok[MaxStripes];
  bit marker_seen[MaxStripes];
  bit after_marker[MaxStripes];
  int unsigned stray_beats;
  int unsigned order_faults;
  int unsigned ready_drops;
  int unsigned newest_stripe;
  bit driver_done;
  bit setup_done;

  int unsigned passed;
  int unsigned failed;

  // flipped store words and the error events by stripe
  bit flip_enabled;
  bit flip_column[2];
  int unsigned flips_done = 0;
  int unsigned coincident_errors = 0;
  int unsigned single_events = 0;
  int unsigned untagged_events = 0;
  int unsigned stripe_events[MaxStripes] = '{default: 0};

  tb_random::generator input_random;
  tb_random::generator output_random;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // settings and stimulus
  initial begin
    rst_n = 1'b0;
    setup_done = 1'b0;
    if (!$value$plusargs("bands=%d", bands)) bands = 16;
    if (!$value$plusargs("other_bands=%d", other_bands)) other_bands = bands;
    if (!$value$plusargs("filters=%s", filters)) filters = "5";
    if (!$value$plusargs("stripes=%d", stripes)) stripes = 2;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("abort_stripe=%d", abort_stripe)) abort_stripe = -1;
    if (!$value$plusargs("abort_after=%d", abort_after)) abort_after = 0;
    if (!$value$plusargs("dir=%s", data_dir)) data_dir = ".";
    if (!$value$plusargs("flip=%s", flip_mode)) flip_mode = "none";
    flip_enabled = (flip_mode != "none");
    if (stripes > MaxStripes) stripes = MaxStripes;
    // odd stripes take the other band count, filters cycle through the list
    total_beats = 0;
    allowed_drops = 0;
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      band_lines[stripe] = ((stripe % 2 == 1) ? other_bands : bands) >> (Level - 1);
      stripe_filter[stripe] = (filters[stripe%filters.len()] == "9") ? Filter97 : Filter53;
      beats_per_stripe[stripe] = Lines * band_lines[stripe] * Pixels;
      base[stripe] = total_beats;
      total_beats += beats_per_stripe[stripe];
      if (stripe > 0 && stripe_filter[stripe-1] == Filter97 && stripe_filter[stripe] == Filter53
          && int'(stripe - 1) != abort_stripe) begin
        allowed_drops += Cross ? 2 : 2 * Pixels;
      end
    end
    input_random = new(seed);
    output_random = new(seed ^ 32'h5a5a_0f0f);
    stimulus = new[total_beats];
    collected = new[total_beats];
    hits = new[total_beats];
    for (int unsigned index = 0; index < total_beats; index++) begin
      hits[index] = 0;
      collected[index] = 0;
    end
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      read_stripe(stripe);
    end
    records = '0;
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      records[stripe_tag(stripe)].valid = 1'b1;
      records[stripe_tag(stripe)].bands = BandCountWidth'((stripe % 2 == 1) ? other_bands : bands);
      records[stripe_tag(stripe)].filter = stripe_filter[stripe];
    end
    setup_done = 1'b1;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  function automatic tag_t stripe_tag(input int unsigned stripe);
    return tag_t'(3 * stripe + 2);
  endfunction

  function automatic int stripe_of(input tag_t tag);
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      if (stripe_tag(stripe) == tag) return int'(stripe);
    end
    return -1;
  endfunction

  task automatic read_stripe(input int unsigned stripe);
    int handle;
    int count;
    int value;
    int lines_read;
    int bands_read;
    int pixels_read;
    string path;
    path   = $sformatf("%s/in_%0d.txt", data_dir, stripe);
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("missing stimulus %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end
    count = $fscanf(handle, "%d %d %d", lines_read, bands_read, pixels_read);
    if (count != 3 || lines_read != int'(Lines) || bands_read != int'(band_lines[stripe])
        || pixels_read != int'(Pixels)) begin
      $display("stimulus %s has shape %0d %0d %0d", path, lines_read, bands_read, pixels_read);
      $display("0 passed, 1 failed");
      $finish;
    end
    for (int unsigned index = 0; index < beats_per_stripe[stripe]; index++) begin
      count = $fscanf(handle, "%d", value);
      if (count != 1) begin
        $display("stimulus %s ends early", path);
        $display("0 passed, 1 failed");
        $finish;
      end
      stimulus[base[stripe]+index] = value;
    end
    $fclose(handle);
  endtask

  task automatic write_stripe(input int unsigned stripe);
    int handle;
    string path;
    path   = $sformatf("%s/out_%0d.txt", data_dir, stripe);
    handle = $fopen(path, "w");
    $fdisplay(handle, "%0d %0d %0d", Lines, band_lines[stripe], Pixels);
    for (int unsigned row = 0; row < Lines * band_lines[stripe]; row++) begin
      string text;
      text = "";
      for (int unsigned pixel = 0; pixel < Pixels; pixel++) begin
        text = {text, $sformatf("%0d ", collected[base[stripe]+row*Pixels+pixel])};
      end
      $fdisplay(handle, "%s", text);
    end
    $fclose(handle);
  endtask

  // device under test
  if (Cross) begin : gen_cross
    lmj_dwt_cross #(
        .Cfg  (Cfg),
        .Level(Level)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .records_i  (records),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_i       (in_beat),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_o      (out_beat),
        .idle_o     (idle)
    );
  end else begin : gen_spectral
    lmj_pkg::ecc_event_t ecc_event;

    lmj_dwt_spectral #(
        .Cfg  (Cfg),
        .Level(Level)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .records_i  (records),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_i       (in_beat),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_o      (out_beat),
        .idle_o     (idle),
        .ecc_o      (ecc_event)
    );

    assert_ecc_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ecc_event))
    else $error("memory error event unknown");

    // without flips no memory error may be reported
    assert_no_ecc_event :
    assert property (@(posedge clk) disable iff (!rst_n || flip_enabled)
      !ecc_event.single && !ecc_event.double)
    else $error("memory error reported");

    // store words as the RAM wrapper maps them to macro columns
    localparam int unsigned Words = Pixels / 2;
    localparam int unsigned ColumnBits = 10 * CoefWidth;
    localparam int unsigned TailBits = 8 * CoefWidth;
    localparam int unsigned ColumnCode = ColumnBits + lmj_secded_pkg::check_bits(ColumnBits);
    localparam int unsigned TailCode = TailBits + lmj_secded_pkg::check_bits(TailBits);
    localparam int unsigned ColumnMacro = lmj_ram_pkg::sp_macro_select(Words, ColumnCode);
    localparam int unsigned TailMacro = lmj_ram_pkg::sp_macro_select(Words, TailCode);
    localparam int unsigned ColumnMacroWidth = lmj_ram_pkg::SpWidth[ColumnMacro];
    localparam int unsigned TailMacroWidth = lmj_ram_pkg::SpWidth[TailMacro];
    localparam int unsigned ColumnAddrBits = $clog2(lmj_ram_pkg::SpDepth[ColumnMacro]);
    localparam int unsigned TailAddrBits = $clog2(lmj_ram_pkg::SpDepth[TailMacro]);
    localparam int unsigned ColumnIndexBits = $clog2(ColumnMacroWidth);
    localparam int unsigned TailIndexBits = $clog2(TailMacroWidth);

    if (Words * TailCode <= lmj_ram_pkg::FlopLimitBits || Words > lmj_ram_pkg::SpDepth[ColumnMacro]
        || Words > lmj_ram_pkg::SpDepth[TailMacro]) begin : gen_layout_check
      $error("the flips expect both stores in one row of macros");
    end

    // Hamming bits 0 and 1 follow the data bits, so the word read stays exact
    localparam int unsigned ColumnFirst = ColumnBits / ColumnMacroWidth;
    localparam int unsigned ColumnSecond = (ColumnBits + 1) / ColumnMacroWidth;
    localparam int unsigned TailFirst = TailBits / TailMacroWidth;
    localparam int unsigned TailSecond = (TailBits + 1) / TailMacroWidth;

    event flip_request;
    bit flip_in_column;
    int unsigned flip_word;

    for (genvar column = ColumnFirst; column <= ColumnSecond; column++) begin : gen_flip_column
      always @(flip_request) begin
        if (flip_in_column) begin
          for (int unsigned bit_index = ColumnBits; bit_index <= ColumnBits + 1; bit_index++) begin
            if (bit_index / ColumnMacroWidth == column) begin
              u_dut.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[column].u_macro.gen_macro
                  .u_macro.flip_bit(ColumnAddrBits'(flip_word),
                                    ColumnIndexBits'(bit_index % ColumnMacroWidth));
            end
          end
        end
      end
    end

    for (genvar column = TailFirst; column <= TailSecond; column++) begin : gen_flip_tail
      always @(flip_request) begin
        if (!flip_in_column) begin
          for (int unsigned bit_index = TailBits; bit_index <= TailBits + 1; bit_index++) begin
            if (bit_index / TailMacroWidth == column) begin
              u_dut.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[column].u_macro.gen_macro
                  .u_macro.flip_bit(TailAddrBits'(flip_word),
                                    TailIndexBits'(bit_index % TailMacroWidth));
            end
          end
        end
      end
    end

    // write ports of the two stores
    logic column_write;
    logic tail_write;
    int unsigned column_address;
    int unsigned tail_address;

    assign column_write = u_dut.u_column_store.u_ram.req_i && u_dut.u_column_store.u_ram.we_i;
    assign tail_write = u_dut.u_tail_store.u_ram.req_i && u_dut.u_tail_store.u_ram.we_i;
    assign column_address = int'(u_dut.u_column_store.u_ram.addr_i);
    assign tail_address = int'(u_dut.u_tail_store.u_ram.addr_i);

    // Each flip takes a word after a numbered write. Every segment writes each column word n-1
    // times and each tail word once, so stripe 0 writes it Lines * B/16 times or n-1 times that.
    // Flip 0 takes the word after stripe 0's last write, flip 1 after stripe 1's first. In the
    // "both" mode the tail word of pixels 0 and 1 and the column word of the same pixels are
    // read in one clock during band-line 1 of stripe 1.
    localparam int unsigned SegmentBands = Cfg.segment_bands >> (Level - 1);

    int unsigned flip_address[2];
    int unsigned flip_after[2];
    int unsigned word_writes[2] = '{0, 0};
    bit flip_due[2] = '{0, 0};

    function automatic int unsigned stripe0_writes(input bit column);
      return Lines * (bands / Cfg.segment_bands) * (column ? SegmentBands - 1 : 1);
    endfunction

    initial begin
      wait (setup_done);
      flip_column = '{flip_mode == "column", flip_mode != "tail"};
      flip_address = '{(flip_mode == "both") ? 0 : Words - 1, 0};
      flip_after = '{stripe0_writes(flip_column[0]), stripe0_writes(flip_column[1]) + 1};
    end

    always @(negedge clk) begin
      if (rst_n && flip_enabled) begin
        for (int flip = 0; flip < 2; flip++) begin
          if (flip_due[flip]) begin
            flip_in_column = flip_column[flip];
            flip_word = flip_address[flip];
            ->flip_request;
            #1;
            flip_due[flip] = 1'b0;
            flips_done++;
          end
        end
        // a write presented now is made at the next edge, so its flip follows a clock later
        for (int flip = 0; flip < 2; flip++) begin
          if (flip_column[flip] ? column_write && (column_address == flip_address[flip])
                                : tail_write && (tail_address == flip_address[flip])) begin
            word_writes[flip]++;
            flip_due[flip] = (word_writes[flip] == flip_after[flip]);
          end
        end
      end
    end

    always @(negedge clk) begin
      if (rst_n && u_dut.u_column_store.ecc_double_o && u_dut.u_tail_store.ecc_double_o) begin
        coincident_errors++;
      end
    end

    always @(negedge clk) begin
      if (rst_n && ecc_event.single) single_events++;
      if (rst_n && ecc_event.double) begin
        if (ecc_event.has_tag && stripe_of(ecc_event.tag) >= 0) begin
          stripe_events[stripe_of(ecc_event.tag)]++;
        end else begin
          untagged_events++;
        end
      end
    end
  end

  // A column word is read once more after its flip, and a tail word once for each of its two
  // (5/3) or four (9/7) tail beats. The word of flip 0 belongs to stripe 0, that of flip 1 to
  // stripe 1.
  function automatic int unsigned expected_events(input int unsigned stripe);
    if (stripe > 1) return 0;
    if (flip_column[stripe]) return 1;
    return (stripe_filter[stripe] == Filter97) ? 4 : 2;
  endfunction

  task automatic check_flips();
    if (!flip_enabled) return;
    check(flip_mode == "column" || flip_mode == "tail" || flip_mode == "both", $sformatf(
          "flip mode %s known", flip_mode));
    check(flips_done == 2, $sformatf("%0d of 2 words flipped", flips_done));
    check(single_events == 0 && untagged_events == 0, $sformatf(
          "%0d corrected and %0d untagged uncorrectable errors", single_events, untagged_events));
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      check(stripe_events[stripe] == expected_events(stripe), $sformatf(
            "%0d uncorrectable errors logged on stripe %0d, expected %0d", stripe_events[stripe],
            stripe, expected_events(stripe)));
    end
    if (flip_mode == "both") begin
      check(coincident_errors != 0, "column and tail store errors in one clock");
    end
  endtask

  // input driver
  int unsigned drive_stripe;
  int unsigned drive_index;

  function automatic dwt_beat_t make_beat(input int unsigned stripe, input int unsigned index);
    dwt_beat_t   beat;
    int unsigned line;
    int unsigned band;
    int unsigned pixel;
    beat = '0;
    beat.tag = stripe_tag(stripe);
    if (int'(stripe) == abort_stripe && index == abort_after) begin
      beat.abort = 1'b1;
      return beat;
    end
    line = index / (band_lines[stripe] * Pixels);
    band = (index / Pixels) % band_lines[stripe];
    pixel = index % Pixels;
    beat.data = coef_t'(stimulus[base[stripe]+index]);
    beat.line = LineWidth'(line);
    beat.band = BandWidth'(band);
    beat.pixel = PixelWidth'(pixel);
    beat.first = (index == 0);
    beat.last = (index == beats_per_stripe[stripe] - 1);
    return beat;
  endfunction

  function automatic bit stripe_over(input int unsigned stripe, input int unsigned index);
    if (int'(stripe) == abort_stripe) return index > abort_after;
    return index >= beats_per_stripe[stripe];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_beat  <= '0;
      drive_stripe = 0;
      drive_index  = 0;
      driver_done  = 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        drive_index++;
        if (stripe_over(drive_stripe, drive_index)) begin
          drive_stripe++;
          drive_index = 0;
        end
      end
      if (!in_valid || in_ready) begin
        if (drive_stripe >= stripes) begin
          in_valid <= 1'b0;
          driver_done = 1'b1;
        end else if (gap_percent != 0 && input_random.chance(gap_percent)) begin
          in_valid <= 1'b0;
        end else begin
          in_valid <= 1'b1;
          in_beat  <= make_beat(drive_stripe, drive_index);
        end
      end
    end
  end

  // output side
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= (stall_percent == 0) || !output_random.chance(stall_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && stall_percent == 0 && gap_percent == 0 && !in_ready) begin
      ready_drops++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      collect(out_beat);
    end
  end

  task automatic collect(input dwt_beat_t beat);
    int stripe;
    int unsigned index;
    stripe = stripe_of(beat.tag);
    if (stripe < 0) begin
      stray_beats++;
      $display("output beat with unknown tag %0d", beat.tag);
      return;
    end
    if (stripe < int'(newest_stripe)) begin
      order_faults++;
      $display("stripe %0d output after stripe %0d started", stripe, newest_stripe);
    end
    newest_stripe = stripe;
    if (beat.abort) begin
      if (stripe != abort_stripe || marker_seen[stripe]) begin
        stray_beats++;
        $display("unexpected abort marker for stripe %0d", stripe);
      end
      marker_seen[stripe] = 1'b1;
      return;
    end
    if (marker_seen[stripe]) begin
      after_marker[stripe] = 1'b1;
    end
    if (int'(beat.line) >= int'(Lines) || int'(beat.band) >= int'(band_lines[stripe])
        || int'(beat.pixel) >= int'(Pixels)) begin
      stray_beats++;
      $display("output position out of range: line %0d band %0d pixel %0d", beat.line, beat.band,
               beat.pixel);
      return;
    end
    index = (int'(beat.line) * band_lines[stripe] + int'(beat.band)) * Pixels + int'(beat.pixel);
    hits[base[stripe]+index]++;
    collected[base[stripe]+index] = int'(beat.data);
    if (beat.first != (seen[stripe] == 0)) begin
      first_ok[stripe] = 1'b0;
    end
    seen[stripe]++;
    if (beat.last != (seen[stripe] == beats_per_stripe[stripe])) begin
      last_ok[stripe] = 1'b0;
    end
  endtask

  task automatic check(input bit condition, input string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", name);
    end
  endtask

  // end of run
  longint unsigned cycles;
  int unsigned quiet;

  initial begin
    passed = 0;
    failed = 0;
    stray_beats = 0;
    order_faults = 0;
    ready_drops = 0;
    newest_stripe = 0;
    cycles = 0;
    quiet = 0;
    for (int unsigned stripe = 0; stripe < MaxStripes; stripe++) begin
      seen[stripe] = 0;
      first_ok[stripe] = 1'b1;
      last_ok[stripe] = 1'b1;
      marker_seen[stripe] = 1'b0;
      after_marker[stripe] = 1'b0;
    end
    wait (setup_done && rst_n);
    forever begin
      @(posedge clk);
      cycles++;
      quiet = (driver_done && idle && !out_valid) ? quiet + 1 : 0;
      if (quiet == 16 || cycles > longint'(total_beats) * 8 + 100000) begin
        break;
      end
    end
    finish_run();
  end

  task automatic finish_run();
    bit complete;
    check(quiet == 16, "stage went idle after the last stripe");
    for (int unsigned stripe = 0; stripe < stripes; stripe++) begin
      if (int'(stripe) == abort_stripe) begin
        check(marker_seen[stripe], $sformatf("stripe %0d abort marker passed on", stripe));
        check(!after_marker[stripe], $sformatf("stripe %0d nothing after its marker", stripe));
        continue;
      end
      complete = 1'b1;
      for (int unsigned index = 0; index < beats_per_stripe[stripe]; index++) begin
        if (hits[base[stripe]+index] != 1) begin
          if (complete) begin
            $display("stripe %0d position %0d written %0d times", stripe, index,
                     hits[base[stripe]+index]);
          end
          complete = 1'b0;
        end
      end
      check(complete, $sformatf("stripe %0d every position written exactly once", stripe));
      check(first_ok[stripe] && seen[stripe] != 0, $sformatf("stripe %0d first flag", stripe));
      check(last_ok[stripe] && seen[stripe] == beats_per_stripe[stripe], $sformatf(
            "stripe %0d last flag", stripe));
      write_stripe(stripe);
    end
    check_flips();
    check(stray_beats == 0, "no beat of unknown stripe or position");
    check(order_faults == 0, "stripes leave in order");
    if (stall_percent == 0 && gap_percent == 0) begin
      if (ready_drops != 0) $display("in_ready low for %0d clocks", ready_drops);
      check(ready_drops <= allowed_drops, $sformatf(
            "in_ready stayed high at full rate but for %0d clocks of filter change", allowed_drops));
    end
    $display("cycles %0d", cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  endtask

endmodule
