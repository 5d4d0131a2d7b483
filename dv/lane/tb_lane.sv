module tb_lane;
  import lmj_pkg::*;

  import "DPI-C" function int lmj_tb_make_cube(
    input int kind,
    input int seed,
    input int param
  );
  import "DPI-C" function int lmj_tb_encode(
    input int id,
    input int mode,
    input int cap_bytes,
    input int quality_plane,
    input int slot_bytes,
    input int load_error
  );
  import "DPI-C" function int lmj_tb_leaf(
    input int id,
    input int word,
    input int part
  );
  import "DPI-C" function int lmj_tb_octree(
    input int id,
    input int word,
    input int part
  );
  import "DPI-C" function int lmj_tb_root(
    input int id,
    input int subband
  );
  import "DPI-C" function int lmj_tb_top(input int id);
  import "DPI-C" function int lmj_tb_result(
    input int id,
    input int field
  );
  import "DPI-C" function int lmj_tb_stream_byte(
    input int id,
    input int index
  );
  import "DPI-C" function int lmj_tb_record_byte(
    input int id,
    input int index
  );
  import "DPI-C" function int lmj_tb_points(input int id);
  import "DPI-C" function int lmj_tb_prefix_record(
    input int id,
    input int kept
  );
  import "DPI-C" function int lmj_tb_prefix_byte(
    input int id,
    input int index
  );
  import "DPI-C" function void lmj_tb_capture(
    input int id,
    input int index,
    input int value
  );
  import "DPI-C" function int lmj_tb_decode_captured(
    input int id,
    input int length,
    input int top_planes,
    input int passes
  );

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned HullBytes = Cfg.hull_record_bytes;
  localparam longint unsigned TimeoutCycles = 64'd20_000_000;
  localparam int unsigned SlotBase = 32'h1000_0000;
  localparam int unsigned SlotStride = 32'h0010_0000;
  localparam int unsigned LosslessSlot = 409_600;
  localparam logic [31:0] NoCap = 32'hffff_ffff;
  // the specification's lane time per cube at 100 Msamples/s
  localparam longint unsigned BudgetClocks = 64'd218_000;

  // result fields of the model
  localparam int FieldStream = 0;
  localparam int FieldPasses = 1;
  localparam int FieldTop = 2;
  localparam int FieldFlags = 3;
  localparam int FieldRecord = 4;
  localparam int FieldDecisions = 5;
  localparam int FieldOverflow = 7;

  // cube kinds of the model
  localparam int KindRandom = 0;
  localparam int KindScene = 1;
  localparam int KindZero = 2;
  localparam int KindHot = 3;
  localparam int KindSparse = 4;

  // where an abort case pulls the abort, and the cube that it drops as well
  localparam int AbortNone = 0;
  localparam int AbortBurst = 1;
  localparam int AbortNextLoaded = 2;
  localparam int AbortRecordWrite = 3;
  localparam int AbortHullSend = 4;
  localparam int AbortHullHeld = 5;
  localparam int AbortLoad = 6;
  localparam int AbortSlotEnd = 7;
  localparam int AbortCompanion = 8;

  // stream writer and pass recorder states seen by the abort triggers
  localparam int WriterRecord = 3;
  localparam int WriterFinish = 4;
  localparam int RecorderPoints = 13;

  typedef struct {
    string name;
    int kind;
    int seed;
    int param;
    mode_e mode;
    logic [31:0] cap_bytes;
    int quality_plane;
    int slot_bytes;
    bit load_error;
    bit measure;
    int point_flips;
    int abort_when;
    weight_t weight;
  } case_t;

  typedef struct {
    int index;
    int id;
    logic [31:0] slot_addr;
    longint unsigned load_cycle;
  } active_t;

  typedef struct {
    int beats;
    weight_t weight;
  } hull_record_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    logic [AxiAddrWidth-1:0] addr;
    int beats_left;
    int beat;
  } burst_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned due;
  } response_t;

  logic clk;
  logic rst_n;
  fill_req_t fill;
  fill_rsp_t fill_rsp;
  logic loaded_valid;
  loaded_cube_t loaded;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic done_valid;
  logic done_ready;
  cube_done_t done;
  logic busy;
  logic abort_pulse;
  logic abort;
  logic hull_valid;
  logic hull_ready;
  hull_beat_t hull;

`ifdef LMJ_TB_CODER
  // the coder alone, with the model's decisions in place of the sequencer
  logic start;
  cube_job_t start_job;
  logic [PlaneWidth-1:0] start_top;
  logic start_error;
  logic dec_valid;
  logic dec_ready;
  decision_t dec;
  logic stop;

  lmj_lane_coder #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .start_i(start),
      .abort_i(abort),
      .job_i(start_job),
      .top_planes_i(start_top),
      .load_error_i(start_error),
      .dec_valid_i(dec_valid),
      .dec_ready_o(dec_ready),
      .dec_i(dec),
      .stop_o(stop),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .hull_valid_o(hull_valid),
      .hull_ready_i(hull_ready),
      .hull_o(hull),
      .busy_o(busy),
      .ecc_single_o(coder_ecc_single),
      .ecc_double_o(coder_ecc_double)
  );

  logic coder_ecc_single;
  logic coder_ecc_double;

  // no abort case runs on the coder alone
  assign abort = abort_pulse;

  // nothing flips a stored bit in this variant, so no memory error may be reported
  assert_no_ecc_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    coder_ecc_single === 1'b0 && coder_ecc_double === 1'b0)
  else $error("memory error reported");
`else
  lmj_pkg::ecc_event_t ecc_event;

  lmj_lane #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .abort_i(abort),
      .fill_i(fill),
      .fill_rsp_o(fill_rsp),
      .loaded_valid_i(loaded_valid),
      .loaded_i(loaded),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .hull_valid_o(hull_valid),
      .hull_ready_i(hull_ready),
      .hull_o(hull),
      .busy_o(busy),
      .ecc_o(ecc_event)
  );

  // The slot-end case pulls the abort in the clock in which a byte reaches the slot end, which
  // only the coder's own stage 2 shows.
  bit abort_at_slot_end = 1'b0;
  assign abort = abort_pulse || (abort_at_slot_end && dut.u_coder.u_coder.s2_active
      && dut.u_coder.u_coder.reached);

