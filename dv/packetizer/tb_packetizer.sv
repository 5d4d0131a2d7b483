module tb;

  import lmj_pkg::*;
  import tb_random::*;
  import tb_alloc::*;

  import "DPI-C" function int unsigned tb_crc_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Lanes = Cfg.num_lanes;
  localparam int unsigned Slots = Cfg.record_slots;
  localparam logic [31:0] HullMagic = 32'h4c4d_4855;
  localparam logic [31:0] PacketMagic = 32'h4c4d_4a50;
  localparam int unsigned MaxStream = 3072;
  localparam longint unsigned Timeout = 2_000_000;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bytes_t bytes;
    int unsigned length;
    int unsigned job;
    int unsigned stripe;
    int unsigned cube;
    int unsigned weight;
    bit stripe_end;
    bit job_end;
    bit error;
    bit overlong;
  } packet_t;

  typedef struct {
    cube_done_t  report;
    int unsigned delay;
  } lane_item_t;

  typedef struct {
    axi_ax_t ax;
    longint unsigned due;
  } read_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned due;
  } write_rsp_t;

  // clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) cycle <= cycle + 1;

  // device under test
  logic abort;
  stripe_rec_t [Slots-1:0] records;
  logic order_valid;
  logic order_ready;
  tag_t order_tag;
  logic [Lanes-1:0] done_valid;
  logic [Lanes-1:0] done_ready;
  cube_done_t [Lanes-1:0] done;
  logic [31:0] stream_base;
  logic [31:0] slot_bytes;
  logic [31:0] dring_base;
  logic [31:0] dring_size;
  logic [31:0] dring_rd;
  logic [31:0] desc_base;
  logic [31:0] desc_count;
  logic [15:0] desc_cons;
  logic [1:0] alloc_valid;
  alloc_result_t [1:0] alloc;
  logic [1:0] alloc_release;
  logic [31:0] dring_wr;
  logic [15:0] desc_prod;
  axi_req_t lpddr_req;
  axi_rsp_t lpddr_rsp;
  axi_req_t mass_req;
  axi_rsp_t mass_rsp;
  logic publish;
  tag_t publish_tag;
  logic publish_stripe_end;
  logic publish_job_end;
  logic publish_truncated;
  logic publish_overlong;
  logic packet_error;
  tag_t packet_error_tag;
  logic desc_error;
  tag_t desc_error_tag;
  logic idle;
  ecc_event_t ecc_event;
  tag_event_t read_error_event;
  weight_query_t weight_query;
  weight_t weight;

  lmj_packetizer #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .abort_i             (abort),
      .draining_i          (1'b0),
      .records_i           (records),
      .order_valid_i       (order_valid),
      .order_ready_o       (order_ready),
      .order_tag_i         (order_tag),
      .done_valid_i        (done_valid),
      .done_ready_o        (done_ready),
      .done_i              (done),
      .dring_base_i        (dring_base),
      .dring_size_i        (dring_size),
      .dring_rd_i          (dring_rd),
      .desc_base_i         (desc_base),
      .desc_count_i        (desc_count),
      .desc_cons_i         (desc_cons),
      .alloc_valid_i       (alloc_valid),
      .alloc_i             (alloc),
      .alloc_release_o     (alloc_release),
      .dring_wr_o          (dring_wr),
      .desc_prod_o         (desc_prod),
      .lpddr_req_o         (lpddr_req),
      .lpddr_rsp_i         (lpddr_rsp),
      .mass_req_o          (mass_req),
      .mass_rsp_i          (mass_rsp),
      .publish_o           (publish),
      .publish_tag_o       (publish_tag),
      .publish_stripe_end_o(publish_stripe_end),
      .publish_job_end_o   (publish_job_end),
      .publish_truncated_o (publish_truncated),
      .publish_overlong_o  (publish_overlong),
      .packet_error_o      (packet_error),
      .packet_error_tag_o  (packet_error_tag),
      .desc_error_o        (desc_error),
      .desc_error_tag_o    (desc_error_tag),
      .read_error_o        (read_error_event),
      .weight_query_o      (weight_query),
      .weight_i            (weight),
      .idle_o              (idle),
      .ecc_o               (ecc_event)
  );

  // results
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned longest_wait = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  // Priority bank of control, one table per record slot, answered a clock after the query. The
  // priorities draw from a generator of their own, so stripes without them see the same stimulus
  // as before.
  bit [1:0] weight_bank[Slots][256];
  generator weight_rng;

  always @(posedge clk_i) weight <= weight_bank[weight_query.tag][weight_query.cube];

  // Each process draws from its own generator, so the sequences do not depend on the order in
  // which a simulator runs the processes of one clock edge.
  generator rng;
  generator lpddr_rng;
  generator mass_rng;
  generator alloc_rng;
  int unsigned seed;

  // expected packets in ring order
  packet_t expected[$];
  bit packet_error_inject[int unsigned];
  int packet_error_stripes[$];
  bit desc_error_inject[int unsigned];
  bit read_error_word[int unsigned];

  function automatic int unsigned packet_key(input int unsigned job, input int unsigned stripe,
                                             input int unsigned cube);
    return (job << 24) | (stripe << 8) | cube;
  endfunction

  // lpddr model, reads only
  logic [127:0] lpddr_mem[int unsigned];
  read_t reads[$];
  longint unsigned read_free_at = 0;
  int unsigned read_beat = 0;
  int unsigned unknown_reads = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      lpddr_rsp <= '0;
      reads.delete();
      read_beat = 0;
    end else begin
      if (lpddr_req.ar_valid && lpddr_rsp.ar_ready) begin
        read_t request;
        longint unsigned due;
        due = cycle + 40 + longint'(lpddr_rng.below(261));
        if (due < read_free_at) due = read_free_at;
        request.ax  = lpddr_req.ar;
        request.due = due;
        reads.push_back(request);
        read_free_at = due + longint'(lpddr_req.ar.len) + 1;
      end
      lpddr_rsp.ar_ready <= lpddr_rng.chance(75);
      lpddr_rsp.r_valid  <= 1'b0;
      if (reads.size() != 0 && reads[0].due <= cycle && lpddr_rng.chance(90)) begin
        int unsigned word;
        word = (reads[0].ax.addr >> 4) + read_beat;
        if (!lpddr_mem.exists(word)) unknown_reads++;
        lpddr_rsp.r_valid <= 1'b1;
        lpddr_rsp.r.id <= reads[0].ax.id;
        lpddr_rsp.r.data <= lpddr_mem.exists(word) ? lpddr_mem[word] : '0;
        lpddr_rsp.r.resp <= read_error_word.exists(word) ? AxiRespSlvErr : AxiRespOkay;
        lpddr_rsp.r.last <= (read_beat == 32'(reads[0].ax.len));
        if (read_beat == 32'(reads[0].ax.len)) begin
          read_beat = 0;
          void'(reads.pop_front());
        end else begin
          read_beat++;
        end
      end
    end
  end

  // mass memory model, writes only, a quarter of the clocks not ready
  logic [127:0] mass_mem[int unsigned];
  axi_ax_t write_addresses[$];
  logic [127:0] write_beats[$];
  int unsigned write_bursts[$];
  write_rsp_t write_rsps[$];
  bit ring_owned[int unsigned];
  bit desc_owned[int unsigned];
  int unsigned aw_count = 0;
  int unsigned bad_bursts = 0;
  int unsigned overwrites = 0;
  int unsigned desc_overwrites = 0;
  int unsigned write_beat_count = 0;

  function automatic logic [127:0] beat_at(input int unsigned index);
    return write_beats[index];
  endfunction

  function automatic void finish_burst();
    axi_ax_t ax;
    int unsigned beats;
    logic [1:0] resp;
    write_rsp_t rsp;
    logic [127:0] first;
    ax = write_addresses.pop_front();
    beats = write_bursts.pop_front();
    // a writes-only master never pairs exclusive accesses, so every burst is a normal access
    if (beats != int'(ax.len) + 1 || ax.size != AxiSize16 || ax.burst != AxiBurstIncr || ax.lock != 1'b0) begin
      bad_bursts++;
    end
    if ((ax.addr & 32'hfff) + beats * 16 > 4096) bad_bursts++;
    first = write_beats[0];
    resp  = AxiRespOkay;
    if (ax.addr >= desc_base && ax.addr < desc_base + desc_count * 16) begin
      int unsigned slot;
      int unsigned key;
      slot = (ax.addr - desc_base) >> 4;
      key  = packet_key(32'(first[71:64]), 32'(first[87:72]), 32'(first[95:88]));
      if (beats != 1) bad_bursts++;
      if (desc_owned.exists(slot)) desc_overwrites++;
      desc_owned[slot] = 1'b1;
      if (desc_error_inject.exists(key)) begin
        resp = AxiRespSlvErr;
        desc_error_inject.delete(key);
      end
    end else begin
      if (ax.addr < dring_base || ax.addr + beats * 16 > dring_base + dring_size) bad_bursts++;
      if (first[31:0] == PacketMagic && first[63:32] == Cfg.engine_id) begin
        int unsigned key;
        key = packet_key(32'(first[71:64]), 32'(first[87:72]), 32'(first[95:88]));
        if (packet_error_inject.exists(key)) begin
          resp = AxiRespSlvErr;
          packet_error_inject.delete(key);
          packet_error_stripes.push_back(int'({first[71:64], first[87:72]}));
        end
      end
      for (int unsigned beat = 0; beat < beats; beat++) begin
        int unsigned offset;
        offset = (ax.addr - dring_base) >> 4;
        offset += beat;
        if (ring_owned.exists(offset)) overwrites++;
        ring_owned[offset] = 1'b1;
      end
    end
    for (int unsigned beat = 0; beat < beats; beat++) begin
      mass_mem[(ax.addr>>4)+beat] = write_beats.pop_front();
    end
    rsp.resp = resp;
    rsp.due  = cycle + 1 + longint'(mass_rng.below(20));
    if (write_rsps.size() != 0 && rsp.due < write_rsps[$].due) rsp.due = write_rsps[$].due;
    write_rsps.push_back(rsp);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      mass_rsp <= '0;
      write_beat_count = 0;
    end else begin
      if (mass_req.aw_valid && mass_rsp.aw_ready) begin
        write_addresses.push_back(mass_req.aw);
        aw_count <= aw_count + 1;
      end
      if (mass_req.w_valid && mass_rsp.w_ready) begin
        write_beats.push_back(mass_req.w.data);
        write_beat_count++;
        if (mass_req.w.last) begin
          write_bursts.push_back(write_beat_count);
          write_beat_count = 0;
        end
      end
      while (write_addresses.size() != 0 && write_bursts.size() != 0) finish_burst();
      if (mass_rsp.b_valid) void'(write_rsps.pop_front());
      mass_rsp.aw_ready <= mass_rng.chance(mass_ready_percent);
      mass_rsp.w_ready  <= mass_rng.chance(mass_ready_percent);
      mass_rsp.b_valid  <= 1'b0;
      if (write_rsps.size() != 0) begin
        write_rsp_t head;
        head = write_rsps[0];
        if (head.due <= cycle) begin
          mass_rsp.b_valid <= 1'b1;
          mass_rsp.b.id <= '0;
          mass_rsp.b.resp <= head.resp;
        end
      end
    end
  end

  // lane models, each reporting its own cubes in dispatch order
  lane_item_t lane_queue[Lanes][$];
  logic lane_valid[Lanes];
  cube_done_t lane_report[Lanes];
  bit lanes_abort = 1'b0;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    assign done_valid[lane] = lane_valid[lane];
    assign done[lane] = lane_report[lane];

    initial begin
      lane_valid[lane]  = 1'b0;
      lane_report[lane] = '0;
      forever begin
        @(posedge clk_i);
        if (lane_queue[lane].size() != 0 && !lanes_abort) begin
          lane_item_t item;
          item = lane_queue[lane].pop_front();
          repeat (item.delay) @(posedge clk_i);
          lane_valid[lane]  <= 1'b1;
          lane_report[lane] <= item.report;
          @(posedge clk_i);
          while (!done_ready[lane] && !lanes_abort) @(posedge clk_i);
          lane_valid[lane] <= 1'b0;
        end
      end
    end
  end

  // software consumer of both rings
  int unsigned consume_delay = 0;
  int unsigned consumed = 0;
  int unsigned stripes_ended = 0;
  int unsigned stripes_offset = 0;
  int unsigned next_start = 0;
  bit consumer_enable = 1'b1;

  always @(posedge clk_i) begin
    if (publish && publish_stripe_end) stripes_ended <= stripes_ended + 1;
  end

  // packets seen with a priority, by mode, and a running crc over every packet consumed
  int unsigned weighted_packets[4] = '{default: 0};
  int unsigned packet_digest = 32'hffff_ffff;

  // truncated and overlong indications of each publish, in descriptor order
  bit [1:0] publish_flags[$];

  always @(posedge clk_i) begin
    if (rst_ni && publish) publish_flags.push_back({publish_truncated, publish_overlong});
  end

  // header bit 2 expected on the packets of watched stripes, keyed as cube 0 of the stripe
  bit saturation_watch[int unsigned];
  int unsigned saturated_packets = 0;
  int unsigned clean_packets = 0;

  // bit flips in the macro models of the two buffers, buffer 0 the read buffer, 1 the packet buffer
  localparam int unsigned FifoWords = 32;
  localparam int unsigned ReadWidth = 2 * $bits(lmj_pkt_pkg::read_beat_t);
  localparam int unsigned PacketWidth = 2 * $bits(lmj_pkt_pkg::word_t);
  localparam int unsigned ReadCode = ReadWidth + lmj_secded_pkg::check_bits(ReadWidth);
  localparam int unsigned PacketCode = PacketWidth + lmj_secded_pkg::check_bits(PacketWidth);
  localparam int unsigned ReadMacro = lmj_ram_pkg::sp_macro_select(FifoWords, ReadCode);
  localparam int unsigned PacketMacro = lmj_ram_pkg::sp_macro_select(FifoWords, PacketCode);
  localparam int unsigned ReadMacroWidth = lmj_ram_pkg::SpWidth[ReadMacro];
  localparam int unsigned PacketMacroWidth = lmj_ram_pkg::SpWidth[PacketMacro];
  localparam int unsigned ReadAddrBits = $clog2(lmj_ram_pkg::SpDepth[ReadMacro]);
  localparam int unsigned PacketAddrBits = $clog2(lmj_ram_pkg::SpDepth[PacketMacro]);
  localparam int unsigned ReadIndexBits = $clog2(ReadMacroWidth);
  localparam int unsigned PacketIndexBits = $clog2(PacketMacroWidth);

  if (ReadCode * FifoWords <= lmj_ram_pkg::FlopLimitBits
      || PacketCode * FifoWords <= lmj_ram_pkg::FlopLimitBits
      || lmj_ram_pkg::SpDepth[ReadMacro] < FifoWords
      || lmj_ram_pkg::SpDepth[PacketMacro] < FifoWords) begin : gen_layout_check
    $error("both buffers are expected in one row of macros");
  end

  int unsigned flip_buffer;
  int unsigned flip_word;
  int unsigned flip_position;
  event flip_request;
  logic [ReadCode-1:0] flip_mask[2][FifoWords];
  int unsigned flip_reads[2][3];
  int unsigned mass_ready_percent = 75;

  for (genvar column = 0; column < (ReadCode + ReadMacroWidth - 1) / ReadMacroWidth;
       column++) begin : gen_read_flip
    always @(flip_request) begin
      if (flip_buffer == 0 && flip_position / ReadMacroWidth == column) begin
        dut.u_read_buffer.u_ram.gen_macros.gen_row[0].gen_column[column].u_macro.gen_macro.u_macro
            .flip_bit(
            ReadAddrBits'(flip_word), ReadIndexBits'(flip_position % ReadMacroWidth));
      end
    end
  end

  for (genvar column = 0; column < (PacketCode + PacketMacroWidth - 1) / PacketMacroWidth;
       column++) begin : gen_packet_flip
    always @(flip_request) begin
      if (flip_buffer == 1 && flip_position / PacketMacroWidth == column) begin
        dut.u_word_buffer.u_ram.gen_macros.gen_row[0].gen_column[column].u_macro.gen_macro.u_macro
            .flip_bit(
            PacketAddrBits'(flip_word), PacketIndexBits'(flip_position % PacketMacroWidth));
      end
    end
  end

  // Packets that own each stored word, by its contents: read buffer entries are the slot words
  // read from LPDDR, packet buffer entries the packet words ahead of the trailer. A word that
  // two packets share is marked -1.
  int read_owner[string];
  int word_owner[string];
  bit ecc_flagged[int unsigned];
  bit ecc_unsure[string];
  logic [127:0] corrupted_word[string];
  int unsigned unknown_owners = 0;
  int unsigned ecc_flags_seen = 0;
  int expected_logs[$];
  int watch_stripe[2][string];
  int unsigned corrupted_seen = 0;
  logic [ReadWidth-1:0] stored_pair[2][FifoWords];

  function automatic void note_owner(input int unsigned buffer, input logic [127:0] value,
                                     input int unsigned key);
    string name;
    name = $sformatf("%032h", value);
    if (buffer == 0) begin
      read_owner[name] = (read_owner.exists(name) && read_owner[name] != int'(key)) ? -1 : int'(key);
    end else begin
      word_owner[name] = (word_owner.exists(name) && word_owner[name] != int'(key)) ? -1 : int'(key);
    end
  endfunction

  // both entries of a ram word read with an uncorrectable error flag their packets
  function automatic void flag_owners(input int unsigned buffer, input int unsigned word);
    int owners[2];
    for (int unsigned half = 0; half < 2; half++) begin
      logic [127:0] value;
      string name;
      int owner;
      if (buffer == 0) begin
        value = stored_pair[0][word][half*ReadWidth/2+1+:128];
      end else begin
        value = stored_pair[1][word][half*PacketWidth/2+:128];
      end
      name = $sformatf("%032h", value);
      // a packet buffer word goes out as read, flipped data bits included
      if (buffer == 1 && flip_mask[1][word][half*PacketWidth/2+:128] != '0) begin
        corrupted_word[name] = value ^ flip_mask[1][word][half*PacketWidth/2+:128];
      end
      if (buffer == 0) owner = read_owner.exists(name) ? read_owner[name] : -2;
      else owner = word_owner.exists(name) ? word_owner[name] : -2;
      if (owner >= 0) ecc_flagged[owner] = 1'b1;
      else if (owner == -1) ecc_unsure[$sformatf("%032h", value)] = 1'b1;
      else unknown_owners++;
      owners[half] = owner;
    end
    // one log entry for the stripe of each packet that took the word, in the order they leave
    if (owners[0] >= 0 && owners[1] >= 0) begin
      expected_logs.push_back(owners[0] >> 8);
      if (owners[1] >> 8 != owners[0] >> 8) expected_logs.push_back(owners[1] >> 8);
      for (int unsigned half = 0; half < 2; half++) begin
        logic [127:0] value;
        if (half == 1 && owners[1] >> 8 == owners[0] >> 8) break;
        if (buffer == 0) value = stored_pair[0][word][half*ReadWidth/2+1+:128];
        else value = stored_pair[1][word][half*PacketWidth/2+:128];
        watch_stripe[buffer][$sformatf("%032h", value)] = owners[half] >> 8;
      end
    end
  endfunction

  // reads of flipped words by the number of bits flipped, until the word is written again
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (dut.u_read_buffer.u_ram.req_i) begin
        if (dut.u_read_buffer.u_ram.we_i) begin
          flip_mask[0][dut.u_read_buffer.u_ram.addr_i] = '0;
          stored_pair[0][dut.u_read_buffer.u_ram.addr_i] = ReadWidth'(dut.u_read_buffer.u_ram.wdata_i);
        end else begin
          flip_reads[0][$countones(flip_mask[0][dut.u_read_buffer.u_ram.addr_i])]++;
          if ($countones(flip_mask[0][dut.u_read_buffer.u_ram.addr_i]) == 2) begin
            flag_owners(0, 32'(dut.u_read_buffer.u_ram.addr_i));
          end
        end
      end
      if (dut.u_word_buffer.u_ram.req_i) begin
        if (dut.u_word_buffer.u_ram.we_i) begin
          flip_mask[1][dut.u_word_buffer.u_ram.addr_i] = '0;
          stored_pair[1][dut.u_word_buffer.u_ram.addr_i] = ReadWidth'(dut.u_word_buffer.u_ram.wdata_i);
        end else begin
          flip_reads[1][$countones(flip_mask[1][dut.u_word_buffer.u_ram.addr_i])]++;
          if ($countones(flip_mask[1][dut.u_word_buffer.u_ram.addr_i]) == 2) begin
            flag_owners(1, 32'(dut.u_word_buffer.u_ram.addr_i));
          end
        end
      end
    end
  end

  // One flip a clock, because several triggers of one event in a time step can merge.
  task automatic flip_one(input int unsigned buffer, input int unsigned word,
                          input int unsigned position);
    @(negedge clk_i);
    flip_buffer = buffer;
    flip_word = word;
    flip_position = position;
    ->flip_request;
    flip_mask[buffer][word][position] = ~flip_mask[buffer][word][position];
  endtask

  // One bit, or two bits in clean words of one buffer. Two check bits leave the data read
  // correct, two data bits corrupt it.
  task automatic flip_buffer_words(input int unsigned buffer, input int unsigned bits,
                                   input int unsigned clocks, input bit data_bits = 1'b0);
    int unsigned data_width;
    int unsigned code_width;
    data_width = (buffer == 0) ? ReadWidth : PacketWidth;
    code_width = (buffer == 0) ? ReadCode : PacketCode;
    for (int unsigned clock = 0; clock < clocks; clock++) begin
      int unsigned word;
      int unsigned first;
      word = rng.below(FifoWords);
      if (flip_mask[buffer][word] != '0) begin
        @(negedge clk_i);
        continue;
      end
      if (bits == 1) begin
        flip_one(buffer, word, rng.below(code_width));
      end else if (data_bits) begin
        first = rng.below(data_width);
        flip_one(buffer, word, first);
        flip_one(buffer, word, (first + 1 + rng.below(data_width - 1)) % data_width);
      end else begin
        first = rng.below(code_width - data_width);
        flip_one(buffer, word, data_width + first);
        flip_one(buffer, word, data_width + (first + 1 + rng.below(code_width - data_width - 1))
                 % (code_width - data_width));
      end
    end
  endtask

  // Split words: a RAM word of one buffer whose two entries belong to two packets, seen at its
  // write while a split phase is armed. The first word split between two stripes and the first
  // split between two packets of one stripe each get two flipped bits, data bits in the packet
  // buffer and check bits in the read buffer. At least three older words stay ahead of it in
  // the RAM, and the mass memory is held while the bits flip, so the word is not read before.
  int split_buffer = -1;
  bit split_stripes_taken;
  bit split_packets_taken;
  int unsigned split_words[$];

  always @(posedge clk_i) begin
    if (rst_ni && split_buffer >= 0) begin
      logic write;
      logic [ReadWidth-1:0] pair;
      int unsigned older_words;
      int unsigned address;
      int owners[2];
      if (split_buffer == 0) begin
        write = dut.u_read_buffer.u_ram.req_i && dut.u_read_buffer.u_ram.we_i;
        pair = ReadWidth'(dut.u_read_buffer.u_ram.wdata_i);
        older_words = 32'(dut.u_read_buffer.ram_words_q);
        address = 32'(dut.u_read_buffer.u_ram.addr_i);
      end else begin
        write = dut.u_word_buffer.u_ram.req_i && dut.u_word_buffer.u_ram.we_i;
        pair = ReadWidth'(dut.u_word_buffer.u_ram.wdata_i);
        older_words = 32'(dut.u_word_buffer.ram_words_q);
        address = 32'(dut.u_word_buffer.u_ram.addr_i);
      end
      if (write && older_words >= 3) begin
        for (int unsigned half = 0; half < 2; half++) begin
          string name;
          if (split_buffer == 0) begin
            name = $sformatf("%032h", pair[half*ReadWidth/2+1+:128]);
            owners[half] = read_owner.exists(name) ? read_owner[name] : -2;
          end else begin
            name = $sformatf("%032h", pair[half*PacketWidth/2+:128]);
            owners[half] = word_owner.exists(name) ? word_owner[name] : -2;
          end
        end
        if (owners[0] >= 0 && owners[1] >= 0 && owners[0] != owners[1]) begin
          if (owners[0] >> 8 != owners[1] >> 8 && !split_stripes_taken) begin
            split_stripes_taken = 1'b1;
            split_words.push_back(address);
          end else if (owners[0] >> 8 == owners[1] >> 8 && !split_packets_taken) begin
            split_packets_taken = 1'b1;
            split_words.push_back(address);
          end
        end
      end
    end
  end

  generator split_rng;

  initial begin
    forever begin
      @(negedge clk_i);
      if (split_words.size() != 0) begin
        int unsigned word;
        int unsigned held;
        word = split_words.pop_front();
        held = mass_ready_percent;
        mass_ready_percent = 0;
        if (split_buffer == 1) begin
          flip_one(1, word, split_rng.below(PacketWidth / 2));
          flip_one(1, word, PacketWidth / 2 + split_rng.below(PacketWidth / 2));
        end else begin
          int unsigned first;
          first = split_rng.below(ReadCode - ReadWidth);
          flip_one(0, word, ReadWidth + first);
          flip_one(0, word, ReadWidth + (first + 1 + split_rng.below(ReadCode - ReadWidth - 1))
                   % (ReadCode - ReadWidth));
        end
        mass_ready_percent = held;
      end
    end
  end

  // memory error events of the packetizer, and the stripe each tagged event logs
  int unsigned ecc_singles = 0;
  int unsigned ecc_doubles = 0;
  tag_t ecc_tags[$];
  int logged_stripes[$];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (ecc_event.single) ecc_singles++;
      if (ecc_event.double) ecc_doubles++;
      if (ecc_event.double && ecc_event.has_tag) ecc_tags.push_back(ecc_event.tag);
      if (ecc_event.has_tag) begin
        logged_stripes.push_back(int'({records[ecc_event.tag].job, records[ecc_event.tag].stripe}));
      end
    end
  end

  // an lpddr read error event names a stripe given read errors, ahead of that stripe's packet
  bit read_error_injected[int];
  bit read_error_named[int];
  int unsigned read_error_events = 0;
  int unsigned read_error_packets = 0;

  always @(posedge clk_i) begin
    if (rst_ni && read_error_event.valid) begin
      int named_stripe;
      named_stripe = int'({records[read_error_event.tag].job, records[read_error_event.tag].stripe});
      read_error_events++;
      read_error_named[named_stripe] = 1'b1;
      check(read_error_injected.exists(named_stripe), $sformatf(
            "lpddr read error event names job %0d stripe %0d, which has no read error",
            named_stripe >> 16, named_stripe & 32'hffff));
    end
  end

  // a packet write error names the stripe of the packet whose burst failed
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      packet_error_stripes.delete();
    end else if (packet_error) begin
      int expected_stripe;
      int named_stripe;
      expected_stripe = (packet_error_stripes.size() != 0) ? packet_error_stripes.pop_front() : -1;
      named_stripe = int'({records[packet_error_tag].job, records[packet_error_tag].stripe});
      check(named_stripe == expected_stripe, $sformatf(
            "packet write error names job %0d stripe %0d, the failed burst is of job %0d stripe %0d",
            named_stripe >> 16, named_stripe & 32'hffff, expected_stripe >> 16,
            expected_stripe & 32'hffff));
    end
  end

  // clocks in which the packetizer's memories hit two or more stripes
  int unsigned multi_hit_clocks = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      bit hit[Slots];
      int unsigned count;
      hit = '{default: 1'b0};
      if (dut.report_ecc.double) hit[dut.report_ecc.tag] = 1'b1;
      if (dut.read_ecc_taken || dut.read_ecc_second) hit[dut.assembler_tag] = 1'b1;
      if (dut.writer_ecc_double || dut.word_ecc_second) hit[dut.writer_ecc_tag] = 1'b1;
      count = 0;
      foreach (hit[index]) count += hit[index];
      if (count >= 2) multi_hit_clocks++;
    end
  end

  // The stripe of a packet that takes a flipped word must be logged within Slots + 1 clocks of
  // the word leaving its buffer, so no stripe is lost to another one hit in the same clock.
  typedef struct {
    int stripe;
    longint unsigned popped;
  } log_due_t;

  log_due_t logs_due[$];
  int unsigned logs_watched = 0;
  int unsigned late_logs = 0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      string name;
      if (ecc_event.has_tag) begin
        int stripe;
        stripe = int'({records[ecc_event.tag].job, records[ecc_event.tag].stripe});
        for (int index = logs_due.size() - 1; index >= 0; index--) begin
          if (logs_due[index].stripe == stripe && logs_due[index].popped < cycle) begin
            logs_due.delete(index);
          end
        end
      end
      for (int index = logs_due.size() - 1; index >= 0; index--) begin
        if (logs_due[index].popped + longint'(Slots) + 1 < cycle) begin
          $display("FAIL %0d: job %0d stripe %0d not logged after its word left at %0d", cycle,
                   logs_due[index].stripe >> 16, logs_due[index].stripe & 32'hffff,
                   logs_due[index].popped);
          late_logs++;
          logs_due.delete(index);
        end
      end
      name = $sformatf("%032h", dut.read_head.data);
      if (dut.read_pop && watch_stripe[0].exists(name)) begin
        logs_due.push_back('{stripe: watch_stripe[0][name], popped: cycle});
        watch_stripe[0].delete(name);
        logs_watched++;
      end
      name = $sformatf("%032h", dut.buffer_head);
      if (dut.buffer_pop && watch_stripe[1].exists(name)) begin
        logs_due.push_back('{stripe: watch_stripe[1][name], popped: cycle});
        watch_stripe[1].delete(name);
        logs_watched++;
      end
    end
  end

  // reads that leave the slot they start in
  int unsigned slot_escapes = 0;

  always @(posedge clk_i) begin
    if (rst_ni && lpddr_req.ar_valid && lpddr_rsp.ar_ready) begin
      longint unsigned first;
      longint unsigned last;
      longint unsigned base;
      longint unsigned size;
      first = longint'(lpddr_req.ar.addr);
      last = first + (longint'(lpddr_req.ar.len) + 1) * 16 - 1;
      base = longint'(stream_base);
      size = longint'(slot_bytes);
      if (first < base || (first - base) / size != (last - base) / size) begin
        slot_escapes++;
      end
    end
  end

  function automatic bytes_t ring_bytes(input int unsigned start, input int unsigned length);
    bytes_t result;
    for (int unsigned index = 0; index < length; index += 16) begin
      int unsigned offset;
      int unsigned word;
      offset = (start + index) & (dring_size - 1);
      word   = (dring_base + offset) >> 4;
      for (int unsigned lane = 0; lane < 16; lane++) begin
        result.push_back(mass_mem.exists(word) ? mass_mem[word][8*lane+:8] : 8'hxx);
      end
      ring_owned.delete(offset >> 4);
    end
    return result;
  endfunction

  function automatic int unsigned crc_of(input bytes_t data, input int unsigned length);
    int unsigned crc;
    crc = 32'hffff_ffff;
    for (int unsigned index = 0; index < length; index++) crc = tb_crc_byte(crc, data[index]);
    return ~crc;
  endfunction

  initial begin
    forever begin
      @(posedge clk_i);
      if (consumer_enable && rst_ni && desc_prod != 16'(consumed) && expected.size() != 0) begin
        packet_t want;
        logic [127:0] descriptor;
        int unsigned slot;
        bytes_t got;
        int unsigned crc;
        bit truncated;
        repeat (consume_delay) @(posedge clk_i);
        slot = consumed & (desc_count - 1);
        descriptor = mass_mem[(desc_base>>4)+slot];
        want = expected.pop_front();
        // from the model's header, ahead of any word corrupted in the packet buffer
        truncated = {want.bytes[23], want.bytes[22], want.bytes[21], want.bytes[20]}
            < {want.bytes[27], want.bytes[26], want.bytes[25], want.bytes[24]};
        got = ring_bytes(descriptor[31:0], descriptor[63:32]);
        begin
          int unsigned key;
          int unsigned trailer;
          bit unsure;
          key = packet_key(want.job, want.stripe, want.cube);
          trailer = want.bytes.size() - 16;
          unsure = 1'b0;
          for (int unsigned index = 0; index + 16 <= got.size() - 16; index += 16) begin
            logic [127:0] value;
            for (int unsigned lane = 0; lane < 16; lane++) value[8*lane+:8] = got[index+lane];
            if (ecc_unsure.exists($sformatf("%032h", value))) unsure = 1'b1;
          end
          // a word stored in two packets may have gone to either, so its flag is taken as seen
          if (ecc_flagged.exists(key) || (unsure && got.size() == want.bytes.size()
                                            && got[trailer][1])) begin
            for (int unsigned index = 0; index < trailer; index += 16) begin
              logic [127:0] value;
              string name;
              for (int unsigned lane = 0; lane < 16; lane++) begin
                value[8*lane+:8] = want.bytes[index+lane];
              end
              name = $sformatf("%032h", value);
              if (corrupted_word.exists(name)) begin
                put_bytes(want.bytes, index, corrupted_word[name][31:0], 4);
                put_bytes(want.bytes, index + 4, corrupted_word[name][63:32], 4);
                put_bytes(want.bytes, index + 8, corrupted_word[name][95:64], 4);
                put_bytes(want.bytes, index + 12, corrupted_word[name][127:96], 4);
                corrupted_seen++;
              end
            end
            want.bytes[trailer] |= 8'h02;
            put_bytes(want.bytes, trailer + 12, crc_of(want.bytes, trailer + 12), 4);
            want.error = 1'b1;
            ecc_flagged.delete(key);
          end
          if (got.size() == want.bytes.size() && got[trailer][1]) ecc_flags_seen++;
          if (got.size() == want.bytes.size() && got[trailer][0]) begin
            read_error_packets++;
            check(read_error_named.exists(int'({8'(want.job), 16'(want.stripe)})), $sformatf(
                  "job %0d stripe %0d cube %0d has a read error that no event named",
                  want.job, want.stripe, want.cube));
          end
        end
        check(descriptor[31:0] == next_start, $sformatf(
              "descriptor %0d start %0d, expected %0d", consumed, descriptor[31:0], next_start));
        check(descriptor[63:32] == want.length, $sformatf(
              "descriptor %0d length %0d, expected %0d", consumed, descriptor[63:32], want.length));
        check(
            {descriptor[71:64], descriptor[87:72], descriptor[95:88]}
              == {8'(want.job), 16'(want.stripe), 8'(want.cube)},
            $sformatf(
            "descriptor %0d names job %0d stripe %0d cube %0d, expected %0d %0d %0d",
            consumed,
            descriptor[71:64],
            descriptor[87:72],
            descriptor[95:88],
            want.job,
            want.stripe,
            want.cube
            ));
        check(descriptor[103:96] == {5'b0, want.job_end, want.stripe_end, want.error}, $sformatf(
              "descriptor %0d flags %0h, expected %0h",
              consumed,
              descriptor[103:96],
              {
                want.job_end, want.stripe_end, want.error
              }
              ));
        check(descriptor[127:104] == '0, "descriptor reserved bytes");
        check(publish_flags.size() != 0, $sformatf("descriptor %0d seen at its publish", consumed));
        if (publish_flags.size() != 0) begin
          bit [1:0] flags_seen;
          bit overlong;
          flags_seen = publish_flags.pop_front();
          overlong = want.overlong;
          check(flags_seen == {truncated, overlong}, $sformatf(
                "packet %0d published as truncated %0d overlong %0d, expected %0d %0d",
                consumed,
                flags_seen[1],
                flags_seen[0],
                truncated,
                overlong
                ));
        end
        if (saturation_watch.exists(packet_key(want.job, want.stripe, 0))) begin
          bit saturated;
          saturated = saturation_watch[packet_key(want.job, want.stripe, 0)];
          check(got.size() == want.bytes.size() && got[28][2] == saturated, $sformatf(
                "packet %0d of job %0d stripe %0d cube %0d header bit 2 is %0b, expected %0b",
                consumed,
                want.job,
                want.stripe,
                want.cube,
                (got.size() > 28) ? got[28][2] : 1'bx,
                saturated
                ));
          if (got.size() > 28 && got[28][2]) saturated_packets++;
          else clean_packets++;
        end
        check(got.size() > 15 && got[15] == want.bytes[15], $sformatf(
              "packet %0d header byte 15 is %02x, expected %02x for priority %0d", consumed,
              (got.size() > 15) ? got[15] : 8'hxx, want.bytes[15], want.weight));
        if (got.size() > 15 && got[15] != 0) weighted_packets[got[12][1:0]]++;
        foreach (got[index]) packet_digest = tb_crc_byte(packet_digest, got[index]);
        check(got == want.bytes, $sformatf("packet %0d bytes differ from the model", consumed));
        crc = crc_of(got, got.size() - 4);
        check({got[got.size()-1], got[got.size()-2], got[got.size()-3], got[got.size()-4]} == crc,
              $sformatf("packet %0d trailer crc", consumed));
        if (got != want.bytes) begin
          for (int unsigned index = 0; index < got.size(); index++) begin
            if (index < want.bytes.size() && got[index] != want.bytes[index]) begin
              $display("  byte %0d got %02x expected %02x", index, got[index], want.bytes[index]);
              break;
            end
          end
        end
        desc_owned.delete(slot);
        next_start += want.length;
        consumed <= consumed + 1;
        dring_rd  <= dring_rd + want.length;
        desc_cons <= desc_cons + 1'b1;
      end
    end
  end

  // new requests on either bus
  int unsigned ar_rises = 0;
  int unsigned aw_rises = 0;
  logic ar_valid_last = 1'b0;
  logic aw_valid_last = 1'b0;

  always @(posedge clk_i) begin
    if (lpddr_req.ar_valid && (!ar_valid_last || lpddr_rsp.ar_ready)) ar_rises <= ar_rises + 1;
    if (mass_req.aw_valid && (!aw_valid_last || mass_rsp.aw_ready)) aw_rises <= aw_rises + 1;
    ar_valid_last <= lpddr_req.ar_valid && !lpddr_rsp.ar_ready;
    aw_valid_last <= mass_req.aw_valid && !mass_rsp.aw_ready;
  end

  // ring waits, seen from inside the reader
  // 14 is StateSpace in the reader's state order
  localparam int unsigned ReaderSpace = 14;

  int unsigned ring_wait = 0;
  int unsigned desc_wait = 0;
  logic reader_ring_short;
  logic reader_waits;

  assign reader_ring_short = dut.u_reader.ring_free_q[32]
                           || dut.u_reader.ring_free_q[31:0] < dut.u_reader.packet_bytes_q;
  assign reader_waits = 32'(dut.u_reader.state_q) == ReaderSpace && dut.u_reader.settle_q == 2'd2;

  always @(posedge clk_i) begin
    if (reader_waits) begin
      if (reader_ring_short) ring_wait++;
      if (dut.u_reader.desc_free_q == '0) desc_wait++;
    end
  end

  // Cube cut from the rules of the algorithm chapter, segments shifted by the priority and
  // clamped at top_bin. A top bin past the histogram gives the cut without the clamp.
  function automatic int unsigned cut_payload(
      input int unsigned lengths[$], input longint unsigned distortions[$],
      input int unsigned stream, input int unsigned threshold, inout longint unsigned leftover,
      input int unsigned weight, input int top_bin, inout int unsigned clamped);
    int unsigned points;
    int running;
    int unsigned base;
    int unsigned extent;
    longint unsigned quota;
    longint unsigned payload;
    points = lengths.size();
    if (stream > lengths[points-1]) lengths.push_back(stream);
    base = 0;
    extent = 0;
    running = top_bin;
    for (int unsigned index = 1; index < lengths.size(); index++) begin
      int bin;
      if (index == points) begin
        bin = 0;
      end else begin
        bin = quantized_log(distortions[index] - distortions[index-1]) -
            quantized_log(64'(lengths[index] - lengths[index-1])) + 256 + 16 * int'(weight);
        if (bin > top_bin) begin
          bin = top_bin;
          clamped++;
        end
      end
      if (bin < running) running = bin;
      if (running >= int'(threshold)) base = lengths[index];
      if (running + 1 >= int'(threshold)) extent = lengths[index];
    end
    quota   = padded(64'(base)) + (leftover & ~64'd15);
    payload = (64'(extent) <= quota) ? 64'(extent) : quota;
    leftover -= padded(payload) - padded(64'(base));
    return int'(payload);
  endfunction

  // allocator results, offered per parity until released
  bit alloc_hold = 1'b0;
  bit alloc_pending[2];
  alloc_result_t alloc_next[2];
  tag_t alloc_tag[2];
  int unsigned alloc_due[2];
  int unsigned releases = 0;

  // Like the allocator, a result waits for every report of its stripe, so a
  // reader that holds reports back until the result comes never finishes.
  always @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (done_valid[lane] && done_ready[lane]) begin
        for (int unsigned parity = 0; parity < 2; parity++) begin
          if (alloc_pending[parity] && alloc_due[parity] != 0
              && done[lane].tag == alloc_tag[parity]) begin
            alloc_due[parity]--;
          end
        end
      end
    end
    if (!rst_ni || abort) begin
      alloc_valid <= '0;
      alloc <= '0;
      alloc_pending[0] = 1'b0;
      alloc_pending[1] = 1'b0;
    end else begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (alloc_release[parity]) begin
          check(alloc_valid[parity], "result released while offered");
          alloc_valid[parity] <= 1'b0;
          releases++;
        end else if (alloc_pending[parity] && alloc_due[parity] == 0 && !alloc_valid[parity]
                     && !alloc_hold && alloc_rng.chance(30)) begin
          alloc_valid[parity] <= 1'b1;
          alloc[parity] <= alloc_next[parity];
          alloc_pending[parity] = 1'b0;
        end
      end
    end
  end

  // stripe generation
  int unsigned stripe_count = 0;
  int unsigned min_stream = 0;
  int unsigned max_stream = MaxStream;
  bit corrupt_length = 1'b0;
  int forced_threshold = -1;
  int unsigned bounded_packets = 0;

  // priority cases
  bit random_weights = 1'b0;
  int unsigned least_weight = 0;
  bit steep_hulls = 1'b0;
  bit graded_hulls = 1'b0;
  int unsigned shifted_cuts = 0;
  int unsigned clamped_segments = 0;
  int unsigned clamped_cuts = 0;
  int unsigned cleared_tables = 0;

  function automatic void put_bytes(ref bytes_t data, input int unsigned at,
                                    input logic [31:0] value, input int unsigned count);
    for (int unsigned index = 0; index < count; index++) data[at+index] = value[8*index+:8];
  endfunction

  task automatic make_stripe(input int unsigned job, input int unsigned stripe,
                             input int unsigned bands, input mode_e mode, input int unsigned budget,
                             input bit last_stripe, input stripe_flags_t flags,
                             input int unsigned read_errors, input int unsigned write_errors,
                             input int unsigned desc_errors, input int unsigned lane_delay);
    stripe_rec_t record;
    tag_t tag;
    int unsigned area;
    bit over_budget;
    int unsigned threshold;
    longint unsigned leftover;
    int unsigned serial;
    bit [1:0] weights[256];

    // shared testbench state is written between clock edges
    @(negedge clk_i);
    serial = stripe_count++;
    tag = tag_t'(serial % Slots);
    area = stripe % 2;
    while (stripes_ended + stripes_offset + 1 < serial) @(negedge clk_i);

    record = '0;
    record.valid = 1'b1;
    record.job = JobWidth'(job);
    record.stripe = StripeNumWidth'(stripe);
    record.last_stripe = last_stripe;
    record.bands = BandCountWidth'(bands);
    record.filter = Filter53;
    record.mode = mode;
    record.budget = budget;
    record.quality_plane = 5'(rng.below(8));
    record.cube_cap = 8'(rng.below(256));
    record.stream_area = area[0];
    record.layout.stream_base = stream_base;
    record.layout.slot_bytes = slot_bytes;
    record.flags = flags;
    record.fill_segments = 16'(rng.below(65536));
    record.fill_columns = 16'(rng.below(65536));
    over_budget = budget < 48 * bands;
    case (rng.below(
        4
    ))
      0: threshold = 0;
      1: threshold = 768;
      default: threshold = 200 + rng.below(200);
    endcase
    if (forced_threshold >= 0) threshold = forced_threshold;
    leftover = 64'(rng.chance(30) ? rng.below(64) : rng.below(4 * MaxStream));
    if (over_budget) begin
      threshold = 768;
      leftover  = 0;
    end
    if (mode == ModeFixedRate) begin
      while (alloc_pending[area]) @(negedge clk_i);
      alloc_next[area] = '{
          threshold: BinWidth'(threshold),
          leftover: LengthWidth'(leftover),
          over_budget: over_budget
      };
      alloc_tag[area] = tag;
      alloc_due[area] = bands;
      alloc_pending[area] = 1'b1;
    end
    weights = '{default: 2'd0};
    if (random_weights) begin
      for (int unsigned cube = 0; cube < bands; cube++) begin
        weights[cube] = 2'(least_weight + weight_rng.below(4 - least_weight));
      end
    end

    for (int unsigned cube = 0; cube < bands; cube++) begin
      packet_t packet;
      int unsigned slot;
      int unsigned stream_length;
      int unsigned payload;
      int unsigned padded;
      int unsigned words;
      int unsigned top;
      int unsigned passes;
      int unsigned points;
      int unsigned lengths[$];
      longint unsigned distortions[$];
      logic [7:0] hull_flags;
      logic [127:0] hull;
      cube_done_t report;
      lane_item_t item;
      logic [7:0] header_flags;
      logic [7:0] trailer_flags;
      bit read_error;
      int unsigned key;
      bit corrupt;
      bit bounded;
      int unsigned record_stream;
      int unsigned slot_payload;
      int unsigned graded_bin;

      slot = stream_base + (256 * area + cube) * slot_bytes;
      read_error_word.delete(slot / 16);
      read_error_word.delete((slot + 1024) / 16);
      case (rng.below(
          6
      ))
        0: stream_length = 0;
        1: stream_length = 16 * rng.below(MaxStream / 16 + 1);
        2: stream_length = rng.below(64);
        default: stream_length = rng.below(MaxStream + 1);
      endcase
      if (stream_length < min_stream) begin
        stream_length = min_stream + rng.below(MaxStream - min_stream + 1);
      end
      if (stream_length > max_stream) begin
        stream_length = min_stream + rng.below(max_stream - min_stream + 1);
      end
      // cube 1 of a corrupt stripe gets a length past the slot, from its lane report or, in a
      // fixed-rate stripe, from a hull record whose header read has an error response
      corrupt = corrupt_length && cube == 1;
      record_stream = stream_length;
      if (corrupt && mode == ModeFixedRate) record_stream = 32'h0010_0000 + 16 * rng.below(65536);
      slot_payload = slot_bytes - 1024;
      top = rng.below(20);
      passes = rng.below(40);
      hull_flags = rng.chance(10) ? 8'(rng.below(8)) : 8'h00;
      points = 1 + rng.below(48);
      if (graded_hulls) begin
        points = 40;
        graded_bin = 420 - rng.below(10);
      end
      if (record_stream < points) points = (record_stream == 0) ? 1 : record_stream;
      lengths = {0};
      distortions = {0};
      for (int unsigned point = 1; point < points; point++) begin
        int unsigned span;
        int unsigned step;
        // lengths rise strictly and the last one reaches at most the stream length
        span = record_stream - (points - 1 - point) - lengths[$];
        step = 1 + rng.below(rng.chance(50) ? span : span / (points - point) + 1);
        if (point == points - 1 && rng.chance(50)) step = span;
        // the first two segments of a steep hull lie in bins 728 to 755
        if (steep_hulls && point <= 2 && span >= point) step = point;
        lengths.push_back(lengths[$] + ((step > span) ? span : step));
        if (steep_hulls && point <= 2) begin
          distortions.push_back(distortions[$] + (64'd1 << (64 - 2 * point))
                                + (rng.next64() >> (1 + 2 * point)));
        end else if (graded_hulls) begin
          // bins fall by 2 to 10 a segment, so every threshold from 290 to 410 has segments
          // within 16 bins below it
          int unsigned log_distortion;
          int unsigned mantissa;
          graded_bin -= 2 + rng.below(9);
          if (graded_bin < 280) graded_bin = 280;
          log_distortion = graded_bin - 256 + quantized_log(64'(lengths[$] - lengths[$-1]));
          mantissa = 8 + log_distortion % 8;
          distortions.push_back(distortions[$] + (64'(mantissa) << (log_distortion / 8 - 3)));
        end else begin
          distortions.push_back(distortions[$] + 1 + (rng.next64() >> (8 + rng.below(56))));
        end
      end
      hull = {32'h0, record_stream, hull_flags, 8'(passes), 8'(top), 8'(points), HullMagic};
      lpddr_mem[slot>>4] = hull;
      note_owner(0, hull, packet_key(job, stripe, cube));
      for (int unsigned point = 0; point < points; point++) begin
        lpddr_mem[(slot>>4)+1+point] = {
          distortions[point], 24'h0, 8'(rng.below(40)), lengths[point]
        };
      end
      words = corrupt ? slot_payload / 16 : (stream_length + 15) / 16;
      for (int unsigned word = 0; word < words; word++) begin
        lpddr_mem[(slot+1024)/16+word] = {rng.next(), rng.next(), rng.next(), rng.next()};
        note_owner(0, lpddr_mem[(slot+1024)/16+word], packet_key(job, stripe, cube));
      end
      report = '0;
      report.tag = tag;
      report.cube = CubeWidth'(cube);
      report.stream_bytes = stream_length;
      if (corrupt && mode != ModeFixedRate) begin
        report.stream_bytes = 32'h0010_0000 + rng.below(1 << 20);
      end
      if (mode == ModeFixedRate) begin
        longint unsigned plain_leftover;
        longint unsigned open_leftover;
        int unsigned uncounted;
        plain_leftover = leftover;
        open_leftover = leftover;
        payload = cut_payload(lengths, distortions, record_stream, threshold, leftover,
                              32'(weights[cube]), 767, clamped_segments);
        if (cut_payload(lengths, distortions, record_stream, threshold, plain_leftover, 0, 767,
                        uncounted) != payload) begin
          shifted_cuts++;
        end
        if (cut_payload(lengths, distortions, record_stream, threshold, open_leftover,
                        32'(weights[cube]), 1 << 20, uncounted) != payload) begin
          clamped_cuts++;
        end
      end else begin
        payload = report.stream_bytes;
      end
      bounded = payload > slot_payload;
      if (bounded) begin
        payload = slot_payload;
        bounded_packets++;
      end
      padded = (payload + 15) & ~32'd15;
      report.top_planes = PlaneWidth'(top);
      report.slot_overflow = rng.chance(5);
      report.lpddr_error = rng.chance(5);

      key = packet_key(job, stripe, cube);
      read_error = (cube < read_errors);
      if (read_error) begin
        read_error_injected[int'({8'(job), 16'(stripe)})] = 1'b1;
        read_error_word[(payload!=0)?(slot+1024)/16 : slot/16] = 1'b1;
      end
      if (corrupt && mode == ModeFixedRate) begin
        read_error = 1'b1;
        read_error_injected[int'({8'(job), 16'(stripe)})] = 1'b1;
        read_error_word[slot/16] = 1'b1;
      end
      if (cube >= read_errors && cube < read_errors + write_errors) begin
        packet_error_inject[key] = 1'b1;
      end
      if (cube == bands - 1 - desc_errors + 1 && desc_errors != 0) desc_error_inject[key] = 1'b1;

      header_flags = '0;
      header_flags[0] = flags.fill && record.fill_segments[cube / 16] && record.fill_columns[cube % 16];
      header_flags[1] = flags.overlong || flags.extra_bands;
      header_flags[2] = flags.saturated;
      header_flags[3] = report.slot_overflow || flags.slot_overflow || hull_flags[0] || bounded;
      header_flags[4] = (mode == ModeFixedRate) && over_budget;
      if (mode == ModeFixedRate && over_budget) begin
        check(payload == 0, "over-budget reference payload is empty");
      end
      trailer_flags = '0;
      trailer_flags[0] = read_error;
      trailer_flags[1] = flags.ecc_error;
      trailer_flags[2] = flags.lpddr_error || report.lpddr_error || hull_flags[1];

      packet.length = 48 + padded;
      packet.bytes = {};
      for (int unsigned index = 0; index < packet.length; index++) packet.bytes.push_back(8'h00);
      put_bytes(packet.bytes, 0, PacketMagic, 4);
      put_bytes(packet.bytes, 4, Cfg.engine_id, 4);
      put_bytes(packet.bytes, 8, job, 1);
      put_bytes(packet.bytes, 9, stripe, 2);
      put_bytes(packet.bytes, 11, cube, 1);
      put_bytes(packet.bytes, 12, {27'd0, 1'b0, 2'b00, mode}, 1);
      put_bytes(packet.bytes, 13, top, 1);
      put_bytes(packet.bytes, 14, passes, 1);
      put_bytes(packet.bytes, 15, 32'(weights[cube]), 1);
      put_bytes(packet.bytes, 16, bands, 2);
      put_bytes(packet.bytes, 20, payload, 4);
      put_bytes(packet.bytes, 24, report.stream_bytes, 4);
      put_bytes(packet.bytes, 28, 32'(header_flags), 1);
      for (int unsigned index = 0; index < payload; index++) begin
        packet.bytes[32+index] = lpddr_mem[(slot+1024+index)/16][8*((slot+1024+index)%16)+:8];
      end
      put_bytes(packet.bytes, 32 + padded, 32'(trailer_flags), 1);
      put_bytes(packet.bytes, 32 + padded + 4, payload, 4);
      put_bytes(packet.bytes, 32 + padded + 12, crc_of(packet.bytes, 32 + padded + 12), 4);
      for (int unsigned index = 0; index < 32 + padded; index += 16) begin
        logic [127:0] value;
        for (int unsigned lane = 0; lane < 16; lane++) value[8*lane+:8] = packet.bytes[index+lane];
        note_owner(1, value, key);
      end
      packet.job = job;
      packet.stripe = stripe;
      packet.cube = cube;
      packet.weight = 32'(weights[cube]);
      packet.stripe_end = (cube == bands - 1);
      packet.job_end = (cube == bands - 1) && last_stripe;
      packet.error = packet_error_inject.exists(key) || (trailer_flags != 0);
      // the count follows the lane report and the record, header bit 3 also takes the hull flag
      packet.overlong = report.slot_overflow || flags.slot_overflow || bounded;
      expected.push_back(packet);

      item.report = report;
      item.delay  = rng.below(lane_delay + 1);
      lane_queue[rng.below(Lanes)].push_back(item);
    end

    for (int unsigned cube = 0; cube < 256; cube++) begin
      if (weight_bank[tag][cube] != 2'd0 && !random_weights) begin
        cleared_tables++;
        break;
      end
    end
    weight_bank[tag] = weights;
    records[tag] <= record;
    @(posedge clk_i);
    order_valid <= 1'b1;
    order_tag   <= tag;
    @(posedge clk_i);
    while (!order_ready) @(posedge clk_i);
    order_valid <= 1'b0;
  endtask

  task automatic wait_drained(input string what);
    longint unsigned start;
    start = cycle;
    while ((expected.size() != 0 || !idle) && cycle - start < Timeout) @(negedge clk_i);
    check(expected.size() == 0 && idle, $sformatf("%s: every packet published and consumed", what));
    check(alloc_valid == '0 && !alloc_pending[0] && !alloc_pending[1], $sformatf(
          "%s: every allocator result taken and released", what));
  endtask

  task automatic set_rings(input int unsigned base, input int unsigned size,
                           input int unsigned descriptors);
    dring_base <= base;
    dring_size <= size;
    desc_count <= descriptors;
    @(posedge clk_i);
  endtask

  // abort, drain, and let software pick up from DRING_WR
  task automatic abort_and_resync(input string what);
    int unsigned prod_at_abort;
    int unsigned ar_at_abort;
    int unsigned aw_at_abort;
    longint unsigned start;
    lanes_abort <= 1'b1;
    abort <= 1'b1;
    @(posedge clk_i);
    abort <= 1'b0;
    prod_at_abort = 32'(desc_prod);

    // requests loaded before the abort was seen are counted one clock later
    @(posedge clk_i);
    ar_at_abort = ar_rises;
    aw_at_abort = aw_rises;
    @(negedge clk_i);
    lanes_abort = 1'b0;
    for (int unsigned lane = 0; lane < Lanes; lane++) lane_queue[lane].delete();
    start = cycle;
    while (!idle && cycle - start < Timeout) @(posedge clk_i);
    check(idle, $sformatf("%s: idle after abort", what));
    consumer_enable = 1'b1;
    check(ar_rises == ar_at_abort && aw_rises == aw_at_abort, $sformatf(
          "%s: no new read or write after abort", what));
    check(32'(desc_prod) <= prod_at_abort + 1, $sformatf(
          "%s: at most the issued descriptor completes", what));
    start = cycle;
    while (16'(consumed) != desc_prod && cycle - start < Timeout) @(posedge clk_i);
    repeat (consume_delay + 5) @(posedge clk_i);
    check(16'(consumed) == desc_prod, $sformatf("%s: published packets consumed", what));
    expected.delete();
    publish_flags.delete();
    ring_owned.delete();
    desc_owned.delete();
    desc_error_inject.delete();
    packet_error_inject.delete();
    dring_rd <= dring_wr;
    next_start = dring_wr;
    stripes_offset = stripe_count - 1 - stripes_ended;
    @(posedge clk_i);
  endtask

  // stimulus
  initial begin
    int unsigned aw_before;
    int unsigned prod_before;
    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = new(seed);
    lpddr_rng = new(seed ^ 32'h5bd1_e995);
    mass_rng = new(seed ^ 32'h1b87_3593);
    alloc_rng = new(seed ^ 32'hcc9e_2d51);
    split_rng = new(seed ^ 32'he654_6b64);
    weight_rng = new(seed ^ 32'h85eb_ca6b);
    weight_bank = '{default: '{default: 2'd0}};
    abort = 1'b0;
    records = '0;
    order_valid = 1'b0;
    order_tag = '0;
    stream_base = 32'h0100_0000;
    slot_bytes = 32'h1000;
    dring_base = 32'h2000_0010;
    dring_size = 32'd4096;
    dring_rd = '0;
    desc_base = 32'h3000_0000;
    desc_count = 32'd8;
    desc_cons = '0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (5) @(posedge clk_i);
    check(idle && dring_wr == 0 && desc_prod == 0, "idle and empty rings after reset");

    // A packet held for data ring room has not started, so a stripe flag that reaches its
    // record in the meantime must be in the packet's trailer, as in every later packet.
    if ($test$plusargs("late_flag")) begin
      longint unsigned start;
      tag_t stripe_tag;
      int unsigned held_cube;
      int unsigned flagged;
      set_rings(32'h2000_0000, 32'd4096, 64);
      consume_delay <= 0;
      consumer_enable = 1'b0;
      min_stream = 1024;
      stripe_tag = tag_t'(stripe_count % Slots);
      make_stripe(30, 0, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 20);
      min_stream = 0;
      start = cycle;
      while (!(reader_waits && reader_ring_short) && cycle - start < Timeout) @(posedge clk_i);
      check(reader_waits && reader_ring_short, "a packet waits for data ring room");
      held_cube = 32'(dut.u_reader.cube_q);
      @(negedge clk_i);
      records[stripe_tag].flags.ecc_error <= 1'b1;
      $display("cube %0d waits for room, its stripe flagged at clock %0d", held_cube, cycle);
      repeat (50) @(posedge clk_i);
      check(reader_waits && 32'(dut.u_reader.cube_q) == held_cube, $sformatf(
            "cube %0d still waits for room after its stripe was flagged", held_cube));
      flagged = 0;
      foreach (expected[index]) begin
        if (expected[index].cube >= held_cube) begin
          int unsigned trailer;
          trailer = expected[index].bytes.size() - 16;
          expected[index].bytes[trailer] |= 8'h02;
          put_bytes(expected[index].bytes, trailer + 12, crc_of(expected[index].bytes, trailer + 12),
                    4);
          expected[index].error = 1'b1;
          flagged++;
        end
      end
      check(flagged == 16 - held_cube, $sformatf(
            "%0d packets expected with trailer bit 1, from cube %0d on", flagged, held_cube));
      @(negedge clk_i);
      consumer_enable = 1'b1;
      wait_drained("stripe flagged while a packet waits for room");
      $display("run took %0d clocks", cycle);
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $error("packetizer test failed");
      $finish;
    end

    // every mode, ring wrap across a 4 KB line, read and write errors
    set_rings(32'h2000_0010, 32'd16384, 8);
    consume_delay <= 0;
    make_stripe(1, 0, 16, ModeLossless, 0, 1'b0, '0, 1, 0, 0, 300);
    make_stripe(1, 1, 16, ModeFixedRate, 16 * 2048, 1'b0, '{fill: 1'b1, default: 1'b0}, 0, 2, 0,
                300);
    make_stripe(1, 2, 32, ModeFixedQuality, 0, 1'b0, '{ecc_error: 1'b1, default: 1'b0}, 0, 0, 0,
                100);
    make_stripe(1, 3, 16, ModeFixedRate, 16 * 40, 1'b0, '{overlong: 1'b1, default: 1'b0}, 0, 0, 0,
                300);
    make_stripe(1, 4, 16, ModeFixedRate, 16 * 700, 1'b1, '0, 2, 1, 0, 300);
    wait_drained("mixed modes");
    check(unknown_reads == 0, "reads stay inside written slot data");

    // slow consumer against a small data ring
    set_rings(32'h2000_0ff0, 32'd4096, 64);
    consume_delay <= 400;
    make_stripe(2, 0, 16, ModeLossless, 0, 1'b0, '0, 0, 0, 0, 50);
    make_stripe(2, 1, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 50);
    wait_drained("data ring full");
    check(ring_wait != 0, "the reader waited for data ring space");

    // slow consumer against a two entry descriptor ring
    set_rings(32'h2000_0000, 32'h10_0000, 2);
    desc_wait = 0;
    consume_delay <= 1500;
    make_stripe(3, 0, 16, ModeFixedRate, 16 * 200, 1'b1, '0, 0, 0, 0, 50);
    wait_drained("descriptor ring full");
    check(desc_wait != 0, "the reader waited for a free descriptor");

    check(overwrites == 0, "no ring word written before it was consumed");
    check(desc_overwrites == 0, "no descriptor written before it was consumed");
    check(bad_bursts == 0, "every write burst well formed and inside its ring");

    // abort in the middle of a stripe, with reads and writes in flight
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    begin
      int unsigned published_before;
      published_before = consumed;
      make_stripe(6, 0, 32, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 20);
      while (consumed < published_before + 3 + rng.below(8)) @(posedge clk_i);
      repeat (rng.below(40)) @(posedge clk_i);
      check(!idle && !dut.reads_idle, "abort lands with reads in flight");
      abort_and_resync("mid-stripe");
      make_stripe(7, 0, 16, ModeFixedRate, 16 * 500, 1'b1, '0, 0, 0, 0, 100);
      wait_drained("after a mid-stripe abort");
    end

    // descriptor error ends the job and stops all writes
    set_rings(32'h2000_0000, 32'h10_0000, 16);
    consume_delay <= 0;
    make_stripe(4, 0, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 8, 20);
    begin
      longint unsigned start;
      start = cycle;
      while (!desc_error && cycle - start < Timeout) @(posedge clk_i);
      check(desc_error, "descriptor error reported");
      prod_before = 32'(desc_prod);
      repeat (3) @(posedge clk_i);
      aw_before = aw_count + (mass_req.aw_valid ? 1 : 0);
      repeat (3000) @(posedge clk_i);
      check(aw_count == aw_before, "no write issued after the descriptor error");
      check(desc_prod == 16'(prod_before), "descriptor count held after the error");
      check(desc_prod == 16'(consumed), "packets after the failed one stay unpublished");
    end

    // abort drains and the engine starts clean
    abort_and_resync("descriptor error");
    check(desc_prod == 16'(prod_before), "abort published nothing more");
    make_stripe(5, 0, 16, ModeFixedQuality, 0, 1'b1, '0, 0, 0, 0, 100);
    wait_drained("after abort");
    check(overwrites == 0 && bad_bursts == 0, "writes after abort well formed");

    // bits flipped in stored reports while the stripe waits for its allocator result
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    check(lmj_ram_pkg::rf_macro_select(2 * 256, $bits(dut.u_reader.u_reports.write_data_q)
          + lmj_secded_pkg::check_bits($bits(dut.u_reader.u_reports.write_data_q))) == 0,
          "report store built from 128-word regfiles");
    begin
      longint unsigned start;
      int unsigned singles_before;
      int unsigned doubles_before;
      tag_t stripe_tag;
      ecc_tags.delete();
      singles_before = ecc_singles;
      doubles_before = ecc_doubles;
      check(ecc_singles == 0 && ecc_doubles == 0, "no memory error before any bit is flipped");
      alloc_hold <= 1'b1;
      stripe_tag = tag_t'(stripe_count % Slots);
      make_stripe(8, 0, 16, ModeFixedRate, 16 * 600, 1'b1, '0, 0, 0, 0, 50);
      start = cycle;
      while (dut.u_reader.u_reports.stored_q[15:0] != 16'hffff && cycle - start < Timeout) begin
        @(posedge clk_i);
      end
      check(dut.u_reader.u_reports.stored_q[15:0] == 16'hffff, "every report stored");
      @(negedge clk_i);
      // code bits 2 to 6 hold the top plane count of a stored report
      dut.u_reader.u_reports.u_store.gen_regfiles.gen_row[0].gen_column[0].u_macro.gen_macro
          .u_macro.flip_bit(7'd3, 6'd2);
      dut.u_reader.u_reports.u_store.gen_regfiles.gen_row[0].gen_column[0].u_macro.gen_macro
          .u_macro.flip_bit(7'd5, 6'd2);
      dut.u_reader.u_reports.u_store.gen_regfiles.gen_row[0].gen_column[0].u_macro.gen_macro
          .u_macro.flip_bit(7'd5, 6'd3);
      @(posedge clk_i);
      foreach (expected[index]) begin
        if (expected[index].job == 8 && expected[index].cube == 5) begin
          int unsigned trailer;
          trailer = expected[index].bytes.size() - 16;
          expected[index].bytes[13] ^= 8'h03;
          expected[index].bytes[trailer] |= 8'h02;
          put_bytes(expected[index].bytes, trailer + 12, crc_of(expected[index].bytes, trailer + 12),
                    4);
          expected[index].error = 1'b1;
        end
      end
      @(negedge clk_i);
      alloc_hold = 1'b0;
      wait_drained("flipped report bits");
      check(ecc_singles == singles_before + 1, $sformatf(
            "one corrected report read, %0d seen", ecc_singles - singles_before));
      check(ecc_doubles == doubles_before + 1, $sformatf(
            "one uncorrectable report read, %0d seen", ecc_doubles - doubles_before));
      check(ecc_tags.size() == 1 && ecc_tags[0] == stripe_tag,
            "uncorrectable report names its stripe");
    end

    // Words of one buffer flipped while a slow mass memory keeps both buffers full: one bit in
    // each buffer, two check bits in each, then two data bits in the packet buffer, whose
    // packets must go out with the corrupted words under a matching CRC.
    flip_mask = '{default: '0};
    for (int unsigned phase = 0; phase < 5; phase++) begin
      int unsigned buffer;
      int unsigned bits;
      bit data_bits;
      int unsigned corrupted_before;
      int unsigned singles_before;
      int unsigned doubles_before;
      int unsigned published_before;
      int unsigned flags_before;
      tag_t stripe_tag;
      buffer = (phase == 4) ? 1 : phase % 2;
      bits = (phase < 2) ? 1 : 2;
      data_bits = (phase == 4);
      corrupted_word.delete();
      corrupted_before = corrupted_seen;
      flip_reads = '{default: 0};
      singles_before = ecc_singles;
      doubles_before = ecc_doubles;
      ecc_tags.delete();
      read_owner.delete();
      word_owner.delete();
      ecc_flagged.delete();
      ecc_unsure.delete();
      unknown_owners = 0;
      flags_before = ecc_flags_seen;
      published_before = consumed;
      stripe_tag = tag_t'(stripe_count % Slots);
      // long streams keep both buffers busy while their words are flipped
      min_stream = 1024;
      make_stripe(9, phase, 16, ModeLossless, 0, phase == 4, '0, 0, 0, 0, 20);
      min_stream = 0;
      while (consumed < published_before + 1) @(posedge clk_i);
      @(negedge clk_i);
      mass_ready_percent = 10;
      flip_buffer_words(buffer, bits, 600, data_bits);
      mass_ready_percent = 75;
      wait_drained($sformatf("%0d bits flipped in buffer %0d", bits, buffer));
      check(flip_reads[buffer][bits] != 0, $sformatf(
            "buffer %0d: a flipped word was read", buffer));
      check(ecc_singles - singles_before == flip_reads[buffer][1], $sformatf(
            "buffer %0d: %0d corrected events for %0d reads of one-bit errors",
            buffer,
            ecc_singles - singles_before,
            flip_reads[buffer][1]
            ));
      check(ecc_doubles - doubles_before == flip_reads[buffer][2], $sformatf(
            "buffer %0d: %0d uncorrectable events for %0d reads of two-bit errors",
            buffer,
            ecc_doubles - doubles_before,
            flip_reads[buffer][2]
            ));
      check(ecc_tags.size() == ecc_doubles - doubles_before, $sformatf(
            "buffer %0d: %0d of %0d uncorrectable events tagged",
            buffer,
            ecc_tags.size(),
            ecc_doubles - doubles_before
            ));
      foreach (ecc_tags[index]) begin
        check(ecc_tags[index] == stripe_tag, $sformatf(
              "buffer %0d: event names tag %0d, the stripe has %0d",
              buffer,
              ecc_tags[index],
              stripe_tag
              ));
      end
      check(unknown_owners == 0, $sformatf(
            "buffer %0d: every word read with two flipped bits belongs to a packet", buffer));
      check(ecc_flagged.size() == 0, $sformatf(
            "buffer %0d: every packet that took a flipped word was checked", buffer));
      if (bits == 1) begin
        check(ecc_flags_seen == flags_before, $sformatf(
              "buffer %0d: no packet flagged for corrected words", buffer));
      end else begin
        check(ecc_flags_seen > flags_before, $sformatf(
              "buffer %0d: packets flagged for uncorrectable words", buffer));
      end
      if (data_bits) begin
        check(corrupted_seen > corrupted_before, $sformatf(
              "buffer %0d: corrupted words written and covered by the packet crc", buffer));
      end
      // words flipped but never read again are cleared for the next phase
      for (int unsigned word = 0; word < FifoWords; word++) begin
        for (int unsigned position = 0; position < ReadCode; position++) begin
          if (flip_mask[buffer][word][position]) flip_one(buffer, word, position);
        end
      end
    end

    // Words split between two packets: lossless stripes pass a slow mass memory until a word
    // split between two stripes and one split within a stripe have been flipped in the packet
    // buffer, then in the read buffer. Each word read is counted once, both of its packets are
    // flagged, and the stripe of each is logged once, in the order the packets leave.
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    // every stripe made so far is over, so two stripes, one per stream area, may now overlap
    stripes_offset = stripe_count - stripes_ended;
    for (int buffer = 1; buffer >= 0; buffer--) begin
      int unsigned doubles_before;
      int unsigned flags_before;
      int unsigned stripes;
      flip_reads = '{default: 0};
      doubles_before = ecc_doubles;
      flags_before = ecc_flags_seen;
      read_owner.delete();
      word_owner.delete();
      ecc_flagged.delete();
      ecc_unsure.delete();
      corrupted_word.delete();
      expected_logs.delete();
      logged_stripes.delete();
      unknown_owners = 0;
      split_stripes_taken = 1'b0;
      split_packets_taken = 1'b0;
      split_buffer = buffer;
      // the read buffer backs up only behind a full packet buffer, so its packets are longer
      min_stream = (buffer == 1) ? 128 : 512;
      max_stream = 2 * min_stream;
      mass_ready_percent = (buffer == 1) ? 5 : 10;
      stripes = 0;
      while (stripes < 16 && !(split_stripes_taken && split_packets_taken)) begin
        make_stripe(12 + buffer, stripes, 16, ModeLossless, 0, 1'b0, '0, 0, 0, 0, 20);
        stripes++;
      end
      wait_drained($sformatf("split words in buffer %0d", buffer));
      split_buffer = -1;
      min_stream = 0;
      max_stream = MaxStream;
      mass_ready_percent = 75;
      check(split_stripes_taken, $sformatf(
            "buffer %0d: a word split between two stripes was flipped", buffer));
      check(split_packets_taken, $sformatf(
            "buffer %0d: a word split between two packets of one stripe was flipped", buffer));
      check(flip_reads[buffer][2] == 2 && flip_reads[buffer][1] == 0, $sformatf(
            "buffer %0d: both split words read with two flipped bits, %0d and %0d reads",
            buffer,
            flip_reads[buffer][2],
            flip_reads[buffer][1]
            ));
      check(ecc_doubles - doubles_before == flip_reads[buffer][2], $sformatf(
            "buffer %0d: %0d uncorrectable events for %0d reads of split words",
            buffer,
            ecc_doubles - doubles_before,
            flip_reads[buffer][2]
            ));
      check(expected_logs.size() == 3 && logged_stripes == expected_logs, $sformatf(
            "buffer %0d: stripes logged %p, expected %p", buffer, logged_stripes, expected_logs));
      check(unknown_owners == 0 && ecc_flagged.size() == 0, $sformatf(
            "buffer %0d: both packets of each split word checked for their flag", buffer));
      check(ecc_flags_seen - flags_before == 4, $sformatf(
            "buffer %0d: %0d packets flagged for two split words", buffer,
            ecc_flags_seen - flags_before));
      for (int unsigned word = 0; word < FifoWords; word++) begin
        for (int unsigned position = 0; position < ReadCode; position++) begin
          if (flip_mask[buffer][word][position]) flip_one(buffer, word, position);
        end
      end
    end

    // A saturated fixed-rate stripe between two clean ones. Header bit 2 must be set on each
    // of its packets and on none of its neighbours', and every other byte, the trailer CRC
    // included, must match the model's packet.
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    saturation_watch[packet_key(14, 0, 0)] = 1'b0;
    saturation_watch[packet_key(14, 1, 0)] = 1'b1;
    saturation_watch[packet_key(14, 2, 0)] = 1'b0;
    make_stripe(14, 0, 16, ModeFixedRate, 16 * 600, 1'b0, '0, 0, 0, 0, 50);
    make_stripe(14, 1, 16, ModeFixedRate, 16 * 600, 1'b0, '{saturated: 1'b1, default: 1'b0}, 0, 0,
                0, 50);
    make_stripe(14, 2, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 50);
    wait_drained("saturated stripe");
    check(saturated_packets == 16 && clean_packets == 32, $sformatf(
          "%0d packets with header bit 2 and %0d without, expected 16 and 32",
          saturated_packets,
          clean_packets
          ));

    // Both buffers get two flipped check bits while stripes of two packets each pass. The mass
    // memory is held, then ready in every clock, so both full buffers drain together with words
    // of two stripes and often report both in one clock. Each stripe of a packet that took a
    // flipped word must be logged, and no other.
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    stripes_offset = stripe_count - stripes_ended;
    begin
      int unsigned doubles_before;
      int unsigned published_before;
      bit wanted[int];
      bit seen[int];
      int unsigned missing;
      int unsigned stray;
      bit stripes_made;
      flip_reads = '{default: 0};
      doubles_before = ecc_doubles;
      published_before = consumed;
      read_owner.delete();
      word_owner.delete();
      ecc_flagged.delete();
      ecc_unsure.delete();
      corrupted_word.delete();
      expected_logs.delete();
      logged_stripes.delete();
      unknown_owners = 0;
      multi_hit_clocks = 0;
      watch_stripe[0].delete();
      watch_stripe[1].delete();
      logs_watched = 0;
      late_logs = 0;
      min_stream = 512;
      max_stream = 1024;
      stripes_made = 1'b0;
      fork
        begin
          for (int unsigned stripe = 0; stripe < 32; stripe++) begin
            make_stripe(16, stripe, 2, ModeLossless, 0, stripe == 31, '0, 0, 0, 0, 20);
          end
          stripes_made = 1'b1;
        end
        begin
          while (consumed < published_before + 1) @(posedge clk_i);
          for (int unsigned flip = 0; !stripes_made || expected.size() > 2; flip++) begin
            mass_ready_percent = (flip % 50 < 40) ? 0 : 100;
            flip_buffer_words(0, 2, 1);
            flip_buffer_words(1, 2, 1);
          end
          mass_ready_percent = 75;
        end
      join
      min_stream = 0;
      max_stream = MaxStream;
      wait_drained("stripes hit in one clock");
      foreach (expected_logs[index]) wanted[expected_logs[index]] = 1'b1;
      foreach (logged_stripes[index]) seen[logged_stripes[index]] = 1'b1;
      missing = 0;
      stray = 0;
      foreach (wanted[stripe]) if (!seen.exists(stripe)) missing++;
      foreach (seen[stripe]) if (!wanted.exists(stripe)) stray++;
      check(flip_reads[0][2] != 0 && flip_reads[1][2] != 0, $sformatf(
            "flipped words read in both buffers, %0d and %0d", flip_reads[0][2], flip_reads[1][2]));
      check(multi_hit_clocks != 0, "two stripes hit in one clock");
      check(ecc_doubles != doubles_before, "uncorrectable events counted");
      check(logs_watched != 0 && late_logs == 0 && logs_due.size() == 0, $sformatf(
            "%0d of %0d stripe logs due after a flipped word left its buffer came late or never",
            late_logs, logs_watched));
      check(wanted.size() != 0 && missing == 0 && stray == 0, $sformatf(
            "%0d stripes took flipped words, %0d of them not logged, %0d logged without one",
            wanted.size(), missing, stray));
      check(unknown_owners == 0 && ecc_flagged.size() == 0,
            "every packet that took a flipped word was checked for its flag");
      for (int unsigned buffer = 0; buffer < 2; buffer++) begin
        for (int unsigned word = 0; word < FifoWords; word++) begin
          for (int unsigned position = 0; position < ReadCode; position++) begin
            if (flip_mask[buffer][word][position]) flip_one(buffer, word, position);
          end
        end
      end
    end

    // Payload lengths past the slot, from a corrupted lane report and from a hull record whose
    // header read has an error response. Each such packet stops at the slot end with header
    // bit 3, and every read stays inside its slot.
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    begin
      int unsigned bounded_before;
      bounded_before = bounded_packets;
      slot_escapes = 0;
      corrupt_length = 1'b1;
      forced_threshold = 0;
      make_stripe(15, 0, 4, ModeLossless, 0, 1'b0, '0, 0, 0, 0, 50);
      make_stripe(15, 1, 4, ModeFixedQuality, 0, 1'b0, '0, 0, 0, 0, 50);
      make_stripe(15, 2, 4, ModeFixedRate, 16 * 4 * MaxStream, 1'b1, '0, 0, 0, 0, 50);
      corrupt_length = 1'b0;
      forced_threshold = -1;
      wait_drained("payload lengths past the slot");
      check(bounded_packets - bounded_before == 3, $sformatf(
            "%0d packets cut at the slot end, expected 3", bounded_packets - bounded_before));
      check(slot_escapes == 0, $sformatf("%0d reads left their slot", slot_escapes));
    end
    // A later job starts with a stream layout of its own while the earlier job's two stripes
    // wait for their reports, so the earlier stripes must still be read from their own slots.
    begin
      logic [31:0] earlier_base;
      logic [31:0] earlier_slot;
      int unsigned reads_before;
      earlier_base = stream_base;
      earlier_slot = slot_bytes;
      reads_before = unknown_reads;
      make_stripe(20, 0, 16, ModeLossless, 0, 1'b0, '0, 0, 0, 0, 2000);
      make_stripe(20, 1, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 2000);
      @(negedge clk_i);
      stream_base = earlier_base + 32'h0100_0000;
      slot_bytes = 2 * earlier_slot;
      make_stripe(21, 0, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 50);
      wait_drained("a later job's stream layout");
      check(unknown_reads == reads_before, $sformatf(
            "%0d reads outside the slots written, after a later job's stream layout",
            unknown_reads - reads_before));
      @(negedge clk_i);
      stream_base = earlier_base;
      slot_bytes = earlier_slot;
    end

    // abort while a packet waits for room in either ring and software takes nothing
    for (int unsigned full = 0; full < 2; full++) begin
      longint unsigned start;
      string ring;
      ring = (full == 0) ? "data ring" : "descriptor ring";
      if (full == 0) set_rings(32'h2000_0000, 32'd4096, 64);
      else set_rings(32'h2000_0000, 32'h10_0000, 2);
      consume_delay <= 0;
      consumer_enable = 1'b0;
      min_stream = (full == 0) ? 1024 : 0;
      make_stripe(31 + full, 0, 16, ModeLossless, 0, 1'b1, '0, 0, 0, 0, 20);
      min_stream = 0;
      start = cycle;
      while (!(reader_waits && ((full == 0) ? reader_ring_short : dut.u_reader.desc_free_q == '0))
             && cycle - start < Timeout) begin
        @(posedge clk_i);
      end
      check(reader_waits, $sformatf("a packet waits for %s room before the abort", ring));
      repeat (rng.below(100)) @(posedge clk_i);
      abort_and_resync($sformatf("%s full", ring));
      make_stripe(33 + full, 0, 16, ModeFixedQuality, 0, 1'b1, '0, 0, 0, 0, 50);
      wait_drained($sformatf("after an abort on a full %s", ring));
    end

    // Priorities. Fixed-rate stripes with random priorities and thresholds are cut on the
    // shifted bins, two of them with hulls whose bins fall through the threshold in small steps,
    // so the shift moves their cuts. Packets of lossless and fixed-quality stripes differ only in
    // header byte 15. Earlier cases run with zero tables and the stimulus of a bench without
    // priorities, so the digest printed here can be compared with such a run.
    $display("%0d packets before the priority cases, clock %0d, digest %08x", consumed, cycle,
             ~packet_digest);
    set_rings(32'h2000_0000, 32'h10_0000, 64);
    consume_delay <= 0;
    random_weights = 1'b1;
    for (int unsigned stripe = 0; stripe < 6; stripe++) begin
      make_stripe(40, stripe, (stripe == 1) ? 48 : 16, ModeFixedRate,
                  (stripe == 5) ? 16 * 40 : 16 * (300 + 400 * stripe), 1'b0, '0, 0, 0, 0, 100);
    end
    graded_hulls = 1'b1;
    min_stream = 1024;
    for (int unsigned stripe = 6; stripe < 8; stripe++) begin
      forced_threshold = 300 + weight_rng.below(100);
      make_stripe(40, stripe, 16, ModeFixedRate, 16 * 1500, 1'b0, '0, 0, 0, 0, 100);
    end
    forced_threshold = -1;
    min_stream = 0;
    graded_hulls = 1'b0;
    make_stripe(40, 8, 32, ModeLossless, 0, 1'b0, '0, 0, 0, 0, 50);
    make_stripe(40, 9, 32, ModeFixedQuality, 0, 1'b1, '0, 0, 0, 0, 50);
    random_weights = 1'b0;
    wait_drained("random priorities");
    check(shifted_cuts != 0, "the shift changed the cut of some fixed-rate cube");
    check(weighted_packets[ModeLossless] != 0 && weighted_packets[ModeFixedQuality] != 0
          && weighted_packets[ModeFixedRate] != 0, $sformatf(
          "packets with a priority: %0d lossless, %0d fixed quality, %0d fixed rate",
          weighted_packets[ModeLossless], weighted_packets[ModeFixedQuality],
          weighted_packets[ModeFixedRate]));

    // Steep hulls at priorities 1 to 3 reach the clamp at bin 767. At threshold 768 the clamped
    // segments stay out of the base and only the grant reaches them, and an over-budget stripe
    // stays empty.
    begin
      int unsigned shifted_before;
      shifted_before = shifted_cuts;
      random_weights = 1'b1;
      least_weight = 1;
      steep_hulls = 1'b1;
      min_stream = 64;
      forced_threshold = 768;
      make_stripe(41, 0, 16, ModeFixedRate, 16 * 600, 1'b0, '0, 0, 0, 0, 50);
      make_stripe(41, 1, 16, ModeFixedRate, 16 * 40, 1'b0, '0, 0, 0, 0, 50);
      forced_threshold = 767;
      make_stripe(41, 2, 16, ModeFixedRate, 16 * 600, 1'b1, '0, 0, 0, 0, 50);
      forced_threshold = -1;
      min_stream = 0;
      steep_hulls = 1'b0;
      least_weight = 0;
      random_weights = 1'b0;
      wait_drained("clamped bins");
      check(clamped_segments != 0 && clamped_cuts != 0, $sformatf(
            "%0d segments clamped, %0d cuts changed by the clamp", clamped_segments,
            clamped_cuts));
      check(shifted_cuts != shifted_before, "the shift changed the cut of some steep hull");
    end

    // All-zero tables on the record slots that just held priorities give the packets of a job
    // without them.
    cleared_tables = 0;
    make_stripe(42, 0, 16, ModeFixedRate, 16 * 700, 1'b0, '0, 0, 0, 0, 50);
    make_stripe(42, 1, 16, ModeLossless, 0, 1'b0, '0, 0, 0, 0, 50);
    make_stripe(42, 2, 16, ModeFixedRate, 16 * 300, 1'b0, '0, 0, 0, 0, 50);
    make_stripe(42, 3, 16, ModeFixedQuality, 0, 1'b1, '0, 0, 0, 0, 50);
    wait_drained("zero priorities after nonzero ones");
    check(cleared_tables != 0, "a zero table replaced one with priorities");
    $display("priority cases: %0d cuts moved by the shift, %0d segments clamped, %0d cuts moved %s",
             shifted_cuts, clamped_segments, clamped_cuts, "by the clamp");

    check(read_error_packets != 0 && read_error_events >= read_error_packets, $sformatf(
          "%0d lpddr read error events for %0d packets with a read error",
          read_error_events, read_error_packets));

    $display("run took %0d clocks, at most %0d between publishes", cycle, longest_wait);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("packetizer test failed");
    $finish;
  end

  // watchdogs
  // Passing seeds end within 525,000 clocks and publish a packet at least every 4,600 clocks.
  localparam longint unsigned RunClocks = 1_000_000;
  localparam longint unsigned StallClocks = 50_000;

  longint unsigned last_publish = 0;

  always @(posedge clk_i) begin
    if (publish && cycle - last_publish > longest_wait) longest_wait <= cycle - last_publish;
    if (publish) last_publish <= cycle;
    if (cycle >= RunClocks || cycle - last_publish >= StallClocks) begin
      if (cycle >= RunClocks) begin
        $display("FAIL %0d: run not finished after %0d clocks", cycle, RunClocks);
      end else begin
        $display("FAIL %0d: no packet published for %0d clocks", cycle, StallClocks);
      end
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("packetizer test timed out");
      $finish;
    end
  end

endmodule
