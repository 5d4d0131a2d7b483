module lmj_sequencer #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type job_t = lmj_pkg::cube_job_t,
    parameter type decision_t = lmj_pkg::decision_t
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     start_i,
    input  job_t                                                     job_i,
    input  logic      [                     lmj_pkg::PlaneWidth-1:0] top_planes_i,
    input  logic      [lmj_pkg::InitialSets*lmj_pkg::PlaneWidth-1:0] roots_i,
    input  logic                                                     stop_i,
    output logic                                                     dec_valid_o,
    input  logic                                                     dec_ready_i,
    output decision_t                                                dec_o,
    output logic                                                     leaf_req_o,
    output logic      [                  lmj_pkg::LeafAddrWidth-1:0] leaf_addr_o,
    input  logic      [                  lmj_pkg::LeafWordWidth-1:0] leaf_rdata_i,
    output logic                                                     octree_req_o,
    output logic      [                lmj_pkg::OctreeAddrWidth-1:0] octree_addr_o,
    input  logic      [                lmj_pkg::OctreeWordWidth-1:0] octree_rdata_i,
    output logic                                                     busy_o,
    output logic                                                     ecc_single_o,
    output logic                                                     ecc_double_o
);

  import lmj_seq_pkg::*;

  localparam int unsigned LspDepth = lmj_pkg::CubeCoefs;
  localparam int unsigned LspCountWidth = lmj_pkg::CoefAddrWidth + 1;
  localparam int unsigned OutputDepth = 2;
  localparam int unsigned LspWords = LspDepth / 2;
  localparam int unsigned LspEntryWidth = lmj_pkg::CoefAddrWidth;
  localparam int unsigned LspWordWidth = 2 * LspEntryWidth;

  logic busy_q;
  logic flush;
  plane_t top_planes_q;
  plane_t last_plane_q;

  logic fetch_idle;
  logic walker_idle;
  plane_t plane;

  logic queue_clear;
  logic queue_swap;
  logic init_write;
  logic [2:0] init_index;
  logic [Classes-1:0] queue_rd_req;
  logic [Classes-1:0] queue_more;
  coef_addr_t queue_rdata[Classes];
  logic [Classes-1:0] queue_wr_req;

  logic walker_queue_write;
  set_class_e walker_queue_class;
  coef_addr_t walker_queue_addr;
  logic walker_lsp_write;
  coef_addr_t walker_lsp_addr;

  logic lsp_rd_req;
  coef_addr_t lsp_rd_index;
  logic [lmj_pkg::CoefAddrWidth-1:0] lsp_rdata;
  logic [LspCountWidth-1:0] lsp_count_q;
  logic [LspEntryWidth-1:0] lsp_low_entry_q;
  logic lsp_rdata_upper_q;
  logic lsp_word_write;
  logic lsp_word_read;
  logic [LspEntryWidth-2:0] lsp_word_addr;
  logic [LspWordWidth-1:0] lsp_wdata;
  logic [LspWordWidth-1:0] lsp_rdata_word;
  logic lsp_ecc_single;
  logic lsp_ecc_double;
  logic [Classes-1:0] queue_ecc_single;
  logic [Classes-1:0] queue_ecc_double;

  logic fetch_leaf_req;
  leaf_addr_t fetch_leaf_addr;
  logic fetch_octree_req;
  octree_addr_t fetch_octree_addr;
  logic walker_leaf_req;
  leaf_addr_t walker_leaf_addr;
  logic walker_octree_req;
  octree_addr_t walker_octree_addr;

  logic item_valid;
  logic item_ready;
  item_t item;

  logic walker_dec_valid;
  logic walker_dec_ready;
  decision_t walker_dec;
  logic [$clog2(OutputDepth+1)-1:0] output_count;

  // cube control
  assign flush = busy_q && stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      top_planes_q <= '0;
      last_plane_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      top_planes_q <= top_planes_i;
      last_plane_q <= (job_i.mode == lmj_pkg::ModeFixedQuality) ? job_i.quality_plane : '0;
    end else if (flush) begin
      busy_q <= 1'b0;
    end else if (dec_valid_o && dec_ready_i && (dec_o.kind == lmj_pkg::DecCubeEnd)) begin
      busy_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;

  lmj_seq_fetch #(
      .Cfg(Cfg)
  ) u_fetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .start_i       (start_i),
      .top_planes_i  (top_planes_q),
      .last_plane_i  (last_plane_q),
      .plane_o       (plane),
      .queue_clear_o (queue_clear),
      .queue_swap_o  (queue_swap),
      .init_write_o  (init_write),
      .init_index_o  (init_index),
      .queue_rd_req_o(queue_rd_req),
      .queue_rdata_i (queue_rdata),
      .queue_more_i  (queue_more),
      .lsp_rd_req_o  (lsp_rd_req),
      .lsp_rd_index_o(lsp_rd_index),
      .lsp_rdata_i   (lsp_rdata),
      .lsp_busy_i    (walker_lsp_write),
      .lsp_count_i   (lsp_count_q),
      .leaf_req_o    (fetch_leaf_req),
      .leaf_addr_o   (fetch_leaf_addr),
      .leaf_grant_i  (!walker_leaf_req),
      .leaf_rdata_i  (leaf_rdata_i),
      .octree_req_o  (fetch_octree_req),
      .octree_addr_o (fetch_octree_addr),
      .octree_grant_i(!walker_octree_req),
      .octree_rdata_i(octree_rdata_i),
      .item_valid_o  (item_valid),
      .item_ready_i  (item_ready),
      .item_o        (item),
      .walker_idle_i (walker_idle),
      .idle_o        (fetch_idle)
  );

  lmj_seq_walk #(
      .Cfg       (Cfg),
      .decision_t(decision_t)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .plane_i       (plane),
      .item_valid_i  (item_valid),
      .item_ready_o  (item_ready),
      .item_i        (item),
      .dec_valid_o   (walker_dec_valid),
      .dec_ready_i   (walker_dec_ready),
      .dec_o         (walker_dec),
      .leaf_req_o    (walker_leaf_req),
      .leaf_addr_o   (walker_leaf_addr),
      .leaf_rdata_i  (leaf_rdata_i),
      .octree_req_o  (walker_octree_req),
      .octree_addr_o (walker_octree_addr),
      .octree_rdata_i(octree_rdata_i),
      .queue_write_o (walker_queue_write),
      .queue_class_o (walker_queue_class),
      .queue_addr_o  (walker_queue_addr),
      .lsp_write_o   (walker_lsp_write),
      .lsp_addr_o    (walker_lsp_addr),
      .idle_o        (walker_idle)
  );

  // store reads, walker first
  assign leaf_req_o = walker_leaf_req || fetch_leaf_req;
  assign leaf_addr_o = walker_leaf_req ? walker_leaf_addr : fetch_leaf_addr;
  assign octree_req_o = walker_octree_req || fetch_octree_req;
  assign octree_addr_o = walker_octree_req ? walker_octree_addr : fetch_octree_addr;

  // set queues, initial subbands written before the first pass
  for (genvar set_class = 0; set_class < Classes; set_class++) begin : gen_queue
    localparam int unsigned Width = EntryWidth[set_class];
    localparam int unsigned Shift = EntryShift[set_class];
    localparam int unsigned Depth = QueueDepth[set_class];

    logic [Width-1:0] entry_rdata;
    logic [Width-1:0] entry_wdata;
    logic [Width-1:0] init_entry;
    logic init_here;
    logic [$clog2(Depth+1)-1:0] count;
    logic [$clog2(Depth+1)-1:0] next_count;

    // subbands 0 to 7 as sets of 32, 8 to 14 of 256 and 15 to 21 of 2048
    if (set_class == int'(Class32)) begin : gen_init32
      assign init_here  = init_write;
      assign init_entry = Width'(init_index);
    end else if (set_class > int'(Class32)) begin : gen_init_large
      assign init_here  = init_write && (init_index != 3'd7);
      assign init_entry = Width'(init_index) + Width'(1);
    end else begin : gen_init_none
      assign init_here  = 1'b0;
      assign init_entry = '0;
    end

    assign queue_wr_req[set_class] = init_here
                                  || (walker_queue_write
                                      && (walker_queue_class == set_class_e'(set_class)));
    assign entry_wdata = init_write ? init_entry : walker_queue_addr[lmj_pkg::CoefAddrWidth-1:Shift];

    lmj_seq_queue #(
        .EntryWidth(Width),
        .Depth     (Depth)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (queue_clear || flush),
        .swap_i      (queue_swap),
        .rd_req_i    (queue_rd_req[set_class]),
        .rdata_o     (entry_rdata),
        .rd_more_o   (queue_more[set_class]),
        .wr_req_i    (queue_wr_req[set_class] && !flush),
        .wdata_i     (entry_wdata),
        .count_o     (count),
        .next_count_o(next_count),
        .ecc_single_o(queue_ecc_single[set_class]),
        .ecc_double_o(queue_ecc_double[set_class])
    );

    assign queue_rdata[set_class] = coef_addr_t'(entry_rdata) << Shift;

    logic unused_counts;
    assign unused_counts = ^{count, next_count};
  end

  // list of significant pixels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsp_count_q <= '0;
    end else if (start_i) begin
      lsp_count_q <= '0;
    end else if (walker_lsp_write && !flush) begin
      lsp_count_q <= lsp_count_q + 1'b1;
    end
  end

  // Two entries a RAM word. An append writes the whole word with the entry
  // before it as the lower half, because the macros have no write mask. The
  // refinement reads in index order, so an odd read takes the upper half of
  // the word that the even read before it left in the RAM wrapper.
  always_ff @(posedge clk_i) begin
    if (walker_lsp_write && !flush && !lsp_count_q[0]) begin
      lsp_low_entry_q <= walker_lsp_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsp_rdata_upper_q <= 1'b0;
    end else if (lsp_rd_req) begin
      lsp_rdata_upper_q <= lsp_rd_index[0];
    end
  end

  assign lsp_word_write = walker_lsp_write && !flush;
  assign lsp_word_read = lsp_rd_req && !lsp_rd_index[0];
  assign lsp_word_addr = walker_lsp_write ? lsp_count_q[LspEntryWidth-1:1]
                                          : lsp_rd_index[LspEntryWidth-1:1];
  assign lsp_wdata = {walker_lsp_addr, lsp_count_q[0] ? lsp_low_entry_q : walker_lsp_addr};
  assign lsp_rdata = lsp_rdata_upper_q ? lsp_rdata_word[LspWordWidth-1:LspEntryWidth]
                                       : lsp_rdata_word[LspEntryWidth-1:0];

  lmj_ram_sp #(
      .Width(LspWordWidth),
      .Depth(LspWords)
  ) u_lsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (lsp_word_write || lsp_word_read),
      .we_i        (walker_lsp_write),
      .addr_i      (lsp_word_addr),
      .wdata_i     (lsp_wdata),
      .rdata_o     (lsp_rdata_word),
      .ecc_single_o(lsp_ecc_single),
      .ecc_double_o(lsp_ecc_double)
  );

  // decision output
  lmj_fifo #(
      .T    (decision_t),
      .Depth(OutputDepth)
  ) u_output_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .in_valid_i (walker_dec_valid),
      .in_ready_o (walker_dec_ready),
      .in_data_i  (walker_dec),
      .out_valid_o(dec_valid_o),
      .out_ready_i(dec_ready_i),
      .out_data_o (dec_o),
      .count_o    (output_count)
  );

  // memory errors
  logic ecc_single_q;
  logic ecc_double_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_single_q <= 1'b0;
      ecc_double_q <= 1'b0;
    end else begin
      ecc_single_q <= lsp_ecc_single || (|queue_ecc_single);
      ecc_double_q <= lsp_ecc_double || (|queue_ecc_double);
    end
  end

  assign ecc_single_o = ecc_single_q;
  assign ecc_double_o = ecc_double_q;

  logic unused_status;
  assign unused_status = ^{output_count, fetch_idle, roots_i, job_i};