`endif

  // two time units a clock, so no time scale is needed
  initial clk = 1'b0;
  always #1 clk = ~clk;

  int passed = 0;
  int failed = 0;
  int protocol_errors = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // bus rule checks count once per cube, a violation is reported where it happens
  function automatic void rule(input bit ok, input string what);
    if (!ok) begin
      protocol_errors++;
      if (protocol_errors <= 20) $display("FAIL %s", what);
    end
  endfunction

  // seeded generators, one per process so that every simulator draws the same values
  logic [31:0] aw_random = 32'h1234_5678;
  logic [31:0] w_random = 32'h9abc_def1;
  logic [31:0] b_random = 32'h2468_ace1;
  logic [31:0] done_random = 32'h1357_9bdf;
  logic [31:0] load_random = 32'h0f1e_2d3c;
  logic [31:0] case_random = 32'h5eed_0001;
  logic [31:0] hull_random = 32'h4a11_b0a7;
  logic [31:0] abort_random = 32'h0ab0_47ed;
  logic [31:0] weight_random = 32'h77e1_9a3d;

  function automatic int unsigned draw(ref logic [31:0] state, input int unsigned limit);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state % limit;
  endfunction

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // test cases
  case_t cases[$];
  active_t active[$];
  int done_count = 0;
  int loaded_count = 0;
  bit fast_slave = 1'b1;

  task automatic add_case(input string name, input int kind, input int seed, input int param,
                          input mode_e mode, input logic [31:0] cap_bytes, input int quality_plane,
                          input int slot_bytes, input bit load_error, input bit measure,
                          input int point_flips = 0, input int abort_when = AbortNone);
    case_t c;
    c.name = name;
    c.kind = kind;
    c.seed = seed;
    c.param = param;
    c.mode = mode;
    c.cap_bytes = cap_bytes;
    c.quality_plane = quality_plane;
    c.slot_bytes = slot_bytes;
    c.load_error = load_error;
    c.measure = measure;
    c.point_flips = point_flips;
    c.abort_when = abort_when;
    // every cube's priority differs from the one before, so a stale priority is seen
    c.weight = weight_t'(draw(weight_random, Weights));
    if (cases.size() != 0 && c.weight == cases[$].weight) c.weight = c.weight + 1'b1;
    cases.push_back(c);
  endtask

  // lpddr write slave
  burst_t bursts[$];
  response_t responses[$];
  logic [7:0] memory[longint];
  int outstanding = 0;
  logic done_seen = 1'b0;

  // Every cube in the lane at an abort is dropped. Until the lane is idle again only the
  // coding cube's writes already handed on may still reach its slot.
  bit draining = 1'b0;
  int aborts = 0;
  bit aborted_tags[int];
  bit drain_slot_valid = 1'b0;
  longint drain_slot_addr;
  longint drain_slot_bytes;
  bit hull_open = 1'b0;
  bit hull_open_at_abort = 1'b0;
  tag_t hull_tag;
  int hull_beats = 0;
  weight_t hull_weight;
  hull_record_t hull_records[$];
  // the allocator takes every beat, holds every beat, or takes one in four
  localparam int HullReady = 0;
  localparam int HullHeld = 1;
  localparam int HullSlow = 2;
  int hull_mode = HullReady;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rsp <= '0;
      bursts.delete();
      responses.delete();
      outstanding = 0;
    end else begin
      // the lane withdraws an address that was not taken, and raises none until it is idle
      if (abort || draining) rule(!axi_req.aw_valid, "no address raised from the abort clock on");
      // busy falls only after the last response of every write taken from the lane
      if (!busy)
        rule(outstanding == 0 && bursts.size() == 0, $sformatf(
             "lane idle with %0d writes open", outstanding));

      // done must wait for every write response
      if (done_valid && !done_seen) begin
        rule(outstanding == 0 && bursts.size() == 0 && responses.size() == 0, $sformatf(
             "done after the last write response (%0d open)", outstanding));
      end
      done_seen <= done_valid;

      // address
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t b;
        b.id = axi_req.aw.id;
        b.addr = axi_req.aw.addr;
        b.beats_left = int'(axi_req.aw.len) + 1;
        b.beat = 0;
        rule(axi_req.aw.burst == AxiBurstIncr && axi_req.aw.size == AxiSize16, $sformatf(
             "burst type and size at %h", axi_req.aw.addr));
        rule(
            (axi_req.aw.addr & 32'hf) == 0 && ((axi_req.aw.addr & 32'hfff) + (int'(axi_req.aw.len) + 1) * 16) <= 4096,
            $sformatf(
            "burst at %h len %0d stays aligned inside its 4 KB page",
            axi_req.aw.addr,
            axi_req.aw.len
            ));
        rule(axi_req.aw.id < 4, "write ID fits in 2 bits");
        bursts.push_back(b);
        outstanding++;
      end

      // data, taken only for a burst whose address has arrived
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        int open;
        open = -1;
        foreach (bursts[i]) if (open < 0 && bursts[i].beats_left > 0) open = i;
        if (open < 0) begin
          rule(1'b0, "write beat without an open burst");
        end else begin
          logic [31:0] base;
          base = bursts[open].addr + 32'(bursts[open].beat * 16);
          for (int i = 0; i < AxiStrbWidth; i++) begin
            if (axi_req.w.strb[i]) begin
              longint address;
              address = longint'(base) + longint'(i);
              if ((active.size() == 0 || address < longint'(active[0].slot_addr) ||
                  address >= longint'(active[0].slot_addr) + longint'(cases[active[0].index].slot_bytes))
                  && !(draining && drain_slot_valid && address >= drain_slot_addr
                  && address < drain_slot_addr + drain_slot_bytes)) begin
                rule(1'b0, $sformatf("write to %h outside the slot", address));
              end
              memory[address] = axi_req.w.data[8*i+:8];
            end
          end
          bursts[open].beat++;
          bursts[open].beats_left--;
          rule(axi_req.w.last == (bursts[open].beats_left == 0), "wlast on the last beat only");
          if (bursts[open].beats_left == 0) begin
            response_t r;
            r.id  = bursts[open].id;
            r.due = cycle + 64'(fast_slave ? 2 : 40 + draw(b_random, 400));
            responses.push_back(r);
            bursts.delete(open);
          end
        end
      end

      // response, in order
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        responses.pop_front();
        outstanding--;
      end
      if (responses.size() > 0 && responses[0].due <= cycle && !(axi_rsp.b_valid && !axi_req.b_ready)) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= responses[0].id;
        axi_rsp.b.resp <= AxiRespOkay;
      end else if (!(axi_rsp.b_valid && !axi_req.b_ready)) begin
        axi_rsp.b_valid <= 1'b0;
      end

      // 25% back-pressure outside the measurements
      axi_rsp.aw_ready <= fast_slave || draw(aw_random, 4) != 0;
      axi_rsp.w_ready  <= (fast_slave || draw(w_random, 4) != 0) && bursts.size() > 0;
      axi_rsp.ar_ready <= 1'b0;
      axi_rsp.r_valid  <= 1'b0;

      rule(!axi_req.ar_valid, "read request from the lane");
    end
  end

  // abort bookkeeping
  always @(posedge clk) begin
    if (rst_n && abort) begin
      aborts++;
      foreach (active[i]) aborted_tags[active[i].index] = 1'b1;
      drain_slot_valid = active.size() != 0;
      if (drain_slot_valid) begin
        drain_slot_addr  = longint'(active[0].slot_addr);
        drain_slot_bytes = longint'(cases[active[0].index].slot_bytes);
      end
      active.delete();
      hull_records.delete();
      hull_open_at_abort = hull_open;
      draining = 1'b1;
    end
  end

  // Hull records for the rate allocator: a header, then points up to the one marked last, all
  // with one tag. After an abort only a record whose header was taken may go on, to its end.
  always @(posedge clk) begin
    if (rst_n) begin
      if (hull_valid && hull_ready) begin
        if (!hull_open) begin
          rule(hull.header, "hull record starts with its header");
          hull_tag = hull.tag;
          hull_weight = hull.weight;
        end else begin
          rule(!hull.header && hull.tag == hull_tag, "hull points follow their header");
          rule(hull.weight == hull_weight, $sformatf(
               "hull point with priority %0d under a header with %0d", hull.weight, hull_weight));
        end
        if (draining && !hull_open_at_abort) begin
          rule(1'b0, $sformatf("hull beat of cube %0d after the abort", hull.tag));
        end
        hull_beats = hull.header ? 1 : hull_beats + 1;
        hull_open  = hull.header || !hull.last;
        if (!hull_open && !draining && !abort)
          hull_records.push_back('{beats: hull_beats, weight: hull_weight});
        if (!hull_open) hull_open_at_abort = 1'b0;
      end
      hull_ready <= (hull_mode == HullReady) || (hull_mode == HullSlow && draw(
          hull_random, 4
      ) == 0);
    end else begin
      hull_ready <= 1'b0;
    end
  end

  // loader
  task automatic load_cube(input int index, input int abort_at_word = -1);
    case_t c;
    int id;
    int read_words[8];
    logic [LeafWordWidth-1:0] want;
    int top_of_roots;
    logic [InitialSets*PlaneWidth-1:0] roots;
    active_t a;
    c  = cases[index];

    id = lmj_tb_make_cube(c.kind, c.seed, c.param);
    void'(lmj_tb_encode(
        id, int'(c.mode), int'(c.cap_bytes), c.quality_plane, c.slot_bytes, int'(c.load_error)
    ));
`ifndef LMJ_TB_CODER
    if (c.point_flips != 0) plan_target(index, id, c.point_flips);
