module lmj_cube_writer_gather
  import lmj_pkg::*;
  import lmj_cube_writer_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned Level = 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               abort_i,
    input  logic                               draining_i,
    input  stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  logic                               pair_valid_i,
    output logic                               pair_ready_o,
    input  dwt_pair_t                          pair_i,
    output logic                               saturated_valid_o,
    output tag_t                               saturated_tag_o,
    output logic        [                 1:0] saturated_count_o,
    output logic                               abort_valid_o,
    output tag_t                               abort_tag_o,
    output logic        [                 1:0] out_valid_o,
    input  logic        [                 1:0] out_ready_i,
    output run_t        [                 1:0] out_o,
    output logic        [                 1:0] urgent_o,
    output logic                               idle_o,
    output ecc_event_t  [                 1:0] ecc_o
);

  localparam int unsigned RowLow = 0;
  localparam int unsigned RowHigh = 1;

  logic pair_take;
  logic stage_full_q;
  row_item_t stage_q[2];
  row_item_t stage_in[2];
  logic low_saturated;
  logic high_saturated;
  store_coef_t low_store;
  store_coef_t high_store;
  logic [1:0] row_ready;
  logic [1:0] row_idle;
  logic stage_accept;
  logic discard;
  logic pair_kept;

  // sign-magnitude before the stage register
  assign low_store = sign_magnitude(pair_i.lo);
  assign high_store = sign_magnitude(pair_i.hi);
  assign low_saturated = over_range(pair_i.lo);
  assign high_saturated = over_range(pair_i.hi);

  always_comb begin
    stage_in[RowLow] = '0;
    stage_in[RowLow].coef_valid = pair_i.lo_valid && !pair_i.abort;
    stage_in[RowLow].coef = low_store;
    stage_in[RowLow].band = pair_i.band;
    stage_in[RowLow].pixel = pair_i.pixel;
    stage_in[RowLow].line = pair_i.lo_line;
    stage_in[RowLow].tag = pair_i.tag;
    stage_in[RowLow].finish = pair_i.last || pair_i.abort;
    stage_in[RowLow].drop = pair_i.abort;
    stage_in[RowHigh] = stage_in[RowLow];
    stage_in[RowHigh].coef_valid = pair_i.hi_valid && !pair_i.abort;
    stage_in[RowHigh].coef = high_store;
    stage_in[RowHigh].line = pair_i.hi_line;
  end

  // pairs that reach an abort or its drain are taken and dropped
  assign discard = abort_i || draining_i;

  // both rows take the pair in the same clock
  assign stage_accept = stage_full_q && (&row_ready) && !discard;
  assign pair_ready_o = !stage_full_q || stage_accept || discard;
  assign pair_take = pair_valid_i && pair_ready_o;
  assign pair_kept = pair_take && !discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_full_q <= 1'b0;
    end else if (discard) begin
      stage_full_q <= 1'b0;
    end else if (pair_ready_o) begin
      stage_full_q <= pair_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_kept) begin
      stage_q <= stage_in;
    end
  end

  // flag events leave at the input
  assign saturated_valid_o = pair_kept && !pair_i.abort
                          && ((pair_i.lo_valid && low_saturated)
                           || (pair_i.hi_valid && high_saturated));
  assign saturated_tag_o = pair_i.tag;
  assign saturated_count_o = (pair_kept && !pair_i.abort)
                           ? 2'(pair_i.lo_valid && low_saturated) + 2'(pair_i.hi_valid && high_saturated)
                           : 2'd0;
  assign abort_valid_o = pair_kept && pair_i.abort;
  assign abort_tag_o = pair_i.tag;

  for (genvar row = 0; row < 2; row++) begin : gen_row
    lmj_cube_writer_row #(
        .Cfg  (Cfg),
        .Level(Level),
        .Parts(row_parts(Level))
    ) u_row (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (abort_i),
        .records_i     (records_i),
        .item_present_i(stage_full_q),
        .item_i        (stage_q[row]),
        .item_ready_o  (row_ready[row]),
        .item_accept_i (stage_accept),
        .out_valid_o   (out_valid_o[row]),
        .out_ready_i   (out_ready_i[row]),
        .out_o         (out_o[row]),
        .urgent_o      (urgent_o[row]),
        .idle_o        (row_idle[row]),
        .ecc_o         (ecc_o[row])
    );
  end

  assign idle_o = !stage_full_q && (&row_idle);

`ifndef SYNTHESIS
  assert_pair_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_i && !pair_ready_o |=> pair_valid_i && $stable(
      pair_i
  ))
  else $error("level %0d pair changed while stalled", Level);

  assert_drain_takes_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draining_i |-> pair_ready_o)
  else $error("level %0d pair stalled during an abort drain", Level);

  assert_pair_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pair_valid_i))
  else $error("level %0d pair valid unknown", Level);

  assert_low_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_kept && pair_i.lo_valid && !pair_i.abort |-> !pair_i.lo_line[5-Level])
  else $error("level %0d low row carries a high line", Level);

  assert_high_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_kept && pair_i.hi_valid && !pair_i.abort |-> pair_i.hi_line[5-Level])
  else $error("level %0d high row carries a low line", Level);

  if (Level < 3) begin : gen_lll_check
    assert_no_lll :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pair_kept && pair_i.lo_valid && !pair_i.abort |->
        pair_i.band[4-Level] || pair_i.pixel[9-Level])
    else $error("level %0d LLL coefficient reached the cube writer", Level);
  end
`endif

endmodule
