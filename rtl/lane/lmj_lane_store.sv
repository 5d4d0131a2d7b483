module lmj_lane_store #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type fill_req_t = lmj_pkg::fill_req_t,
    parameter type fill_rsp_t = lmj_pkg::fill_rsp_t,
    parameter type loaded_cube_t = lmj_pkg::loaded_cube_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        abort_i,
    input  fill_req_t                                   fill_i,
    output fill_rsp_t                                   fill_rsp_o,
    input  logic                                        loaded_valid_i,
    input  loaded_cube_t                                loaded_i,
    output logic                                        pending_o,
    output loaded_cube_t                                pending_cube_o,
    input  logic                                        swap_i,
    input  logic                                        leaf_req_i,
    input  logic         [  lmj_pkg::LeafAddrWidth-1:0] leaf_addr_i,
    output logic         [  lmj_pkg::LeafWordWidth-1:0] leaf_rdata_o,
    input  logic                                        octree_req_i,
    input  logic         [lmj_pkg::OctreeAddrWidth-1:0] octree_addr_i,
    output logic         [lmj_pkg::OctreeWordWidth-1:0] octree_rdata_o,
    output logic                                        ecc_active_single_o,
    output logic                                        ecc_active_double_o,
    output logic                                        ecc_idle_single_o
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned LeafAddrWidth = lmj_pkg::LeafAddrWidth;
  localparam int unsigned OctreeAddrWidth = lmj_pkg::OctreeAddrWidth;
  localparam int unsigned LeafWordWidth = lmj_pkg::LeafWordWidth;
  localparam int unsigned OctreeWordWidth = lmj_pkg::OctreeWordWidth;

  // buffer the sequencer reads; the other one takes the loader's fill
  logic active_q;
  logic idle_loaded_q;
  loaded_cube_t idle_cube_q;
  logic fill_octree_q;
  logic fill_read_buffer_q;

  logic fill_leaf;
  logic fill_octree;
  logic fill_read;

  logic [LeafWordWidth-1:0] leaf_rdata[Buffers];
  logic [OctreeWordWidth-1:0] octree_rdata[Buffers];
  logic [Buffers-1:0] ecc_single;
  logic [Buffers-1:0] ecc_double;

  assign fill_leaf   = fill_i.valid && (fill_i.kind == lmj_pkg::FillLeaf);
  assign fill_octree = fill_i.valid && (fill_i.kind == lmj_pkg::FillOctree);
  assign fill_read   = (fill_leaf || fill_octree) && !fill_i.we;

  for (genvar buffer = 0; buffer < Buffers; buffer++) begin : gen_buffer
    logic is_active;
    logic leaf_req;
    logic leaf_we;
    logic [LeafAddrWidth-1:0] leaf_addr;
    logic octree_req;
    logic octree_we;
    logic [OctreeAddrWidth-1:0] octree_addr;
    logic [1:0] buffer_ecc_single;
    logic [1:0] buffer_ecc_double;

    assign is_active = active_q == 1'(buffer);

    assign leaf_req = is_active ? leaf_req_i : fill_leaf;
    assign leaf_we = !is_active && fill_i.we;
    assign leaf_addr = is_active ? leaf_addr_i : fill_i.addr;
    assign octree_req = is_active ? octree_req_i : fill_octree;
    assign octree_we = !is_active && fill_i.we;
    assign octree_addr = is_active ? octree_addr_i : fill_i.addr[OctreeAddrWidth-1:0];

    lmj_ram_sp #(
        .Width(LeafWordWidth),
        .Depth(lmj_pkg::LeafWords)
    ) u_leaf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (leaf_req),
        .we_i        (leaf_we),
        .addr_i      (leaf_addr),
        .wdata_i     (fill_i.data),
        .rdata_o     (leaf_rdata[buffer]),
        .ecc_single_o(buffer_ecc_single[0]),
        .ecc_double_o(buffer_ecc_double[0])
    );

    lmj_ram_sp #(
        .Width(OctreeWordWidth),
        .Depth(lmj_pkg::OctreeWords)
    ) u_octree (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (octree_req),
        .we_i        (octree_we),
        .addr_i      (octree_addr),
        .wdata_i     (fill_i.data[OctreeWordWidth-1:0]),
        .rdata_o     (octree_rdata[buffer]),
        .ecc_single_o(buffer_ecc_single[1]),
        .ecc_double_o(buffer_ecc_double[1])
    );

    assign ecc_single[buffer] = |buffer_ecc_single;
    assign ecc_double[buffer] = |buffer_ecc_double;
  end

  // buffer roles and the loaded cube, which an abort discards
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      idle_loaded_q <= 1'b0;
      idle_cube_q <= '0;
      fill_octree_q <= 1'b0;
      fill_read_buffer_q <= 1'b0;
    end else begin
      if (abort_i) begin
        idle_loaded_q <= 1'b0;
      end else if (swap_i) begin
        active_q <= !active_q;
        idle_loaded_q <= 1'b0;
      end else if (loaded_valid_i) begin
        idle_loaded_q <= 1'b1;
        idle_cube_q   <= loaded_i;
      end
      if (fill_read) begin
        fill_octree_q <= fill_octree;
        fill_read_buffer_q <= !active_q;
      end
    end
  end

  assign pending_o = idle_loaded_q;
  assign pending_cube_o = idle_cube_q;

  assign leaf_rdata_o = leaf_rdata[active_q];
  assign octree_rdata_o = octree_rdata[active_q];

  // memory errors by buffer role
  logic read_active_q;
  logic check_active_q;
  logic ecc_active_single_q;
  logic ecc_active_double_q;
  logic ecc_idle_single_q;
  logic ecc_idle_double_q;

  // A check reports its read two clocks late, after a swap may have changed the roles, so each
  // read is classed by the buffer that was active when it was issued.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      check_active_q <= 1'b0;
      ecc_active_single_q <= 1'b0;
      ecc_active_double_q <= 1'b0;
      ecc_idle_single_q <= 1'b0;
      ecc_idle_double_q <= 1'b0;
    end else begin
      read_active_q <= active_q;
      check_active_q <= read_active_q;
      ecc_active_single_q <= ecc_single[check_active_q];
      ecc_active_double_q <= ecc_double[check_active_q];
      ecc_idle_single_q <= ecc_single[!check_active_q];
      ecc_idle_double_q <= ecc_double[!check_active_q];
    end
  end

  assign ecc_active_single_o = ecc_active_single_q;
  assign ecc_active_double_o = ecc_active_double_q;
  assign ecc_idle_single_o   = ecc_idle_single_q;

  // an uncorrectable fill read goes back to the loader two clocks after its data
  always_comb begin
    fill_rsp_o = '0;
    fill_rsp_o.rdata = fill_octree_q
                     ? LeafWordWidth'(octree_rdata[fill_read_buffer_q])
                     : leaf_rdata[fill_read_buffer_q];
    fill_rsp_o.uncorrectable = ecc_idle_double_q;
    fill_rsp_o.buffer_free = !idle_loaded_q;
  end

  logic unused_status;
  assign unused_status = ^{Cfg};

`ifndef SYNTHESIS
  assert_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_i.valid |-> !idle_loaded_q)
  else $error("fill into a buffer that holds a loaded cube");

  assert_loaded_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loaded_valid_i |-> !idle_loaded_q)
  else $error("second cube loaded before the first was started");

  assert_swap_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_i |-> idle_loaded_q)
  else $error("buffers swapped with nothing loaded");

  assert_no_swap_and_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) swap_i |-> !fill_i.valid)
  else $error("fill request while the buffers swap");

  assert_octree_fill_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_octree |-> fill_i.addr < lmj_pkg::LeafAddrWidth'(lmj_pkg::OctreeWords))
  else $error("octree fill address %0d past the octree", fill_i.addr);

  assert_idle_reads_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_idle_double_q |-> $past(fill_read, 3))
  else $error("uncorrectable idle buffer read that the fill port did not make");

  assert_abort_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> fill_rsp_o.buffer_free)
  else $error("loaded cube kept after an abort");

  assert_no_swap_on_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |-> !swap_i)
  else $error("buffers swapped in the abort clock");

  assert_fill_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(fill_i.valid))
  else $error("fill valid unknown");
`endif

endmodule
