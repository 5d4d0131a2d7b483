package lmj_seq_pkg;

  localparam int unsigned Classes = 5;
  localparam int unsigned MaxChildren = 8;
  localparam int unsigned FrameCount = 4;
  localparam int unsigned LeafFields = 4;

  typedef logic [lmj_pkg::CoefAddrWidth-1:0] coef_addr_t;
  typedef logic [lmj_pkg::LeafAddrWidth-1:0] leaf_addr_t;
  typedef logic [lmj_pkg::OctreeAddrWidth-1:0] octree_addr_t;
  typedef logic [lmj_pkg::LeafWordWidth-1:0] leaf_word_t;
  typedef logic [lmj_pkg::OctreeWordWidth-1:0] octree_word_t;
  typedef logic [lmj_pkg::PlaneWidth-1:0] plane_t;
  typedef logic [MaxChildren-1:0] child_mask_t;
  typedef logic [LeafFields-1:0] sign_mask_t;

  // size classes 1, 4, 32, 256 and 2048
  typedef enum logic [2:0] {
    ClassPixel = 3'd0,
    Class4 = 3'd1,
    Class32 = 3'd2,
    Class256 = 3'd3,
    Class2048 = 3'd4
  } set_class_e;

  // queue entry widths and depths by class
  localparam int unsigned EntryShift[Classes] = '{0, 2, 5, 8, 11};
  localparam int unsigned EntryWidth[Classes] = '{14, 12, 9, 6, 3};
  localparam int unsigned QueueDepth[Classes] = '{16384, 4096, 512, 64, 8};

  typedef enum logic [1:0] {
    ItemSet = 2'd0,
    ItemRefine = 2'd1,
    ItemPassEnd = 2'd2,
    ItemCubeEnd = 2'd3
  } item_kind_e;

  // fetched work item: a queue entry with its children's significance, or a
  // refinement bit (mask bit 0), or a pass marker
  typedef struct packed {
    item_kind_e  kind;
    set_class_e  set_class;
    coef_addr_t  addr;
    child_mask_t mask;
    sign_mask_t  signs;
  } item_t;

  typedef struct packed {
    item_kind_e kind;
    set_class_e set_class;
    coef_addr_t addr;
  } entry_t;

  // coefficient address bits 13:5 name the subband and the set of 32
  typedef logic [8:0] set_path_t;

  function automatic logic [lmj_pkg::SubbandWidth-1:0] subband_of(input set_path_t path);
    if (path[8:6] != 3'd0) begin
      return lmj_pkg::SubbandWidth'(5'd14 + 5'(path[8:6]));
    end else if (path[5:3] != 3'd0) begin
      return lmj_pkg::SubbandWidth'(5'd7 + 5'(path[5:3]));
    end
    return lmj_pkg::SubbandWidth'(path[2:0]);
  endfunction

  // octree word of a set of 32 or more
  function automatic octree_addr_t octree_addr(input set_class_e set_class, input set_path_t path);
    octree_addr_t level1_base;
    octree_addr_t level2_base;
    octree_addr_t result;
    logic [2:0] level1_subband;
    logic [2:0] level2_subband;
    level1_subband = path[8:6] - 3'd1;
    level2_subband = path[5:3] - 3'd1;
    level1_base = octree_addr_t'(71) + octree_addr_t'(73) * octree_addr_t'(level1_subband);
    level2_base = octree_addr_t'(8) + octree_addr_t'(9) * octree_addr_t'(level2_subband);
    unique case (set_class)
      Class2048: result = level1_base;
      Class256: begin
        if (path[8:6] != 3'd0) begin
          result = level1_base + octree_addr_t'(1) + octree_addr_t'(path[5:3]);
        end else begin
          result = level2_base;
        end
      end
      default: begin
        if (path[8:6] != 3'd0) begin
          result = level1_base + octree_addr_t'(9) + octree_addr_t'({path[5:3], 3'b000})
                 + octree_addr_t'(path[2:0]);
        end else if (path[5:3] != 3'd0) begin
          result = level2_base + octree_addr_t'(1) + octree_addr_t'(path[2:0]);
        end else begin
          result = octree_addr_t'(path[2:0]);
        end
      end
    endcase
    return result;
  endfunction

  function automatic coef_addr_t child_addr(input set_class_e parent_class, input coef_addr_t addr,
                                            input logic [2:0] index);
    coef_addr_t offset;
    unique case (parent_class)
      Class4:   offset = coef_addr_t'(index);
      Class32:  offset = coef_addr_t'({index, 2'b00});
      Class256: offset = coef_addr_t'({index, 5'b00000});
      default:  offset = coef_addr_t'({index, 8'b0000_0000});
    endcase
    return addr + offset;
  endfunction

  function automatic logic [lmj_pkg::AcContextWidth-1:0] group_context(
      input set_class_e child_class, input logic [2:0] index, input logic [1:0] count);
    logic [lmj_pkg::AcContextWidth-1:0] first;
    logic [lmj_pkg::AcContextWidth-1:0] offset;
    unique case (child_class)
      ClassPixel: first = 7'd1;
      Class4: first = 7'd10;
      Class32: first = 7'd31;
      default: first = 7'd52;
    endcase
    if (index == 3'd0) begin
      offset = 7'd0;
    end else if (index == 3'd1) begin
      offset = 7'd1 + 7'(count);
    end else begin
      offset = 7'd3 + 7'd3 * 7'(index - 3'd2) + 7'(count);
    end
    return first + offset;
  endfunction

  function automatic logic magnitude_significant(input logic [lmj_pkg::MagWidth-1:0] magnitude,
                                                 input plane_t plane);
    return (magnitude >> plane) != '0;
  endfunction

  function automatic child_mask_t octree_mask(input octree_word_t word, input plane_t plane);
    child_mask_t mask;
    for (int unsigned child = 0; child < MaxChildren; child++) begin
      mask[child] = word[child*lmj_pkg::PlaneWidth+:lmj_pkg::PlaneWidth] > plane;
    end
    return mask;
  endfunction

  function automatic child_mask_t leaf_mask(input leaf_word_t word, input plane_t plane);
    child_mask_t mask;
    mask = '0;
    for (int unsigned child = 0; child < LeafFields; child++) begin
      mask[child] =
          magnitude_significant(word[child*lmj_pkg::StoreWidth+:lmj_pkg::MagWidth], plane);
    end
    return mask;
  endfunction

  function automatic sign_mask_t leaf_signs(input leaf_word_t word);
    sign_mask_t signs;
    for (int unsigned child = 0; child < LeafFields; child++) begin
      signs[child] = word[child*lmj_pkg::StoreWidth+lmj_pkg::MagWidth];
    end
    return signs;
  endfunction

  function automatic logic [2:0] lowest_index(input child_mask_t mask);
    logic [2:0] index;
    index = '0;
    for (int child = MaxChildren - 1; child >= 0; child--) begin
      if (mask[child]) index = 3'(child);
    end
    return index;
  endfunction

endpackage
