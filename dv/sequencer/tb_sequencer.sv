module tb;

  import lmj_pkg::*;

  localparam int unsigned Coefs = CubeCoefs;
  localparam int unsigned MaxCycles = 4_000_000;

  typedef struct {
    int base;
    int size;
    int mask;
    int index;
  } model_frame_t;

  logic clk;
  logic rst_n;
  logic start;
  cube_job_t job;
  logic [PlaneWidth-1:0] top_planes;
  logic [InitialSets*PlaneWidth-1:0] roots;
  logic stop;
  logic dec_valid;
  logic dec_ready;
  decision_t dec;
  logic leaf_req;
  logic [LeafAddrWidth-1:0] leaf_addr;
  logic [LeafWordWidth-1:0] leaf_rdata;
  logic octree_req;
  logic [OctreeAddrWidth-1:0] octree_addr;
  logic [OctreeWordWidth-1:0] octree_rdata;
  logic busy;

  // cube under test
  int unsigned magnitude[Coefs];
  bit sign[Coefs];
  logic [LeafWordWidth-1:0] leaf_mem[LeafWords];
  logic [OctreeWordWidth-1:0] octree_mem[OctreeWords];
  int unsigned subband_planes[Subbands];

  // reference decisions
  decision_t expected[$];
  int queues[5][$];
  int lsp[$];
  model_frame_t stack[$];

  int unsigned rng_state;
  int passed;
  int failed;
  int ready_percent;
  int stop_delay;

  logic ecc_single;
  logic ecc_double;

  lmj_sequencer u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .job_i         (job),
      .top_planes_i  (top_planes),
      .roots_i       (roots),
      .stop_i        (stop),
      .dec_valid_o   (dec_valid),
      .dec_ready_i   (dec_ready),
      .dec_o         (dec),
      .leaf_req_o    (leaf_req),
      .leaf_addr_o   (leaf_addr),
      .leaf_rdata_i  (leaf_rdata),
      .octree_req_o  (octree_req),
      .octree_addr_o (octree_addr),
      .octree_rdata_i(octree_rdata),
      .busy_o        (busy),
      .ecc_single_o  (ecc_single),
      .ecc_double_o  (ecc_double)
  );

  // nothing flips a stored bit here, so no memory error may be reported
  assert_no_ecc_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_single === 1'b0 && ecc_double === 1'b0)
  else $error("memory error reported");

  initial clk = 1'b0;
  always #5 clk = !clk;

  // store model, one clock read latency
  always_ff @(posedge clk) begin
    if (leaf_req) begin
      leaf_rdata <= leaf_mem[leaf_addr];
    end
    if (octree_req) begin
      octree_rdata <= octree_mem[octree_addr];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && leaf_req && $isunknown(leaf_addr)) begin
      $error("leaf read address unknown");
    end
    if (rst_n && octree_req && (octree_addr >= OctreeAddrWidth'(OctreeWords))) begin
      $error("octree read past the store");
    end
  end

  bit trace;

  always @(posedge clk) begin
    if (trace && octree_req) $display("%0t octree read %0d", $time, octree_addr);
    if (trace && leaf_req) $display("%0t leaf read %0d", $time, leaf_addr);
    if (trace && u_dut.item_valid && u_dut.item_ready) begin
      $display("%0t item %p", $time, u_dut.item);
    end
  end

  function automatic int unsigned random_next();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned planes_of(int unsigned value);
    int unsigned count = 0;
    while (value != 0) begin
      count++;
      value >>= 1;
    end
    return count;
  endfunction

  // list position of the subband holding a coefficient address
  function automatic int subband_at(int address);
    if (address < 256) return address / 32;
    if (address < 2048) return 8 + (address - 256) / 256;
    return 15 + (address - 2048) / 2048;
  endfunction

  function automatic int unsigned set_planes(int base, int size);
    int unsigned largest = 0;
    /*verilator unroll_disable*/
    for (int index = base; index < base + size; index++) begin
      if (magnitude[index] > largest) largest = magnitude[index];
    end
    return planes_of(largest);
  endfunction

  function automatic longint unsigned octree_word(int base, int child_size);
    longint unsigned word = 0;
    /*verilator unroll_disable*/
    for (int child = 0; child < 8; child++) begin
      word |= longint'(set_planes(base + child * child_size, child_size)) << (5 * child);
    end
    return word;
  endfunction

  // leaf, octree and root contents from the coefficients
  task automatic build_store();
    int base;
    /*verilator unroll_disable*/
    for (int word = 0; word < LeafWords; word++) begin
      for (int child = 0; child < 4; child++) begin
        leaf_mem[word][20*child+:20] = {sign[4*word+child], 19'(magnitude[4*word+child])};
      end
    end
    /*verilator unroll_disable*/
    for (int t = 0; t < 8; t++) begin
      octree_mem[t] = 40'(octree_word(32 * t, 4));
    end
    /*verilator unroll_disable*/
    for (int t = 8; t < 15; t++) begin
      base = 256 + 256 * (t - 8);
      octree_mem[8+9*(t-8)] = 40'(octree_word(base, 32));
      /*verilator unroll_disable*/
      for (int c1 = 0; c1 < 8; c1++) begin
        octree_mem[8+9*(t-8)+1+c1] = 40'(octree_word(base + 32 * c1, 4));
      end
    end
    /*verilator unroll_disable*/
    for (int t = 15; t < 22; t++) begin
      base = 2048 + 2048 * (t - 15);
      octree_mem[71+73*(t-15)] = 40'(octree_word(base, 256));
      /*verilator unroll_disable*/
      for (int c1 = 0; c1 < 8; c1++) begin
        octree_mem[71+73*(t-15)+1+c1] = 40'(octree_word(base + 256 * c1, 32));
        /*verilator unroll_disable*/
        for (int c2 = 0; c2 < 8; c2++) begin
          octree_mem[71+73*(t-15)+9+8*c1+c2] = 40'(octree_word(base + 256 * c1 + 32 * c2, 4));
        end
      end
    end
    top_planes = '0;
    /*verilator unroll_disable*/
    for (int t = 0; t < Subbands; t++) begin
      if (t < 8) subband_planes[t] = set_planes(32 * t, 32);
      else if (t < 15) subband_planes[t] = set_planes(256 + 256 * (t - 8), 256);
      else subband_planes[t] = set_planes(2048 + 2048 * (t - 15), 2048);
      roots[t*PlaneWidth+:PlaneWidth] = PlaneWidth'(subband_planes[t]);
      if (subband_planes[t] > top_planes) top_planes = PlaneWidth'(subband_planes[t]);
    end
  endtask

  // reference model of the coding algorithm
  function automatic bit significant(int base, int size, int plane);
    return set_planes(base, size) > plane;
  endfunction

  function automatic int size_index(int size);
    case (size)
      1: return 0;
      4: return 1;
      32: return 2;
      256: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic int group_first_context(int child_size);
    case (child_size)
      1: return 1;
      4: return 10;
      32: return 31;
      default: return 52;
    endcase
  endfunction

  function automatic void expect_decision(dec_kind_e kind, bit value, int context_value,
                                          bit new_significant, bit refine_one, int address,
                                          int plane);
    decision_t item;
    item = '0;
    item.kind = kind;
    item.bit_value = value;
    item.context_index = AcContextWidth'(context_value);
    item.new_significant = new_significant;
    item.refine_one = refine_one;
    if (new_significant || refine_one) begin
      item.subband = SubbandWidth'(subband_at(address));
      item.plane   = PlaneWidth'(plane);
    end
    expected.push_back(item);
  endfunction

  function automatic void new_pixel(int address, int plane);
    expect_decision(DecBypass, sign[address], 0, 1'b1, 1'b0, address, plane);
    lsp.push_back(address);
  endfunction

  // group significance of a significant set, pushed as a frame for its children
  function automatic void open_set(int base, int size, int plane);
    model_frame_t frame;
    int children;
    int child_size;
    int count;
    bit child_significant;
    children = (size == 4) ? 4 : 8;
    child_size = size / children;
    count = 0;
    frame.base = base;
    frame.size = size;
    frame.mask = 0;
    frame.index = 0;
    for (int child = 0; child < children; child++) begin
      child_significant = significant(base + child * child_size, child_size, plane);
      if (!(child == children - 1 && count == 0)) begin
        expect_decision(DecContext, child_significant, group_first_context(child_size
                        ) + ((child == 0) ? 0 : (child == 1) ? 1 + ((count > 2) ? 2 : count) :
                             3 + 3 * (child - 2) + ((count > 2) ? 2 : count)),
                        1'b0, 1'b0, base, plane);
      end
      if (child_significant) begin
        frame.mask |= 1 << child;
        count++;
      end
    end
    stack.push_back(frame);
  endfunction

  function automatic void code_set(int base, int size, int plane);
    model_frame_t frame;
    int children;
    int child_size;
    int child_base;
    open_set(base, size, plane);
    while (stack.size() != 0) begin
      frame = stack[$];
      children = (frame.size == 4) ? 4 : 8;
      if (frame.index == children) begin
        void'(stack.pop_back());
        continue;
      end
      stack[$].index = frame.index + 1;
      child_size = frame.size / children;
      child_base = frame.base + frame.index * child_size;
      if (!frame.mask[frame.index]) begin
        queues[size_index(child_size)].push_back(child_base);
      end else if (child_size == 1) begin
        new_pixel(child_base, plane);
      end else begin
        open_set(child_base, child_size, plane);
      end
    end
  endfunction

  function automatic void model_cube(int last_plane);
    int sizes[5] = '{1, 4, 32, 256, 2048};
    int pending[$];
    int old;
    bit set_significant;
    expected.delete();
    lsp.delete();
    for (int index = 0; index < 5; index++) queues[index].delete();
    for (int t = 0; t < 8; t++) queues[2].push_back(32 * t);
    for (int t = 8; t < 15; t++) queues[3].push_back(256 + 256 * (t - 8));
    for (int t = 15; t < 22; t++) queues[4].push_back(2048 + 2048 * (t - 15));
    if (top_planes != 0 && int'(top_planes) > last_plane) begin
      for (int plane = int'(top_planes) - 1; plane >= last_plane; plane--) begin
        old = lsp.size();
        /*verilator unroll_disable*/
        for (int index = 0; index < 5; index++) begin
          pending = queues[index];
          queues[index].delete();
          foreach (pending[entry]) begin
            set_significant = significant(pending[entry], sizes[index], plane);
            expect_decision(DecContext, set_significant, 0, 1'b0, 1'b0, pending[entry], plane);
            if (!set_significant) begin
              queues[index].push_back(pending[entry]);
            end else if (sizes[index] == 1) begin
              new_pixel(pending[entry], plane);
            end else begin
              code_set(pending[entry], sizes[index], plane);
            end
          end
        end
        expect_decision(DecPassEnd, 1'b0, 0, 1'b0, 1'b0, 0, plane);
        for (int entry = 0; entry < old; entry++) begin
          expect_decision(DecBypass, magnitude[lsp[entry]][plane], 0, 1'b0,
                          magnitude[lsp[entry]][plane], lsp[entry], plane);
        end
        expect_decision(DecPassEnd, 1'b0, 0, 1'b0, 1'b0, 0, plane);
      end
    end
    expect_decision(DecCubeEnd, 1'b0, 0, 1'b0, 1'b0, 0, 0);
  endfunction

  // decisions up to and including the given pass end of the model's stream
  function automatic int pass_end_position(int count);
    int seen = 0;
    foreach (expected[index]) begin
      if (expected[index].kind == DecPassEnd) begin
        seen++;
        if (seen == count) return index + 1;
      end
    end
    return expected.size();
  endfunction

  // cube fills
  task automatic fill_zero();
    for (int index = 0; index < Coefs; index++) begin
      magnitude[index] = 0;
      sign[index] = 1'b0;
    end
  endtask

  task automatic fill_random(int percent, int max_bits);
    int unsigned bits;
    fill_zero();
    for (int index = 0; index < Coefs; index++) begin
      if (int'(random_next() % 100) < percent) begin
        bits = 1 + random_next() % max_bits;
        magnitude[index] = random_next() & ((1 << bits) - 1);
        sign[index] = (magnitude[index] != 0) && random_next() [0];
      end
    end
  endtask

  // coarse subbands larger, as after a transform
  task automatic fill_wavelet();
    int t;
    int unsigned bits;
    fill_zero();
    for (int index = 0; index < Coefs; index++) begin
      t = subband_at(index);
      bits = (t == 0) ? 16 : (t < 8) ? 11 : (t < 15) ? 8 : 5;
      bits = 1 + random_next() % bits;
      magnitude[index] = random_next() & ((1 << bits) - 1);
      sign[index] = (magnitude[index] != 0) && random_next() [0];
    end
  endtask

  // run one cube against the model
  task automatic run_cube(string name, mode_e mode, int quality, int stop_after, bit report_rate);
    int received;
    int cycles;
    int mismatches;
    bit done;
    int last_plane;
    int pass_ends;
    int idle_run;
    int start_idle;
    int plane_idle;
    int steady_idle;
    dec_kind_e last_kind;
    build_store();
    last_plane = (mode == ModeFixedQuality) ? quality : 0;
    model_cube(last_plane);
    job = '0;
    job.mode = mode;
    job.quality_plane = PlaneWidth'(quality);
    received = 0;
    cycles = 0;
    mismatches = 0;
    done = 1'b0;
    pass_ends = 0;
    idle_run = 0;
    start_idle = 0;
    plane_idle = 0;
    steady_idle = 0;
    last_kind = DecContext;

    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!done && cycles < MaxCycles) begin
      dec_ready = (int'(random_next() % 100) < ready_percent);
      @(posedge clk);
      cycles++;

      // idle clocks, by the decision that ends them
      if (dec_ready && !dec_valid) idle_run++;
      if (dec_valid && dec_ready) begin
        if (received == 0) start_idle += idle_run;
        else if (last_kind == DecPassEnd && pass_ends % 2 == 0) plane_idle += idle_run;
        else steady_idle += idle_run;
        idle_run = 0;
        if (dec.kind == DecPassEnd) pass_ends++;
        last_kind = dec.kind;

        if (received >= expected.size()) begin
          mismatches++;
          done = 1'b1;
        end else if (dec !== expected[received]) begin
          if (mismatches < 5) begin
            $display("%s: decision %0d is %p, expected %p", name, received, dec,
                     expected[received]);
          end
          mismatches++;
        end
        received++;
        if (dec.kind == DecCubeEnd) done = 1'b1;
      end
      if (stop_after >= 0 && received >= stop_after) begin
        // the coder sees its stop point some clocks late and stays ready
        repeat (stop_delay) begin
          @(negedge clk);
          @(posedge clk);
          if (dec_valid && dec_ready) received++;
        end
        @(negedge clk);
        stop = 1'b1;
        @(posedge clk);
        if (dec_valid && dec_ready) received++;
        @(negedge clk);
        stop = 1'b0;
        dec_ready = 1'b0;
        break;
      end
      @(negedge clk);
    end
    dec_ready = 1'b0;

    if (stop_after >= 0) begin
      repeat (4) @(negedge clk);
      if (busy || dec_valid) begin
        $display("%s: still busy after stop", name);
        failed++;
      end else begin
        $display("%s: abandoned after %0d decisions", name, received);
        passed++;
      end
    end else if (mismatches == 0 && received == expected.size() && !busy) begin
      passed++;
      if (report_rate) begin
        $display("%s: %0d decisions in %0d clocks, %0.3f decisions per clock, top %0d", name,
                 received, cycles, real'(received) / real'(cycles), top_planes);
        $display("%s: steady state %0d decisions in %0d clocks, %0.4f decisions per clock", name,
                 received, received + steady_idle, real'(received) / real'(received + steady_idle));
        $display("%s: %0d idle clocks at the cube start and %0d at %0d plane starts", name,
                 start_idle, plane_idle, pass_ends / 2 - 1);
        if (steady_idle == 0) begin
          passed++;
        end else begin
          $display("%s: FAILED, %0d idle clocks in steady state, one decision per clock required",
                   name, steady_idle);
          failed++;
        end
      end else begin
        $display("%s: %0d decisions match, top %0d, last plane %0d", name, received, top_planes,
                 last_plane);
      end
    end else begin
      $display("%s: FAILED, %0d of %0d decisions, %0d mismatches, busy %0b", name, received,
               expected.size(), mismatches, busy);
      failed++;
    end
  endtask

  initial begin
    int unsigned seed;
    int hot;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 32'h9e37_79b9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    passed = 0;
    failed = 0;
    ready_percent = 100;
    stop_delay = 0;
    start = 1'b0;
    stop = 1'b0;
    dec_ready = 1'b0;
    job = '0;
    roots = '0;
    top_planes = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    fill_zero();
    run_cube("zero cube", ModeLossless, 0, -1, 1'b0);

    fill_zero();
    hot = Coefs - 1 - int'(random_next() % 2048);
    magnitude[hot] = 1451;
    sign[hot] = 1'b1;
    run_cube("hot pixel in subband 21", ModeLossless, 0, -1, 1'b0);

    fill_zero();
    magnitude[Coefs-1] = 1;
    run_cube("unit pixel at the last address", ModeLossless, 0, -1, 1'b0);

    fill_zero();
    magnitude[31] = 524287;
    run_cube("full-scale pixel in subband 0", ModeLossless, 0, -1, 1'b0);

    ready_percent = 100;
    fill_random(100, 12);
    run_cube("dense cube", ModeLossless, 0, -1, 1'b1);

    fill_random(3, 14);
    run_cube("sparse cube", ModeLossless, 0, -1, 1'b1);

    fill_wavelet();
    run_cube("wavelet-like cube", ModeLossless, 0, -1, 1'b1);

    ready_percent = 60;
    fill_random(100, 12);
    run_cube("dense cube, coder stalls", ModeLossless, 0, -1, 1'b0);

    fill_random(5, 19);
    run_cube("sparse full-scale cube, coder stalls", ModeLossless, 0, -1, 1'b0);

    fill_random(100, 12);
    build_store();
    run_cube("dense cube, first three planes", ModeFixedQuality, int'(top_planes) - 3, -1, 1'b0);

    fill_random(2, 16);
    build_store();
    run_cube("sparse cube, first two planes", ModeFixedQuality, int'(top_planes) - 2, -1, 1'b0);

    fill_random(40, 10);
    run_cube("fixed rate mode codes to plane 0", ModeFixedRate, 7, -1, 1'b0);

    fill_random(50, 6);
    run_cube("quality plane above the top", ModeFixedQuality, 9, -1, 1'b0);

    ready_percent = 90;
    fill_random(100, 12);
    run_cube("dense cube stopped early", ModeLossless, 0, 3000, 1'b0);

    fill_wavelet();
    run_cube("cube after a stop", ModeLossless, 0, -1, 1'b0);

    ready_percent = 100;
    for (int pass_end = 1; pass_end <= 5; pass_end += 2) begin
      for (int delay = 0; delay < 12; delay += 1 + pass_end) begin
        stop_delay = delay;
        fill_random(30, 13);
        build_store();
        model_cube(0);
        run_cube($sformatf("stop %0d clocks after pass end %0d", delay, pass_end), ModeLossless, 0,
                 pass_end_position(pass_end), 1'b0);
      end
    end
    stop_delay = 0;

    fill_random(8, 14);
    run_cube("cube after stops at pass ends", ModeLossless, 0, -1, 1'b0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("sequencer test failed");
    $finish;
  end

endmodule
