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
  } job_setting_t;

  // what a group of jobs between two idle points has to show
  typedef struct {
    int first;
    int last;
    logic [31:0] stats[17];
    longint unsigned beats;
    int unsigned ring_written;
    int unsigned consumed;
    longint unsigned deadline;
  } job_group_t;

  // drops logged while a group runs, as (job, stripe)
  int logged_drop_jobs[$];
  int logged_drop_stripes[$];
  bit drop_irq_seen;
  bit drop_watch_on;

  function automatic int unsigned draw_between(input int unsigned low, input int unsigned high);
    return low + tb_random(high - low + 1);
  endfunction

  function automatic longint unsigned estimate_clocks(input job_t job, input job_setting_t setting);
    return longint'(job.bands) * job.stripes * StripeLines * Pixels * 1000 / longint'(setting.permille)
        + longint'(RandomJobOverhead);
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
          tb_check(32'(log_entry[7:0]) == ReasonRefused, $sformatf(
                   "ERROR_LOG %08x after a drop, reason %0d", log_entry, log_entry[7:0]));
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

  // Every stripe of the group's jobs is published whole or dropped, and the counters
  // moved by exactly what was sent and published.
  task automatic finish_group(ref job_t jobs[$], input job_group_t group);
    bit idle;
    logic [31:0] stats[17];
    logic [31:0] data;
    logic [31:0] expected[17];
    int unsigned absent;
    int unsigned whole_stripes;
    int unsigned published;
    int unsigned band_lines;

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
    whole_stripes = 0;
    published = 0;
    band_lines = 0;
    for (int index = group.first; index <= group.last; index++) begin
      int whole;
      whole = 0;
      for (int stripe = 0; stripe < jobs[index].stripes; stripe++) begin
        int packets;
        packets = tb_stripe_published(jobs[index].job_id, stripe);
        if (packets == 0) begin
          absent++;
          tb_drop_stripe(jobs[index].job_id, stripe);
          $display("job %0d stripe %0d: no packet, taken as dropped", jobs[index].job_id, stripe);
        end else begin
          tb_check(packets == jobs[index].bands, $sformatf(
                   "job %0d stripe %0d: %0d of %0d packets",
                   jobs[index].job_id,
                   stripe,
                   packets,
                   jobs[index].bands
                   ));
          whole++;
        end
      end
      void'(tb_missing(jobs[index].job_id, 1));
      if (jobs[index].mode == JobLossless) check_samples(jobs[index], whole);
      if (jobs[index].mode == JobFixedRate) tb_budget_report(jobs[index].job_id, 0);
      if (jobs[index].mode != JobLossless && whole != 0) tb_decode_report(jobs[index].slot);
      whole_stripes += whole;
      published += tb_job_count(jobs[index].job_id, CountPublished);
      band_lines += jobs[index].bands * jobs[index].stripes * StripeLines;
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
    read_stats(stats);
    expected = group.stats;
    expected[stat_index(RegStatSamples)] += 32'(u_sensor.beats - group.beats);
    expected[stat_index(RegStatBandLines)] += band_lines;
    expected[stat_index(RegStatDropped)] += absent;
    expected[stat_index(RegStatPackets)] += published;
    expected[stat_index(RegStatCubes)] += published;
    expected[stat_index(RegStatStripes)] += whole_stripes;
    expected[stat_index(RegStatBytes)] += tb_ring_written() - group.ring_written;
    for (int index = group.first; index <= group.last; index++) begin
      int job_id;
      job_id = jobs[index].job_id;
      expected[stat_index(RegStatTruncated)] += tb_job_count(job_id, CountTruncated);
      expected[stat_index(RegStatOverlong)] += tb_job_count(job_id, CountOverlong);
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
    $display("jobs %0d to %0d: %0d stripes whole, %0d dropped, %0d packets, %0d bytes",
             jobs[group.first].job_id, jobs[group.last].job_id, whole_stripes, absent, published,
             tb_ring_written() - group.ring_written);

    // status, interrupts and rings
    reg_read(RegStatus, data);
    tb_check(!data[StatusError], $sformatf("STATUS %08x with the job error bit", data));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone], $sformatf("IRQ_STATUS %08x without job done", data));
    tb_check(data[IrqDescriptor] == (published != 0), $sformatf(
             "IRQ_STATUS %08x with %0d packets published", data, published));
    tb_check(
        (data[IrqDropped] || drop_irq_seen) == (absent != 0), $sformatf(
        "IRQ_STATUS %08x, drop bit seen %0b, with %0d stripes dropped", data, drop_irq_seen, absent
        ));
    tb_check(!data[IrqJobError] && !data[IrqEcc], $sformatf("IRQ_STATUS %08x with an error", data));
    tb_check(irq == |(data & 32'h3F), $sformatf("irq_o %0b with IRQ_STATUS %08x", irq, data));
    reg_write(RegIrqStatus, data);
    expect_reg(RegIrqStatus, '1, 32'h0, "IRQ_STATUS after clearing");
    expect_reg(RegDringWr, '1, tb_ring_written(), "DRING_WR");
    expect_reg(RegDescProd, 32'hFFFF, 32'(desc_cons), "DESC_PROD");
  endtask

  // jobs of random size, mode, filter, rate and harness settings, one after the other or
  // started while the previous one still codes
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

    if (!$value$plusargs("random_clocks=%d", budget)) budget = 1500000;
    job_count = int'(draw_between(3, 6));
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
      mode = int'(tb_random(3));
      pattern = tb_random(10) < 8 ? PatternScene : int'(draw_between(1, 3));
      bands = 16 * int'(draw_between(1, 4));
      stripes = int'(draw_between(1, 3));
      job = make_job(index, pattern, bands, stripes, mode, first_id + index);
      job.filter = mode == JobLossless ? 0 : int'(tb_random(2));
      job.cap = int'(draw_between(1, 16));

      // per band for now, one budget in ten below 48 bytes per cube
      if (mode == JobFixedRate) begin
        if (tb_random(10) == 0) job.budget = int'(draw_between(0, 47));
        else job.budget = int'(draw_between(128, 8192));
      end

      setting.permille = draw_between(200, 1000);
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
      jobs.push_back(job);
      settings.push_back(setting);
    end
    for (int tries = 0; tries < 10000; tries++) begin
      int index;
      estimate = 0;
      foreach (jobs[job]) estimate += estimate_clocks(jobs[job], settings[job]);
      if (estimate <= budget) break;
      index = int'(tb_random(job_count));
      if (jobs[index].stripes > 1) jobs[index].stripes--;
      else if (jobs[index].bands > 16) jobs[index].bands -= 16;
      else if (settings[index].permille > 800) settings[index].permille = 1000;
      else settings[index].permille += 200;
    end

    // budgets scale with the band count, the quality plane with the job's top plane
    foreach (jobs[index]) begin
      if (jobs[index].mode == JobFixedRate) begin
        jobs[index].budget = jobs[index].bands * jobs[index].budget +
            int'(tb_random(jobs[index].bands));
      end
      if (jobs[index].mode == JobFixedQuality) begin
        int top_planes;
        prepare(jobs[index]);
        top_planes = tb_job_top_plane(jobs[index].job_id);
        jobs[index].quality = int'(draw_between(0, top_planes < 0 ? 0 : top_planes));
      end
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
    end

    program_rings(ring_bytes, descriptors);
    foreach (jobs[index]) begin
      longint unsigned start_timeout;

      // a group starts on the idle engine
      if (!settings[index].overlap) begin
        group.first = index;
        read_stats(group.stats);
        group.beats = u_sensor.beats;
        group.ring_written = tb_ring_written();
        group.consumed = consumed;
        group.deadline = 0;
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
      u_sensor.send_lines(jobs[index].slot, 0, jobs[index].stripes * StripeLines,
                          jobs[index].bands);
      group.deadline = (group.deadline > cycle ? group.deadline : cycle) + job_timeout(jobs[index]);

      if (index == job_count - 1 || !settings[index+1].overlap) begin
        group.last = index;
        finish_group(jobs, group);
      end
    end
  endtask
