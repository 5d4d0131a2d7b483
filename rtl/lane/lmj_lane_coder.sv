module lmj_lane_coder #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t,
    parameter type job_t = lmj_pkg::cube_job_t,
    parameter type decision_t = lmj_pkg::decision_t,
    parameter type done_t = lmj_pkg::cube_done_t,
    parameter type hull_t = lmj_pkg::hull_beat_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                start_i,
    input  logic                                abort_i,
    // verilator lint_off UNUSEDSIGNAL
    // the coefficient address and lane number are the loader's
    input  job_t                                job_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [lmj_pkg::PlaneWidth-1:0] top_planes_i,
    input  logic                                load_error_i,
    input  logic                                dec_valid_i,
    output logic                                dec_ready_o,
    input  decision_t                           dec_i,
    output logic                                stop_o,
    output axi_req_t                            axi_req_o,
    input  axi_rsp_t                            axi_rsp_i,
    output logic                                done_valid_o,
    input  logic                                done_ready_i,
    output done_t                               done_o,
    output logic                                hull_valid_o,
    input  logic                                hull_ready_i,
    output hull_t                               hull_o,
    output logic                                busy_o,
    output logic                                ecc_single_o,
    output logic                                ecc_double_o
);

  import lmj_ac_pkg::*;

  localparam int unsigned LengthWidth = lmj_pkg::LengthWidth;

  if ($bits(decision_t) != $bits(ac_decision_t)) begin : gen_decision_check
    $error("decision layout differs from the coder's view of it");
  end

  logic busy_q;
  logic coder_ready;
  lmj_pkg::tag_t tag_q;
  logic [lmj_pkg::CubeWidth-1:0] cube_q;
  lmj_pkg::weight_t weight_q;
  logic [lmj_pkg::PlaneWidth-1:0] top_planes_q;
  logic load_error_q;
  logic [LengthWidth-1:0] capacity;
  ac_decision_t decision;
  logic event_valid;
  ac_event_t coder_event;
  logic token_valid;
  logic token_ready;
  ac_token_t token;
  logic record_valid;
  logic record_ready;
  record_beat_t record;
  logic [LengthWidth-1:0] stream_bytes;
  logic slot_overflow;
  logic recorder_busy;
  hull_t recorder_hull;
  logic writer_busy;
  logic write_error;
  logic recorder_double;
  logic ecc_error_q;
  logic decision_valid_q;
  ac_decision_t decision_q;
  logic intake_open_q;
  logic load;
  logic handoff;

  // the stream area follows the hull record
  assign capacity = job_i.slot_bytes - RecordAreaBytes;
  assign decision = ac_decision_t'(dec_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      tag_q <= '0;
      cube_q <= '0;
      weight_q <= '0;
      top_planes_q <= '0;
      load_error_q <= 1'b0;
      ecc_error_q <= 1'b0;
    end else if (abort_i) begin
      busy_q <= 1'b0;
    end else if (start_i) begin
      ecc_error_q <= 1'b0;
      busy_q <= 1'b1;
      tag_q <= job_i.tag;
      cube_q <= job_i.cube;
      weight_q <= job_i.weight;
      top_planes_q <= top_planes_i;
      load_error_q <= load_error_i;
    end else begin
      // every point read of a cube ends before its done report
      if (recorder_double && busy_q) begin
        ecc_error_q <= 1'b1;
      end
      if (done_valid_o && done_ready_i) begin
        busy_q <= 1'b0;
      end
    end
  end

  // The hull copy can trail the done report when the allocator is slow. After an abort the
  // writer stays busy until every write it has issued is answered.
  assign busy_o = busy_q || recorder_busy || decision_valid_q || writer_busy;

  // decision register in front of the coder
  assign handoff = decision_valid_q && coder_ready;

  // A stopped coder drains the sequencer until the cube is reported. The register takes a new
  // decision in the clock that the coder takes the held one, and none after the cube end.
  assign dec_ready_o = busy_q && (stop_o || (intake_open_q && (!decision_valid_q || coder_ready)));
  assign load = dec_valid_i && dec_ready_o && !stop_o && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
      decision_q <= '0;
      intake_open_q <= 1'b0;
    end else if (abort_i) begin
      decision_valid_q <= 1'b0;
      intake_open_q <= 1'b0;
    end else if (start_i) begin
      decision_valid_q <= 1'b0;
      intake_open_q <= 1'b1;
    end else if (stop_o) begin
      decision_valid_q <= 1'b0;
    end else if (load) begin
      decision_valid_q <= 1'b1;
      decision_q <= decision;
      if (decision.kind == lmj_pkg::DecCubeEnd) begin
        intake_open_q <= 1'b0;
      end
    end else if (handoff) begin
      decision_valid_q <= 1'b0;
    end
  end

  lmj_ac_coder #(
      .Cfg       (Cfg),
      .decision_t(ac_decision_t),
      .token_t   (ac_token_t),
      .event_t   (ac_event_t)
  ) u_coder (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .abort_i      (abort_i),
      .mode_i       (job_i.mode),
      .cap_bytes_i  (job_i.cap_bytes),
      .capacity_i   (capacity),
      .dec_valid_i  (decision_valid_q),
      .dec_ready_o  (coder_ready),
      .dec_i        (decision_q),
      .stop_o       (stop_o),
      .event_valid_o(event_valid),
      .event_o      (coder_event),
      .token_valid_o(token_valid),
      .token_ready_i(token_ready),
      .token_o      (token)
  );

  lmj_pass_recorder #(
      .Cfg    (Cfg),
      .event_t(ac_event_t),
      .beat_t (record_beat_t),
      .point_t(hull_point_t),
      .hull_t (hull_t)
  ) u_recorder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .abort_i        (abort_i),
      .top_planes_i   (top_planes_i),
      .load_error_i   (load_error_i),
      .tag_i          (job_i.tag),
      .event_valid_i  (event_valid),
      .event_i        (coder_event),
      .record_valid_o (record_valid),
      .record_ready_i (record_ready),
      .record_o       (record),
      .hull_valid_o   (hull_valid_o),
      .hull_ready_i   (hull_ready_i),
      .hull_o         (recorder_hull),
      .stream_bytes_o (stream_bytes),
      .slot_overflow_o(slot_overflow),
      .busy_o         (recorder_busy),
      .ecc_single_o   (ecc_single_o),
      .ecc_double_o   (recorder_double)
  );

  assign ecc_double_o = recorder_double;

  // The priority joins the allocator's copy only. The lane starts no cube until the copy is
  // out, so the register still holds the priority of the cube that the record belongs to.
  always_comb begin
    hull_o = recorder_hull;
    hull_o.weight = weight_q;
  end

  lmj_stream_writer #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .token_t  (ac_token_t),
      .beat_t   (record_beat_t)
  ) u_writer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .abort_i       (abort_i),
      .slot_addr_i   (job_i.slot_addr),
      .capacity_i    (capacity),
      .token_valid_i (token_valid),
      .token_ready_o (token_ready),
      .token_i       (token),
      .record_valid_i(record_valid),
      .record_ready_o(record_ready),
      .record_i      (record),
      .axi_req_o     (axi_req_o),
      .axi_rsp_i     (axi_rsp_i),
      .done_valid_o  (done_valid_o),
      .done_ready_i  (done_ready_i),
      .write_error_o (write_error),
      .busy_o        (writer_busy)
  );

  always_comb begin
    done_o = '0;
    done_o.tag = tag_q;
    done_o.cube = cube_q;
    done_o.stream_bytes = stream_bytes;
    done_o.top_planes = top_planes_q;
    done_o.slot_overflow = slot_overflow;
    done_o.lpddr_error = load_error_q || write_error;
    done_o.ecc_error = ecc_error_q;
  end

