module tb;

  import lmj_pkg::*;
  import tb_random::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Lanes = Cfg.num_lanes;
  localparam int unsigned Jobs = 6;
  localparam logic [31:0] CubeBase = 32'h4000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  stripe_rec_t [Cfg.record_slots-1:0] records;
  logic job_valid;
  logic job_ready;
  cube_job_t job;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  fill_req_t fill[Lanes];
  fill_rsp_t fill_rsp[Lanes];
  logic loaded_valid[Lanes];
  loaded_cube_t loaded;
  tag_event_t release_event;
  logic read_done;
  tag_t read_tag;
  logic [CubeWidth-1:0] read_cube;
  logic idle;
  logic abort = 1'b0;

  lmj_pkg::ecc_event_t ecc_event;

  lmj_cube_loader #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .abort_i         (abort),
      .records_i       (records),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .fill_o          (fill),
      .fill_rsp_i      (fill_rsp),
      .loaded_valid_o  (loaded_valid),
      .loaded_o        (loaded),
      .buffer_release_o(release_event),
      .cube_read_done_o(read_done),
      .cube_read_tag_o (read_tag),
      .cube_read_cube_o(read_cube),
      .idle_o          (idle),
      .ecc_o           (ecc_event)
  );

  assert_ecc_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ecc_event))
  else $error("memory error event unknown");

  // memory error reports
  int unsigned single_events = 0;
  int unsigned double_events = 0;
  bit double_tagged;
  tag_t double_tag;

  bit [(1 << TagWidth)-1:0] named_tags = '0;

  always @(posedge clk) begin
    if (rst_n && ecc_event.has_tag) named_tags[ecc_event.tag] = 1'b1;
    if (rst_n && ecc_event.single) single_events++;
    if (rst_n && ecc_event.double) begin
      double_events++;
      double_tagged = ecc_event.has_tag;
      double_tag = ecc_event.tag;
    end
  end

  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endtask

  generator rng;
  generator bus_rng;

  // cube contents by coefficient index of the lpddr layout
  logic [19:0] cube_coef[Jobs][CubeCoefs];
  byte unsigned lpddr[Jobs][CubeBytes];

  function automatic int unsigned subband_base(input int unsigned t);
    if (t < 8) return 32 * t;
    if (t < 15) return 256 + 256 * (t - 8);
    return 2048 + 2048 * (t - 15);
  endfunction

  function automatic int unsigned word_base(input int unsigned t);
    if (t < 8) return 8 * t;
    if (t < 15) return 64 + 64 * (t - 8);
    return 512 + 512 * (t - 15);
  endfunction

  function automatic int unsigned extent(input int unsigned t);
    return (t < 8) ? 4 : (t < 15) ? 8 : 16;
  endfunction

  function automatic int unsigned layout_index(input int unsigned t, input int unsigned s,
                                               input int unsigned x, input int unsigned y);
    int unsigned dx, dy;
    dx = extent(t);
    dy = extent(t);
    return subband_base(t) + ((s * (dy / 2) + y / 2) * 2 + (y % 2)) * dx + x;
  endfunction

  // partition model: halve each extent over 1, child 4*sh + 2*yh + xh
  function automatic void partition(input int unsigned t, input int unsigned s,
                                    input int unsigned x, input int unsigned y,
                                    output int unsigned word, output int unsigned child);
    int unsigned ds, dx, dy, path, sh, yh, xh;
    ds   = extent(t) / 2;
    dx   = extent(t);
    dy   = extent(t);
    path = 0;
    while (ds * dx * dy > 4) begin
      sh   = (ds > 1) && (s >= (ds + 1) / 2);
      yh   = (y >= (dy + 1) / 2);
      xh   = (x >= (dx + 1) / 2);
      path = path * 8 + 4 * sh + 2 * yh + xh;
      if (sh) s -= (ds + 1) / 2;
      if (yh) y -= (dy + 1) / 2;
      if (xh) x -= (dx + 1) / 2;
      ds = (ds > 1) ? (sh ? ds / 2 : (ds + 1) / 2) : 1;
      dy = yh ? dy / 2 : (dy + 1) / 2;
      dx = xh ? dx / 2 : (dx + 1) / 2;
    end
    word  = word_base(t) + path;
    child = 2 * y + x;
  endfunction

  function automatic logic [4:0] planes_of(input int unsigned magnitude);
    logic [4:0] count;
    count = 0;
    while (magnitude != 0) begin
      count++;
      magnitude >>= 1;
    end
    return count;
  endfunction

  // expected lane buffer
  logic [79:0] expected_leaf[Jobs][LeafWords];
  logic [39:0] expected_octree[Jobs][OctreeWords];
  logic [4:0] expected_root[Jobs][InitialSets];
  logic [4:0] expected_top[Jobs];

  task automatic make_cube(input int unsigned index);
    int unsigned word, child;
    logic [4:0] leaf_plane[LeafWords];
    for (int unsigned t = 0; t < 22; t++) begin
      int unsigned top;
      top = rng.below(20);
      for (int unsigned s = 0; s < extent(t) / 2; s++) begin
        for (int unsigned y = 0; y < extent(t); y++) begin
          for (int unsigned x = 0; x < extent(t); x++) begin
            int unsigned magnitude;
            magnitude = (top == 0) ? 0 : (rng.next() & ((1 << top) - 1)) >> rng.below(top + 1);
            if (magnitude > 524287) magnitude = 524287;
            cube_coef[index][layout_index(t, s, x, y)] = {(magnitude != 0) && rng.chance(50),
                                                          19'(magnitude)};
            partition(t, s, x, y, word, child);
            expected_leaf[index][word][20*child+:20] = cube_coef[index][layout_index(t, s, x, y)];
          end
        end
      end
    end
    for (int unsigned i = 0; i < CubeCoefs; i += 8) begin
      logic [159:0] group;
      for (int unsigned p = 0; p < 8; p++) group[20*p+:20] = cube_coef[index][i+p];
      for (int unsigned b = 0; b < 20; b++) lpddr[index][(i/8)*20+b] = group[8*b+:8];
    end
    for (int unsigned w = 0; w < LeafWords; w++) begin
      int unsigned all;
      all = 0;
      for (int unsigned c = 0; c < 4; c++) all |= int'(expected_leaf[index][w][20*c+:19]);
      leaf_plane[w] = planes_of(all);
    end
    expected_top[index] = 0;
    for (int unsigned t = 0; t < 22; t++) begin
      int unsigned base, level_sets;
      logic [4:0] root;
      base = word_base(t);
      root = 0;
      for (int unsigned w = 0; w < ((t < 8) ? 8 : (t < 15) ? 64 : 512); w++) begin
        if (leaf_plane[base+w] > root) root = leaf_plane[base+w];
      end
      expected_root[index][t] = root;
      if (root > expected_top[index]) expected_top[index] = root;
      if (t < 8) begin
        for (int unsigned c = 0; c < 8; c++) expected_octree[index][t][5*c+:5] = leaf_plane[base+c];
      end else begin
        int unsigned word_subband, children;
        children = (t < 15) ? 8 : 64;
        word_subband = (t < 15) ? 8 + 9 * (t - 8) : 71 + 73 * (t - 15);
        // sets of 32 under the subband
        for (int unsigned k = 0; k < children; k++) begin
          int unsigned number;
          logic [4:0] max32;
          number = (t < 15) ? word_subband + 1 + k : word_subband + 9 + k;
          max32  = 0;
          for (int unsigned c = 0; c < 8; c++) begin
            expected_octree[index][number][5*c+:5] = leaf_plane[base+8*k+c];
            if (leaf_plane[base+8*k+c] > max32) max32 = leaf_plane[base+8*k+c];
          end
          if (t < 15) expected_octree[index][word_subband][5*k+:5] = max32;
          else expected_octree[index][word_subband+1+k/8][5*(k%8)+:5] = max32;
        end
        if (t >= 15) begin
          for (int unsigned c1 = 0; c1 < 8; c1++) begin
            logic [4:0] max256;
            max256 = 0;
            for (int unsigned w = 0; w < 64; w++) begin
              if (leaf_plane[base+64*c1+w] > max256) max256 = leaf_plane[base+64*c1+w];
            end
            expected_octree[index][word_subband][5*c1+:5] = max256;
          end
        end
      end
    end
  endtask

  // lane buffer models
  logic [79:0] lane_leaf[Lanes][LeafWords];
  logic [39:0] lane_octree[Lanes][OctreeWords];
  int unsigned leaf_writes[Lanes];
  int unsigned octree_writes[Lanes];
  int unsigned leaf_reads[Lanes];
  bit fill_done[Lanes];
  logic [79:0] read_data[Lanes];
  int unsigned lane_job[Lanes];

  always @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (rst_n && fill[lane].valid) begin
        case (fill[lane].kind)
          FillLeaf: begin
            if (fill[lane].we) begin
              lane_leaf[lane][fill[lane].addr] <= fill[lane].data;
              leaf_writes[lane]++;
            end else begin
              read_data[lane] <= lane_leaf[lane][fill[lane].addr];
              leaf_reads[lane]++;
            end
          end
          FillOctree: begin
            if (fill[lane].addr < OctreeWords)
              lane_octree[lane][fill[lane].addr] <= fill[lane].data[39:0];
            else failed++;
            octree_writes[lane]++;
          end
          FillDone: fill_done[lane] = 1'b1;
          default:  failed++;
        endcase
      end
    end
  end

  // Two check bits of one leaf word are flipped just after its write, so the word reads back
  // exact with an uncorrectable error. As in the lane store, the error is reported three clocks
  // after the read request, and the next write of the word clears it.
  int leaf_flip_lane = -1;
  int unsigned leaf_flip_address;
  int unsigned leaf_flips_done = 0;
  int unsigned leaf_flip_reads = 0;
  bit leaf_flip_swept;
  tag_t leaf_flip_sweep_tag;
  bit leaf_flip_head_valid;
  tag_t leaf_flip_head_tag;
  bit leaf_double[Lanes][LeafWords];
  logic [2:0] leaf_check[Lanes];

  // A staging word flipped for a collision answers the swept lane's leaf read of the clock
  // before its own read as uncorrectable. The staging check comes two clocks after its read
  // and the leaf check three, so both errors reach the loader in one clock.
  int collide_slot = -1;
  int unsigned collide_marks = 0;
  int unsigned collisions = 0;
  bit [Lanes-1:0] leaf_read_q = '0;

  always @(posedge clk) begin
    bit staging_collide;
    staging_collide = rst_n && collide_slot >= 0 && dut.staging_read
        && int'(dut.read_ptr_q) == collide_slot;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bit double_read;
      bit mark;
      double_read = rst_n && fill[lane].valid && fill[lane].kind == FillLeaf && !fill[lane].we
          && leaf_double[lane][fill[lane].addr];
      mark = staging_collide && leaf_read_q[lane] && dut.sweep_busy
          && dut.sweep_lane == LaneWidth'(lane);
      if (mark) collide_marks++;
      leaf_check[lane] <= rst_n ? {leaf_check[lane][1], leaf_check[lane][0] | mark, double_read}
                                : '0;
      leaf_read_q[lane] <= rst_n && fill[lane].valid && fill[lane].kind == FillLeaf
          && !fill[lane].we;
      if (double_read) begin
        leaf_flip_reads++;
        leaf_flip_swept = dut.sweep_busy && dut.sweep_lane == LaneWidth'(lane);
        leaf_flip_sweep_tag = dut.u_sweep.job_q.tag;
        leaf_flip_head_valid = dut.unpack_valid;
        leaf_flip_head_tag = dut.unpack_job.tag;
      end
      if (rst_n && fill[lane].valid && fill[lane].kind == FillLeaf && fill[lane].we) begin
        leaf_double[lane][fill[lane].addr] = 1'b0;
        if (int'(lane) == leaf_flip_lane && fill[lane].addr == LeafAddrWidth'(leaf_flip_address))
        begin
          leaf_double[lane][fill[lane].addr] = 1'b1;
          leaf_flip_lane = -1;
          leaf_flips_done++;
        end
      end
    end
    if (staging_collide) collide_slot = -1;
    if (rst_n && dut.staging_ecc_double && dut.sweep_ecc_double
        && dut.handoff_job.tag != dut.sweep_ecc_tag) begin
      collisions++;
    end
  end

  bit buffer_free[Lanes];

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      fill_rsp[lane].rdata = read_data[lane];
      fill_rsp[lane].uncorrectable = leaf_check[lane][2];
      fill_rsp[lane].buffer_free = buffer_free[lane];
    end
  end

  // staging words, 256 of 138 code bits in two rows of three 128x64 regfile columns
  localparam int unsigned StagingBeats = Cfg.lpddr_max_reads * 16;
  localparam int unsigned CubeBeats = CubeBytes / 16;

  int flip_index = -1;
  int unsigned flip_beat;
  bit flip_due = 1'b0;
  int unsigned flip_slot;
  int unsigned flips_done = 0;
  bit collide = 1'b0;
  bit flip_unpacker_idle;
  bit flip_head_valid;
  tag_t flip_head_tag;

  // code bits 129 and 130 are Hamming bits 0 and 1, so the data read stays exact
  task automatic flip_staging(input int unsigned slot);
    if (slot < 128) begin
      dut.u_staging.gen_regfiles.gen_row[0].gen_column[2].u_macro.gen_macro.u_macro.flip_bit(
          7'(slot), 6'd1);
      dut.u_staging.gen_regfiles.gen_row[0].gen_column[2].u_macro.gen_macro.u_macro.flip_bit(
          7'(slot), 6'd2);
    end else begin
      dut.u_staging.gen_regfiles.gen_row[1].gen_column[2].u_macro.gen_macro.u_macro.flip_bit(
          7'(slot - 128), 6'd1);
      dut.u_staging.gen_regfiles.gen_row[1].gen_column[2].u_macro.gen_macro.u_macro.flip_bit(
          7'(slot - 128), 6'd2);
    end
  endtask

  function automatic void note_staged(input int unsigned index, input int unsigned beat);
    if (int'(index) == flip_index && beat == flip_beat) begin
      flip_slot  = staged_slot;
      flip_due   = 1'b1;
      flip_index = -1;
    end
  endfunction

  // the word is flipped before the clock edge that can first read it
  always @(negedge clk) begin
    if (flip_due) begin
      flip_staging(flip_slot);
      if (collide) collide_slot = int'(flip_slot);
      flip_due = 1'b0;
      flips_done++;
      flip_unpacker_idle = dut.unpack_idle;
      flip_head_valid = dut.unpack_valid;
      flip_head_tag = dut.unpack_job.tag;
    end
  end

  // lpddr slave, responses in order, a share of r slots lost to another reader
  typedef struct {
    logic [31:0] addr;
    longint unsigned due;
    bit error;
  } read_t;

  read_t ar_queue[$];
  bit ar_blocked = 1'b0;
  longint unsigned cycle = 0;
  int unsigned staged_slot = 0;
  longint unsigned last_due = 0;
  int unsigned r_beat = 0;
  int unsigned burst_serial = 0;
  int unsigned error_serial;
  int unsigned max_outstanding = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (!axi_req.r_ready) begin
        failed++;
        $display("FAIL: r_ready low");
      end
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        read_t read;
        if (axi_req.ar.len != 15 || axi_req.ar.size != AxiSize16 || axi_req.ar.burst != AxiBurstIncr
            || (axi_req.ar.addr & 32'hFFF) + 256 > 4096) begin
          failed++;
          $display("FAIL: bad read burst at %h", axi_req.ar.addr);
        end
        read.addr = axi_req.ar.addr;
        read.due  = cycle + 40 + bus_rng.below(261);
        if (read.due < last_due) read.due = last_due;
        last_due   = read.due;
        read.error = (burst_serial == error_serial);
        burst_serial++;
        ar_queue.push_back(read);
        if (ar_queue.size() > max_outstanding) max_outstanding = ar_queue.size();
      end
      if (axi_rsp.r_valid) begin
        note_staged((ar_queue[0].addr + 16 * r_beat - CubeBase) / 32'h10000,
                    ((ar_queue[0].addr + 16 * r_beat - CubeBase) % 32'h10000) / 16);
        staged_slot = (staged_slot + 1) % StagingBeats;
        if (axi_rsp.r.last) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
    end
  end

  always @(negedge clk) begin
    axi_rsp = '0;
    if (rst_n) begin
      axi_rsp.ar_ready = !ar_blocked && bus_rng.chance(80);
      if (ar_queue.size() > 0 && ar_queue[0].due <= cycle && bus_rng.chance(70)) begin
        logic [31:0] addr;
        int unsigned index, offset;
        addr = ar_queue[0].addr + 16 * r_beat;
        index = (addr - CubeBase) / 32'h10000;
        offset = (addr - CubeBase) % 32'h10000;
        axi_rsp.r_valid = 1'b1;
        axi_rsp.r.last = (r_beat == 15);
        axi_rsp.r.resp = ar_queue[0].error ? AxiRespSlvErr : AxiRespOkay;
        for (int unsigned b = 0; b < 16; b++) axi_rsp.r.data[8*b+:8] = lpddr[index][offset+b];
      end
    end
  end

  // loaded cubes
  typedef struct {
    int unsigned index;
    int unsigned lane;
    bit error;
  } expect_t;

  expect_t expected_jobs[$];
  int unsigned loaded_count = 0;
  longint unsigned loaded_cycle[$];
  int unsigned read_done_count = 0;
  int unsigned release_count = 0;
  int unsigned accepted_count = 0;

  // a job taken but not loaded yet is queued on its lane
  function automatic bit lane_queued(input int unsigned lane);
    for (int unsigned position = 0; position < expected_jobs.size(); position++) begin
      if (expected_jobs[position].lane == lane) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && read_done) read_done_count++;
    if (rst_n && release_event.valid) begin
      release_count++;
      check(release_event.tag == 3'd3 && read_done && read_cube == 8'd15,
            "buffer released with the last cube of the stripe");
    end
  end

  // a loaded buffer stays taken until the lane swaps
  longint unsigned free_at[Lanes];
  int unsigned hold_min = 0;
  int unsigned hold_span = 0;
  int unsigned filled_while_taken = 0;
  int unsigned wait_clocks = 0;

  always @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (rst_n && fill[lane].valid && !buffer_free[lane]) filled_while_taken++;
      if (rst_n && !buffer_free[lane] && lane_queued(lane)) wait_clocks++;
      if (!buffer_free[lane] && cycle >= free_at[lane]) buffer_free[lane] <= 1'b1;
      if (rst_n && fill[lane].valid && fill[lane].kind == FillDone && hold_min > 0) begin
        buffer_free[lane] <= 1'b0;
        free_at[lane] = cycle + hold_min + rng.below(hold_span + 1);
      end
    end
  end

  // abort monitor, from the first edge that samples abort_i
  bit abort_pending = 1'b0;
  int unsigned dropped_count = 0;
  int unsigned fresh_reads_after_abort = 0;
  int unsigned held_reads_after_abort = 0;
  int unsigned fills_after_abort = 0;
  int unsigned loads_after_abort = 0;
  int unsigned completions_after_abort = 0;
  bit ar_waiting = 1'b0;
  logic [31:0] ar_waiting_addr;

  always @(posedge clk) begin
    if (rst_n && abort_pending && !abort) begin
      if (axi_req.ar_valid) begin
        if (ar_waiting && axi_req.ar.addr == ar_waiting_addr) held_reads_after_abort++;
        else fresh_reads_after_abort++;
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (fill[lane].valid) fills_after_abort++;
        if (loaded_valid[lane]) loads_after_abort++;
      end
      if (read_done || release_event.valid) completions_after_abort++;
    end
    if (rst_n && abort) abort_pending = 1'b1;
    ar_waiting = axi_req.ar_valid && !axi_rsp.ar_ready;
    ar_waiting_addr = axi_req.ar.addr;
  end

  // idle monitor, with the counts as they were before this edge
  int unsigned idle_busy = 0;
  int unsigned busy_clocks = 0;
  int unsigned idle_clocks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit busy, filling;
      filling = 1'b0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        filling = filling || fill[lane].valid || loaded_valid[lane];
      end
      busy = (!abort_pending && accepted_count != loaded_count + dropped_count)
          || (ar_queue.size() != 0) || filling || read_done || release_event.valid;
      if (idle && busy) begin
        if (idle_busy < 4) begin
          $display("  idle at cycle %0d with %0d jobs taken, %0d loaded, %0d reads", cycle,
                   accepted_count, loaded_count, ar_queue.size());
        end
        idle_busy++;
      end
      if (busy) busy_clocks++;
      if (idle) idle_clocks++;
      if (job_valid && job_ready) accepted_count++;
    end
  end

  task automatic check_lane(input int unsigned lane);
    int unsigned index, leaf_bad, octree_bad, root_bad;
    expect_t expected;
    index = loaded.job.cube - 10;
    if (expected_jobs.size() == 0) begin
      check(1'b0, "loaded without a job");
      return;
    end
    expected = expected_jobs.pop_front();
    check(index == expected.index && lane == expected.lane, $sformatf(
          "loaded cube %0d on lane %0d, expected cube %0d on lane %0d",
          index,
          lane,
          expected.index,
          expected.lane
          ));
    leaf_bad   = 0;
    octree_bad = 0;
    root_bad   = 0;
    for (int unsigned w = 0; w < LeafWords; w++)
      leaf_bad += (lane_leaf[lane][w] !== expected_leaf[index][w]);
    for (int unsigned o = 0; o < OctreeWords; o++) begin
      if (lane_octree[lane][o] !== expected_octree[index][o]) begin
        if (octree_bad < 4)
          $display(
              "  octree %0d got %h want %h", o, lane_octree[lane][o], expected_octree[index][o]
          );
        octree_bad++;
      end
    end
    for (int unsigned t = 0; t < 22; t++)
      root_bad += (loaded.roots[5*t+:5] != expected_root[index][t]);
    check(leaf_bad == 0, $sformatf(
          "cube %0d: %0d leaf words differ from the partition model", index, leaf_bad));
    check(octree_bad == 0, $sformatf("cube %0d: %0d octree words differ", index, octree_bad));
    check(root_bad == 0, $sformatf("cube %0d: %0d root plane counts differ", index, root_bad));
    check(loaded.top_planes == expected_top[index], $sformatf("cube %0d: top plane count", index));
    check(
        leaf_writes[lane] == LeafWords && leaf_reads[lane] == LeafWords
          && octree_writes[lane] == OctreeWords,
        $sformatf(
        "cube %0d: %0d leaf writes, %0d reads, %0d octree writes",
        index,
        leaf_writes[lane],
        leaf_reads[lane],
        octree_writes[lane]
        ));
    check(fill_done[lane], $sformatf("cube %0d: FillDone before loaded", index));
    check(loaded.lpddr_error == expected.error, $sformatf("cube %0d: lpddr_error flag", index));
    leaf_writes[lane] = 0;
    leaf_reads[lane] = 0;
    octree_writes[lane] = 0;
    fill_done[lane] = 1'b0;
  endtask

  always @(posedge clk) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (rst_n && loaded_valid[lane]) begin
        check(loaded.job.lane == lane, "loaded on the job's lane");
        loaded_cycle.push_back(cycle);
        loaded_count++;
        check_lane(lane);
      end
    end
  end

  task automatic send_job(input int unsigned index, input int unsigned lane, input bit error,
                          input tag_t tag = 3'd3);
    expect_t expected;
    bit accepted;
    expected.index = index;
    expected.lane  = lane;
    expected.error = error;
    expected_jobs.push_back(expected);
    job = '0;
    job.tag = tag;
    job.cube = CubeWidth'(10 + index);
    job.lane = LaneWidth'(lane);
    job.coef_addr = CubeBase + 32'h10000 * index;
    job.slot_addr = 32'h7000_0000 + index;
    job_valid = 1'b1;
    do begin
      accepted = job_ready;
      @(negedge clk);
    end while (!accepted && cycle < 600000);
    job_valid = 1'b0;
    check(accepted, $sformatf("cube %0d accepted before the cycle limit", index));
  endtask

  task automatic wait_loaded(input int unsigned count);
    while (loaded_count < count && cycle < 600000) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  // one abort clock from a negedge, then the drain, then the jobs left over are written off
  task automatic abort_and_drain(input string phase, input bit held, input bit reading = 1'b1);
    longint unsigned deadline;
    int unsigned reads_left;
    fresh_reads_after_abort = 0;
    held_reads_after_abort = 0;
    fills_after_abort = 0;
    loads_after_abort = 0;
    completions_after_abort = 0;
    reads_left = ar_queue.size();
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    if (held) begin
      repeat (20) @(negedge clk);
      check(!idle && axi_req.ar_valid, $sformatf("%s: stalled address still raised", phase));
      ar_blocked = 1'b0;
    end
    deadline = cycle + 20000;
    while (!idle && cycle < deadline) @(posedge clk);
    check(idle, $sformatf("%s: idle after the abort", phase));
    check(ar_queue.size() == 0, $sformatf(
          "%s: %0d reads still outstanding when idle", phase, ar_queue.size()));
    check(!reading || reads_left > 0 || held, {phase, ": reads outstanding at the abort"});
    check(fresh_reads_after_abort == 0, $sformatf(
          "%s: %0d clocks with a new read address", phase, fresh_reads_after_abort));
    check(!held || held_reads_after_abort > 0, $sformatf(
          "%s: the stalled address was not kept", phase));
    check(fills_after_abort == 0 && loads_after_abort == 0, $sformatf(
          "%s: %0d lane fills and %0d loaded cubes after the abort",
          phase,
          fills_after_abort,
          loads_after_abort
          ));
    check(completions_after_abort == 0, $sformatf(
          "%s: %0d read completions after the abort", phase, completions_after_abort));
    @(negedge clk);
    dropped_count = accepted_count - loaded_count;
    abort_pending = 1'b0;
    expected_jobs.delete();
    staged_slot = 0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      leaf_writes[lane] = 0;
      leaf_reads[lane] = 0;
      octree_writes[lane] = 0;
      fill_done[lane] = 1'b0;
    end
  endtask

  // after an abort every lane takes an exact cube again
  task automatic load_after_abort(input string phase);
    int unsigned loaded_before;
    loaded_before = loaded_count;
    for (int unsigned lane = 0; lane < Lanes; lane++) send_job(lane + 1, lane, 1'b0);
    wait_loaded(loaded_before + Lanes);
    check(loaded_count == loaded_before + Lanes, $sformatf(
          "%s: %0d of %0d cubes loaded afterwards", phase, loaded_count - loaded_before, Lanes));
  endtask

  initial begin
    int unsigned seed;
    longint unsigned first_cycle;
    if (!$value$plusargs("seed=%d", seed)) seed = 4242;
    rng = new(seed);
    bus_rng = new(seed ^ 32'h0bad_cafe);
    records = '0;
    records[3].valid = 1'b1;
    records[3].bands = 9'd16;
    job_valid = 1'b0;
    job = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      buffer_free[lane] = 1'b1;
      free_at[lane] = 0;
    end
    for (int unsigned index = 0; index < Jobs; index++) make_cube(index);
    error_serial = 2 * 160 + 37;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(idle, "idle after reset");

    // back to back, lanes in turn, buffers always free
    first_cycle = cycle;
    @(negedge clk);
    for (int unsigned index = 0; index < Jobs; index++) begin
      send_job(index, index % Lanes, index == 2);
    end
    wait_loaded(Jobs);
    check(loaded_count == Jobs, $sformatf("%0d of %0d cubes loaded", loaded_count, Jobs));
    check(read_done_count == Jobs, $sformatf("%0d cube read completions", read_done_count));
    check(release_count == 1, "one buffer release");
    check(idle, "idle once every cube is loaded");
    if (loaded_count == Jobs) begin
      $display("clocks per cube: first %0d, then %0d on average", loaded_cycle[0] - first_cycle,
               (loaded_cycle[Jobs-1] - loaded_cycle[0]) / (Jobs - 1));
      check((loaded_cycle[Jobs-1] - loaded_cycle[0]) / (Jobs - 1) < 50000,
            "a cube every 50,000 clocks");
    end

    // lanes 0 and 1 reused while their loaded buffers are still taken
    hold_min  = 3000;
    hold_span = 6000;
    @(negedge clk);
    send_job(0, 0, 1'b0);
    send_job(1, 0, 1'b0);
    send_job(2, 1, 1'b0);
    send_job(3, 1, 1'b0);
    send_job(4, 0, 1'b0);
    send_job(5, 2, 1'b0);
    wait_loaded(2 * Jobs);
    check(loaded_count == 2 * Jobs, $sformatf(
          "%0d of %0d cubes loaded with taken buffers", loaded_count - Jobs, Jobs));
    check(read_done_count == 2 * Jobs, $sformatf("%0d cube read completions", read_done_count));
    check(release_count == 2, "second buffer release");
    check(wait_clocks > 3000, $sformatf("%0d clocks waited on a taken buffer", wait_clocks));
    check(filled_while_taken == 0, $sformatf(
          "%0d fill requests to a lane whose buffer was taken", filled_while_taken));
    for (int unsigned lane = 0; lane < Lanes; lane++) free_at[lane] = 0;
    repeat (5) @(posedge clk);
    check(single_events == 0 && double_events == 0, $sformatf(
          "%0d corrected and %0d uncorrectable errors reported before any flip",
          single_events,
          double_events
          ));

    // two flipped bits in the last word of cube 0, read while the unpacker holds it and cube 1
    // waits behind it
    hold_min = 0;
    records[4].valid = 1'b1;
    records[4].bands = 9'd32;
    records[5].valid = 1'b1;
    records[5].bands = 9'd32;
    records[6].valid = 1'b1;
    records[6].bands = 9'd32;
    flip_beat = CubeBeats - 1;
    flip_index = 0;
    @(negedge clk);
    send_job(0, 0, 1'b1, 3'd4);
    send_job(1, 1, 1'b0, 3'd5);
    wait_loaded(2 * Jobs + 2);
    check(flips_done == 1 && !flip_unpacker_idle && flip_head_valid && flip_head_tag == 3'd5,
          "word of cube 0 flipped while the unpacker held it with cube 1 at its head");
    check(loaded_count == 2 * Jobs + 2, "cubes 0 and 1 loaded after the flip");
    check(double_events == 1 && single_events == 0, $sformatf(
          "%0d uncorrectable and %0d corrected errors for one word", double_events, single_events));
    check(double_tagged && double_tag == 3'd4, $sformatf(
          "error logged with tag %0d (tagged %0d), expected the tag of cube 0",
          double_tag,
          double_tagged
          ));

    // two flipped bits in the first word of cube 2, staged while the unpacker waits for lane 2
    @(negedge clk);
    buffer_free[2] = 1'b0;
    free_at[2] = '1;
    flip_beat = 0;
    flip_index = 2;
    send_job(2, 2, 1'b1, 3'd6);
    send_job(3, 3, 1'b0, 3'd5);
    while (flips_done < 2 && cycle < 600000) @(posedge clk);
    repeat (2000) @(posedge clk);
    check(flips_done == 2 && flip_unpacker_idle && flip_head_valid && flip_head_tag == 3'd6,
          "word of cube 2 flipped while the unpacker waited for its lane buffer");
    check(double_events == 1 && loaded_count == 2 * Jobs + 2,
          "nothing read or loaded while lane 2 is taken");
    free_at[2] = 0;
    wait_loaded(2 * Jobs + 4);
    check(loaded_count == 2 * Jobs + 4, "cubes 2 and 3 loaded after the lane was freed");
    check(double_events == 2 && single_events == 0, $sformatf(
          "%0d uncorrectable and %0d corrected errors for two words", double_events, single_events
          ));
    check(double_tagged && double_tag == 3'd6, $sformatf(
          "error logged with tag %0d (tagged %0d), expected the tag of cube 2",
          double_tag,
          double_tagged
          ));
    check(read_done_count == 2 * Jobs + 4 && release_count == 2,
          "read completions and no release for the tagged cubes");

    // two flipped bits in the last leaf word of cube 4, swept on lane 0 while cube 5 is unpacked
    // into lane 1 and cube 1 waits behind it
    @(negedge clk);
    leaf_flip_address = LeafWords - 1;
    leaf_flip_lane = 0;
    send_job(4, 0, 1'b1, 3'd4);
    send_job(5, 1, 1'b0, 3'd5);
    send_job(1, 2, 1'b0, 3'd6);
    wait_loaded(2 * Jobs + 7);
    check(leaf_flips_done == 1 && leaf_flip_reads == 1, $sformatf(
          "%0d leaf words flipped and %0d of them read", leaf_flips_done, leaf_flip_reads));
    check(
        leaf_flip_swept && leaf_flip_sweep_tag == 3'd4 && leaf_flip_head_valid
          && leaf_flip_head_tag != 3'd4,
        "last leaf of cube 4 read by its sweep with another cube at the unpacker");
    check(loaded_count == 2 * Jobs + 7, "cubes 4, 5 and 1 loaded after the leaf flip");
    check(double_events == 3 && single_events == 0, $sformatf(
          "%0d uncorrectable and %0d corrected errors for three words", double_events, single_events
          ));
    check(double_tagged && double_tag == 3'd4, $sformatf(
          "leaf error logged with tag %0d (tagged %0d), expected the tag of cube 4",
          double_tag,
          double_tagged
          ));

    // two flipped bits in the first leaf word of cube 3, swept on lane 3 behind cube 0 on lane 0
    @(negedge clk);
    leaf_flip_address = 0;
    leaf_flip_lane = 3;
    send_job(0, 0, 1'b0, 3'd5);
    send_job(3, 3, 1'b1, 3'd6);
    send_job(2, 1, 1'b0, 3'd4);
    wait_loaded(2 * Jobs + 10);
    check(leaf_flips_done == 2 && leaf_flip_reads == 2, $sformatf(
          "%0d leaf words flipped and %0d of them read", leaf_flips_done, leaf_flip_reads));
    check(leaf_flip_swept && leaf_flip_sweep_tag == 3'd6, "first leaf of cube 3 read by its sweep");
    check(loaded_count == 2 * Jobs + 10, "cubes 0, 3 and 2 loaded after the leaf flip");
    check(double_events == 4 && single_events == 0, $sformatf(
          "%0d uncorrectable and %0d corrected errors for four words", double_events, single_events
          ));
    check(double_tagged && double_tag == 3'd6, $sformatf(
          "leaf error logged with tag %0d (tagged %0d), expected the tag of cube 3",
          double_tag,
          double_tagged
          ));

    // a staging word of cube 5 and a leaf word of cube 4, swept on lane 0, uncorrectable in one
    // clock: both cubes take the load error, the error counts once and both tags are named
    @(negedge clk);
    collide = 1'b1;
    flip_beat = 4;
    flip_index = 5;
    named_tags = '0;
    send_job(4, 0, 1'b1, 3'd4);
    send_job(5, 1, 1'b1, 3'd5);
    wait_loaded(2 * Jobs + 12);
    collide = 1'b0;
    check(flips_done == 3 && collide_marks == 1, $sformatf(
          "staging word of cube 5 flipped (%0d flips) and read during the sweep of cube 4 (%0d)",
          flips_done,
          collide_marks
          ));
    check(collisions == 1, $sformatf(
          "%0d clocks with staging and leaf errors of two cubes", collisions));
    check(loaded_count == 2 * Jobs + 12, "cubes 4 and 5 loaded after the collision");
    check(double_events == 5 && single_events == 0, $sformatf(
          "%0d uncorrectable and %0d corrected errors after the collision",
          double_events,
          single_events
          ));
    check(named_tags == 8'b0011_0000, $sformatf(
          "tags %b named after the collision, expected those of cubes 4 and 5", named_tags));
    // abort while the first cube is read and three more wait behind it
    @(negedge clk);
    begin
      int unsigned first_burst;
      first_burst = burst_serial;
      for (int unsigned lane = 0; lane < Lanes; lane++) send_job(lane, lane, 1'b0);
      while (burst_serial < first_burst + 24 && cycle < 600000) @(negedge clk);
    end
    abort_and_drain("abort in reads", 1'b0);
    load_after_abort("abort in reads");

    // abort while a sweep runs and the next cube is unpacked
    @(negedge clk);
    for (int unsigned lane = 0; lane < Lanes; lane++) send_job(lane, lane, 1'b0);
    while (!(dut.sweep_busy && dut.u_sweep.read_count_q > 2000) && cycle < 600000) @(negedge clk);
    check(!dut.unpack_idle, "abort in a sweep: another cube is being unpacked");
    abort_and_drain("abort in a sweep", 1'b0);
    load_after_abort("abort in a sweep");

    // abort in the clock of FillDone, so the swept cube is never reported
    @(negedge clk);
    for (int unsigned lane = 0; lane < Lanes; lane++) send_job(lane, lane, 1'b0);
    while (!(dut.sweep_busy && dut.u_sweep.fill_o.kind == FillDone) && cycle < 600000) begin
      @(negedge clk);
    end
    check(!dut.unpack_idle || dut.unpack_valid || dut.job_queued,
          "abort at FillDone: another cube held by the loader");
    abort_and_drain("abort at FillDone", 1'b0, 1'b0);
    load_after_abort("abort at FillDone");

    // abort while an address waits for ar_ready, which must stay up until it is taken
    @(negedge clk);
    send_job(0, 0, 1'b0);
    send_job(1, 1, 1'b0);
    while (ar_queue.size() < 3 && cycle < 600000) @(negedge clk);
    ar_blocked = 1'b1;
    @(negedge clk);
    while (!axi_req.ar_valid && cycle < 600000) @(negedge clk);
    abort_and_drain("abort with a stalled address", 1'b1);
    load_after_abort("abort with a stalled address");

    // abort of an idle loader
    @(negedge clk);
    abort_and_drain("abort when idle", 1'b0, 1'b0);

    repeat (5) @(posedge clk);
    check(idle, "idle at the end");
    check(idle_busy == 0, $sformatf("%0d clocks idle while holding work", idle_busy));
    check(busy_clocks > 0 && idle_clocks > 0 && busy_clocks + idle_clocks >= cycle - 20, $sformatf(
          "idle %0d and busy %0d clocks of %0d", idle_clocks, busy_clocks, cycle));
    check(max_outstanding <= Cfg.lpddr_max_reads, $sformatf(
          "%0d bursts outstanding at most", max_outstanding));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
