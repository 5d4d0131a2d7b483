module lmj_ingest_assembly #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type entry_t = lmj_ingest_pkg::entry_t,
    parameter type beat_t = lmj_ingest_pkg::sample_beat_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 entry_valid_i,
    output logic                                                 entry_ready_o,
    input  entry_t                                               entry_i,
    input  logic                                                 entry_error_i,
    input  logic                                                 entry_error_first_i,
    input  logic                                                 input_done_i,
    input  logic                                                 abort_queued_i,
    input  logic                                                 job_start_i,
    input  lmj_pkg::stripe_rec_t                                 job_rec_i,
    input  logic                   [lmj_pkg::StripeNumWidth-1:0] job_stripes_i,
    input  logic                                                 abort_i,
    input  logic                                                 stripe_grant_i,
    input  lmj_pkg::tag_t                                        grant_tag_i,
    input  logic                   [                        1:0] grant_buffer_i,
    output logic                                                 stripe_take_o,
    output logic                                                 rec_write_o,
    output lmj_pkg::tag_t                                        rec_tag_o,
    output lmj_pkg::stripe_rec_t                                 rec_o,
    output lmj_pkg::stripe_flags_t                               flag_set_o,
    output lmj_pkg::tag_t                                        flag_tag_o,
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output beat_t                                                out_o,
    output logic                                                 busy_o,
    output logic                                                 stat_drop_o,
    output logic                                                 log_valid_o,
    output lmj_pkg::ingest_log_e                                 log_reason_o,
    output logic                   [lmj_pkg::StripeNumWidth-1:0] log_stripe_o,
    output logic                                                 ecc_double_o,
    output logic                                                 ecc_has_tag_o,
    output lmj_pkg::tag_t                                        ecc_tag_o
);

  import lmj_pkg::*;
  import lmj_ingest_pkg::*;

  localparam logic [PixelWidth-1:0] LastPixel = PixelWidth'(Cfg.strip_pixels - 1);
  localparam logic [LineWidth-1:0] LastLine = LineWidth'(Cfg.stripe_lines - 1);
  localparam int unsigned OutDepth = 2;
  localparam logic [EntryStripeWidth-1:0] StepNext = EntryStripeWidth'(1);
  localparam logic [EntryStripeWidth-1:0] StepAfterNext = EntryStripeWidth'(2);
  localparam logic [EntryStripeWidth-1:0] StepPrevious = '1;

  // job context
  logic busy_q;
  stripe_rec_t template_q;
  logic [StripeNumWidth-1:0] stripes_q;

  // position of the next output
  logic [StripeNumWidth-1:0] stripe_q;
  logic [LineWidth-1:0] line_q;
  logic [BandWidth-1:0] band_q;
  logic [PixelWidth-1:0] pixel_q;
  logic started_q;
  logic active_q;
  tag_t tag_q;
  logic tag_live_q;
  logic sample_done_q;

  // marker for a stripe cut by abort
  logic marker_pending_q;
  tag_t marker_tag_q;

  // an uncorrectable entry has been used in this job
  logic ecc_used_q;
  // no clean sample of the stripe has followed the last uncorrectable entry
  logic ecc_suspect_q;
  // an uncorrectable entry was read while an abort entry was queued
  logic abort_lost_q;

  logic last_band;
  logic last_pixel;
  logic at_line_start;
  logic at_stripe_start;
  logic at_line_end;
  logic at_stripe_end;
  logic last_stripe;

  logic emit;
  logic emit_fill;
  logic starting;
  logic granted;
  logic out_push;
  logic out_room;
  logic proceed;
  logic advance;
  logic pop;
  logic abort_step;
  logic abort_marker;
  logic abort_close;
  logic abort_pop;
  logic flag_entry;
  logic entry_done_sample;
  entry_kind_e kind;
  logic [EntryStripeWidth-1:0] stripe_step;
  logic entry_clean;
  logic entry_ahead;
  logic entry_behind;
  logic crossing;
  logic end_fill;
  logic resync_fill;
  logic resync_drop;
  logic [$clog2(OutDepth + 1)-1:0] out_count;

  beat_t beat;

  assign last_band = (BandCountWidth'(band_q) == template_q.bands - 1'b1);
  assign last_pixel = (pixel_q == LastPixel);
  assign at_line_start = (band_q == '0) && (pixel_q == '0);
  assign at_stripe_start = at_line_start && (line_q == '0);
  assign at_line_end = last_band && last_pixel;
  assign at_stripe_end = at_line_end && (line_q == LastLine);
  assign last_stripe = (stripe_q == stripes_q - 1'b1);

  // An uncorrectable entry is used with the kind it was read with, except that it never aborts a
  // stripe. A payload flip could otherwise close any number of stripes of the job.
  always_comb begin
    kind = entry_i.kind;
    if (entry_error_i && !(takes_positions(kind) || kind == EntryFlag)) begin
      kind = EntrySample;
    end
  end

  // stripe of a clean entry against the stripe being assembled
  assign stripe_step = entry_i.payload[EntryStripeLsb+:EntryStripeWidth]
                     - stripe_q[EntryStripeWidth-1:0];
  assign entry_clean = entry_valid_i && !entry_error_i;
  assign entry_ahead = entry_clean && (kind != EntryAbort)
                     && (stripe_step == StepNext || stripe_step == StepAfterNext);
  assign entry_behind = entry_clean && takes_positions(kind) && (stripe_step == StepPrevious);
  assign crossing = fills_before(kind) && (stripe_step == StepNext) && (line_q == LastLine);

  // what the head entry asks for this clock
  always_comb begin
    emit = 1'b0;
    emit_fill = 1'b0;
    pop = 1'b0;
    abort_step = 1'b0;
    flag_entry = 1'b0;
    entry_done_sample = 1'b0;
    end_fill = 1'b0;
    if (entry_valid_i && busy_q && !marker_pending_q && entry_ahead) begin
      // fill to the end of the stripe, which for a line start of the next stripe is its own fill
      emit = 1'b1;
      emit_fill = 1'b1;
    end else if (entry_valid_i && busy_q && !marker_pending_q && entry_behind) begin
      pop = 1'b1;
    end else if (entry_valid_i && busy_q && !marker_pending_q) begin
      case (kind)
        EntryFillLine: begin
          emit = !at_line_start;
          emit_fill = 1'b1;
          pop = at_line_end || at_line_start;
        end
        EntryAbort: begin
          abort_step = 1'b1;
        end
        EntryFlag: begin
          flag_entry = 1'b1;
          pop = 1'b1;
        end
        EntrySample, EntrySampleFillBand, EntryFillSample, EntryFillSampleFillBand: begin
          emit = 1'b1;
          if (sample_done_q) begin
            emit_fill = 1'b1;
            pop = last_pixel;
          end else if (fills_before(kind) && !at_line_start) begin
            emit_fill = 1'b1;
          end else begin
            entry_done_sample = 1'b1;
            pop = !fills_after(kind) || last_pixel;
          end
        end
        default: begin
          pop = 1'b1;
        end
      endcase
    end else if (entry_valid_i && !busy_q) begin
      pop = 1'b1;
    end else if (!entry_valid_i && busy_q && !marker_pending_q && input_done_i && ecc_used_q) begin
      // the job's entries ran out early, so its remaining positions are filled
      emit = 1'b1;
      emit_fill = 1'b1;
      end_fill = 1'b1;
    end
  end

  // stripe start takes a grant or drops the stripe
  assign starting = emit && at_stripe_start && !started_q;
  assign granted = starting ? stripe_grant_i : active_q;

  // abort entry: the stripe it names and any skipped before it end here
  assign abort_close = abort_step && (stripe_q <= entry_i.payload);
  assign abort_pop = abort_step && (stripe_q >= entry_i.payload);
  assign abort_marker = abort_close && started_q && active_q;

  assign out_push = (emit && granted) || abort_marker || marker_pending_q;
  assign proceed = !out_push || out_room;
  assign advance = emit && proceed;

  assign entry_ready_o = (pop || abort_pop) && proceed;

  // fills and drops that the entries' kinds do not account for
  assign resync_fill = advance && ((entry_ahead && !crossing) || end_fill);
  assign resync_drop = entry_ready_o && entry_behind;

  // stripe the head entry acts on
  logic use_tagged;
  tag_t use_tag;
  logic bad_used;
  logic bad_taken;

  always_comb begin
    use_tagged = 1'b0;
    use_tag = tag_q;
    if (emit) begin
      use_tagged = granted;
      use_tag = starting ? grant_tag_i : tag_q;
    end else if (flag_entry || entry_behind) begin
      use_tagged = tag_live_q;
    end else if (busy_q) begin
      use_tagged = started_q && active_q;
    end
  end

  assign bad_used = entry_valid_i && entry_error_i && busy_q && !marker_pending_q
                  && (advance || entry_ready_o || (abort_close && proceed));
  assign bad_taken = entry_valid_i && entry_ready_o && entry_error_first_i && !abort_i;

  // output beat
  always_comb begin
    beat = '0;
    beat.band = band_q;
    beat.pixel = pixel_q;
    beat.line = line_q;
    beat.tag = starting ? grant_tag_i : tag_q;
    beat.first = at_stripe_start;
    beat.last = at_stripe_end;
    beat.fill = emit_fill;
    beat.sample = emit_fill ? FillSample : entry_i.payload[SampleWidth-1:0];
    if (marker_pending_q || abort_marker) begin
      beat = '0;
      beat.tag = marker_pending_q ? marker_tag_q : tag_q;
      beat.marker = 1'b1;
    end
  end

  lmj_fifo #(
      .T    (beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_room),
      .in_data_i  (beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // position and stripe state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      template_q <= '0;
      stripes_q <= '0;
      stripe_q <= '0;
      line_q <= '0;
      band_q <= '0;
      pixel_q <= '0;
      started_q <= 1'b0;
      active_q <= 1'b0;
      tag_q <= '0;
      tag_live_q <= 1'b0;
      sample_done_q <= 1'b0;
      marker_pending_q <= 1'b0;
      marker_tag_q <= '0;
      ecc_used_q <= 1'b0;
      ecc_suspect_q <= 1'b0;
      abort_lost_q <= 1'b0;
    end else if (abort_i) begin
      busy_q <= 1'b0;
      started_q <= 1'b0;
      active_q <= 1'b0;
      tag_live_q <= 1'b0;
      sample_done_q <= 1'b0;
      ecc_used_q <= 1'b0;
      ecc_suspect_q <= 1'b0;
      abort_lost_q <= 1'b0;
      if (busy_q && started_q && active_q) begin
        marker_pending_q <= 1'b1;
        marker_tag_q <= tag_q;
      end
    end else if (job_start_i) begin
      busy_q <= 1'b1;
      template_q <= job_rec_i;
      stripes_q <= job_stripes_i;
      stripe_q <= '0;
      line_q <= '0;
      band_q <= '0;
      pixel_q <= '0;
      started_q <= 1'b0;
      active_q <= 1'b0;
      tag_live_q <= 1'b0;
      sample_done_q <= 1'b0;
      ecc_used_q <= 1'b0;
      ecc_suspect_q <= 1'b0;
      abort_lost_q <= 1'b0;
    end else begin
      if (marker_pending_q && out_room) begin
        marker_pending_q <= 1'b0;
      end

      // a clean sample after the bad entry in the same stripe shows where the bad entry belonged
      if (bad_used) begin
        ecc_used_q <= 1'b1;
        ecc_suspect_q <= 1'b1;
      end else if (advance && entry_done_sample && !starting) begin
        ecc_suspect_q <= 1'b0;
      end

      // The entry may have been that abort entry. Its stripes then come from later entries, whose
      // two stripe bits can alias after three or more drops, so the rest of the job is flagged.
      if (bad_used && abort_queued_i) begin
        abort_lost_q <= 1'b1;
      end

      if (advance) begin
        if (starting) begin
          started_q  <= 1'b1;
          active_q   <= stripe_grant_i;
          tag_live_q <= stripe_grant_i;
          if (stripe_grant_i) begin
            tag_q <= grant_tag_i;
          end
        end
        if (entry_done_sample && !pop) begin
          sample_done_q <= 1'b1;
        end else if (pop) begin
          sample_done_q <= 1'b0;
        end

        if (at_stripe_end) begin
          started_q <= 1'b0;
          active_q <= 1'b0;
          stripe_q <= stripe_q + 1'b1;
          busy_q <= !last_stripe;
          line_q <= '0;
          band_q <= '0;
          pixel_q <= '0;
        end else if (at_line_end) begin
          line_q  <= line_q + 1'b1;
          band_q  <= '0;
          pixel_q <= '0;
        end else if (last_pixel) begin
          band_q  <= band_q + 1'b1;
          pixel_q <= '0;
        end else begin
          pixel_q <= pixel_q + 1'b1;
        end
      end

      // each abort step closes one stripe
      if (abort_close && proceed) begin
        started_q <= 1'b0;
        active_q <= 1'b0;
        tag_live_q <= 1'b0;
        sample_done_q <= 1'b0;
        stripe_q <= stripe_q + 1'b1;
        busy_q <= !last_stripe;
        line_q <= '0;
        band_q <= '0;
        pixel_q <= '0;
      end
    end
  end

  // events, one clock after the decision
  logic rec_write_q;
  tag_t rec_tag_q;
  stripe_rec_t rec_q;
  stripe_flags_t flag_set_q;
  tag_t flag_tag_q;
  logic stat_drop_q;
  logic log_valid_q;
  lmj_pkg::ingest_log_e log_reason_q;
  logic [StripeNumWidth-1:0] log_stripe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_write_q <= 1'b0;
      rec_tag_q <= '0;
      rec_q <= '0;
      flag_set_q <= '0;
      flag_tag_q <= '0;
      stat_drop_q <= 1'b0;
      log_valid_q <= 1'b0;
      log_reason_q <= lmj_pkg::IngestLogNone;
      log_stripe_q <= '0;
    end else begin
      rec_write_q <= 1'b0;
      flag_set_q  <= '0;
      stat_drop_q <= 1'b0;
      log_valid_q <= 1'b0;

      if (!abort_i && !job_start_i) begin
        // stripe start
        if (advance && starting) begin
          if (stripe_grant_i) begin
            rec_write_q <= 1'b1;
            rec_tag_q <= grant_tag_i;
            rec_q <= template_q;
            rec_q.valid <= 1'b1;
            rec_q.stripe <= stripe_q;
            rec_q.last_stripe <= last_stripe;
            rec_q.coef_buffer <= grant_buffer_i;
            rec_q.stream_area <= stripe_q[0];
            rec_q.flags <= '0;
            rec_q.fill_segments <= '0;
            rec_q.fill_columns <= '0;
          end else begin
            stat_drop_q  <= 1'b1;
            log_valid_q  <= 1'b1;
            log_reason_q <= LogNoBuffer;
            log_stripe_q <= stripe_q;
          end
        end

        // faults found before the fifo
        if (flag_entry && tag_live_q) begin
          flag_set_q.overlong <= entry_i.payload[FlagOverlongBit];
          flag_set_q.extra_bands <= entry_i.payload[FlagExtraBit];
          flag_tag_q <= tag_q;
        end

        // The bad entry may have belonged to the next stripe, whose samples then move up, so a
        // stripe that starts before a clean sample has followed it is flagged as well.
        if ((bad_used || resync_fill || resync_drop) && use_tagged) begin
          flag_set_q.ecc_error <= 1'b1;
          flag_tag_q <= use_tag;
        end
        if (advance && starting && stripe_grant_i && (ecc_suspect_q || abort_lost_q)) begin
          flag_set_q.ecc_error <= 1'b1;
          flag_tag_q <= grant_tag_i;
        end

        // overflow drop, unless the stripe already went for want of a buffer
        if (abort_close && proceed) begin
          if (abort_marker) begin
            flag_set_q.dropped <= 1'b1;
            flag_tag_q <= tag_q;
          end
          if (!started_q || active_q) begin
            stat_drop_q  <= 1'b1;
            log_valid_q  <= 1'b1;
            log_reason_q <= LogOverflow;
            log_stripe_q <= stripe_q;
          end
        end
      end
    end
  end

  // uncorrectable word, counted once when its older entry leaves the fifo
  logic ecc_double_q;
  logic ecc_has_tag_q;
  tag_t ecc_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_double_q <= 1'b0;
      ecc_has_tag_q <= 1'b0;
      ecc_tag_q <= '0;
    end else begin
      ecc_double_q <= bad_taken;
      ecc_has_tag_q <= bad_taken && use_tagged;
      ecc_tag_q <= use_tag;
    end
  end

  // the grant is claimed in the clock it is sampled, so control marks the same tag busy
  assign stripe_take_o = advance && starting && stripe_grant_i && !abort_i && !job_start_i;
  assign rec_write_o = rec_write_q;
  assign rec_tag_o = rec_tag_q;
  assign rec_o = rec_q;
  assign flag_set_o = flag_set_q;
  assign flag_tag_o = flag_tag_q;
  assign stat_drop_o = stat_drop_q;
  assign log_valid_o = log_valid_q;
  assign log_reason_o = log_reason_q;
  assign log_stripe_o = log_stripe_q;
  assign busy_o = busy_q || marker_pending_q || (out_count != '0);
  assign ecc_double_o = ecc_double_q;
  assign ecc_has_tag_o = ecc_has_tag_q;
  assign ecc_tag_o = ecc_tag_q;

`ifndef SYNTHESIS
  assert_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push && proceed |-> out_room)
  else $error("output pushed without room");

  assert_sample_at_line_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance && entry_done_sample && fills_before(
      kind
  ) |-> at_line_start)
  else $error("line start sample away from band 0 pixel 0");

  // after an uncorrectable entry a stripe may start on a bad entry ahead of a late abort entry
  assert_abort_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_pop && (stripe_q > entry_i.payload) && !ecc_used_q |-> !started_q)
  else $error("late abort entry found the next stripe under way");

  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("output changed while stalled");

  assert_ecc_flags_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bad_used || resync_fill || resync_drop) && use_tagged && !abort_i && !job_start_i
    |=> flag_set_o.ecc_error && flag_tag_o == $past(
      use_tag
  ))
  else $error("uncorrectable entry or resync left its stripe unflagged");

  assert_ecc_flags_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    advance && starting && stripe_grant_i && (ecc_suspect_q || abort_lost_q) && !abort_i
    && !job_start_i
    |=> flag_set_o.ecc_error && flag_tag_o == $past(
      grant_tag_i
  ))
  else $error("stripe after an unplaced uncorrectable entry started unflagged");

  assert_ecc_used_per_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_start_i || abort_i |=> !ecc_used_q && !ecc_suspect_q && !abort_lost_q)
  else $error("uncorrectable entry carried into the next job");

  assert_abort_lost_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_lost_q |-> ecc_used_q)
  else $error("lost abort entry assumed without an uncorrectable entry");

  assert_resync_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resync_fill || resync_drop |-> ecc_used_q)
  else $error("entries out of step with their stripe without an uncorrectable entry");

  assert_entries_cover_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && !marker_pending_q && !entry_valid_i && input_done_i && !abort_i |-> ecc_used_q)
  else $error("job input ended short of its positions without an uncorrectable entry");

  assert_ecc_first_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    entry_valid_i && entry_error_first_i |-> entry_error_i)
  else $error("entry carries an error event without its mark");

  assert_ecc_tag_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ecc_has_tag_o |-> ecc_double_o && flag_set_o.ecc_error && flag_tag_o == ecc_tag_o)
  else $error("memory error tagged with a stripe it did not flag");
`endif

endmodule
