module lmj_seq_fetch #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter int unsigned EntryDepth = 4,
    parameter int unsigned ItemDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,
    input logic start_i,
    input lmj_seq_pkg::plane_t top_planes_i,
    input lmj_seq_pkg::plane_t last_plane_i,
    output lmj_seq_pkg::plane_t plane_o,
    output logic queue_clear_o,
    output logic queue_swap_o,
    output logic init_write_o,
    output logic [2:0] init_index_o,
    output logic [lmj_seq_pkg::Classes-1:0] queue_rd_req_o,
    input lmj_seq_pkg::coef_addr_t queue_rdata_i[lmj_seq_pkg::Classes],
    input logic [lmj_seq_pkg::Classes-1:0] queue_more_i,
    output logic lsp_rd_req_o,
    output lmj_seq_pkg::coef_addr_t lsp_rd_index_o,
    input lmj_seq_pkg::coef_addr_t lsp_rdata_i,
    input logic lsp_busy_i,
    input logic [lmj_pkg::CoefAddrWidth:0] lsp_count_i,
    output logic leaf_req_o,
    output lmj_seq_pkg::leaf_addr_t leaf_addr_o,
    input logic leaf_grant_i,
    input lmj_seq_pkg::leaf_word_t leaf_rdata_i,
    output logic octree_req_o,
    output lmj_seq_pkg::octree_addr_t octree_addr_o,
    input logic octree_grant_i,
    input lmj_seq_pkg::octree_word_t octree_rdata_i,
    output logic item_valid_o,
    input logic item_ready_i,
    output lmj_seq_pkg::item_t item_o,
    input logic walker_idle_i,
    output logic idle_o
);

  import lmj_seq_pkg::*;

  localparam int unsigned EntryCountWidth = $clog2(EntryDepth + 1);
  localparam int unsigned ItemCountWidth = $clog2(ItemDepth + 1);
  localparam int unsigned CreditWidth = ItemCountWidth + 2;
  localparam int unsigned LspCountWidth = lmj_pkg::CoefAddrWidth + 1;

  typedef enum logic [2:0] {
    StateIdle,
    StateInit,
    StatePlaneStart,
    StateSort,
    StateRefine,
    StateDrain,
    StateCubeEnd
  } state_e;

  state_e state_q;
  state_e state_d;
  plane_t plane_q;
  plane_t plane_d;
  logic [2:0] init_index_q;
  logic [2:0] init_index_d;
  logic [LspCountWidth-1:0] refine_count_q;
  logic [LspCountWidth-1:0] refine_count_d;
  logic [LspCountWidth-1:0] refine_index_q;
  logic [LspCountWidth-1:0] refine_index_d;

  // issue stage
  logic issue;
  item_kind_e issue_kind;
  logic can_issue;
  logic [CreditWidth-1:0] in_flight;

  logic p1_valid_q;
  item_kind_e p1_kind_q;
  set_class_e p1_class_q;
  entry_t p1_entry;

  logic entry_in_ready;
  logic entry_valid;
  logic entry_ready;
  entry_t entry_head;
  logic [EntryCountWidth-1:0] entry_count;

  logic head_needs_octree;
  logic head_needs_leaf;

  logic p3_valid_q;
  entry_t p3_entry_q;
  item_t p3_item;
  logic item_in_ready;
  logic [ItemCountWidth-1:0] item_count;

  logic [lmj_pkg::StoreWidth-1:0] pixel_word;
  logic refine_bit;
  logic [Classes-1:0] queue_select;
  set_class_e sort_class;
  coef_addr_t p1_queue_rdata;

  // Read the smallest class with entries left. The current lists are fixed
  // during a pass, which leaves every smaller class exhausted and lets the scan
  // change class without an idle clock.
  always_comb begin
    queue_select = '0;
    sort_class   = ClassPixel;
    for (int set_class = Classes - 1; set_class >= 0; set_class--) begin
      if (queue_more_i[set_class]) begin
        queue_select = Classes'(1) << set_class;
        sort_class   = set_class_e'(set_class);
      end
    end
  end

  always_comb begin
    p1_queue_rdata = '0;
    for (int unsigned set_class = 0; set_class < Classes; set_class++) begin
      if (p1_class_q == set_class_e'(set_class)) begin
        p1_queue_rdata = queue_rdata_i[set_class];
      end
    end
  end

  assign in_flight = CreditWidth'(p1_valid_q) + CreditWidth'(entry_count)
                   + CreditWidth'(p3_valid_q) + CreditWidth'(item_count);
  assign can_issue = (in_flight < CreditWidth'(ItemDepth))
                  && ((EntryCountWidth + 1)'(entry_count) + (EntryCountWidth + 1)'(p1_valid_q)
                      < (EntryCountWidth + 1)'(EntryDepth));

  // cube program
  always_comb begin
    state_d = state_q;
    plane_d = plane_q;
    init_index_d = init_index_q;
    refine_count_d = refine_count_q;
    refine_index_d = refine_index_q;
    issue = 1'b0;
    issue_kind = ItemSet;
    queue_rd_req_o = '0;
    queue_clear_o = 1'b0;
    queue_swap_o = 1'b0;
    init_write_o = 1'b0;
    lsp_rd_req_o = 1'b0;

    unique case (state_q)
      StateIdle: begin
        if (start_i) begin
          queue_clear_o = 1'b1;
          init_index_d = '0;
          state_d = StateInit;
        end
      end

      StateInit: begin
        init_write_o = 1'b1;
        init_index_d = init_index_q + 3'd1;
        if (init_index_q == 3'd7) begin
          if (top_planes_i == '0 || top_planes_i <= last_plane_i) begin
            state_d = StateCubeEnd;
          end else begin
            plane_d = top_planes_i - 1'b1;
            state_d = StatePlaneStart;
          end
        end
      end

      StatePlaneStart: begin
        queue_swap_o = 1'b1;
        refine_count_d = lsp_count_i;
        refine_index_d = '0;
        state_d = StateSort;
      end

      StateSort: begin
        if (can_issue) begin
          issue = 1'b1;
          if (queue_more_i != '0) begin
            queue_rd_req_o = queue_select;
          end else begin
            issue_kind = ItemPassEnd;
            state_d = StateRefine;
          end
        end
      end

      StateRefine: begin
        if (refine_index_q != refine_count_q) begin
          if (can_issue && !lsp_busy_i) begin
            issue = 1'b1;
            issue_kind = ItemRefine;
            lsp_rd_req_o = 1'b1;
            refine_index_d = refine_index_q + 1'b1;
          end
        end else if (can_issue) begin
          issue = 1'b1;
          issue_kind = ItemPassEnd;
          state_d = (plane_q == last_plane_i) ? StateCubeEnd : StateDrain;
        end
      end

      // the next sorting pass reads lists that the walker is still appending to
      StateDrain: begin
        if (!p1_valid_q && (entry_count == '0) && !p3_valid_q && (item_count == '0)
            && walker_idle_i) begin
          plane_d = plane_q - 1'b1;
          state_d = StatePlaneStart;
        end
      end

      StateCubeEnd: begin
        if (can_issue) begin
          issue = 1'b1;
          issue_kind = ItemCubeEnd;
          state_d = StateIdle;
        end
      end

      default: state_d = StateIdle;
    endcase

    // an abandoned cube issues nothing while the queues are cleared
    if (flush_i) begin
      issue = 1'b0;
      queue_rd_req_o = '0;
      queue_clear_o = 1'b0;
      queue_swap_o = 1'b0;
      init_write_o = 1'b0;
      lsp_rd_req_o = 1'b0;
    end
  end

  assign init_index_o = init_index_q;
  assign lsp_rd_index_o = coef_addr_t'(refine_index_q);
  assign plane_o = plane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      plane_q <= '0;
      init_index_q <= '0;
      refine_count_q <= '0;
      refine_index_q <= '0;
    end else if (flush_i) begin
      state_q <= StateIdle;
      plane_q <= '0;
      init_index_q <= '0;
      refine_count_q <= '0;
      refine_index_q <= '0;
    end else begin
      state_q <= state_d;
      plane_q <= plane_d;
      init_index_q <= init_index_d;
      refine_count_q <= refine_count_d;
      refine_index_q <= refine_index_d;
    end
  end

  // source read returns, entry widened to a coefficient address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_kind_q  <= ItemSet;
      p1_class_q <= ClassPixel;
    end else if (flush_i) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue;
      if (issue) begin
        p1_kind_q  <= issue_kind;
        p1_class_q <= sort_class;
      end
    end
  end

  always_comb begin
    p1_entry.kind = p1_kind_q;
    p1_entry.set_class = p1_class_q;
    unique case (p1_kind_q)
      ItemSet: begin
        p1_entry.addr = p1_queue_rdata;
      end
      ItemRefine: begin
        p1_entry.set_class = ClassPixel;
        p1_entry.addr = lsp_rdata_i;
      end
      default: p1_entry.addr = '0;
    endcase
  end

  lmj_fifo #(
      .T    (entry_t),
      .Depth(EntryDepth)
  ) u_entry_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (p1_valid_q),
      .in_ready_o (entry_in_ready),
      .in_data_i  (p1_entry),
      .out_valid_o(entry_valid),
      .out_ready_i(entry_ready),
      .out_data_o (entry_head),
      .count_o    (entry_count)
  );

  // word reads, after the walker's own
  assign head_needs_octree = (entry_head.kind == ItemSet) && (entry_head.set_class != ClassPixel)
                          && (entry_head.set_class != Class4);
  assign head_needs_leaf = (entry_head.kind == ItemRefine)
                        || ((entry_head.kind == ItemSet) && !head_needs_octree);

  assign octree_req_o = entry_valid && head_needs_octree;
  assign octree_addr_o = octree_addr(entry_head.set_class, entry_head.addr[13:5]);
  assign leaf_req_o = entry_valid && head_needs_leaf;
  assign leaf_addr_o = entry_head.addr[lmj_pkg::CoefAddrWidth-1:2];

  assign entry_ready = (head_needs_octree && octree_grant_i) || (head_needs_leaf && leaf_grant_i)
                    || (!head_needs_octree && !head_needs_leaf);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q <= 1'b0;
      p3_entry_q <= '0;
    end else if (flush_i) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= entry_valid && entry_ready;
      if (entry_valid && entry_ready) begin
        p3_entry_q <= entry_head;
      end
    end
  end

  // word reduced to the item
  assign pixel_word = leaf_rdata_i[p3_entry_q.addr[1:0]*lmj_pkg::StoreWidth+:lmj_pkg::StoreWidth];

  assign refine_bit = |(pixel_word[lmj_pkg::MagWidth-1:0] & (lmj_pkg::MagWidth'(1) << plane_q));

  always_comb begin
    p3_item.kind = p3_entry_q.kind;
    p3_item.set_class = p3_entry_q.set_class;
    p3_item.addr = p3_entry_q.addr;
    p3_item.mask = '0;
    p3_item.signs = '0;
    if (p3_entry_q.kind == ItemRefine) begin
      p3_item.mask[0] = refine_bit;
    end else if (p3_entry_q.kind == ItemSet) begin
      unique case (p3_entry_q.set_class)
        ClassPixel: begin
          p3_item.mask[0]  = magnitude_significant(pixel_word[lmj_pkg::MagWidth-1:0], plane_q);
          p3_item.signs[0] = pixel_word[lmj_pkg::MagWidth];
        end
        Class4: begin
          p3_item.mask  = leaf_mask(leaf_rdata_i, plane_q);
          p3_item.signs = leaf_signs(leaf_rdata_i);
        end
        default: p3_item.mask = octree_mask(octree_rdata_i, plane_q);
      endcase
    end
  end

  lmj_fifo #(
      .T    (item_t),
      .Depth(ItemDepth)
  ) u_item_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (p3_valid_q),
      .in_ready_o (item_in_ready),
      .in_data_i  (p3_item),
      .out_valid_o(item_valid_o),
      .out_ready_i(item_ready_i),
      .out_data_o (item_o),
      .count_o    (item_count)
  );

  assign idle_o = (state_q == StateIdle) && !p1_valid_q && (entry_count == '0) && !p3_valid_q
               && (item_count == '0);

  logic unused_cfg;
  assign unused_cfg = ^Cfg;

`ifndef SYNTHESIS
  assert_entry_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) p1_valid_q |-> entry_in_ready)
  else $error("entry fifo overrun");

  assert_item_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) p3_valid_q |-> item_in_ready)
  else $error("item fifo overrun");

  assert_scan_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    p1_valid_q && (p1_kind_q == ItemSet)
    |-> (queue_more_i & ((Classes'(1) << p1_class_q) - 1'b1)) == '0)
  else $error("queue scan returned to a smaller class");

  assert_one_queue_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(queue_rd_req_o))
  else $error("two queue reads at once");

  assert_lsp_read_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsp_rd_req_o |-> !lsp_busy_i)
  else $error("lsp read collides with an append");

  assert_refine_in_list :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsp_rd_req_o |-> refine_index_q < lsp_count_i)
  else $error("refinement read past the list");
`endif

endmodule
