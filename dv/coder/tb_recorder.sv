module tb_recorder #(
    parameter int unsigned Cases = 200
);

  import lmj_coder_ref_pkg::*;

  localparam lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg;

  typedef lmj_ac_pkg::ac_event_t event_t;
  typedef lmj_ac_pkg::record_beat_t beat_t;

  logic clk;
  logic rst_n;
  logic start;
  logic [lmj_pkg::PlaneWidth-1:0] top_planes;
  logic load_error;
  logic event_valid;
  event_t event_item;
  logic record_valid;
  logic record_ready;
  beat_t record;
  logic [lmj_pkg::LengthWidth-1:0] stream_bytes;
  logic slot_overflow;
  lmj_pkg::tag_t tag;
  logic hull_valid;
  logic hull_ready;
  lmj_pkg::hull_beat_t hull;
  logic busy;
  logic ecc_single;
  logic ecc_double;

  int unsigned passed;
  int unsigned failed;
  int unsigned errors;
  longint unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  lmj_pass_recorder #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .abort_i        (1'b0),
      .top_planes_i   (top_planes),
      .load_error_i   (load_error),
      .tag_i          (tag),
      .event_valid_i  (event_valid),
      .event_i        (event_item),
      .record_valid_o (record_valid),
      .record_ready_i (record_ready),
      .record_o       (record),
      .hull_valid_o   (hull_valid),
      .hull_ready_i   (hull_ready),
      .hull_o         (hull),
      .stream_bytes_o (stream_bytes),
      .slot_overflow_o(slot_overflow),
      .busy_o         (busy),
      .ecc_single_o   (ecc_single),
      .ecc_double_o   (ecc_double)
  );

  // bit flips in the macro models of the point ram
  localparam int unsigned PointWidth = $bits(lmj_ac_pkg::hull_point_t);
  localparam int unsigned CodeWidth = PointWidth + lmj_secded_pkg::check_bits(PointWidth);
  localparam int unsigned MacroIndex = lmj_ram_pkg::sp_macro_select(Cfg.max_hull_points, CodeWidth);
  localparam int unsigned MacroWidth = lmj_ram_pkg::SpWidth[MacroIndex];
  localparam int unsigned Columns = lmj_ram_pkg::ceil_div(CodeWidth, MacroWidth);

  if (CodeWidth * Cfg.max_hull_points <= lmj_ram_pkg::FlopLimitBits
      || lmj_ram_pkg::SpDepth[MacroIndex] < Cfg.max_hull_points) begin : gen_layout_check
    $error("the point ram is expected in one row of macros");
  end

  int unsigned flip_address;
  int unsigned flip_position;
  event flip_request;

  for (genvar column = 0; column < Columns; column++) begin : gen_flip
    always @(flip_request) begin
      if (flip_position / MacroWidth == column) begin
        u_dut.u_point_ram.gen_macros.gen_row[0].gen_column[column].u_macro.gen_macro.u_macro
            .flip_bit(
            flip_address, flip_position % MacroWidth);
      end
    end
  end

  // reads of the flipped word until it is written again, and the events seen
  bit flip_armed;
  int unsigned flipped_reads = 0;
  int unsigned flips_read[2] = '{0, 0};
  int unsigned singles_seen = 0;
  int unsigned doubles_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (flip_armed && u_dut.ram_req && u_dut.ram_addr == flip_address[$clog2(
              Cfg.max_hull_points
          )-1:0]) begin
        if (u_dut.ram_we) flip_armed = 1'b0;
        else flipped_reads++;
      end
      if (ecc_single) singles_seen++;
      if (ecc_double) doubles_seen++;
    end
  end

  function automatic void report(string text);
    $display("ERROR %0t: %s", $time, text);
    errors++;
  endfunction

  // a distortion step of exactly 2 * weight(21) * 4^plane per event
  function automatic event_t step(int unsigned plane);
    event_t item;
    item = '0;
    item.events.new_significant = 1'b1;
    item.events.subband = 5'd21;
    item.events.plane = 5'(plane);
    return item;
  endfunction

  task automatic run_case(int unsigned number, lmj_random random, int unsigned flips = 0);
    event_t items[$];
    lmj_coder_model model;
    byte unsigned expected[$];
    byte unsigned received[$];
    event_t item;
    longint unsigned length;
    int unsigned points;
    int unsigned kind;
    int unsigned errors_before;
    int unsigned waited;
    bit done_beats;
    bit done_hull;
    lmj_pkg::hull_beat_t hull_beats[$];

    errors_before = errors;
    model = new(lmj_pkg::ModeLossless, 0, 409600);
    kind = number % 4;
    points = (kind == 3) ? Cfg.max_hull_points - 1 : random.below(Cfg.max_hull_points);
    length = 0;
    for (int unsigned point = 0; point < points; point++) begin
      int unsigned steps;
      unique case (kind)
        // equal steps give collinear points, which the hull drops
        0: begin
          steps = 1;
          length += 10;
        end
        1: begin
          steps = random.below(3);
          length += random.below(3);
        end
        default: begin
          steps = random.below(6);
          length += 1 + random.below(200);
        end
      endcase
      for (int unsigned index = 0; index < steps; index++) begin
        item = (kind == 0) ? step(0) : step(random.below(19));
        if (kind != 0 && random.chance(30)) begin
          item.events.subband = 5'(random.below(22));
          item.events.refine_one = random.chance(50);
        end
        items.push_back(item);
        model.distortion += model.increment(
            lmj_ac_pkg::ac_decision_t
'{
                kind: lmj_pkg::DecContext,
                bit_value: 1'b0,
                context_index: '0,
                new_significant: item.events.new_significant,
                refine_one: item.events.refine_one,
                subband: item.events.subband,
                plane: item.events.plane
            }
        );
      end
      item = '0;
      item.pass_end = 1'b1;
      item.recorded = 1'b1;
      item.length = 32'(length);
      items.push_back(item);
      model.passes++;
      model.point_length.push_back(length);
      model.point_distortion.push_back(model.distortion);
      model.point_passes.push_back(model.passes);
      model.stream_length = length;
      model.passes_coded  = model.passes;
    end
    item = '0;
    if (random.chance(20)) begin
      item.pass_end = 1'b1;
      item.length   = 32'(length + 5);
      items.push_back(item);
      item = '0;
      item.overflow = 1'b1;
      model.overflow = 1'b1;
    end
    item.finished = 1'b1;
    items.push_back(item);

    @(negedge clk);
    top_planes <= 5'(random.below(20));
    load_error <= random.chance(20);
    tag <= lmj_pkg::tag_t'(random.below(8));
    start <= 1'b1;
    @(negedge clk);
    start <= 1'b0;
    foreach (items[index]) begin
      while (random.chance(
          20
      )) begin
        event_valid <= 1'b0;
        @(negedge clk);
      end
      // flip stored bits once every point is written (several clocks after its pass end), before
      // the hull reads them
      if (flips != 0 && index == items.size() - 1) begin
        event_valid <= 1'b0;
        repeat (8) @(negedge clk);
        flip_address = random.below(points + 1);
        flipped_reads = 0;
        singles_seen = 0;
        doubles_seen = 0;
        flip_armed = 1'b1;
        // one bit anywhere, or two data bits, which the hull must never take as a point
        if (flips == 1) begin
          flip_position = random.below(CodeWidth);
          ->flip_request;
          #0;
        end else begin
          int unsigned first;
          first = random.below(PointWidth);
          flip_position = first;
          ->flip_request;
          @(negedge clk);
          flip_position = (first + 1 + random.below(PointWidth - 1)) % PointWidth;
          ->flip_request;
          #0;
        end
      end
      event_valid <= 1'b1;
      event_item  <= items[index];
      @(negedge clk);
    end
    event_valid <= 1'b0;

    // collect the record and its hull copy, each under its own back-pressure
    done_beats = 0;
    done_hull = 0;
    waited = 0;
    while (!(done_beats && done_hull) && waited < 20000) begin
      record_ready = !done_beats && random.chance(70);
      hull_ready   = !done_hull && random.chance(number % 2 == 0 ? 90 : 20);
      if (record_valid && record_ready) begin
        for (int unsigned lane = 0; lane < 16; lane++) received.push_back(record.data[8*lane+:8]);
        done_beats = record.last;
      end
      if (hull_valid && hull_ready) begin
        hull_beats.push_back(hull);
        done_hull = hull.last;
      end
      @(negedge clk);
      waited++;
    end
    record_ready = 1'b0;
    hull_ready   = 1'b0;
    if (!done_beats) report($sformatf("case %0d: record never ended", number));
    if (!done_hull) report($sformatf("case %0d: hull copy never ended", number));
    repeat (4) @(negedge clk);
    if (busy) report($sformatf("case %0d: recorder busy after its record was taken", number));
    if (flips != 0) begin
      flip_armed = 1'b0;
      // a word that the hull rewrites before reading it is never seen, as specified
      if (flipped_reads != 0) flips_read[flips-1]++;
      if (flips == 1 && (singles_seen != flipped_reads || doubles_seen != 0)) begin
        report($sformatf(
               "case %0d: %0d reads of a one-bit error gave %0d corrected and %0d uncorrectable",
               number,
               flipped_reads,
               singles_seen,
               doubles_seen
               ));
      end
      if (flips == 2 && (doubles_seen != flipped_reads || singles_seen != 0)) begin
        report($sformatf(
               "case %0d: %0d reads of a two-bit error gave %0d corrected and %0d uncorrectable",
               number,
               flipped_reads,
               singles_seen,
               doubles_seen
               ));
      end
    end
    // the hull ends before a point read with a two-bit error, the start point is never read
    if (flips == 2 && flip_address != 0) begin
      if (flipped_reads == 0)
        report($sformatf("case %0d: point %0d never read", number, flip_address));
      while (model.point_length.size() > flip_address) begin
        void'(model.point_length.pop_back());
        void'(model.point_distortion.pop_back());
        void'(model.point_passes.pop_back());
      end
    end
    if (hull_valid) report($sformatf("case %0d: hull copy longer than the record", number));

    model.hull_record(top_planes, load_error, expected);
    if (received.size() != expected.size()) begin
      report($sformatf(
             "case %0d: record of %0d bytes, expected %0d", number, received.size(), expected.size()
             ));
    end else begin
      foreach (expected[index]) begin
        if (received[index] != expected[index]) begin
          report($sformatf(
                 "case %0d: record byte %0d is %h, expected %h",
                 number,
                 index,
                 received[index],
                 expected[index]
                 ));
          break;
        end
      end
    end
    if (stream_bytes != 32'(model.stream_length) || slot_overflow != model.overflow) begin
      report($sformatf(
             "case %0d: length %0d overflow %0d, expected %0d and %0d",
             number,
             stream_bytes,
             slot_overflow,
             model.stream_length,
             model.overflow
             ));
    end
    // the hull copy carries the header's stream length and every point of the record
    if (hull_beats.size() * 16 != received.size()) begin
      report($sformatf(
             "case %0d: hull copy of %0d beats, record of %0d bytes",
             number,
             hull_beats.size(),
             received.size()
             ));
    end else begin
      foreach (hull_beats[beat]) begin
        logic [127:0] word;
        lmj_pkg::hull_beat_t want;
        for (int unsigned lane = 0; lane < 16; lane++) word[8*lane+:8] = received[16*beat+lane];
        want = '0;
        want.tag = tag;
        want.header = (beat == 0);
        want.last = (beat == hull_beats.size() - 1) && (beat != 0);
        want.length = (beat == 0) ? word[95:64] : word[31:0];
        want.distortion = (beat == 0) ? '0 : word[127:64];
        if (hull_beats[beat] != want) begin
          report($sformatf("case %0d: hull copy beat %0d differs from the record", number, beat));
          break;
        end
      end
    end
    if (kind == 0 && points > 1 && expected[4] != 8'd2) begin
      report($sformatf("case %0d: collinear points kept %0d on the hull", number, expected[4]));
    end
    if (errors == errors_before) passed++;
    else failed++;
  endtask

  initial begin
    lmj_random random;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random = new(seed);
    passed = 0;
    failed = 0;
    errors = 0;
    rst_n = 1'b0;
    start = 1'b0;
    top_planes = '0;
    load_error = 1'b0;
    event_valid = 1'b0;
    event_item = '0;
    record_ready = 1'b0;
    hull_ready = 1'b0;
    tag = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    flip_armed = 1'b0;
    for (int unsigned number = 0; number < Cases; number++) begin
      run_case(number, random);
      repeat (3) @(negedge clk);
    end
    if (singles_seen != 0 || doubles_seen != 0) begin
      report("memory error reported with no bit flipped");
      failed++;
    end
    for (int unsigned number = 0; number < 40; number++) begin
      run_case(Cases + number, random, 1 + number % 2);
      repeat (3) @(negedge clk);
    end
    if (flips_read[0] == 0 || flips_read[1] == 0) begin
      report($sformatf(
             "flipped words read in %0d one-bit and %0d two-bit cases", flips_read[0], flips_read[1]
             ));
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("recorder test failed");
    $finish;
  end

endmodule
