module tb;

  import lmj_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int Pixels = 512;
  localparam int StripeLines = 32;
  localparam int FillValue = 8192;
  localparam int IdleTimeout = 600;
  localparam int FlightRate = 295;
  localparam int FullRate = 1000;
  localparam int DrainCycles = 50_000;

  logic clk;
  logic rst_n;

  axis_req_t sensor_req;
  axis_rsp_t sensor_rsp;
  logic job_start;
  stripe_rec_t job_rec;
  logic [StripeNumWidth-1:0] job_stripes;
  logic abort;
  logic [31:0] idle_timeout;
  logic stripe_grant;
  tag_t grant_tag;
  logic [1:0] grant_buffer;
  logic stripe_take;
  logic rec_write;
  tag_t rec_tag;
  stripe_rec_t rec;
  stripe_flags_t flag_set;
  tag_t flag_tag;
  logic [15:0] fill_segments;
  logic [15:0] fill_columns;
  logic out_valid;
  logic out_ready;
  dwt_beat_t out_beat;
  logic job_active;
  logic ingest_idle;
  logic stat_discard;
  logic stat_fill;
  logic stat_drop;
  logic drop_tagged;
  tag_t drop_tag;
  logic log_valid;
  logic [7:0] log_reason;
  logic [StripeNumWidth-1:0] log_stripe;

  lmj_pkg::ecc_event_t ecc_event;
  map_req_t map_req;
  map_rsp_t map_rsp;
  logic stat_replaced;

  lmj_ingest #(
      .Cfg       (Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .sensor_req_i   (sensor_req),
      .sensor_rsp_o   (sensor_rsp),
      .job_start_i    (job_start),
      .job_rec_i      (job_rec),
      .job_stripes_i  (job_stripes),
      .abort_i        (abort),
      .idle_timeout_i (idle_timeout),
      .stripe_grant_i (stripe_grant),
      .grant_tag_i    (grant_tag),
      .grant_buffer_i (grant_buffer),
      .stripe_take_o  (stripe_take),
      .rec_write_o    (rec_write),
      .rec_tag_o      (rec_tag),
      .rec_o          (rec),
      .flag_set_o     (flag_set),
      .flag_tag_o     (flag_tag),
      .fill_segments_o(fill_segments),
      .fill_columns_o (fill_columns),
      .map_req_i      (map_req),
      .map_rsp_o      (map_rsp),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_o          (out_beat),
      .job_active_o   (job_active),
      .ingest_idle_o  (ingest_idle),
      .stat_discard_o (stat_discard),
      .stat_fill_o    (stat_fill),
      .stat_replaced_o(stat_replaced),
      .stat_drop_o    (stat_drop),
      .drop_tagged_o  (drop_tagged),
      .drop_tag_o     (drop_tag),
      .log_valid_o    (log_valid),
      .log_reason_o   (log_reason),
      .log_stripe_o   (log_stripe),
      .ecc_o          (ecc_event)
  );

  // corrected errors come only from single flips of the map, where a case allows them
  bit single_allowed;

  assert_no_single_event :
  assert property (@(posedge clk) disable iff (!rst_n) single_allowed || ecc_event.single === 1'b0)
  else $error("corrected memory error reported");

  // The map block alone, with a reset of its own. Control holds the map request in a register
  // that the same reset clears through another branch of the reset tree, so the map block can be
  // in reset while the request is still raised. The stage does not read while the engine is
  // idle, so read_i is tied low. It stays in reset until its case.
  logic rst_alone_n;
  map_req_t map_req_alone;
  map_rsp_t map_rsp_alone;
  logic alone_word_valid;
  logic [MapWordWidth-1:0] alone_word;
  logic alone_word_double;
  logic alone_ecc_single;
  logic alone_ecc_double;

  lmj_ingest_map u_map_alone (
      .clk_i        (clk),
      .rst_ni       (rst_alone_n),
      .map_req_i    (map_req_alone),
      .map_rsp_o    (map_rsp_alone),
      .read_i       (1'b0),
      .read_index_i ('0),
      .word_valid_o (alone_word_valid),
      .word_o       (alone_word),
      .word_double_o(alone_word_double),
      .ecc_single_o (alone_ecc_single),
      .ecc_double_o (alone_ecc_double)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  clocking cb @(posedge clk);
    input rst_n, sensor_req, sensor_rsp, stripe_take, rec_write, rec_tag, rec, flag_set, flag_tag;
    input fill_segments, fill_columns, out_valid, out_ready, out_beat, job_active, ingest_idle;
    input stat_discard, stat_fill, stat_drop, log_valid, log_reason, log_stripe, ecc_event;
    input map_rsp, stat_replaced, drop_tagged, drop_tag;
    input rst_alone_n, map_rsp_alone, alone_ecc_single, alone_ecc_double;
  endclocking

  int unsigned passed;
  int unsigned failed;
  tb_random::generator rng;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // sensor operations
  typedef struct {
    bit idle;
    int cycles;
    int rate;
    logic [15:0] data;
    bit user;
    bit last;
  } op_t;

  op_t ops[$];
  bit stop_ops;

  // model of the job under test, from the interface chapter
  int bands;
  int stripes;
  int job_lines;
  int expected_value[][];
  bit expected_fill[][];
  bit no_grant[int];
  bit may_drop[int];
  bit aborted_job;
  bit stripe_overlong[int];
  bit stripe_extra[int];
  bit stripe_ecc[int];
  // stripes whose samples a flipped kind may have moved: flagged always, or exact unless flagged
  bit loose[int];
  bit loose_if_flagged[int];
  // clocks of fill the job may still owe when its input ends
  int drain_extra;
  int expected_discards;
  int expected_overlong_flags;
  int seen_overlong_flags;
  string expected_logs[$];

  // observations
  int cur_stripe;
  int cur_position;
  bit in_check;
  int starts_seen;
  tag_t next_tag;
  logic [1:0] next_buffer;
  int seen_discards;
  int seen_fills;
  int seen_drops;
  tag_t tagged_drop_tags[$];
  int emitted_fills;
  int beat_errors;
  int data_errors[int];
  int shown_errors;
  int ready_errors;
  string seen_logs[$];
  int seen_ecc_events;
  int expected_ecc_events;
  stripe_rec_t rec_table[8];
  bit rec_seen[8];
  stripe_flags_t flag_table[8];
  logic [15:0] segment_table[8];
  logic [15:0] column_table[8];
  tag_t stripe_tag[int];
  logic [1:0] stripe_buffer[int];
  bit stripe_done[int];
  bit stripe_aborted[int];
  bit stripe_had_fill[int];
  logic [15:0] stripe_segments[int];
  logic [15:0] stripe_columns[int];

  // bad-pixel map of the model, written through the map port before the jobs that use it
  localparam int MapMacroWords = 2048;
  logic [31:0] model_map[MapWords];
  // words whose every read is uncorrectable, so their elements are taken as good
  bit map_broken[int];
  bit job_badpix;
  int expected_replaced;
  int seen_replaced;
  int seen_single_events;
  int stage_reads;
  int map_done_pulses;
  // beats sent after ABORT may lack neighbours that the model has
  bit abort_loose;
  int loose_stripe;

  function automatic logic [15:0] random_sample();
    // upper bits are noise the engine must ignore
    return 16'(rng.next());
  endfunction

  // Samples that count the job's positions let a fifo word be traced to its place in the job,
  // because the fifo never holds two entries whose positions differ by 16,384.
  bit counting_samples;

  function automatic logic [15:0] line_sample(input int line, input int band, input int pixel);
    int position;
    if (!counting_samples) return random_sample();
    position = (line * bands + band) * Pixels + pixel;
    return {2'(rng.next()), SampleWidth'(position)};
  endfunction

  function automatic void push_beat(input logic [15:0] data, input bit user, input bit last,
                                    input int rate);
    op_t op;
    op.idle   = 1'b0;
    op.cycles = 0;
    op.rate   = rate;
    op.data   = data;
    op.user   = user;
    op.last   = last;
    ops.push_back(op);
  endfunction

  function automatic void push_idle(input int cycles);
    op_t op;
    op.idle   = 1'b1;
    op.cycles = cycles;
    op.rate   = FullRate;
    op.data   = '0;
    op.user   = 1'b0;
    op.last   = 1'b0;
    ops.push_back(op);
  endfunction

  // beats outside a job, with tuser only where allowed
  function automatic void push_junk(input int count, input bit users);
    for (int index = 0; index < count; index++) begin
      push_beat(random_sample(), users && rng.chance(10), rng.chance(5), FullRate);
      expected_discards++;
    end
  endfunction

  // one sensor line and its expected content
  function automatic void push_line(input int line, input int sent, input int short_band = -1,
                                    input int short_length = 0, input int long_band = -1,
                                    input int long_length = 0, input int cut_band = -1,
                                    input int cut_pixel = 0, input int rate = FullRate);
    int length;
    int stripe;
    logic [15:0] data;
    bit stripe_overlong_line;
    stripe = line / StripeLines;
    stripe_overlong_line = 1'b0;
    expected_value[line] = new[bands * Pixels];
    expected_fill[line] = new[bands * Pixels];
    foreach (expected_value[line][index]) begin
      expected_value[line][index] = FillValue;
      expected_fill[line][index]  = 1'b1;
    end
    for (int band = 0; band < sent; band++) begin
      length = Pixels;
      if (band == short_band) length = short_length;
      if (band == long_band) length = long_length;
      if (band == cut_band) length = cut_pixel;
      for (int pixel = 0; pixel < length; pixel++) begin
        data = line_sample(line, band, pixel);
        push_beat(data, band == 0 && pixel == 0, pixel == length - 1 && band != cut_band, rate);
        if (band >= bands || pixel >= Pixels) begin
          expected_discards++;
        end else begin
          expected_value[line][band*Pixels+pixel] = int'(data[SampleWidth-1:0]);
          expected_fill[line][band*Pixels+pixel]  = 1'b0;
        end
      end
      if (band >= bands) stripe_extra[stripe] = 1'b1;
      if (band < bands && length > Pixels) begin
        if (!stripe_overlong_line) expected_overlong_flags++;
        stripe_overlong_line = 1'b1;
        stripe_overlong[stripe] = 1'b1;
      end
      if (band == cut_band) begin
        push_idle(IdleTimeout + 50);
        break;
      end
    end
  endfunction

  // control's side: grants, records and flags
  assign stripe_grant = !no_grant.exists(starts_seen);
  assign grant_tag = next_tag;
  assign grant_buffer = next_buffer;

  always @(cb) begin
    if (!cb.rst_n) begin
      // nothing to watch in reset
    end else begin
      // Control logs the job and stripe of the record that the event names, as it stood before
      // this clock's record write.
      if (cb.ecc_event.double) begin
        seen_ecc_events++;
        if (cb.ecc_event.has_tag) begin
          seen_logs.push_back($sformatf(
                              "reason 8 stripe %0d job %0d",
                              rec_table[cb.ecc_event.tag].stripe,
                              rec_table[cb.ecc_event.tag].job
                              ));
        end else begin
          seen_logs.push_back("reason 8 untagged");
        end
      end
      if (cb.stripe_take) begin
        next_tag <= next_tag + 1'b1;
        next_buffer <= (next_buffer == 2'd2) ? 2'd0 : next_buffer + 1'b1;
        stripe_buffer[starts_seen] = next_buffer;
        starts_seen++;
      end
      if (cb.rec_write) begin
        rec_table[cb.rec_tag] = cb.rec;
        rec_seen[cb.rec_tag] = 1'b1;
        flag_table[cb.rec_tag] = '0;
        segment_table[cb.rec_tag] = '0;
        column_table[cb.rec_tag] = '0;
      end
      if (cb.flag_set != '0) begin
        flag_table[cb.flag_tag] |= cb.flag_set;
        segment_table[cb.flag_tag] |= cb.fill_segments;
        column_table[cb.flag_tag] |= cb.fill_columns;
      end
      if (cb.log_valid) begin
        seen_logs.push_back($sformatf("reason %0d stripe %0d", cb.log_reason, cb.log_stripe));
        if (cb.log_reason == 8'd1) starts_seen++;
      end
      seen_discards += int'(cb.stat_discard);
      seen_overlong_flags += int'(cb.flag_set.overlong);
      seen_fills += int'(cb.stat_fill);
      seen_replaced += int'(cb.stat_replaced);
      seen_single_events += int'(cb.ecc_event.single);
      map_done_pulses += int'(cb.map_rsp.done);
      seen_drops += int'(cb.stat_drop);
      if (cb.stat_drop && cb.drop_tagged) tagged_drop_tags.push_back(cb.drop_tag);
      if (!cb.sensor_rsp.tready && cb.sensor_req.tvalid) ready_errors++;
    end
  end

  // output stream against the model, beat by beat
  always @(cb) begin
    dwt_beat_t beat;
    int line;
    int band;
    int pixel;
    int stripe_positions;
    bit placed;
    bit data_ok;
    bit loose_data;
    beat = cb.out_beat;
    if (cb.rst_n && in_check && cb.out_valid && cb.out_ready) begin
      while (cur_stripe < stripes && no_grant.exists(cur_stripe)) cur_stripe++;
      stripe_positions = StripeLines * bands * Pixels;
      if (cur_stripe >= stripes) begin
        beat_errors++;
      end else if (beat.abort) begin
        if (!may_drop.exists(cur_stripe)) beat_errors++;
        if (cur_position != 0 && beat.tag != stripe_tag[cur_stripe]) beat_errors++;
        stripe_aborted[cur_stripe] = 1'b1;
        cur_stripe++;
        cur_position = 0;
      end else begin
        line  = cur_position / (bands * Pixels);
        band  = (cur_position / Pixels) % bands;
        pixel = cur_position % Pixels;
        if (cur_position == 0) stripe_tag[cur_stripe] = beat.tag;
        placed = int'(beat.line) == line && int'(beat.band) == band && int'(beat.pixel) == pixel
            && beat.tag == stripe_tag[cur_stripe] && beat.first == (cur_position == 0)
            && beat.last == (cur_position == stripe_positions - 1);
        data_ok = int'(beat.data)
            == expected_value[cur_stripe*StripeLines+line][band*Pixels+pixel] - FillValue;
        loose_data = loose.exists(cur_stripe) || loose_if_flagged.exists(cur_stripe)
            || (abort_loose && cur_stripe == loose_stripe);
        if (!placed) beat_errors++;
        if (!data_ok) data_errors[cur_stripe]++;
        if (!placed || (!data_ok && !loose_data)) begin
          if (shown_errors < 5) begin
            shown_errors++;
            $display(
                "stripe %0d line %0d band %0d pixel %0d: got line %0d band %0d pixel %0d data %0d first %b last %b, expected data %0d",
                cur_stripe, line, band, pixel, beat.line, beat.band, beat.pixel, int'(beat.data),
                beat.first, beat.last,
                expected_value[cur_stripe*StripeLines+line][band*Pixels+pixel] - FillValue);
          end
        end
        if (expected_fill[cur_stripe*StripeLines+line][band*Pixels+pixel]) begin
          if (!loose_data) emitted_fills++;
          stripe_had_fill[cur_stripe] = 1'b1;
          stripe_segments[cur_stripe] |= 16'(1) << (band / 16);
          stripe_columns[cur_stripe] |= 16'(1) << (pixel / 32);
        end
        cur_position++;
        if (cur_position == stripe_positions) begin
          stripe_done[cur_stripe] = 1'b1;
          cur_stripe++;
          cur_position = 0;
        end
      end
    end
  end

  // the level-1 stage may hold off the output now and then
  bit out_stall;
  bit out_hold;

  always @(cb) begin
    out_ready <= !out_hold && (!out_stall || rng.chance(75));
  end

  // The flip goes in before the read, so the word is read with two bits wrong, payload bits 4
  // and 9 of its older entry unless a case names others. Stored bits 0 to 37 are the word's data.
  localparam int EntryBits = 19;
  localparam int FifoWords = 8192;
  localparam int MacroWords = 2048;

  bit flip_armed;
  bit flip_flag;
  int flip_kind;
  int flip_bits[2];
  int flip_position;
  int flipped_position;
  int flipped_newer_position;
  int entries_taken;

  always @(posedge clk) begin
    if (rst_n && dut.fifo_valid && dut.fifo_ready) entries_taken++;
  end

  function automatic int entry_position(input lmj_ingest_pkg::entry_t entry);
    return entries_taken + int'(14'(int'(entry.payload) - entries_taken));
  endfunction

  // Traces a word about to be read to the job position of its older entry. Returns 1 when the
  // word takes the flip, and puts flipped sample bits into the model. With flip_kind >= 0 the
  // word must hold an entry of that kind, at or past flip_position for a sample, and the bits
  // are counted from that entry, which may be the newer one.
  function automatic bit take_flip(input int address, input logic [38:0] column);
    lmj_ingest_pkg::entry_t older;
    lmj_ingest_pkg::entry_t newer;
    int position;
    int offset;
    older = column[18:0];
    newer = column[37:19];
    position = entry_position(older);
    offset = 0;
    if (flip_kind >= 0) begin
      if (int'(older.kind) == flip_kind && (flip_kind != int'(lmj_ingest_pkg::EntrySample)
                                            || position >= flip_position)) begin
        offset = 0;
      end else if (int'(newer.kind) == flip_kind && (flip_kind != int'(lmj_ingest_pkg::EntrySample)
                                                     || entry_position(
              newer
          ) >= flip_position)) begin
        offset = EntryBits;
      end else begin
        return 1'b0;
      end
    end else if (flip_flag) begin
      if (older.kind != lmj_ingest_pkg::EntryFlag && newer.kind != lmj_ingest_pkg::EntryFlag) begin
        return 1'b0;
      end
    end else begin
      if (position < flip_position) return 1'b0;
      check(older.kind == lmj_ingest_pkg::EntrySample && newer.kind == lmj_ingest_pkg::EntrySample,
            $sformatf("fifo word %0d at position %0d holds two samples", address, position));
    end
    if (flip_kind < 0 && older.kind == lmj_ingest_pkg::EntrySample) begin
      expected_value[position/(bands*Pixels)][position%(bands*Pixels)] ^=
          (1 << flip_bits[0]) | (1 << flip_bits[1]);
    end
    flipped_position = position;
    flipped_newer_position = newer.kind == lmj_ingest_pkg::EntrySample ? entry_position(newer) : -1;
    flip_bits[0] += offset;
    flip_bits[1] += offset;
    flip_armed = 1'b0;
    $display("double flip of bits %0d and %0d in fifo word %0d, entries of kind %0d and %0d",
             flip_bits[0], flip_bits[1], address, older.kind, newer.kind);
    return 1'b1;
  endfunction

  for (genvar row = 0; row < FifoWords / MacroWords; row++) begin : gen_flip
    always @(negedge clk) begin
      int address;
      address = int'(dut.u_fifo.u_ram.addr_i);
      if (rst_n && flip_armed && dut.u_fifo.u_ram.req_i && !dut.u_fifo.u_ram.we_i
          && address / MacroWords == row) begin
        if (take_flip(
                address,
                dut.u_fifo.u_ram.gen_macros.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.memory_q[address%MacroWords]
            )) begin
          dut.u_fifo.u_ram.gen_macros.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(
              11'(address % MacroWords), 6'(flip_bits[0]));
          dut.u_fifo.u_ram.gen_macros.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(
              11'(address % MacroWords), 6'(flip_bits[1]));
        end
      end
    end
  end

  // sensor driver
  // whole-struct assignments only, one per clock
  task automatic drive_ops();
    op_t op;
    axis_req_t idle_req;
    axis_req_t beat_req;
    idle_req = '0;
    while (ops.size() != 0 && !stop_ops) begin
      op = ops.pop_front();
      if (op.idle) begin
        sensor_req <= idle_req;
        repeat (op.cycles) @(cb);
      end else begin
        while (op.rate < FullRate && rng.below(
            FullRate
        ) >= op.rate) begin
          sensor_req <= idle_req;
          @(cb);
        end
        beat_req = '0;
        beat_req.tdata = op.data;
        beat_req.tlast = op.last;
        beat_req.tuser = op.user;
        beat_req.tvalid = 1'b1;
        sensor_req <= beat_req;
        @(cb);
      end
    end
    sensor_req <= idle_req;
  endtask

  task automatic new_job(input int band_count, input int stripe_count);
    bands = band_count;
    stripes = stripe_count;
    job_lines = stripe_count * StripeLines;
    expected_value = new[job_lines];
    expected_fill = new[job_lines];
    no_grant.delete();
    may_drop.delete();
    aborted_job = 1'b0;
    stripe_overlong.delete();
    stripe_extra.delete();
    stripe_ecc.delete();
    loose.delete();
    loose_if_flagged.delete();
    data_errors.delete();
    drain_extra = 0;
    counting_samples = 1'b0;
    flip_armed = 1'b0;
    flip_flag = 1'b0;
    flip_kind = -1;
    flip_bits = '{4, 9};
    seen_ecc_events = 0;
    expected_ecc_events = 0;
    stripe_tag.delete();
    stripe_buffer.delete();
    stripe_done.delete();
    stripe_aborted.delete();
    stripe_had_fill.delete();
    stripe_segments.delete();
    stripe_columns.delete();
    for (int stripe = 0; stripe < stripes; stripe++) begin
      stripe_segments[stripe] = '0;
      stripe_columns[stripe] = '0;
      stripe_had_fill[stripe] = 1'b0;
      data_errors[stripe] = 0;
    end
    expected_discards = 0;
    expected_overlong_flags = 0;
    seen_overlong_flags = 0;
    expected_logs.delete();
    seen_logs.delete();
    cur_stripe = 0;
    cur_position = 0;
    starts_seen = 0;
    seen_discards = 0;
    seen_fills = 0;
    seen_drops = 0;
    tagged_drop_tags.delete();
    emitted_fills = 0;
    beat_errors = 0;
    shown_errors = 0;
    for (int slot = 0; slot < 8; slot++) rec_seen[slot] = 1'b0;
    job_badpix = 1'b0;
    map_broken.delete();
    expected_replaced = 0;
    seen_replaced = 0;
    seen_single_events = 0;
    stage_reads = 0;
    abort_loose = 1'b0;
    loose_stripe = -1;
  endtask

  task automatic start_job();
    stripe_rec_t template;
    repeat (8) @(cb);
    template = '0;
    template.valid = 1'b1;
    template.job = JobWidth'(bands);
    template.bands = BandCountWidth'(bands);
    template.mode = ModeLossless;
    template.budget = 32'h1234;
    template.cube_cap = 8'd8;
    template.badpix = job_badpix;
    job_rec <= template;
    job_stripes <= StripeNumWidth'(stripes);
    idle_timeout <= IdleTimeout;
    job_start <= 1'b1;
    entries_taken = 0;
    in_check = 1'b1;
    @(cb);
    job_start <= 1'b0;
  endtask

  // everything the model predicts once the job has drained
  task automatic finish_job(input string name);
    int cycles;
    int drops;
    int expected_fills;
    bit records_ok;
    bit flags_ok;
    cycles = 0;
    while (cycles < DrainCycles + drain_extra && !(cb.ingest_idle && cur_stripe >= stripes)) begin
      while (cur_stripe < stripes && no_grant.exists(cur_stripe)) cur_stripe++;
      @(cb);
      cycles++;
    end
    repeat (4) @(cb);
    check(cb.ingest_idle && !cb.job_active, $sformatf("%s: ingest idle after the job", name));
    check(beat_errors == 0, $sformatf("%s: %0d output beats out of place", name, beat_errors));
    drops = 0;
    records_ok = 1'b1;
    flags_ok = 1'b1;
    for (int stripe = 0; stripe < stripes; stripe++) begin
      if (no_grant.exists(stripe)) begin
        drops++;
        check(!stripe_done.exists(stripe), $sformatf(
              "%s: stripe %0d emitted without a grant", name, stripe));
      end else if (stripe_aborted.exists(stripe) && aborted_job) begin
        check(may_drop.exists(stripe), $sformatf("%s: stripe %0d cut by ABORT", name, stripe));
      end else if (stripe_aborted.exists(stripe)) begin
        drops++;
        check(may_drop.exists(stripe), $sformatf("%s: stripe %0d dropped", name, stripe));
        check(flag_table[stripe_tag[stripe]].dropped, $sformatf(
              "%s: stripe %0d dropped flag", name, stripe));
      end else begin
        check(stripe_done.exists(stripe), $sformatf("%s: stripe %0d complete", name, stripe));
        if (stripe_done.exists(stripe)) begin
          tag_t tag;
          stripe_rec_t expected_rec;
          tag = stripe_tag[stripe];
          expected_rec = job_rec;
          expected_rec.stripe = StripeNumWidth'(stripe);
          expected_rec.last_stripe = (stripe == stripes - 1);
          expected_rec.coef_buffer = stripe_buffer[stripe];
          expected_rec.stream_area = stripe[0];
          if (!rec_seen[tag] || rec_table[tag] != expected_rec) begin
            records_ok = 1'b0;
            $display("%s: stripe %0d record %p", name, stripe, rec_table[tag]);
          end
          if (loose.exists(
                  stripe
              ) || (loose_if_flagged.exists(
                  stripe
              ) && flag_table[tag].ecc_error)) begin
            // samples may have moved, so only the error flag is required
            $display("%s: stripe %0d flags %b, %0d samples differ from the sensor's", name, stripe,
                     flag_table[tag], data_errors[stripe]);
            check(flag_table[tag].ecc_error && !flag_table[tag].dropped, $sformatf(
                  "%s: stripe %0d flagged with the uncorrectable error", name, stripe));
            // the flipped kind must have moved samples, or the case did not test a kind change
            check(!loose.exists(stripe) || data_errors[stripe] != 0, $sformatf(
                  "%s: stripe %0d unchanged by the flipped kind", name, stripe));
          end else if (data_errors[stripe] != 0) begin
            check(1'b0, $sformatf(
                  "%s: %0d samples of stripe %0d differ from the model",
                  name,
                  data_errors[stripe],
                  stripe
                  ));
          end else if (flag_table[tag].fill != stripe_had_fill[stripe]
              || flag_table[tag].overlong != stripe_overlong.exists(
                  stripe
              ) || flag_table[tag].extra_bands != stripe_extra.exists(
                  stripe
              ) || flag_table[tag].dropped || flag_table[tag].ecc_error != stripe_ecc.exists(
                  stripe
              ) || segment_table[tag] != stripe_segments[stripe] ||
                  column_table[tag] != stripe_columns[stripe]) begin
            flags_ok = 1'b0;
            $display(
                "%s: stripe %0d flags %b segments %h columns %h, expected fill %b overlong %b extra %b ecc %b segments %h columns %h",
                name, stripe, flag_table[tag], segment_table[tag], column_table[tag],
                stripe_had_fill[stripe], stripe_overlong.exists(stripe), stripe_extra.exists(stripe
                ), stripe_ecc.exists(stripe), stripe_segments[stripe], stripe_columns[stripe]);
          end
        end
      end
    end
    $display("%s: %0d discarded, %0d filled, %0d dropped, %0d log events", name, seen_discards,
             seen_fills, seen_drops, seen_logs.size());
    check(records_ok, $sformatf("%s: stripe records", name));
    check(flags_ok, $sformatf("%s: stripe flags and fill masks", name));
    check(aborted_job || stripe_aborted.size() == may_drop.size(), $sformatf(
          "%s: %0d stripes ended by a marker, expected %0d",
          name,
          stripe_aborted.size(),
          may_drop.size()
          ));
    check(seen_drops == drops, $sformatf(
          "%s: %0d stripes counted dropped, expected %0d", name, seen_drops, drops));

    // a drop counted with a tag names a stripe whose record also took the dropped flag
    foreach (tagged_drop_tags[index]) begin
      check(flag_table[tagged_drop_tags[index]].dropped, $sformatf(
            "%s: drop tagged %0d without the dropped flag", name, tagged_drop_tags[index]));
    end
    check(seen_discards == expected_discards, $sformatf(
          "%s: %0d samples counted discarded, expected %0d", name, seen_discards, expected_discards
          ));
    check(
        seen_drops != 0 || aborted_job || loose.size() != 0 || loose_if_flagged.size() != 0
          || seen_overlong_flags == expected_overlong_flags,
        $sformatf(
        "%s: %0d overlong flag events, expected one for each of %0d lines",
        name,
        seen_overlong_flags,
        expected_overlong_flags
        ));
    // the fill of a loose stripe is not predicted, so its stripes are held to at least the rest
    check(
        seen_fills == emitted_fills || ((loose.size() != 0 || loose_if_flagged.size() != 0
                                           || abort_loose) && seen_fills >= emitted_fills),
        $sformatf("%s: %0d samples counted filled, %0d emitted", name, seen_fills, emitted_fills));
    check(seen_ecc_events == expected_ecc_events, $sformatf(
          "%s: %0d uncorrectable errors reported, expected %0d",
          name,
          seen_ecc_events,
          expected_ecc_events
          ));
    check(seen_logs == expected_logs, $sformatf(
          "%s: error log %p, expected %p", name, seen_logs, expected_logs));
    check(seen_replaced == expected_replaced || (abort_loose && seen_replaced <= expected_replaced),
          $sformatf("%s: %0d samples counted replaced, expected %0d", name, seen_replaced,
                    expected_replaced));
    check(job_badpix || stage_reads == 0, $sformatf(
          "%s: %0d map reads in a job without replacement", name, stage_reads));
    in_check = 1'b0;
  endtask

  // the line faults of one job, every line checked against the model
  task automatic lines_clean(input int rate);
    for (int line = 0; line < job_lines; line++) push_line(line, bands, .rate(rate));
  endtask

  // The output stalls for 3,000 clocks from stall_position on, so the fifo runs through its ram
  // from there, and the first word read at or past flip_position is flipped, or with
  // flag_line >= 0 the first word that holds the overlong flag entry of that line. The stripes
  // that the word's entries act on are expected flagged if they have a grant, and so is the next
  // stripe when the word ends a stripe. Every other stripe must be exact and unflagged, and the
  // error is logged with the stripe of the older entry, or without a tag when it has no grant.
  task automatic ecc_case(input string name, input int stall_position, input int flip_at,
                          input int flag_line, input int drop_stripe);
    int stripe_positions;
    int landed;
    new_job(16, 3);
    counting_samples = 1'b1;
    stripe_positions = StripeLines * bands * Pixels;
    if (drop_stripe >= 0) begin
      no_grant[drop_stripe] = 1'b1;
      expected_logs.push_back($sformatf("reason 1 stripe %0d", drop_stripe));
    end
    start_job();
    for (int line = 0; line < job_lines; line++) begin
      if (line == flag_line) push_line(line, bands, .long_band(7), .long_length(530));
      else push_line(line, bands);
    end
    flip_position = flip_at;
    flip_flag = flag_line >= 0;
    flip_armed = 1'b1;
    fork
      drive_ops();
      begin
        while (cur_stripe * stripe_positions + cur_position < stall_position) @(cb);
        out_hold = 1'b1;
        repeat (3000) @(cb);
        out_hold = 1'b0;
      end
    join
    check(!flip_armed, $sformatf("%s: fifo word flipped", name));
    if (!flip_armed) begin
      int last;
      landed = flag_line >= 0 ? flag_line / StripeLines : flipped_position / stripe_positions;
      last   = flipped_newer_position >= 0 ? flipped_newer_position : flipped_position;
      $display("%s: the older entry of the word acts on stripe %0d, the last at position %0d",
               name, landed, last);
      expected_ecc_events = 1;
      if (!no_grant.exists(landed)) stripe_ecc[landed] = 1'b1;
      if (!no_grant.exists(last / stripe_positions)) stripe_ecc[last/stripe_positions] = 1'b1;
      if ((last + 1) % stripe_positions == 0 && (last + 1) / stripe_positions < stripes
          && !no_grant.exists(
              (last + 1) / stripe_positions
          )) begin
        stripe_ecc[(last+1)/stripe_positions] = 1'b1;
      end
      if (no_grant.exists(landed)) begin
        expected_logs.push_back("reason 8 untagged");
      end else begin
        expected_logs.push_back($sformatf("reason 8 stripe %0d job %0d", landed, bands));
      end
    end
    finish_job(name);
  endtask

  // Two bits of the first entry of one kind flipped, so that it is read as another kind, in a
  // job of three stripes whose only line fault (fault_line) makes that kind. The output stalls
  // 500 positions before the fault line, so the fifo runs through its ram from there. An abort
  // entry comes from an overflow 6,000 beats before the end of stripe 1. The output stays
  // stalled until the input is 4,000 beats before the end of the last of the dropped stripes,
  // and the next stripe is sent at the flight rate so that it finds room. Its first sample is
  // then written while the ram still holds words, so the abort entry is paired and read from
  // the ram.
  // The stripe the entry acts on must be flagged, the next stripe exact unless it is flagged
  // too, or every later stripe after an abort entry, every other stripe exact and unflagged, and
  // the job must end without ABORT.
  task automatic kind_case(input string name, input lmj_ingest_pkg::entry_kind_e kind,
                           input int bit0, input int bit1, input int fault_line,
                           input int dropped = 1, input int stripe_count = 3);
    int stripe_positions;
    int line_positions;
    int stall_position;
    int stall_clocks;
    int landed;
    new_job(16, stripe_count);
    // Counting samples repeat every 16,384 positions, one stripe at 16 bands, so a stripe moved
    // whole would go unseen. An abort entry is found by its kind and needs no count.
    counting_samples = (kind != lmj_ingest_pkg::EntryAbort);
    stripe_positions = StripeLines * bands * Pixels;
    line_positions = bands * Pixels;
    landed = fault_line / StripeLines;
    stall_position = fault_line * line_positions - 500;
    stall_clocks = 3000;
    if (kind == lmj_ingest_pkg::EntryAbort) begin
      stall_position = (landed + 1) * stripe_positions - Cfg.ingest_fifo_depth - 6000;
      stall_clocks   = Cfg.ingest_fifo_depth + 2000 + (dropped - 1) * stripe_positions;
    end
    start_job();
    for (int line = 0; line < job_lines; line++) begin
      if (kind == lmj_ingest_pkg::EntryAbort && line >= (landed + dropped) * StripeLines) begin
        push_line(line, bands, .rate(FlightRate));
      end else if (line != fault_line && line != fault_line + 1) begin
        push_line(line, bands);
      end else if (line == fault_line + 1) begin
        if (kind == lmj_ingest_pkg::EntryFillSampleFillBand) begin
          push_line(line, bands, .short_band(0), .short_length(1));
        end else begin
          push_line(line, bands);
        end
      end else begin
        case (kind)
          lmj_ingest_pkg::EntrySampleFillBand:
          push_line(line, bands, .short_band(7), .short_length(200));
          lmj_ingest_pkg::EntryFillSample, lmj_ingest_pkg::EntryFillSampleFillBand:
          push_line(line, 10);
          lmj_ingest_pkg::EntryFillLine: push_line(line, bands, .cut_band(12), .cut_pixel(77));
          lmj_ingest_pkg::EntryFlag: push_line(line, bands, .long_band(7), .long_length(530));
          default: push_line(line, bands);
        endcase
      end
    end
    loose[landed] = 1'b1;
    if (landed + 1 < stripes) loose_if_flagged[landed+1] = 1'b1;
    if (kind == lmj_ingest_pkg::EntryAbort) begin
      for (int stripe = landed + 2; stripe < stripes; stripe++) loose_if_flagged[stripe] = 1'b1;
    end
    // Later entries land dropped stripes early and up to one more stripe of them is thrown away,
    // so up to dropped + 1 stripes are filled after the input ends.
    if (dropped > 1) drain_extra = (dropped + 1) * stripe_positions;
    flip_kind = int'(kind);
    flip_bits = '{bit0, bit1};
    flip_position = fault_line * line_positions + 7 * Pixels + 100;
    flip_armed = 1'b1;
    fork
      drive_ops();
      begin
        while (cur_stripe * stripe_positions + cur_position < stall_position) @(cb);
        out_hold = 1'b1;
        repeat (stall_clocks) @(cb);
        out_hold = 1'b0;
      end
    join
    check(!flip_armed, $sformatf("%s: fifo word flipped", name));
    expected_ecc_events = 1;
    expected_logs.push_back($sformatf("reason 8 stripe %0d job %0d", landed, bands));
    finish_job(name);
  endtask

  // map reads on the ram port that the map port did not ask for
  always @(posedge clk) begin
    if (rst_n && dut.u_map.u_ram.req_i && !dut.u_map.u_ram.we_i && !map_req.valid) stage_reads++;
  end

  // One register access on the map port of ingest, or with alone on the port of the map block
  // alone. The request is held until done and dropped in the clock after it, and done must not
  // pulse again.
  int map_port_errors;
  int map_accesses;

  task automatic map_access(input bit write, input int index, input logic [31:0] data,
                            output logic [31:0] read_data, input bit alone = 1'b0);
    map_req_t request;
    map_rsp_t response;
    int clocks;
    request = '0;
    request.valid = 1'b1;
    request.write = write;
    request.index = MapAddrWidth'(index);
    request.data = data;
    if (alone) map_req_alone <= request;
    else map_req <= request;
    clocks = 0;
    do begin
      @(cb);
      clocks++;
      response = alone ? cb.map_rsp_alone : cb.map_rsp;
    end while (!response.done && clocks < 20);
    if (!response.done) map_port_errors++;
    read_data = response.data;
    if (alone) begin
      map_req_alone <= '0;
    end else begin
      map_req <= '0;
      map_accesses++;
    end
    @(cb);
    response = alone ? cb.map_rsp_alone : cb.map_rsp;
    if (response.done) map_port_errors++;
  endtask

  task automatic write_map();
    logic [31:0] unused;
    map_port_errors = 0;
    for (int word = 0; word < MapWords; word++) map_access(1'b1, word, model_map[word], unused);
    check(map_port_errors == 0, $sformatf(
          "map written, %0d accesses without one done pulse", map_port_errors));
  endtask

  task automatic check_map_words(input string name, input int words[$]);
    logic [31:0] data;
    int wrong;
    wrong = 0;
    map_port_errors = 0;
    foreach (words[index]) begin
      map_access(1'b0, words[index], '0, data);
      if (data !== model_map[words[index]]) begin
        wrong++;
        $display("%s: map word %0d read %h, written %h", name, words[index], data,
                 model_map[words[index]]);
      end
    end
    check(wrong == 0 && map_port_errors == 0, $sformatf(
          "%s: %0d of %0d map words read back wrong, %0d accesses without one done pulse", name,
          wrong, words.size(), map_port_errors));
  endtask

  // The map block alone: the model of its words and its memory errors outside reset.
  logic [31:0] alone_map[MapWords];
  int alone_ecc_events;

  always @(cb) begin
    if (cb.rst_alone_n && (cb.alone_ecc_single || cb.alone_ecc_double)) alone_ecc_events++;
  end

  // Falling-edge steps of the map block alone, asked for at a rising edge by map_write_cut:
  // assert its reset and show alone_reset_req if it is valid, or release the reset and drop the
  // request. A static process keeps the falling edge out of the task: with @(negedge clk) and
  // @(posedge clk) in a task, Verilator took about half as long again for every run of this
  // testbench.
  typedef enum int {
    AloneIdle,
    AloneResetOn,
    AloneResetOff
  } alone_step_e;

  alone_step_e alone_step;
  map_req_t alone_reset_req;
  bit alone_done_at_reset;

  always @(negedge clk) begin
    case (alone_step)
      AloneResetOn: begin
        alone_done_at_reset = map_rsp_alone.done;
        rst_alone_n = 1'b0;
        if (alone_reset_req.valid) map_req_alone = alone_reset_req;
      end
      AloneResetOff: begin
        rst_alone_n = 1'b1;
        map_req_alone = '0;
      end
      default: ;
    endcase
    alone_step = AloneIdle;
  end

  // Where a reset of the map block alone landed in a write on its port.
  typedef enum int {
    CutAfterDone,    // done came first and the write ended normally
    CutInDoneClock,  // in the clock of done, before control saw it
    CutWaiting       // while the request waited for done
  } cut_e;

  // A write of data at index on the port of the map block alone, whose reset is asserted at the
  // falling edge position clocks after the request rises, so that it spans one rising edge, and
  // released at the next falling edge. Control clears its request register through another
  // branch of the reset tree, so while the map block is in reset the request stays valid with
  // index and data changing each clock, to junk_index[0] and junk_data[0] as the reset is
  // asserted and to junk_index[1] and junk_data[1] at the rising edge, and it drops as the reset
  // ends. A write whose done comes first ends normally, and the reset finds no request. Returns
  // at the first rising edge after the reset.
  task automatic map_write_cut(input int position, input int index, input logic [31:0] data,
                               input int junk_index[2], input logic [31:0] junk_data[2],
                               output cut_e outcome);
    map_req_t request;
    bit raised;
    request = '0;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.index = MapAddrWidth'(index);
    request.data = data;
    map_req_alone <= request;
    raised = 1'b1;
    for (int clock = 0; clock < position; clock++) begin
      @(cb);
      if (cb.map_rsp_alone.done) begin
        if (!raised) map_port_errors++;
        raised = 1'b0;
        map_req_alone <= '0;
      end
    end
    request.index = MapAddrWidth'(junk_index[0]);
    request.data = junk_data[0];
    alone_reset_req = raised ? request : '0;
    alone_step = AloneResetOn;
    @(cb);
    if (!raised) outcome = CutAfterDone;
    else if (alone_done_at_reset) outcome = CutInDoneClock;
    else outcome = CutWaiting;
    if (raised) begin
      request.index = MapAddrWidth'(junk_index[1]);
      request.data = junk_data[1];
      map_req_alone <= request;
    end
    alone_step = AloneResetOff;
    @(cb);
  endtask

  // Reads every word of the map block alone through its port against the model. Returns the
  // number of words that differ and the first of them; the model takes the words read, so that
  // a later readback reports only its own changes.
  task automatic alone_map_readback(output int wrong, output string shown);
    logic [31:0] data;
    wrong = 0;
    shown = "";
    for (int word = 0; word < MapWords; word++) begin
      map_access(1'b0, word, '0, data, 1'b1);
      if (data !== alone_map[word]) begin
        if (wrong < 8) begin
          shown = {shown, $sformatf(", word %0d read %h, model %h", word, data, alone_map[word])};
        end
        wrong++;
        alone_map[word] = data;
      end
    end
  endtask

  function automatic bit in_list(input int value, input int list[$]);
    foreach (list[index]) if (list[index] == value) return 1'b1;
    return 1'b0;
  endfunction

  // The map keeps its contents through a reset of the map block alone in a write on its port.
  // The whole map is filled with random words, then for each position k = 0 to 5 a random word
  // D is written at a random index I, and the map block is reset k clocks after the request
  // rises while control's request, not yet reset, shows other indices and words. The first
  // access after the reset reads word I, which must hold D, or its old word if the reset came
  // before done, and then the whole map is read back against the model.
  localparam int MapResetPositions = 6;

  task automatic map_reset_case();
    int cut_index[$];
    int junk_index[2];
    logic [31:0] junk_data[2];
    logic [31:0] cut_data;
    logic [31:0] old_data;
    logic [31:0] data;
    cut_e outcome;
    int hits;
    int waiting;
    int wrong;
    string shown;
    string where;
    rst_alone_n <= 1'b1;
    @(cb);
    alone_ecc_events = 0;
    map_port_errors = 0;
    foreach (alone_map[word]) alone_map[word] = rng.next();
    for (int word = 0; word < MapWords; word++) begin
      map_access(1'b1, word, alone_map[word], data, 1'b1);
    end
    alone_map_readback(wrong, shown);
    check(wrong == 0 && map_port_errors == 0, $sformatf(
          "map alone filled: %0d words read back wrong%s, %0d accesses without one done pulse",
          wrong, shown, map_port_errors));

    while (cut_index.size() < MapResetPositions) begin
      int index;
      index = rng.below(MapWords);
      if (!in_list(index, cut_index)) cut_index.push_back(index);
    end
    hits = 0;
    waiting = 0;
    for (int position = 0; position < MapResetPositions; position++) begin
      old_data = alone_map[cut_index[position]];
      do cut_data = rng.next(); while (cut_data == old_data);
      for (int step = 0; step < 2; step++) begin
        do junk_index[step] = rng.below(MapWords);
        while (in_list(junk_index[step], cut_index)
               || (step == 1 && junk_index[1] == junk_index[0]));
        do junk_data[step] = rng.next();
        while (junk_data[step] == cut_data || junk_data[step] == alone_map[junk_index[step]]);
      end
      map_port_errors = 0;
      map_write_cut(position, cut_index[position], cut_data, junk_index, junk_data, outcome);
      case (outcome)
        CutWaiting: begin
          where = "landed while the request waited for done";
          hits++;
          waiting++;
        end
        CutInDoneClock: begin
          where = "landed in the clock of done";
          hits++;
        end
        default: where = "came after done, the write ended normally";
      endcase
      if (outcome != CutAfterDone) begin
        where = $sformatf("%s, the request in reset showing %h at %0d, then %h at %0d", where,
                          junk_data[0], junk_index[0], junk_data[1], junk_index[1]);
      end
      $display("map reset at clock %0d of a write of %h at %0d: %s", position, cut_data,
               cut_index[position], where);

      // no done out of reset before the next request, which rises in the first clock after it
      if (cb.map_rsp_alone.done) map_port_errors++;
      map_access(1'b0, cut_index[position], '0, data, 1'b1);
      check(map_port_errors == 0 && (data === cut_data || (outcome != CutAfterDone
                                                             && data === old_data)), $sformatf(
            "map reset at clock %0d: first access after the reset read word %0d as %h, written %h over %h, %0d accesses without one done pulse",
            position, cut_index[position], data, cut_data, old_data, map_port_errors));
      if (data === cut_data || data === old_data) alone_map[cut_index[position]] = data;

      map_port_errors = 0;
      alone_map_readback(wrong, shown);
      check(wrong == 0 && map_port_errors == 0, $sformatf(
            "map reset at clock %0d: %0d map words differ from the model%s, %0d accesses without one done pulse",
            position, wrong, shown, map_port_errors));
    end
    // which positions land in flight depends on the clocks to done, so only one is required
    $display("%0d of %0d map resets landed in a write in flight, %0d while it waited for done",
             hits, MapResetPositions, waiting);
    check(waiting != 0, $sformatf(
          "%0d of %0d map resets landed while the request waited for done", waiting,
          MapResetPositions));
    check(alone_ecc_events == 0, $sformatf(
          "%0d memory errors reported by the map block alone", alone_ecc_events));
  endtask

  function automatic void clear_map();
    foreach (model_map[word]) model_map[word] = '0;
  endfunction

  function automatic void set_bad(input int band, input int first_pixel, input int count = 1);
    for (int pixel = first_pixel; pixel < first_pixel + count; pixel++) begin
      model_map[16*band+pixel/32][pixel%32] = 1'b1;
    end
  endfunction

  // Clusters of one to four pixels across one or two bands, about one element in a hundred.
  function automatic void random_map(input int band_count);
    clear_map();
    for (int band = 0; band < band_count; band++) begin
      for (int pixel = 0; pixel < Pixels; pixel++) begin
        if (rng.below(1000) < 4) begin
          int width;
          width = 1 + rng.below(4);
          set_bad(band, pixel, (pixel + width > Pixels) ? Pixels - pixel : width);
          if (band + 1 < band_count && rng.chance(30)) begin
            set_bad(band + 1, pixel, (pixel + width > Pixels) ? Pixels - pixel : width);
          end
        end
      end
    end
  endfunction

  function automatic int map_bad_count(input int band_count);
    int count;
    count = 0;
    for (int word = 0; word < 16 * band_count; word++) count += $countones(model_map[word]);
    return count;
  endfunction

  function automatic bit element_bad(input int band, input int pixel);
    int word;
    word = 16 * band + pixel / 32;
    return model_map[word][pixel%32] && !map_broken.exists(word);
  endfunction

  // The rule of the interface chapter on every line of the model. A received sample of a bad
  // element takes the mean of the nearest good received sample within four pixels on each side,
  // one side's sample, or else the fill value, and then counts as filled.
  function automatic void replace_lines();
    int received_value[];
    bit received_fill[];
    if (!job_badpix) return;
    for (int line = 0; line < job_lines; line++) begin
      if (expected_value[line].size() == 0) continue;
      received_value = expected_value[line];
      received_fill  = expected_fill[line];
      for (int band = 0; band < bands; band++) begin
        for (int pixel = 0; pixel < Pixels; pixel++) begin
          int left;
          int right;
          int index;
          index = band * Pixels + pixel;
          if (received_fill[index] || !element_bad(band, pixel)) continue;
          left  = -1;
          right = -1;
          for (int distance = 1; distance <= 4 && pixel - distance >= 0; distance++) begin
            if (!received_fill[index-distance] && !element_bad(band, pixel - distance)) begin
              left = received_value[index-distance];
              break;
            end
          end
          for (int distance = 1; distance <= 4 && pixel + distance < Pixels; distance++) begin
            if (!received_fill[index+distance] && !element_bad(band, pixel + distance)) begin
              right = received_value[index+distance];
              break;
            end
          end
          if (left >= 0 && right >= 0) begin
            expected_value[line][index] = (left + right) / 2;
          end else if (left >= 0) begin
            expected_value[line][index] = left;
          end else if (right >= 0) begin
            expected_value[line][index] = right;
          end else begin
            expected_value[line][index] = FillValue;
            expected_fill[line][index]  = 1'b1;
          end
          if ((left >= 0 || right >= 0) && !no_grant.exists(line / StripeLines)) begin
            expected_replaced++;
          end
        end
      end
    end
  endfunction

  // flips one stored bit of a map word; data bits are stored bits 0 to 31
  task automatic flip_map_bit(input int word, input int bit_index);
    if (word / MapMacroWords == 0) begin
      dut.u_map.u_ram.gen_macros.gen_row[0].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(
          11'(word % MapMacroWords), 6'(bit_index));
    end else begin
      dut.u_map.u_ram.gen_macros.gen_row[1].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(
          11'(word % MapMacroWords), 6'(bit_index));
    end
    @(cb);
  endtask

  // output timing: clocks of the first and last beat of the job, gaps between them, and the
  // delay of each beat through the bad-pixel stage
  longint unsigned out_clock;
  longint unsigned first_out_clock;
  longint unsigned last_out_clock;
  int out_beats;
  longint unsigned stage_in_clocks[$];
  int stage_delay_min;
  int stage_delay_max;

  always @(posedge clk) begin
    out_clock <= out_clock + 1;
    if (rst_n && dut.assembly_valid && dut.assembly_ready) stage_in_clocks.push_back(out_clock);
    if (rst_n && out_valid && out_ready) begin
      int delay;
      if (out_beats == 0) first_out_clock = out_clock;
      last_out_clock = out_clock;
      out_beats++;
      if (stage_in_clocks.size() != 0) begin
        delay = int'(out_clock - stage_in_clocks.pop_front());
        if (delay < stage_delay_min) stage_delay_min = delay;
        if (delay > stage_delay_max) stage_delay_max = delay;
      end
    end
    if (!rst_n) stage_in_clocks.delete();
  end

  task automatic clear_timing();
    out_beats = 0;
    stage_delay_min = 1 << 30;
    stage_delay_max = 0;
  endtask

  // a clean job of the given map, lines at the given rate
  task automatic badpix_job(input string name, input int band_count, input int stripe_count,
                            input bit enable, input int rate = FullRate);
    new_job(band_count, stripe_count);
    job_badpix = enable;
    lines_clean(rate);
    replace_lines();
    start_job();
    drive_ops();
    finish_job(name);
  endtask

  task automatic reset_pulse();
    rst_n <= 1'b0;
    repeat (3) @(cb);
    check(!cb.sensor_rsp.tready, "tready low in reset");
    rst_n <= 1'b1;
    repeat (3) @(cb);
    check(cb.sensor_rsp.tready, "tready high after reset");
  endtask

  initial begin
    int seed;
    int run;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("run=%d", run)) run = 0;
    rng = new(seed);
    passed = 0;
    failed = 0;
    ready_errors = 0;
    in_check = 1'b0;
    next_tag = '0;
    next_buffer = '0;
    sensor_req = '0;
    job_start = 1'b0;
    job_rec = '0;
    map_req = '0;
    map_req_alone = '0;
    alone_step = AloneIdle;
    alone_reset_req = '0;
    job_stripes = '0;
    abort = 1'b0;
    idle_timeout = '0;
    out_ready = 1'b1;
    out_stall = 1'b0;
    out_hold = 1'b0;
    flip_armed = 1'b0;
    flip_kind = -1;
    flip_bits = '{4, 9};
    counting_samples = 1'b0;
    entries_taken = 0;
    stop_ops = 1'b0;
    single_allowed = 1'b0;
    map_done_pulses = 0;
    map_accesses = 0;
    rst_n = 1'b0;
    rst_alone_n = 1'b0;
    repeat (3) @(cb);
    check(!cb.sensor_rsp.tready, "tready low in reset");
    rst_n <= 1'b1;
    repeat (3) @(cb);
    check(cb.ingest_idle && !cb.job_active, "idle after reset");

    if (run == 0 || run == 1) begin
      // clean lines at 16 bands, samples before START and before the first tuser discarded
      new_job(16, 2);
      push_junk(300, 1'b1);
      drive_ops();
      start_job();
      push_junk(700, 1'b0);
      lines_clean(FullRate);
      push_junk(400, 1'b1);
      drive_ops();
      finish_job("clean 16 bands");

      // no grant for the middle stripe, the next one clean
      new_job(16, 3);
      no_grant[1] = 1'b1;
      expected_logs.push_back("reason 1 stripe 1");
      start_job();
      lines_clean(FullRate);
      drive_ops();
      finish_job("no grant");

      // reset in mid-line, then a clean job
      new_job(32, 1);
      start_job();
      push_line(0, 32);
      push_line(1, 32, .cut_band(5), .cut_pixel(100));
      ops = ops[0:32*512+5*512+50];
      drive_ops();
      in_check = 1'b0;
      reset_pulse();
      new_job(32, 1);
      start_job();
      lines_clean(FullRate);
      drive_ops();
      finish_job("clean after reset");

      // every line fault of the table in one job
      new_job(16, 2);
      start_job();
      for (int line = 0; line < job_lines; line++) begin
        case (line)
          1: push_line(line, 16, .short_band(3), .short_length(200), .rate(FlightRate));
          2: push_line(line, 16, .long_band(7), .long_length(530), .rate(FlightRate));
          3: push_line(line, 10, .rate(FlightRate));
          4: push_line(line, 19, .rate(FlightRate));
          5: push_line(line, 16, .cut_band(12), .cut_pixel(77), .rate(FlightRate));
          6: push_line(line, 16, .short_band(0), .short_length(1), .rate(FlightRate));
          7: push_line(line, 16, .long_band(15), .long_length(600), .rate(FlightRate));
          8: push_line(line, 16, .short_band(15), .short_length(511), .rate(FlightRate));
          9: push_line(line, 1, .rate(FlightRate));
          10: push_line(line, 16, .short_band(0), .short_length(1), .rate(FlightRate));
          33: push_line(line, 16, .cut_band(0), .cut_pixel(1), .rate(FlightRate));
          40: push_line(line, 17, .long_band(16), .long_length(700), .rate(FlightRate));
          62: push_line(line, 16, .cut_band(15), .cut_pixel(511), .rate(FlightRate));
          63: push_line(line, 12, .rate(FlightRate));
          default: push_line(line, 16, .rate(FlightRate));
        endcase
      end
      // a line start after the job closes its unfinished last line
      push_beat(random_sample(), 1'b1, 1'b0, FullRate);
      expected_discards++;
      push_junk(50, 1'b1);
      out_stall = 1'b1;
      drive_ops();
      finish_job("line faults");
      out_stall = 1'b0;

      // the last line of a job stops mid-band and only the idle timeout can close it
      new_job(16, 1);
      start_job();
      for (int line = 0; line < job_lines; line++) begin
        if (line == job_lines - 1) push_line(line, 16, .cut_band(9), .cut_pixel(40));
        else push_line(line, 16);
      end
      drive_ops();
      finish_job("idle timeout on the last line");

      // ABORT inside the second stripe: a marker for it, then discards
      new_job(16, 2);
      may_drop[1] = 1'b1;
      aborted_job = 1'b1;
      start_job();
      for (int line = 0; line < 40; line++) push_line(line, 16);
      drive_ops();
      abort <= 1'b1;
      @(cb);
      abort <= 1'b0;
      push_junk(200, 1'b1);
      drive_ops();
      finish_job("abort");
    end

    if (run == 0 || run == 2) begin
      // clean lines at 192 bands
      new_job(192, 1);
      start_job();
      lines_clean(FullRate);
      drive_ops();
      finish_job("clean 192 bands");

      // 96 of 192 band-lines missing at the flight rate, no drop
      new_job(192, 1);
      start_job();
      for (int line = 0; line < job_lines; line++) begin
        if (line == 2 || line == 5) begin
          push_line(line, 96, .rate(FlightRate));
        end else if (line >= 2 && line <= 7) begin
          push_line(line, 192, .rate(FlightRate));
        end else begin
          push_line(line, 192);
        end
      end
      drive_ops();
      finish_job("96 missing at flight rate");

      // 191 missing overflows the fifo, the stripe is dropped and the next is clean
      new_job(192, 2);
      may_drop[0] = 1'b1;
      expected_logs.push_back("reason 2 stripe 0");
      start_job();
      for (int line = 0; line < job_lines; line++) begin
        if (line == 3) begin
          push_line(line, 1, .rate(FlightRate));
        end else if (line >= 3 && line <= 5) begin
          push_line(line, 192, .rate(FlightRate));
        end else begin
          push_line(line, 192);
        end
      end
      drive_ops();
      finish_job("191 missing drops the stripe");
    end

    if (run == 0 || run == 3) begin
      int stripe_positions;
      stripe_positions = StripeLines * 16 * Pixels;
      // the first samples of stripe 1, read while stripe 0 is assembled
      ecc_case("uncorrectable word read ahead", stripe_positions - 500, stripe_positions, -1, -1);
      ecc_case("uncorrectable word in a stripe without a grant", stripe_positions - 500,
               stripe_positions, -1, 1);
      ecc_case("uncorrectable word across a stripe start", stripe_positions - 500,
               stripe_positions - 1, -1, -1);
      // the overlong flag of line 40, band 7
      ecc_case("uncorrectable word with a flag entry", 40 * 16 * Pixels + 7 * Pixels - 500, 0, 40,
               -1);
    end

    if (run == 0 || run == 4) begin
      // kind bits are stored bits 16 to 18 of the entry, payload bit 4 goes with a single kind bit
      kind_case("sample read as a flag", lmj_ingest_pkg::EntrySample, 17, 18, 40);
      kind_case("sample read as a flag in the last stripe", lmj_ingest_pkg::EntrySample, 17, 18,
                80);
      kind_case("sample and band fill read as a sample", lmj_ingest_pkg::EntrySampleFillBand, 16, 4,
                40);
      kind_case("line fill and sample read as a sample", lmj_ingest_pkg::EntryFillSample, 17, 4,
                40);
      kind_case("both fills and sample read as a sample", lmj_ingest_pkg::EntryFillSampleFillBand,
                16, 17, 40);
      kind_case("line fill read as a sample", lmj_ingest_pkg::EntryFillLine, 18, 4, 40);
      kind_case("line fill read as a sample in the last stripe", lmj_ingest_pkg::EntryFillLine, 18,
                4, 80);
      kind_case("flag read as an abort", lmj_ingest_pkg::EntryFlag, 16, 17, 40);
      kind_case("abort read as a flag", lmj_ingest_pkg::EntryAbort, 16, 17, 40);
    end

    if (run == 0 || run == 5) begin
      // the two stripe bits of the later entries alias after three or four drops in a row
      kind_case("abort of three dropped stripes read as a flag", lmj_ingest_pkg::EntryAbort, 16, 17,
                40, 3, 7);
      kind_case("abort of four dropped stripes read as a sample", lmj_ingest_pkg::EntryAbort, 16,
                18, 40, 4, 7);
    end

    if (run == 0 || run == 6) begin
      logic [31:0] data;
      int stripe_positions;
      int broken;
      int events;
      int words[$];

      // a map write and read in the first clock after reset
      in_check = 1'b0;
      rst_n <= 1'b0;
      repeat (3) @(cb);
      clear_map();
      model_map[0] = 32'h8000_0001;
      rst_n <= 1'b1;
      map_access(1'b1, 0, model_map[0], data);
      check_map_words("first access after reset", '{0});

      // every word through the port, index 0 and 4,095 read back among others
      foreach (model_map[word]) model_map[word] = rng.next();
      write_map();
      words = '{0, 4095, 1, 2047, 2048, 4094};
      repeat (20) words.push_back(rng.below(MapWords));
      check_map_words("map port", words);

      // Directed map: pixels 0, 1, 510 and 511, runs of 1 to 9 bad pixels, a whole bad
      // band-line, a run across a word edge, and elements inside and next to the fill of a
      // short band-line (band 3 from pixel 200), missing band-lines (bands 10 to 15) and an
      // idle timeout (band 12 from pixel 77).
      clear_map();
      set_bad(0, 0);
      set_bad(0, 1);
      set_bad(0, 510);
      set_bad(0, 511);
      begin
        int pixel;
        pixel = 6;
        for (int length = 1; length <= 9; length++) begin
          set_bad(1, pixel, length);
          pixel += length + 2 + length % 3 * 2;
        end
        pixel = 200;
        for (int length = 9; length >= 1; length--) begin
          set_bad(4, pixel, length);
          pixel += length + 4;
        end
      end
      set_bad(2, 0, Pixels);
      set_bad(3, 30, 5);
      set_bad(3, 195, 5);
      set_bad(3, 250);
      set_bad(3, 201, 2);
      set_bad(9, 505, 7);
      set_bad(11, 100);
      set_bad(12, 74, 3);
      set_bad(12, 78);
      set_bad(12, 300);
      set_bad(15, 0, 4);
      set_bad(15, 6, 2);
      write_map();
      check_map_words("directed map", '{0, 16, 17, 32, 48, 54, 64, 71, 159, 195, 201});

      new_job(16, 2);
      job_badpix = 1'b1;
      start_job();
      for (int line = 0; line < job_lines; line++) begin
        case (line)
          1: push_line(line, 16, .short_band(3), .short_length(200));
          3: push_line(line, 10);
          5: push_line(line, 16, .cut_band(12), .cut_pixel(77));
          6: push_line(line, 16, .short_band(0), .short_length(1));
          7: push_line(line, 16, .short_band(15), .short_length(5));
          34: push_line(line, 12, .rate(FlightRate));
          default: push_line(line, 16);
        endcase
      end
      replace_lines();
      $display("directed map: %0d bad elements, %0d replacements expected", map_bad_count(16),
               expected_replaced);
      drive_ops();
      finish_job("directed map with line faults");

      // the same map with the bit clear: no map read, samples unchanged
      badpix_job("replacement off", 16, 1, 1'b0);

      // back-to-back jobs with the bit set, every clock a beat: no bubble at band-line, line or
      // stripe ends, a fixed delay through the stage, and each map word read once a line
      for (int job = 0; job < 2; job++) begin
        clear_timing();
        badpix_job($sformatf("replacement on, job %0d", job), 16, 2 - job, 1'b1);
        check(out_beats == job_lines * bands * Pixels
              && int'(last_out_clock - first_out_clock) + 1 == out_beats, $sformatf(
              "job %0d: %0d beats sent in %0d clocks", job, out_beats,
              int'(last_out_clock - first_out_clock) + 1));
        check(stage_delay_min == stage_delay_max, $sformatf(
              "job %0d: delay through the stage from %0d to %0d clocks", job, stage_delay_min,
              stage_delay_max));
        $display("stage delay %0d clocks", stage_delay_max);
        check(stage_reads == 16 * bands * job_lines + 2, $sformatf(
              "job %0d: %0d map reads, expected %0d", job, stage_reads,
              16 * bands * job_lines + 2));
      end

      // a stripe without a grant between two with replacement
      new_job(16, 3);
      job_badpix = 1'b1;
      no_grant[1] = 1'b1;
      expected_logs.push_back("reason 1 stripe 1");
      lines_clean(FullRate);
      replace_lines();
      start_job();
      drive_ops();
      finish_job("replacement around a stripe without a grant");

      // An overflow late in stripe 1 drops it with a marker, and stripe 2 starts on the first
      // map word again. Samples of stripe 1 near the cut lack neighbours that the model has.
      stripe_positions = StripeLines * 16 * Pixels;
      new_job(16, 3);
      job_badpix = 1'b1;
      may_drop[1] = 1'b1;
      abort_loose = 1'b1;
      loose_stripe = 1;
      expected_logs.push_back("reason 2 stripe 1");
      for (int line = 0; line < job_lines; line++) begin
        push_line(line, 16, .rate(line >= 2 * StripeLines ? FlightRate : FullRate));
      end
      replace_lines();
      start_job();
      fork
        drive_ops();
        begin
          while (cur_stripe * stripe_positions + cur_position
                 < 2 * stripe_positions - Cfg.ingest_fifo_depth - 6000) begin
            @(cb);
          end
          out_hold = 1'b1;
          repeat (Cfg.ingest_fifo_depth + 2000) @(cb);
          out_hold = 1'b0;
        end
      join
      finish_job("replacement with a stripe dropped by overflow");

      // An uncorrectable word: its 32 elements stay unreplaced on every read, and each read
      // flags its stripe and is reported with the stripe's tag.
      broken = 16 * 1;
      flip_map_bit(broken, 3);
      flip_map_bit(broken, 20);
      new_job(16, 2);
      job_badpix = 1'b1;
      map_broken[broken] = 1'b1;
      lines_clean(FullRate);
      replace_lines();
      expected_ecc_events = job_lines;
      for (int line = 0; line < job_lines; line++) begin
        stripe_ecc[line/StripeLines] = 1'b1;
        expected_logs.push_back($sformatf("reason 8 stripe %0d job %0d", line / StripeLines, 16));
      end
      start_job();
      drive_ops();
      finish_job("uncorrectable map word");

      // the register read returns the word as read, counted without a stripe
      events = seen_ecc_events;
      seen_logs.delete();
      map_access(1'b0, broken, '0, data);
      repeat (8) @(cb);
      check(data === (model_map[broken] ^ 32'h0010_0008), $sformatf(
            "uncorrectable word read as %h, stored %h", data, model_map[broken]));
      check(seen_ecc_events == events + 1 && seen_logs.size() == 1
            && seen_logs[0] == "reason 8 untagged", $sformatf(
            "register read of the uncorrectable word: %0d events, log %p",
            seen_ecc_events - events, seen_logs));
      map_access(1'b1, broken, model_map[broken], data);
      check_map_words("uncorrectable word rewritten", '{broken});

      // a corrected word replaces as written and counts once a read
      single_allowed = 1'b1;
      flip_map_bit(16 * 12 + 2, 9);
      new_job(16, 1);
      job_badpix = 1'b1;
      lines_clean(FullRate);
      replace_lines();
      start_job();
      drive_ops();
      finish_job("corrected map word");
      repeat (4) @(cb);
      check(seen_single_events == job_lines, $sformatf(
            "%0d corrected errors counted, expected %0d", seen_single_events, job_lines));
      map_access(1'b1, 16 * 12 + 2, model_map[16*12+2], data);
      repeat (4) @(cb);
      single_allowed = 1'b0;

      // ABORT while the stage holds beats: the output is held so that the input is complete,
      // and the abort comes with the output in the middle of band 3 of line 39
      new_job(16, 2);
      job_badpix = 1'b1;
      may_drop[1] = 1'b1;
      aborted_job = 1'b1;
      for (int line = 0; line < 40; line++) push_line(line, 16);
      replace_lines();
      start_job();
      fork
        drive_ops();
        begin
          while (cur_stripe < 1 || cur_position < 6 * bands * Pixels + 8 * Pixels) @(cb);
          out_hold = 1'b1;
          repeat (10000) @(cb);
          out_hold = 1'b0;
        end
      join
      while (cur_stripe < 1 || cur_position < 7 * bands * Pixels + 3 * Pixels + 200) @(cb);
      check(dut.u_replace.held_count_q > 2, "stage holds beats at ABORT");
      abort_loose = 1'b1;
      loose_stripe = 1;
      abort <= 1'b1;
      @(cb);
      abort <= 1'b0;
      push_junk(200, 1'b1);
      drive_ops();
      finish_job("abort in mid-traffic");
      badpix_job("replacement after abort", 16, 1, 1'b1);

      // reset while beats are in the stage, a map read in the first clock after it, then a job
      new_job(16, 1);
      job_badpix = 1'b1;
      lines_clean(FullRate);
      replace_lines();
      start_job();
      fork
        drive_ops();
        begin
          while (cur_position < 5 * bands * Pixels + 9 * Pixels + 77) @(cb);
          check(dut.u_replace.held_count_q > 2, "stage holds beats at reset");
          stop_ops = 1'b1;
        end
      join
      ops.delete();
      stop_ops = 1'b0;
      in_check = 1'b0;
      rst_n <= 1'b0;
      repeat (3) @(cb);
      rst_n <= 1'b1;
      check_map_words("first access after reset in mid-traffic", '{16 * 3 + 1});
      check(cb.ingest_idle && !cb.job_active, "idle after reset");
      badpix_job("replacement after reset", 16, 1, 1'b1);

      map_reset_case();
    end

    if (run == 0 || run == 7) begin
      // random clustered maps, about one element in a hundred, at 16 and 64 bands
      random_map(16);
      write_map();
      new_job(16, 3);
      job_badpix = 1'b1;
      start_job();
      for (int line = 0; line < job_lines; line++) begin
        case (line)
          4: push_line(line, 16, .short_band(6), .short_length(300), .rate(FlightRate));
          40: push_line(line, 9, .rate(FlightRate));
          70: push_line(line, 16, .cut_band(2), .cut_pixel(400), .rate(FlightRate));
          default: push_line(line, 16, .rate(FlightRate));
        endcase
      end
      replace_lines();
      $display("random map at 16 bands: %0d bad elements, %0d replacements expected",
               map_bad_count(16), expected_replaced);
      out_stall = 1'b1;
      drive_ops();
      finish_job("random map, 16 bands");
      out_stall = 1'b0;

      random_map(64);
      write_map();
      new_job(64, 2);
      job_badpix = 1'b1;
      lines_clean(FullRate);
      replace_lines();
      $display("random map at 64 bands: %0d bad elements, %0d replacements expected",
               map_bad_count(64), expected_replaced);
      start_job();
      drive_ops();
      finish_job("random map, 64 bands");
    end

    check(ready_errors == 0, $sformatf("tready low %0d times outside reset", ready_errors));
    check(map_done_pulses == map_accesses, $sformatf(
          "%0d map done pulses for %0d accesses", map_done_pulses, map_accesses));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // watchdog
  // A job drains within 3,500 clocks of its last sensor beat, and passing runs never go more
  // than 600 clocks without a beat in or out, a record write, a log entry or a stripe taken.
  localparam longint unsigned StallClocks = 20_000;

  longint unsigned clocks = 0;
  longint unsigned last_progress = 0;

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (sensor_req.tvalid || (out_valid && out_ready) || rec_write || log_valid || stripe_take
        || job_start || map_req.valid || map_req_alone.valid) begin
      last_progress <= clocks;
    end
    if (clocks - last_progress >= StallClocks) begin
      $display("FAIL no progress for %0d clocks at clock %0d", StallClocks, clocks);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("ingest test stalled");
      $finish;
    end
  end

endmodule