`endif

    if (c.measure) begin
      while (active.size() != 0 || busy) @(posedge clk);
      fast_slave = 1'b1;
    end else begin
      fast_slave = 1'b0;
    end

    while (!fill_rsp.buffer_free) @(posedge clk);

    // leaf words, with idle clocks now and then
    for (int w = 0; w < LeafWords; w++) begin
      while (!c.measure && draw(
          load_random, 10
      ) == 0) begin
        fill <= '0;
        @(posedge clk);
      end
      // the loader writes nothing from the abort clock on
      if (w == abort_at_word) begin
        fill <= '0;
        abort_pulse <= 1'b1;
        @(posedge clk);
        abort_pulse <= 1'b0;
        return;
      end
      fill.valid <= 1'b1;
      fill.kind <= FillLeaf;
      fill.we <= 1'b1;
      fill.addr <= LeafAddrWidth'(w);
      fill.data <= {
        16'(lmj_tb_leaf(id, w, 2)), 32'(lmj_tb_leaf(id, w, 1)), 32'(lmj_tb_leaf(id, w, 0))
      };
      @(posedge clk);
    end

    for (int w = 0; w < OctreeWords; w++) begin
      fill.valid <= 1'b1;
      fill.kind <= FillOctree;
      fill.we <= 1'b1;
      fill.addr <= LeafAddrWidth'(w);
      fill.data <= LeafWordWidth'({8'(lmj_tb_octree(id, w, 1)), 32'(lmj_tb_octree(id, w, 0))});
      @(posedge clk);
    end

    // read a few leaf words back, data one clock after the read
    for (int i = 0; i < 8; i++) read_words[i] = int'(draw(load_random, LeafWords));
`ifndef LMJ_TB_CODER
    flip_leaf(read_words[3]);
`endif
    for (int i = 0; i <= 8; i++) begin
      if (i < 8) begin
        fill.valid <= 1'b1;
        fill.kind <= FillLeaf;
        fill.we <= 1'b0;
        fill.addr <= LeafAddrWidth'(read_words[i]);
        fill.data <= '0;
      end else begin
        fill <= '0;
      end
      @(posedge clk);
      if (i > 0) begin
        // sampled before this edge's updates: the data of the previous read
        want = {
          16'(lmj_tb_leaf(id, read_words[i-1], 2)),
          32'(lmj_tb_leaf(id, read_words[i-1], 1)),
          32'(lmj_tb_leaf(id, read_words[i-1], 0))
        };
        check(fill_rsp.rdata == want, $sformatf(
              "%s: leaf word %0d reads back", c.name, read_words[i-1]));
      end
    end

`ifndef LMJ_TB_CODER
    flip_leaf(read_words[3]);
