module lmj_ingest_check #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type entry_t = lmj_ingest_pkg::entry_t
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 beat_valid_i,
    input  logic   [   lmj_pkg::SampleWidth-1:0] beat_data_i,
    input  logic                                 beat_user_i,
    input  logic                                 beat_last_i,
    input  logic                                 job_start_i,
    input  logic   [lmj_pkg::BandCountWidth-1:0] job_bands_i,
    input  logic   [lmj_pkg::StripeNumWidth-1:0] job_stripes_i,
    input  logic                                 abort_i,
    input  logic   [                       31:0] idle_timeout_i,
    output logic                                 entry_valid_o,
    input  logic                                 entry_ready_i,
    output entry_t                               entry_o,
    output logic                                 active_o,
    output logic                                 stat_discard_o
);

  import lmj_pkg::*;
  import lmj_ingest_pkg::*;

  localparam int unsigned StripeLineShift = $clog2(Cfg.stripe_lines);
  localparam int unsigned JobLineWidth = StripeNumWidth + StripeLineShift;
  localparam logic [PixelWidth-1:0] LastPixel = PixelWidth'(Cfg.strip_pixels - 1);

  typedef logic [JobLineWidth-1:0] job_line_t;

  if (SampleWidth > EntryStripeLsb) begin : gen_stripe_bits_check
    $error("entry stripe bits overlap the sample");
  end

  // job and line position
  logic armed_q;
  logic running_q;
  logic in_line_q;
  logic overlong_q;
  logic overlong_flagged_q;
  logic extra_flagged_q;
  logic [BandCountWidth-1:0] bands_q;
  job_line_t job_lines_q;
  job_line_t line_q;
  logic [StripeNumWidth-1:0] stripe_q;
  logic [BandWidth-1:0] band_q;
  logic [PixelWidth-1:0] pixel_q;
  logic [31:0] idle_count_q;

  // stripe drop after an overflow
  logic dropping_q;
  logic abort_pending_q;
  logic [StripeNumWidth-1:0] abort_stripe_q;

  logic job_begins;
  logic in_job;
  logic last_band;
  logic last_pixel;
  logic timeout;
  job_line_t next_line;
  logic next_line_in_job;
  logic new_stripe;

  logic want_write;
  entry_t want_entry;
  logic [StripeNumWidth-1:0] want_stripe;
  logic suppress;
  logic overflow;
  logic entry_write;
  logic abort_write;
  logic discard;
  logic discard_q;

  // line completion
  logic line_done;
  logic line_start;
  logic band_done;
  logic sample_beat;
  logic enter_overlong;
  logic leave_overlong;
  logic flag_overlong;
  logic flag_extra;

  assign job_begins = armed_q && beat_valid_i && beat_user_i;
  assign in_job = running_q || job_begins;
  assign last_band = (BandCountWidth'(band_q) == bands_q - 1'b1);
  assign last_pixel = (pixel_q == LastPixel);
  assign next_line = job_begins ? '0 : (in_line_q ? line_q + 1'b1 : line_q);
  assign next_line_in_job = (next_line != job_lines_q);
  assign new_stripe = (next_line[StripeLineShift-1:0] == '0);
  assign timeout = running_q && in_line_q && !beat_valid_i && (idle_timeout_i != '0)
                && (idle_count_q + 1'b1 >= idle_timeout_i);

  // what the beat asks for
  always_comb begin
    want_write = 1'b0;
    want_entry = '0;
    want_stripe = stripe_q;
    discard = 1'b0;
    line_start = 1'b0;
    sample_beat = 1'b0;
    band_done = 1'b0;
    line_done = 1'b0;
    enter_overlong = 1'b0;
    leave_overlong = 1'b0;
    flag_overlong = 1'b0;
    flag_extra = 1'b0;

    if (beat_valid_i) begin
      if (!in_job) begin
        discard = 1'b1;
      end else if (beat_user_i) begin
        if (next_line_in_job) begin
          line_start = 1'b1;
          want_write = 1'b1;
          want_stripe = StripeNumWidth'(next_line >> StripeLineShift);
          want_entry.payload = StreamDataWidth'(beat_data_i);
          // the rest of an unfinished line is filled first, unless its stripe is dropped
          case ({
            in_line_q && !job_begins && !dropping_q, beat_last_i
          })
            2'b00:   want_entry.kind = EntrySample;
            2'b01:   want_entry.kind = EntrySampleFillBand;
            2'b10:   want_entry.kind = EntryFillSample;
            default: want_entry.kind = EntryFillSampleFillBand;
          endcase
        end else begin
          // a line start past the job only closes the last line
          discard = 1'b1;
          if (in_line_q) begin
            want_write = 1'b1;
            want_entry.kind = EntryFillLine;
            line_done = 1'b1;
          end
        end
      end else if (overlong_q) begin
        discard = 1'b1;
        leave_overlong = beat_last_i;
        if (!overlong_flagged_q) begin
          flag_overlong = 1'b1;
          want_write = 1'b1;
          want_entry.kind = EntryFlag;
          want_entry.payload[FlagOverlongBit] = 1'b1;
        end
      end else if (!in_line_q) begin
        discard = 1'b1;
        if (!extra_flagged_q) begin
          flag_extra = 1'b1;
          want_write = 1'b1;
          want_entry.kind = EntryFlag;
          want_entry.payload[FlagExtraBit] = 1'b1;
        end
      end else begin
        sample_beat = 1'b1;
        want_write = 1'b1;
        want_entry.payload = StreamDataWidth'(beat_data_i);
        want_entry.kind = (beat_last_i && !last_pixel) ? EntrySampleFillBand : EntrySample;
        band_done = beat_last_i || last_pixel;
        enter_overlong = last_pixel && !beat_last_i;
        line_done = band_done && last_band;
      end
    end else if (timeout) begin
      want_write = 1'b1;
      want_entry.kind = EntryFillLine;
      line_done = 1'b1;
    end

    want_entry.payload[EntryStripeLsb+:EntryStripeWidth] = want_stripe[EntryStripeWidth-1:0];
  end

  // a tuser beat of a new stripe is judged against that stripe
  assign suppress = (line_start && new_stripe) ? 1'b0 : dropping_q;
  assign overflow = want_write && !suppress && (!entry_ready_i || abort_pending_q);
  assign entry_write = want_write && !suppress && !overflow;
  assign abort_write = abort_pending_q && !(want_write && !suppress) && entry_ready_i;

  assign entry_valid_o = entry_write || abort_write;
  always_comb begin
    entry_o = want_entry;
    if (abort_write) begin
      entry_o.kind = EntryAbort;
      entry_o.payload = abort_stripe_q;
    end
  end

  // job and line state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      running_q <= 1'b0;
      in_line_q <= 1'b0;
      overlong_q <= 1'b0;
      overlong_flagged_q <= 1'b0;
      extra_flagged_q <= 1'b0;
      bands_q <= '0;
      job_lines_q <= '0;
      line_q <= '0;
      stripe_q <= '0;
      band_q <= '0;
      pixel_q <= '0;
      idle_count_q <= '0;
    end else if (abort_i) begin
      armed_q <= 1'b0;
      running_q <= 1'b0;
      in_line_q <= 1'b0;
      overlong_q <= 1'b0;
      overlong_flagged_q <= 1'b0;
      extra_flagged_q <= 1'b0;
      idle_count_q <= '0;
    end else if (job_start_i) begin
      armed_q <= 1'b1;
      running_q <= 1'b0;
      in_line_q <= 1'b0;
      overlong_q <= 1'b0;
      overlong_flagged_q <= 1'b0;
      extra_flagged_q <= 1'b0;
      bands_q <= job_bands_i;
      job_lines_q <= job_line_t'(job_stripes_i) << StripeLineShift;
      line_q <= '0;
      stripe_q <= '0;
      idle_count_q <= '0;
    end else begin
      if (job_begins) begin
        armed_q   <= 1'b0;
        running_q <= 1'b1;
      end

      if (beat_valid_i || !in_line_q) begin
        idle_count_q <= '0;
      end else if (running_q && idle_count_q != '1) begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      if (line_start) begin
        line_q <= next_line;
        stripe_q <= StripeNumWidth'(next_line >> StripeLineShift);
        in_line_q <= 1'b1;
        extra_flagged_q <= 1'b0;
        overlong_q <= 1'b0;
        overlong_flagged_q <= 1'b0;
        band_q <= beat_last_i ? BandWidth'(1) : '0;
        pixel_q <= beat_last_i ? '0 : PixelWidth'(1);
      end else if (line_done) begin
        in_line_q <= 1'b0;
        line_q <= line_q + 1'b1;
        running_q <= running_q && (line_q + 1'b1 != job_lines_q);
        band_q <= '0;
        pixel_q <= '0;
      end else if (band_done) begin
        band_q  <= band_q + 1'b1;
        pixel_q <= '0;
      end else if (sample_beat) begin
        pixel_q <= pixel_q + 1'b1;
      end

      if (beat_user_i && beat_valid_i && in_job && !next_line_in_job) begin
        running_q <= 1'b0;
      end

      if (enter_overlong) begin
        overlong_q <= 1'b1;
        overlong_flagged_q <= 1'b0;
      end else if (leave_overlong) begin
        overlong_q <= 1'b0;
      end
      if (flag_overlong) begin
        overlong_flagged_q <= 1'b1;
      end
      if (flag_extra) begin
        extra_flagged_q <= 1'b1;
      end
    end
  end

  // overflow drops the rest of the stripe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q <= 1'b0;
      abort_pending_q <= 1'b0;
      abort_stripe_q <= '0;
    end else if (abort_i) begin
      dropping_q <= 1'b0;
      abort_pending_q <= 1'b0;
    end else begin
      if (line_start && new_stripe) begin
        dropping_q <= 1'b0;
      end
      if (overflow) begin
        dropping_q <= 1'b1;
        abort_pending_q <= 1'b1;
        abort_stripe_q <= want_stripe;
      end else if (abort_write) begin
        abort_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else begin
      discard_q <= discard;
    end
  end

  assign active_o = armed_q || running_q || abort_pending_q;
  assign stat_discard_o = discard_q;

`ifndef SYNTHESIS
  assert_write_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid_o |-> entry_ready_i)
  else $error("entry written into a full fifo");

  assert_band_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_line_q |-> (BandCountWidth'(band_q) < bands_q))
  else $error("band index past the band count");

  assert_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> !running_q)
  else $error("job start while a job is running");
`endif

endmodule
