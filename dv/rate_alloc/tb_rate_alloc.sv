module tb;

  import lmj_pkg::*;
  import tb_random::*;
  import tb_alloc::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Lanes = Cfg.num_lanes;
  localparam int unsigned Slots = Cfg.record_slots;
  localparam int unsigned Bins = 768;
  localparam int unsigned TopBin = Bins - 1;
  localparam int unsigned WeightStep = 16;
  localparam int unsigned ClearClocks = 384;
  localparam int unsigned QuietLatency = 400;
  localparam longint unsigned Timeout = 3_000_000;

  typedef struct {
    logic [31:0] length;
    longint unsigned distortion;
  } point_t;

  typedef struct {
    point_t points[$];
    logic [31:0] stream;
    int unsigned weight;
  } cube_t;

  typedef longint unsigned histogram_t[Bins];

  // priorities of a stripe's cubes
  typedef enum int unsigned {
    WeightsZero,
    WeightsRandom,
    WeightsTop
  } weights_e;

  // cube shapes, drawn at random unless a stripe asks for one
  localparam int unsigned ShapeShort = 0;
  localparam int unsigned ShapeSteep = 4;
  localparam int unsigned ShapeAny = 5;

  // budgets set from the stripe's own histogram
  localparam int unsigned BudgetAtTop = 8;
  localparam int unsigned BudgetBelowTop = 9;
  localparam int unsigned BudgetAtOne = 10;

  typedef struct {
    int unsigned serial;
    tag_t tag;
    bit parity;
    mode_e mode;
    int unsigned bands;
    logic [31:0] budget;
    int unsigned threshold;
    logic [31:0] leftover;
    bit over_budget;
    int unsigned records_taken;
    longint unsigned last_taken;
    int unsigned clamped;
    longint unsigned top_bytes;
    longint unsigned tail_bytes;
  } stripe_t;

  typedef struct {
    hull_beat_t  beat;
    int unsigned stripe;
    int unsigned delay;
  } lane_item_t;

  // clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  // device under test
  logic abort;
  logic lanes_idle;
  stripe_rec_t [Slots-1:0] records;
  logic [Lanes-1:0] hull_valid;
  logic [Lanes-1:0] hull_ready;
  hull_beat_t [Lanes-1:0] hull;
  logic [1:0] result_valid;
  alloc_result_t [1:0] result;
  logic [1:0] result_release;
  logic idle;
  ecc_event_t [1:0] ecc;

  lmj_rate_alloc #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .abort_i         (abort),
      .lanes_idle_i    (lanes_idle),
      .records_i       (records),
      .hull_valid_i    (hull_valid),
      .hull_ready_o    (hull_ready),
      .hull_i          (hull),
      .result_valid_o  (result_valid),
      .result_o        (result),
      .result_release_i(result_release),
      .idle_o          (idle),
      .ecc_o           (ecc)
  );

  // results
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  generator rng;
  generator weight_rng;
  int unsigned seed;

  // reference, straight from the rules of the algorithm chapter
  function automatic int unsigned shifted_bin(input int unsigned bin, input int unsigned weight);
    return (bin + WeightStep * weight > TopBin) ? TopBin : bin + WeightStep * weight;
  endfunction

  function automatic void fill_histogram(input cube_t cubes[$], output histogram_t histogram,
                                         output int unsigned clamped);
    foreach (histogram[bin]) histogram[bin] = 0;
    clamped = 0;
    foreach (cubes[cube]) begin
      point_t points[$];
      int unsigned running;
      points = cubes[cube].points;
      if (cubes[cube].stream > points[$].length) begin
        points.push_back('{length: cubes[cube].stream, distortion: 0});
      end
      running = TopBin;
      for (int unsigned index = 1; index < points.size(); index++) begin
        int unsigned bin;
        if (index == cubes[cube].points.size()) begin
          bin = 0;
        end else begin
          bin = quantized_log(points[index].distortion - points[index-1].distortion) -
              quantized_log(64'(points[index].length - points[index-1].length)) + 256;
          if (bin + WeightStep * cubes[cube].weight > TopBin) clamped++;
          bin = shifted_bin(bin, cubes[cube].weight);
        end
        if (bin < running) running = bin;
        histogram[running] += padded(
            64'(points[index].length)
        ) - padded(
            64'(points[index-1].length)
        );
      end
    end
  endfunction

  function automatic longint unsigned bytes_from(input histogram_t histogram,
                                                 input int unsigned first);
    longint unsigned total;
    total = 0;
    for (int unsigned bin = first; bin < Bins; bin++) total += histogram[bin];
    return total;
  endfunction

  function automatic void reference(input cube_t cubes[$], input logic [31:0] budget,
                                    output int unsigned threshold, output logic [31:0] leftover,
                                    output bit over_budget);
    histogram_t histogram;
    int unsigned clamped;
    longint unsigned headers;
    fill_histogram(cubes, histogram, clamped);
    headers   = 48 * cubes.size();
    threshold = Bins;
    for (int unsigned bin = 0; bin <= Bins; bin++) begin
      if (headers + bytes_from(histogram, bin) <= 64'(budget)) begin
        threshold = bin;
        break;
      end
    end
    over_budget = headers > 64'(budget);
    leftover = 0;
    if (!over_budget) leftover = 32'(64'(budget) - headers - bytes_from(histogram, threshold));
  endfunction

  // random hull points, some shaped like coded cubes and some wild
  function automatic cube_t make_cube(input int unsigned shape);
    cube_t cube;
    int unsigned count;
    logic [31:0] length;
    longint unsigned distortion;
    longint unsigned step;
    int unsigned steep;
    count = 1 + rng.below(48);
    if (shape == ShapeShort) count = 1 + rng.below(3);
    if (shape == ShapeSteep) begin
      count = 2 + rng.below(12);
      steep = 1 + rng.below(8);
    end
    cube.points.push_back('{length: 0, distortion: 0});
    length = 0;
    distortion = 0;
    step = 64'd1 << (20 + rng.below(30));
    for (int unsigned index = 1; index < count; index++) begin
      case (shape)
        // The steep segments fall in bins 712 to 737, so a priority of 3 clamps most of them.
        // Eight of them stay below 2^64 in distortion.
        ShapeSteep: begin
          if (index <= steep) begin
            length += 1 + rng.below(2);
            distortion += (64'd1 << (58 + rng.below(3))) + (rng.next64() >> 8);
          end else begin
            length += 1 + rng.below(300);
            distortion += 64'(1 + rng.below(1 << rng.below(31)));
          end
        end
        1: begin
          length += 1 + rng.below(16) + index * rng.below(64);
          distortion += 1 + step;
          step = step - step / 64'(2 + rng.below(3));
        end
        2: begin
          length += 1 + rng.below(1 << rng.below(20));
          distortion += 1 + (rng.next64() >> (2 + rng.below(62)));
        end
        default: begin
          length += 1 + rng.below(300);
          distortion += 64'(1 + rng.below(1 << rng.below(31)));
        end
      endcase
      cube.points.push_back('{length: length, distortion: distortion});
    end
    cube.stream = length + (rng.chance(50) ? rng.below(500) : 0);
    return cube;
  endfunction

  // lane drivers, each sending whole records in its own order
  lane_item_t lane_queue[Lanes][$];
  bit driving[Lanes];
  bit drivers_stop = 1'b0;
  int unsigned traffic_epoch = 0;
  bit offer_all = 1'b0;
  int unsigned offered_in_reset = 0;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    initial begin
      hull_valid[lane] = 1'b0;
      hull[lane] = '0;
      driving[lane] = 1'b0;
      @(posedge clk_i);
      forever begin
        if (lane_queue[lane].size() != 0 && !drivers_stop) begin
          lane_item_t  item;
          int unsigned epoch;
          driving[lane] = 1'b1;
          item = lane_queue[lane].pop_front();
          epoch = traffic_epoch;
          if (item.delay != 0) begin
            hull_valid[lane] <= 1'b0;
            repeat (item.delay) @(posedge clk_i);
          end
          // a beat of traffic that a reset ended is never offered
          if (drivers_stop || epoch != traffic_epoch) continue;
          hull_valid[lane] <= 1'b1;
          hull[lane] <= item.beat;
          @(posedge clk_i);
          while (!hull_ready[lane] && !drivers_stop) @(posedge clk_i);
        end else begin
          // a header beat offered by every idle lane, for the reset checks
          hull_valid[lane] <= offer_all;
          if (offer_all) hull[lane] <= '{header: 1'b1, default: '0};
          driving[lane] = 1'b0;
          @(posedge clk_i);
        end
      end
    end
  end

  always_comb begin
    lanes_idle = 1'b1;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lanes_idle &= !driving[lane] && !hull_valid[lane];
    end
  end

  // stripe bookkeeping
  stripe_t stripes[$];
  int unsigned clamped_total = 0;
  int unsigned stripe_of_lane_beat[Lanes][$];
  int unsigned scheduled = 0;
  int unsigned checked = 0;
  longint unsigned latency_max = 0;
  bit quiet_check = 1'b0;
  int unsigned quiet_latency = 0;

  // which stripe each accepted beat belongs to
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (hull_valid[lane] && hull_ready[lane]) begin
          int unsigned index;
          index = stripe_of_lane_beat[lane].pop_front();
          if (hull[lane].last && index < stripes.size()) begin
            stripes[index].records_taken++;
            stripes[index].last_taken = cycle;
          end
        end
      end
    end else begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (hull_valid[lane]) offered_in_reset += hull_ready[lane];
      end
    end
  end

  task automatic push_record(input int unsigned lane, input int unsigned index, input cube_t cube,
                             input int unsigned delay);
    lane_item_t item;
    item.stripe = index;
    item.beat = '0;
    item.beat.tag = stripes[index].tag;
    item.beat.header = 1'b1;
    item.beat.length = cube.stream;
    item.beat.weight = weight_t'(cube.weight);
    item.delay = delay;
    lane_queue[lane].push_back(item);
    stripe_of_lane_beat[lane].push_back(index);
    foreach (cube.points[point]) begin
      item.beat = '0;
      item.beat.tag = stripes[index].tag;
      item.beat.last = (point == cube.points.size() - 1);
      item.beat.length = cube.points[point].length;
      item.beat.distortion = cube.points[point].distortion;
      item.beat.weight = weight_t'(cube.weight);
      item.delay = rng.chance(80) ? 0 : rng.below(4);
      lane_queue[lane].push_back(item);
      stripe_of_lane_beat[lane].push_back(index);
    end
  endtask

  // one stripe: records, cubes to random lanes, the last cube held back
  task automatic start_stripe(input mode_e mode, input int unsigned bands,
                              input int unsigned budget_kind, input int unsigned hold_last,
                              input weights_e weights = WeightsRandom,
                              input int unsigned shape = ShapeAny);
    stripe_t stripe;
    cube_t cubes[$];
    stripe_rec_t record;
    histogram_t histogram;
    longint unsigned content;
    int unsigned index;
    stripe.serial = scheduled++;
    stripe.tag = tag_t'(stripe.serial % Slots);
    stripe.parity = stripe.serial[0];
    stripe.mode = mode;
    stripe.bands = bands;
    stripe.records_taken = 0;
    stripe.last_taken = 0;
    content = 0;
    for (int unsigned cube = 0; cube < bands; cube++) begin
      cube_t made;
      made = make_cube((shape == ShapeAny) ? rng.below(4) : shape);
      case (weights)
        WeightsZero: made.weight = 0;
        WeightsTop: made.weight = Weights - 1;
        default: made.weight = weight_rng.below(Weights);
      endcase
      cubes.push_back(made);
      content += 48 + padded(64'(made.stream));
    end
    fill_histogram(cubes, histogram, stripe.clamped);
    stripe.top_bytes = histogram[TopBin];
    stripe.tail_bytes = histogram[0];
    clamped_total += stripe.clamped;
    case (budget_kind)
      0: stripe.budget = 32'(48 * bands - 1 - rng.below(48 * bands));
      1: stripe.budget = 32'(48 * bands);
      2: stripe.budget = 32'(content + rng.below(1000));
      3: stripe.budget = 32'(48 * bands + rng.below(200));
      BudgetAtTop: stripe.budget = 32'(48 * bands + bytes_from(histogram, TopBin));
      BudgetBelowTop: stripe.budget = 32'(48 * bands + bytes_from(histogram, TopBin) - 1);
      BudgetAtOne: stripe.budget = 32'(48 * bands + bytes_from(histogram, 1));
      default:
      stripe.budget =
          32'(64'(48 * bands) + (content - 64'(48 * bands)) * 64'(5 + rng.below(95)) / 100);
    endcase
    reference(cubes, stripe.budget, stripe.threshold, stripe.leftover, stripe.over_budget);
    index = stripes.size();
    stripes.push_back(stripe);

    record = '0;
    record.valid = 1'b1;
    record.stripe = StripeNumWidth'(stripe.serial);
    record.bands = BandCountWidth'(bands);
    record.mode = mode;
    record.budget = stripe.budget;
    record.stream_area = stripe.parity;
    records[stripe.tag] <= record;
    @(posedge clk_i);

    foreach (cubes[cube]) begin
      int unsigned lane;
      int unsigned delay;
      lane  = rng.below(Lanes);
      delay = rng.below(20);
      if (cube == bands - 1) delay = hold_last;
      push_record(lane, index, cubes[cube], delay);
    end
  endtask

  // packetizer side: results in stripe order, released after a random wait
  int unsigned release_delay = 10;

  task automatic take_results(input int unsigned upto);
    while (checked < upto) begin
      stripe_t want;
      longint unsigned start;
      want = stripes[checked];
      if (want.mode != ModeFixedRate) begin
        start = cycle;
        while (want.records_taken < want.bands && cycle - start < Timeout) begin
          @(posedge clk_i);
          want = stripes[checked];
        end
        check(want.records_taken == want.bands, $sformatf(
              "stripe %0d: every record of a stripe that is not fixed rate taken", want.serial));
        checked++;
        continue;
      end
      start = cycle;
      while (!result_valid[want.parity] && cycle - start < Timeout) @(posedge clk_i);
      want = stripes[checked];
      check(result_valid[want.parity], $sformatf("stripe %0d: result arrives", want.serial));
      check(want.records_taken == want.bands, $sformatf(
            "stripe %0d: result only after its last record (%0d of %0d)",
            want.serial,
            want.records_taken,
            want.bands
            ));
      check(32'(result[want.parity].threshold) == want.threshold, $sformatf(
            "stripe %0d: threshold %0d, expected %0d",
            want.serial,
            result[want.parity].threshold,
            want.threshold
            ));
      check(result[want.parity].leftover == want.leftover, $sformatf(
            "stripe %0d: leftover %0d, expected %0d",
            want.serial,
            result[want.parity].leftover,
            want.leftover
            ));
      check(result[want.parity].over_budget == want.over_budget, $sformatf(
            "stripe %0d: over budget %0d, expected %0d",
            want.serial,
            result[want.parity].over_budget,
            want.over_budget
            ));
      if (cycle - want.last_taken > latency_max) latency_max = cycle - want.last_taken;
      if (quiet_check) quiet_latency = 32'(cycle - want.last_taken);
      repeat (release_delay) begin
        @(posedge clk_i);
        check(result_valid[want.parity], $sformatf("stripe %0d: result held", want.serial));
      end
      result_release[want.parity] <= 1'b1;
      @(posedge clk_i);
      result_release[want.parity] <= 1'b0;
      @(posedge clk_i);
      check(!result_valid[want.parity], $sformatf("stripe %0d: result released", want.serial));
      checked++;
    end
  endtask

  // stripes of both parities in flight, the next one started before the last one finished
  task automatic run_stripes(input int unsigned count, input bit mixed_modes);
    for (int unsigned step = 0; step < count; step++) begin
      mode_e mode;
      int unsigned bands;
      mode = ModeFixedRate;
      if (mixed_modes && rng.chance(20)) mode = rng.chance(50) ? ModeLossless : ModeFixedQuality;
      bands = 16 * (1 + rng.below(rng.chance(20) ? 16 : 3));
      if (scheduled >= 2) take_results(scheduled - 1);
      start_stripe(mode, bands, rng.below(8), rng.below(600));
    end
    take_results(scheduled);
  endtask

  // a stripe of several cubes at a time, with no other traffic
  task automatic quiet_stripe(input int unsigned budget_kind, input weights_e weights = WeightsZero,
                              input int unsigned shape = ShapeAny);
    stripe_t sent;
    quiet_check = 1'b1;
    start_stripe(ModeFixedRate, 16, budget_kind, 1500, weights, shape);
    take_results(scheduled);
    quiet_check = 1'b0;
    sent = stripes[scheduled-1];
    check(
        quiet_latency <= QuietLatency, $sformatf(
        "quiet stripe result %0d clocks after its last beat, limit %0d", quiet_latency, QuietLatency
        ));
    $display("search latency: %0d clocks after the last beat of a stripe (%s, threshold %0d, leftover %0d)",
             quiet_latency, weights.name(), sent.threshold, sent.leftover);
  endtask

  // Steep cubes of priority 3 reach the clamp. The budgets end exactly at bin 767 and one byte
  // short of it, so a clamped segment in any other bin changes the result.
  task automatic clamp_stripes();
    for (int unsigned kind = BudgetAtTop; kind <= BudgetBelowTop; kind++) begin
      stripe_t sent;
      quiet_stripe(kind, WeightsTop, ShapeSteep);
      sent = stripes[scheduled-1];
      check(sent.clamped != 0 && sent.top_bytes != 0, $sformatf(
            "clamp: %0d segments clamped, %0d bytes in bin 767", sent.clamped, sent.top_bytes));
    end
  endtask

  // Cubes of priority 3 with tails and a budget that ends exactly at bin 1, so a tail moved up
  // with its cube's segments raises the threshold.
  task automatic tail_stripe();
    stripe_t sent;
    quiet_stripe(BudgetAtOne, WeightsTop);
    sent = stripes[scheduled-1];
    check(sent.tail_bytes != 0 && sent.threshold == 1, $sformatf(
          "tail: %0d bytes in bin 0, threshold %0d", sent.tail_bytes, sent.threshold));
  endtask

  task automatic wait_idle(input string what);
    longint unsigned start;
    start = cycle;
    while (!idle && cycle - start < Timeout) @(posedge clk_i);
    check(idle, $sformatf("%s: allocator idle", what));
  endtask

  // ready low in reset and while the histograms are cleared, offered from the first clock
  task automatic check_clear(input string what);
    int unsigned refused;
    int unsigned idle_clocks;
    offer_all = 1'b1;
    refused = 0;
    idle_clocks = 0;
    repeat (4) @(posedge clk_i);
    rst_ni <= 1'b1;
    @(posedge clk_i);
    for (int unsigned clock = 0; clock < ClearClocks; clock++) begin
      if (hull_ready == '0) refused++;
      if (idle) idle_clocks++;
      if (clock == ClearClocks - 2) offer_all = 1'b0;
      @(posedge clk_i);
    end
    check(refused == ClearClocks, $sformatf(
          "%s: no beat taken while the histograms clear (%0d of %0d clocks)",
          what,
          refused,
          ClearClocks
          ));
    check(offered_in_reset == 0, $sformatf("%s: no beat taken in reset", what));
    check(idle_clocks == ClearClocks, $sformatf(
          "%s: idle while the histograms clear (%0d of %0d clocks)", what, idle_clocks, ClearClocks
          ));
    repeat (2) @(posedge clk_i);
    check(hull_ready == '1 && idle, $sformatf("%s: ready once cleared", what));
  endtask

  // stop the lanes' traffic and every expectation, as a reset or an abort does
  task automatic forget_traffic();
    traffic_epoch++;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      lane_queue[lane].delete();
      stripe_of_lane_beat[lane].delete();
    end
    stripes.delete();
    scheduled = 0;
    checked   = 0;
  endtask

  // idle stays low while a result is held
  int unsigned held_clocks = 0;
  int unsigned idle_held_clocks = 0;

  always @(posedge clk_i) begin
    if (rst_ni && result_valid != '0) begin
      held_clocks++;
      if (idle) idle_held_clocks++;
    end
  end

  // memory errors in the histogram macros, three rows of 128 words and two columns each
  localparam int unsigned Words = Bins / 2;
  localparam int unsigned MacroRows = 3;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned EccLatency = 3;

  typedef enum int unsigned {
    WordClean,
    WordSingle,
    WordDouble
  } word_state_e;

  typedef enum int unsigned {
    FlipSingle,
    FlipDouble,
    FlipRestore
  } flip_kind_e;

  word_state_e word_state[2][Words];
  word_state_e expected_event[EccLatency][2];
  bit flip_word[2][Words];
  int unsigned flip_column = 0;
  int unsigned flip_bits = 0;
  int unsigned flip_index[2] = '{0, 0};
  event flip_event;
  bit tag_expected[2] = '{0, 0};
  tag_t expected_tag[2];
  int unsigned single_events[2] = '{0, 0};
  int unsigned double_events[2] = '{0, 0};
  int unsigned double_clocks_both = 0;

  // A single flip takes data bit 0 and is corrected. A double flip takes two check bits, stored
  // bits 64 and 65 in column 1, so the data read stays exact and the results can still be checked.
  for (genvar parity = 0; parity < 2; parity++) begin : gen_flip
    for (genvar row = 0; row < MacroRows; row++) begin : gen_row
      for (genvar column = 0; column < 2; column++) begin : gen_column
        always @(flip_event) begin
          if (flip_column == column) begin
            for (int unsigned word = 0; word < MacroDepth; word++) begin
              if (flip_word[parity][row*MacroDepth+word]) begin
                for (int unsigned index = 0; index < flip_bits; index++) begin
                  dut.gen_histogram[parity].u_histogram.gen_regfiles.gen_row[row].gen_column[column].
                      u_macro.gen_macro.u_macro.flip_bit(
                      7'(word), 6'(flip_index[index]));
                end
              end
            end
          end
        end
      end
    end
  end

  task automatic flip_histograms(input flip_kind_e kind);
    @(negedge clk_i);
    for (int unsigned parity = 0; parity < 2; parity++) begin
      for (int unsigned word = 0; word < Words; word++) begin
        case (kind)
          FlipRestore: flip_word[parity][word] = (word_state[parity][word] == WordSingle);
          default: flip_word[parity][word] = (word_state[parity][word] == WordClean);
        endcase
        if (flip_word[parity][word]) begin
          word_state[parity][word] = (kind == FlipSingle) ? WordSingle
                                   : (kind == FlipDouble) ? WordDouble : WordClean;
        end
      end
    end
    flip_column = (kind == FlipDouble) ? 1 : 0;
    flip_bits   = (kind == FlipDouble) ? 2 : 1;
    flip_index  = '{0, 1};
    ->flip_event;
    @(posedge clk_i);
  endtask

  // every read of a flipped word gives one event on its histogram's output three clocks later,
  // and a write puts the word back; a read and a write of one word in one clock read the old word
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (expected_event[stage, parity]) expected_event[stage][parity] = WordClean;
    end else begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        word_state_e want;
        want = expected_event[EccLatency-1][parity];
        if (ecc[parity].single || ecc[parity].double || ecc[parity].has_tag || want != WordClean)
        begin
          check(
              ecc[parity].single == (want == WordSingle) &&
                ecc[parity].double == (want == WordDouble),
              $sformatf(
              "histogram %0d: ecc single %0b double %0b, expected %s",
              parity,
              ecc[parity].single,
              ecc[parity].double,
              want.name()
              ));
          check(
              ecc[parity].has_tag == (want == WordDouble && tag_expected[parity]) &&
                (!ecc[parity].has_tag || ecc[parity].tag == expected_tag[parity]),
              $sformatf(
              "histogram %0d: ecc tag %0b %0d, expected %0b %0d",
              parity,
              ecc[parity].has_tag,
              ecc[parity].tag,
              tag_expected[parity],
              expected_tag[parity]
              ));
          if (ecc[parity].single) single_events[parity]++;
          if (ecc[parity].double) double_events[parity]++;
        end
      end
      if (ecc[0].double && ecc[1].double) double_clocks_both++;
      for (int stage = EccLatency - 1; stage > 0; stage--) begin
        expected_event[stage] = expected_event[stage-1];
      end
      for (int unsigned parity = 0; parity < 2; parity++) begin
        expected_event[0][parity] = WordClean;
        if (dut.ram_rd_req[parity]) begin
          expected_event[0][parity] = word_state[parity][dut.ram_rd_addr[parity]];
        end
        if (dut.ram_wr_req[parity]) word_state[parity][dut.ram_wr_addr[parity]] = WordClean;
      end
    end
  end

  task automatic wait_records(input int unsigned first, input int unsigned count);
    longint unsigned start;
    start = cycle;
    while ((stripes[first].records_taken < count || stripes[first+1].records_taken < count) &&
           cycle - start < Timeout) begin
      @(posedge clk_i);
    end
    check(stripes[first].records_taken >= count && stripes[first+1].records_taken >= count,
          $sformatf("memory errors: %0d records of both stripes taken", count));
  endtask

  // Two stripes of 48 cubes build at once. Single flips in every word of both histograms, put
  // back once a third of the records are in, then double flips read by the updates and by both
  // scans. The results must stay exact, and every double error must name its stripe.
  task automatic memory_errors();
    int unsigned first;
    bit clean;
    first = stripes.size();
    single_events = '{0, 0};
    double_events = '{0, 0};
    start_stripe(ModeFixedRate, 48, 7, 3000);
    start_stripe(ModeFixedRate, 48, 7, 3000);
    for (int unsigned index = first; index < first + 2; index++) begin
      tag_expected[stripes[index].parity] = 1'b1;
      expected_tag[stripes[index].parity] = stripes[index].tag;
    end
    wait_records(first, 4);
    flip_histograms(FlipSingle);
    wait_records(first, 16);
    flip_histograms(FlipRestore);
    flip_histograms(FlipDouble);
    take_results(scheduled);
    tag_expected = '{0, 0};
    $display("memory errors: %0d and %0d single, %0d and %0d double, both histograms in %0d clocks",
             single_events[0], single_events[1], double_events[0], double_events[1],
             double_clocks_both);
    for (int unsigned parity = 0; parity < 2; parity++) begin
      check(single_events[parity] != 0, $sformatf("histogram %0d: single errors seen", parity));
      check(double_events[parity] != 0, $sformatf("histogram %0d: double errors seen", parity));
    end
    clean = 1'b1;
    foreach (word_state[parity, word]) clean &= (word_state[parity][word] == WordClean);
    check(clean, "memory errors: every flipped word read or written by the scans");
  endtask

  // stimulus
  initial begin
    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    weight_rng = new(seed ^ 32'h5a5a_0003);
    abort = 1'b0;
    records = '0;
    result_release = '0;
    check_clear("power-up");

    // directed: over budget, budget equal to the headers, budget above the content
    for (int unsigned kind = 0; kind < 3; kind++) quiet_stripe(kind);
    quiet_stripe(7);

    // both parities interleaved, random budgets and lane delays
    release_delay = 10;
    run_stripes(12, 1'b0);
    $display("largest result latency with traffic: %0d clocks", latency_max);

    // slow release holds the results, other modes pass through
    release_delay = 2000;
    run_stripes(6, 1'b1);
    release_delay = 10;
    wait_idle("after the stripes");

    memory_errors();
    wait_idle("after the memory errors");

    // abort with records of two stripes in flight, the lanes finishing theirs
    start_stripe(ModeFixedRate, 32, 7, 0);
    start_stripe(ModeFixedRate, 32, 7, 0);
    repeat (50 + rng.below(200)) @(posedge clk_i);
    abort <= 1'b1;
    @(posedge clk_i);
    abort <= 1'b0;
    begin
      longint unsigned start;
      bit early;
      start = cycle;
      early = 1'b0;
      while ((!lanes_idle || !idle) && cycle - start < Timeout) begin
        @(posedge clk_i);
        early |= (result_valid != '0);
      end
      check(!early, "abort: no result for an aborted stripe");
    end
    wait_idle("abort");
    forget_traffic();
    for (int unsigned kind = 0; kind < 8; kind++) begin
      take_results(scheduled);
      start_stripe(ModeFixedRate, 16 + 16 * rng.below(4), kind, rng.below(100));
    end
    take_results(scheduled);
    wait_idle("after abort");

    // reset in mid-traffic, then a beat offered in the first clock after it
    start_stripe(ModeFixedRate, 48, 7, 0);
    start_stripe(ModeFixedRate, 48, 7, 0);
    repeat (100 + rng.below(300)) @(posedge clk_i);
    drivers_stop = 1'b1;
    rst_ni <= 1'b0;
    @(posedge clk_i);
    forget_traffic();
    records = '0;
    @(posedge clk_i);
    drivers_stop = 1'b0;
    offered_in_reset = 0;
    check_clear("reset in traffic");
    run_stripes(6, 1'b0);
    wait_idle("after reset");
    check(held_clocks > 0 && idle_held_clocks == 0, $sformatf(
          "idle in %0d of %0d clocks with a result held", idle_held_clocks, held_clocks));

    // priorities on stripes sent alone, then the clamp and the tail
    for (int unsigned kind = 0; kind < 3; kind++) quiet_stripe(kind, WeightsRandom);
    quiet_stripe(7, WeightsRandom);
    clamp_stripes();
    tail_stripe();
    wait_idle("after the priorities");
    $display("segments clamped at bin 767: %0d", clamped_total);

    $display("run took %0d clocks", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("rate allocator test failed");
    $finish;
  end

  // watchdogs
  // Passing seeds end within 97,000 clocks and take a hull beat or release a result at least
  // every 2,400 clocks.
  localparam longint unsigned RunClocks = 500_000;
  localparam longint unsigned StallClocks = 25_000;

  longint unsigned last_progress = 0;

  always @(posedge clk_i) begin
    if ((hull_valid & hull_ready) != '0 || result_release != '0) last_progress <= cycle;
    if (cycle >= RunClocks || cycle - last_progress >= StallClocks) begin
      if (cycle >= RunClocks) begin
        $display("FAIL %0d: run not finished after %0d clocks", cycle, RunClocks);
      end else begin
        $display("FAIL %0d: no hull beat taken and no result released for %0d clocks", cycle,
                 StallClocks);
      end
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("rate allocator test timed out");
      $finish;
    end
  end

endmodule
