module lmj_cube_loader_sweep
  import lmj_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             abort_i,
    input  logic                             start_valid_i,
    output logic                             start_ready_o,
    input  cube_job_t                        start_job_i,
    input  logic                             start_error_i,
    output logic                             fill_valid_o,
    output fill_req_t                        fill_o,
    output logic         [    LaneWidth-1:0] lane_o,
    output logic                             busy_o,
    input  logic         [LeafWordWidth-1:0] rdata_i,
    input  logic                             rdata_uncorrectable_i,
    output logic                             loaded_valid_o,
    output loaded_cube_t                     loaded_o,
    output logic                             ecc_double_o,
    output tag_t                             ecc_tag_o
);

  localparam int unsigned ReadCountWidth = LeafAddrWidth + 1;
  localparam logic [ReadCountWidth-1:0] AllReads = ReadCountWidth'(LeafWords);

  typedef enum logic [1:0] {
    StateIdle,
    StateSweep,
    StateDone,
    StateDrop
  } state_e;

  typedef struct packed {
    logic valid;
    logic [OctreeAddrWidth-1:0] addr;
    logic [OctreeWordWidth-1:0] data;
  } octree_out_t;

  state_e state_q;
  cube_job_t job_q;
  logic error_q;
  logic [ReadCountWidth-1:0] read_count_q;
  logic read_issue;
  logic read_valid_q;
  logic [LeafAddrWidth-1:0] read_addr_q;
  logic [2:0] checks_q;

  // set accumulators, one per size class
  logic [OctreeWordWidth-1:0] field32_q;
  logic [OctreeWordWidth-1:0] field256_q;
  logic [OctreeWordWidth-1:0] field2048_q;
  logic [MagWidth-1:0] or32_q;
  logic [MagWidth-1:0] or256_q;
  logic [MagWidth-1:0] or2048_q;
  logic [MagWidth-1:0] or_all_q;
  logic [PlaneWidth-1:0] roots_q[InitialSets];
  octree_out_t out32_q;
  octree_out_t out256_q;
  octree_out_t out2048_q;
  logic out_pending;

  // leaf in flight
  logic [LeafAddrWidth-1:0] w;
  logic [MagWidth-1:0] leaf_or;
  logic [MagWidth-1:0] or32_next;
  logic [MagWidth-1:0] or256_next;
  logic [MagWidth-1:0] or2048_next;
  logic [OctreeWordWidth-1:0] field32_next;
  logic [OctreeWordWidth-1:0] field256_next;
  logic [OctreeWordWidth-1:0] field2048_next;
  logic [1:0] leaf_level;
  logic [SubbandWidth-1:0] subband;
  logic [2:0] child1;
  logic [2:0] child2;
  logic [OctreeAddrWidth-1:0] base2;
  logic [OctreeAddrWidth-1:0] base1;
  logic done32;
  logic done256;
  logic done2048;

  assign w = read_addr_q;

  always_comb begin
    leaf_or = '0;
    for (int unsigned child = 0; child < 4; child++) begin
      leaf_or |= rdata_i[child*StoreWidth+:MagWidth];
    end
  end

  // position of the leaf in its subband
  always_comb begin
    if (w < LeafAddrWidth'(64)) begin
      leaf_level = 2'd3;
      subband = SubbandWidth'(w[5:3]);
      child1 = '0;
      child2 = '0;
    end else if (w < LeafAddrWidth'(512)) begin
      leaf_level = 2'd2;
      subband = SubbandWidth'(8) + SubbandWidth'(w[8:6] - 3'd1);
      child1 = w[5:3];
      child2 = '0;
    end else begin
      leaf_level = 2'd1;
      subband = SubbandWidth'(15) + SubbandWidth'(w[11:9] - 3'd1);
      child1 = w[8:6];
      child2 = w[5:3];
    end
  end

  assign base2 = OctreeAddrWidth'(8) + OctreeAddrWidth'(subband - SubbandWidth'(8)) * 10'd9;
  assign base1 = OctreeAddrWidth'(71) + OctreeAddrWidth'(subband - SubbandWidth'(15)) * 10'd73;

  assign done32 = read_valid_q && (w[2:0] == 3'd7);
  assign done256 = done32 && (leaf_level != 2'd3) && (w[5:3] == 3'd7);
  assign done2048 = done256 && (leaf_level == 2'd1) && (w[8:6] == 3'd7);

  always_comb begin
    or32_next = ((w[2:0] == 3'd0) ? '0 : or32_q) | leaf_or;
    or256_next = ((w[5:3] == 3'd0) ? '0 : or256_q) | or32_next;
    or2048_next = ((w[8:6] == 3'd0) ? '0 : or2048_q) | or256_next;
    field32_next = field32_q;
    field32_next[w[2:0]*PlaneWidth+:PlaneWidth] = plane_count(leaf_or);
    field256_next = field256_q;
    field256_next[w[5:3]*PlaneWidth+:PlaneWidth] = plane_count(or32_next);
    field2048_next = field2048_q;
    field2048_next[w[8:6]*PlaneWidth+:PlaneWidth] = plane_count(or256_next);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field32_q <= '0;
      field256_q <= '0;
      field2048_q <= '0;
      or32_q <= '0;
      or256_q <= '0;
      or2048_q <= '0;
      or_all_q <= '0;
      for (int unsigned root = 0; root < InitialSets; root++) roots_q[root] <= '0;
    end else if (state_q == StateIdle) begin
      or_all_q <= '0;
    end else if (read_valid_q) begin
      field32_q <= field32_next;
      or32_q <= or32_next;
      or_all_q <= or_all_q | leaf_or;
      if (done32 && leaf_level != 2'd3) begin
        field256_q <= field256_next;
        or256_q <= or256_next;
      end
      if (done256 && leaf_level == 2'd1) begin
        field2048_q <= field2048_next;
        or2048_q <= or2048_next;
      end
      if (done32 && leaf_level == 2'd3) roots_q[subband] <= plane_count(or32_next);
      if (done256 && leaf_level == 2'd2) roots_q[subband] <= plane_count(or256_next);
      if (done2048) roots_q[subband] <= plane_count(or2048_next);
    end
  end

  // finished octree words wait here for the fill port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out32_q   <= '0;
      out256_q  <= '0;
      out2048_q <= '0;
    end else if (abort_i || (state_q == StateDrop)) begin
      out32_q.valid   <= 1'b0;
      out256_q.valid  <= 1'b0;
      out2048_q.valid <= 1'b0;
    end else begin
      if (done32) begin
        out32_q.valid <= 1'b1;
        out32_q.data  <= field32_next;
        case (leaf_level)
          2'd3: out32_q.addr <= OctreeAddrWidth'(subband);
          2'd2: out32_q.addr <= base2 + OctreeAddrWidth'(1) + OctreeAddrWidth'(child1);
          default: begin
            out32_q.addr <= base1 + OctreeAddrWidth'(9) + OctreeAddrWidth'({child1, child2});
          end
        endcase
      end else if (out32_q.valid) begin
        out32_q.valid <= 1'b0;
      end
      if (done256) begin
        out256_q.valid <= 1'b1;
        out256_q.data <= field256_next;
        out256_q.addr <= (leaf_level == 2'd2) ? base2
                                              : base1 + OctreeAddrWidth'(1) + OctreeAddrWidth'(child1);
      end else if (out256_q.valid && !out32_q.valid) begin
        out256_q.valid <= 1'b0;
      end
      if (done2048) begin
        out2048_q.valid <= 1'b1;
        out2048_q.data  <= field2048_next;
        out2048_q.addr  <= base1;
      end else if (out2048_q.valid && !out32_q.valid && !out256_q.valid) begin
        out2048_q.valid <= 1'b0;
      end
    end
  end

  assign out_pending = out32_q.valid || out256_q.valid || out2048_q.valid;

  // reads give way to octree writes
  assign read_issue  = (state_q == StateSweep) && !out_pending && (read_count_q != AllReads);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      read_valid_q <= 1'b0;
      read_addr_q  <= '0;
      checks_q     <= '0;
    end else begin
      read_valid_q <= read_issue;
      checks_q     <= {checks_q[1:0], read_issue};
      if (read_issue) begin
        read_addr_q  <= read_count_q[LeafAddrWidth-1:0];
        read_count_q <= read_count_q + 1'b1;
      end else if (state_q == StateIdle) begin
        read_count_q <= '0;
      end
    end
  end

  always_comb begin
    fill_o = '0;
    fill_o.valid = 1'b1;
    if (out_pending) begin
      fill_o.kind = FillOctree;
      fill_o.we   = 1'b1;
      if (out32_q.valid) begin
        fill_o.addr = LeafAddrWidth'(out32_q.addr);
        fill_o.data = LeafWordWidth'(out32_q.data);
      end else if (out256_q.valid) begin
        fill_o.addr = LeafAddrWidth'(out256_q.addr);
        fill_o.data = LeafWordWidth'(out256_q.data);
      end else begin
        fill_o.addr = LeafAddrWidth'(out2048_q.addr);
        fill_o.data = LeafWordWidth'(out2048_q.data);
      end
    end else if (state_q == StateDone) begin
      fill_o.kind = FillDone;
    end else begin
      fill_o.kind = FillLeaf;
      fill_o.we   = 1'b0;
      fill_o.addr = read_count_q[LeafAddrWidth-1:0];
    end
  end

  assign fill_valid_o = out_pending || read_issue || (state_q == StateDone);
  assign lane_o = job_q.lane;
  assign busy_o = (state_q != StateIdle);
  assign start_ready_o = (state_q == StateIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      job_q   <= '0;
      error_q <= 1'b0;
    end else begin
      case (state_q)
        StateIdle: begin
          if (start_valid_i && !abort_i) begin
            state_q <= StateSweep;
            job_q   <= start_job_i;
            error_q <= start_error_i;
          end
        end
        StateSweep: begin
          // The last leaf closes three sets, so their octree writes hold the sweep here until the
          // check of that leaf has come back, three clocks after the read.
          if (rdata_uncorrectable_i) error_q <= 1'b1;
          if (abort_i) begin
            state_q <= StateDrop;
          end else if ((read_count_q == AllReads) && !read_valid_q && !out_pending) begin
            state_q <= StateDone;
          end
        end
        StateDone: state_q <= abort_i ? StateDrop : StateIdle;
        // an aborted cube is not reported, but the checks of its last reads are still due
        StateDrop: if (checks_q == '0) state_q <= StateIdle;
        default:   state_q <= StateIdle;
      endcase
    end
  end

  // uncorrectable leaf reads, tagged with the cube being swept
  assign ecc_double_o = rdata_uncorrectable_i;
  assign ecc_tag_o = job_q.tag;

  // report after FillDone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_valid_o <= 1'b0;
      loaded_o <= '0;
    end else begin
      loaded_valid_o <= (state_q == StateDone) && !abort_i;
      if (state_q == StateDone) begin
        loaded_o.job <= job_q;
        for (int unsigned root = 0; root < InitialSets; root++) begin
          loaded_o.roots[root*PlaneWidth+:PlaneWidth] <= roots_q[root];
        end
        loaded_o.top_planes  <= plane_count(or_all_q);
        loaded_o.lpddr_error <= error_q;
      end
    end
  end

`ifndef SYNTHESIS
  assert_one_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done32 |-> !out32_q.valid)
  else $error("octree word overwritten before it was written");

  assert_one_parent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done256 |-> !out256_q.valid && !out2048_q.valid)
  else $error("parent octree word overwritten");

  assert_uncorrectable_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdata_uncorrectable_i |-> (state_q == StateSweep || state_q == StateDrop) && $past(
      read_valid_q, 2
  ))
  else $error("uncorrectable leaf read reported outside its sweep");

  assert_octree_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_o && fill_o.kind == FillOctree |-> fill_o.addr < LeafAddrWidth'(OctreeWords))
  else $error("octree address past the last word");
`endif

endmodule
