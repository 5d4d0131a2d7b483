module lmj_ingest #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axis_req_t = lmj_pkg::axis_req_t,
    parameter type axis_rsp_t = lmj_pkg::axis_rsp_t,
    parameter type map_req_t = lmj_pkg::map_req_t,
    parameter type map_rsp_t = lmj_pkg::map_rsp_t
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  axis_req_t                                            sensor_req_i,
    output axis_rsp_t                                            sensor_rsp_o,
    input  logic                                                 job_start_i,
    input  lmj_pkg::stripe_rec_t                                 job_rec_i,
    input  logic                   [lmj_pkg::StripeNumWidth-1:0] job_stripes_i,
    input  logic                                                 abort_i,
    input  logic                   [                       31:0] idle_timeout_i,
    input  logic                                                 stripe_grant_i,
    input  lmj_pkg::tag_t                                        grant_tag_i,
    input  logic                   [                        1:0] grant_buffer_i,
    output logic                                                 stripe_take_o,
    output logic                                                 rec_write_o,
    output lmj_pkg::tag_t                                        rec_tag_o,
    output lmj_pkg::stripe_rec_t                                 rec_o,
    output lmj_pkg::stripe_flags_t                               flag_set_o,
    output lmj_pkg::tag_t                                        flag_tag_o,
    output logic                   [                       15:0] fill_segments_o,
    output logic                   [                       15:0] fill_columns_o,
    input  map_req_t                                             map_req_i,
    output map_rsp_t                                             map_rsp_o,
    output logic                                                 out_valid_o,
    input  logic                                                 out_ready_i,
    output lmj_pkg::dwt_beat_t                                   out_o,
    output logic                                                 job_active_o,
    output logic                                                 ingest_idle_o,
    output logic                                                 stat_discard_o,
    output logic                                                 stat_fill_o,
    output logic                                                 stat_replaced_o,
    output logic                                                 stat_drop_o,
    output logic                                                 drop_tagged_o,
    output lmj_pkg::tag_t                                        drop_tag_o,
    output logic                                                 log_valid_o,
    output lmj_pkg::ingest_log_e                                 log_reason_o,
    output logic                   [lmj_pkg::StripeNumWidth-1:0] log_stripe_o,
    output lmj_pkg::ecc_event_t                                  ecc_o
);

  import lmj_pkg::*;
  import lmj_ingest_pkg::*;

  localparam int unsigned FifoCountWidth = $clog2(Cfg.ingest_fifo_depth + 1);

  // sensor beat register
  logic ready_q;
  logic beat_valid_q;
  logic [SampleWidth-1:0] beat_data_q;
  logic beat_user_q;
  logic beat_last_q;

  logic check_active;
  logic check_valid;
  logic check_ready;
  entry_t check_entry;
  logic fifo_valid;
  logic fifo_ready;
  entry_t fifo_entry;
  logic [FifoCountWidth-1:0] fifo_count;
  logic assembly_busy;
  logic input_done;
  logic assembly_ecc_double;
  logic assembly_ecc_has_tag;
  tag_t assembly_ecc_tag;
  logic abort_written;
  logic abort_read;
  logic abort_written_q;
  logic abort_read_q;
  logic [StripeNumWidth-1:0] aborts_counted_q;
  logic [StripeNumWidth-1:0] aborts_queued;

  // tready is low only in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign sensor_rsp_o.tready = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_data_q  <= '0;
      beat_user_q  <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= sensor_req_i.tvalid && ready_q;
      beat_data_q  <= sensor_req_i.tdata[SampleWidth-1:0];
      beat_user_q  <= sensor_req_i.tuser;
      beat_last_q  <= sensor_req_i.tlast;
    end
  end

  lmj_ingest_check #(
      .Cfg    (Cfg),
      .entry_t(entry_t)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid_q),
      .beat_data_i   (beat_data_q),
      .beat_user_i   (beat_user_q),
      .beat_last_i   (beat_last_q),
      .job_start_i   (job_start_i),
      .job_bands_i   (job_rec_i.bands),
      .job_stripes_i (job_stripes_i),
      .abort_i       (abort_i),
      .idle_timeout_i(idle_timeout_i),
      .entry_valid_o (check_valid),
      .entry_ready_i (check_ready),
      .entry_o       (check_entry),
      .active_o      (check_active),
      .stat_discard_o(stat_discard_o)
  );

  // input fifo, emptied by abort
  logic fifo_error;
  logic fifo_error_first;
  logic fifo_error_dropped;
  logic fifo_ecc_single;
  logic fifo_ecc_double;

  lmj_fifo_sram #(
      .T    (entry_t),
      .Depth(Cfg.ingest_fifo_depth)
  ) u_fifo (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (abort_i),
      .in_valid_i       (check_valid),
      .in_ready_o       (check_ready),
      .in_data_i        (check_entry),
      .out_valid_o      (fifo_valid),
      .out_ready_i      (fifo_ready),
      .out_data_o       (fifo_entry),
      .count_o          (fifo_count),
      .out_error_o      (fifo_error),
      .out_error_first_o(fifo_error_first),
      .error_dropped_o  (fifo_error_dropped),
      .ecc_single_o     (fifo_ecc_single),
      .ecc_double_o     (fifo_ecc_double)
  );

  // every entry of the job has been written and read
  assign input_done = !check_active && !check_valid && (fifo_count == '0);

  // An abort entry read with a mark is never acted on, so it stays counted for the rest of the job.
  // The line check writes at most one abort entry per stripe, so the count cannot wrap.
  // Writes and reads are registered before the count to keep the entry decode and the pop off the
  // adder. An entry written or read in this clock is never the one the assembly uses now.
  assign abort_written = check_valid && check_ready && (check_entry.kind == EntryAbort);
  assign abort_read = fifo_valid && fifo_ready && !fifo_error && (fifo_entry.kind == EntryAbort);
  assign aborts_queued = aborts_counted_q + StripeNumWidth'(abort_written_q)
                       - StripeNumWidth'(abort_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_written_q <= 1'b0;
      abort_read_q <= 1'b0;
      aborts_counted_q <= '0;
    end else if (abort_i || job_start_i) begin
      abort_written_q <= 1'b0;
      abort_read_q <= 1'b0;
      aborts_counted_q <= '0;
    end else begin
      abort_written_q <= abort_written;
      abort_read_q <= abort_read;
      aborts_counted_q <= aborts_queued;
    end
  end

  logic assembly_valid;
  logic assembly_ready;
  sample_beat_t assembly_beat;
  stripe_flags_t assembly_flags;
  tag_t assembly_flag_tag;

  lmj_ingest_assembly #(
      .Cfg    (Cfg),
      .entry_t(entry_t),
      .beat_t (sample_beat_t)
  ) u_assembly (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .entry_valid_i      (fifo_valid),
      .entry_ready_o      (fifo_ready),
      .entry_i            (fifo_entry),
      .entry_error_i      (fifo_error),
      .entry_error_first_i(fifo_error_first),
      .input_done_i       (input_done),
      .abort_queued_i     (aborts_queued != '0),
      .job_start_i        (job_start_i),
      .job_rec_i          (job_rec_i),
      .job_stripes_i      (job_stripes_i),
      .abort_i            (abort_i),
      .stripe_grant_i     (stripe_grant_i),
      .grant_tag_i        (grant_tag_i),
      .grant_buffer_i     (grant_buffer_i),
      .stripe_take_o      (stripe_take_o),
      .rec_write_o        (rec_write_o),
      .rec_tag_o          (rec_tag_o),
      .rec_o              (rec_o),
      .flag_set_o         (assembly_flags),
      .flag_tag_o         (assembly_flag_tag),
      .out_valid_o        (assembly_valid),
      .out_ready_i        (assembly_ready),
      .out_o              (assembly_beat),
      .busy_o             (assembly_busy),
      .stat_drop_o        (stat_drop_o),
      .log_valid_o        (log_valid_o),
      .log_reason_o       (log_reason_o),
      .log_stripe_o       (log_stripe_o),
      .ecc_double_o       (assembly_ecc_double),
      .ecc_has_tag_o      (assembly_ecc_has_tag),
      .ecc_tag_o          (assembly_ecc_tag)
  );

  // bad-pixel map and replacement
  logic map_read;
  logic [MapAddrWidth-1:0] map_read_index;
  logic map_word_valid;
  logic [MapWordWidth-1:0] map_word;
  logic map_word_double;
  logic map_ecc_single;
  logic map_ecc_double;
  logic replace_busy;
  stripe_flags_t replace_flags;
  tag_t replace_flag_tag;
  logic [15:0] replace_segments;
  logic [15:0] replace_columns;
  logic replace_ecc_double;
  logic replace_ecc_has_tag;
  tag_t replace_ecc_tag;

  lmj_ingest_map #(
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t)
  ) u_map (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .map_req_i    (map_req_i),
      .map_rsp_o    (map_rsp_o),
      .read_i       (map_read),
      .read_index_i (map_read_index),
      .word_valid_o (map_word_valid),
      .word_o       (map_word),
      .word_double_o(map_word_double),
      .ecc_single_o (map_ecc_single),
      .ecc_double_o (map_ecc_double)
  );

  lmj_ingest_replace #(
      .Cfg   (Cfg),
      .beat_t(sample_beat_t)
  ) u_replace (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .job_bands_i    (job_rec_i.bands),
      .job_badpix_i   (job_rec_i.badpix),
      .abort_i        (abort_i),
      .in_valid_i     (assembly_valid),
      .in_ready_o     (assembly_ready),
      .in_i           (assembly_beat),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .read_o         (map_read),
      .read_index_o   (map_read_index),
      .word_valid_i   (map_word_valid),
      .word_i         (map_word),
      .word_double_i  (map_word_double),
      .flag_set_o     (replace_flags),
      .flag_tag_o     (replace_flag_tag),
      .fill_segments_o(replace_segments),
      .fill_columns_o (replace_columns),
      .stat_fill_o    (stat_fill_o),
      .stat_replaced_o(stat_replaced_o),
      .ecc_double_o   (replace_ecc_double),
      .ecc_has_tag_o  (replace_ecc_has_tag),
      .ecc_tag_o      (replace_ecc_tag),
      .busy_o         (replace_busy)
  );

  // Flags of the assembly and of the stage can name two stripes in one clock, so they are kept
  // per stripe tag and sent one tag a clock.
  localparam int unsigned Tags = 2 ** TagWidth;

  typedef struct packed {
    stripe_flags_t flags;
    logic [15:0]   segments;
    logic [15:0]   columns;
  } flag_note_t;

  flag_note_t owed_q[Tags];
  flag_note_t owed[Tags];
  logic [Tags-1:0] owed_any;
  logic [Tags-1:0] flag_sent;
  tag_t sent_tag;
  flag_note_t note_q;
  tag_t note_tag_q;

  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      owed[tag] = owed_q[tag];
      if (assembly_flag_tag == tag_t'(tag)) begin
        owed[tag].flags = owed[tag].flags | assembly_flags;
      end
      if (replace_flag_tag == tag_t'(tag)) begin
        owed[tag].flags = owed[tag].flags | replace_flags;
        owed[tag].segments = owed[tag].segments | replace_segments;
        owed[tag].columns = owed[tag].columns | replace_columns;
      end
      owed_any[tag] = (owed[tag] != '0);
    end
  end

  lmj_rr_arbiter #(
      .Count(Tags)
  ) u_flag_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (owed_any),
      .enable_i     (1'b1),
      .grant_o      (flag_sent),
      .grant_index_o(sent_tag)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        owed_q[tag] <= '0;
      end
      note_q <= '0;
      note_tag_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        owed_q[tag] <= flag_sent[tag] ? '0 : owed[tag];
      end
      note_q <= (owed_any != '0) ? owed[sent_tag] : '0;
      note_tag_q <= sent_tag;
    end
  end

  assign flag_set_o = note_q.flags;
  assign flag_tag_o = note_tag_q;
  assign fill_segments_o = note_q.segments;
  assign fill_columns_o = note_q.columns;

  // The merged flags trail the drop count, so a drop takes its tag from the assembly's own flag
  // in the same clock.
  assign drop_tagged_o = assembly_flags.dropped;
  assign drop_tag_o = assembly_flag_tag;

  // Corrected words count at the ram read. An uncorrectable word counts when its older entry
  // leaves the fifo, or untagged when ABORT empties the fifo first. The event trails the record
  // write of its stripe by a clock, so control finds the record when it logs the error.
  logic dropped_q;
  lmj_pkg::ecc_event_t ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
      ecc_q <= '0;
    end else begin
      dropped_q <= fifo_error_dropped;
      ecc_q <= '{
          single: fifo_ecc_single,
          double: assembly_ecc_double || dropped_q,
          has_tag: assembly_ecc_has_tag,
          tag: assembly_ecc_tag
      };
    end
  end

  // Map words count at the read, except that an uncorrectable word read for the stage counts when
  // a beat leaves with it, tagged with that beat's stripe.
  lmj_pkg::ecc_event_t [1:0] ecc_sources;

  assign ecc_sources[0] = ecc_q;
  assign ecc_sources[1] = '{
          single: map_ecc_single,
          double: map_ecc_double || replace_ecc_double,
          has_tag: replace_ecc_has_tag,
          tag: replace_ecc_tag
      };

  lmj_ecc_merge #(
      .Count(2)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(ecc_sources),
      .event_o (ecc_o)
  );

  assign job_active_o  = check_active || assembly_busy || replace_busy || (owed_any != '0);
  assign ingest_idle_o = !job_active_o && (fifo_count == '0) && !check_valid;

  // tdata bits above the sample are not used
  logic unused_data;
  assign unused_data = ^sensor_req_i.tdata[StreamDataWidth-1:SampleWidth];

  // uncorrectable reads are counted at the pop instead
  logic unused_ecc;
  assign unused_ecc = fifo_ecc_double;

`ifndef SYNTHESIS
  assert_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> sensor_rsp_o.tready)
  else $error("tready low outside reset");

  assert_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_start_i |-> !job_active_o)
  else $error("job start while ingest is active");

  assert_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o))
  else $error("output valid unknown");

  assert_ecc_count_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(assembly_ecc_double && dropped_q))
  else $error("two uncorrectable words reported in one clock");

  assert_abort_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_read |-> aborts_queued != '0)
  else $error("abort entry read that was never counted");

  assert_ecc_tag_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_q.has_tag |-> ecc_q.double)
  else $error("memory error tagged without an uncorrectable word");

  assert_map_tag_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replace_ecc_has_tag |-> replace_ecc_double)
  else $error("map error tagged without an uncorrectable word");

  assert_map_reads_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(map_ecc_double && replace_ecc_double))
  else $error("register read and stage word reported uncorrectable in one clock");
`endif

endmodule
