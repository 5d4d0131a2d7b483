  // bad-pixel map and replacement

  import "DPI-C" function void tb_badpix_clear();
  import "DPI-C" function void tb_badpix_mark(
    input int band,
    input int first,
    input int last
  );
  import "DPI-C" function void tb_badpix_unmark(
    input int band,
    input int first,
    input int last
  );
  import "DPI-C" function int tb_badpix_clusters(
    input int bands,
    input int permille
  );
  import "DPI-C" function int unsigned tb_badpix_word(input int index);
  import "DPI-C" function void tb_badpix_next(input int enable);
  import "DPI-C" function void tb_badpix_unread(input int index);
  import "DPI-C" function void tb_line_fault(
    input int kind,
    input int line,
    input int band,
    input int length
  );
  import "DPI-C" function int unsigned tb_ingest_count(
    input int job_id,
    input int what
  );

  localparam int CountFilled = 0;
  localparam int CountReplaced = 1;
  localparam int FaultTruncated = 5;
  localparam int unsigned BadpixPermille = 10;
  localparam int unsigned BadpixIdleTimeout = 2000;
  localparam int unsigned WordsPerBand = Pixels / MapWordWidth;

  typedef struct {
    int kind;
    int line;
    int band;
    int length;
  } line_fault_t;

  // map RAM, two rows of 2,048 words of 39 stored bits
  localparam int unsigned BadpixMapRows = 2;
  localparam int unsigned BadpixRowWords = 2048;

  event flip_badpix_map;
  int unsigned badpix_flip_word = 0;
  int unsigned badpix_flips = 0;

