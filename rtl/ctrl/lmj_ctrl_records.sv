module lmj_ctrl_records #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    localparam int unsigned Slots = Cfg.record_slots,
    localparam int unsigned Buffers = Cfg.coef_buffers
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               aborting_i,
    input  logic                               job_start_i,
    input  logic                               grant_enable_i,
    output logic                               grant_valid_o,
    output lmj_pkg::tag_t                      grant_tag_o,
    output logic                   [      1:0] grant_buffer_o,
    input  logic                               take_i,
    input  logic                               rec_write_i,
    input  lmj_pkg::tag_t                      rec_tag_i,
    input  lmj_pkg::stripe_rec_t               rec_i,
    input  lmj_pkg::weight_table_t             weights_i,
    input  logic                               weighted_i,
    input  lmj_pkg::weight_caps_t              caps_i,
    input  logic                               caps_start_i,
    input  logic                               caps_done_i,
    input  logic                               flag_valid_i,
    input  lmj_pkg::tag_t                      flag_tag_i,
    input  lmj_pkg::stripe_flags_t             flag_set_i,
    input  logic                   [     15:0] fill_segments_i,
    input  logic                   [     15:0] fill_columns_i,
    input  lmj_pkg::coef_done_t                coef_done_i,
    input  lmj_pkg::tag_event_t                loader_error_i,
    input  lmj_pkg::tag_event_t    [lmj_pkg::EccUnits-1:0] ecc_error_i,
    input  lmj_pkg::tag_event_t                drop_i,
    input  logic                               untagged_last_i,
    input  logic                               buffer_release_i,
    input  logic                   [      1:0] buffer_release_id_i,
    input  lmj_pkg::tag_event_t                stripe_end_i,
    input  logic                               area_take_i,
    input  logic                               area_take_id_i,
    output lmj_pkg::stripe_rec_t   [Slots-1:0] records_o,
    output logic                   [      1:0] area_busy_o,
    output logic                               ready_valid_o,
    output lmj_pkg::tag_t                      ready_tag_o,
    input  logic                               ready_pop_i,
    output logic                               dropped_free_o,
    output logic                   [      1:0] last_drop_ends_o,
    output logic                   [Slots-1:0] weighted_o,
    output logic                   [Slots-1:0] caps_missing_o,
    input  lmj_pkg::tag_t                      weight_tag_i,
    input  logic                   [lmj_pkg::CubeWidth-1:0] weight_cube_i,
    output lmj_pkg::weight_t                   weight_o,
    input  lmj_pkg::weight_query_t             query_i,
    output lmj_pkg::weight_t                   query_weight_o,
    output logic                               busy_o
);

  import lmj_pkg::*;

  localparam int unsigned ReadyCountWidth = $clog2(Slots + 1);
  localparam int unsigned Cubes = WeightRegs * 32 / WeightWidth;

  logic [Slots-1:0] tag_busy_q;
  logic [Buffers-1:0] buffer_busy_q;
  logic [1:0] area_busy_q;
  stripe_rec_t [Slots-1:0] records_q;

  // dropped stripes are released when the transform has passed them
  logic drop_done;
  stripe_rec_t done_record;

  assign done_record = records_q[coef_done_i.tag];
  assign drop_done = coef_done_i.valid
                   && (done_record.flags.dropped || (drop_i.valid && drop_i.tag == coef_done_i.tag));

  // Ingest's copy of the template may predate the caps, so the caps of every record come from
  // here. A record written before the caps unit finishes takes them when it does. A record
  // written with the caps start belongs to the new job, and a done in that clock is the old
  // job's.
  logic caps_ready_q;
  logic caps_ready;
  logic [Slots-1:0] caps_waiting_q;
  logic [Slots-1:0] caps_missing_q;
  stripe_rec_t written_record;

  assign caps_ready = (caps_ready_q || caps_done_i) && !caps_start_i;

  always_comb begin
    written_record = rec_i;
    written_record.weight_caps = caps_ready ? caps_i : '0;
  end

  // record table
  stripe_rec_t [Slots-1:0] records_d;
  logic [Slots-1:0] tag_free;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      records_d[slot] = records_q[slot];
      if (caps_done_i && caps_waiting_q[slot]) begin
        records_d[slot].weight_caps = caps_i;
      end
      if (rec_write_i && rec_tag_i == tag_t'(slot)) begin
        records_d[slot] = written_record;
      end
      if (flag_valid_i && flag_tag_i == tag_t'(slot)) begin
        records_d[slot].flags = records_d[slot].flags | flag_set_i;
        records_d[slot].fill_segments = records_d[slot].fill_segments | fill_segments_i;
        records_d[slot].fill_columns = records_d[slot].fill_columns | fill_columns_i;
      end
      if (coef_done_i.valid && coef_done_i.tag == tag_t'(slot)) begin
        records_d[slot].flags.lpddr_error = records_d[slot].flags.lpddr_error
                                          || coef_done_i.lpddr_error;
        records_d[slot].flags.saturated = records_d[slot].flags.saturated || coef_done_i.saturated;
      end
      if (loader_error_i.valid && loader_error_i.tag == tag_t'(slot)) begin
        records_d[slot].flags.lpddr_error = 1'b1;
      end
      for (int unsigned unit = 0; unit < EccUnits; unit++) begin
        if (ecc_error_i[unit].valid && ecc_error_i[unit].tag == tag_t'(slot)) begin
          records_d[slot].flags.ecc_error = 1'b1;
        end
      end
      if (drop_i.valid && drop_i.tag == tag_t'(slot)) begin
        records_d[slot].flags.dropped = 1'b1;
      end
      tag_free[slot] = (stripe_end_i.valid && stripe_end_i.tag == tag_t'(slot))
                     || (drop_done && coef_done_i.tag == tag_t'(slot));
      if (tag_free[slot]) begin
        records_d[slot].valid = 1'b0;
      end
    end
  end

  // tags, buffers and stream areas
  logic [Slots-1:0] tag_busy_d;
  logic [Buffers-1:0] buffer_busy_d;
  logic [1:0] area_busy_d;
  logic [Slots-1:0] tag_taken;
  logic [Buffers-1:0] buffer_taken;
  logic [Buffers-1:0] buffer_freed;

  always_comb begin
    tag_taken = '0;
    buffer_taken = '0;
    buffer_freed = '0;
    if (take_i && grant_valid_o) begin
      tag_taken[grant_tag_o] = 1'b1;
      buffer_taken[grant_buffer_o] = 1'b1;
    end
    if (buffer_release_i) begin
      buffer_freed[buffer_release_id_i] = 1'b1;
    end
    if (drop_done) begin
      buffer_freed[done_record.coef_buffer] = 1'b1;
    end
    tag_busy_d = (tag_busy_q & ~tag_free) | tag_taken;
    buffer_busy_d = (buffer_busy_q & ~buffer_freed) | buffer_taken;
    area_busy_d = area_busy_q;
    if (stripe_end_i.valid) begin
      area_busy_d[records_q[stripe_end_i.tag].stream_area] = 1'b0;
    end
    if (area_take_i) begin
      area_busy_d[area_take_id_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
      buffer_busy_q <= '0;
      area_busy_q <= '0;
      records_q <= '0;
    end else if (clear_i) begin
      tag_busy_q <= '0;
      buffer_busy_q <= '0;
      area_busy_q <= '0;
      records_q <= '0;
    end else begin
      tag_busy_q <= tag_busy_d;
      buffer_busy_q <= buffer_busy_d;
      area_busy_q <= area_busy_d;
      records_q <= records_d;
    end
  end

  // caps of the job, and the records still waiting for them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      caps_ready_q <= 1'b0;
      caps_waiting_q <= '0;
      caps_missing_q <= '0;
    end else if (clear_i) begin
      caps_ready_q <= caps_ready;
      caps_waiting_q <= '0;
      caps_missing_q <= '0;
    end else begin
      caps_ready_q <= caps_ready;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (rec_write_i && rec_tag_i == tag_t'(slot)) begin
          caps_waiting_q[slot] <= !caps_ready;
          caps_missing_q[slot] <= !caps_ready;
        end else begin
          caps_waiting_q[slot] <= caps_waiting_q[slot] && !caps_done_i && !caps_start_i;
          caps_missing_q[slot] <= caps_missing_q[slot] && !(caps_done_i && caps_waiting_q[slot]);
        end
      end
    end
  end

  // Priority bank, one copy of the job's table per record slot. Flops rather than a RAM, because
  // both read ports must answer in the next clock and the bank is only 4,096 bits.
  typedef logic [Cubes-1:0][WeightWidth-1:0] bank_row_t;

  bank_row_t [Slots-1:0] bank_q;
  logic [Slots-1:0] weighted_q;
  weight_t weight_q;
  weight_t query_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
      weighted_q <= '0;
    end else if (clear_i) begin
      bank_q <= '0;
      weighted_q <= '0;
    end else if (rec_write_i) begin
      bank_q[rec_tag_i] <= bank_row_t'(weights_i);
      weighted_q[rec_tag_i] <= weighted_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
      query_weight_q <= '0;
    end else begin
      weight_q <= bank_q[weight_tag_i][weight_cube_i];
      query_weight_q <= bank_q[query_i.tag][query_i.cube];
    end
  end

  // job end after a dropped last stripe
  logic [Slots-1:0] current_q;
  logic [Slots-1:0] blocking_q;
  logic [Slots-1:0] blocking_d;
  logic [Slots-1:0] mark;
  logic [Slots-1:0] job_end_slot;
  logic [Slots-1:0][Slots-1:0] waiting_q;
  logic [Slots-1:0][Slots-1:0] waiting_now;
  logic [Slots-1:0][Slots-1:0] waiting_d;
  logic last_drop_tagged;
  logic last_drop_alone;
  logic [2:0] last_drop_ends;
  logic [Slots-1:0] written;

  // A dropped last stripe keeps its job open until its coefficient end, because the record
  // holds a tag until then. Other dropped stripes have no packet left and do not hold it.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      blocking_q[slot] = records_q[slot].valid
                       && (!records_q[slot].flags.dropped || records_q[slot].last_stripe);
      blocking_d[slot] = records_d[slot].valid
                       && (!records_d[slot].flags.dropped || records_d[slot].last_stripe);
    end
  end

  // Ingest drops only stripes of the job it works on, so the records written since the latest
  // START are the job of every last drop. The job is never found by its JOB_ID, which two jobs
  // in flight can share.
  assign last_drop_tagged = drop_i.valid && records_q[drop_i.tag].last_stripe;

  always_comb begin
    mark = '0;
    if (!aborting_i && (last_drop_tagged || untagged_last_i)) begin
      mark = current_q & blocking_q;
      if (last_drop_tagged) begin
        mark[drop_i.tag] = blocking_q[drop_i.tag];
      end
    end
  end

  // Every record of a waiting job holds the set of its job's records still blocking, itself
  // included. The job ends in the clock that set empties, counted once by its lowest record.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      waiting_now[slot] = mark[slot] ? mark : waiting_q[slot];
      waiting_d[slot] = blocking_d[slot] ? (waiting_now[slot] & blocking_d) : '0;
      job_end_slot[slot] = !aborting_i && waiting_now[slot][slot]
                         && ((waiting_now[slot] & blocking_d) == '0)
                         && ((waiting_now[slot] & ((Slots'(1) << slot) - 1'b1)) == '0);
    end
  end

  always_comb begin
    written = '0;
    if (rec_write_i) begin
      written[rec_tag_i] = 1'b1;
    end
  end

  assign last_drop_alone = !aborting_i && untagged_last_i && (mark == '0);
  assign last_drop_ends  = 3'($countones(job_end_slot)) + 3'(last_drop_alone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      waiting_q <= '0;
    end else if (clear_i || aborting_i) begin
      current_q <= '0;
      waiting_q <= '0;
    end else begin
      current_q <= job_start_i ? '0 : ((current_q & ~tag_free) | written);
      waiting_q <= waiting_d;
    end
  end

  // next grant, lowest free tag and buffer
  logic grant_valid_q;
  tag_t grant_tag_q;
  logic [1:0] grant_buffer_q;
  logic tag_found;
  logic buffer_found;
  tag_t free_tag;
  logic [1:0] free_buffer;

  always_comb begin
    tag_found = 1'b0;
    free_tag  = '0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (!tag_found && !tag_busy_d[slot]) begin
        tag_found = 1'b1;
        free_tag  = tag_t'(slot);
      end
    end
    buffer_found = 1'b0;
    free_buffer  = '0;
    for (int unsigned buffer = 0; buffer < Buffers; buffer++) begin
      if (!buffer_found && !buffer_busy_d[buffer]) begin
        buffer_found = 1'b1;
        free_buffer  = 2'(buffer);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
      grant_tag_q <= '0;
      grant_buffer_q <= '0;
    end else begin
      grant_valid_q <= tag_found && buffer_found && grant_enable_i && !clear_i;
      grant_tag_q <= free_tag;
      grant_buffer_q <= free_buffer;
    end
  end

  // complete stripes in arrival order
  logic ready_push;
  logic ready_space;
  logic [ReadyCountWidth-1:0] ready_count;

  assign ready_push = coef_done_i.valid && !drop_done;

  lmj_fifo #(
      .T    (tag_t),
      .Depth(Slots)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (clear_i),
      .in_valid_i (ready_push),
      .in_ready_o (ready_space),
      .in_data_i  (coef_done_i.tag),
      .out_valid_o(ready_valid_o),
      .out_ready_i(ready_pop_i || clear_i),
      .out_data_o (ready_tag_o),
      .count_o    (ready_count)
  );

  assign grant_valid_o = grant_valid_q;
  assign grant_tag_o = grant_tag_q;
  assign grant_buffer_o = grant_buffer_q;
  // a record is visible in the clock it is written, ahead of its stripe's first beat
  always_comb begin
    records_o = records_q;
    if (rec_write_i) begin
      records_o[rec_tag_i] = written_record;
    end
  end
  assign area_busy_o = area_busy_q;
  assign dropped_free_o = drop_done;
  assign last_drop_ends_o = last_drop_ends[1:0];
  assign busy_o = (tag_busy_q != '0) || (ready_count != '0);
  assign weighted_o = weighted_q;
  assign caps_missing_o = caps_missing_q;
  assign weight_o = weight_q;
  assign query_weight_o = query_weight_q;

  logic unused_record;
  assign unused_record = ^done_record;

`ifndef SYNTHESIS
  assert_take_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> grant_valid_o)
  else $error("stripe taken without a grant");

  assert_write_taken_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_write_i |-> tag_busy_q[rec_tag_i])
  else $error("record written to a free tag");

  assert_done_busy_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coef_done_i.valid |-> tag_busy_q[coef_done_i.tag])
  else $error("coefficients done for a free tag");

  assert_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_push |-> ready_space)
  else $error("complete stripe queue overflow");

  assert_release_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buffer_release_i |-> buffer_busy_q[buffer_release_id_i])
  else $error("release of a free coefficient buffer");

  // a waiting job takes no further stripe, and its records share one set
  logic [Slots-1:0] waiting_member;
  logic waiting_sets_ok;

  always_comb begin
    waiting_sets_ok = 1'b1;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      waiting_member[slot] = waiting_q[slot] != '0;
      if (waiting_member[slot] && !waiting_q[slot][slot]) waiting_sets_ok = 1'b0;
      for (int unsigned other = 0; other < Slots; other++) begin
        if (waiting_q[slot][other] && waiting_q[other] != waiting_q[slot]) waiting_sets_ok = 1'b0;
      end
    end
  end

  assert_waiting_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_sets_ok)
  else $error("records of a waiting job disagree on its set");

  assert_waiting_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_member & ~blocking_q) == '0)
  else $error("a waiting job holds a free or dropped record");

  assert_no_stripe_after_last_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_write_i |-> (current_q & waiting_member) == '0)
  else $error("stripe recorded for a job whose last stripe was dropped");

  assert_mark_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mark & waiting_member) == '0)
  else $error("last stripe of a waiting job dropped again");

  assert_last_drop_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_drop_tagged && !aborting_i |-> current_q[drop_i.tag])
  else $error("last stripe dropped outside the job ingest works on");

  // a waiting job ends in the clock that frees the last of its records
  assert_end_at_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end_slot != '0 |-> tag_free != '0)
  else $error("waiting job ended without a record freed");

  assert_end_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_drop_ends <= 3'd3)
  else $error("more job ends in one clock than the count holds");

  assert_stripe_end_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stripe_end_i.valid |-> records_q[stripe_end_i.tag].valid
                           && !records_q[stripe_end_i.tag].flags.dropped)
  else $error("stripe end published for a free or dropped record");

  assert_area_free_on_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    area_take_i |-> !area_busy_q[area_take_id_i])
  else $error("stream area taken twice");
`endif

endmodule
