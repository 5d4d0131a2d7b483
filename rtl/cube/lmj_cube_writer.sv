module lmj_cube_writer
  import lmj_pkg::*;
  import lmj_cube_writer_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  abort_i,
    input  logic                                  draining_i,
    input  stripe_rec_t [   Cfg.record_slots-1:0] records_i,
    input  logic                                  pair_valid_i[3],
    output logic                                  pair_ready_o[3],
    input  dwt_pair_t                             pair_i      [3],
    output axi_req_t                              axi_req_o,
    input  axi_rsp_t                              axi_rsp_i,
    output coef_done_t                            done_o,
    output tag_event_t                            aborted_o,
    output logic                                  idle_o,
    output ecc_event_t                            ecc_o,
    output logic        [SaturatedCountWidth-1:0] saturated_o
);

  localparam int unsigned Levels = 3;
  localparam int unsigned Tags = Cfg.record_slots;
  localparam int unsigned MaxWrites = Cfg.lpddr_max_writes;
  localparam int unsigned WriteCountWidth = $clog2(MaxWrites + 1);
  localparam int unsigned IssueDepth = 2;
  localparam int unsigned DataDepth = 2;
  localparam int unsigned IssueCountWidth = $clog2(IssueDepth + 1);
  localparam int unsigned DataCountWidth = $clog2(DataDepth + 1);
  localparam int unsigned LocalIdWidth = AxiIdWidth - 2;
  localparam int unsigned LocalIds = 2 ** LocalIdWidth;
  localparam int unsigned SourceSlots = 2 ** SourceWidth;
  localparam int unsigned BeatSlots = 2 ** BeatCountWidth;

  // level gatherers
  logic [Levels-1:0] saturated_valid;
  tag_t saturated_tag[Levels];
  logic [1:0] saturated_count[Levels];
  logic [Levels-1:0] abort_valid;
  tag_t abort_tag[Levels];
  logic [Levels-1:0] level_idle;
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0] source_ready;
  logic [Sources-1:0] source_urgent;
  ecc_event_t [Sources-1:0] row_ecc;
  run_t source_run[SourceSlots];

  // issue queue and address channel
  logic [Sources-1:0] ranked_request;
  logic [Sources-1:0] grant;
  logic [SourceWidth-1:0] grant_index;
  logic issue_in_ready;
  issue_t issue_in;
  logic issue_valid;
  issue_t issue_head;
  logic issue_pop;
  logic [IssueCountWidth-1:0] issue_count;
  logic discard;
  logic aw_second_q;
  logic aw_held_q;
  logic head_dropped;
  logic head_writes;
  logic aw_allowed;
  logic aw_fire;
  logic aw_final;
  logic [AxiAddrWidth-1:0] second_addr;

  // write data channel
  logic data_in_ready;
  write_data_t data_in;
  logic data_valid;
  write_data_t data_head;
  logic [DataCountWidth-1:0] data_count;
  logic [BeatSlots*AxiDataWidth-1:0] w_window_data;
  logic [BeatSlots*AxiStrbWidth-1:0] w_window_strb;
  logic [BeatCountWidth-1:0] w_offset_q;
  logic [BeatCountWidth-1:0] w_beat;
  logic w_fire;
  logic w_last;

  // ids and responses
  logic [LocalIdWidth-1:0] aw_id_q;
  logic [WriteCountWidth-1:0] id_count[LocalIds];
  logic [LocalIds-1:0] id_push;
  logic [LocalIds-1:0] id_pop;
  logic [LocalIds-1:0] id_room;
  logic [LocalIds-1:0] id_valid;
  tag_t id_tag[LocalIds];
  logic [LocalIdWidth-1:0] b_id;
  logic unused_rsp;
  logic b_fire;
  tag_t b_tag;
  logic [WriteCountWidth-1:0] writes_in_flight;

  // stripe bookkeeping
  logic [WriteCountWidth-1:0] outstanding_q[Tags];
  logic [Sources-1:0] finished_q[Tags];
  logic [Tags-1:0] error_q;
  logic [Tags-1:0] saturated_q;
  logic [Tags-1:0] aborted_q;
  logic [Tags-1:0] complete;
  logic complete_any;
  tag_t complete_tag;

  for (genvar level = 0; level < Levels; level++) begin : gen_level
    run_t [1:0] level_run;

    lmj_cube_writer_gather #(
        .Cfg  (Cfg),
        .Level(level + 1)
    ) u_gather (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .abort_i          (abort_i),
        .draining_i       (draining_i),
        .records_i        (records_i),
        .pair_valid_i     (pair_valid_i[level]),
        .pair_ready_o     (pair_ready_o[level]),
        .pair_i           (pair_i[level]),
        .saturated_valid_o(saturated_valid[level]),
        .saturated_tag_o  (saturated_tag[level]),
        .saturated_count_o(saturated_count[level]),
        .abort_valid_o    (abort_valid[level]),
        .abort_tag_o      (abort_tag[level]),
        .out_valid_o      (source_valid[2*level+1:2*level]),
        .out_ready_i      (source_ready[2*level+1:2*level]),
        .out_o            (level_run),
        .urgent_o         (source_urgent[2*level+1:2*level]),
        .idle_o           (level_idle[level]),
        .ecc_o            (row_ecc[2*level+1:2*level])
    );

    assign source_run[2*level]   = level_run[0];
    assign source_run[2*level+1] = level_run[1];
  end

  // slots past the six collectors are never granted
  for (genvar slot = Sources; slot < SourceSlots; slot++) begin : gen_spare_slot
    assign source_run[slot] = '0;
  end

  // memory errors of the six row buffers
  lmj_ecc_merge #(
      .Count(Sources)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(row_ecc),
      .event_o (ecc_o)
  );

  // A collector about to stall its level goes first, then levels 1, 2 and 3 in that
  // order. Level 1 stalls the transform input at once, the deeper levels only once
  // their queue of LLL samples in the transform is full.
  always_comb begin
    ranked_request = source_valid;
    for (int level = Levels - 1; level >= 0; level--) begin
      if (source_valid[2*level+:2] != '0) begin
        ranked_request = source_valid & (Sources'(2'b11) << (2 * level));
      end
    end
    if ((source_valid & source_urgent) != '0) begin
      ranked_request = source_valid & source_urgent;
    end
  end

  // one run a clock from the six row collectors
  lmj_rr_arbiter #(
      .Count(Sources)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (ranked_request),
      .enable_i     (issue_in_ready && !discard),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign source_ready = grant;
  assign issue_in.run = source_run[grant_index];
  assign issue_in.source = grant_index;

  lmj_fifo #(
      .T    (issue_t),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (|grant),
      .in_ready_o (issue_in_ready),
      .in_data_i  (issue_in),
      .out_valid_o(issue_valid),
      .out_ready_i(issue_pop),
      .out_data_o (issue_head),
      .count_o    (issue_count)
  );

  // address channel, a second burst where the run crosses a page
  // Runs of an aborted stripe, and every run once the job aborts, are dropped
  // unread. An address raised in the clock before stays up until taken, because
  // AXI does not allow a valid address to be withdrawn.
  assign discard = abort_i || draining_i;
  assign head_dropped = aborted_q[issue_head.run.tag] || discard;
  assign head_writes = issue_head.run.write && (aw_held_q || !head_dropped);
  assign aw_allowed = (writes_in_flight < WriteCountWidth'(MaxWrites)) && data_in_ready;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign aw_final = aw_second_q || (issue_head.run.first_beats == issue_head.run.beats);
  assign issue_pop = issue_valid && (!head_writes || (aw_fire && aw_final));
  assign second_addr = issue_head.run.addr + {28'(issue_head.run.first_beats), 4'b0000};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_second_q <= 1'b0;
      aw_held_q   <= 1'b0;
    end else begin
      if (issue_pop) begin
        aw_second_q <= 1'b0;
      end else if (aw_fire) begin
        aw_second_q <= 1'b1;
      end
      aw_held_q <= axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
    end
  end

  // the beat count can name a fourth beat, which reads zeros
  assign w_window_data = (BeatSlots * AxiDataWidth)'(data_head.data);
  assign w_window_strb = (BeatSlots * AxiStrbWidth)'(data_head.strb);

  always_comb begin
    axi_req_o = '0;
    axi_req_o.aw.id = AxiIdWidth'(aw_id_q);
    axi_req_o.aw.addr = aw_second_q ? second_addr : issue_head.run.addr;
    axi_req_o.aw.len = aw_second_q
        ? AxiLenWidth'(issue_head.run.beats) - AxiLenWidth'(issue_head.run.first_beats) - 1'b1
        : AxiLenWidth'(issue_head.run.first_beats - 1'b1);
    axi_req_o.aw.size = AxiSize16;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw_valid = issue_valid && head_writes && aw_allowed;
    axi_req_o.w.data = w_window_data[w_beat*AxiDataWidth+:AxiDataWidth];
    axi_req_o.w.strb = w_window_strb[w_beat*AxiStrbWidth+:AxiStrbWidth];
    axi_req_o.w.last = w_last;
    axi_req_o.w_valid = data_valid;
    axi_req_o.b_ready = 1'b1;
    axi_req_o.ar_valid = 1'b0;
    axi_req_o.r_ready = 1'b1;
  end

  // The port takes write data without waiting for w_valid once it has granted the
  // address, so each burst's beats are queued in the clock its address is accepted.
  assign data_in.data = issue_head.run.data;
  assign data_in.strb = issue_head.run.strb;
  assign data_in.first_beat = aw_second_q ? issue_head.run.first_beats : '0;
  assign data_in.last_beat = (aw_final ? issue_head.run.beats : issue_head.run.first_beats) - 1'b1;

  lmj_fifo #(
      .T    (write_data_t),
      .Depth(DataDepth)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_fire),
      .in_ready_o (data_in_ready),
      .in_data_i  (data_in),
      .out_valid_o(data_valid),
      .out_ready_i(w_fire && w_last),
      .out_data_o (data_head),
      .count_o    (data_count)
  );

  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_beat = data_head.first_beat + w_offset_q;
  assign w_last = w_beat == data_head.last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_offset_q <= '0;
    end else if (w_fire) begin
      w_offset_q <= w_last ? '0 : w_offset_q + 1'b1;
    end
  end

  // ids in turn per burst, so each id's newest write is the oldest of the four
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_id_q <= '0;
    end else if (aw_fire) begin
      aw_id_q <= aw_id_q + 1'b1;
    end
  end

  // responses keep their order within an id only
  assign b_fire = axi_rsp_i.b_valid;
  assign b_id = axi_rsp_i.b.id[LocalIdWidth-1:0];
  assign unused_rsp = ^{
    axi_rsp_i.ar_ready,
    axi_rsp_i.r,
    axi_rsp_i.r_valid,
    axi_rsp_i.b.id[AxiIdWidth-1:LocalIdWidth]
  };

  for (genvar id = 0; id < LocalIds; id++) begin : gen_id
    assign id_push[id] = aw_fire && (aw_id_q == LocalIdWidth'(id));
    assign id_pop[id]  = b_fire && (b_id == LocalIdWidth'(id));

    lmj_fifo #(
        .T    (tag_t),
        .Depth(MaxWrites)
    ) u_tag_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (id_push[id]),
        .in_ready_o (id_room[id]),
        .in_data_i  (issue_head.run.tag),
        .out_valid_o(id_valid[id]),
        .out_ready_i(id_pop[id]),
        .out_data_o (id_tag[id]),
        .count_o    (id_count[id])
    );
  end

  assign b_tag = id_tag[b_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_in_flight <= '0;
    end else begin
      writes_in_flight <= writes_in_flight + WriteCountWidth'(aw_fire) - WriteCountWidth'(b_fire);
    end
  end

  // stripe completion
  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      complete[tag] = (&finished_q[tag]) && (outstanding_q[tag] == '0);
    end
    complete_any = |complete;
    complete_tag = '0;
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      if (complete[tag] && !(|(complete & ((Tags'(1) << tag) - 1'b1)))) begin
        complete_tag = tag_t'(tag);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        outstanding_q[tag] <= '0;
        finished_q[tag] <= '0;
      end
      error_q <= '0;
      saturated_q <= '0;
      aborted_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        outstanding_q[tag] <= outstanding_q[tag]
            + WriteCountWidth'(aw_fire && (issue_head.run.tag == tag_t'(tag)))
            - WriteCountWidth'(b_fire && (b_tag == tag_t'(tag)));
        if (b_fire && (b_tag == tag_t'(tag)) && (axi_rsp_i.b.resp != AxiRespOkay) && !discard) begin
          error_q[tag] <= 1'b1;
        end
        for (int unsigned level = 0; level < Levels; level++) begin
          if (saturated_valid[level] && (saturated_tag[level] == tag_t'(tag))) begin
            saturated_q[tag] <= 1'b1;
          end
          if (abort_valid[level] && (abort_tag[level] == tag_t'(tag))) begin
            aborted_q[tag] <= 1'b1;
          end
        end
      end
      if (issue_pop && issue_head.run.finish && !discard) begin
        finished_q[issue_head.run.tag][issue_head.source] <= 1'b1;
      end
      if (complete_any) begin
        finished_q[complete_tag] <= '0;
        error_q[complete_tag] <= 1'b0;
        saturated_q[complete_tag] <= 1'b0;
        aborted_q[complete_tag] <= 1'b0;
      end

      // a job abort forgets every stripe, and only the write counts run down
      if (abort_i) begin
        for (int unsigned tag = 0; tag < Tags; tag++) begin
          finished_q[tag] <= '0;
        end
        error_q <= '0;
        saturated_q <= '0;
        aborted_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= '0;
      aborted_o <= '0;
    end else begin
      done_o.valid <= complete_any && !aborted_q[complete_tag] && !discard;
      done_o.tag <= complete_tag;
      done_o.lpddr_error <= error_q[complete_tag];
      done_o.saturated <= saturated_q[complete_tag];
      aborted_o.valid <= complete_any && aborted_q[complete_tag] && !discard;
      aborted_o.tag <= complete_tag;
    end
  end

  // clipped coefficients, counted by control
  logic [SaturatedCountWidth-1:0] saturated_sum;
  logic [SaturatedCountWidth-1:0] clipped_q;

  always_comb begin
    saturated_sum = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      saturated_sum += SaturatedCountWidth'(saturated_count[level]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clipped_q <= '0;
    end else begin
      clipped_q <= saturated_sum;
    end
  end

  assign saturated_o = clipped_q;

  // A completion still on its way to done_o or aborted_o keeps the writer busy,
  // because control clears the stripe records once the pipeline reports idle.
  assign idle_o = (&level_idle) && (issue_count == '0) && (data_count == '0)
               && (writes_in_flight == '0) && !complete_any && !done_o.valid
               && !aborted_o.valid;

`ifndef SYNTHESIS
  assert_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("aw changed while stalled");

  assert_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("w changed while stalled");

  assert_page_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> (axi_req_o.aw.addr[11:0] + {axi_req_o.aw.len, 4'b0000}) < 13'h1000)
  else $error("write burst crosses a 4 KB page");

  assert_no_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !axi_req_o.ar_valid && axi_req_o.r_ready && axi_req_o.b_ready)
  else $error("writer raised a read");

  assert_tag_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> id_room[aw_id_q])
  else $error("write tag fifo overrun");

  assert_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> id_valid[b_id])
  else $error("write response on id %0d without a write", b_id);

  assert_id_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_req_o.aw_valid |-> axi_req_o.aw.id[AxiIdWidth-1:LocalIdWidth] == '0)
  else $error("write id uses the port's bits");

  // beats owed to accepted addresses, and the length of each burst in address order
  int unsigned beats_owed;
  int unsigned burst_lengths[$];
  int unsigned burst_beat;
  logic expected_last;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed <= 0;
      burst_lengths.delete();
      burst_beat <= 0;
    end else begin
      beats_owed <= beats_owed + (aw_fire ? 32'(axi_req_o.aw.len) + 1 : 0) - (w_fire ? 1 : 0);
      if (aw_fire) burst_lengths.push_back(32'(axi_req_o.aw.len) + 1);
      if (w_fire && burst_lengths.size() != 0) begin
        if (burst_beat + 1 == burst_lengths[0]) begin
          void'(burst_lengths.pop_front());
          burst_beat <= 0;
        end else begin
          burst_beat <= burst_beat + 1;
        end
      end
    end
  end

  always_comb begin
    expected_last = (burst_lengths.size() != 0) && (burst_beat + 1 == burst_lengths[0]);
  end

  assert_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_owed != 0 |-> axi_req_o.w_valid)
  else $error("no write data offered for an accepted burst");

  assert_data_after_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> beats_owed != 0)
  else $error("write data offered ahead of its address");

  assert_last_on_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire |-> axi_req_o.w.last == expected_last)
  else $error("write last does not match the burst length");

  int unsigned id_total;

  always_comb begin
    id_total = 0;
    for (int unsigned id = 0; id < LocalIds; id++) id_total += 32'(id_count[id]);
  end

  assert_flight_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(writes_in_flight) == id_total)
  else $error("writes in flight differ from the per-id counts");

  assert_write_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    writes_in_flight <= WriteCountWidth'(MaxWrites))
  else $error("more than %0d writes outstanding", MaxWrites);

  assert_no_address_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard && axi_req_o.aw_valid |-> $past(
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready
  ))
  else $error("write address raised after an abort");

  assert_no_event_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      discard
  ) |-> !done_o.valid && !aborted_o.valid)
  else $error("stripe event for a stripe dropped by an abort");

  assert_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |=> !done_o.valid
      || (done_o.tag != $past(
      done_o.tag
  )))
  else $error("done repeated for one stripe");
`endif

endmodule
