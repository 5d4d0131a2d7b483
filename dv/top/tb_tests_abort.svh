  // bursts started after every ABORT of every test
  tb_abort_monitor u_abort_monitor (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cycle_i    (cycle),
      .apb_req_i  (apb_req),
      .apb_rsp_i  (apb_rsp),
      .lpddr_req_i(lpddr_req),
      .lpddr_rsp_i(lpddr_rsp),
      .mass_req_i (mass_req),
      .mass_rsp_i (mass_rsp)
  );

  localparam int unsigned AbortLanes = 4;
  // Outstanding bursts take well under 1,000 clocks to complete with the models' latencies, so
  // a drain that needs more than this has coded or written on after the ABORT.
  localparam int unsigned DrainBound = 5000;
  localparam int unsigned HoldBeforeAbort = 50;
  localparam int unsigned HoldAfterAbort = 300;
  localparam int unsigned HeldLoaderReads = 8;

  // where the aborted job stands at the ABORT
  localparam int AbortLanesBusy = 0;
  localparam int AbortReadHeld = 1;
  localparam int AbortMassWriteHeld = 2;
  localparam int AbortLpddrWriteHeld = 3;

  typedef struct {
    longint unsigned clock;
    bit lanes_loaded;
    bit lpddr_ar_waiting;
    logic [AxiIdWidth-1:0] lpddr_ar_id;
    bit lpddr_aw_waiting;
    logic [AxiIdWidth-1:0] lpddr_aw_id;
    bit mass_aw_waiting;
  } abort_state_t;

  abort_state_t abort_state = '{default: 0};
  bit [AbortLanes-1:0] lanes_loaded = '0;

