module tb #(
    parameter int unsigned Lanes = 1,
    parameter int unsigned CubesPerLane = 12
);

  import lmj_coder_ref_pkg::*;

  localparam lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg;
  localparam int unsigned Timeout = 400000;
  // about twenty times the longest passing run
  localparam int unsigned WatchdogCycles = 5_000_000;

  typedef lmj_pkg::axi_req_t axi_req_t;
  typedef lmj_pkg::axi_rsp_t axi_rsp_t;

  logic clk;
  logic rst_n;

  // lane side
  logic start[Lanes];
  lmj_pkg::cube_job_t job[Lanes];
  logic [lmj_pkg::PlaneWidth-1:0] top_planes[Lanes];
  logic load_error[Lanes];
  logic dec_valid[Lanes];
  logic dec_ready[Lanes];
  decision_t decision[Lanes];
  logic stop[Lanes];
  axi_req_t lane_req[Lanes];
  axi_rsp_t lane_rsp[Lanes];
  logic done_valid[Lanes];
  logic done_ready[Lanes];
  lmj_pkg::cube_done_t done[Lanes];
  logic busy[Lanes];

  // memory side
  axi_req_t mem_req;
  axi_rsp_t mem_rsp;

  int unsigned passed;
  int unsigned failed;
  int unsigned errors;
  longint unsigned seed;
  bit lanes_finished[Lanes];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  logic [Lanes-1:0] ecc_single;
  logic [Lanes-1:0] ecc_double;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    lmj_lane_coder #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .start_i     (start[lane]),
        .abort_i     (1'b0),
        .job_i       (job[lane]),
        .top_planes_i(top_planes[lane]),
        .load_error_i(load_error[lane]),
        .dec_valid_i (dec_valid[lane]),
        .dec_ready_o (dec_ready[lane]),
        .dec_i       (lmj_pkg::decision_t'(decision[lane])),
        .stop_o      (stop[lane]),
        .axi_req_o   (lane_req[lane]),
        .axi_rsp_i   (lane_rsp[lane]),
        .done_valid_o(done_valid[lane]),
        .done_ready_i(done_ready[lane]),
        .done_o      (done[lane]),
        .hull_valid_o(),
        .hull_ready_i(1'b1),
        .hull_o      (),
        .busy_o      (busy[lane]),
        .ecc_single_o(ecc_single[lane]),
        .ecc_double_o(ecc_double[lane])
    );
  end

  // nothing flips a stored bit here, so no memory error may be reported
  assert_no_ecc_event :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_single == '0 && ecc_double == '0)
  else $error("memory error reported with no bit flipped");

  if (Lanes > 1 && Lanes != Cfg.num_lanes) begin : gen_lane_check
    $error("the arbiter test runs every lane of the configuration");
  end

  if (Lanes > 1) begin : gen_arbiter
    lmj_stream_arbiter #(
        .Cfg(Cfg)
    ) u_arbiter (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .lane_req_i(lane_req),
        .lane_rsp_o(lane_rsp),
        .axi_req_o (mem_req),
        .axi_rsp_i (mem_rsp)
    );
  end else begin : gen_direct
    assign mem_req = lane_req[0];
    assign lane_rsp[0] = mem_rsp;
  end

  // slave memory with back-pressure and late responses
  typedef struct {
    int unsigned lane;
    longint unsigned addr;
    int unsigned beats;
  } burst_t;

  typedef struct {
    int unsigned id;
    longint unsigned due;
    bit error;
  } response_t;

  byte unsigned memory[Lanes][longint unsigned];
  longint unsigned slot_base[Lanes];
  longint unsigned slot_size[Lanes];
  int unsigned outstanding[Lanes];
  bit bus_error[Lanes];
  burst_t aw_queue[$];
  response_t b_queue[$];
  int unsigned beat_index;
  longint unsigned cycle;
  lmj_random bus_random;

  function automatic void report(string text);
    $display("ERROR %0t: %s", $time, text);
    errors++;
  endfunction

  function automatic int unsigned lane_of(int unsigned id);
    return (Lanes > 1) ? id : 0;
  endfunction

  // the LPDDR port takes a beat of the oldest accepted burst in every clock it has
  // room, without looking at w_valid, so data must be offered from the clock after
  // the address until the last beat
  int unsigned data_gaps;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (aw_queue.size() != 0 && !mem_req.w_valid) begin
        data_gaps++;
        if (data_gaps <= 5) begin
          report($sformatf(
                 "lane %0d: no write data for the accepted burst at %h, beat %0d of %0d",
                 aw_queue[0].lane,
                 aw_queue[0].addr,
                 beat_index + 1,
                 aw_queue[0].beats
                 ));
        end else begin
          errors++;
        end
      end
      mem_rsp.aw_ready <= bus_random.below(4) != 0;
      mem_rsp.w_ready  <= bus_random.below(4) != 0;
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        burst_t burst;
        int unsigned lane;
        lane = lane_of(mem_req.aw.id);
        burst.lane = lane;
        burst.addr = mem_req.aw.addr;
        burst.beats = mem_req.aw.len + 1;
        if (mem_req.aw.size != lmj_pkg::AxiSize16 || mem_req.aw.burst != lmj_pkg::AxiBurstIncr ||
            mem_req.aw.len > 15 || mem_req.aw.addr[3:0] != 0) begin
          report($sformatf("lane %0d: bad burst shape at %h", lane, mem_req.aw.addr));
        end
        if ((burst.addr >> 12) != ((burst.addr + 16 * burst.beats - 1) >> 12)) begin
          report($sformatf("lane %0d: burst at %h crosses 4 KB", lane, burst.addr));
        end
        if (burst.addr < slot_base[lane] ||
            burst.addr + 16 * burst.beats > slot_base[lane] + slot_size[lane]) begin
          report($sformatf("lane %0d: burst at %h outside the slot", lane, burst.addr));
        end
        outstanding[lane]++;
        aw_queue.push_back(burst);
      end
      if (mem_req.w_valid && mem_rsp.w_ready) begin
        if (aw_queue.size() == 0) begin
          report($sformatf("write data before its address"));
        end else begin
          burst_t burst;
          longint unsigned addr;
          burst = aw_queue[0];
          addr  = burst.addr + 16 * beat_index;
          for (int unsigned lane_byte = 0; lane_byte < 16; lane_byte++) begin
            if (mem_req.w.strb[lane_byte]) begin
              memory[burst.lane][addr+lane_byte] = mem_req.w.data[8*lane_byte+:8];
            end
          end
          if (mem_req.w.last != (beat_index + 1 == burst.beats)) begin
            report($sformatf("lane %0d: wlast out of place", burst.lane));
          end
          if (beat_index + 1 == burst.beats) begin
            response_t response;
            beat_index = 0;
            void'(aw_queue.pop_front());
            response.id = (Lanes > 1) ? burst.lane : 0;
            response.due = cycle + 20 + bus_random.below(200);
            response.error = bus_random.chance(2);
            b_queue.push_back(response);
          end else begin
            beat_index++;
          end
        end
      end
      if (mem_rsp.b_valid && mem_req.b_ready) begin
        outstanding[lane_of(mem_rsp.b.id)]--;
        void'(b_queue.pop_front());
        mem_rsp.b_valid <= 1'b0;
      end else if (!mem_rsp.b_valid && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        mem_rsp.b_valid <= 1'b1;
        mem_rsp.b.id <= lmj_pkg::AxiIdWidth'(b_queue[0].id);
        mem_rsp.b.resp <= b_queue[0].error ? lmj_pkg::AxiRespSlvErr : lmj_pkg::AxiRespOkay;
        if (b_queue[0].error) bus_error[lane_of(b_queue[0].id)] = 1'b1;
      end
    end
  end

  // one cube of a scenario
  typedef enum int {
    ScenarioMixed,
    ScenarioSkewed,
    ScenarioCarry,
    ScenarioRate,
    ScenarioSmallSlot,
    ScenarioEmpty,
    ScenarioQuality
  } scenario_e;

  function automatic decision_t make(lmj_pkg::dec_kind_e kind, bit value,
                                     int unsigned context_index, lmj_random random);
    decision_t item;
    item = '0;
    item.kind = kind;
    item.bit_value = value;
    item.context_index = 7'(context_index);
    if (random.chance(20)) begin
      item.new_significant = random.chance(50);
      item.refine_one = !item.new_significant || random.chance(10);
      item.subband = 5'(random.below(22));
      item.plane = 5'(random.below(19));
    end
    return item;
  endfunction

  function automatic void build(scenario_e scenario, lmj_random random, ref decision_t items[$],
                                output int unsigned planes);
    int unsigned bias[lmj_pkg::AcContexts];
    int unsigned passes;
    int unsigned run;
    items.delete();
    foreach (bias[index]) begin
      unique case (random.below(
          5
      ))
        0: bias[index] = 2;
        1: bias[index] = 10;
        2: bias[index] = 50;
        3: bias[index] = 90;
        default: bias[index] = 98;
      endcase
    end
    planes = 1 + random.below(19);
    passes = 2 * planes;
    unique case (scenario)
      ScenarioEmpty: begin
        planes = 0;
        passes = 0;
      end
      ScenarioCarry: begin
        // keep the interval across a carry boundary while 0xff bytes pile up, then
        // step above it
        lmj_coder_model steer;
        longint unsigned boundary;
        longint unsigned gap;
        int unsigned steps;
        steer = new(lmj_pkg::ModeLossless, 0, 409600);
        for (int index = 0; index < 40; index++) begin
          items.push_back(make(lmj_pkg::DecContext, random.chance(30), random.below(8), random));
          void'(steer.apply(items[items.size()-1]));
        end
        steps = 0;
        forever begin
          boundary = 64'd1 << (steer.bits + 16);
          if (steer.low < boundary && steer.low + steer.range_value > boundary) break;
          items.push_back(make(lmj_pkg::DecBypass, random.chance(50), 0, random));
          void'(steer.apply(items[items.size()-1]));
          steps++;
          if (steps > 10000) break;
        end
        run = 8 * (30 + random.below(60));
        for (int index = 0; index < run; index++) begin
          boundary = 64'd1 << (steer.bits + 16);
          gap = boundary - steer.low;
          items.push_back(make(lmj_pkg::DecBypass, 2 * gap > steer.range_value, 0, random));
          void'(steer.apply(items[items.size()-1]));
        end
        for (int index = 0; index < 64; index++) begin
          boundary = 64'd1 << (steer.bits + 16);
          if (steer.low >= boundary) break;
          items.push_back(make(lmj_pkg::DecBypass, 1, 0, random));
          void'(steer.apply(items[items.size()-1]));
        end
        items.push_back(make(lmj_pkg::DecPassEnd, 0, 0, random));
        passes = 2 + random.below(6);
      end
      default: begin
      end
    endcase
    for (int pass = 0; pass < passes; pass++) begin
      int unsigned length;
      length = random.below(scenario == ScenarioSmallSlot ? 1200 : 700);
      if (random.chance(15)) length = 0;
      for (int index = 0; index < length; index++) begin
        int unsigned context_index;
        unique case (scenario)
          ScenarioSkewed: context_index = random.below(3);
          default: context_index = random.chance(30) ? random.below(4) : random.below(73);
        endcase
        if (scenario == ScenarioSmallSlot || random.chance(25)) begin
          run = 1 + random.below(24);
          for (int bit_index = 0; bit_index < run; bit_index++) begin
            items.push_back(
                make(
                lmj_pkg::DecBypass, random.chance(scenario == ScenarioSkewed ? 95 : 50), 0, random
                ));
          end
        end else begin
          items.push_back(
              make(
              lmj_pkg::DecContext, random.below(100) < bias[context_index], context_index, random));
        end
      end
      items.push_back(make(lmj_pkg::DecPassEnd, 0, 0, random));
    end
    items.push_back(make(lmj_pkg::DecCubeEnd, 0, 0, random));
  endfunction

  task automatic run_cube(int unsigned lane, int unsigned number, lmj_random random);
    decision_t items[$];
    scenario_e scenario;
    lmj_coder_model model;
    byte unsigned record[$];
    int unsigned planes;
    int unsigned sent;
    int unsigned waited;
    int unsigned errors_before;
    longint unsigned slot_bytes;
    longint unsigned cap;
    lmj_pkg::mode_e mode;
    bit expect_stop;
    bit saw_stop;
    bit offering;
    longint unsigned stream_base;
    bit written;

    errors_before = errors;
    scenario = scenario_e'(number % 7);
    build(scenario, random, items, planes);
    mode = lmj_pkg::ModeLossless;
    cap = 0;
    slot_bytes = 409600;
    if (scenario == ScenarioRate) begin
      mode = lmj_pkg::ModeFixedRate;
      cap = 20 + random.below(600);
      slot_bytes = 65536;
    end else if (scenario == ScenarioSmallSlot) begin
      slot_bytes = 4096;
    end else if (scenario == ScenarioQuality) begin
      mode = lmj_pkg::ModeFixedQuality;
    end

    model = new(mode, cap, slot_bytes);
    foreach (items[index]) begin
      if (model.apply(items[index])) break;
    end
    expect_stop = model.early;

    @(negedge clk);
    while (busy[lane]) @(negedge clk);
    slot_base[lane] = 64'h1000_0000 + 64'h0100_0000 * lane + 64'h0008_0000 * (number % 4);
    slot_size[lane] = slot_bytes;
    memory[lane].delete();
    bus_error[lane] = 1'b0;
    job[lane] <= '0;
    job[lane].tag <= 3'(number);
    job[lane].cube <= 8'(number * 3 + lane);
    job[lane].lane <= 2'(lane);
    job[lane].slot_addr <= 32'(slot_base[lane]);
    job[lane].slot_bytes <= 32'(slot_bytes);
    job[lane].mode <= mode;
    job[lane].cap_bytes <= 32'(cap);
    top_planes[lane] <= 5'(planes);
    load_error[lane] <= random.chance(10);
    start[lane] <= 1'b1;
    @(negedge clk);
    start[lane] <= 1'b0;

    // sequencer stand-in, abandons the cube on stop; ready depends on flops only,
    // so its value at the falling edge decides the transfer at the next rising edge
    sent = 0;
    saw_stop = 0;
    offering = 0;
    while (sent < items.size()) begin
      if (stop[lane]) begin
        saw_stop = 1;
        break;
      end
      if (!offering && random.chance(10)) begin
        dec_valid[lane] <= 1'b0;
        @(negedge clk);
        continue;
      end
      dec_valid[lane] <= 1'b1;
      decision[lane]  <= items[sent];
      offering = 1;
      if (dec_ready[lane]) begin
        sent++;
        offering = 0;
      end
      @(negedge clk);
    end
    dec_valid[lane] <= 1'b0;

    waited = 0;
    done_ready[lane] <= 1'b0;
    while (!done_valid[lane] && waited < Timeout) begin
      @(negedge clk);
      saw_stop |= stop[lane];
      waited++;
    end
    if (!done_valid[lane]) begin
      report($sformatf("lane %0d cube %0d: no done", lane, number));
    end else begin
      if (outstanding[lane] != 0) begin
        report($sformatf(
               "lane %0d cube %0d: done with %0d writes open", lane, number, outstanding[lane]));
      end
      repeat (random.below(5)) @(negedge clk);
      if (done[lane].stream_bytes != 32'(model.stream_length) ||
          done[lane].slot_overflow != model.overflow || done[lane].top_planes != 5'(planes) ||
          done[lane].tag != 3'(number) || done[lane].cube != 8'(number * 3 + lane) ||
          done[lane].lpddr_error != (load_error[lane] || bus_error[lane]) ||
          done[lane].ecc_error) begin
        report($sformatf(
               "lane %0d cube %0d: done %p, expected length %0d overflow %0d",
               lane,
               number,
               done[lane],
               model.stream_length,
               model.overflow
               ));
      end
      done_ready[lane] <= 1'b1;
      @(negedge clk);
      done_ready[lane] <= 1'b0;
    end
    if (saw_stop != expect_stop) begin
      report($sformatf(
             "lane %0d cube %0d: stop %0d, expected %0d", lane, number, saw_stop, expect_stop));
    end

    // stream bytes against the model, every written byte inside the slot
    stream_base = slot_base[lane] + 1024;
    for (longint unsigned index = 0; index < slot_bytes - 1024; index++) begin
      written = memory[lane].exists(stream_base + index);
      if (index < model.stream_length && !written) begin
        report($sformatf("lane %0d cube %0d: stream byte %0d not written", lane, number, index));
        break;
      end
      if (written && (index >= model.stream.size() ||
                      memory[lane][stream_base+index] != model.stream[index])) begin
        report($sformatf(
               "lane %0d cube %0d: stream byte %0d is %h, expected %h",
               lane,
               number,
               index,
               memory[lane][stream_base+index],
               index < model.stream.size() ? model.stream[index] : 8'hxx
               ));
        break;
      end
    end

    // hull record, nothing after its last point
    model.hull_record(planes, load_error[lane], record);
    for (int unsigned index = 0; index < 1024; index++) begin
      written = memory[lane].exists(slot_base[lane] + index);
      if (index < record.size()) begin
        if (!written || memory[lane][slot_base[lane]+index] != record[index]) begin
          report($sformatf(
                 "lane %0d cube %0d: record byte %0d is %h, expected %h",
                 lane,
                 number,
                 index,
                 written ? memory[lane][slot_base[lane]+index] : 8'hxx,
                 record[index]
                 ));
          break;
        end
      end else if (written) begin
        report($sformatf(
               "lane %0d cube %0d: record byte %0d written past the last point", lane, number, index
               ));
        break;
      end
    end

    // the crafted sequence must really carry into a long run
    if (scenario == ScenarioCarry && model.longest_carry_run < 30) begin
      report($sformatf(
             "lane %0d cube %0d: carry run of %0d, the scenario missed its purpose",
             lane,
             number,
             model.longest_carry_run
             ));
    end

    if (errors == errors_before) passed++;
    else failed++;
    $display(
        "lane %0d cube %0d scenario %0d: %0d decisions, %0d bytes, length %0d, %0d points, %0d carry runs (longest %0d), %s",
        lane, number, scenario, model.applied, model.stream.size(), model.stream_length,
        model.point_length.size(), model.carry_runs, model.longest_carry_run,
        errors == errors_before ? "ok" : "FAILED");
  endtask

  task automatic run_lane(int unsigned lane);
    lmj_random random;
    random = new(seed * 7919 + lane);
    for (int unsigned number = 0; number < CubesPerLane; number++) begin
      run_cube(lane, number + lane, random);
    end
    lanes_finished[lane] = 1;
  endtask

  initial begin
    bit all_finished;
    int unsigned cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bus_random = new(seed + 101);
    passed = 0;
    failed = 0;
    errors = 0;
    cycle = 0;
    beat_index = 0;
    data_gaps = 0;
    mem_rsp = '0;
    rst_n = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      start[lane] = 1'b0;
      job[lane] = '0;
      top_planes[lane] = '0;
      load_error[lane] = 1'b0;
      dec_valid[lane] = 1'b0;
      decision[lane] = '0;
      done_ready[lane] = 1'b0;
      outstanding[lane] = 0;
      bus_error[lane] = 1'b0;
      slot_base[lane] = 0;
      slot_size[lane] = 0;
      lanes_finished[lane] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int lane = 0; lane < Lanes; lane++) begin
      automatic int unsigned lane_number = lane;
      fork
        run_lane(lane_number);
      join_none
    end
    all_finished = 0;
    cycles = 0;
    while (!all_finished && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
      all_finished = 1;
      for (int lane = 0; lane < Lanes; lane++) all_finished &= lanes_finished[lane];
    end
    if (!all_finished) begin
      $display("ERROR: watchdog, lanes not finished after %0d clocks", cycles);
      failed++;
    end
    if (data_gaps != 0) begin
      $display("ERROR: %0d clocks with an accepted burst and no write data offered", data_gaps);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("coder test failed");
    $finish;
  end

endmodule