`ifndef SYNTHESIS
  assert_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o && !abort_i)
  else $error("cube started while the coder was busy");

  assert_slot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> job_i.slot_bytes > LengthWidth'(RecordAreaBytes))
  else $error("slot has no stream area");

  assert_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> busy_q)
  else $error("done raised outside a cube");

  assert_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      done_o
  ))
  else $error("done report changed while stalled");

  assert_ecc_before_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !recorder_double)
  else $error("point read error after the done report was raised");

  assert_decision_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_ready_o |-> busy_q)
  else $error("coder took a decision outside a cube");

  // decision register
  assert_register_in_cube :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decision_valid_q |-> busy_q)
  else $error("decision held outside a cube");

  assert_register_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load |=> decision_valid_q && decision_q == $past(
      decision
  ))
  else $error("accepted decision not held");

  assert_register_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !decision_valid_q || handoff)
  else $error("decision accepted over a held one");

  assert_register_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    decision_valid_q && !coder_ready && !stop_o && !start_i |=> decision_valid_q && $stable(
      decision_q
  ))
  else $error("held decision changed before the coder took it");

  assert_register_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handoff && !load |=> !decision_valid_q)
  else $error("decision held after the coder took it");

  assert_register_stop_drops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_o || start_i |=> !decision_valid_q)
  else $error("decision held across a stop or a start");

  // abort
  logic aborted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (abort_i) begin
      aborted_q <= 1'b1;
    end else if (start_i) begin
      aborted_q <= 1'b0;
    end
  end

  assert_no_done_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i || aborted_q |-> !done_valid_o)
  else $error("done report of an aborted cube");

  assert_no_hull_after_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aborted_q && !recorder_busy |-> !hull_valid_o)
  else $error("hull beat of an aborted cube after the recorder went idle");

  assert_abort_stops :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i |=> !busy_q && !decision_valid_q && !dec_ready_o)
  else $error("coder still open after an abort");

  assert_register_after_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    decision_valid_q && decision_q.kind == lmj_pkg::DecCubeEnd |-> !intake_open_q)
  else $error("decision register open after the cube end");
`endif

endmodule
