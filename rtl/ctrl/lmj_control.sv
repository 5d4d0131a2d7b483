module lmj_control #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type apb_req_t = lmj_pkg::apb_req_t,
    parameter type apb_rsp_t = lmj_pkg::apb_rsp_t,
    parameter type map_req_t = lmj_pkg::map_req_t,
    parameter type map_rsp_t = lmj_pkg::map_rsp_t,
    localparam int unsigned Slots = Cfg.record_slots,
    localparam int unsigned Lanes = Cfg.num_lanes
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  apb_req_t                                             apb_req_i,
    output apb_rsp_t                                             apb_rsp_o,
    output logic                                                 irq_o,
    output logic                                                 abort_o,
    output logic                                                 draining_o,
    input  logic                                                 ingest_idle_i,
    input  logic                                                 dwt_idle_i,
    input  logic                                                 pipeline_idle_i,
    output logic                                                 job_start_o,
    output lmj_pkg::stripe_rec_t                                 job_rec_o,
    output logic                   [lmj_pkg::StripeNumWidth-1:0] job_stripes_o,
    output logic                   [   lmj_pkg::LengthWidth-1:0] idle_timeout_o,
    output logic                                                 stripe_grant_o,
    output lmj_pkg::tag_t                                        stripe_grant_tag_o,
    output logic                   [                        1:0] stripe_grant_buffer_o,
    input  logic                                                 stripe_take_i,
    input  logic                                                 rec_write_i,
    input  lmj_pkg::tag_t                                        rec_tag_i,
    input  lmj_pkg::stripe_rec_t                                 rec_i,
    input  logic                                                 flag_valid_i,
    input  lmj_pkg::tag_t                                        flag_tag_i,
    input  lmj_pkg::stripe_flags_t                               flag_set_i,
    input  logic                 [                         15:0] fill_segments_i,
    input  logic                 [                         15:0] fill_columns_i,
    input  logic                                                 drop_valid_i,
    input  logic                                                 drop_tagged_i,
    input  lmj_pkg::tag_t                                        drop_tag_i,
    input  logic                                                 drop_last_i,
    input  logic                                                 ingest_log_valid_i,
    input  lmj_pkg::ingest_log_e                                 ingest_log_reason_i,
    input  logic                   [lmj_pkg::StripeNumWidth-1:0] ingest_log_stripe_i,
    input  logic                                                 sample_taken_i,
    input  logic                                                 band_line_taken_i,
    input  logic                   [                  Lanes-1:0] cube_coded_i,
    input  logic                                                 sample_discarded_i,
    input  logic                                                 sample_filled_i,
    input  logic                                                 sample_replaced_i,
    input  lmj_pkg::coef_done_t                                  coef_done_i,
    input  lmj_pkg::saturated_count_t                            saturated_i,
    input  lmj_pkg::tag_event_t                                  loader_error_i,
    input  lmj_pkg::tag_event_t                                  stream_error_i,
    input  lmj_pkg::tag_event_t                                  read_error_i,
    input  logic                                                 buffer_release_i,
    input  logic                   [                        1:0] buffer_release_id_i,
    input  lmj_pkg::ecc_event_t    [        lmj_pkg::EccUnits-1:0] ecc_i,
    input  logic                                                 lpddr_read_error_i,
    input  logic                                                 lpddr_write_error_i,
    output lmj_pkg::stripe_rec_t   [                  Slots-1:0] records_o,
    input  logic                   [                  Lanes-1:0] lane_free_i,
    output logic                                                 job_valid_o,
    input  logic                                                 job_ready_i,
    output lmj_pkg::cube_job_t                                   job_o,
    output logic                                                 order_valid_o,
    input  logic                                                 order_ready_i,
    output lmj_pkg::tag_t                                        order_tag_o,
    output logic                   [  lmj_pkg::AxiAddrWidth-1:0] dring_base_o,
    output logic                   [   lmj_pkg::LengthWidth-1:0] dring_size_o,
    output logic                   [   lmj_pkg::LengthWidth-1:0] dring_rd_o,
    output logic                   [  lmj_pkg::AxiAddrWidth-1:0] desc_base_o,
    output logic                   [   lmj_pkg::LengthWidth-1:0] desc_count_o,
    output logic                   [                       15:0] desc_cons_o,
    input  logic                   [   lmj_pkg::LengthWidth-1:0] dring_wr_i,
    input  logic                   [                       15:0] desc_prod_i,
    input  logic                                                 publish_i,
    input  lmj_pkg::tag_t                                        publish_tag_i,
    input  logic                                                 publish_stripe_end_i,
    input  logic                                                 publish_job_end_i,
    input  logic                                                 publish_truncated_i,
    input  logic                                                 publish_overlong_i,
    input  logic                                                 packet_error_i,
    input  lmj_pkg::tag_t                                        packet_error_tag_i,
    input  logic                                                 desc_error_i,
    input  lmj_pkg::tag_t                                        desc_error_tag_i,
    input  logic                                                 packetizer_idle_i,
    input  lmj_pkg::weight_query_t                               weight_query_i,
    output lmj_pkg::weight_t                                     weight_o,
    output map_req_t                                             map_req_o,
    input  map_rsp_t                                             map_rsp_i
);

  import lmj_pkg::*;
  import lmj_ctrl_pkg::*;

  localparam int unsigned JobCountWidth = 4;
  localparam int unsigned DrainClocks = 4;
  localparam int unsigned DrainWidth = 3;
  localparam int unsigned CounterWidth = ApbDataWidth;

  regs_t regs;
  irq_t irq_status;
  irq_t irq_set;
  observed_t observed;
  logic start_write;
  logic abort_write;

  lmj_apb_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .map_req_t(map_req_t),
      .map_rsp_t(map_rsp_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .observed_i  (observed),
      .irq_set_i   (irq_set),
      .regs_o      (regs),
      .irq_status_o(irq_status),
      .start_o     (start_write),
      .abort_o     (abort_write),
      .map_req_o   (map_req_o),
      .map_rsp_i   (map_rsp_i)
  );

  // job registers checked ahead of start
  logic regs_ok_q;
  logic lossless97_q;
  logic ring_short_q;
  logic bands_ok;
  logic slot_ok;
  logic dring_ok;
  logic desc_ok;

  logic lossless97;
  logic ring_short;
  logic others_ok;

  assign lossless97 = (regs.filter == Filter97) && (regs.mode == ModeLossless);
  assign bands_ok = (regs.bands[3:0] == '0) && (regs.bands != '0)
                  && (regs.bands <= BandCountWidth'(MaxBands));
  assign slot_ok = (regs.slot_bytes >= MinSlotBytes)
                 && ((regs.mode != ModeLossless) || (regs.slot_bytes >= LosslessSlotBytes));
  assign dring_ok = ((regs.dring_size & (regs.dring_size - 1'b1)) == '0)
                  && (regs.dring_size >= MinDringSize);
  assign desc_ok = ((regs.desc_count & (regs.desc_count - 1'b1)) == '0)
                 && (regs.desc_count >= MinDescCount) && (regs.desc_count <= MaxDescCount);

  // Both sizes are multiples of 4 KB and a packet is at most SLOT_BYTES - 976 bytes, so a data
  // ring of SLOT_BYTES is the smallest that holds every packet of the job.
  assign ring_short = regs.dring_size < regs.slot_bytes;
  assign others_ok = bands_ok && (regs.mode <= ModeFixedQuality) && !lossless97 && slot_ok
                   && dring_ok && desc_ok && (regs.stripes != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_ok_q <= 1'b0;
      lossless97_q <= 1'b0;
      ring_short_q <= 1'b0;
    end else begin
      regs_ok_q <= others_ok && !ring_short;
      lossless97_q <= lossless97;
      ring_short_q <= others_ok && ring_short;
    end
  end

  // start and abort
  logic aborting_q;
  logic [DrainWidth-1:0] drain_q;
  logic drained;
  logic clear;
  logic start_accept;
  logic start_refuse;
  logic abort_q;
  logic job_start_q;
  stripe_rec_t context_q;
  logic [StripeNumWidth-1:0] stripes_q;
  logic [JobCountWidth-1:0] jobs_q;
  logic refused_q;
  logic job_error_q;
  weight_table_t weights_q;
  logic weighted_q;

  assign start_accept = start_write && !abort_write && !aborting_q && regs_ok_q && ingest_idle_i
                      && dwt_idle_i;
  assign start_refuse = start_write && !start_accept;
  assign drained = aborting_q && (drain_q == DrainWidth'(DrainClocks)) && ingest_idle_i
                 && dwt_idle_i && pipeline_idle_i && packetizer_idle_i;
  assign clear = drained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
      drain_q <= '0;
      abort_q <= 1'b0;
      job_start_q <= 1'b0;
      context_q <= '0;
      stripes_q <= '0;
      refused_q <= 1'b0;
      job_error_q <= 1'b0;
      weights_q <= '0;
      weighted_q <= 1'b0;
    end else begin
      abort_q <= abort_write;
      job_start_q <= start_accept;
      if (abort_write) begin
        aborting_q <= 1'b1;
        drain_q <= '0;
      end else if (drained) begin
        aborting_q <= 1'b0;
      end else if (aborting_q && drain_q != DrainWidth'(DrainClocks)) begin
        drain_q <= drain_q + 1'b1;
      end
      if (start_accept) begin
        context_q <= '0;
        context_q.valid <= 1'b1;
        context_q.job <= regs.job_id;
        context_q.bands <= regs.bands;
        context_q.filter <= filter_e'(regs.filter);
        context_q.mode <= mode_e'(regs.mode);
        context_q.budget <= regs.budget;
        context_q.quality_plane <= regs.quality_plane;
        context_q.cube_cap <= regs.cube_cap;
        context_q.badpix <= regs.badpix;
        context_q.layout <= '{
            coef_base: regs.coef_base,
            stream_base: regs.stream_base,
            slot_bytes: regs.slot_bytes
        };
        stripes_q <= regs.stripes;
        weights_q <= regs.weights;
        weighted_q <= regs.weights != '0;
        refused_q <= 1'b0;
        job_error_q <= 1'b0;
      end else if (start_refuse) begin
        refused_q <= 1'b1;
      end
      if (desc_error_i) begin
        job_error_q <= 1'b1;
      end
    end
  end

  // priority caps of the job
  logic caps_busy;
  logic caps_done;
  weight_caps_t caps;

  // started from the job context a clock after START, off the APB decode path
  lmj_ctrl_weight_caps u_weight_caps (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear),
      .start_i(job_start_q),
      .table_i(weights_q),
      .bands_i(context_q.bands),
      .cap_i  (context_q.cube_cap),
      .busy_o (caps_busy),
      .done_o (caps_done),
      .caps_o (caps)
  );

  // records, tags, buffers and areas
  logic area_take;
  logic area_take_id;
  logic [1:0] area_busy;
  logic ready_valid;
  tag_t ready_tag;
  logic ready_pop;
  logic dropped_free;
  logic job_end_untagged;
  logic [1:0] last_drop_ends;
  logic records_busy;
  stripe_rec_t [Slots-1:0] records;
  logic [Slots-1:0] weighted;
  logic [Slots-1:0] caps_missing;
  tag_t weight_tag;
  logic [CubeWidth-1:0] weight_cube;
  weight_t weight;
  tag_event_t drop_tagged;
  tag_event_t stripe_end;
  tag_event_t [EccUnits-1:0] ecc_error;

  assign drop_tagged = '{valid: drop_valid_i && drop_tagged_i, tag: drop_tag_i};
  assign stripe_end  = '{valid: publish_i && publish_stripe_end_i, tag: publish_tag_i};

  // memory errors of every unit
  logic [EccUnits-1:0] ecc_single;
  logic [EccUnits-1:0] ecc_double;
  logic ecc_log;
  tag_t ecc_log_tag;
  logic ecc_log_tagged;

  always_comb begin
    ecc_log = 1'b0;
    ecc_log_tag = '0;
    ecc_log_tagged = 1'b0;
    for (int unsigned unit = 0; unit < EccUnits; unit++) begin
      ecc_single[unit] = ecc_i[unit].single;
      ecc_double[unit] = ecc_i[unit].double;
      ecc_error[unit]  = '{valid: ecc_i[unit].has_tag, tag: ecc_i[unit].tag};
    end

    // the lowest unit with an error names the logged stripe
    for (int unit = EccUnits - 1; unit >= 0; unit--) begin
      if (ecc_i[unit].double || ecc_i[unit].has_tag) begin
        ecc_log = 1'b1;
        ecc_log_tag = ecc_i[unit].tag;
        ecc_log_tagged = ecc_i[unit].has_tag;
      end
    end
  end

  lmj_ctrl_records #(
      .Cfg(Cfg)
  ) u_records (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (clear),
      .aborting_i         (aborting_q || abort_write),
      .job_start_i        (start_accept),
      .grant_enable_i     (!aborting_q && !abort_write),
      .grant_valid_o      (stripe_grant_o),
      .grant_tag_o        (stripe_grant_tag_o),
      .grant_buffer_o     (stripe_grant_buffer_o),
      .take_i             (stripe_take_i),
      .rec_write_i        (rec_write_i),
      .rec_tag_i          (rec_tag_i),
      .rec_i              (rec_i),
      .weights_i          (weights_q),
      .weighted_i         (weighted_q),
      .caps_i             (caps),
      .caps_start_i       (job_start_q),
      .caps_done_i        (caps_done),
      .flag_valid_i       (flag_valid_i),
      .flag_tag_i         (flag_tag_i),
      .flag_set_i         (flag_set_i),
      .fill_segments_i    (fill_segments_i),
      .fill_columns_i     (fill_columns_i),
      .coef_done_i        (coef_done_i),
      .loader_error_i     (loader_error_i),
      .ecc_error_i        (ecc_error),
      .drop_i             (drop_tagged),
      .untagged_last_i    (job_end_untagged),
      .buffer_release_i   (buffer_release_i),
      .buffer_release_id_i(buffer_release_id_i),
      .stripe_end_i       (stripe_end),
      .area_take_i        (area_take),
      .area_take_id_i     (area_take_id),
      .records_o          (records),
      .area_busy_o        (area_busy),
      .ready_valid_o      (ready_valid),
      .ready_tag_o        (ready_tag),
      .ready_pop_i        (ready_pop),
      .dropped_free_o     (dropped_free),
      .last_drop_ends_o   (last_drop_ends),
      .weighted_o         (weighted),
      .caps_missing_o     (caps_missing),
      .weight_tag_i       (weight_tag),
      .weight_cube_i      (weight_cube),
      .weight_o           (weight),
      .query_i            (weight_query_i),
      .query_weight_o     (weight_o),
      .busy_o             (records_busy)
  );

  // cube dispatch
  logic dispatch_idle;

  lmj_ctrl_dispatch #(
      .Cfg(Cfg)
  ) u_dispatch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear || aborting_q),
      .ready_valid_i (ready_valid),
      .ready_tag_i   (ready_tag),
      .ready_pop_o   (ready_pop),
      .records_i     (records),
      .weighted_i    (weighted),
      .weight_tag_o  (weight_tag),
      .weight_cube_o (weight_cube),
      .weight_i      (weight),
      .area_busy_i   (area_busy),
      .area_take_o   (area_take),
      .area_take_id_o(area_take_id),
      .order_valid_o (order_valid_o),
      .order_ready_i (order_ready_i),
      .order_tag_o   (order_tag_o),
      .lane_free_i   (lane_free_i),
      .job_valid_o   (job_valid_o),
      .job_ready_i   (job_ready_i),
      .job_o         (job_o),
      .idle_o        (dispatch_idle)
  );

  // Jobs in flight. A job ends at its last packet, with a descriptor error, or once its last
  // stripe is dropped and every packet of its other stripes is published. Several jobs can end
  // in one clock, so the ends are counted, never more than the jobs in flight.
  logic job_end;
  logic job_end_error;
  logic job_end_published;
  logic [JobCountWidth-1:0] job_ends;
  logic [JobCountWidth-1:0] job_ends_taken;

  assign job_end_published = publish_i && publish_job_end_i;
  assign job_end_untagged = drop_valid_i && !drop_tagged_i && drop_last_i;
  assign job_end = job_end_published || (last_drop_ends != '0);
  assign job_end_error = desc_error_i;
  assign job_ends = JobCountWidth'(job_end_published) + JobCountWidth'(last_drop_ends)
                  + JobCountWidth'(job_end_error);
  assign job_ends_taken = (job_ends > jobs_q) ? jobs_q : job_ends;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else if (abort_write) begin
      jobs_q <= '0;
    end else begin
      jobs_q <= jobs_q + JobCountWidth'(start_accept) - job_ends_taken;
    end
  end

  // interrupt causes
  always_comb begin
    irq_set = '0;
    irq_set[IrqPublished] = publish_i;
    irq_set[IrqJobDone] = job_end || drained;
    irq_set[IrqJobError] = desc_error_i;
    irq_set[IrqDropped] = drop_valid_i;
    irq_set[IrqEcc] = ecc_log;
    irq_set[IrqRefused] = start_refuse;
  end

  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status & regs.irq_enable);
    end
  end

  // lpddr errors are logged when the unit that issued the burst finishes its cube or stripe,
  // because only then is the stripe known
  logic lpddr_log;
  logic lpddr_report;
  tag_t lpddr_log_tag;

  // A cube's load error also stands for staging and leaf memory errors, which are logged as
  // reason 8, so a report is logged as an lpddr error only after an error response.
  logic lpddr_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lpddr_owed_q <= 1'b0;
    end else begin
      lpddr_owed_q <= (lpddr_owed_q && !lpddr_log) || lpddr_read_error_i || lpddr_write_error_i;
    end
  end

  assign lpddr_log = lpddr_report && lpddr_owed_q;

  always_comb begin
    lpddr_report = 1'b1;
    lpddr_log_tag = '0;
    if (coef_done_i.valid && coef_done_i.lpddr_error) begin
      lpddr_log_tag = coef_done_i.tag;
    end else if (loader_error_i.valid) begin
      lpddr_log_tag = loader_error_i.tag;
    end else if (stream_error_i.valid) begin
      lpddr_log_tag = stream_error_i.tag;
    end else if (read_error_i.valid) begin
      lpddr_log_tag = read_error_i.tag;
    end else begin
      lpddr_report = 1'b0;
    end
  end

  // error log, the highest reason wins within a clock
  error_log_t log_q;
  error_log_t log_d;
  logic log_write;

  always_comb begin
    log_write = 1'b1;
    log_d = '{job: context_q.job, stripe: '0, reason: ReasonNone};
    if (desc_error_i) begin
      log_d = '{
          job: records[desc_error_tag_i].job,
          stripe: records[desc_error_tag_i].stripe,
          reason: ReasonDescriptor
      };
    end else if (packet_error_i) begin
      log_d = '{
          job: records[packet_error_tag_i].job,
          stripe: records[packet_error_tag_i].stripe,
          reason: ReasonPacket
      };
    end else if (lpddr_log) begin
      log_d = '{
          job: records[lpddr_log_tag].job,
          stripe: records[lpddr_log_tag].stripe,
          reason: ReasonLpddr
      };
    end else if (ecc_log) begin
      log_d = '{
          job: ecc_log_tagged ? records[ecc_log_tag].job : '0,
          stripe: ecc_log_tagged ? records[ecc_log_tag].stripe : '0,
          reason: ReasonEcc
      };
    end else if (abort_write) begin
      log_d.reason = ReasonAborted;
    end else if (start_refuse) begin
      log_d.job = regs.job_id;
      log_d.reason = lossless97_q ? ReasonLossless97
                   : ring_short_q ? ReasonRingShort : ReasonRefused;
    end else if (ingest_log_valid_i && ingest_log_reason_i != IngestLogNone) begin
      log_d.stripe = ingest_log_stripe_i;
      log_d.reason = (ingest_log_reason_i == IngestLogOverflow) ? ReasonOverflow : ReasonNoBuffer;
    end else begin
      log_write = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q <= '0;
    end else if (log_write) begin
      log_q <= log_d;
    end
  end

  // statistics, saturating
  logic [Stats-1:0][CounterWidth-1:0] stat_step;
  logic [Stats-1:0][CounterWidth-1:0] stat_step_q;
  stats_t stats_q;
  logic [LengthWidth-1:0] dring_wr_q;

  always_comb begin
    stat_step = '0;
    stat_step[StatDiscarded] = CounterWidth'(sample_discarded_i);
    stat_step[StatFilled] = CounterWidth'(sample_filled_i);
    stat_step[StatDropped] = CounterWidth'(drop_valid_i);
    stat_step[StatPackets] = CounterWidth'(publish_i);
    stat_step[StatLpddrErrors] = CounterWidth'(lpddr_read_error_i)
                               + CounterWidth'(lpddr_write_error_i);
    stat_step[StatMassErrors] = CounterWidth'(packet_error_i) + CounterWidth'(desc_error_i);
    stat_step[StatBusErrors] = stat_step[StatLpddrErrors] + stat_step[StatMassErrors];
    stat_step[StatEccCorrected] = CounterWidth'($countones(ecc_single));
    stat_step[StatEccUncorrected] = CounterWidth'($countones(ecc_double));
    stat_step[StatSamples] = CounterWidth'(sample_taken_i);
    stat_step[StatBandLines] = CounterWidth'(band_line_taken_i);
    stat_step[StatStripes] = CounterWidth'(publish_i && publish_stripe_end_i);
    stat_step[StatCubes] = CounterWidth'($countones(cube_coded_i));
    stat_step[StatBytes] = CounterWidth'(dring_wr_i - dring_wr_q);
    stat_step[StatTruncated] = CounterWidth'(publish_i && publish_truncated_i);
    stat_step[StatOverlong] = CounterWidth'(publish_i && publish_overlong_i);
    stat_step[StatSaturated] = CounterWidth'(saturated_i);
    stat_step[StatReplaced] = CounterWidth'(sample_replaced_i);
  end

  // The steps are registered before the adders, because some come straight from the mass
  // memory response port and the add and saturation take most of a clock.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_q <= '0;
      stat_step_q <= '0;
      dring_wr_q <= '0;
    end else begin
      dring_wr_q <= dring_wr_i;
      stat_step_q <= stat_step;
      for (int unsigned stat = 0; stat < Stats; stat++) begin
        logic [CounterWidth:0] sum;
        sum = {1'b0, stats_q[stat]} + {1'b0, stat_step_q[stat]};
        stats_q[stat] <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
      end
    end
  end

  // status
  logic engine_idle;

  assign engine_idle = ingest_idle_i && dwt_idle_i && pipeline_idle_i && packetizer_idle_i
                     && !records_busy && dispatch_idle && !aborting_q;

  assign observed = '{
          status: '{
              job_error: job_error_q,
              refused: refused_q,
              engine_idle: engine_idle,
              ingest_idle: ingest_idle_i,
              job_active: jobs_q != '0
          },
          dring_wr: dring_wr_i,
          desc_prod: desc_prod_i,
          error_log: log_q,
          stats: stats_q
      };

  // outputs
  assign irq_o = irq_q;
  assign abort_o = abort_q;
  assign draining_o = aborting_q;
  assign job_start_o = job_start_q;
  assign job_rec_o = context_q;
  assign job_stripes_o = stripes_q;
  assign idle_timeout_o = regs.idle_timeout;
  assign records_o = records;
  assign dring_base_o = regs.dring_base;
  assign dring_size_o = regs.dring_size;
  assign dring_rd_o = regs.dring_rd;
  assign desc_base_o = regs.desc_base;
  assign desc_count_o = regs.desc_count;
  assign desc_cons_o = regs.desc_cons;

  logic unused_signals;
  assign unused_signals = ^{dropped_free, irq_status, caps_busy};

