  // memory errors inside the engine and LPDDR error responses

  import "DPI-C" function void tb_expect_flags(
    input int job_id,
    input int stripe,
    input int cube,
    input int flags,
    input int optional
  );

  localparam int ReasonLpddr = 3;
  localparam int ReasonEcc = 8;
  localparam int TrailerLpddrRead = 1;
  localparam int TrailerEcc = 2;
  localparam int TrailerLpddrCube = 4;
  localparam int unsigned CubeBytes = 40960;
  localparam int unsigned LoaderBursts = 160;
  localparam int unsigned ErrorCube = 5;

  // memories that take flipped bits
  localparam int FlipLineStore = 0;
  localparam int FlipCubeStore = 1;
  localparam int FlipPixelList = 2;
  localparam int FlipAll = 3;

  // LPDDR clients, as numbered in the top two ID bits
  localparam int ClientCubeWriter = 0;
  localparam int ClientStreamWriter = 1;
  localparam int ClientCubeLoader = 2;
  localparam int ClientPacketizer = 3;

  // level-1 along-track stores: six of 32 rows of 2,048 words
  localparam int unsigned AlongStores = 6;
  localparam int unsigned AlongRows = 32;
  localparam int unsigned MacroWords = 2048;

  // leaf words 0 to 255 hold the coefficients of levels 2 and 3, which are read in every pass,
  // and list entries 0 to 255 are refined in every pass after the one that added them
  localparam int unsigned LeafWordsFlipped = 256;
  localparam int unsigned ListWordsFlipped = 256;

  event flip_line_store;
  event flip_cube_store;
  event flip_pixel_list;
  bit flip_double = 1'b0;

  // One or two stored bits of every word. Stored bits 0 and 1 are data bits 0 and 1 of the word
  // in the macro of column 0, so both fall in one SECDED word.
  for (genvar store = 0; store < AlongStores; store++) begin : g_flip_along
    for (genvar row = 0; row < AlongRows; row++) begin : g_row
      always @(flip_line_store) begin
        for (int address = 0; address < MacroWords; address++) begin
          u_dut.g_level[0].u_along.gen_store[store].u_store.gen_macros.gen_row[row].gen_column[0].
              u_macro.gen_macro.u_macro.flip_bit(11'(address), 0);
          if (flip_double) begin
            u_dut.g_level[0].u_along.gen_store[store].u_store.gen_macros.gen_row[row].gen_column[0].
                u_macro.gen_macro.u_macro.flip_bit(11'(address), 1);
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_flip_lane
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      always @(flip_cube_store) begin
        for (int address = 0; address < LeafWordsFlipped; address++) begin
          u_dut.g_lane[lane].u_lane.u_store.gen_buffer[buffer].u_leaf.gen_macros.gen_row[0].
              gen_column[0].u_macro.gen_macro.u_macro.flip_bit(11'(address), 0);
          if (flip_double) begin
            u_dut.g_lane[lane].u_lane.u_store.gen_buffer[buffer].u_leaf.gen_macros.gen_row[0].
                gen_column[0].u_macro.gen_macro.u_macro.flip_bit(11'(address), 1);
          end
        end
      end
    end

    always @(flip_pixel_list) begin
      for (int address = 0; address < ListWordsFlipped; address++) begin
        u_dut.g_lane[lane].u_lane.u_sequencer.u_lsp.gen_macros.gen_row[0].gen_column[0].u_macro.
            gen_macro.u_macro.flip_bit(11'(address), 0);
        if (flip_double) begin
          u_dut.g_lane[lane].u_lane.u_sequencer.u_lsp.gen_macros.gen_row[0].gen_column[0].u_macro.
              gen_macro.u_macro.flip_bit(11'(address), 1);
        end
      end
    end
  end

  // LPDDR traffic seen at the port
  int unsigned coef_reads = 0;
  int unsigned error_lo = 0;
  int unsigned error_hi = 0;
  bit error_on_write = 1'b0;
  int error_id = -1;

  function automatic bit overlaps(input int unsigned address, input int unsigned bytes);
    return error_hi > error_lo && address < error_hi && error_lo < address + bytes;
  endfunction

  always @(posedge clk) begin
    if (rst_n && lpddr_req.ar_valid && lpddr_rsp.ar_ready) begin
      if (lpddr_req.ar.addr >= CoefBase && lpddr_req.ar.addr < StreamBase) begin
        coef_reads <= coef_reads + 1;
      end
      if (!error_on_write && error_id < 0 &&
          overlaps(lpddr_req.ar.addr, (int'(lpddr_req.ar.len) + 1) * 16)) begin
        error_id <= int'(lpddr_req.ar.id);
      end
    end
    if (rst_n && lpddr_req.aw_valid && lpddr_rsp.aw_ready && error_on_write && error_id < 0 &&
        overlaps(lpddr_req.aw.addr, (int'(lpddr_req.aw.len) + 1) * 16)) begin
      error_id <= int'(lpddr_req.aw.id);
    end
  end

  // when each descriptor write was accepted, to place packets against memory error counts
  longint unsigned descriptor_clocks[$];
  longint unsigned rise_clock = 0;

  always @(posedge clk) begin
    if (rst_n && mass_req.aw_valid && mass_rsp.aw_ready && mass_req.aw.addr >= DescBase) begin
      descriptor_clocks.push_back(cycle);
    end
  end

  // loader reads of the given number of bursts, or a failure at the deadline
  task automatic wait_coef_reads(input int unsigned bursts, input longint unsigned deadline,
                                 input string what);
    while (coef_reads < bursts && cycle < deadline) wait_cycles(50);
    tb_check(coef_reads >= bursts, $sformatf(
             "%s: %0d of %0d loader bursts before the deadline", what, coef_reads, bursts));
  endtask

  // a counter that must rise within the given clocks after an injection
  task automatic expect_rise(input logic [11:0] address, input logic [31:0] previous,
                             input int unsigned clocks, input string what);
    logic [31:0] data;
    longint unsigned deadline;
    deadline = cycle + longint'(clocks);
    do begin
      wait_cycles(100);
      reg_read(address, data);
    end while (data == previous && cycle < deadline);
    rise_clock = cycle;
    $display("%s: counter %03x from %0d to %0d, clock %0d, %0d descriptors written", what, address,
             previous, data, cycle, descriptor_clocks.size());
    tb_check(data > previous, $sformatf("%s: counter %03x still %0d after %0d clocks", what, address,
                                      data, clocks));
  endtask

  // the end of a job with errors: every packet, the engine idle, the job done
  task automatic finish_error_job(input job_t job);
    logic [31:0] data;
    bit reached;
    bit idle;
    wait_packets(job.packets, job_timeout(job), reached);
    tb_check(reached, $sformatf("job %0d: %0d of %0d packets after the timeout", job.job_id,
                                consumed, job.packets));
    void'(tb_missing(job.job_id, 1));
    wait_idle(100000, idle);
    tb_check(idle, $sformatf("job %0d: engine not idle after the last packet", job.job_id));
    consumer_on = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();
    reg_read(RegStatus, data);
    $display("STATUS %08x at the end of the job", data);
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDescriptor], $sformatf(
             "job %0d: IRQ_STATUS %08x lacks job done or descriptor", job.job_id, data));
    expect_reg(RegStatPackets, '1, job.packets, "STAT_PACKETS");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    expect_reg(RegDringWr, '1, tb_ring_written(), "DRING_WR");
  endtask

  // Bits flipped in the level-1 line stores halfway through stripe 0, in the leaf stores of every
  // lane once the loader reads cube 8 of stripe 0, and in every lane's significant-pixel list
  // once it reads cube 8 of a stripe. Single flips must leave every packet equal to the model's.
  // Double flips must flag the packets of stripe 0 started after the error and leave stripe 1 exact.
  task automatic test_ecc(input int memory, input bit double_error);
    job_t job;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] data;
    longint unsigned first_beat;
    longint unsigned deadline;
    longint unsigned stripe_beats;
    logic [11:0] counter;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 2, JobLossless, 101 + memory);
    prepare(job);
    // a list error is first read while cubes 8 to 11 are coded, and a packet started before the
    // flag reaches control keeps its trailer clear, so only cubes 12 to 15 must carry it
    if (double_error && memory == FlipPixelList) begin
      tb_expect_flags(job.job_id, 0, -1, TrailerEcc, 2);
      for (int cube = 12; cube < 16; cube++) tb_expect_flags(job.job_id, 0, cube, TrailerEcc, 0);
    end else if (double_error) begin
      tb_expect_flags(job.job_id, 0, -1, TrailerEcc, 0);
    end
    flip_double = double_error;
    counter = double_error ? RegStatEccUncorrected : RegStatEccCorrected;
    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    deadline = cycle + job_timeout(job);
    fork
      u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      begin
        if (memory == FlipLineStore || memory == FlipAll) begin
          while (u_sensor.beats < first_beat + stripe_beats / 2) wait_cycles(1);
          @(negedge clk);
          ->flip_line_store;
          $display("line stores flipped at beat %0d, clock %0d", u_sensor.beats - first_beat, cycle);
          wait_coef_reads(1, deadline, "stripe 0 transformed");
          reg_read(counter, data);
          tb_check(data != 0, "no memory error counted from the line stores by the first loader read");
          $display("line stores: counter %03x at %0d by the first loader read", counter, data);
        end
        if (memory == FlipCubeStore || memory == FlipAll) begin
          wait_coef_reads(8 * LoaderBursts + 1, deadline, "cube 8 of stripe 0");
          reg_read(counter, data);
          @(negedge clk);
          ->flip_cube_store;
          $display("leaf stores flipped at clock %0d", cycle);
          expect_rise(counter, data, 40000, "leaf stores");
        end
        if (memory == FlipPixelList || memory == FlipAll) begin
          // the single-error run waits for stripe 1, whose loads have rewritten every flipped
          // leaf word, so the rise comes from the lists
          wait_coef_reads((memory == FlipAll ? 24 : 8) * LoaderBursts + 1, deadline,
                          "cube 8 of the list's stripe");
          reg_read(counter, data);
          @(negedge clk);
          ->flip_pixel_list;
          $display("significant-pixel lists flipped at clock %0d", cycle);
          expect_rise(counter, data, 40000, "significant-pixel lists");
        end
      end
    join
    finish_error_job(job);

    reg_read(RegStatEccCorrected, corrected);
    reg_read(RegStatEccUncorrected, uncorrected);
    $display("STAT_ECC_CORRECTED %0d, STAT_ECC_UNCORRECTED %0d", corrected, uncorrected);
    expect_reg(RegStatBusErrors, '1, 0, "STAT_BUS_ERRORS");
    reg_read(RegIrqStatus, data);
    tb_check(irq == |(data & 32'h3F), $sformatf("irq_o %0b with IRQ_STATUS %08x", irq, data));
    if (!double_error) begin
      tb_check(corrected != 0, "STAT_ECC_CORRECTED zero after single flips");
      tb_check(uncorrected == 0, $sformatf("STAT_ECC_UNCORRECTED %0d after single flips",
                                           uncorrected));
      tb_check(!data[IrqEcc], $sformatf("IRQ_STATUS %08x with the ECC bit after single flips",
                                        data));
      reg_read(RegErrorLog, data);
      tb_check(32'(data[7:0]) != ReasonEcc, $sformatf("ERROR_LOG %08x after single flips", data));
      return;
    end
    if (descriptor_clocks.size() != 0 && rise_clock != 0) begin
      $display("first descriptor write at clock %0d, first uncorrectable count seen at clock %0d",
               descriptor_clocks[0], rise_clock);
    end
    tb_check(uncorrected != 0, "STAT_ECC_UNCORRECTED zero after double flips");
    tb_check(corrected == 0, $sformatf("STAT_ECC_CORRECTED %0d after double flips only",
                                       corrected));
    tb_check(data[IrqEcc], $sformatf("IRQ_STATUS %08x without the ECC bit", data));
    tb_check(irq, "irq_o low with the ECC interrupt pending and enabled");
    expect_reg(RegErrorLog, '1, (job.job_id << 24) | (0 << 8) | ReasonEcc,
               "ECC reason, job and stripe");
    tb_check(tb_stripe_published(job.job_id, 0) == job.bands, "stripe 0 not whole");
    tb_check(tb_stripe_published(job.job_id, 1) == job.bands, "stripe 1 not whole");
  endtask

  // An error response to one LPDDR burst of cube 5 of stripe 0, on the client's own traffic.
  // The cube must carry its trailer flag. A cube writer or loader error may also flag the rest
  // of the stripe, whose packets must otherwise be exact, and stripe 1 must be exact.
  task automatic test_lpddr_error(input int client);
    job_t job;
    logic [31:0] data;
    logic [31:0] expected_errors;
    int unsigned cube_base;
    int unsigned slot_base;
    int flags;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 2, JobLossless, 111 + client);
    prepare(job);

    // stripe 0 takes coefficient buffer 0 and stream area 0
    cube_base = CoefBase + ErrorCube * CubeBytes;
    slot_base = StreamBase + ErrorCube * job.slot_bytes;
    case (client)
      ClientCubeWriter: begin
        error_lo = cube_base;
        error_hi = cube_base + CubeBytes;
        error_on_write = 1'b1;
      end
      ClientStreamWriter: begin
        error_lo = slot_base + 1024;
        error_hi = error_lo + 16;
        error_on_write = 1'b1;
      end
      ClientCubeLoader: begin
        error_lo = cube_base + 4096;
        error_hi = error_lo + 16;
        error_on_write = 1'b0;
      end
      default: begin
        error_lo = slot_base + 1024;
        error_hi = error_lo + 16;
        error_on_write = 1'b0;
      end
    endcase
    if (error_on_write) begin
      u_lpddr.write_error_lo = error_lo;
      u_lpddr.write_error_hi = error_hi;
    end else begin
      u_lpddr.read_error_lo = error_lo;
      u_lpddr.read_error_hi = error_hi;
    end
    flags = client == ClientPacketizer ? TrailerLpddrRead : TrailerLpddrCube;
    tb_expect_flags(job.job_id, 0, ErrorCube, flags, 0);
    if (client == ClientCubeWriter || client == ClientCubeLoader) begin
      tb_expect_flags(job.job_id, 0, -1, flags, 1);
    end

    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    run_lines(job);
    finish_error_job(job);

    tb_check(error_id >= 0, $sformatf("no LPDDR burst reached %08x to %08x", error_lo, error_hi));
    tb_check(error_id < 0 || error_id[3:2] == client[1:0], $sformatf(
             "burst at the error window has ID %0d, expected client %0d", error_id, client));
    tb_check(u_lpddr.read_errors_sent + u_lpddr.write_errors_sent != 0,
             "no LPDDR error response sent");
    expected_errors = u_lpddr.read_errors_sent + u_lpddr.write_errors_sent;
    $display("%0d LPDDR read beats and %0d write responses with errors, ID %0d",
             u_lpddr.read_errors_sent, u_lpddr.write_errors_sent, error_id);
    expect_reg(RegStatLpddrErrors, '1, expected_errors, "STAT_LPDDR_ERRORS");
    expect_reg(RegStatBusErrors, '1, expected_errors, "STAT_BUS_ERRORS");
    expect_reg(RegStatMassErrors, '1, 0, "STAT_MASS_ERRORS");
    expect_reg(RegStatEccUncorrected, '1, 0, "STAT_ECC_UNCORRECTED");
    reg_read(RegErrorLog, data);
    $display("ERROR_LOG %08x", data);
    tb_check(32'(data[7:0]) == ReasonLpddr, $sformatf("ERROR_LOG %08x, expected reason %0d", data,
                                                 ReasonLpddr));
    tb_check(tb_stripe_published(job.job_id, 1) == job.bands, "stripe 1 not whole");
  endtask

  task automatic run_lines(input job_t job);
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
  endtask

  task automatic test_errors(input string name);
    case (name)
      "ecc_single": test_ecc(FlipAll, 1'b0);
      "ecc_double_line_store", "ecc_double_cube_store", "ecc_double_pixel_list": begin
        test_ecc(name == "ecc_double_line_store" ? FlipLineStore :
                     name == "ecc_double_cube_store" ? FlipCubeStore : FlipPixelList, 1'b1);
      end
      "lpddr_error_cube_writer", "lpddr_error_stream_writer", "lpddr_error_cube_loader",
      "lpddr_error_packetizer": begin
        test_lpddr_error(name == "lpddr_error_cube_writer" ? ClientCubeWriter :
                             name == "lpddr_error_stream_writer" ? ClientStreamWriter :
                             name == "lpddr_error_cube_loader" ? ClientCubeLoader :
                             ClientPacketizer);
      end
      default: tb_check(0, {"unknown test ", name});
    endcase
  endtask
