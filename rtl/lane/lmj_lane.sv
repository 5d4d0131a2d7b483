module lmj_lane #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  abort_i,
    input  lmj_pkg::fill_req_t    fill_i,
    output lmj_pkg::fill_rsp_t    fill_rsp_o,
    input  logic                  loaded_valid_i,
    input  lmj_pkg::loaded_cube_t loaded_i,
    output axi_req_t              axi_req_o,
    input  axi_rsp_t              axi_rsp_i,
    output logic                  done_valid_o,
    input  logic                  done_ready_i,
    output lmj_pkg::cube_done_t   done_o,
    output logic                  hull_valid_o,
    input  logic                  hull_ready_i,
    output lmj_pkg::hull_beat_t   hull_o,
    output logic                  busy_o,
    output lmj_pkg::ecc_event_t   ecc_o
);

  logic pending;
  lmj_pkg::loaded_cube_t pending_cube;
  logic swap;
  logic start;
  logic waiting_q;
  lmj_pkg::loaded_cube_t waiting_cube_q;

  logic leaf_req;
  logic [lmj_pkg::LeafAddrWidth-1:0] leaf_addr;
  logic [lmj_pkg::LeafWordWidth-1:0] leaf_rdata;
  logic octree_req;
  logic [lmj_pkg::OctreeAddrWidth-1:0] octree_addr;
  logic [lmj_pkg::OctreeWordWidth-1:0] octree_rdata;

  logic sequencer_busy;
  logic sequencer_ecc_single;
  logic sequencer_ecc_double;
  logic store_active_single;
  logic store_active_double;
  logic store_idle_single;
  logic coder_busy;
  logic recorder_single;
  logic recorder_double;
  logic stop;
  logic sequencer_stop;
  logic dec_valid;
  logic dec_ready;
  lmj_pkg::decision_t dec;

  // swap once the sequencer lets go of the active buffer, start once the coder is free too
  assign swap  = pending && !sequencer_busy && !waiting_q && !abort_i;
  assign start = waiting_q && !sequencer_busy && !coder_busy && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      waiting_cube_q <= '0;
    end else if (abort_i) begin
      waiting_q <= 1'b0;
    end else if (swap) begin
      waiting_q <= 1'b1;
      waiting_cube_q <= pending_cube;
    end else if (start) begin
      waiting_q <= 1'b0;
    end
  end

  lmj_lane_store #(
      .Cfg(Cfg)
  ) u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .abort_i            (abort_i),
      .fill_i             (fill_i),
      .fill_rsp_o         (fill_rsp_o),
      .loaded_valid_i     (loaded_valid_i),
      .loaded_i           (loaded_i),
      .pending_o          (pending),
      .pending_cube_o     (pending_cube),
      .swap_i             (swap),
      .leaf_req_i         (leaf_req),
      .leaf_addr_i        (leaf_addr),
      .leaf_rdata_o       (leaf_rdata),
      .octree_req_i       (octree_req),
      .octree_addr_i      (octree_addr),
      .octree_rdata_o     (octree_rdata),
      .ecc_active_single_o(store_active_single),
      .ecc_active_double_o(store_active_double),
      .ecc_idle_single_o  (store_idle_single)
  );

  // an abort clears the sequencer as a stop does
  assign sequencer_stop = stop || abort_i;

  lmj_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .job_i         (waiting_cube_q.job),
      .top_planes_i  (waiting_cube_q.top_planes),
      .roots_i       (waiting_cube_q.roots),
      .stop_i        (sequencer_stop),
      .dec_valid_o   (dec_valid),
      .dec_ready_i   (dec_ready),
      .dec_o         (dec),
      .leaf_req_o    (leaf_req),
      .leaf_addr_o   (leaf_addr),
      .leaf_rdata_i  (leaf_rdata),
      .octree_req_o  (octree_req),
      .octree_addr_o (octree_addr),
      .octree_rdata_i(octree_rdata),
      .busy_o        (sequencer_busy),
      .ecc_single_o  (sequencer_ecc_single),
      .ecc_double_o  (sequencer_ecc_double)
  );

  lmj_lane_coder #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_coder (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .abort_i     (abort_i),
      .job_i       (waiting_cube_q.job),
      .top_planes_i(waiting_cube_q.top_planes),
      .load_error_i(waiting_cube_q.lpddr_error),
      .dec_valid_i (dec_valid),
      .dec_ready_o (dec_ready),
      .dec_i       (dec),
      .stop_o      (stop),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .done_o      (done_o),
      .hull_valid_o(hull_valid_o),
      .hull_ready_i(hull_ready_i),
      .hull_o      (hull_o),
      .busy_o      (coder_busy),
      .ecc_single_o(recorder_single),
      .ecc_double_o(recorder_double)
  );

  assign busy_o = sequencer_busy || coder_busy || waiting_q || pending;

  // memory errors, tagged with the cube being coded
  lmj_pkg::tag_t coding_tag_q;
  lmj_pkg::ecc_event_t ecc_q;
  logic coding_single;
  logic coding_double;

  // The recorder keeps the lane busy until its record is out, so its reads still carry the tag of
  // the cube being coded. An uncorrectable read of the buffer being loaded goes back to the loader,
  // which logs it with the tag of the cube it sweeps.
  assign coding_single = store_active_single || sequencer_ecc_single || recorder_single;
  assign coding_double = store_active_double || sequencer_ecc_double || recorder_double;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coding_tag_q <= '0;
      ecc_q <= '0;
    end else begin
      if (start) begin
        coding_tag_q <= waiting_cube_q.job.tag;
      end
      ecc_q <= '{
          single: coding_single || store_idle_single,
          double: coding_double,
          has_tag: coding_double,
          tag: coding_tag_q
      };
    end
  end

  assign ecc_o = ecc_q;

`ifndef SYNTHESIS
  assert_start_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !coder_busy && !sequencer_busy)
  else $error("cube started on a busy lane");

  assert_decision_in_cube :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid && dec_ready |-> coder_busy)
  else $error("coder took a decision outside a cube");

  // a store read is tagged three clocks later, so no cube may start in between
  assert_read_tag_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    leaf_req || octree_req |-> !start ##1 !start ##1 !start)
  else $error("cube started before a store read was checked");

  // abort
  assert_abort_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_i |=> !sequencer_busy && !waiting_q && !pending && !dec_valid)
  else $error("cube kept after an abort");

  assert_abort_no_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !done_valid_o)
  else $error("done report in the abort clock");

  assert_swap_sequencer_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap |-> !sequencer_busy && !start)
  else $error("buffers swapped under the sequencer");
`endif

endmodule