`ifndef TB_NETLIST
  `define TB_BADPIX_MAP_TILES u_dut.u_ingest.u_map.u_ram.gen_macros

  // Hamming bits 0 and 1 of one word, so the data read stays correct
  for (genvar row = 0; row < BadpixMapRows; row++) begin : g_flip_badpix_map
    always @(flip_badpix_map) begin
      if (badpix_flip_word / BadpixRowWords == row) begin
        `TB_BADPIX_MAP_TILES.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(
            11'(badpix_flip_word % BadpixRowWords), 6'(MapWordWidth));
        `TB_BADPIX_MAP_TILES.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(
            11'(badpix_flip_word % BadpixRowWords), 6'(MapWordWidth + 1));
        badpix_flips++;
      end
    end
  end

  `undef TB_BADPIX_MAP_TILES
`endif

  // The whole map from word 0, as software writes it. PSLVERR is counted over the map, so that
  // a refused map takes one check.
  task automatic write_badpix_map();
    bit slverr;
    int refused;
    u_apb.write(RegBadpixIndex, 0, slverr);
    refused = int'(slverr);
    for (int index = 0; index < MapWords; index++) begin
      u_apb.write(RegBadpixData, tb_badpix_word(index), slverr);
      refused += int'(slverr);
    end
    tb_check(refused == 0, $sformatf(
             "map write: %0d of %0d accesses answered with PSLVERR", refused, MapWords + 1));
  endtask

  // the whole map read back from word 0, which brings the index back to 0
  task automatic check_badpix_map(input string what);
    logic [31:0] data;
    bit slverr;
    int refused;
    int differing;
    int first;
    differing = 0;
    first = -1;
    u_apb.write(RegBadpixIndex, 0, slverr);
    refused = int'(slverr);
    for (int index = 0; index < MapWords; index++) begin
      u_apb.read(RegBadpixData, data, slverr);
      refused += int'(slverr);
      if (data != tb_badpix_word(index)) begin
        if (first < 0) first = index;
        differing++;
      end
    end
    tb_check(refused == 0, $sformatf(
             "%s: %0d of %0d accesses answered with PSLVERR", what, refused, MapWords + 1));
    tb_check(differing == 0, $sformatf(
             "%s: %0d map words differ from those written, first word %0d", what, differing, first
             ));
    expect_reg(RegBadpixIndex, '1, 0, {what, ": BADPIX_INDEX after reading the whole map"});
  endtask

  task automatic prepare_badpix(ref job_t job, input bit enable);
    tb_badpix_next(int'(enable));
    prepare(job);
    if (enable) $display("job %0d with the map", job.job_id);
    else $display("job %0d without the map", job.job_id);
    $display("job %0d: the model fills %0d and replaces %0d samples", job.job_id, tb_ingest_count(
             job.job_id, CountFilled), tb_ingest_count(job.job_id, CountReplaced));
  endtask

  task automatic program_badpix_job(input job_t job, input bit enable);
    program_job(job);
    reg_write(RegJobMode,
              job.mode | (job.filter << 4) | (job.quality << 8) | (job.cap << 16) |
                          (32'(enable) << JobModeBadpix));
  endtask

  task automatic run_badpix_job(ref job_t job, input bit enable, input int unsigned permille);
    int unsigned packets_before;
    packets_before = consumed;
    prepare_badpix(job, enable);
    program_badpix_job(job, enable);
    start_when_accepted(job, 100000);
    u_sensor.rate_permille = permille;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
    finish_job(job, packets_before);
  endtask

  // the model's counts, summed over the jobs given since reset
  task automatic expect_ingest_counts(input int job_ids[$], input string what);
    int unsigned filled;
    int unsigned replaced;
    filled   = 0;
    replaced = 0;
    foreach (job_ids[index]) begin
      filled += tb_ingest_count(job_ids[index], CountFilled);
      replaced += tb_ingest_count(job_ids[index], CountReplaced);
    end
    expect_reg(RegStatFilled, '1, filled, {what, ": STAT_FILLED"});
    expect_reg(RegStatReplaced, '1, replaced, {what, ": STAT_REPLACED"});
  endtask

  // Lines of a prepared job with at most one fault per line: a short band-line, missing
  // band-lines, or a band-line cut off without tlast and followed by a pause past IDLE_TIMEOUT.
  task automatic send_badpix_lines(input job_t job, input line_fault_t faults[$],
                                   input int unsigned pause);
    @(negedge clk);
    u_sensor.stopped = 1'b0;
    for (int line = 0; line < job.stripes * StripeLines; line++) begin
      line_fault_t fault;
      fault = '{FaultNone, line, 0, 0};
      foreach (faults[index]) begin
        if (faults[index].line == line) fault = faults[index];
      end
      for (int band = 0; band < job.bands; band++) begin
        int length;
        if (fault.kind == FaultMissingBands && band >= fault.band) break;
        length = Pixels;
        if ((fault.kind == FaultShort || fault.kind == FaultTruncated) && band == fault.band) begin
          length = fault.length;
        end
        for (int pixel = 0; pixel < length; pixel++) begin
          u_sensor.beat(
              14'(tb_sample(job.slot, line, band, pixel)), band == 0 && pixel == 0,
              pixel == length - 1 && !(fault.kind == FaultTruncated && band == fault.band));
        end
        if (fault.kind == FaultTruncated && band == fault.band) break;
      end
      // the sensor drives on a falling edge, and the pause ends on a rising one
      if (fault.kind == FaultTruncated) begin
        u_sensor.idle();
        wait_cycles(pause);
        @(negedge clk);
      end
    end
    u_sensor.idle();
  endtask

  // edge pixels, runs of 1 to 9 bad pixels and a whole bad band-line, lossless
  task automatic test_badpix_edges();
    job_t job;
    program_rings(32'h0100_0000, 1024);
    tb_badpix_clear();

    // edges alone and in pairs
    tb_badpix_mark(0, 0, 0);
    tb_badpix_mark(1, 1, 1);
    tb_badpix_mark(2, 510, 510);
    tb_badpix_mark(3, 511, 511);
    tb_badpix_mark(4, 0, 1);
    tb_badpix_mark(4, 510, 511);

    // runs at both edges, across a word boundary and inside a word
    for (int run = 1; run <= 9; run++) begin
      tb_badpix_mark(4 + run, 0, run - 1);
      tb_badpix_mark(4 + run, 64 - run / 2, 63 - run / 2 + run);
      tb_badpix_mark(4 + run, 300, 299 + run);
      tb_badpix_mark(4 + run, Pixels - run, Pixels - 1);
    end

    // every other pixel near both edges
    tb_badpix_mark(14, 2, 2);
    tb_badpix_mark(14, 4, 4);
    tb_badpix_mark(14, 6, 6);
    tb_badpix_mark(14, 505, 505);
    tb_badpix_mark(14, 507, 507);
    tb_badpix_mark(14, 509, 509);

    tb_badpix_mark(15, 0, Pixels - 1);
    write_badpix_map();

    job = make_job(0, PatternScene, 16, 1, JobLossless, 111);
    consumer_on = 1'b1;
    run_badpix_job(job, 1'b1, 1000);
    tb_check(tb_ingest_count(job.job_id, CountFilled) >= StripeLines * Pixels && tb_ingest_count(
             job.job_id, CountReplaced) != 0,
             "model: the whole bad band-line is not filled or nothing is replaced");
    expect_ingest_counts('{job.job_id}, "edges");
    expect_reg(RegStatEccUncorrected, '1, 0, "STAT_ECC_UNCORRECTED");
  endtask

  // Bad elements in and next to the spans filled for a short band-line, missing band-lines and
  // the idle timeout, lossless. The sensor runs at the flight rate, at which the interface
  // chapter promises fill without a drop.
  task automatic test_badpix_fill();
    job_t job;
    line_fault_t faults[$];
    program_rings(32'h0100_0000, 1024);
    tb_badpix_clear();
    tb_badpix_mark(7, 297, 299);
    tb_badpix_mark(7, 305, 305);
    tb_badpix_mark(8, 400, 404);
    tb_badpix_mark(10, 98, 99);
    tb_badpix_mark(10, 102, 103);
    tb_badpix_mark(13, 0, 0);
    tb_badpix_mark(3, 0, 2);
    tb_badpix_mark(11, 250, 250);
    tb_badpix_mark(15, 509, 511);
    void'(tb_badpix_clusters(16, BadpixPermille));
    write_badpix_map();
    reg_write(RegIdleTimeout, BadpixIdleTimeout);

    faults = '{
        '{FaultShort, 5, 7, 300},
        '{FaultShort, 6, 8, 405},
        '{FaultTruncated, 9, 10, 100},
        '{FaultMissingBands, 12, 12, 0},
        '{FaultShort, 20, 3, 1},
        '{FaultTruncated, 24, 11, 251},
        '{FaultShort, 27, 15, 508}
    };
    foreach (faults[index]) begin
      tb_line_fault(faults[index].kind, faults[index].line, faults[index].band,
                    faults[index].length);
    end

    job = make_job(0, PatternScene, 16, 1, JobLossless, 112);
    prepare_badpix(job, 1'b1);
    program_badpix_job(job, 1'b1);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 295;
    send_badpix_lines(job, faults, 2 * BadpixIdleTimeout);
    finish_job(job, 0);
    expect_ingest_counts('{job.job_id}, "fill");
    expect_reg(RegStatDiscarded, '1, 0, "STAT_DISCARDED");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    tb_check((tb_stripe_flags(job.job_id, 0) & 1) != 0,
             "no packet of the stripe has the fill flag");
    reg_write(RegIdleTimeout, 0);
  endtask

  // a fresh map of about 1% bad elements in clusters over the first bands, written whole
  task automatic write_clustered_map(input int bands);
    int bad;
    tb_badpix_clear();
    bad = tb_badpix_clusters(bands, BadpixPermille);
    $display("%0d bad elements in clusters over %0d bands", bad, bands);
    write_badpix_map();
  endtask

  // About 1% bad elements in clusters. At 16 bands a fixed-rate and a fixed-quality job of two
  // stripes each, at 64 bands one fixed-rate stripe, at 256 bands one fixed-quality stripe.
  task automatic test_badpix_random(input int bands);
    job_t jobs[$];
    int job_ids[$];
    program_rings(32'h0100_0000, 1024);
    write_clustered_map(256);
    if (bands != 256)
      jobs.push_back(make_job(0, PatternScene, bands, bands == 16 ? 2 : 1, JobFixedRate, 121));
    if (bands != 64)
      jobs.push_back(make_job(1, PatternScene, bands, bands == 16 ? 2 : 1, JobFixedQuality, 122));
    consumer_on = 1'b1;
    foreach (jobs[index]) begin
      job_t job;
      job = jobs[index];
      run_badpix_job(job, 1'b1, 1000);
      job_ids.push_back(job.job_id);
    end
    expect_ingest_counts(job_ids, "random");
  endtask

  // back-to-back jobs with the map on, off and on, each started as soon as START is accepted
  task automatic test_badpix_back_to_back();
    job_t jobs[3];
    bit enables[3];
    int unsigned packets_before;
    bit idle;
    logic [31:0] data;
    program_rings(32'h0100_0000, 1024);
    tb_badpix_clear();
    void'(tb_badpix_clusters(256, BadpixPermille));
    tb_badpix_mark(6, 0, Pixels - 1);
    write_badpix_map();

    jobs[0] = make_job(0, PatternScene, 16, 1, JobLossless, 131);
    jobs[1] = make_job(1, PatternScene, 16, 1, JobLossless, 132);
    jobs[2] = make_job(2, PatternScene, 32, 1, JobFixedQuality, 133);
    enables = '{1'b1, 1'b0, 1'b1};
    for (int index = 0; index < 3; index++) begin
      job_t job;
      job = jobs[index];
      prepare_badpix(job, enables[index]);
      jobs[index] = job;
    end
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    for (int index = 0; index < 3; index++) begin
      program_badpix_job(jobs[index], enables[index]);
      start_when_accepted(jobs[index], 400000);
      u_sensor.send_lines(jobs[index].slot, 0, jobs[index].stripes * StripeLines,
                          jobs[index].bands);
    end

    packets_before = 0;
    for (int index = 0; index < 3; index++) begin
      finish_job(jobs[index], packets_before, 1'b0);
      packets_before += jobs[index].packets;
    end
    wait_idle(job_timeout(jobs[2]), idle);
    tb_check(idle, "engine not idle after three jobs");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && !data[IrqJobError] && !data[IrqEcc], $sformatf(
             "IRQ_STATUS %08x after three jobs", data));
    reg_write(RegIrqStatus, data);
    expect_ingest_counts('{jobs[0].job_id, jobs[1].job_id, jobs[2].job_id}, "back to back");
    expect_reg(RegStatPackets, '1, packets_before, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
  endtask

  // every map access while a job is in flight must fail and change nothing
  task automatic badpix_access_busy(input string phase);
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] data;
    bit slverr;
    reg_read(RegStatus, status_before);
    u_apb.write(RegBadpixIndex, 32'h77, slverr);
    tb_check(slverr, $sformatf("BADPIX_INDEX write in %s without PSLVERR", phase));
    u_apb.read(RegBadpixIndex, data, slverr);
    tb_check(slverr, $sformatf("BADPIX_INDEX read in %s without PSLVERR", phase));
    u_apb.write(RegBadpixData, '1, slverr);
    tb_check(slverr, $sformatf("BADPIX_DATA write in %s without PSLVERR", phase));
    u_apb.read(RegBadpixData, data, slverr);
    tb_check(slverr, $sformatf("BADPIX_DATA read in %s without PSLVERR", phase));
    reg_read(RegStatus, status_after);
    tb_check(!status_before[StatusEngineIdle] && !status_after[StatusEngineIdle], $sformatf(
             "map accesses in %s not inside the job: STATUS %08x before, %08x after",
             phase,
             status_before,
             status_after
             ));
  endtask

  // the whole map written and read back, accesses during a job, and one in the first clock
  // after reset
  task automatic test_badpix_access();
    job_t job;
    logic [31:0] data;
    bit slverr;
    longint unsigned first_beat;
    program_rings(32'h0100_0000, 1024);
    reg_write(RegBadpixIndex, 32'hFFFF_F005);
    expect_reg(RegBadpixIndex, '1, 32'h005, "BADPIX_INDEX keeps bits 11:0");

    tb_badpix_clear();
    void'(tb_badpix_clusters(256, BadpixPermille));
    write_badpix_map();
    expect_reg(RegBadpixIndex, '1, 0, "BADPIX_INDEX after writing the whole map");
    check_badpix_map("map after writing");

    // the index steps past the last word to word 0
    reg_write(RegBadpixIndex, MapWords - 2);
    for (int step = 0; step < 3; step++) begin
      expect_reg(RegBadpixData, '1, tb_badpix_word((MapWords - 2 + step) % MapWords),
                 "map word read across the end of the map");
    end
    expect_reg(RegBadpixIndex, '1, 1, "BADPIX_INDEX after stepping past the last word");

    job = make_job(0, PatternScene, 16, 1, JobLossless, 141);
    prepare_badpix(job, 1'b1);
    program_badpix_job(job, 1'b1);
    reg_write(RegBadpixIndex, 1234);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    fork
      u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      begin
        while (u_sensor.beats < first_beat + StripeLines * job.bands * Pixels / 4) begin
          wait_cycles(100);
        end
        badpix_access_busy("ingest");
      end
    join
    badpix_access_busy("coding");
    finish_job(job, 0);
    expect_reg(RegBadpixIndex, '1, 1234, "BADPIX_INDEX after the job");
    check_badpix_map("map after the job");
    expect_ingest_counts('{job.job_id}, "access");

    // index 1234 before reset, 0 after it, so the first write goes to word 0
    reg_write(RegBadpixIndex, 1234);

    // the consumer's register reads in progress end before the reset
    consumer_on = 1'b0;
    wait_cycles(5000);
    reset_engine(5);
    u_apb.transfer(RegBadpixData, 1'b1, 32'h5A5A_A5A5, data, slverr, 1'b1);
    tb_check(!slverr, "BADPIX_DATA write in the first clock after reset answered with PSLVERR");
    expect_reg(RegBadpixIndex, '1, 1, "BADPIX_INDEX after a write in the first clock after reset");
    reg_write(RegBadpixIndex, 0);
    expect_reg(RegBadpixData, '1, 32'h5A5A_A5A5,
               "map word 0 written in the first clock after reset");
    reg_write(RegBadpixIndex, 1234);
    expect_reg(RegBadpixData, '1, tb_badpix_word(1234), "map word 1234, which reset must keep");
  endtask

  // reset in the middle of ingest with the map on, then a new map and a job that passes
  task automatic test_badpix_reset();
    job_t earlier;
    job_t later;
    bit reached;
    longint unsigned first_beat;
    program_rings(32'h0100_0000, 1024);
    tb_badpix_clear();
    void'(tb_badpix_clusters(256, BadpixPermille));
    write_badpix_map();
    earlier = make_job(0, PatternScene, 16, 1, JobLossless, 151);
    prepare_badpix(earlier, 1'b1);
    program_badpix_job(earlier, 1'b1);
    start_when_accepted(earlier, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    fork
      u_sensor.send_lines(earlier.slot, 0, StripeLines, earlier.bands);
      begin
        wait_phase(PhaseIngest, earlier, first_beat, reached);
        consumer_on = 1'b0;
        reset_engine(5);
      end
    join
    check_samples(earlier, 0);
    tb_forget_jobs();
    consumed = 0;
    expect_error_desc = -1;

    tb_badpix_clear();
    void'(tb_badpix_clusters(256, BadpixPermille));
    program_rings(32'h0100_0000, 1024);
    write_badpix_map();
    check_badpix_map("map written after reset");
    later = make_job(1, PatternScene, 16, 1, JobLossless, 152);
    consumer_on = 1'b1;
    run_badpix_job(later, 1'b1, 1000);
    expect_ingest_counts('{later.job_id}, "after reset");
  endtask

  // A job without the map from a random initial state, map RAM included. The map is never
  // written, so any read of it would be a memory error.
  task automatic test_badpix_random_start();
    job_t job;
    logic [31:0] data;
    bit reached;
    bit idle;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 1, JobFixedRate, 161);
    prepare_badpix(job, 1'b0);
    program_badpix_job(job, 1'b0);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
    wait_packets(job.packets, job_timeout(job), reached);
    tb_check(reached, $sformatf(
             "job %0d: %0d of %0d packets after the timeout", job.job_id, consumed, job.packets));
    void'(tb_missing(job.job_id, 1));
    tb_budget_report(job.job_id, 0);
    wait_idle(100000, idle);
    tb_check(idle, "engine not idle after the job");

    // IRQ_STATUS has not been cleared since reset
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDescriptor] && !data[IrqEcc], $sformatf(
             "IRQ_STATUS %08x after a job without the map", data));
    expect_reg(RegStatEccUncorrected, '1, 0, "STAT_ECC_UNCORRECTED");
    reg_read(RegStatEccCorrected, data);
    $display("STAT_ECC_CORRECTED %0d", data);
    reg_read(RegErrorLog, data);
    tb_check(32'(data[7:0]) != ReasonEcc, $sformatf("ERROR_LOG %08x", data));
    expect_ingest_counts('{job.job_id}, "random start");
  endtask

  // Two flipped Hamming bits of one map word: its 32 elements stay unreplaced and every packet
  // carries trailer bit 1 over the model's data
  task automatic test_ecc_badpix_map();
    job_t job;
    logic [31:0] data;
    int band;
    int word;
    band = 5;
    word = band * WordsPerBand + 2;
    program_rings(32'h0100_0000, 1024);
    tb_badpix_clear();
    void'(tb_badpix_clusters(256, BadpixPermille));

    // bad elements in the word, and none within reach of it in the words beside it
    tb_badpix_unmark(band, 32, 127);
    tb_badpix_mark(band, 66, 66);
    tb_badpix_mark(band, 70, 72);
    tb_badpix_mark(band, 80, 80);
    tb_badpix_mark(band, 88, 93);
    write_badpix_map();

    badpix_flip_word = word;
    @(negedge clk);
    ->flip_badpix_map;
    wait_cycles(1);
    tb_check(badpix_flips == 1, "map word not flipped, the map RAM's path is not built");
    if (badpix_flips != 1) return;

    job = make_job(0, PatternScene, 16, 1, JobLossless, 171);
    tb_badpix_unread(word);
    tb_expect_flags(job.job_id, 0, -1, TrailerEcc, 3);
    prepare_badpix(job, 1'b1);
    program_badpix_job(job, 1'b1);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
    finish_error_job(job);

    expect_reg(RegErrorLog, '1, (job.job_id << 24) | ReasonEcc, "ECC reason, job and stripe");
    reg_read(RegStatEccUncorrected, data);
    tb_check(data != 0, "STAT_ECC_UNCORRECTED zero after a flipped map word");
    expect_reg(RegStatEccCorrected, '1, 0, "STAT_ECC_CORRECTED");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqEcc], $sformatf("IRQ_STATUS %08x without the ECC bit", data));
    tb_check(irq, "irq_o low with the ECC interrupt pending and enabled");
    expect_ingest_counts('{job.job_id}, "flipped map word");
  endtask

  task automatic test_badpix(input string name);
    case (name)
      "badpix_edges": test_badpix_edges();
      "badpix_fill": test_badpix_fill();
      "badpix_random", "badpix_random64", "badpix_random256": begin
        test_badpix_random(name == "badpix_random" ? 16 : name == "badpix_random64" ? 64 : 256);
      end
      "badpix_back_to_back": test_badpix_back_to_back();
      "badpix_access": test_badpix_access();
      "badpix_reset": test_badpix_reset();
      "badpix_random_start": test_badpix_random_start();
      default: test_ecc_badpix_map();
    endcase
  endtask
