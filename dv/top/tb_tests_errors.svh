  // memory errors inside the engine and LPDDR error responses

  import "DPI-C" function void tb_expect_flags(
    input int job_id,
    input int stripe,
    input int cube,
    input int flags,
    input int optional
  );
  import "DPI-C" function void tb_hull_check(
    input int job_id,
    input int stripe,
    input int cube,
    input int unsigned address,
    input int cut
  );
  import "DPI-C" function int tb_packet_word(
    input int job_id,
    input int stripe,
    input int cube,
    input int index,
    output bit [127:0] word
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

  // level-1 along-track stores: six of 8 rows of 2,048 words
  localparam int unsigned AlongStores = 6;
  localparam int unsigned AlongRows = 8;
  localparam int unsigned MacroWords = 2048;

  // leaf words 0 to 255 hold the coefficients of levels 2 and 3, which are read in every pass,
  // and list words 0 to 255 (entries 0 to 511) are refined in every pass after the one that
  // added them
  localparam int unsigned LeafWordsFlipped = 256;
  localparam int unsigned ListWordsFlipped = 256;

  event flip_line_store;
  event flip_cube_store;
  event flip_pixel_list;
  bit flip_double = 1'b0;

  // the other memories, one test each
  localparam int FlipIngestFifo = 4;
  localparam int unsigned IngestFifoHold = 4000;
  localparam int FlipColumnStore = 5;
  localparam int FlipTailStore = 6;
  localparam int FlipLineStore2 = 7;
  localparam int FlipLineStore3 = 8;
  localparam int FlipRowBuffer = 9;
  localparam int FlipStaging = 10;
  localparam int FlipOctree = 11;
  localparam int FlipSetQueue = 12;
  localparam int FlipPoints = 13;
  localparam int FlipReadBuffer = 14;
  localparam int FlipPacketBuffer = 15;
  localparam int FlipReportStore = 16;
  localparam int FlipHistogram = 17;
  localparam int FlipHistogramEven = 18;

  event flip_request;
  event flip_clear;
  int flip_target = -1;
  int unsigned flips_cleared = 0;
  // report store rows 0 and 1 hold stripe area 0, rows 2 and 3 area 1
  int flip_first_row = 0;
  int flip_last_row = 0;

  // two data bits of every point word of one lane, flipped once
  event flip_point_data;
  int point_lane = 0;

  // The flips below reach into the engine's hierarchy. The gate-level copy of the testbench
  // deletes every block guarded by TB_NETLIST, because the netlist has no such names.
`ifndef TB_NETLIST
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

  // One stored bit of every word, or two of its Hamming bits so that the data read stays correct.
  // The single flip is data bit 0, stored bit 0 in the tile of column 0. The double flip takes
  // Hamming bits 0 and 1, stored bits Width and Width + 1, given as tile column and bit.
  // A word keeps its single flip until the tile's write port (ENABLE, WRITE, ADDRESS) writes it,
  // so flip_clear can put back the words that still hold one before the double flips start.
`define TB_FLIP_TILES(NAME, TARGET, TILES, ROWS, WORDS, AW, IW, COLUMN0, INDEX0, COLUMN1, INDEX1, ENABLE, WRITE, ADDRESS) \
  for (genvar row = 0; row < ROWS; row++) begin : NAME \
    bit single_left[WORDS]; \
    always @(posedge clk) begin \
      if (TILES.gen_row[row].gen_column[0].u_macro.ENABLE && \
          TILES.gen_row[row].gen_column[0].u_macro.WRITE && \
          int'(TILES.gen_row[row].gen_column[0].u_macro.ADDRESS) < WORDS) begin \
        single_left[TILES.gen_row[row].gen_column[0].u_macro.ADDRESS] = 1'b0; \
      end \
    end \
    always @(flip_request) begin \
      if (flip_target == TARGET && row >= flip_first_row && row <= flip_last_row) begin \
        for (int address = 0; address < WORDS; address++) begin \
          if (flip_double) begin \
            TILES.gen_row[row].gen_column[COLUMN0].u_macro.gen_macro.u_macro.flip_bit( \
                AW'(address), IW'(INDEX0)); \
            TILES.gen_row[row].gen_column[COLUMN1].u_macro.gen_macro.u_macro.flip_bit( \
                AW'(address), IW'(INDEX1)); \
          end else begin \
            TILES.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(AW'(address), \
                                                                              IW'(0)); \
            single_left[address] = !single_left[address]; \
          end \
        end \
      end \
    end \
    always @(flip_clear) begin \
      if (flip_target == TARGET) begin \
        for (int address = 0; address < WORDS; address++) begin \
          if (single_left[address]) begin \
            TILES.gen_row[row].gen_column[0].u_macro.gen_macro.u_macro.flip_bit(AW'(address), \
                                                                              IW'(0)); \
            single_left[address] = 1'b0; \
            flips_cleared++; \
          end \
        end \
      end \
    end \
  end

`define TB_FLIP_FLOPS(NAME, TARGET, RAM, WORDS, CODE, WIDTH, ENABLE, WRITE, ADDRESS) \
  if (1) begin : NAME \
    bit single_left[WORDS]; \
    always @(posedge clk) begin \
      if (RAM.ENABLE && RAM.WRITE && int'(RAM.ADDRESS) < WORDS) single_left[RAM.ADDRESS] = 1'b0; \
    end \
    always @(flip_request) begin \
      if (flip_target == TARGET) begin \
        for (int word = 0; word < WORDS; word++) begin \
          RAM.gen_flops.storage_q[word] <= RAM.gen_flops.storage_q[word] ^ \
              (flip_double ? CODE'(3) << WIDTH : CODE'(1)); \
          if (!flip_double) single_left[word] = !single_left[word]; \
        end \
      end \
    end \
    always @(flip_clear) begin \
      if (flip_target == TARGET) begin \
        for (int word = 0; word < WORDS; word++) begin \
          if (single_left[word]) begin \
            RAM.gen_flops.storage_q[word] <= RAM.gen_flops.storage_q[word] ^ CODE'(1); \
            single_left[word] = 1'b0; \
            flips_cleared++; \
          end \
        end \
      end \
    end \
  end

  // ingest FIFO, 38 data bits in two columns of 39. The double flip takes data bits 17 and 18,
  // the top two kind bits of the word's older entry, so a sample is read as a flag entry and its
  // stripe is left short of samples.
  `TB_FLIP_TILES(g_flip_fifo, FlipIngestFifo, u_dut.u_ingest.u_fifo.u_ram.gen_macros, 4, 2048, 11, 6,
                 0, 17, 0, 18, req_i, we_i, addr_i)

  // spectral column stores of 240 bits and tail stores of 192 bits, each level
  `TB_FLIP_TILES(g_flip_column0, FlipColumnStore,
                 u_dut.g_level[0].u_spectral.u_column_store.u_ram.gen_macros, 1, 256, 8, 8, 0, 240,
                 0, 241, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_column1, FlipColumnStore,
                 u_dut.g_level[1].u_spectral.u_column_store.u_ram.gen_macros, 1, 128, 7, 6, 3, 48,
                 3, 49, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_column2, FlipColumnStore,
                 u_dut.g_level[2].u_spectral.u_column_store.u_ram.gen_macros, 1, 64, 6, 5, 8, 16,
                 8, 17, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_tail0, FlipTailStore,
                 u_dut.g_level[0].u_spectral.u_tail_store.u_ram.gen_macros, 1, 256, 8, 8, 0, 192, 0,
                 193, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_tail1, FlipTailStore,
                 u_dut.g_level[1].u_spectral.u_tail_store.u_ram.gen_macros, 1, 128, 7, 6, 3, 0, 3,
                 1, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_tail2, FlipTailStore,
                 u_dut.g_level[2].u_spectral.u_tail_store.u_ram.gen_macros, 1, 64, 6, 5, 9, 3, 9, 4, req_i, we_i, addr_i)

  // along-track coefficient stores, 168 data bits in five columns of 39 at level 2 and 84 in
  // three at level 3; the position store, 136 and 68 data bits in four and two columns
  for (genvar store = 0; store < AlongStores - 1; store++) begin : g_flip_along_upper
    `TB_FLIP_TILES(g_level2, FlipLineStore2,
                   u_dut.g_level[1].u_along.gen_store[store].u_store.gen_macros, 2, 2048, 11, 6, 4,
                   12, 4, 13, req_i, we_i, addr_i)
    `TB_FLIP_TILES(g_level3, FlipLineStore3,
                   u_dut.g_level[2].u_along.gen_store[store].u_store.gen_macros, 1, 2048, 11, 6, 2,
                   6, 2, 7, req_i, we_i, addr_i)
  end
  `TB_FLIP_TILES(g_flip_position2, FlipLineStore2,
                 u_dut.g_level[1].u_along.gen_store[AlongStores-1].u_store.gen_macros, 2, 2048, 11, 6,
                 3, 19, 3, 20, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_position3, FlipLineStore3,
                 u_dut.g_level[2].u_along.gen_store[AlongStores-1].u_store.gen_macros, 1, 2048, 11, 6,
                 1, 29, 1, 30, req_i, we_i, addr_i)

  // cube writer row buffers of 20 bits, regfiles on every level
  for (genvar line = 0; line < 2; line++) begin : g_flip_writer
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      `TB_FLIP_TILES(g_level1, FlipRowBuffer,
                     u_dut.u_cube_writer.gen_level[0].u_gather.gen_row[line].u_row.gen_bank[bank].u_row_ram.gen_regfiles, 4, 128, 7, 6, 0, 20, 0, 21, wr_req_i, wr_req_i, wr_addr_i)
      `TB_FLIP_TILES(g_level2, FlipRowBuffer,
                     u_dut.u_cube_writer.gen_level[1].u_gather.gen_row[line].u_row.gen_bank[bank].u_row_ram.gen_regfiles, 2, 128, 7, 6, 0, 20, 0, 21, wr_req_i, wr_req_i, wr_addr_i)
      `TB_FLIP_TILES(g_level3, FlipRowBuffer,
                     u_dut.u_cube_writer.gen_level[2].u_gather.gen_row[line].u_row.gen_bank[bank].u_row_ram.gen_regfiles, 2, 128, 7, 6, 0, 20, 0, 21, wr_req_i, wr_req_i, wr_addr_i)
    end
  end

  // cube loader staging buffer, 129 data bits in three regfile columns
  `TB_FLIP_TILES(g_flip_staging, FlipStaging, u_dut.u_cube_loader.u_staging.gen_regfiles, 2, 128, 7,
                 6, 2, 1, 2, 2, wr_req_i, wr_req_i, wr_addr_i)

  for (genvar lane = 0; lane < 4; lane++) begin : g_flip_lane_stores
    // octree stores of both buffers, 40 bits
    for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
      `TB_FLIP_TILES(g_octree, FlipOctree,
                     u_dut.g_lane[lane].u_lane.u_store.gen_buffer[buffer].u_octree.gen_macros, 5, 128,
                     7, 6, 0, 40, 0, 41, req_i, we_i, addr_i)
    end

    // set queues, both banks of each
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      `TB_FLIP_TILES(g_queue0, FlipSetQueue,
                     u_dut.g_lane[lane].u_lane.u_sequencer.gen_queue[0].u_queue.gen_bank[bank].u_bank.gen_macros, 4, 2048, 11, 6, 0, 28, 0, 29, req_i, we_i, addr_i)
      `TB_FLIP_TILES(g_queue1, FlipSetQueue,
                     u_dut.g_lane[lane].u_lane.u_sequencer.gen_queue[1].u_queue.gen_bank[bank].u_bank.gen_macros, 1, 2048, 11, 6, 0, 24, 0, 25, req_i, we_i, addr_i)
      `TB_FLIP_TILES(g_queue2, FlipSetQueue,
                     u_dut.g_lane[lane].u_lane.u_sequencer.gen_queue[2].u_queue.gen_bank[bank].u_bank.gen_macros, 1, 256, 8, 5, 0, 18, 0, 19, req_i, we_i, addr_i)
      `TB_FLIP_FLOPS(g_queue3, FlipSetQueue,
                     u_dut.g_lane[lane].u_lane.u_sequencer.gen_queue[3].u_queue.gen_bank[bank].u_bank,
                     32, 18, 12, req_i, we_i, addr_i)
      `TB_FLIP_FLOPS(g_queue4, FlipSetQueue,
                     u_dut.g_lane[lane].u_lane.u_sequencer.gen_queue[4].u_queue.gen_bank[bank].u_bank,
                     4, 11, 6, req_i, we_i, addr_i)
    end

    // pass recorder points, 104 bits in four columns of 28
    `TB_FLIP_TILES(g_points, FlipPoints, u_dut.g_lane[lane].u_lane.u_coder.u_recorder.u_point_ram.gen_macros, 1, 64, 6, 5, 3, 20, 3, 21, req_i, we_i, addr_i)
  end

  // packetizer read buffer (258 bits), packet buffer (256 bits) and report store (43 bits)
  `TB_FLIP_TILES(g_flip_read_buffer, FlipReadBuffer, u_dut.u_packetizer.u_read_buffer.u_ram.gen_macros,
                 1, 64, 6, 5, 9, 6, 9, 7, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_packet_buffer, FlipPacketBuffer,
                 u_dut.u_packetizer.u_word_buffer.u_ram.gen_macros, 1, 64, 6, 5, 9, 4, 9, 5, req_i, we_i, addr_i)
  `TB_FLIP_TILES(g_flip_reports, FlipReportStore,
                 u_dut.u_packetizer.u_reader.u_reports.u_store.gen_regfiles, 4, 128, 7, 6, 0, 43, 0,
                 44, wr_req_i, wr_req_i, wr_addr_i)

  // rate allocator histograms, 64 data bits in two regfile columns, stripe 1's taking the test's
  // double flips and stripe 0's its single flips
  `TB_FLIP_TILES(g_flip_histogram_even, FlipHistogramEven,
                 u_dut.u_rate_alloc.gen_histogram[0].u_histogram.gen_regfiles, 3, 128, 7, 6, 1, 0, 1,
                 1, wr_req_i, wr_req_i, wr_addr_i)
  `TB_FLIP_TILES(g_flip_histogram, FlipHistogram,
                 u_dut.u_rate_alloc.gen_histogram[1].u_histogram.gen_regfiles, 3, 128, 7, 6, 1, 0, 1,
                 1, wr_req_i, wr_req_i, wr_addr_i)

`undef TB_FLIP_TILES
`undef TB_FLIP_FLOPS

  for (genvar lane = 0; lane < 4; lane++) begin : g_flip_point_data
    always @(flip_point_data) begin
      if (lane == point_lane) begin
        for (int address = 0; address < 64; address++) begin
          u_dut.g_lane[lane].u_lane.u_coder.u_recorder.u_point_ram.gen_macros.gen_row[0].
              gen_column[0].u_macro.gen_macro.u_macro.flip_bit(6'(address), 5'(0));
          u_dut.g_lane[lane].u_lane.u_coder.u_recorder.u_point_ram.gen_macros.gen_row[0].
              gen_column[0].u_macro.gen_macro.u_macro.flip_bit(6'(address), 5'(1));
        end
      end
    end
  end

`endif

  // slot and offset of each lane's last stream burst; area 1 starts at slot 256
  localparam int unsigned AreaSlots = 256;
  int unsigned stream_slot_bytes = 0;
  int unsigned lane_slot[4] = '{0, 0, 0, 0};
  int unsigned lane_offset[4] = '{0, 0, 0, 0};

  always @(posedge clk) begin
    if (rst_n && lpddr_req.aw_valid && lpddr_rsp.aw_ready && stream_slot_bytes != 0 &&
        lpddr_req.aw.id[3:2] == 2'(ClientStreamWriter) && lpddr_req.aw.addr >= StreamBase) begin
      lane_slot[lpddr_req.aw.id[1:0]] <= (lpddr_req.aw.addr - StreamBase) / stream_slot_bytes;
      lane_offset[lpddr_req.aw.id[1:0]] <= (lpddr_req.aw.addr - StreamBase) % stream_slot_bytes;
    end
  end

  // the mass memory stops taking writes once a write burst starts in the hold window
  localparam int NamedCube = 4;
  int unsigned hold_lo = 0;
  int unsigned hold_hi = 0;
  bit hold_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && mass_req.aw_valid && mass_rsp.aw_ready && mass_req.aw.addr >= hold_lo &&
        mass_req.aw.addr < hold_hi) begin
      hold_seen <= 1'b1;
      u_mass.ready_percent = 0;
    end
  end

  // LPDDR traffic seen at the port
  int unsigned coef_reads = 0;
  int unsigned last_coef_read = 0;
  int unsigned flip_coef_read = 0;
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
        last_coef_read <= lpddr_req.ar.addr;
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

  // coefficient bytes written to stripe buffer 0, which takes stripe 0
  localparam int unsigned CoefBufferBytes = 32'h00A0_0000;
  int unsigned buffer0_bytes = 0;

  always @(posedge clk) begin
    if (rst_n && lpddr_req.aw_valid && lpddr_rsp.aw_ready && lpddr_req.aw.addr >= CoefBase &&
        lpddr_req.aw.addr < CoefBase + CoefBufferBytes) begin
      buffer0_bytes <= buffer0_bytes + (int'(lpddr_req.aw.len) + 1) * 16;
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
      check_samples(job, 2);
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
    check_samples(job, 1);
  endtask

  // wait until the memory holds words of the given stripe: the transform and the cube writer by
  // the sensor beats, stripe 1 only once the writer has filled stripe 0's buffer; the loader and
  // lanes by the loader reads, stripe 1 from its cube 8; the packetizer by descriptors written
  task automatic wait_memory_stripe(input int memory, input int stripe, input job_t job,
                                    input longint unsigned first_beat,
                                    input longint unsigned deadline);
    longint unsigned stripe_beats;
    int unsigned cubes;
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    cubes = job.packets / job.stripes;
    case (memory)
      FlipIngestFifo, FlipColumnStore, FlipTailStore, FlipLineStore2, FlipLineStore3,
      FlipRowBuffer: begin
        while (u_sensor.beats < first_beat + stripe_beats * (4 * stripe + 1) / 4 &&
               cycle < deadline) begin
          wait_cycles(50);
        end
        while (stripe == 1 && memory != FlipIngestFifo && buffer0_bytes < cubes * CubeBytes &&
               cycle < deadline && consumed < job.packets) begin
          wait_cycles(50);
        end
        tb_check(stripe == 0 || memory == FlipIngestFifo || buffer0_bytes >= cubes * CubeBytes,
                 $sformatf("%0d of %0d bytes of stripe 0 written by the job's end", buffer0_bytes,
                           cubes * CubeBytes));
      end
      FlipReadBuffer, FlipPacketBuffer: begin
        while (descriptor_clocks.size() < stripe * cubes + 2 && cycle < deadline) wait_cycles(50);
        tb_check(descriptor_clocks.size() >= stripe * cubes + 2, $sformatf(
                 "%0d descriptors by the deadline", descriptor_clocks.size()));
      end
      default: begin
        wait_coef_reads((stripe * (cubes + 6) + 2) * LoaderBursts + 1, deadline, $sformatf(
                        "stripe %0d loaded", stripe));
      end
    endcase
    $display("stripe %0d: flips start at clock %0d, beat %0d, %0d loader bursts, %0d descriptors",
             stripe, cycle, u_sensor.beats - first_beat, coef_reads, descriptor_clocks.size());
  endtask

  // flip again and again until the memory's error counter rises, because a flip counts only when
  // the word is read before it is written again; the job's last packet ends the attempt
  task automatic flip_until_counted(input int memory, input bit double_error, input job_t job,
                                    input longint unsigned deadline);
    logic [11:0] counter;
    logic [31:0] previous;
    logic [31:0] current;
    int unsigned flips;
    counter = double_error ? RegStatEccUncorrected : RegStatEccCorrected;
    reg_read(counter, previous);
    flip_double = double_error;
    flip_target = memory;
    flips = 0;
    do begin
      // The input FIFO keeps words in its RAM only while the transform waits, so the LPDDR
      // writes are held before each flip, and released so that the flipped words are read.
      if (memory == FlipIngestFifo) begin
        u_lpddr.aw_hold = 1'b1;
        wait_cycles(IngestFifoHold);
      end
      @(negedge clk);
      flip_coef_read = last_coef_read;
      ->flip_request;
      flips++;
      if (memory == FlipIngestFifo) begin
        u_lpddr.aw_hold = 1'b0;
        wait_cycles(IngestFifoHold + 1000);
      end
      wait_cycles(97);
      reg_read(counter, current);
    end while (current == previous && cycle < deadline && consumed < job.packets);
    flip_target = -1;
    $display("%s flips: counter %03x from %0d to %0d after %0d rounds, clock %0d",
             double_error ? "double" : "single", counter, previous, current, flips, cycle);
    tb_check(current > previous, $sformatf("%s flips: counter %03x still %0d at the job's end",
                                           double_error ? "double" : "single", counter, previous));
  endtask

  // put back every single flip that no write has overwritten, so the double flips start from
  // clean words and no word can hold three flipped bits
  task automatic clear_single_flips(input int memory);
    flips_cleared = 0;
    flip_target = memory;
    @(negedge clk);
    ->flip_clear;
    wait_cycles(1);
    flip_target = -1;
    $display("single flips put back in %0d words before the double flips, clock %0d", flips_cleared,
             cycle);
  endtask

  // Hold the mass memory once the first burst of the named packet of stripe 1 is accepted. The read
  // and packet buffers then fill with that packet's words alone, so one round of double flips of
  // every word lands in that packet and in no other.
  task automatic flip_in_packet(input int memory, input job_t job, input int cube,
                                input longint unsigned deadline);
    int unsigned offset;
    int unsigned length;
    int unsigned ready;
    int unsigned writes;
    logic [31:0] previous;
    offset = tb_packet_offset(job.job_id, 1, cube);
    length = tb_packet_offset(job.job_id, 1, cube + 1) - offset;
    $display("packet of stripe 1 cube %0d: ring offset %0d, %0d bytes", cube, offset, length);
    // both buffers hold 64 words of two bus words, 4 KB in all, behind the first burst
    tb_check(length >= 8192, $sformatf(
             "packet of stripe 1 cube %0d has %0d bytes, too few to fill both buffers", cube, length));
    ready = u_mass.ready_percent;
    hold_seen = 1'b0;
    hold_lo = DringBase + offset;
    hold_hi = hold_lo + 256;
    while (!hold_seen && cycle < deadline && consumed < job.packets) wait_cycles(1);
    hold_hi = 0;
    wait_cycles(3000);
    writes = u_mass.writes_accepted;
    wait_cycles(2000);
    tb_check(hold_seen && u_mass.writes_accepted == writes, $sformatf(
             "mass memory not held at the packet of cube %0d (held %0b, %0d writes meanwhile)", cube,
             hold_seen, u_mass.writes_accepted - writes));
    reg_read(RegStatEccUncorrected, previous);
    flip_double = 1'b1;
    flip_target = memory;
    @(negedge clk);
    ->flip_request;
    wait_cycles(1);
    flip_target = -1;
    u_mass.ready_percent = ready;
    $display("double flips in the packet of cube %0d at clock %0d", cube, cycle);
    expect_rise(RegStatEccUncorrected, previous, 40000, "double flips in the held packet");
  endtask

  // packet buffer words written and not yet read, as seen at the RAM port of the FIFO
  localparam int unsigned PacketBufferWords = 64;
  logic [255:0] packet_buffer_word[PacketBufferWords];
  bit packet_buffer_held[PacketBufferWords];

  // two Hamming bits of one packet buffer word
  event flip_packet_word;
  int packet_word_address = 0;

`ifndef TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && u_dut.u_packetizer.u_word_buffer.u_ram.req_i) begin
      int address;
      address = int'(u_dut.u_packetizer.u_word_buffer.u_ram.addr_i);
      if (u_dut.u_packetizer.u_word_buffer.u_ram.we_i) begin
        packet_buffer_word[address] <= u_dut.u_packetizer.u_word_buffer.u_ram.wdata_i;
        packet_buffer_held[address] <= 1'b1;
      end else begin
        packet_buffer_held[address] <= 1'b0;
      end
    end
  end

  always @(flip_packet_word) begin
    u_dut.u_packetizer.u_word_buffer.u_ram.gen_macros.gen_row[0].gen_column[9].u_macro.gen_macro.
        u_macro.flip_bit(6'(packet_word_address), 5'(4));
    u_dut.u_packetizer.u_word_buffer.u_ram.gen_macros.gen_row[0].gen_column[9].u_macro.gen_macro.
        u_macro.flip_bit(6'(packet_word_address), 5'(5));
  end
`endif

  // held packet buffer word that holds the given bus word in either half, or -1
  function automatic int packet_buffer_find(input logic [127:0] word);
    for (int address = 0; address < PacketBufferWords; address++) begin
      if (packet_buffer_held[address] && (packet_buffer_word[address][127:0] == word ||
                                          packet_buffer_word[address][255:128] == word)) begin
        return address;
      end
    end
    return -1;
  endfunction

  // The mass memory is held at the last burst of a stripe's last packet until the first words
  // of the next stripe's first packet are in the packet buffer RAM. When one RAM word holds the
  // last bus word of the one packet and the first of the other, that word alone gets two flipped
  // Hamming bits. Whether the FIFO pairs them depends on its fill, so a boundary may have no such
  // word, and split is then 0.
  task automatic flip_at_stripe_boundary(input job_t job, input int stripe,
                                         input longint unsigned deadline, output bit split);
    int unsigned cubes;
    int unsigned offset;
    int unsigned length;
    int unsigned ready;
    int address;
    bit [127:0] last_word;
    bit [127:0] next_words[4];
    bit found;
    logic [31:0] previous;
    cubes = job.packets / job.stripes;
    offset = tb_packet_offset(job.job_id, stripe, cubes - 1);
    length = tb_packet_offset(job.job_id, stripe + 1, 0) - offset;
    split = 1'b0;
    found = tb_packet_word(job.job_id, stripe, cubes - 1, length / 16 - 2, last_word) != 0;
    for (int index = 0; index < 4; index++) begin
      found &= tb_packet_word(job.job_id, stripe + 1, 0, index, next_words[index]) != 0;
    end
    tb_check(found, $sformatf("no model words for the packets around stripe %0d", stripe));
    if (!found) return;

    // hold from a burst that starts in the last 256 bytes of the packet
    ready = u_mass.ready_percent;
    hold_seen = 1'b0;
    hold_lo = DringBase + offset + length - 256;
    hold_hi = DringBase + offset + length;
    while (!hold_seen && cycle < deadline) wait_cycles(1);
    hold_hi = 0;
    found = 1'b0;
    while (!found && cycle < deadline) begin
      wait_cycles(20);
      foreach (next_words[index]) found |= packet_buffer_find(next_words[index]) >= 0;
    end
    tb_check(hold_seen && found, $sformatf(
             "stripe %0d: mass memory held %0b, next stripe's words in the packet buffer %0b",
             stripe + 1, hold_seen, found));

    address = packet_buffer_find(next_words[0]);
    split = address >= 0 && (packet_buffer_word[address][127:0] == last_word ||
                             packet_buffer_word[address][255:128] == last_word);
    $display("stripe %0d to %0d: packet buffer word %0d %s, clock %0d", stripe, stripe + 1, address,
             split ? "split over both packets" : "not split", cycle);
    if (split) begin
      // both packets carry the flag, and the next stripe's record takes it for its later packets
      tb_expect_flags(job.job_id, stripe, cubes - 1, TrailerEcc, 3);
      tb_expect_flags(job.job_id, stripe + 1, -1, TrailerEcc, 1);
      tb_expect_flags(job.job_id, stripe + 1, 0, TrailerEcc, 3);
      tb_expect_flags(job.job_id, stripe + 1, cubes - 1, TrailerEcc, 3);
      reg_read(RegStatEccUncorrected, previous);
      @(negedge clk);
      packet_word_address = address;
      ->flip_packet_word;
      tb_check(packet_buffer_held[address], $sformatf(
               "packet buffer word %0d read before its flip", address));
    end
    u_mass.ready_percent = ready;
    if (!split) return;

    // one read of the word, so one count, although two stripes are logged
    expect_rise(RegStatEccUncorrected, previous, 40000, "double flips in the split word");
    wait_cycles(2000);
    expect_reg(RegStatEccUncorrected, '1, previous + 1,
               "STAT_ECC_UNCORRECTED after the split word");
  endtask

  // Single flips while stripe 0 is in the memory, then double flips of Hamming bits while stripe 1
  // is. Stripe 0 must be exact and unflagged. Stripe 1 must be exact apart from trailer bit 1,
  // which is set from some cube to the stripe's end, and from its first cube by an ingest error,
  // which is seen while the stripe is assembled. The ingest FIFO's double flips change entry kinds
  // instead, so stripe 1's samples may move and its header may carry the fill and line fault
  // flags, and the job must still end with every packet and no ABORT. A staging error must also set bit 2 on the cube that takes the word, one of the cubes staged
  // between the last flip round and the rise of the count. An octree store error read by the
  // loader's sweep sets bits 1 and 2 on the cube being loaded, so the first packet of stripe 1
  // with bit 2 must carry both. The tail stores also take one round of double flips early in
  // stripe 1, when they hold the tail rows of stripe 0, which must then be logged and flagged.
  // The read and packet buffers are flipped once while they hold only cube 4's packet, which must
  // be the first flagged. The packet buffer test runs four stripes and then flips one word split
  // over the last packet of stripe 1 or 2 and the first of the next stripe. A recorder error ends
  // the cube's hull early, so the data of the flagged packets of a fixed-rate stripe is not
  // compared. The rate allocator's histograms are flipped in the parity of the stripe named, and
  // the error reaches the record before the stripe's threshold is found, so every packet of
  // stripe 1 must carry the flag over the model's data.
  task automatic test_ecc_memory(input int memory);
    localparam int MaxStripes = 4;
    job_t job;
    logic [31:0] data;
    logic [31:0] previous;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] expected_log;
    longint unsigned first_beat;
    longint unsigned deadline;
    bit boundary_flip;
    bit packet_named;
    bit split;
    int split_stripe;
    int staging_first;
    int staging_last;
    int staging_taken;
    int load_error_cube;
    bit [7:0] load_error_flags;
    int first_flagged[MaxStripes];
    int flagged[MaxStripes];
    bit gap[MaxStripes];
    int clean_stripes;
    int cubes;
    int single_memory;
    longint unsigned stripe_beats;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, memory == FlipPacketBuffer ? MaxStripes : 2,
                   memory == FlipPoints || memory == FlipReportStore || memory == FlipHistogram ?
                       JobFixedRate : JobLossless,
                   120 + memory);
    prepare(job);
    cubes = job.packets / job.stripes;
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    boundary_flip = memory == FlipTailStore;
    packet_named = memory == FlipReadBuffer || memory == FlipPacketBuffer;
    single_memory = memory == FlipHistogram ? FlipHistogramEven : memory;
    split_stripe = -1;
    staging_first = -1;
    staging_last = -1;
    staging_taken = -1;
    load_error_cube = -1;
    load_error_flags = 0;
    if (packet_named) begin
      for (int cube = NamedCube; cube < cubes; cube++) begin
        tb_expect_flags(job.job_id, 1, cube, TrailerEcc, 3);
      end
    end else if (memory == FlipStaging || memory == FlipOctree) begin
      // the load error of the cube that takes the word adds bit 2, and later cubes may carry it
      tb_expect_flags(job.job_id, 1, -1, TrailerEcc | TrailerLpddrCube, 1);
    end else if (memory == FlipIngestFifo) begin
      tb_expect_flags(job.job_id, 1, -1, TrailerEcc, 4);
    end else if (memory == FlipHistogram) begin
      tb_expect_flags(job.job_id, 1, -1, TrailerEcc, 3);
    end else begin
      tb_expect_flags(job.job_id, 1, -1, TrailerEcc, memory == FlipPoints ? 2 : 1);
    end
    if (boundary_flip) tb_expect_flags(job.job_id, 0, -1, TrailerEcc, 1);

    // the read buffer drains at once unless the mass memory holds the writer back
    if (memory == FlipReadBuffer) u_mass.ready_percent = 10;

    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    deadline = cycle + job_timeout(job);
    fork
      u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      begin
        flip_first_row = 0;
        flip_last_row = memory == FlipReportStore ? 1 : 255;
        wait_memory_stripe(memory, 0, job, first_beat, deadline);
        flip_until_counted(single_memory, 1'b0, job, deadline);
        expect_reg(RegStatEccUncorrected, '1, 0, "STAT_ECC_UNCORRECTED after single flips");
        reg_read(RegIrqStatus, data);
        tb_check(!data[IrqEcc], $sformatf("IRQ_STATUS %08x with the ECC bit after single flips",
                                          data));
        reg_read(RegErrorLog, data);
        tb_check(32'(data[7:0]) != ReasonEcc, $sformatf("ERROR_LOG %08x after single flips", data));
        clear_single_flips(single_memory);

        // tail rows of stripe 0 read during the first band-lines of stripe 1
        if (boundary_flip) begin
          tb_check(u_sensor.beats - first_beat < stripe_beats, $sformatf(
                   "single flips counted only at beat %0d, after stripe 0", u_sensor.beats -
                   first_beat));
          while (u_sensor.beats < first_beat + stripe_beats + longint'(Pixels) / 4 &&
                 cycle < deadline) begin
            wait_cycles(1);
          end
          reg_read(RegStatEccUncorrected, previous);
          flip_double = 1'b1;
          flip_target = memory;
          @(negedge clk);
          ->flip_request;
          wait_cycles(1);
          flip_target = -1;
          $display("double flips in the tail rows of stripe 0 at beat %0d, clock %0d",
                   u_sensor.beats - first_beat, cycle);
          expect_rise(RegStatEccUncorrected, previous, 40000, "tail rows of stripe 0");
          wait_cycles(1000);
          expect_reg(RegErrorLog, '1, (job.job_id << 24) | (0 << 8) | ReasonEcc,
                     "ERROR_LOG after the tail rows of stripe 0");
        end

        flip_first_row = memory == FlipReportStore ? 2 : 0;
        flip_last_row = 255;
        if (packet_named) begin
          flip_in_packet(memory, job, NamedCube, deadline);
        end else begin
          wait_memory_stripe(memory, 1, job, first_beat, deadline);
          flip_until_counted(memory, 1'b1, job, deadline);
          if (memory == FlipStaging) begin
            staging_first = int'(((flip_coef_read - CoefBase) % CoefBufferBytes) / CubeBytes) - 1;
            staging_last = int'(((last_coef_read - CoefBase) % CoefBufferBytes) / CubeBytes);
          end
        end
        if (memory == FlipPacketBuffer) begin
          for (int stripe = 1; stripe < job.stripes - 1 && split_stripe < 0; stripe++) begin
            flip_at_stripe_boundary(job, stripe, deadline, split);
            if (split) split_stripe = stripe;
          end
          tb_check(split_stripe >= 0, "no packet buffer word split over two stripes");
        end
      end
    join
    finish_error_job(job);

    reg_read(RegStatEccCorrected, corrected);
    reg_read(RegStatEccUncorrected, uncorrected);
    $display("STAT_ECC_CORRECTED %0d, STAT_ECC_UNCORRECTED %0d", corrected, uncorrected);
    tb_check(corrected != 0, "STAT_ECC_CORRECTED zero");
    tb_check(uncorrected != 0, "STAT_ECC_UNCORRECTED zero");
    expect_reg(RegStatBusErrors, '1, 0, "STAT_BUS_ERRORS");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqEcc], $sformatf("IRQ_STATUS %08x without the ECC bit", data));
    tb_check(irq, "irq_o low with the ECC interrupt pending and enabled");
    expected_log = (job.job_id << 24) | (1 << 8) | ReasonEcc;
    reg_read(RegErrorLog, data);
    $display("ERROR_LOG %08x", data);
    if (split_stripe >= 0) begin
      // the split word logs both stripes in the order its bus words leave, the later one last
      tb_check(data == ((job.job_id << 24) | ((split_stripe + 1) << 8) | ReasonEcc), $sformatf(
               "ERROR_LOG %08x, expected reason %0d for stripe %0d", data, ReasonEcc,
               split_stripe + 1));
    end else begin
      tb_check(data == expected_log, $sformatf("ERROR_LOG %08x, expected %08x", data,
                                               expected_log));
    end

    // error bits of the descriptors, in publication order
    for (int stripe = 0; stripe < MaxStripes; stripe++) begin
      first_flagged[stripe] = -1;
      flagged[stripe] = 0;
      gap[stripe] = 1'b0;
    end
    for (int index = 0; index < job.packets; index++) begin
      bit [127:0] descriptor;
      int stripe;
      tb_mem_read(MemMass, DescBase + 16 * index, descriptor);
      stripe = int'(descriptor[72+:16]);
      if (descriptor[64+:8] != 8'(job.job_id) || stripe >= job.stripes) begin
        tb_check(0, $sformatf("descriptor %0d names job %0d stripe %0d", index, descriptor[64+:8],
                              stripe));
        continue;
      end
      if (descriptor[96]) begin
        if (first_flagged[stripe] < 0) first_flagged[stripe] = int'(descriptor[88+:8]);
        flagged[stripe]++;
      end else if (first_flagged[stripe] >= 0) begin
        gap[stripe] = 1'b1;
      end

      // trailer flags of a load error run, at the packet's last 16 bytes in the ring
      if ((memory == FlipStaging || memory == FlipOctree) && stripe == 1) begin
        bit [127:0] trailer;
        int cube;
        cube = int'(descriptor[88+:8]);
        tb_mem_read(MemMass, DringBase + (descriptor[31:0] + descriptor[63:32] - 16) % dring_size,
                    trailer);
        $display("stripe 1 cube %0d: trailer flags %02x", cube, trailer[7:0]);
        if (trailer[7:0] == 8'(TrailerEcc | TrailerLpddrCube) && cube >= staging_first &&
            cube <= staging_last && staging_taken < 0) begin
          staging_taken = cube;
        end
        if ((trailer[7:0] & 8'(TrailerLpddrCube)) != 0 && load_error_cube < 0) begin
          load_error_cube = cube;
          load_error_flags = trailer[7:0];
        end
      end
    end
    for (int stripe = 0; stripe < job.stripes; stripe++) begin
      $display("flagged packets: %0d in stripe %0d, from cube %0d", flagged[stripe], stripe,
               first_flagged[stripe]);
    end
    if (boundary_flip) begin
      tb_check(flagged[0] != 0, "no packet of stripe 0 flagged after its tail rows were read");
      tb_check(!gap[0], $sformatf(
               "stripe 0 has an unflagged packet after cube %0d was flagged", first_flagged[0]));
    end else begin
      tb_check(flagged[0] == 0, $sformatf("%0d packets of stripe 0 flagged", flagged[0]));
    end
    tb_check(flagged[1] != 0, "no packet of stripe 1 flagged");
    tb_check(!gap[1], $sformatf("stripe 1 has an unflagged packet after cube %0d was flagged",
                                first_flagged[1]));
    if (packet_named) begin
      tb_check(first_flagged[1] == NamedCube, $sformatf(
               "first flagged packet of stripe 1 is cube %0d, expected cube %0d", first_flagged[1],
               NamedCube));
    end
    if (memory == FlipIngestFifo || memory == FlipHistogram) begin
      tb_check(flagged[1] == cubes, $sformatf("%0d of %0d packets of stripe 1 flagged", flagged[1],
                                              cubes));
    end
    if (memory == FlipOctree) begin
      // a lane error sets bit 1 alone, a sweep error bits 1 and 2 on the cube it loads
      $display("first packet of stripe 1 with trailer bit 2: cube %0d, flags %02x",
               load_error_cube, load_error_flags);
      tb_check(load_error_cube < 0 || load_error_flags == 8'(TrailerEcc | TrailerLpddrCube),
               $sformatf("stripe 1 cube %0d: first trailer with bit 2 is %02x, expected %02x",
                         load_error_cube, load_error_flags, TrailerEcc | TrailerLpddrCube));
    end
    if (memory == FlipStaging) begin
      // the word was staged at the last flip round and read by the time the count rose
      $display("staging error taken by a cube from %0d to %0d of stripe 1", staging_first,
               staging_last);
      tb_check(staging_taken >= 0, $sformatf(
               "no packet of cubes %0d to %0d of stripe 1 with trailer bits 1 and 2",
               staging_first, staging_last));
    end

    // later stripes stay clean, apart from the two packets of the split word and the stripe
    // after it, whose flags the rules require
    for (int stripe = 2; stripe < job.stripes; stripe++) begin
      if (stripe != split_stripe + 1) begin
        tb_check(flagged[stripe] == 0 || (stripe == split_stripe && flagged[stripe] == 1),
                 $sformatf("%0d packets of stripe %0d flagged", flagged[stripe], stripe));
      end
    end
    clean_stripes = 0;
    for (int stripe = 0; stripe < job.stripes; stripe++) begin
      tb_check(tb_stripe_published(job.job_id, stripe) == cubes, $sformatf(
               "stripe %0d not whole", stripe));
      if (flagged[stripe] == 0) clean_stripes++;
    end
    if (job.mode == JobLossless) check_samples(job, clean_stripes);
  endtask

  // Two data bits of every point word of one lane, flipped once while the lane codes a cube of
  // the middle stripe of three, past the first 4 KB of the cube's stream. The hull of that cube
  // must end at the start point and its packet carry trailer bit 1 over the model's data. Every
  // other hull record of the stripe must equal the model's, later packets of the stripe may carry
  // the flag, and stripes 0 and 2 must be exact and unflagged.
  task automatic test_point_data();
    job_t job;
    logic [31:0] data;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    longint unsigned deadline;
    int cubes;
    int cube;
    int first_flagged;
    int flagged[3];
    bit gap;
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 3, JobLossless, 140);
    prepare(job);
    cubes = job.packets / job.stripes;
    point_lane = seed % 4;
    stream_slot_bytes = job.slot_bytes;
    tb_expect_flags(job.job_id, 1, -1, TrailerEcc, 1);
    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    deadline = cycle + job_timeout(job);
    cube = -1;
    fork
      run_lines(job);
      begin
        while (!(lane_slot[point_lane] >= AreaSlots && lane_slot[point_lane] < AreaSlots + cubes &&
                 lane_offset[point_lane] >= 1024 + 4096) &&
               cycle < deadline && consumed < job.packets) begin
          wait_cycles(1);
        end
        cube = int'(lane_slot[point_lane]) - AreaSlots;
        @(negedge clk);
        ->flip_point_data;
        tb_expect_flags(job.job_id, 1, cube, TrailerEcc, 3);
        $display("lane %0d: point words flipped at clock %0d, stream offset %0d of stripe 1 cube %0d",
                 point_lane, cycle, lane_offset[point_lane], cube);
      end
    join
    finish_error_job(job);
    tb_check(cube >= 0 && cube < cubes, $sformatf(
             "lane %0d never wrote past 4 KB of a stream of stripe 1", point_lane));

    reg_read(RegStatEccCorrected, corrected);
    reg_read(RegStatEccUncorrected, uncorrected);
    $display("STAT_ECC_CORRECTED %0d, STAT_ECC_UNCORRECTED %0d", corrected, uncorrected);
    tb_check(uncorrected != 0, "STAT_ECC_UNCORRECTED zero after the point flips");
    tb_check(corrected == 0, $sformatf("STAT_ECC_CORRECTED %0d after double flips only", corrected));
    expect_reg(RegStatBusErrors, '1, 0, "STAT_BUS_ERRORS");
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqEcc], $sformatf("IRQ_STATUS %08x without the ECC bit", data));
    tb_check(irq, "irq_o low with the ECC interrupt pending and enabled");
    expect_reg(RegErrorLog, '1, (job.job_id << 24) | (1 << 8) | ReasonEcc,
               "ECC reason, job and stripe 1");

    // descriptors: nothing flagged outside stripe 1, and from the first flag on every packet
    first_flagged = -1;
    gap = 1'b0;
    flagged = '{0, 0, 0};
    for (int index = 0; index < job.packets; index++) begin
      bit [127:0] descriptor;
      int stripe;
      tb_mem_read(MemMass, DescBase + 16 * index, descriptor);
      stripe = int'(descriptor[72+:16]);
      if (descriptor[64+:8] != 8'(job.job_id) || stripe > 2) begin
        tb_check(0, $sformatf("descriptor %0d names job %0d stripe %0d", index, descriptor[64+:8],
                              stripe));
        continue;
      end
      if (descriptor[96]) flagged[stripe]++;
      if (stripe != 1) continue;
      if (descriptor[96] && first_flagged < 0) first_flagged = int'(descriptor[88+:8]);
      if (!descriptor[96] && first_flagged >= 0) gap = 1'b1;
    end
    $display("flagged packets: %0d, %0d and %0d in stripes 0 to 2, stripe 1 from cube %0d",
             flagged[0], flagged[1], flagged[2], first_flagged);
    tb_check(flagged[0] == 0 && flagged[2] == 0, "packets of stripe 0 or 2 flagged");
    tb_check(first_flagged >= 0 && first_flagged <= cube, $sformatf(
             "first flagged packet of stripe 1 is cube %0d, the cut cube is %0d", first_flagged,
             cube));
    tb_check(!gap, $sformatf("stripe 1 has an unflagged packet after cube %0d was flagged",
                             first_flagged));

    // hull records of stripe 1, in stripe area 1
    for (int index = 0; index < cubes; index++) begin
      tb_hull_check(job.job_id, 1, index, StreamBase + (AreaSlots + index) * job.slot_bytes,
                    int'(index == cube));
    end
    for (int stripe = 0; stripe < 3; stripe++) begin
      tb_check(tb_stripe_published(job.job_id, stripe) == cubes, $sformatf(
               "stripe %0d not whole", stripe));
    end
    check_samples(job, 2);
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
    tb_check(data[31:8] == {8'(job.job_id), 16'd0}, $sformatf(
             "ERROR_LOG %08x names job %0d stripe %0d, expected job %0d stripe 0",
             data, data[31:24], data[23:8], job.job_id));
    tb_check(tb_stripe_published(job.job_id, 1) == job.bands, "stripe 1 not whole");
    check_samples(job, 1);
  endtask

  // Errors on stripe 1 of two jobs: a cube writer burst of the first job, answered with SLVERR,
  // and a packetizer read of the second, answered with DECERR. The second job has its own
  // COEF_BASE and STREAM_BASE and starts while the first one still codes.
  localparam int unsigned LaterErrorCube = 9;

  int unsigned later_write_lo = 0;
  int unsigned later_write_hi = 0;
  int unsigned later_read_lo = 0;
  int unsigned later_read_hi = 0;
  int later_write_id = -1;
  int later_read_id = -1;
  bit buffer1_written = 1'b0;
  longint unsigned buffer1_first_beat = 0;
  logic [31:0] log_entries[$];
  bit log_watch_on = 1'b0;

  function automatic bit in_range(input int unsigned address, input int unsigned bytes,
                                  input int unsigned lo, input int unsigned hi);
    return hi > lo && address < hi && lo < address + bytes;
  endfunction

  always @(posedge clk) begin
    if (rst_n && lpddr_req.aw_valid && lpddr_rsp.aw_ready) begin
      if (later_write_id < 0 && in_range(
              lpddr_req.aw.addr, (int'(lpddr_req.aw.len) + 1) * 16, later_write_lo, later_write_hi
          )) begin
        later_write_id <= int'(lpddr_req.aw.id);
      end
      if (!buffer1_written && lpddr_req.aw.addr >= CoefBase + CoefBufferBytes &&
          lpddr_req.aw.addr < CoefBase + 2 * CoefBufferBytes) begin
        buffer1_written <= 1'b1;
        buffer1_first_beat <= u_sensor.beats;
      end
    end
    if (rst_n && lpddr_req.ar_valid && lpddr_rsp.ar_ready && later_read_id < 0 && in_range(
            lpddr_req.ar.addr, (int'(lpddr_req.ar.len) + 1) * 16, later_read_lo, later_read_hi
        )) begin
      later_read_id <= int'(lpddr_req.ar.id);
    end
  end

  // every value ERROR_LOG takes, read every 200 clocks
  task automatic watch_error_log();
    logic [31:0] data;
    while (log_watch_on) begin
      reg_read(RegErrorLog, data);
      if (log_entries.size() == 0 || log_entries[$] != data) begin
        log_entries.push_back(data);
        $display("ERROR_LOG %08x at clock %0d: reason %0d, job %0d, stripe %0d", data, cycle,
                 data[7:0], data[31:24], data[23:8]);
      end
      wait_cycles(200);
    end
  endtask

  function automatic int lpddr_entries(output logic [31:0] entries[$]);
    entries.delete();
    foreach (log_entries[index]) begin
      if (32'(log_entries[index][7:0]) == ReasonLpddr) entries.push_back(log_entries[index]);
    end
    return entries.size();
  endfunction

  task automatic test_lpddr_error_later_stripes();
    job_t first_job;
    job_t second_job;
    logic [31:0] data;
    logic [31:0] expected_first;
    logic [31:0] expected_second;
    logic [31:0] entries[$];
    longint unsigned stripe_beats;
    longint unsigned deadline;
    int unsigned errors;
    bit reached;
    bit idle;

    program_rings(32'h0100_0000, 1024);
    first_job  = make_job(0, PatternScene, 16, 2, JobLossless, 121);
    second_job = make_job(1, PatternScene, 16, 2, JobFixedRate, 122);
    prepare(first_job);
    prepare(second_job);
    stripe_beats = longint'(StripeLines) * first_job.bands * Pixels;
    expected_first = {8'(first_job.job_id), 16'd1, 8'(ReasonLpddr)};
    expected_second = {8'(second_job.job_id), 16'd1, 8'(ReasonLpddr)};

    // Stripe 1 of a job started on the idle engine takes coefficient buffer 1, because stripe 0
    // holds buffer 0 until it is loaded, and every stripe 1 takes stream area 1.
    later_write_lo = CoefBase + CoefBufferBytes + ErrorCube * CubeBytes;
    later_write_hi = later_write_lo + CubeBytes;
    later_read_lo = LaterStreamBase + (256 + LaterErrorCube) * second_job.slot_bytes + 1024;
    later_read_hi = later_read_lo + 16;
    u_lpddr.write_error_lo = later_write_lo;
    u_lpddr.write_error_hi = later_write_hi;
    u_lpddr.read_error_lo = later_read_lo;
    u_lpddr.read_error_hi = later_read_hi;
    tb_expect_flags(first_job.job_id, 1, ErrorCube, TrailerLpddrCube, 0);
    tb_expect_flags(first_job.job_id, 1, -1, TrailerLpddrCube, 1);
    tb_expect_flags(second_job.job_id, 1, LaterErrorCube, TrailerLpddrRead, 0);

    log_watch_on = 1'b1;
    fork
      watch_error_log();
    join_none
    consumer_on = 1'b1;
    program_job(first_job);
    start_when_accepted(first_job, 100000);
    run_lines(first_job);

    // The second START waits for the first entry, so that a refused START cannot overwrite it
    // before it is read. The error response has then been sent, and later ones are DECERR.
    deadline = cycle + job_timeout(first_job);
    void'(lpddr_entries(entries));
    while ((entries.size() == 0 || u_lpddr.write_errors_sent == 0) && cycle < deadline) begin
      wait_cycles(100);
      void'(lpddr_entries(entries));
    end
    tb_check(entries.size() != 0, "no LPDDR error logged for the first job");
    $display("first job's error logged by clock %0d, %0d beats sent", cycle, u_sensor.beats);
    u_lpddr.decode_errors = 1'b1;
    program_job(second_job);
    reg_write(RegCoefBase, LaterCoefBase);
    reg_write(RegStreamBase, LaterStreamBase);
    start_when_accepted(second_job, 200000);
    $display("second job started at clock %0d", cycle);
    run_lines(second_job);

    wait_packets(first_job.packets + second_job.packets, job_timeout(first_job) + job_timeout(
                 second_job), reached);
    tb_check(
        reached, $sformatf(
        "%0d of %0d packets after the timeout", consumed, first_job.packets + second_job.packets));
    void'(tb_missing(first_job.job_id, 1));
    void'(tb_missing(second_job.job_id, 1));
    wait_idle(100000, idle);
    tb_check(idle, "engine not idle after the last packet");
    log_watch_on = 1'b0;
    consumer_on  = 1'b0;
    wait_cycles(consume_interval + 1000);
    consume_once();

    // the bursts hit and their clients
    tb_check(buffer1_written && buffer1_first_beat >= stripe_beats, $sformatf(
             "coefficient buffer 1 first written after %0d beats, before stripe 1 began",
             buffer1_first_beat
             ));
    tb_check(later_write_id >= 0 && later_write_id[3:2] == 2'(ClientCubeWriter), $sformatf(
             "write burst at the error window has ID %0d, expected client %0d",
             later_write_id,
             ClientCubeWriter
             ));
    tb_check(later_read_id >= 0 && later_read_id[3:2] == 2'(ClientPacketizer), $sformatf(
             "read burst at the error window has ID %0d, expected client %0d",
             later_read_id,
             ClientPacketizer
             ));
    tb_check(u_lpddr.write_errors_sent == 1 && u_lpddr.read_errors_sent != 0, $sformatf(
             "%0d write responses and %0d read beats with errors",
             u_lpddr.write_errors_sent,
             u_lpddr.read_errors_sent
             ));
    errors = u_lpddr.read_errors_sent + u_lpddr.write_errors_sent;
    $display("%0d LPDDR read beats and %0d write responses with errors, IDs %0d and %0d",
             u_lpddr.read_errors_sent, u_lpddr.write_errors_sent, later_read_id, later_write_id);

    // both entries in order, each naming its job and stripe 1
    void'(lpddr_entries(entries));
    tb_check(entries.size() == 2 && entries[0] == expected_first && entries[1] == expected_second,
             $sformatf(
             "%0d LPDDR entries in ERROR_LOG, first %08x, last %08x, expected %08x then %08x",
             entries.size(),
             entries.size() != 0 ? entries[0] : 0,
             entries.size() != 0 ? entries[$] : 0,
             expected_first,
             expected_second
             ));
    foreach (log_entries[index]) begin
      tb_check(
          log_entries[index] == 0 || 32'(log_entries[index][7:0]) == ReasonLpddr ||
                   32'(log_entries[index][7:0]) == ReasonRefused,
          $sformatf("ERROR_LOG %08x, reason %0d", log_entries[index], log_entries[index][7:0]));
    end
    expect_reg(RegErrorLog, '1, expected_second, "ERROR_LOG at the end");

    // counters, status and the stripes around the errors
    expect_reg(RegStatLpddrErrors, '1, errors, "STAT_LPDDR_ERRORS");
    expect_reg(RegStatBusErrors, '1, errors, "STAT_BUS_ERRORS");
    expect_reg(RegStatMassErrors, '1, 0, "STAT_MASS_ERRORS");
    expect_reg(RegStatEccUncorrected, '1, 0, "STAT_ECC_UNCORRECTED");
    expect_reg(RegStatDropped, '1, 0, "STAT_DROPPED");
    expect_reg(RegStatPackets, '1, first_job.packets + second_job.packets, "STAT_PACKETS");
    expect_reg(RegDringWr, '1, tb_ring_written(), "DRING_WR");
    reg_read(RegStatus, data);
    tb_check(!data[StatusError], $sformatf("STATUS %08x with the job error bit", data));
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqJobDone] && data[IrqDescriptor] && !data[IrqJobError] && !data[IrqEcc],
             $sformatf("IRQ_STATUS %08x at the end", data));
    for (int stripe = 0; stripe < 2; stripe++) begin
      tb_check(tb_stripe_published(first_job.job_id, stripe) == first_job.bands, $sformatf(
               "job %0d stripe %0d not whole", first_job.job_id, stripe));
      tb_check(tb_stripe_published(second_job.job_id, stripe) == second_job.bands, $sformatf(
               "job %0d stripe %0d not whole", second_job.job_id, stripe));
    end
    check_samples(first_job, 1);
    tb_budget_report(second_job.job_id, 0);
  endtask

  task automatic run_lines(input job_t job);
    u_sensor.rate_permille = 1000;
    u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
  endtask

`ifndef TB_NETLIST
  // Spectral stores of two levels read in one clock for words of two stripes. Each level's
  // column and tail store reads are watched, and at the first clock in which two levels read
  // words of different stripes, both words get two flipped Hamming bits at the negedge before
  // the read.
  localparam int unsigned SpectralLevels = 3;

  bit levels_armed = 1'b0;
  bit levels_flipped = 1'b0;
  int levels_pair[2];
  int levels_store[2];
  tag_t levels_tag[2];
  int unsigned levels_coincident = 0;
  bit spectral_read[SpectralLevels][2];
  int spectral_address[SpectralLevels][2];
  tag_t spectral_tag[SpectralLevels][2];
  int ecc_logged[$];

  for (genvar level = 0; level < SpectralLevels; level++) begin : g_spectral_reads
    assign spectral_read[level][0] = u_dut.g_level[level].u_spectral.u_column_store.u_ram.req_i &&
        !u_dut.g_level[level].u_spectral.u_column_store.u_ram.we_i;
    assign spectral_address[level][0] =
        int'(u_dut.g_level[level].u_spectral.u_column_store.u_ram.addr_i);
    assign spectral_tag[level][0] = u_dut.g_level[level].u_spectral.lane_q[0].tag;
    assign spectral_read[level][1] = u_dut.g_level[level].u_spectral.u_tail_store.u_ram.req_i &&
        !u_dut.g_level[level].u_spectral.u_tail_store.u_ram.we_i;
    assign spectral_address[level][1] =
        int'(u_dut.g_level[level].u_spectral.u_tail_store.u_ram.addr_i);
    assign spectral_tag[level][1] = u_dut.g_level[level].u_spectral.slot_q[0].beat.tag;
  end

  // the Hamming bits of the TB_FLIP_TILES lines of each store
  task automatic flip_spectral_word(input int level, input int store, input int address);
    case ({level[1:0], store[0]})
      3'b000: begin
        u_dut.g_level[0].u_spectral.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[0].
            u_macro.gen_macro.u_macro.flip_bit(8'(address), 8'(240));
        u_dut.g_level[0].u_spectral.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[0].
            u_macro.gen_macro.u_macro.flip_bit(8'(address), 8'(241));
      end
      3'b001: begin
        u_dut.g_level[0].u_spectral.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[0].
            u_macro.gen_macro.u_macro.flip_bit(8'(address), 8'(192));
        u_dut.g_level[0].u_spectral.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[0].
            u_macro.gen_macro.u_macro.flip_bit(8'(address), 8'(193));
      end
      3'b010: begin
        u_dut.g_level[1].u_spectral.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[3].
            u_macro.gen_macro.u_macro.flip_bit(7'(address), 6'(48));
        u_dut.g_level[1].u_spectral.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[3].
            u_macro.gen_macro.u_macro.flip_bit(7'(address), 6'(49));
      end
      3'b011: begin
        u_dut.g_level[1].u_spectral.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[3].
            u_macro.gen_macro.u_macro.flip_bit(7'(address), 6'(0));
        u_dut.g_level[1].u_spectral.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[3].
            u_macro.gen_macro.u_macro.flip_bit(7'(address), 6'(1));
      end
      3'b100: begin
        u_dut.g_level[2].u_spectral.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[8].
            u_macro.gen_macro.u_macro.flip_bit(6'(address), 5'(16));
        u_dut.g_level[2].u_spectral.u_column_store.u_ram.gen_macros.gen_row[0].gen_column[8].
            u_macro.gen_macro.u_macro.flip_bit(6'(address), 5'(17));
      end
      default: begin
        u_dut.g_level[2].u_spectral.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[9].
            u_macro.gen_macro.u_macro.flip_bit(6'(address), 5'(3));
        u_dut.g_level[2].u_spectral.u_tail_store.u_ram.gen_macros.gen_row[0].gen_column[9].
            u_macro.gen_macro.u_macro.flip_bit(6'(address), 5'(4));
      end
    endcase
  endtask

  always @(negedge clk) begin
    if (levels_armed) begin
      for (int first = 0; first < SpectralLevels && levels_armed; first++) begin
        for (int second = first + 1; second < SpectralLevels && levels_armed; second++) begin
          for (int store = 0; store < 4 && levels_armed; store++) begin
            if (spectral_read[first][store/2] && spectral_read[second][store%2] &&
                spectral_tag[first][store/2] != spectral_tag[second][store%2]) begin
              levels_pair = '{first, second};
              levels_store = '{store / 2, store % 2};
              levels_tag = '{spectral_tag[first][store/2], spectral_tag[second][store%2]};
              flip_spectral_word(first, store / 2, spectral_address[first][store/2]);
              flip_spectral_word(second, store % 2, spectral_address[second][store%2]);
              levels_armed = 1'b0;
              levels_flipped = 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && levels_flipped && u_dut.spectral_ecc[levels_pair[0]].double &&
        u_dut.spectral_ecc[levels_pair[1]].double &&
        u_dut.spectral_ecc[levels_pair[0]].tag == levels_tag[0] &&
        u_dut.spectral_ecc[levels_pair[1]].tag == levels_tag[1]) begin
      levels_coincident++;
    end
    if (rst_n && u_dut.u_control.log_write && int'(u_dut.u_control.log_d.reason) == ReasonEcc) begin
      ecc_logged.push_back(int'(u_dut.u_control.log_d.stripe));
    end
  end

  // From the start of stripe 1 until two levels read words of different stripes in one clock.
  // Both levels must report in one clock, and both stripes must be logged with reason 8 and
  // flagged from some cube to their end. The data read stays correct, so every packet must be
  // the model's and the third stripe clean.
  task automatic test_ecc_spectral_levels();
    job_t job;
    logic [31:0] previous;
    logic [31:0] data;
    longint unsigned first_beat;
    longint unsigned deadline;
    longint unsigned stripe_beats;
    int stripes[2];
    int cubes;
    int first_flagged[3];
    int flagged[3];
    bit gap[3];
    program_rings(32'h0100_0000, 1024);
    job = make_job(0, PatternScene, 16, 3, JobLossless, 140);
    prepare(job);
    cubes = job.packets / job.stripes;
    stripe_beats = longint'(StripeLines) * job.bands * Pixels;
    stripes = '{-1, -1};
    program_job(job);
    start_when_accepted(job, 100000);
    consumer_on = 1'b1;
    u_sensor.rate_permille = 1000;
    first_beat = u_sensor.beats;
    deadline = cycle + job_timeout(job);
    fork
      u_sensor.send_lines(job.slot, 0, job.stripes * StripeLines, job.bands);
      begin
        while (u_sensor.beats < first_beat + stripe_beats && cycle < deadline) wait_cycles(1);
        reg_read(RegStatEccUncorrected, previous);
        ecc_logged.delete();
        @(negedge clk);
        levels_armed = 1'b1;
        while (!levels_flipped && u_sensor.beats < first_beat + 2 * stripe_beats &&
               cycle < deadline) begin
          wait_cycles(1);
        end
        levels_armed = 1'b0;
        tb_check(levels_flipped, "no clock in which two spectral levels read words of two stripes");
        if (levels_flipped) begin
          for (int index = 0; index < 2; index++) begin
            stripes[index] = int'(u_dut.u_control.records[levels_tag[index]].stripe);
            tb_expect_flags(job.job_id, stripes[index], -1, TrailerEcc, 1);
          end
          $display("levels %0d and %0d (stores %0d and %0d) read stripes %0d and %0d, clock %0d",
                   levels_pair[0] + 1, levels_pair[1] + 1, levels_store[0], levels_store[1],
                   stripes[0], stripes[1], cycle);
          expect_rise(RegStatEccUncorrected, previous, 40000, "two spectral levels");
        end
      end
    join
    finish_error_job(job);

    tb_check(levels_coincident == 1, $sformatf(
             "%0d clocks with the errors of both levels, expected 1", levels_coincident));
    $display("stripes logged with reason 8: %p", ecc_logged);
    foreach (stripes[index]) begin
      bit logged;
      logged = 1'b0;
      foreach (ecc_logged[entry]) logged |= ecc_logged[entry] == stripes[index];
      tb_check(stripes[index] >= 0 && logged, $sformatf("stripe %0d not logged with reason 8",
                                                        stripes[index]));
    end
    reg_read(RegIrqStatus, data);
    tb_check(data[IrqEcc], $sformatf("IRQ_STATUS %08x without the ECC bit", data));

    for (int stripe = 0; stripe < job.stripes; stripe++) begin
      first_flagged[stripe] = -1;
      flagged[stripe] = 0;
      gap[stripe] = 1'b0;
    end
    for (int index = 0; index < job.packets; index++) begin
      bit [127:0] descriptor;
      int stripe;
      tb_mem_read(MemMass, DescBase + 16 * index, descriptor);
      stripe = int'(descriptor[72+:16]);
      if (descriptor[64+:8] != 8'(job.job_id) || stripe >= job.stripes) begin
        tb_check(0, $sformatf("descriptor %0d names job %0d stripe %0d", index, descriptor[64+:8],
                              stripe));
        continue;
      end
      if (descriptor[96]) begin
        if (first_flagged[stripe] < 0) first_flagged[stripe] = int'(descriptor[88+:8]);
        flagged[stripe]++;
      end else if (first_flagged[stripe] >= 0) begin
        gap[stripe] = 1'b1;
      end
    end
    for (int stripe = 0; stripe < job.stripes; stripe++) begin
      $display("flagged packets: %0d in stripe %0d, from cube %0d", flagged[stripe], stripe,
               first_flagged[stripe]);
      if (stripe == stripes[0] || stripe == stripes[1]) begin
        tb_check(flagged[stripe] != 0, $sformatf("no packet of stripe %0d flagged", stripe));
        tb_check(!gap[stripe], $sformatf(
                 "stripe %0d has an unflagged packet after cube %0d was flagged", stripe,
                 first_flagged[stripe]));
      end else begin
        tb_check(flagged[stripe] == 0, $sformatf("%0d packets of stripe %0d flagged",
                                                 flagged[stripe], stripe));
      end
      tb_check(tb_stripe_published(job.job_id, stripe) == cubes, $sformatf(
               "stripe %0d not whole", stripe));
    end
  endtask
`endif

  function automatic int ecc_memory(input string name);
    case (name)
      "ecc_ingest_fifo": return FlipIngestFifo;
      "ecc_column_store": return FlipColumnStore;
      "ecc_tail_store": return FlipTailStore;
      "ecc_line_store_level2": return FlipLineStore2;
      "ecc_line_store_level3": return FlipLineStore3;
      "ecc_row_buffer": return FlipRowBuffer;
      "ecc_staging_buffer": return FlipStaging;
      "ecc_octree_store": return FlipOctree;
      "ecc_set_queue": return FlipSetQueue;
      "ecc_point_ram": return FlipPoints;
      "ecc_read_buffer": return FlipReadBuffer;
      "ecc_packet_buffer": return FlipPacketBuffer;
      "ecc_histogram": return FlipHistogram;
      default: return FlipReportStore;
    endcase
  endfunction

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
      "ecc_ingest_fifo", "ecc_column_store", "ecc_tail_store", "ecc_line_store_level2",
      "ecc_line_store_level3", "ecc_row_buffer", "ecc_staging_buffer", "ecc_octree_store",
      "ecc_set_queue", "ecc_point_ram", "ecc_read_buffer", "ecc_packet_buffer", "ecc_report_store",
      "ecc_histogram":
      test_ecc_memory(ecc_memory(name));
      "ecc_point_data": test_point_data();
      "lpddr_error_later_stripes": test_lpddr_error_later_stripes();
`ifndef TB_NETLIST
      "ecc_spectral_levels": test_ecc_spectral_levels();
`endif
      default: tb_check(0, {"unknown test ", name});
    endcase
  endtask
