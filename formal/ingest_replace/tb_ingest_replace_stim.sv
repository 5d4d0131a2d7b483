module tb_ingest_replace_stim #(
    parameter int unsigned MapLatency = 2,
    parameter int unsigned Bands = 16,
    parameter int unsigned StripeLines = 1,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        done_o,
    output int unsigned passed_o,
    output int unsigned failed_o
);

  import lmj_pkg::*;
  import lmj_ingest_pkg::*;

  localparam int unsigned Checks = 5;
  localparam int unsigned Pixels = DefaultCfg.strip_pixels;
  localparam int unsigned StripeBeats = StripeLines * Bands * Pixels;
  localparam int unsigned PhaseCycles = 400;

  typedef enum logic [1:0] {
    StateGap,
    StateStripe,
    StateAbortTail,
    StateMarker
  } state_e;

  logic job_start;
  logic job_badpix;
  logic abort;
  logic in_valid;
  sample_beat_t in_beat;
  logic out_ready;
  logic word_ready;
  logic [MapWordWidth-1:0] word;
  logic word_double;
  logic pick;
  logic in_ready;
  logic out_valid;
  dwt_beat_t out_beat;
  logic [Checks-1:0] checked;

  lmj_ingest_replace_formal #(
      .MapLatency(MapLatency)
  ) u_formal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_start_i  (job_start),
      .job_bands_i  (BandCountWidth'(Bands)),
      .job_badpix_i (job_badpix),
      .abort_i      (abort),
      .in_valid_i   (in_valid),
      .in_i         (in_beat),
      .out_ready_i  (out_ready),
      .word_ready_i (word_ready),
      .word_i       (word),
      .word_double_i(word_double),
      .pick_i       (pick),
      .in_ready_o   (in_ready),
      .out_valid_o  (out_valid),
      .out_o        (out_beat),
      .checked_o    (checked)
  );

  tb_random::generator random = new(Seed);

  // corners the properties talk about
  int unsigned counts[Checks];
  int unsigned lasts_out;
  int unsigned replaced;
  int unsigned jobs_mapped;
  int unsigned jobs_plain;
  int unsigned aborts;
  int unsigned full_cycles;

  initial begin
    for (int unsigned check = 0; check < Checks; check++) counts[check] = 0;
    lasts_out = 0;
    replaced = 0;
    jobs_mapped = 0;
    jobs_plain = 0;
    aborts = 0;
    full_cycles = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int unsigned check = 0; check < Checks; check++) begin
        if (checked[check]) counts[check]++;
      end
      if (out_valid && out_ready && out_beat.last) lasts_out++;
      if (u_formal.stat_replaced) replaced++;
      if (job_start && job_badpix) jobs_mapped++;
      if (job_start && !job_badpix) jobs_plain++;
      if (abort) aborts++;
      if (!in_ready && u_formal.u_dut.held_count_q == 3'd6) full_cycles++;
    end
  end

  // stream in the assembly's order, one stripe after another
  state_e state;
  int unsigned gap;
  int unsigned tail;
  int unsigned stripe_beat;
  int unsigned cut_at;
  bit cut_abort;
  bit line_fill;
  int unsigned short_from;
  tag_t tag;
  int unsigned band;
  int unsigned pixel;
  int unsigned line;
  logic [SampleWidth-1:0] next_sample;
  logic next_fill;
  bit ready_seen;

  function automatic sample_beat_t beat_now();
    sample_beat_t beat;
    beat = '0;
    beat.tag = tag;
    if (state == StateMarker) begin
      beat.marker = 1'b1;
    end else begin
      beat.sample = next_sample;
      beat.fill = next_fill;
      beat.band = BandWidth'(band);
      beat.pixel = PixelWidth'(pixel);
      beat.line = LineWidth'(line);
      beat.first = (line == 0) && (band == 0) && (pixel == 0);
      beat.last = (line == StripeLines - 1) && (band == Bands - 1) && (pixel == Pixels - 1);
    end
    return beat;
  endfunction

  // short lines and fully filled band-lines, as the assembly makes them
  task automatic start_band_line();
    line_fill = random.chance(8);
    short_from = random.chance(8) ? random.below(Pixels) : Pixels;
  endtask

  task automatic draw_sample();
    next_sample = SampleWidth'(random.next());
    next_fill = line_fill || (pixel >= short_from) || random.chance(2);
  endtask

  task automatic start_stripe();
    tag++;
    band = 0;
    pixel = 0;
    line = 0;
    stripe_beat = 0;
    cut_at = random.chance(60) ? random.below(StripeBeats / 2) : StripeBeats;
    cut_abort = random.chance(40);
    state = StateStripe;
    start_band_line();
    draw_sample();
  endtask

  task automatic end_job();
    state = StateGap;
    gap = 10 + random.below(31);
  endtask

  task automatic beat_taken();
    if (state == StateMarker) begin
      if (cut_abort) end_job();
      else start_stripe();
    end else begin
      stripe_beat++;
      if (state == StateAbortTail) begin
        tail--;
      end
      pixel++;
      if (pixel == Pixels) begin
        pixel = 0;
        band++;
        if (band == Bands) begin
          band = 0;
          line++;
        end
        start_band_line();
      end
      if (line == StripeLines) begin
        if (state == StateAbortTail || random.chance(60)) end_job();
        else start_stripe();
      end else begin
        draw_sample();
      end
    end
  endtask

  initial begin
    int unsigned in_percent;
    int unsigned out_percent;
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    job_start = 1'b0;
    job_badpix = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b0;
    word_ready = 1'b0;
    word = '0;
    word_double = 1'b0;
    pick = 1'b0;
    tag = '0;
    ready_seen = 1'b0;
    in_percent = 100;
    out_percent = 100;
    end_job();
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % PhaseCycles == 0) begin
        case ((cycle / PhaseCycles) % 4)
          0: begin
            in_percent  = 100;
            out_percent = 100;
          end
          1: begin
            in_percent  = 90;
            out_percent = 30;
          end
          2: begin
            in_percent  = 30;
            out_percent = 90;
          end
          default: begin
            in_percent  = 10 + random.below(91);
            out_percent = 10 + random.below(91);
          end
        endcase
      end
      @(negedge clk_i);

      // the beat offered at the edge just past
      if (!rst_ni) begin
        end_job();
      end else if (in_valid && ready_seen) begin
        beat_taken();
      end

      job_start = 1'b0;
      abort = 1'b0;
      in_valid = 1'b0;
      if (rst_ni) begin
        case (state)
          StateGap: begin
            if (gap == 0) begin
              job_start = 1'b1;
              job_badpix = random.chance(60);
              start_stripe();
            end else begin
              gap--;
            end
          end
          StateStripe: begin
            if (stripe_beat == cut_at) begin
              if (cut_abort) begin
                abort = 1'b1;
                tail = random.below(4);
                state = StateAbortTail;
              end else begin
                state = StateMarker;
              end
            end
            in_valid = (state != StateGap) && !job_start && random.chance(in_percent);
          end
          StateAbortTail: begin
            if (tail == 0) state = StateMarker;
            in_valid = random.chance(in_percent);
          end
          default: begin
            in_valid = random.chance(in_percent);
          end
        endcase
        // the job start clock offers no beat
        if (job_start) in_valid = 1'b0;
      end
      in_beat = beat_now();
      ready_seen = in_ready;

      out_ready = random.chance(out_percent);
      word_ready = random.chance(50);
      word = MapWordWidth'(random.next() & random.next() & random.next());
      word_double = random.chance(1);
      pick = random.chance(30);
    end

    passed_o = 0;
    for (int unsigned check = 0; check < Checks; check++) begin
      passed_o += counts[check];
      if (counts[check] == 0) begin
        $display("ingest replace %0d: check %0d never ran", Seed, check);
        failed_o++;
      end
    end
    if (lasts_out == 0 || replaced == 0 || aborts == 0 || full_cycles == 0
        || jobs_mapped == 0 || jobs_plain == 0) begin
      $display("ingest replace %0d: %0d stripe ends, %0d replaced, %0d aborts, %0d full clocks",
               Seed, lasts_out, replaced, aborts, full_cycles);
      $display("ingest replace %0d: %0d jobs with the map, %0d without", Seed, jobs_mapped,
               jobs_plain);
      failed_o++;
    end
    done_o = 1'b1;
  end

endmodule