`ifndef SYNTHESIS
  assert_start_or_refuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_accept && start_refuse))
  else $error("start both accepted and refused");

  assert_no_grant_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborting_q |=> !stripe_grant_o)
  else $error("stripe granted during abort");

  assert_no_dispatch_in_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborting_q |=> !job_valid_o)
  else $error("cube dispatched during abort");

  // a stripe is dispatched only with its job's caps in its record
  assert_caps_before_dispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid_o |-> !caps_missing[order_tag_o])
  else $error("stripe dispatched before its priority caps");

  assert_job_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_q != '1)
  else $error("job count overflow");

  // a job ended by its dropped last stripe raises job done and leaves the count
  assert_last_drop_job_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_drop_ends != '0 |=> irq_status[IrqJobDone])
  else $error("job ended by a dropped last stripe without IRQ_STATUS bit 1");

  assert_last_drop_job_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_drop_ends != '0 && jobs_q != '0 && !abort_write && !start_accept
      |=> jobs_q < $past(jobs_q))
  else $error("job ended by a dropped last stripe still counted in flight");

  // a job whose last stripe is dropped ends at that drop, or later at a packet or a dropped
  // stripe's coefficient end
  assert_last_drop_end_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_drop_ends != '0 |-> job_end_untagged || stripe_end.valid || dropped_free)
  else $error("job ended by a dropped last stripe outside a drop, packet or coefficient end");

  // ingest names a tag only for a stripe that started with a grant and is not yet dropped
  assert_tagged_drop_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_valid_i && drop_tagged_i |-> records[drop_tag_i].valid
                                      && !records[drop_tag_i].flags.dropped)
  else $error("tagged drop names a free or already dropped record");
`endif

endmodule
