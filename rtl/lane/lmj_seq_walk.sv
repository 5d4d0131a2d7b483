module lmj_seq_walk #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type decision_t = lmj_pkg::decision_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  lmj_seq_pkg::plane_t       plane_i,
    input  logic                      item_valid_i,
    output logic                      item_ready_o,
    input  lmj_seq_pkg::item_t        item_i,
    output logic                      dec_valid_o,
    input  logic                      dec_ready_i,
    output decision_t                 dec_o,
    output logic                      leaf_req_o,
    output lmj_seq_pkg::leaf_addr_t   leaf_addr_o,
    input  lmj_seq_pkg::leaf_word_t   leaf_rdata_i,
    output logic                      octree_req_o,
    output lmj_seq_pkg::octree_addr_t octree_addr_o,
    input  lmj_seq_pkg::octree_word_t octree_rdata_i,
    output logic                      queue_write_o,
    output lmj_seq_pkg::set_class_e   queue_class_o,
    output lmj_seq_pkg::coef_addr_t   queue_addr_o,
    output logic                      lsp_write_o,
    output lmj_seq_pkg::coef_addr_t   lsp_addr_o,
    output logic                      idle_o
);

  import lmj_seq_pkg::*;

  localparam int unsigned FrameIndexWidth = $clog2(FrameCount);

  typedef logic [FrameIndexWidth-1:0] frame_index_t;

  // one frame per set class being coded, 0 for sets of 4 up to 3 for 2048
  typedef struct packed {
    logic valid;
    logic group;
    logic [2:0] index;
    logic [1:0] count;
    coef_addr_t addr;
    child_mask_t mask;
    child_mask_t todo;
  } frame_t;

  // read-ahead of the next significant child set of a frame; frame 0 has
  // pixels for children and keeps its buffer empty
  typedef struct packed {
    logic valid;
    logic busy;
    child_mask_t pending;
    child_mask_t mask;
    sign_mask_t signs;
  } child_buffer_t;

  frame_t frame_q[FrameCount];
  frame_t frame_d[FrameCount];
  sign_mask_t frame_signs_q;
  sign_mask_t frame_signs_d;
  child_buffer_t buffer_q[FrameCount];
  child_buffer_t buffer_d[FrameCount];

  logic sign_pending_q;
  logic sign_pending_d;
  coef_addr_t sign_addr_q;
  logic sign_value_q;

  logic queue_write_q;
  set_class_e queue_class_q;
  coef_addr_t queue_addr_q;
  logic lsp_write_q;
  coef_addr_t lsp_addr_q;
  logic queue_write_d;
  set_class_e queue_class_d;
  coef_addr_t queue_addr_d;
  logic lsp_write_d;
  coef_addr_t lsp_addr_d;

  logic leaf_resp_q;
  logic octree_resp_q;
  frame_index_t octree_resp_frame_q;

  logic any_frame;
  frame_index_t top;
  logic step_valid;
  logic fire;
  decision_t dec;

  // group step operands
  logic group_step;
  logic push;
  frame_index_t view_frame;
  coef_addr_t view_addr;
  child_mask_t view_mask;
  sign_mask_t view_signs;
  logic [2:0] view_index;
  logic [1:0] view_count;
  logic view_sig;
  logic [2:0] view_last;
  logic [1:0] count_next;
  logic to_children;
  logic [2:0] todo_index;

  // child fetch
  logic fetch_leaf;
  logic fetch_octree;
  frame_index_t fetch_octree_frame;
  logic [2:0] fetch_leaf_index;
  logic [2:0] fetch_octree_index;
  coef_addr_t fetch_octree_addr;

  // top frame
  always_comb begin
    any_frame = 1'b0;
    top = '0;
    for (int frame = FrameCount - 1; frame >= 0; frame--) begin
      if (frame_q[frame].valid) begin
        any_frame = 1'b1;
        top = frame_index_t'(frame);
      end
    end
  end

  assign todo_index = lowest_index(frame_q[top].todo);

  // step selection
  always_comb begin
    step_valid = 1'b0;
    group_step = 1'b0;
    push = 1'b0;
    item_ready_o = 1'b0;
    dec = '0;
    view_frame = top;
    view_addr = frame_q[top].addr;
    view_mask = frame_q[top].mask;
    view_signs = frame_signs_q;
    view_index = frame_q[top].index;
    view_count = frame_q[top].count;

    if (sign_pending_q) begin
      step_valid = 1'b1;
      dec.kind = lmj_pkg::DecBypass;
      dec.bit_value = sign_value_q;
      dec.new_significant = 1'b1;
      dec.subband = subband_of(sign_addr_q[13:5]);
      dec.plane = plane_i;
    end else if (any_frame) begin
      if (frame_q[top].group) begin
        step_valid = 1'b1;
        group_step = 1'b1;
      end else if (top == '0) begin
        step_valid = 1'b1;
        dec.kind = lmj_pkg::DecBypass;
        dec.bit_value = frame_signs_q[todo_index[1:0]];
        dec.new_significant = 1'b1;
        dec.subband = subband_of(frame_q[0].addr[13:5]);
        dec.plane = plane_i;
      end else if (buffer_q[top].valid) begin
        // descend into the next significant child and code its first group bit
        step_valid = 1'b1;
        group_step = 1'b1;
        push = 1'b1;
        view_frame = top - 1'b1;
        view_addr = child_addr(set_class_e'(3'(top) + 3'd1), frame_q[top].addr, todo_index);
        view_mask = buffer_q[top].mask;
        view_signs = buffer_q[top].signs;
        view_index = '0;
        view_count = '0;
      end
    end else if (item_valid_i) begin
      step_valid = 1'b1;
      unique case (item_i.kind)
        ItemSet: begin
          dec.kind = lmj_pkg::DecContext;
          dec.bit_value = (item_i.set_class == ClassPixel) ? item_i.mask[0] : |item_i.mask;
        end
        ItemRefine: begin
          dec.kind = lmj_pkg::DecBypass;
          dec.bit_value = item_i.mask[0];
          dec.refine_one = item_i.mask[0];
          dec.subband = item_i.mask[0] ? subband_of(item_i.addr[13:5]) : '0;
          dec.plane = item_i.mask[0] ? plane_i : '0;
        end
        ItemPassEnd: dec.kind = lmj_pkg::DecPassEnd;
        default: dec.kind = lmj_pkg::DecCubeEnd;
      endcase
    end

    view_sig = view_mask[view_index];
    view_last = (view_frame == '0) ? 3'd3 : 3'd7;
    count_next = (view_count == 2'd2 || !view_sig) ? view_count : view_count + 2'd1;
    to_children = (view_index == view_last) || ((view_index + 3'd1 == view_last) && (count_next == '0));

    if (group_step) begin
      dec.kind = lmj_pkg::DecContext;
      dec.bit_value = view_sig;
      dec.context_index = group_context(set_class_e'(3'(view_frame)), view_index, view_count);
    end

    fire = step_valid && dec_ready_i;
    if (fire && !sign_pending_q && !any_frame) begin
      item_ready_o = 1'b1;
    end
  end

  assign dec_valid_o = step_valid;
  assign dec_o = dec;

  // frame updates
  always_comb begin
    frame_d = frame_q;
    frame_signs_d = frame_signs_q;
    buffer_d = buffer_q;
    sign_pending_d = sign_pending_q;
    queue_write_d = 1'b0;
    queue_class_d = queue_class_q;
    queue_addr_d = queue_addr_q;
    lsp_write_d = 1'b0;
    lsp_addr_d = lsp_addr_q;

    if (fire) begin
      if (sign_pending_q) begin
        sign_pending_d = 1'b0;
        lsp_write_d = 1'b1;
        lsp_addr_d = sign_addr_q;
      end else if (group_step) begin
        if (!view_sig) begin
          queue_write_d = 1'b1;
          queue_class_d = set_class_e'(3'(view_frame));
          queue_addr_d  = child_addr(set_class_e'(3'(view_frame) + 3'd1), view_addr, view_index);
        end
        frame_d[view_frame].valid = 1'b1;
        frame_d[view_frame].group = !to_children;
        frame_d[view_frame].index = view_index + 3'd1;
        frame_d[view_frame].count = count_next;
        frame_d[view_frame].addr  = view_addr;
        frame_d[view_frame].mask  = view_mask;
        frame_d[view_frame].todo  = view_mask;
        if (view_frame == '0) begin
          frame_signs_d = view_signs;
        end
        if (push) begin
          frame_d[top].todo[todo_index] = 1'b0;
          if ((frame_q[top].todo & ~(child_mask_t'(1) << todo_index)) == '0) begin
            frame_d[top].valid = 1'b0;
          end
          buffer_d[top].valid = 1'b0;
          if (view_frame != '0) begin
            buffer_d[view_frame].valid = 1'b0;
            buffer_d[view_frame].busy = 1'b0;
            buffer_d[view_frame].pending = view_mask;
          end
        end
      end else if (any_frame) begin
        lsp_write_d = 1'b1;
        lsp_addr_d = child_addr(Class4, frame_q[0].addr, todo_index);
        frame_d[0].todo[todo_index] = 1'b0;
        if ((frame_q[0].todo & ~(child_mask_t'(1) << todo_index)) == '0) begin
          frame_d[0].valid = 1'b0;
        end
      end else if (item_i.kind == ItemSet) begin
        if (!dec.bit_value) begin
          queue_write_d = 1'b1;
          queue_class_d = item_i.set_class;
          queue_addr_d  = item_i.addr;
        end else if (item_i.set_class == ClassPixel) begin
          sign_pending_d = 1'b1;
        end else begin
          frame_d[3'(item_i.set_class)-1].valid = 1'b1;
          frame_d[3'(item_i.set_class)-1].group = 1'b1;
          frame_d[3'(item_i.set_class)-1].index = '0;
          frame_d[3'(item_i.set_class)-1].count = '0;
          frame_d[3'(item_i.set_class)-1].addr  = item_i.addr;
          frame_d[3'(item_i.set_class)-1].mask  = item_i.mask;
          frame_d[3'(item_i.set_class)-1].todo  = item_i.mask;
          if (item_i.set_class == Class4) begin
            frame_signs_d = item_i.signs;
          end else begin
            buffer_d[3'(item_i.set_class)-1].valid = 1'b0;
            buffer_d[3'(item_i.set_class)-1].busy = 1'b0;
            buffer_d[3'(item_i.set_class)-1].pending = item_i.mask;
          end
        end
      end
    end

    // child word read-ahead
    if (fetch_leaf) begin
      buffer_d[1].pending[fetch_leaf_index] = 1'b0;
      buffer_d[1].busy = 1'b1;
    end
    if (fetch_octree) begin
      buffer_d[fetch_octree_frame].pending[fetch_octree_index] = 1'b0;
      buffer_d[fetch_octree_frame].busy = 1'b1;
    end
    if (leaf_resp_q) begin
      buffer_d[1].valid = 1'b1;
      buffer_d[1].busy  = 1'b0;
      buffer_d[1].mask  = leaf_mask(leaf_rdata_i, plane_i);
      buffer_d[1].signs = leaf_signs(leaf_rdata_i);
    end
    if (octree_resp_q) begin
      buffer_d[octree_resp_frame_q].valid = 1'b1;
      buffer_d[octree_resp_frame_q].busy  = 1'b0;
      buffer_d[octree_resp_frame_q].mask  = octree_mask(octree_rdata_i, plane_i);
      buffer_d[octree_resp_frame_q].signs = '0;
    end
  end

  // read-ahead requests, the deeper frame first
  assign fetch_leaf = frame_q[1].valid && !buffer_q[1].valid && !buffer_q[1].busy
                    && (buffer_q[1].pending != '0);
  assign fetch_leaf_index = lowest_index(buffer_q[1].pending);
  assign leaf_req_o = fetch_leaf;
  assign leaf_addr_o = child_addr(Class32, frame_q[1].addr, fetch_leaf_index) [13:2];

  always_comb begin
    fetch_octree = 1'b0;
    fetch_octree_frame = frame_index_t'(2);
    for (int frame = FrameCount - 1; frame >= 2; frame--) begin
      if (frame_q[frame].valid && !buffer_q[frame].valid && !buffer_q[frame].busy
          && (buffer_q[frame].pending != '0)) begin
        fetch_octree = 1'b1;
        fetch_octree_frame = frame_index_t'(frame);
      end
    end
  end

  assign fetch_octree_index = lowest_index(buffer_q[fetch_octree_frame].pending);
  assign octree_req_o = fetch_octree;
  assign fetch_octree_addr = child_addr(
      set_class_e'(3'(fetch_octree_frame) + 3'd1),
      frame_q[fetch_octree_frame].addr,
      fetch_octree_index
  );
  assign octree_addr_o = octree_addr(set_class_e'(3'(fetch_octree_frame)), fetch_octree_addr[13:5]);

  // state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int frame = 0; frame < FrameCount; frame++) begin
        frame_q[frame] <= '0;
      end
      for (int frame = 0; frame < FrameCount; frame++) begin
        buffer_q[frame] <= '0;
      end
      frame_signs_q <= '0;
      sign_pending_q <= 1'b0;
      sign_addr_q <= '0;
      sign_value_q <= 1'b0;
      queue_write_q <= 1'b0;
      queue_class_q <= ClassPixel;
      queue_addr_q <= '0;
      lsp_write_q <= 1'b0;
      lsp_addr_q <= '0;
      leaf_resp_q <= 1'b0;
      octree_resp_q <= 1'b0;
      octree_resp_frame_q <= '0;
    end else if (flush_i) begin
      for (int frame = 0; frame < FrameCount; frame++) begin
        frame_q[frame] <= '0;
      end
      for (int frame = 0; frame < FrameCount; frame++) begin
        buffer_q[frame] <= '0;
      end
      sign_pending_q <= 1'b0;
      queue_write_q <= 1'b0;
      lsp_write_q <= 1'b0;
      leaf_resp_q <= 1'b0;
      octree_resp_q <= 1'b0;
    end else begin
      frame_q <= frame_d;
      buffer_q <= buffer_d;
      frame_signs_q <= frame_signs_d;
      sign_pending_q <= sign_pending_d;
      if (item_ready_o) begin
        sign_addr_q  <= item_i.addr;
        sign_value_q <= item_i.signs[0];
      end
      queue_write_q <= queue_write_d;
      queue_class_q <= queue_class_d;
      queue_addr_q <= queue_addr_d;
      lsp_write_q <= lsp_write_d;
      lsp_addr_q <= lsp_addr_d;
      leaf_resp_q <= fetch_leaf;
      octree_resp_q <= fetch_octree;
      if (fetch_octree) begin
        octree_resp_frame_q <= fetch_octree_frame;
      end
    end
  end

  assign queue_write_o = queue_write_q;
  assign queue_class_o = queue_class_q;
  assign queue_addr_o = queue_addr_q;
  assign lsp_write_o = lsp_write_q;
  assign lsp_addr_o = lsp_addr_q;
  assign idle_o = !any_frame && !sign_pending_q && !queue_write_q && !lsp_write_q;

  // sets of 32 and up start on a 32-coefficient boundary
  logic unused_bits;
  assign unused_bits = ^{Cfg, fetch_octree_addr[4:0]};

`ifndef SYNTHESIS
  assert_item_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_ready_o |-> item_valid_i)
  else $error("walker took an item that was not offered");

  assert_frame_significant :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    fire && group_step |-> view_mask != '0)
  else $error("coding the children of an insignificant set");

  assert_implied_child_significant :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    fire && group_step && (view_index + 3'd1 == view_last) && (count_next == '0)
    |-> view_mask[view_last])
  else $error("implied child is not significant");

  assert_buffer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    push |-> (buffer_q[top].pending & ((child_mask_t'(1) << todo_index) - 1'b1)
              & frame_q[top].mask) == '0)
  else $error("read-ahead buffer out of child order");

  assert_stack_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) any_frame |-> !item_ready_o)
  else $error("item taken while a set is open");

  assert_response_frame_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    octree_resp_q |-> frame_q[octree_resp_frame_q].valid)
  else $error("child word returned to a closed frame");

  assert_sign_pending_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) sign_pending_q |-> !any_frame)
  else $error("pixel sign pending while a set is open");
`endif

endmodule