`ifndef TB_NETLIST
  // a lane that codes one cube and holds the next one loaded
  for (genvar lane = 0; lane < AbortLanes; lane++) begin : g_abort_lane
    always @(negedge clk) begin
      lanes_loaded[lane] = u_dut.g_lane[lane].u_lane.busy_o &&
          !u_dut.g_lane[lane].u_lane.fill_rsp_o.buffer_free;
    end
  end
`endif

  // the lanes and the address channels in the edge that completes the ABORT write
  always @(posedge clk) begin
    if (rst_n && apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        apb_req.paddr == RegCtrl && apb_req.pwdata[1]) begin
      abort_state.clock = cycle;
      abort_state.lanes_loaded = &lanes_loaded;
      abort_state.lpddr_ar_waiting = lpddr_req.ar_valid && !lpddr_rsp.ar_ready;
      abort_state.lpddr_ar_id = lpddr_req.ar.id;
      abort_state.lpddr_aw_waiting = lpddr_req.aw_valid && !lpddr_rsp.aw_ready;
      abort_state.lpddr_aw_id = lpddr_req.aw.id;
      abort_state.mass_aw_waiting = mass_req.aw_valid && !mass_rsp.aw_ready;
    end
  end

  function automatic int abort_point(input string name);
    case (name)
      "abort_lanes_busy": return AbortLanesBusy;
      "abort_read_backpressure": return AbortReadHeld;
      "abort_write_backpressure": return AbortMassWriteHeld;
      default: return AbortLpddrWriteHeld;
    endcase
  endfunction

  function automatic string abort_point_name(input int point);
    case (point)
      AbortLanesBusy: return "every lane coding with the next cube loaded";
      AbortReadHeld: return "a loader read address held";
      AbortMassWriteHeld: return "a packetizer write address held";
      default: return "a cube writer write address held";
    endcase
  endfunction

  task automatic release_holds();
    u_lpddr.ar_hold = 1'b0;
    u_lpddr.aw_hold = 1'b0;
    u_mass.aw_hold  = 1'b0;
  endtask

  // Waits for the point of a one-stripe job whose sensor stream began at first_beat. Where an
  // address is to be held, ready is held low from the point on and the address must be raised.
  task automatic wait_abort_point(input int point, input job_t job,
                                  input longint unsigned first_beat, output bit reached);
    longint unsigned stripe_beats;
    longint unsigned deadline;
    int unsigned reads_before;
    int unsigned mass_before;
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    deadline = cycle + job_timeout(job);
    reads_before = u_lpddr.reads_accepted;
    mass_before = u_mass.writes_accepted;
    case (point)
      AbortLanesBusy: begin
        while (!(&lanes_loaded) && cycle < deadline) wait_cycles(1);
      end
      AbortReadHeld: begin
        while (u_lpddr.reads_accepted < reads_before + HeldLoaderReads && cycle < deadline) begin
          wait_cycles(1);
        end
        u_lpddr.ar_hold = 1'b1;
        while (!(lpddr_req.ar_valid && lpddr_req.ar.id[3:2] == 2'(ClientCubeLoader)) &&
               cycle < deadline) begin
          wait_cycles(1);
        end
      end
      AbortMassWriteHeld: begin
        while (u_mass.writes_accepted < mass_before + 3 && cycle < deadline) wait_cycles(1);
        u_mass.aw_hold = 1'b1;
        while (!mass_req.aw_valid && cycle < deadline) wait_cycles(1);
      end
      default: begin
        while (u_sensor.beats < first_beat + stripe_beats / 2 && cycle < deadline) wait_cycles(1);
        u_lpddr.aw_hold = 1'b1;
        while (!(lpddr_req.aw_valid && lpddr_req.aw.id[3:2] == 2'(ClientCubeWriter)) &&
               cycle < deadline) begin
          wait_cycles(1);
        end
      end
    endcase
    if (point != AbortLanesBusy && cycle < deadline) wait_cycles(HoldBeforeAbort);
    reached = cycle < deadline;
    tb_check(reached, $sformatf("no ABORT point with %s", abort_point_name(point)));
    $display("ABORT point with %s at clock %0d: %0d beats, %0d LPDDR reads, %0d mass writes",
             abort_point_name(point), cycle, u_sensor.beats - first_beat,
             u_lpddr.reads_accepted - reads_before, u_mass.writes_accepted - mass_before);
  endtask

  // ABORT as the interface chapter's software sequence writes it, then the drain
  task automatic abort_and_drain(input int point, input job_t job, output bit drained);
    logic [31:0] data;
    longint unsigned released;
    longint unsigned deadline;
    longint unsigned drain_clock;
    bit done;

    reg_write(RegIrqStatus, 32'h1 << IrqJobDone);
    reg_write(RegCtrl, 32'h2);
    $display("ABORT completed at clock %0d, every lane loaded %0b", abort_state.clock,
             abort_state.lanes_loaded);
    $display("waiting at the ABORT: LPDDR AR %0b (ID %0x), LPDDR AW %0b (ID %0x), mass AW %0b",
             abort_state.lpddr_ar_waiting, abort_state.lpddr_ar_id, abort_state.lpddr_aw_waiting,
             abort_state.lpddr_aw_id, abort_state.mass_aw_waiting);
    case (point)
      AbortLanesBusy: begin
        tb_check(abort_state.lanes_loaded,
                 "a lane was idle or had no cube loaded when the ABORT write completed");
      end
      AbortReadHeld: begin
        tb_check(abort_state.lpddr_ar_waiting &&
                     abort_state.lpddr_ar_id[3:2] == 2'(ClientCubeLoader),
                 "no loader read address waiting when the ABORT write completed");
      end
      AbortMassWriteHeld: begin
        tb_check(abort_state.mass_aw_waiting,
                 "no mass-memory write address waiting when the ABORT write completed");
      end
      default: begin
        tb_check(abort_state.lpddr_aw_waiting &&
                     abort_state.lpddr_aw_id[3:2] == 2'(ClientCubeWriter),
                 "no cube writer write address waiting when the ABORT write completed");
      end
    endcase

    // the hold lasts across the ABORT, and the drain is timed from its end
    if (point != AbortLanesBusy) begin
      wait_cycles(HoldAfterAbort);
      release_holds();
      released = cycle;
    end else begin
      released = abort_state.clock;
    end

    // a drain past the bound is still awaited, so that the next job shows what it left behind
    deadline = cycle + job_timeout(job);
    do begin
      reg_read(RegStatus, data);
      drained = data[StatusEngineIdle];
      if (!drained) wait_cycles(20);
    end while (!drained && cycle < deadline);
    drain_clock = cycle;
    $display("STATUS %08x at clock %0d, %0d clocks after the ABORT, %0d after the hold", data,
             drain_clock, drain_clock - abort_state.clock, drain_clock - released);
    tb_check(drained && !data[StatusActive], $sformatf(
             "STATUS %08x after the ABORT at clock %0d", data, abort_state.clock));
    tb_check(drain_clock <= released + 64'(DrainBound), $sformatf(
             "STATUS bit 2 read as 1 %0d clocks after the %s, bound %0d",
             drain_clock - released,
             point == AbortLanesBusy ? "ABORT" : "hold",
             DrainBound
             ));
    do begin
      reg_read(RegIrqStatus, data);
      done = data[IrqJobDone];
      if (!done) wait_cycles(20);
    end while (!done && cycle < deadline);
    tb_check(done && cycle <= released + 64'(DrainBound), $sformatf(
             "IRQ_STATUS %08x at clock %0d, %0d clocks after the %s, bound %0d",
             data,
             cycle,
             cycle - released,
             point == AbortLanesBusy ? "ABORT" : "hold",
             DrainBound
             ));
    expect_reg(RegErrorLog, '1, {8'(job.job_id), 16'd0, 8'(ReasonAborted)},
               "ERROR_LOG after the drain");
  endtask

  // ABORT at a point of a one-stripe job, the drain bound, then a whole fixed-rate job
  task automatic test_abort_bound(input int point);
    job_t aborted;
    job_t next_job;
    logic [31:0] data;
    logic [31:0] produced;
    longint unsigned first_beat;
    bit reached;
    bit drained;
    int mode;
    program_rings(32'h0100_0000, 1024);
    mode = point == AbortReadHeld || point == AbortLpddrWriteHeld ? JobLossless : JobFixedRate;
    aborted = make_job(0, PatternScene, point == AbortLanesBusy ? 64 : 16, 1, mode, 101 + point);
    next_job = make_job(1, PatternScene, 16, 1, JobFixedRate, 111 + point);
    prepare(aborted);
    program_job(aborted);
    start_when_accepted(aborted, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    reached = 1'b0;
    drained = 1'b0;
    fork
      u_sensor.send_lines(aborted.slot, 0, StripeLines, aborted.bands);
      begin
        wait_abort_point(point, aborted, first_beat, reached);
        if (reached) abort_and_drain(point, aborted, drained);
        release_holds();
      end
    join
    if (!reached || !drained) return;
    tb_check(u_abort_monitor.windows == 1 && u_abort_monitor.drains == 1, $sformatf(
             "abort monitor saw %0d ABORT writes and %0d drains, expected one of each",
             u_abort_monitor.windows,
             u_abort_monitor.drains
             ));

    // software takes the descriptors published up to the drain, and no later one follows
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();
    reg_read(RegDescProd, produced);
    tb_check(produced[15:0] == desc_cons, $sformatf(
             "DESC_PROD %0d after the drain, %0d descriptors taken", produced[15:0], desc_cons));
    wait_cycles(2000);
    expect_reg(RegDescProd, 32'hFFFF, produced, "DESC_PROD 2,000 clocks after the drain");
    $display("abort with %s: %0d of %0d packets published", abort_point_name(point), consumed,
             aborted.packets);
    tb_check(consumed < aborted.packets, "every packet published although the job was aborted");
    if (mode == JobLossless) check_samples(aborted, 0);
    reg_read(RegIrqStatus, data);
    reg_write(RegIrqStatus, data);

    // the ring continues at DRING_WR
    reg_read(RegDringWr, data);
    dring_rd = data;
    reg_write(RegDringRd, dring_rd);
    tb_ring_resync(data);
    consumer_on = 1'b1;
    run_job(next_job, 1000);
    expect_reg(RegStatPackets, '1, consumed, "STAT_PACKETS after the next job");
  endtask
