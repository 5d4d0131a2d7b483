  import "DPI-C" function void tb_fault_more(
    input int kind,
    input int line,
    input int band,
    input int length
  );

  typedef struct {
    int job;
    int stripe;
    int cube;
    int last_bits;
    int unsigned payload;
    int unsigned stream;
    int header_flags;
  } published_t;

  // a failed job-end rule is also reported as an error of the simulator
  function automatic void check_with_error(input bit condition, input string what);
    if (!condition) $error("%s", what);
    tb_check(condition, what);
  endfunction

  function automatic int unsigned ring_address(input int unsigned offset);
    return DringBase + (offset & (dring_size - 1));
  endfunction

  // descriptor n and its packet header as the mass-memory model holds them
  function automatic published_t read_published(input int unsigned index);
    published_t entry;
    int unsigned address;
    int unsigned first_byte;
    logic [31:0] word;
    address = DescBase + 16 * (index & (desc_count - 1));
    first_byte = tb_mem_word(MemMass, address);
    word = tb_mem_word(MemMass, address + 8);
    entry.job = int'(word[7:0]);
    entry.stripe = int'(word[23:8]);
    entry.cube = int'(word[31:24]);
    entry.last_bits = int'(tb_mem_word(MemMass, address + 12) & 32'h6);
    entry.payload = tb_mem_word(MemMass, ring_address(first_byte + 20));
    entry.stream = tb_mem_word(MemMass, ring_address(first_byte + 24));
    entry.header_flags = int'(tb_mem_word(MemMass, ring_address(first_byte + 28)) & 32'hFF);
    return entry;
  endfunction

  // Descriptors and packets are read back from the rings after the job, so neither ring may have
  // wrapped since program_rings.
  task automatic check_rings_unwrapped(input string what, output logic [31:0] produced,
                                       output bit unwrapped);
    reg_read(RegDescProd, produced);
    unwrapped = produced <= desc_count && tb_ring_written() <= dring_size;
    tb_check(unwrapped, $sformatf(
             "%s: %0d descriptors and %0d ring bytes since the rings were set, more than they hold",
             what,
             produced,
             tb_ring_written()
             ));
  endtask

  // DESC_PROD does not move for a job once its IRQ_STATUS bit 1 was seen with done_prod
  task automatic check_quiet_after_done(input int job_id, input int unsigned done_prod);
    logic [31:0] produced;
    bit unwrapped;
    int later;
    check_rings_unwrapped($sformatf("job %0d after its end", job_id), produced, unwrapped);
    if (!unwrapped) return;
    tb_check(done_prod <= produced, $sformatf(
             "DESC_PROD %0d, below the %0d read at the end of job %0d", produced, done_prod, job_id
             ));
    later = 0;
    for (int unsigned index = done_prod; index < produced; index++) begin
      published_t entry;
      entry = read_published(index);
      if (entry.job == job_id) begin
        later++;
        $error(
            "descriptor %0d (job %0d stripe %0d cube %0d) published after IRQ_STATUS bit 1 of its job, seen with DESC_PROD at %0d",
            index, entry.job, entry.stripe, entry.cube, done_prod);
      end
    end
    $display("job %0d: %0d descriptors published after its end, %0d of them its own", job_id,
             produced - done_prod, later);
    tb_check(
        later == 0, $sformatf(
        "job %0d: %0d descriptors of its own published after its IRQ_STATUS bit 1", job_id, later));
  endtask

  // software on an interrupt, with STATUS read before and after
  task automatic take_interrupt(output logic [31:0] status_before, output logic [31:0] irq_status,
                                output logic [31:0] produced, output logic [31:0] status_after);
    reg_read(RegStatus, status_before);
    reg_read(RegIrqStatus, irq_status);
    if (irq_status != 0) reg_write(RegIrqStatus, irq_status);
    reg_read(RegDescProd, produced);
    reg_read(RegStatus, status_after);
  endtask

  // LPDDR is held from the end of stripe 0 to the end of stripe 1, so the input FIFO overflows in
  // stripe 1, the job's last. The mass memory takes no write until stripe 0 has been coding for
  // a while, so every packet of stripe 0 is still to be published at the drop.
  task automatic test_last_stripe_dropped_pending();
    job_t job;
    logic [31:0] status_before;
    logic [31:0] irq_status;
    logic [31:0] produced;
    logic [31:0] status_after;
    logic [31:0] data;
    int unsigned mass_ready;
    int unsigned ready_percent;
    int unsigned ar_ready_percent;
    int unsigned writes_before;
    int unsigned reads_before;
    int unsigned drop_prod;
    int unsigned done_prod;
    int unsigned early_clears;
    int earlier_packets;
    int last_index;
    longint unsigned first_beat;
    longint unsigned stripe_beats;
    longint unsigned deadline;
    longint unsigned drop_cycle;
    longint unsigned release_cycle;
    bit drop_seen;
    bit done_seen;
    bit released;
    bit unwrapped;
    bit idle;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 2, JobLossless, 101);
    prepare(job);
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    consumer_on = 1'b1;

    mass_ready = u_mass.ready_percent;
    u_mass.ready_percent = 0;
    program_job(job);
    start_when_accepted(job, 100000);
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    fork
      u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      begin
        wait (u_sensor.beats >= first_beat + stripe_beats);
        ready_percent = u_lpddr.ready_percent;
        ar_ready_percent = u_lpddr.ar_ready_percent;
        u_lpddr.ready_percent = 0;
        u_lpddr.ar_ready_percent = 0;
        wait_cycles(2);
        writes_before = u_lpddr.writes_accepted;
        reads_before  = u_lpddr.reads_accepted;
        $display("LPDDR held from clock %0d, beat %0d", cycle, u_sensor.beats - first_beat);
      end
    join
    wait_cycles(2000);
    tb_check(u_lpddr.writes_accepted == writes_before && u_lpddr.reads_accepted == reads_before,
             $sformatf(
             "LPDDR took %0d writes and %0d reads during the hold",
             u_lpddr.writes_accepted - writes_before,
             u_lpddr.reads_accepted - reads_before
             ));
    u_lpddr.ready_percent = ready_percent;
    u_lpddr.ar_ready_percent = ar_ready_percent;
    $display("LPDDR released at clock %0d", cycle);

    // interrupts taken until the job ends
    drop_seen = 1'b0;
    done_seen = 1'b0;
    released = 1'b0;
    early_clears = 0;
    drop_prod = 0;
    done_prod = 0;
    drop_cycle = 0;
    release_cycle = 0;
    deadline = cycle + job_timeout(job);
    fork
      while (!done_seen && cycle < deadline) begin
        take_interrupt(status_before, irq_status, produced, status_after);
        if (irq_status[IrqDropped] && !drop_seen) begin
          drop_seen  = 1'b1;
          drop_prod  = produced;
          drop_cycle = cycle;
          reg_read(RegErrorLog, data);
          $display("drop at clock %0d: IRQ_STATUS %08x, DESC_PROD %0d, ERROR_LOG %08x", cycle,
                   irq_status, produced, data);
          tb_check(data == {8'(job.job_id), 16'd1, 8'(ReasonOverflow)}, $sformatf(
                   "ERROR_LOG %08x at the drop, expected reason %0d for stripe 1 of job %0d",
                   data,
                   ReasonOverflow,
                   job.job_id
                   ));
          tb_drop_stripe(job.job_id, 1);
        end
        if (irq_status[IrqJobDone]) begin
          done_seen = 1'b1;
          done_prod = produced;
          $display("job done at clock %0d: IRQ_STATUS %08x, DESC_PROD %0d, STATUS %08x", cycle,
                   irq_status, produced, status_after);
          tb_check(drop_seen, $sformatf(
                   "IRQ_STATUS %08x: job done without the drop of stripe 1", irq_status));
          tb_check(!status_after[StatusActive], $sformatf(
                   "STATUS %08x after IRQ_STATUS bit 1: a job still in flight", status_after));
        end else if (!status_before[StatusActive]) begin
          if (early_clears == 0) begin
            $display("STATUS %08x at clock %0d with IRQ_STATUS %08x", status_before, cycle,
                     irq_status);
          end
          early_clears++;
        end
        if (!done_seen) wait_cycles(200);
      end
      begin
        logic [31:0] cubes;
        // held until stripe 0 codes, long after stripe 1's drop has left the transform
        cubes = 0;
        while (!(drop_seen && cubes != 0) && cycle < deadline) begin
          wait_cycles(1000);
          reg_read(RegStatCubes, cubes);
        end
        wait_cycles(20000);
        u_mass.ready_percent = mass_ready;
        released = 1'b1;
        release_cycle = cycle;
        $display("mass memory released at clock %0d, %0d cubes coded", cycle, cubes);
      end
    join

    tb_check(drop_seen, "no drop interrupt for stripe 1");
    tb_check(done_seen, $sformatf("job %0d: no IRQ_STATUS bit 1 within the timeout", job.job_id));
    tb_check(early_clears == 0, $sformatf(
             "STATUS bit 0 clear in %0d reads before IRQ_STATUS bit 1", early_clears));
    tb_check(drop_seen && drop_prod < job.bands && released && release_cycle > drop_cycle,
             $sformatf(
             "scenario not reached: drop with DESC_PROD at %0d, mass memory released at clock %0d",
             drop_prod,
             release_cycle
             ));

    // every packet of stripe 0 comes before DESC_PROD as read with bit 1
    wait_idle(job_timeout(job), idle);
    tb_check(idle, "engine not idle after the job");
    wait_cycles(2000);
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();
    check_rings_unwrapped("job end", produced, unwrapped);
    earlier_packets = 0;
    last_index = -1;
    for (int unsigned index = 0; unwrapped && index < done_prod && index < produced; index++) begin
      published_t entry;
      entry = read_published(index);
      if (entry.job == job.job_id && entry.stripe == 0) begin
        earlier_packets++;
        if (entry.last_bits != 0) last_index = int'(index);
      end
    end
    check_with_error(done_seen && earlier_packets == job.bands, $sformatf(
                     "IRQ_STATUS bit 1 of job %0d seen with DESC_PROD at %0d, when %0d of the %0d packets of stripe 0 had been published",
                     job.job_id,
                     done_prod,
                     earlier_packets,
                     job.bands
                     ));
    $display("stripe 0: last packet at descriptor %0d, job done seen with DESC_PROD at %0d",
             last_index, done_prod);
    check_quiet_after_done(job.job_id, done_prod);

    void'(tb_missing(job.job_id, 1));
    check_samples(job, 1);
    expect_reg(RegStatDropped, '1, 1, "STAT_DROPPED");
    expect_reg(RegStatPackets, '1, job.bands, "STAT_PACKETS");
    expect_reg(RegStatStripes, '1, 1, "STAT_STRIPES");
    expect_reg(RegErrorLog, '1, {8'(job.job_id), 16'd1, 8'(ReasonOverflow)},
               "ERROR_LOG after the job");
    reg_read(RegStatus, data);
    tb_check(!data[StatusActive] && !data[StatusError], $sformatf("STATUS %08x after the job", data
             ));
    expect_reg(RegDringWr, '1, tb_ring_written(), "DRING_WR");
  endtask

  localparam int StatFaults = 3;
  localparam int StatCounters = 6;

  // one line fault at a time, the sensor's own
  task automatic send_faulty_lines(input job_t job, input int kinds[StatFaults],
                                   input int lines[StatFaults], input int bands[StatFaults],
                                   input int lengths[StatFaults]);
    int next_line;
    next_line = 0;
    for (int index = 0; index < StatFaults; index++) begin
      u_sensor.send_lines(job.slot, next_line, lines[index] - next_line, job.bands);
      u_sensor.fault_kind   = kinds[index];
      u_sensor.fault_line   = lines[index];
      u_sensor.fault_band   = bands[index];
      u_sensor.fault_length = lengths[index];
      u_sensor.send_lines(job.slot, lines[index], 1, job.bands);
      u_sensor.fault_kind = FaultNone;
      u_sensor.fault_line = -1;
      next_line = lines[index] + 1;
    end
    u_sensor.send_lines(job.slot, next_line, job.stripes * StripeLines - next_line, job.bands);
  endtask

  // STAT_TRUNCATED and STAT_OVERLONG against the packets read back
  task automatic test_stats_truncated_overlong();
    job_t job;
    int kinds[StatFaults];
    int lines[StatFaults];
    int bands[StatFaults];
    int lengths[StatFaults];
    logic [11:0] counters[StatCounters];
    logic [31:0] at_start[StatCounters];
    logic [31:0] at_end[StatCounters];
    logic [31:0] prod_start;
    logic [31:0] produced;
    int unsigned packets_before;
    int descriptors;
    int truncated;
    int overlong;
    int line_only;
    int both;
    int model_truncated;
    int model_overlong;
    bit unwrapped;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 2, JobFixedRate, 102);

    // The cap of 2,740 bytes lies just under the 3,072 stream bytes of a 4 KB slot, so that the
    // busier cubes overflow it and the quieter ones do not, and the budget cuts most packets.
    job.slot_bytes = 4096;
    job.budget = 35968;
    job.cap = 5;
    // a long band-line and extra band-lines in stripe 0, a short band-line in stripe 1
    kinds = '{FaultLong, FaultExtraBands, FaultShort};
    lines = '{5, 9, 40};
    bands = '{3, 0, 7};
    lengths = '{40, 2, 300};
    tb_fault(kinds[2], lines[2], bands[2], lengths[2]);
    tb_fault_more(kinds[0], lines[0], bands[0], lengths[0]);
    tb_fault_more(kinds[1], lines[1], bands[1], lengths[1]);
    prepare(job);

    counters = '{
        RegStatPackets,
        RegStatTruncated,
        RegStatOverlong,
        RegStatFilled,
        RegStatDiscarded,
        RegStatDropped
    };
    program_job(job);
    foreach (counters[index]) reg_read(counters[index], at_start[index]);
    reg_read(RegDescProd, prod_start);
    packets_before = consumed;
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    send_faulty_lines(job, kinds, lines, bands, lengths);
    finish_job(job, packets_before);
    foreach (counters[index]) reg_read(counters[index], at_end[index]);

    // counted from the packets in the ring
    check_rings_unwrapped("stats", produced, unwrapped);
    descriptors = int'(produced - prod_start);
    truncated = 0;
    overlong = 0;
    line_only = 0;
    both = 0;
    for (int unsigned index = prod_start; unwrapped && index < produced; index++) begin
      published_t entry;
      entry = read_published(index);
      tb_check(entry.job == job.job_id, $sformatf(
               "descriptor %0d names job %0d, expected %0d", index, entry.job, job.job_id));
      if (entry.payload < entry.stream) truncated++;
      if (entry.header_flags[3]) overlong++;
      if (entry.header_flags[1] && !entry.header_flags[3]) line_only++;
      if (entry.header_flags[1] && entry.header_flags[3]) both++;
    end
    $display(
        "%0d packets: %0d truncated, %0d overlong, %0d with header bit 1 alone, %0d with bits 1 and 3",
        descriptors, truncated, overlong, line_only, both);
    $display("statistics: %0d packets, %0d truncated, %0d overlong", at_end[0] - at_start[0],
             at_end[1] - at_start[1], at_end[2] - at_start[2]);
    tb_check(descriptors == int'(consumed - packets_before), $sformatf(
             "%0d descriptors published, %0d taken", descriptors, consumed - packets_before));
    model_truncated = tb_job_count(job.job_id, CountTruncated);
    model_overlong  = tb_job_count(job.job_id, CountOverlong);
    tb_check(truncated == model_truncated && overlong == model_overlong, $sformatf(
             "%0d truncated and %0d overlong packets read, the model's packets have %0d and %0d",
             truncated,
             overlong,
             model_truncated,
             model_overlong
             ));
    tb_check(truncated > 0 && overlong > 0 && line_only > 0, $sformatf(
             "scenario not reached: %0d truncated, %0d overlong, %0d with header bit 1 alone",
             truncated,
             overlong,
             line_only
             ));

    tb_check(at_end[0] - at_start[0] == 32'(descriptors), $sformatf(
             "STAT_PACKETS moved by %0d, %0d descriptors", at_end[0] - at_start[0], descriptors));
    tb_check(at_end[1] - at_start[1] == 32'(truncated), $sformatf(
             "STAT_TRUNCATED moved by %0d, %0d packets with a payload below the stream length",
             at_end[1] - at_start[1],
             truncated
             ));
    tb_check(at_end[2] - at_start[2] == 32'(overlong), $sformatf(
             "STAT_OVERLONG moved by %0d, %0d packets with header bit 3",
             at_end[2] - at_start[2],
             overlong
             ));
    tb_check(at_end[3] - at_start[3] == 32'(Pixels - lengths[2]), $sformatf(
             "STAT_FILLED moved by %0d, expected %0d", at_end[3] - at_start[3], Pixels - lengths[2]
             ));
    tb_check(at_end[4] - at_start[4] == 32'(lengths[0] + lengths[1] * Pixels), $sformatf(
             "STAT_DISCARDED moved by %0d, expected %0d",
             at_end[4] - at_start[4],
             lengths[0] + lengths[1] * Pixels
             ));
    tb_check(at_end[5] == at_start[5], $sformatf(
             "STAT_DROPPED moved by %0d", at_end[5] - at_start[5]));
  endtask