`endif

    fill.valid <= 1'b1;
    fill.kind <= FillDone;
    fill.we <= 1'b0;
    fill.addr <= '0;
    fill.data <= '0;
    @(posedge clk);
    fill <= '0;

    loaded.job.tag <= tag_t'(index);
    loaded.job.cube <= CubeWidth'(index * 7);
    loaded.job.lane <= '0;
    loaded.job.coef_addr <= 32'h0800_0000 + 32'(index) * CubeBytes;
    loaded.job.slot_addr <= SlotBase + 32'(index) * SlotStride;
    loaded.job.slot_bytes <= 32'(c.slot_bytes);
    loaded.job.mode <= c.mode;
    loaded.job.cap_bytes <= c.cap_bytes;
    loaded.job.quality_plane <= PlaneWidth'(c.quality_plane);
    loaded.job.weight <= c.weight;
    // the roots are gathered first, a loop of nonblocking part-selects keeps only the last one
    for (int t = 0; t < Subbands; t++)
      roots[PlaneWidth*t+:PlaneWidth] = PlaneWidth'(lmj_tb_root(id, t));
    loaded.roots <= roots;
    loaded.top_planes <= PlaneWidth'(lmj_tb_top(id));
    top_of_roots = 0;
    for (int t = 0; t < Subbands; t++)
      if (lmj_tb_root(id, t) > top_of_roots) top_of_roots = lmj_tb_root(id, t);
    check(top_of_roots == lmj_tb_top(id), $sformatf(
          "%s: model top plane count is the largest root", c.name));
    loaded.lpddr_error <= c.load_error;
    loaded_valid <= 1'b1;
    @(posedge clk);
    loaded_valid <= 1'b0;
    a.index = index;
    a.id = id;
    a.slot_addr = SlotBase + 32'(index) * SlotStride;
    a.load_cycle = cycle;
    active.push_back(a);
    loaded_count++;

    // buffer_free of this clock still shows the buffer before the load
    @(posedge clk);
  endtask


`ifndef LMJ_TB_CODER
  // the state is read at the falling edge, so the abort lands on the clock edge that follows it
  task automatic pull_abort();
    abort_pulse = 1'b1;
    @(negedge clk);
    abort_pulse = 1'b0;
  endtask

  // An abort case loads its cube, and the companion after it where the trigger needs one, pulls
  // the abort at the trigger and waits for the lane to drain. Both cubes are dropped, and the
  // case that follows must come out exact.
  task automatic run_abort(input int index);
    case_t c;
    int trigger;
    int aborts_before;
    longint unsigned abort_cycle;
    bit seen;
    string what;
    c = cases[index];
    trigger = c.abort_when;

    // no earlier cube is dropped with it
    while (active.size() != 0 || busy) @(posedge clk);
    if ((trigger == AbortNextLoaded || trigger == AbortLoad) &&
        (index + 1 >= cases.size() || cases[index+1].abort_when != AbortCompanion)) begin
      check(1'b0, $sformatf("%s: the cube dropped with it follows in the list", c.name));
      return;
    end

    case (trigger)
      AbortHullSend: hull_mode = HullSlow;
      AbortHullHeld: hull_mode = HullHeld;
      default: hull_mode = HullReady;
    endcase
    aborts_before = aborts;
    abort_at_slot_end = (trigger == AbortSlotEnd);
    load_cube(index);
    @(negedge clk);
    while (busy && !dut.sequencer_busy && aborts == aborts_before) @(negedge clk);

    seen = 1'b0;
    case (trigger)
      AbortBurst: begin
        what = "a stream burst open while coding";
        repeat (1000 + draw(abort_random, 3000)) if (busy) @(negedge clk);
        while (busy && !(dut.sequencer_busy && bursts.size() != 0)) @(negedge clk);
        seen = dut.sequencer_busy && bursts.size() != 0;
      end
      AbortNextLoaded: begin
        what = "the next cube loaded while coding";
        load_cube(index + 1);
        @(negedge clk);
        while (busy && !(dut.pending && dut.sequencer_busy)) @(negedge clk);
        seen = dut.pending && dut.sequencer_busy;
      end
      AbortRecordWrite: begin
        what = "hull record writes open";
        while (busy && !(int'(dut.u_coder.u_writer.state_q) == WriterRecord ||
                         (int'(dut.u_coder.u_writer.state_q) == WriterFinish && outstanding != 0)))
        @(negedge clk);
        seen = int'(dut.u_coder.u_writer.state_q) == WriterRecord ||
            (int'(dut.u_coder.u_writer.state_q) == WriterFinish && outstanding != 0);
      end
      AbortHullSend: begin
        what = "hull record half sent";
        while (busy && !(hull_open && hull_valid)) @(negedge clk);
        seen = hull_open;
      end
      AbortHullHeld: begin
        what = "hull header offered and held";
        while (busy && !(hull_valid && int'(dut.u_coder.u_recorder.state_q) >= RecorderPoints))
        @(negedge clk);
        repeat (8) @(negedge clk);
        seen = hull_valid && !hull_open;
      end
      AbortLoad: begin
        what = "a load in progress while coding";
        seen = dut.sequencer_busy;
        load_cube(index + 1, 500 + int'(draw(abort_random, 3000)));
        @(negedge clk);
      end
      AbortSlotEnd: begin
        what = "a slot end in the abort clock";
        while (busy && aborts == aborts_before) @(negedge clk);
        seen = aborts != aborts_before;
      end
      default: what = "a known trigger";
    endcase
    check(seen, $sformatf("%s: abort with %s", c.name, what));
    if (aborts == aborts_before) pull_abort();
    abort_at_slot_end = 1'b0;
    abort_cycle = cycle;
    if (trigger == AbortHullSend)
      check(hull_open_at_abort, $sformatf("%s: hull record open at the abort", c.name));
    check(fill_rsp.buffer_free, $sformatf("%s: other buffer free after the abort", c.name));

    while (busy) @(negedge clk);
    $display("%s: lane idle %0d clocks after the abort", c.name, cycle - abort_cycle);
    check(aborts == aborts_before + 1, $sformatf("%s: one abort", c.name));
    check(!hull_open, $sformatf("%s: no hull record left open", c.name));
    check(protocol_errors == 0, $sformatf(
          "%s: bus, drain and hull rules (%0d violations)", c.name, protocol_errors));
    protocol_errors = 0;
    draining = 1'b0;
    hull_mode = HullReady;
    memory.delete();
  endtask
`endif

`ifdef LMJ_TB_CODER
  import "DPI-C" function int lmj_tb_full_decisions(
    input int id,
    input int mode,
    input int quality_plane
  );
  import "DPI-C" function int lmj_tb_decision(
    input int id,
    input int index
  );

  // start a cube and offer the model's decisions until the coder stops it
  task automatic feed_cube(input int index);
    case_t c;
    int id;
    int count;
    int taken;
    active_t a;
    c  = cases[index];

    id = lmj_tb_make_cube(c.kind, c.seed, c.param);
    void'(lmj_tb_encode(
        id, int'(c.mode), int'(c.cap_bytes), c.quality_plane, c.slot_bytes, int'(c.load_error)
    ));
    count = lmj_tb_full_decisions(id, int'(c.mode), c.quality_plane);

    if (c.measure) begin
      while (done_count != loaded_count || busy) @(posedge clk);
      fast_slave = 1'b1;
    end else begin
      fast_slave = 1'b0;
    end
    while (busy) @(posedge clk);

    start <= 1'b1;
    start_job.tag <= tag_t'(index);
    start_job.cube <= CubeWidth'(index * 7);
    start_job.lane <= '0;
    start_job.coef_addr <= 32'h0800_0000 + 32'(index) * CubeBytes;
    start_job.slot_addr <= SlotBase + 32'(index) * SlotStride;
    start_job.slot_bytes <= 32'(c.slot_bytes);
    start_job.mode <= c.mode;
    start_job.cap_bytes <= c.cap_bytes;
    start_job.quality_plane <= PlaneWidth'(c.quality_plane);
    start_job.weight <= c.weight;
    start_top <= PlaneWidth'(lmj_tb_top(id));
    start_error <= c.load_error;
    a.index = index;
    a.id = id;
    a.slot_addr = SlotBase + 32'(index) * SlotStride;
    a.load_cycle = cycle;
    active.push_back(a);
    loaded_count++;
    @(posedge clk);
    start <= 1'b0;

    // a slow sequencer: nothing offered for a while after start
    if (!c.measure) repeat (draw(load_random, 64)) @(posedge clk);

    // stop of the previous cube may still be up in the clock that takes start
    taken = 0;
    while (taken < count) begin
      if (!c.measure && draw(load_random, 8) == 0) begin
        dec_valid <= 1'b0;
      end else begin
        dec_valid <= 1'b1;
        dec <= decision_t'(22'(lmj_tb_decision(id, taken)));
      end
      @(posedge clk);
      if (dec_valid && dec_ready) taken++;
      if (stop) break;
    end
    dec_valid <= 1'b0;
    dec <= '0;
  endtask
`endif

`ifdef LMJ_TB_CODER
  // busy from start until done is taken
  logic coding = 1'b0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (coding) rule(busy, "busy while a cube is open");
      if (start && !busy) coding <= 1'b1;
      else if (done_valid && done_ready) coding <= 1'b0;
      if (start) rule(!busy, "start only while not busy");
    end
  end
`endif

`ifndef LMJ_TB_CODER
  // Two check bits of one leaf word of the buffer being loaded are flipped for the read-back and
  // put back after it. The read must return exact data, the lane must not report it, and the
  // uncorrectable flag must come back on the fill port three clocks after the read.
  localparam int unsigned LeafCode = LeafWordWidth + lmj_secded_pkg::check_bits(LeafWordWidth);
  localparam int unsigned LeafMacro = lmj_ram_pkg::sp_macro_select(LeafWords, LeafCode);
  localparam int unsigned LeafMacroWidth = lmj_ram_pkg::SpWidth[LeafMacro];
  localparam int unsigned LeafMacroDepth = lmj_ram_pkg::SpDepth[LeafMacro];
  localparam int unsigned LeafRows = (LeafWords + LeafMacroDepth - 1) / LeafMacroDepth;
  localparam int unsigned LeafAddrBits = $clog2(LeafMacroDepth);
  localparam int unsigned LeafIndexBits = $clog2(LeafMacroWidth);

  int unsigned leaf_flip_serial = 0;
  int unsigned leaf_flip_word;
  bit leaf_flipped = 1'b0;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : gen_leaf_flip
    for (genvar row = 0; row < LeafRows; row++) begin : gen_row
      for (genvar check_bit = 0; check_bit < 2; check_bit++) begin : gen_check_bit
        localparam int unsigned CodeBit = LeafWordWidth + check_bit;
        always @(leaf_flip_serial) begin
          if (dut.u_store.active_q != 1'(buffer) && leaf_flip_word / LeafMacroDepth == row) begin
            dut.u_store.gen_buffer[buffer].u_leaf.gen_macros.gen_row[row]
                .gen_column[CodeBit/LeafMacroWidth].u_macro.gen_macro.u_macro.flip_bit(
                LeafAddrBits'(leaf_flip_word % LeafMacroDepth),
                LeafIndexBits'(CodeBit % LeafMacroWidth));
          end
        end
      end
    end
  end

  // the second call puts the bits back
  task automatic flip_leaf(input int unsigned word);
    leaf_flip_word = word;
    leaf_flipped   = !leaf_flipped;
    leaf_flip_serial++;
  endtask

  logic [2:0] flipped_read_q = '0;
  int unsigned flipped_reads = 0;
  int unsigned uncorrectable_flags = 0;
  int unsigned misplaced_flags = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      bit flipped_read;
      flipped_read = leaf_flipped && fill.valid && fill.kind == FillLeaf && !fill.we
          && int'(fill.addr) == int'(leaf_flip_word);
      if (flipped_read) flipped_reads++;
      if (fill_rsp.uncorrectable) uncorrectable_flags++;
      if (fill_rsp.uncorrectable != flipped_read_q[2]) misplaced_flags++;
      flipped_read_q <= {flipped_read_q[1:0], flipped_read};
    end
  end

  // Bits are flipped in the pass recorder's point RAM. Every few hundred clocks one
  // random bit of a clean word is flipped, which must be corrected with the data unchanged.
  // Cases with point flips also get one or two data bits flipped in a chosen point right
  // after it is written, so the hull reads it before any rewrite. One bit must leave the
  // record as the model has it, two must end the hull before that point.
  localparam int unsigned PointWidth = $bits(lmj_ac_pkg::hull_point_t);
  localparam int unsigned PointCode = PointWidth + lmj_secded_pkg::check_bits(PointWidth);
  localparam int unsigned PointWords = Cfg.max_hull_points;
  localparam int unsigned PointMacro = lmj_ram_pkg::sp_macro_select(PointWords, PointCode);
  localparam int unsigned PointMacroWidth = lmj_ram_pkg::SpWidth[PointMacro];
  localparam int unsigned PointAddrBits = $clog2(lmj_ram_pkg::SpDepth[PointMacro]);
  localparam int unsigned PointIndexBits = $clog2(PointMacroWidth);
  localparam int unsigned PointColumns = (PointCode + PointMacroWidth - 1) / PointMacroWidth;

  if (PointCode * PointWords <= lmj_ram_pkg::FlopLimitBits
      || lmj_ram_pkg::SpDepth[PointMacro] < PointWords) begin : gen_layout_check
    $error("the point ram is expected in one row of macros");
  end

  typedef struct {
    int   index;
    tag_t tag;
    int   word;
    int   bits;
  } target_t;

  int unsigned flip_word;
  logic [PointCode-1:0] flip_bits;
  event flip_request;
  int unsigned target_word;
  logic [PointCode-1:0] target_bits;
  event target_request;
  logic [PointCode-1:0] flip_mask[PointWords];
  int unsigned flip_reads[3] = '{0, 0, 0};
  int unsigned singles_seen = 0;
  int unsigned doubles_seen = 0;
  int unsigned tag_errors = 0;
  tag_t expected_tags[$];
  tag_t coding_tags[$];
  tag_t double_tags[$];
  target_t targets[$];
  int target_of[int];
  bit target_hit[int];
  bit target_pending = 1'b0;
  int unsigned pending_word;
  logic [PointCode-1:0] pending_bits;
  logic [31:0] flip_random = 32'h0b17_f11b;
  logic [31:0] target_random = 32'h7a26_e0c5;

  initial flip_mask = '{default: '0};

  for (genvar column = 0; column < PointColumns; column++) begin : gen_flip
    always @(flip_request) begin
      for (int unsigned position = 0; position < PointMacroWidth; position++) begin
        if (column * PointMacroWidth + position < PointCode
            && flip_bits[column*PointMacroWidth+position]) begin
          dut.u_coder.u_recorder.u_point_ram.gen_macros.gen_row[0].gen_column[column].u_macro
              .gen_macro.u_macro.flip_bit(
              PointAddrBits'(flip_word), PointIndexBits'(position));
        end
      end
    end
    always @(target_request) begin
      for (int unsigned position = 0; position < PointMacroWidth; position++) begin
        if (column * PointMacroWidth + position < PointCode
            && target_bits[column*PointMacroWidth+position]) begin
          dut.u_coder.u_recorder.u_point_ram.gen_macros.gen_row[0].gen_column[column].u_macro
              .gen_macro.u_macro.flip_bit(
              PointAddrBits'(target_word), PointIndexBits'(position));
        end
      end
    end
  end

  // one or two data bits of a point that the model records
  task automatic plan_target(input int index, input int id, input int bits);
    target_t t;
    int points;
    points = lmj_tb_points(id);
    if (points < 2) return;
    t.index = index;
    t.tag   = tag_t'(index);
    t.word  = 1 + int'(draw(target_random, points - 1));
    t.bits  = bits;
    targets.push_back(t);
    target_of[index] = t.word;
  endtask

  // cubes in the lane, oldest first, the one the recorder holds at the front
  always @(posedge clk) begin
    if (rst_n) begin
      if (loaded_valid) coding_tags.push_back(loaded.job.tag);
      if (done_valid && done_ready) void'(coding_tags.pop_front());
    end
  end

  // reads of flipped words and the events that answer them
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_coder.u_recorder.u_point_ram.req_i) begin
        int unsigned word;
        word = int'(dut.u_coder.u_recorder.u_point_ram.addr_i);
        if (dut.u_coder.u_recorder.u_point_ram.we_i) begin
          flip_mask[word] = '0;
          if (targets.size() != 0 && targets[0].tag == dut.u_coder.u_recorder.tag_q
              && targets[0].word == int'(word)) begin
            int unsigned first;
            int unsigned second;
            first = draw(target_random, PointWidth);
            second = (first + 1 + draw(target_random, PointWidth - 1)) % PointWidth;
            pending_bits = '0;
            pending_bits[first] = 1'b1;
            if (targets[0].bits == 2) pending_bits[second] = 1'b1;
            pending_word = word;
            target_pending = 1'b1;
            flip_mask[word] = pending_bits;
            target_hit[targets[0].index] = 1'b1;
            void'(targets.pop_front());
          end
        end else begin
          flip_reads[$countones(flip_mask[word])]++;
          if ($countones(flip_mask[word]) == 2) begin
            expected_tags.push_back(coding_tags.size() != 0 ? coding_tags[0] : '0);
          end
        end
      end
      if (ecc_event.single) singles_seen++;
      if (ecc_event.double) begin
        doubles_seen++;
        if (!ecc_event.has_tag || expected_tags.size() == 0
            || ecc_event.tag != expected_tags.pop_front()) begin
          tag_errors++;
        end
        double_tags.push_back(ecc_event.tag);
      end
    end
  end

  // the planned flip lands before the next clock edge, so no read sees half of it
  always @(negedge clk) begin
    if (target_pending) begin
      target_word = pending_word;
      target_bits = pending_bits;
      ->target_request;
      target_pending = 1'b0;
    end
  end

  // a flip every few hundred clocks into a clean word
  initial begin
    forever begin
      int unsigned word;
      repeat (200 + draw(flip_random, 300)) @(negedge clk);
      if (!rst_n) continue;
      word = draw(flip_random, PointWords);
      if (flip_mask[word] != '0) continue;
      flip_word = word;
      flip_bits = '0;
      flip_bits[draw(flip_random, PointCode)] = 1'b1;
      ->flip_request;
      flip_mask[word] = flip_bits;
    end
  end

  // Decisions taken by the coder, by case. An idle clock is charged to the boundary that the
  // next decision ends: the cube start, a plane start or neither (steady state).
  typedef struct {
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    int decisions;
    int pass_ends;
    int start_idle;
    int plane_idle;
    int steady_idle;
  } rate_t;

  rate_t rates[int];
  int coding_case = -1;
  int idle_run = 0;
  dec_kind_e last_kind = DecContext;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.start) begin
        coding_case = (active.size() != 0) ? active[0].index : -1;
        if (coding_case >= 0) rates[coding_case] = '{start_cycle: cycle, default: 0};
        idle_run  = 0;
        last_kind = DecContext;
      end else if (coding_case >= 0) begin
        if (!(dut.dec_valid && dut.dec_ready)) begin
          idle_run++;
        end else begin
          if (rates[coding_case].decisions == 0) begin
            rates[coding_case].start_idle += idle_run;
          end else if (last_kind == DecPassEnd && rates[coding_case].pass_ends % 2 == 0) begin
            rates[coding_case].plane_idle += idle_run;
          end else begin
            rates[coding_case].steady_idle += idle_run;
          end
          idle_run = 0;
          rates[coding_case].decisions++;
          if (dut.dec.kind == DecPassEnd) rates[coding_case].pass_ends++;
          last_kind = dut.dec.kind;
          if (dut.dec.kind == DecCubeEnd) begin
            rates[coding_case].end_cycle = cycle;
            coding_case = -1;
          end
        end
        if (dut.stop || abort) coding_case = -1;
      end
    end
  end
`endif

  // completion checks
  task automatic finish_cube(input active_t a, input cube_done_t seen,
                             input longint unsigned clocks);
    case_t c;
    int stream_bytes;
    int record_bytes;
    int wrong;
    int missing;
    bit ecc_expected;
    int kept;
    c = cases[a.index];
    stream_bytes = lmj_tb_result(a.id, FieldStream);
    record_bytes = lmj_tb_result(a.id, FieldRecord);
    ecc_expected = 1'b0;
    kept = 0;
`ifndef LMJ_TB_CODER
    if (c.point_flips != 0) begin
      check(target_of.exists(a.index) && target_hit.exists(a.index), $sformatf(
            "%s: point %0d flipped after its write",
            c.name,
            target_of.exists(
                a.index
            ) ? target_of[a.index] : -1
            ));
      if (targets.size() != 0 && targets[0].index == a.index) void'(targets.pop_front());
      if (c.point_flips == 2 && target_of.exists(a.index)) begin
        kept = target_of[a.index];
        ecc_expected = 1'b1;
        record_bytes = lmj_tb_prefix_record(a.id, kept);
      end
    end
    check(ecc_expected == (double_tags.size() != 0), $sformatf(
          "%s: %0d uncorrectable point reads, expected %0s",
          c.name,
          double_tags.size(),
          ecc_expected ? "some" : "none"
          ));
    double_tags.delete();
`endif
    check(seen.ecc_error == ecc_expected, $sformatf(
          "%s: memory error flag %0b in the done report", c.name, seen.ecc_error));

    check(protocol_errors == 0, $sformatf(
          "%s: bus and handshake rules (%0d violations)", c.name, protocol_errors));
    protocol_errors = 0;
    check(seen.tag == tag_t'(a.index) && seen.cube == CubeWidth'(a.index * 7), $sformatf(
          "%s: done tag and cube", c.name));
    check(int'(seen.stream_bytes) == stream_bytes, $sformatf(
          "%s: stream length %0d, model %0d", c.name, seen.stream_bytes, stream_bytes));
    check(int'(seen.top_planes) == lmj_tb_result(a.id, FieldTop), $sformatf(
          "%s: top planes %0d, model %0d", c.name, seen.top_planes, lmj_tb_result(a.id, FieldTop)));
    check(seen.slot_overflow == (lmj_tb_result(a.id, FieldOverflow) != 0), $sformatf(
          "%s: slot overflow %0b, model %0d",
          c.name,
          seen.slot_overflow,
          lmj_tb_result(
              a.id, FieldOverflow
          )
          ));
    check(seen.lpddr_error == c.load_error, $sformatf("%s: load error", c.name));

    // stream bytes up to the stream length
    wrong   = 0;
    missing = 0;
    for (int i = 0; i < stream_bytes; i++) begin
      longint address;
      address = longint'(a.slot_addr) + longint'(HullBytes) + longint'(i);
      if (!memory.exists(address)) begin
        missing++;
      end else begin
        if (memory[address] != 8'(lmj_tb_stream_byte(a.id, i))) begin
          if (wrong == 0)
            $display(
                "  %s: first stream difference at byte %0d: %h, model %h",
                c.name,
                i,
                memory[address],
                8'(lmj_tb_stream_byte(
                    a.id, i
                ))
            );
          wrong++;
        end
        lmj_tb_capture(a.id, i, int'(memory[address]));
      end
    end
    check(missing == 0 && wrong == 0, $sformatf(
          "%s: stream bytes (%0d bytes, %0d missing, %0d differ)",
          c.name,
          stream_bytes,
          missing,
          wrong
          ));

    // hull record, ended before the point read with an uncorrectable error
    wrong   = 0;
    missing = 0;
    for (int i = 0; i < record_bytes; i++) begin
      longint address;
      int want;
      address = longint'(a.slot_addr) + longint'(i);
      want = (kept != 0) ? lmj_tb_prefix_byte(a.id, i) : lmj_tb_record_byte(a.id, i);
      if (!memory.exists(address)) missing++;
      else if (memory[address] != 8'(want)) begin
        if (wrong == 0)
          $display(
              "  %s: first record difference at byte %0d: %h, model %h",
              c.name,
              i,
              memory[address],
              8'(want)
          );
        wrong++;
      end
    end
    // nothing of the record written past its end
    for (int i = record_bytes; i < HullBytes; i++) begin
      if (memory.exists(longint'(a.slot_addr) + longint'(i))) wrong++;
    end
    check(missing == 0 && wrong == 0, $sformatf(
          "%s: hull record (%0d bytes, %0d kept points, %0d missing, %0d differ)",
          c.name,
          record_bytes,
          kept,
          missing,
          wrong
          ));
    if (hull_records.size() == 0) begin
      check(1'b0, $sformatf("%s: hull record sent to the allocator", c.name));
    end else begin
      hull_record_t sent;
      sent = hull_records.pop_front();
      check(sent.beats == record_bytes / 16, $sformatf(
            "%s: hull record sent to the allocator in %0d beats, %0d expected",
            c.name, sent.beats, record_bytes / 16));
      check(sent.weight == c.weight, $sformatf(
            "%s: hull record carries priority %0d, cube has %0d", c.name, sent.weight, c.weight));
    end

    // the written stream through the model decoder, with the lane's own header fields
    wrong = lmj_tb_decode_captured(
        a.id,
        int'(seen.stream_bytes),
        int'(seen.top_planes),
        memory.exists(
            longint'(a.slot_addr) + 6) ? int'(memory[longint'(a.slot_addr)+6]) : 0
    );
    check(wrong == 0, $sformatf(
          "%s: written stream decodes to the model's reconstruction (%0d differ)", c.name, wrong));

    if (c.measure) begin
      $display("%s: %0d decisions in %0d clocks, %0.3f decisions per clock", c.name, lmj_tb_result(
               a.id, FieldDecisions), clocks, real'(lmj_tb_result(a.id, FieldDecisions
               )) / real'(clocks));
      check(clocks <= BudgetClocks, $sformatf(
            "%s: %0d clocks from load to done, budget %0d", c.name, clocks, BudgetClocks));
`ifndef LMJ_TB_CODER
      check(rates.exists(a.index) && rates[a.index].end_cycle != 0, $sformatf(
            "%s: cube end taken by the coder", c.name));
      if (rates.exists(a.index)) begin
        rate_t r;
        r = rates[a.index];
        $display("%s: steady state %0d decisions in %0d clocks, %0.4f decisions per clock", c.name,
                 r.decisions, r.decisions + r.steady_idle,
                 real'(r.decisions) / real'(r.decisions + r.steady_idle));
        $display("%s: %0d idle clocks at the cube start and %0d at %0d plane starts", c.name,
                 r.start_idle, r.plane_idle, r.pass_ends / 2 - 1);
        $display("%s: %0d clocks from load to start and %0d from cube end to done", c.name,
                 r.start_cycle - a.load_cycle, cycle - r.end_cycle);
        check(r.steady_idle == 0, $sformatf(
              "%s: %0d idle clocks in steady state, one decision per clock required",
              c.name,
              r.steady_idle
              ));
      end
`endif
    end
    $display("%s: stream %0d bytes, %0d passes, top %0d, flags %0d, %0d clocks", c.name,
             stream_bytes, lmj_tb_result(a.id, FieldPasses), lmj_tb_result(a.id, FieldTop),
             lmj_tb_result(a.id, FieldFlags), clocks);
    memory.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (done_valid && done_ready) begin
        active_t a;
        foreach (aborted_tags[index]) begin
          if (done.cube == CubeWidth'(index * 7))
            check(1'b0, $sformatf("done report of aborted case %s", cases[index].name));
        end
        if (active.size() == 0) begin
          check(1'b0, "done without a loaded cube");
        end else begin
          a = active.pop_front();
          finish_cube(a, done, cycle - a.load_cycle);
        end
        done_count++;
      end
      done_ready <= fast_slave || draw(done_random, 4) != 0;
    end else begin
      done_ready <= 1'b0;
    end
  end

  // done stays up with stable contents until taken
  cube_done_t held_done;
  logic held_valid = 1'b0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (held_valid) rule(done_valid && done == held_done, "done held until taken");
      held_valid <= done_valid && !done_ready;
      held_done  <= done;
    end
  end

  string only;
  int random_cases;
  int first_case;
  int case_count;
  int expected_done;

  initial begin
    fill = '0;
    loaded = '0;
    loaded_valid = 1'b0;
    abort_pulse = 1'b0;
`ifdef LMJ_TB_CODER
    start = 1'b0;
    start_job = '0;
    start_top = '0;
    start_error = 1'b0;
    dec_valid = 1'b0;
    dec = '0;
`endif
    rst_n = 1'b0;

    // decision rate, one cube at a time without back-pressure
    add_case("dense", KindRandom, 1, 12, ModeLossless, NoCap, 0, LosslessSlot, 0, 1);
    add_case("sparse", KindSparse, 2, 150, ModeLossless, NoCap, 0, LosslessSlot, 0, 1);

    // back-pressure, long responses, next cube loaded while one codes
    add_case("scene_a", KindScene, 4, 5, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("scene_lll", KindScene, 9, 0, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("zero", KindZero, 3, 0, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("hot_pixel", KindHot, 5, -1000, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("fixed_rate", KindScene, 6, 3, ModeFixedRate, 32'd900, 0, 65536, 0, 0);
    add_case("small_slot", KindRandom, 31, 14, ModeLossless, NoCap, 0, 4096, 0, 0);
    add_case("cap_zero", KindScene, 7, 9, ModeFixedRate, 32'd0, 0, 65536, 0, 0);
    add_case("fixed_quality", KindRandom, 41, 10, ModeFixedQuality, NoCap, 5, 65536, 0, 0);
    add_case("load_error", KindScene, 8, 2, ModeLossless, NoCap, 0, LosslessSlot, 1, 0);
    add_case("quality_above_top", KindRandom, 51, 6, ModeFixedQuality, NoCap, 9, 65536, 0, 0);
    add_case("cap_one", KindRandom, 61, 8, ModeFixedRate, 32'd1, 0, 65536, 0, 0);
    add_case("deep", KindRandom, 71, 18, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("scene_b", KindScene, 10, 14, ModeFixedRate, 32'd3000, 0, 65536, 0, 0);

    // data bits flipped in a stored point, one bit corrected, two ending the hull
    add_case("point_two_bits", KindScene, 12, 6, ModeLossless, NoCap, 0, LosslessSlot, 0, 0, 2);
    add_case("point_one_bit", KindScene, 13, 3, ModeLossless, NoCap, 0, LosslessSlot, 0, 0, 1);
    add_case("point_two_bits_rate", KindRandom, 81, 12, ModeFixedRate, 32'd6000, 0, 65536, 0, 0, 2);
    add_case("point_two_bits_deep", KindRandom, 91, 18, ModeLossless, NoCap, 0, LosslessSlot, 0, 0,
             2);
    add_case("point_one_bit_quality", KindRandom, 93, 10, ModeFixedQuality, NoCap, 4, 65536, 0, 0,
             1);

`ifndef LMJ_TB_CODER
    // aborts, each followed by a cube that must come out exact
    add_case("abort_burst", KindScene, 14, 5, ModeLossless, NoCap, 0, LosslessSlot, 0, 0, 0,
             AbortBurst);
    add_case("after_abort_burst", KindScene, 15, 3, ModeFixedRate, 32'd2000, 0, 65536, 0, 0);
    add_case("abort_next_loaded", KindScene, 16, 5, ModeLossless, NoCap, 0, LosslessSlot, 0, 0, 0,
             AbortNextLoaded);
    add_case("abort_next_dropped", KindRandom, 17, 10, ModeLossless, NoCap, 0, LosslessSlot, 0, 0,
             0, AbortCompanion);
    add_case("after_abort_next", KindRandom, 18, 10, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("abort_record_write", KindScene, 19, 4, ModeFixedQuality, NoCap, 3, 65536, 0, 0, 0,
             AbortRecordWrite);
    add_case("after_abort_record", KindHot, 20, -800, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("abort_hull_send", KindScene, 21, 6, ModeLossless, NoCap, 0, LosslessSlot, 0, 0, 0,
             AbortHullSend);
    add_case("after_abort_hull_send", KindSparse, 22, 300, ModeLossless, NoCap, 0, LosslessSlot, 0,
             0);
    add_case("abort_hull_held", KindScene, 23, 6, ModeFixedRate, 32'd5000, 0, 65536, 0, 0, 0,
             AbortHullHeld);
    add_case("after_abort_hull_held", KindScene, 24, 2, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("abort_load", KindScene, 25, 5, ModeLossless, NoCap, 0, LosslessSlot, 0, 0, 0,
             AbortLoad);
    add_case("abort_load_dropped", KindRandom, 26, 12, ModeLossless, NoCap, 0, LosslessSlot, 0, 0,
             0, AbortCompanion);
    add_case("after_abort_load", KindScene, 27, 5, ModeLossless, NoCap, 0, LosslessSlot, 0, 0);
    add_case("abort_slot_end", KindRandom, 31, 14, ModeLossless, NoCap, 0, 4096, 0, 0, 0,
             AbortSlotEnd);
    add_case("after_abort_slot_end", KindRandom, 32, 14, ModeLossless, NoCap, 0, 4096, 0, 0);
`endif

    // seeded mix of cube kinds, modes, caps and slot sizes
    if (!$value$plusargs("random=%d", random_cases)) random_cases = 16;
    for (int i = 0; i < random_cases; i++) begin
      int kind;
      int param;
      mode_e mode;
      logic [31:0] cap_bytes;
      int quality_plane;
      int slot_bytes;
      kind = int'(draw(case_random, 3));
      case (kind)
        0: param = 1 + int'(draw(case_random, 19));
        1: param = int'(draw(case_random, 16));
        default: param = 1 + int'(draw(case_random, 2000));
      endcase
      if (kind == 2) kind = KindSparse;
      cap_bytes = NoCap;
      quality_plane = 0;
      slot_bytes = LosslessSlot;
      case (draw(
          case_random, 4
      ))
        0: begin
          mode = ModeFixedRate;
          cap_bytes = draw(case_random, 20000);
          slot_bytes = 4096 * (1 + int'(draw(case_random, 32)));
        end
        1: begin
          mode = ModeFixedQuality;
          quality_plane = int'(draw(case_random, 13));
          slot_bytes = 4096 * (1 + int'(draw(case_random, 32)));
        end
        default: begin
          mode = ModeLossless;
          if (draw(case_random, 4) == 0) slot_bytes = 4096 * (1 + int'(draw(case_random, 8)));
        end
      endcase
      add_case($sformatf("random_%0d", i), kind, 1000 + i, param, mode, cap_bytes, quality_plane,
               slot_bytes, draw(case_random, 10) == 0, 0);
    end

    // +only=NAME keeps one case, for short failure reports
    if ($value$plusargs("only=%s", only)) begin
      case_t kept[$];
      foreach (cases[i]) if (cases[i].name == only) kept.push_back(cases[i]);
      cases = kept;
      check(cases.size() == 1, $sformatf("case %s exists", only));
    end

    // +first=N +count=M keep a run of cases in order
    if ($value$plusargs("first=%d", first_case)) begin
      if (!$value$plusargs("count=%d", case_count)) case_count = cases.size();
      for (int i = 0; i < first_case && cases.size() > 0; i++) void'(cases.pop_front());
      while (cases.size() > case_count) void'(cases.pop_back());
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
`ifdef LMJ_TB_CODER
    check(!busy && !stop, "idle after reset");
`else
    check(!busy && fill_rsp.buffer_free, "idle after reset");
`endif

    expected_done = 0;
    foreach (cases[i]) if (cases[i].abort_when == AbortNone) expected_done++;

    fork
      begin
`ifdef LMJ_TB_CODER
        for (int i = 0; i < cases.size(); i++) feed_cube(i);
`else
        for (int i = 0; i < cases.size(); i++) begin
          if (cases[i].abort_when == AbortNone) load_cube(i);
          else if (cases[i].abort_when != AbortCompanion) run_abort(i);
        end
`endif
        while (done_count < expected_done) @(posedge clk);
      end
      begin
        while (cycle < TimeoutCycles) @(posedge clk);
        check(1'b0, $sformatf("timeout with %0d of %0d cubes done", done_count, expected_done));
      end
    join_any
    disable fork;

    repeat (20) @(posedge clk);
    check(!busy && outstanding == 0, "idle at the end");
    check(done_count == expected_done, $sformatf("%0d of %0d cubes done", done_count, expected_done
          ));
`ifndef LMJ_TB_CODER
    check(
        flip_reads[1] != 0 && flip_reads[2] != 0, $sformatf(
        "flipped point words read, %0d with one bit and %0d with two", flip_reads[1], flip_reads[2]
        ));
    check(singles_seen == flip_reads[1], $sformatf(
          "%0d corrected events for %0d reads of one-bit errors", singles_seen, flip_reads[1]));
    check(doubles_seen == flip_reads[2], $sformatf(
          "%0d uncorrectable events for %0d reads of two-bit errors", doubles_seen, flip_reads[2]));
    check(tag_errors == 0, $sformatf(
          "%0d uncorrectable events without the tag of the cube being coded", tag_errors));
    check(flipped_reads >= loaded_count && uncorrectable_flags == flipped_reads, $sformatf(
          "%0d uncorrectable fill flags for %0d read-backs of a flipped leaf word in %0d loads",
          uncorrectable_flags,
          flipped_reads,
          loaded_count
          ));
    check(misplaced_flags == 0, $sformatf(
          "%0d clocks with a fill flag not three clocks after a flipped read", misplaced_flags));
`endif
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