`ifndef SYNTHESIS
  bit in_lsp[lmj_pkg::CubeCoefs];
  logic [LspCountWidth-1:0] significant_count;
  logic [lmj_pkg::PlaneWidth-1:0] roots_max;

  always_comb begin
    roots_max = '0;
    for (int unsigned subband = 0; subband < lmj_pkg::InitialSets; subband++) begin
      if (roots_i[subband*lmj_pkg::PlaneWidth+:lmj_pkg::PlaneWidth] > roots_max) begin
        roots_max = roots_i[subband*lmj_pkg::PlaneWidth+:lmj_pkg::PlaneWidth];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_lsp <= '{default: 1'b0};
      significant_count <= '0;
    end else if (start_i) begin
      in_lsp <= '{default: 1'b0};
      significant_count <= '0;
    end else begin
      if (walker_lsp_write && !flush) begin
        in_lsp[walker_lsp_addr] <= 1'b1;
      end
      if (dec_valid_o && dec_ready_i && dec_o.new_significant) begin
        significant_count <= significant_count + 1'b1;
      end
    end
  end

  assert_lsp_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
    walker_lsp_write |-> !in_lsp[walker_lsp_addr])
  else $error("pixel %0d entered the lsp twice", walker_lsp_addr);

  assert_lsp_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_valid_o && dec_ready_i && (dec_o.kind inside {lmj_pkg::DecPassEnd, lmj_pkg::DecCubeEnd})
    |-> lsp_count_q == significant_count)
  else
    $error("lsp holds %0d pixels but %0d were found significant", lsp_count_q, significant_count);

  // a stop withdraws the offered decision, which the coder no longer wants
  assert_dec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dec_valid_o && !dec_ready_i && !flush |=> dec_valid_o && $stable(
      dec_o
  ))
  else $error("decision changed while offered");

  assert_dec_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_o |-> busy_q)
  else $error("decision offered outside a cube");

  assert_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> !busy_q && fetch_idle && walker_idle)
  else $error("start while the sequencer is busy");

  assert_top_planes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> top_planes_i == roots_max)
  else $error("top plane count differs from the roots");

  assert_one_queue_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(init_write && walker_queue_write))
  else $error("initial entry written while the walker appends");
`endif

endmodule
