  import "DPI-C" function int tb_job_count(
    input int job_id,
    input int what
  );

  localparam int CountPublished = 0;
  localparam int CountTruncated = 1;
  localparam int CountOverlong = 2;
  localparam int unsigned RandomJobOverhead = 100000;

  typedef struct {
    int unsigned permille;
    bit overlap;
    int unsigned lpddr_ready;
    int unsigned lpddr_ar_ready;
    int unsigned lpddr_b;
    int unsigned lpddr_latency_min;
    int unsigned lpddr_latency_max;
    int unsigned lpddr_b_delay_min;
    int unsigned lpddr_b_delay_max;
    int unsigned mass_ready;
    int unsigned mass_b;
    int unsigned mass_b_delay_min;
    int unsigned mass_b_delay_max;
    int unsigned consume_interval;
    int unsigned consume_batch;
    int event_kind;
    int fault_kind;
    int fault_line;
    int fault_band;
    int fault_length;
    longint unsigned event_beat;
    int unsigned hold_clocks;
  } job_setting_t;

  // at most one event per job
  localparam int EventNone = 0;
  localparam int EventLineFault = 1;
  localparam int EventHold = 2;
  localparam int EventAbort = 3;

  // Coding clocks of a 16-band stripe, a rough upper figure per mode, so that the estimate
  // covers jobs whose lanes are slower than their sensor.
  localparam longint unsigned LosslessStripeClocks = 450000;
  localparam longint unsigned QualityStripeClocks = 300000;
  localparam longint unsigned RateStripeClocks = 200000;

  // what a group of jobs between two idle points has to show
  typedef struct {
    int first;
    int last;
    logic [31:0] stats[17];
    longint unsigned beats;
    int unsigned ring_written;
    int unsigned consumed;
    longint unsigned deadline;
    longint unsigned band_lines;
    bit aborted;
  } job_group_t;

  // drops logged while a group runs, as (job, stripe)
  int logged_drop_jobs[$];
  int logged_drop_stripes[$];
  bit drop_irq_seen;
  bit drop_watch_on;
  bit abort_written = 1'b0;

  // sensor beats taken with tlast, which STAT_BAND_LINES counts
  longint unsigned band_lines_sent = 0;

  always @(posedge clk) begin
    if (rst_n && sensor_req.tvalid && sensor_rsp.tready && sensor_req.tlast) begin
      band_lines_sent <= band_lines_sent + 1;
    end
  end

  // what the run reached, printed at its end
  int unsigned random_stripes = 0;
  int unsigned random_dropped = 0;
  int unsigned random_partial = 0;
  int unsigned random_events[4] = '{0, 0, 0, 0};

  function automatic int unsigned draw_between(input int unsigned low, input int unsigned high);
    return low + tb_random(high - low + 1);
  endfunction

  // the slower of sensor and lanes for every stripe, and the other for one stripe
  function automatic longint unsigned estimate_clocks(input job_t job, input job_setting_t setting);
    longint unsigned sent;
    longint unsigned coded;
    sent = longint'(job.bands) * StripeLines * Pixels * 1000 / longint'(setting.permille);
    coded = longint'(job.bands) / 16 * (job.mode == JobLossless ? LosslessStripeClocks :
        job.mode == JobFixedQuality ? QualityStripeClocks : RateStripeClocks);
    return longint'(job.stripes) * (sent > coded ? sent : coded) + (sent > coded ? coded : sent) +
        longint'(setting.hold_clocks) + longint'(RandomJobOverhead);
  endfunction

  function automatic int stat_index(input logic [11:0] address);
    return (int'(address) - int'(RegStatDiscarded)) / 4;
  endfunction

  task automatic read_stats(output logic [31:0] stats[17]);
    for (int index = 0; index < 17; index++) begin
      reg_read(RegStatDiscarded + 12'(4 * index), stats[index]);
    end
  endtask

  // IRQ_STATUS bit 3 is taken as it comes, so that the error log still names the drop
  task automatic watch_drops();
    logic [31:0] irq_status;
    logic [31:0] log_entry;
    while (drop_watch_on) begin
      reg_read(RegIrqStatus, irq_status);
      if (irq_status[IrqDropped]) begin
        reg_read(RegErrorLog, log_entry);
        reg_write(RegIrqStatus, 32'h1 << IrqDropped);
        drop_irq_seen = 1'b1;
        $display("drop at clock %0d: ERROR_LOG %08x, reason %0d, job %0d, stripe %0d", cycle,
                 log_entry, log_entry[7:0], log_entry[31:24], log_entry[23:8]);
        if (32'(log_entry[7:0]) == ReasonNoBuffer || 32'(log_entry[7:0]) == ReasonOverflow) begin
          logged_drop_jobs.push_back(int'(log_entry[31:24]));
          logged_drop_stripes.push_back(int'(log_entry[23:8]));
        end else begin
          tb_check(
              32'(log_entry[7:0]) == ReasonRefused ||
                       (abort_written && 32'(log_entry[7:0]) == ReasonAborted),
              $sformatf("ERROR_LOG %08x after a drop, reason %0d", log_entry, log_entry[7:0]));
        end
      end
      wait_cycles(1000);
    end
  endtask

  task automatic set_harness(input job_setting_t setting);
    u_lpddr.ready_percent = setting.lpddr_ready;
    u_lpddr.ar_ready_percent = setting.lpddr_ar_ready;
    u_lpddr.b_percent = setting.lpddr_b;
    u_lpddr.read_latency_min = setting.lpddr_latency_min;
    u_lpddr.read_latency_max = setting.lpddr_latency_max;
    u_lpddr.b_delay_min = setting.lpddr_b_delay_min;
    u_lpddr.b_delay_max = setting.lpddr_b_delay_max;
    u_mass.ready_percent = setting.mass_ready;
    u_mass.b_percent = setting.mass_b;
    u_mass.b_delay_min = setting.mass_b_delay_min;
    u_mass.b_delay_max = setting.mass_b_delay_max;
    consume_interval = setting.consume_interval;
    consume_batch = setting.consume_batch;
    u_sensor.rate_permille = setting.permille;
  endtask

  // Every stripe of the group's jobs is published whole or dropped, or after ABORT also in part,
  // and the counters moved by exactly what was sent and published.
  task automatic finish_group(ref job_t jobs[$], ref job_setting_t settings[$],
                              input job_group_t group);
    bit idle;
    logic [31:0] stats[17];
    logic [31:0] data;
    logic [31:0] expected[17];
    logic [31:0] ring_end;
    int unsigned absent;
    int unsigned partial;
    int unsigned whole_stripes;
    int unsigned published;
    int unsigned packets_expected;
    bit fill_known;

    wait_idle(group.deadline > cycle ? group.deadline - cycle : 0, idle);
    drop_watch_on = 1'b0;
    tb_check(idle, $sformatf(
             "jobs %0d to %0d: engine not idle by clock %0d",
             jobs[group.first].job_id,
             jobs[group.last].job_id,
             group.deadline
             ));
    wait_cycles(2000);
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_batch = 0;
    consume_once();

    absent = 0;
    partial = 0;
    whole_stripes = 0;
    published = 0;
    packets_expected = 0;
    fill_known = 1'b1;
    for (int index = group.first; index <= group.last; index++) begin
      int whole;
      whole = 0;
      packets_expected += jobs[index].packets;
      for (int stripe = 0; stripe < jobs[index].stripes; stripe++) begin
        int packets;
        packets = tb_stripe_published(jobs[index].job_id, stripe);
        if (packets == 0) begin
          absent++;
          tb_drop_stripe(jobs[index].job_id, stripe);
          $display("job %0d stripe %0d: no packet, taken as dropped", jobs[index].job_id, stripe);
        end else if (packets < jobs[index].bands) begin
          partial++;
          tb_drop_stripe(jobs[index].job_id, stripe);
          $display("job %0d stripe %0d: %0d of %0d packets", jobs[index].job_id, stripe, packets,
                   jobs[index].bands);
          tb_check(group.aborted, $sformatf(
                   "job %0d stripe %0d: %0d of %0d packets without ABORT",
                   jobs[index].job_id,
                   stripe,
                   packets,
                   jobs[index].bands
                   ));
        end else begin
          whole++;
        end
      end

      // a faulty line of a stripe that was not published whole has no figure to check
      if (settings[index].event_kind == EventLineFault && tb_stripe_published(
              jobs[index].job_id, settings[index].fault_line / StripeLines
          ) != jobs[index].bands) begin
        fill_known = 1'b0;
        $display("job %0d: the stripe of the faulty line is not whole, fill not checked",
                 jobs[index].job_id);
      end
      void'(tb_missing(jobs[index].job_id, 1));
      if (jobs[index].mode == JobLossless) check_samples(jobs[index], whole);
      if (jobs[index].mode == JobFixedRate) tb_budget_report(jobs[index].job_id, 0);
      if (jobs[index].mode != JobLossless && whole != 0) tb_decode_report(jobs[index].slot);
      whole_stripes += whole;
      published += tb_job_count(jobs[index].job_id, CountPublished);
    end

    // a logged drop names a stripe of the group that has no packet
    foreach (logged_drop_jobs[index]) begin
      bit found;
      found = 1'b0;
      for (int job = group.first; job <= group.last; job++) begin
        int stripe;
        stripe = logged_drop_stripes[index];
        if (jobs[job].job_id == logged_drop_jobs[index] && stripe < jobs[job].stripes) begin
          found = tb_stripe_published(jobs[job].job_id, stripe) == 0;
        end
      end
      tb_check(found, $sformatf(
               "logged drop of job %0d stripe %0d names no absent stripe",
               logged_drop_jobs[index],
               logged_drop_stripes[index]
               ));
    end

    // counters
    reg_read(RegDringWr, ring_end);
    read_stats(stats);
    expected = group.stats;
    expected[stat_index(RegStatSamples)] += 32'(u_sensor.beats - group.beats);
    expected[stat_index(RegStatBandLines)] += 32'(band_lines_sent - group.band_lines);
    expected[stat_index(RegStatDropped)] += absent;
    expected[stat_index(RegStatPackets)] += published;
    expected[stat_index(RegStatCubes)] += published;
    expected[stat_index(RegStatStripes)] += whole_stripes;
    expected[stat_index(RegStatBytes)] += ring_end - group.ring_written;
    for (int index = group.first; index <= group.last; index++) begin
      int job_id;
      job_id = jobs[index].job_id;
      expected[stat_index(RegStatTruncated)] += tb_job_count(job_id, CountTruncated);
      expected[stat_index(RegStatOverlong)] += tb_job_count(job_id, CountOverlong);
      if (settings[index].event_kind == EventLineFault) begin
        case (settings[index].fault_kind)
          FaultShort: expected[stat_index(RegStatFilled)] += Pixels - settings[index].fault_length;
          FaultLong:  expected[stat_index(RegStatDiscarded)] += settings[index].fault_length;
          default: begin
            expected[stat_index(RegStatFilled)] +=
                (jobs[index].bands - settings[index].fault_band) * Pixels;
          end
        endcase
      end
    end

    // How many cubes the lanes finish before ABORT depends on timing, and nothing says whether
    // the stripes it ends count as dropped, so those two counters are held to ranges.
    if (group.aborted) begin
      tb_check(stats[stat_index(RegStatCubes)] >= expected[stat_index(RegStatCubes
               )] && stats[stat_index(RegStatCubes)] - group.stats[stat_index(RegStatCubes
               )] <= packets_expected, $sformatf(
               "STAT_CUBES moved by %0d with %0d packets published of %0d",
               stats[stat_index(
                   RegStatCubes
               )] - group.stats[stat_index(
                   RegStatCubes
               )],
               published,
               packets_expected
               ));
      tb_check(stats[stat_index(RegStatDropped)] >= expected[stat_index(RegStatDropped
               )] - absent + logged_drop_jobs.size() && stats[stat_index(RegStatDropped
               )] <= expected[stat_index(RegStatDropped)] + partial, $sformatf(
               "STAT_DROPPED moved by %0d with %0d drops logged, %0d stripes absent, %0d in part",
               stats[stat_index(
                   RegStatDropped
               )] - group.stats[stat_index(
                   RegStatDropped
               )],
               logged_drop_jobs.size(),
               absent,
               partial
               ));
      expected[stat_index(RegStatCubes)]   = stats[stat_index(RegStatCubes)];
      expected[stat_index(RegStatDropped)] = stats[stat_index(RegStatDropped)];
    end
    if (!fill_known) begin
      expected[stat_index(RegStatFilled)] = stats[stat_index(RegStatFilled)];
      expected[stat_index(RegStatDiscarded)] = stats[stat_index(RegStatDiscarded)];
    end
    for (int index = 0; index < 17; index++) begin
      tb_check(stats[index] == expected[index], $sformatf(
               "jobs %0d to %0d: register %03x reads %0d, expected %0d",
               jobs[group.first].job_id,
               jobs[group.last].job_id,
               RegStatDiscarded + 12'(4 * index),
               stats[index],
               expected[index]
               ));
    end
    tb_check(consumed - group.consumed == published, $sformatf(
             "%0d descriptors taken, %0d packets published", consumed - group.consumed, published));
    $display(
        "jobs %0d to %0d: %0d stripes whole, %0d dropped, %0d in part, %0d packets, %0d bytes%s",
        jobs[group.first].job_id, jobs[group.last].job_id, whole_stripes, absent, partial,
        published, ring_end - group.ring_written, group.aborted ? ", aborted" : "");
    random_stripes += whole_stripes + absent + partial;
    random_dropped += absent;
    random_partial += partial;

    // status, interrupts and rings
    reg_read(RegStatus, data);
    tb_check(!data[StatusError], $sformatf("STATUS %08x with the job error bit", data));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone], $sformatf("IRQ_STATUS %08x without job done", data));
    tb_check(data[IrqDescriptor] == (published != 0), $sformatf(
             "IRQ_STATUS %08x with %0d packets published", data, published));
    if (!group.aborted) begin
      tb_check((data[IrqDropped] || drop_irq_seen) == (absent != 0), $sformatf(
               "IRQ_STATUS %08x, drop bit seen %0b, with %0d stripes dropped",
               data,
               drop_irq_seen,
               absent
               ));
    end
    tb_check(!data[IrqJobError] && !data[IrqEcc], $sformatf("IRQ_STATUS %08x with an error", data));
    tb_check(irq == |(data & 32'h3F), $sformatf("irq_o %0b with IRQ_STATUS %08x", irq, data));
    reg_write(RegIrqStatus, data);
    expect_reg(RegIrqStatus, '1, 32'h0, "IRQ_STATUS after clearing");
    expect_reg(RegDescProd, 32'hFFFF, 32'(desc_cons), "DESC_PROD");

    // the ring continues at DRING_WR, past the packets that an abort left unpublished
    if (group.aborted) begin
      expect_reg(RegErrorLog, 32'hFF, ReasonAborted, "ERROR_LOG after ABORT");
      dring_rd = ring_end;
      reg_write(RegDringRd, dring_rd);
      tb_ring_resync(ring_end);
      abort_written = 1'b0;
    end else begin
      tb_check(ring_end == tb_ring_written(), $sformatf(
               "DRING_WR %0d, %0d bytes taken", ring_end, tb_ring_written()));
    end
  endtask

  // the model is given the job's faulty line before each prepare
  task automatic set_fault(input job_setting_t setting);
    if (setting.event_kind == EventLineFault) begin
      tb_fault(setting.fault_kind, setting.fault_line, setting.fault_band, setting.fault_length);
    end
  endtask

  // at a given beat of the job, LPDDR takes no address for a while, so ingest backs up
  task automatic hold_lpddr(input longint unsigned beat, input job_setting_t setting);
    wait (u_sensor.beats >= beat);
    $display("LPDDR held for %0d clocks from clock %0d, beat %0d", setting.hold_clocks, cycle,
             u_sensor.beats);
    u_lpddr.ready_percent = 0;
    u_lpddr.ar_ready_percent = 0;
    wait_cycles(setting.hold_clocks);
    u_lpddr.ready_percent = setting.lpddr_ready;
    u_lpddr.ar_ready_percent = setting.lpddr_ar_ready;
  endtask

  // the sensor stops at a given beat of the job, then ABORT ends every job in the engine
  task automatic abort_at(input longint unsigned beat);
    wait (u_sensor.beats >= beat);
    u_sensor.stopped = 1'b1;
    wait_cycles(4);
    abort_written = 1'b1;
    reg_write(RegCtrl, 32'h2);
    $display("ABORT at clock %0d, beat %0d", cycle, u_sensor.beats);
  endtask

  // Jobs of random size, mode, filter, rate and harness settings, one after the other or started
  // while the previous one still codes. A job can have a faulty line, a hold of LPDDR that can
  // overflow the input FIFO, or an ABORT that ends its group.
  task automatic test_random_jobs();
    job_t jobs[$];
    job_setting_t settings[$];
    job_group_t group;
    int job_count;
    int first_id;
    longint unsigned budget;
    longint unsigned estimate;
    int unsigned ring_bytes;
    int unsigned descriptors;

    if (!$value$plusargs("random_clocks=%d", budget)) budget = 2000000;
    job_count = int'(draw_between(2, 4));
    first_id = int'(tb_random(200)) + 1;
    ring_bytes = 32'h0008_0000 << tb_random(6);
    descriptors = 32'h8 << tb_random(8);

    // draw every job, then shrink random jobs until the sequence fits the clock budget
    for (int index = 0; index < job_count; index++) begin
      job_t job;
      job_setting_t setting;
      int mode;
      int pattern;
      int bands;
      int stripes;
      int unsigned kind;
      mode = int'(tb_random(3));
      pattern = tb_random(10) < 8 ? PatternScene : int'(draw_between(1, 3));
      kind = tb_random(10);
      bands = kind < 6 ? 16 : kind < 9 ? 32 : 16 * int'(draw_between(3, 4));
      stripes = int'(draw_between(1, 4));
      job = make_job(index, pattern, bands, stripes, mode, first_id + index);
      job.filter = mode == JobLossless ? 0 : int'(tb_random(2));
      job.cap = int'(draw_between(1, 16));

      // per band for now, one budget in ten below 48 bytes per cube
      if (mode == JobFixedRate) begin
        if (tb_random(10) == 0) job.budget = int'(draw_between(0, 47));
        else job.budget = int'(draw_between(128, 8192));
      end

      setting.permille = tb_random(2) == 0 ? 1000 : draw_between(300, 1000);
      setting.overlap = index != 0 && tb_random(2) == 1;
      setting.lpddr_ready = draw_between(40, 100);
      setting.lpddr_ar_ready = draw_between(40, 100);
      setting.lpddr_b = draw_between(40, 100);
      setting.lpddr_latency_min = draw_between(10, 150);
      setting.lpddr_latency_max = setting.lpddr_latency_min + draw_between(0, 250);
      setting.lpddr_b_delay_min = draw_between(2, 40);
      setting.lpddr_b_delay_max = setting.lpddr_b_delay_min + draw_between(0, 120);
      setting.mass_ready = draw_between(40, 100);
      setting.mass_b = draw_between(40, 100);
      setting.mass_b_delay_min = draw_between(2, 40);
      setting.mass_b_delay_max = setting.mass_b_delay_min + draw_between(0, 120);
      setting.consume_interval = draw_between(100, 4000);
      setting.consume_batch = tb_random(5);

      // events: none in 9 jobs of 20, a faulty line in 4, a hold of LPDDR in 4, ABORT in 3
      kind = tb_random(20);
      setting.event_kind = kind < 9 ? EventNone : kind < 13 ? EventLineFault :
          kind < 17 ? EventHold : EventAbort;
      setting.fault_kind = FaultNone;
      setting.fault_line = -1;
      setting.fault_band = 0;
      setting.fault_length = 0;
      setting.event_beat = 0;
      setting.hold_clocks = setting.event_kind == EventHold ? draw_between(2000, 30000) : 0;
      jobs.push_back(job);
      settings.push_back(setting);
    end

    // Bands go first, then whole jobs down to two, then sensor rate and stripes last, so that
    // jobs of several stripes remain.
    for (int tries = 0; tries < 10000; tries++) begin
      int index;
      estimate = 0;
      foreach (jobs[job]) estimate += estimate_clocks(jobs[job], settings[job]);
      if (estimate <= budget) break;
      index = int'(tb_random(jobs.size()));
      if (jobs[index].bands > 16) jobs[index].bands -= 16;
      else if (jobs.size() > 2) begin
        void'(jobs.pop_back());
        void'(settings.pop_back());
      end else if (settings[index].permille < 1000) begin
        settings[index].permille = settings[index].permille > 800 ? 1000 :
            settings[index].permille + 200;
      end else if (jobs[index].stripes > 1) jobs[index].stripes--;
      else if (jobs.size() > 1) begin
        void'(jobs.pop_back());
        void'(settings.pop_back());
      end
    end
    job_count = jobs.size();

    // the events' places, now that the jobs' sizes are known
    foreach (jobs[index]) begin
      longint unsigned beats;
      int lines;
      beats = longint'(jobs[index].stripes) * StripeLines * jobs[index].bands * Pixels;
      lines = jobs[index].stripes * StripeLines;
      case (settings[index].event_kind)
        EventLineFault: begin
          settings[index].fault_kind = int'(draw_between(FaultShort, FaultMissingBands));
          // a missing band-line is filled at the next line's tuser, so the job's last line has
          // none missing
          settings[index].fault_line =
              int'(tb_random(settings[index].fault_kind == FaultMissingBands ? lines - 1 : lines));
          settings[index].fault_band = settings[index].fault_kind == FaultMissingBands ?
              int'(draw_between(1, jobs[index].bands - 1)) : int'(tb_random(jobs[index].bands));
          settings[index].fault_length = settings[index].fault_kind == FaultShort ?
              int'(draw_between(1, Pixels - 1)) : int'(draw_between(1, 200));
        end
        EventHold, EventAbort: settings[index].event_beat = 64'(tb_random(32'(beats - 1))) + 1;
        default: ;
      endcase

      // nothing follows an ABORT in its group
      if (settings[index].event_kind == EventAbort && index + 1 < job_count) begin
        settings[index+1].overlap = 1'b0;
      end
      random_events[settings[index].event_kind]++;
    end

    // budgets scale with the band count, the quality plane with the job's top plane
    foreach (jobs[index]) begin
      if (jobs[index].mode == JobFixedRate) begin
        jobs[index].budget = jobs[index].bands * jobs[index].budget +
            int'(tb_random(jobs[index].bands));
      end
      if (jobs[index].mode == JobFixedQuality) begin
        int top_planes;
        set_fault(settings[index]);
        prepare(jobs[index]);
        top_planes = tb_job_top_plane(jobs[index].job_id);
        jobs[index].quality = int'(draw_between(0, top_planes < 0 ? 0 : top_planes));
      end
      set_fault(settings[index]);
      prepare(jobs[index]);
    end

    $display("random_jobs: %0d jobs, data ring %0d bytes, %0d descriptors, about %0d clocks",
             job_count, ring_bytes, descriptors, estimate);
    foreach (jobs[index]) begin
      $display(
          "job %0d: %0d bands, %0d stripes, mode %0d, filter %s, quality %0d, budget %0d, cap %0d, pattern %0d, %0d packets",
          jobs[index].job_id, jobs[index].bands, jobs[index].stripes, jobs[index].mode,
          jobs[index].filter != 0 ? "9/7" : "5/3", jobs[index].quality, jobs[index].budget,
          jobs[index].cap, jobs[index].pattern, jobs[index].packets);
      $display(
          "job %0d: %0d permille, %s, LPDDR ready %0d/%0d/%0d %%, latency %0d to %0d, B delay %0d to %0d, mass ready %0d/%0d %%, B delay %0d to %0d, consumer every %0d clocks, batch %0d",
          jobs[index].job_id, settings[index].permille,
          settings[index].overlap ? "overlapped" : "alone", settings[index].lpddr_ready,
          settings[index].lpddr_ar_ready, settings[index].lpddr_b,
          settings[index].lpddr_latency_min, settings[index].lpddr_latency_max,
          settings[index].lpddr_b_delay_min, settings[index].lpddr_b_delay_max,
          settings[index].mass_ready, settings[index].mass_b, settings[index].mass_b_delay_min,
          settings[index].mass_b_delay_max, settings[index].consume_interval,
          settings[index].consume_batch);
      case (settings[index].event_kind)
        EventLineFault: begin
          $display("job %0d: line %0d faulty, kind %0d, band %0d, length %0d", jobs[index].job_id,
                   settings[index].fault_line, settings[index].fault_kind,
                   settings[index].fault_band, settings[index].fault_length);
        end
        EventHold: begin
          $display("job %0d: LPDDR held for %0d clocks from beat %0d", jobs[index].job_id,
                   settings[index].hold_clocks, settings[index].event_beat);
        end
        EventAbort: begin
          $display("job %0d: ABORT at beat %0d", jobs[index].job_id, settings[index].event_beat);
        end
        default: ;
      endcase
    end

    program_rings(ring_bytes, descriptors);
    foreach (jobs[index]) begin
      longint unsigned start_timeout;
      longint unsigned first_beat;

      // a group starts on the idle engine
      if (!settings[index].overlap) begin
        group.first = index;
        read_stats(group.stats);
        group.beats = u_sensor.beats;
        group.band_lines = band_lines_sent;
        group.ring_written = tb_ring_written();
        group.consumed = consumed;
        group.deadline = 0;
        group.aborted = 1'b0;
        logged_drop_jobs.delete();
        logged_drop_stripes.delete();
        drop_irq_seen = 1'b0;
        drop_watch_on = 1'b1;
        fork
          watch_drops();
        join_none
      end

      set_harness(settings[index]);
      consumer_on = 1'b1;
      program_job(jobs[index]);
      start_timeout = index == 0 ? 100000 : job_timeout(jobs[index-1]);
      start_when_accepted(jobs[index], 32'(start_timeout));
      $display("job %0d started at clock %0d", jobs[index].job_id, cycle);
      first_beat = u_sensor.beats;
      u_sensor.fault_kind = settings[index].fault_kind;
      u_sensor.fault_line = settings[index].fault_line;
      u_sensor.fault_band = settings[index].fault_band;
      u_sensor.fault_length = settings[index].fault_length;
      fork
        u_sensor.send_lines(jobs[index].slot, 0, jobs[index].stripes * StripeLines,
                            jobs[index].bands);
        if (settings[index].event_kind == EventHold) begin
          hold_lpddr(first_beat + settings[index].event_beat, settings[index]);
        end
        if (settings[index].event_kind == EventAbort) begin
          abort_at(first_beat + settings[index].event_beat);
        end
      join
      u_sensor.fault_kind = FaultNone;
      u_sensor.fault_line = -1;
      group.aborted = group.aborted || settings[index].event_kind == EventAbort;
      group.deadline = (group.deadline > cycle ? group.deadline : cycle) + job_timeout(jobs[index]);

      if (index == job_count - 1 || !settings[index+1].overlap) begin
        group.last = index;
        finish_group(jobs, settings, group);
      end
    end
    $display(
        "random_jobs: %0d stripes, %0d dropped, %0d published in part, %0d jobs with a faulty line, %0d with LPDDR held, %0d aborted",
        random_stripes, random_dropped, random_partial, random_events[EventLineFault],
        random_events[EventHold], random_events[EventAbort]);
  endtask
