module lmj_rate_alloc #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type hull_t = lmj_pkg::hull_beat_t,
    parameter type result_t = lmj_pkg::alloc_result_t,
    localparam int unsigned Lanes = Cfg.num_lanes,
    localparam int unsigned Slots = Cfg.record_slots
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             abort_i,
    input  logic                             lanes_idle_i,
    input  lmj_pkg::stripe_rec_t [Slots-1:0] records_i,
    input  logic                 [Lanes-1:0] hull_valid_i,
    output logic                 [Lanes-1:0] hull_ready_o,
    input  hull_t                [Lanes-1:0] hull_i,
    output logic                 [      1:0] result_valid_o,
    output result_t              [      1:0] result_o,
    input  logic                 [      1:0] result_release_i,
    output logic                             idle_o,
    output lmj_pkg::ecc_event_t  [      1:0] ecc_o
);

  import lmj_pkg::*;

  localparam int unsigned Words = SlopeBins / 2;
  localparam int unsigned WordAddrWidth = $clog2(Words);
  localparam int unsigned BinBits = 32;
  localparam int unsigned WordBits = 2 * BinBits;
  localparam int unsigned SumWidth = 40;
  localparam int unsigned RemainWidth = SumWidth + 2;
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned LaneIndexWidth = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned CountWidth = BandCountWidth;
  localparam logic [WordAddrWidth-1:0] LastWord = WordAddrWidth'(Words - 1);

  typedef struct packed {logic parity;} slope_user_t;

  // abort waits for the lanes to finish their records, then clears both histograms
  logic aborting_q;
  logic clearing_q;
  logic [WordAddrWidth-1:0] clear_word_q;
  logic front_idle;
  logic pipe_idle;
  logic queues_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q   <= 1'b0;
      clearing_q   <= 1'b1;
      clear_word_q <= '0;
    end else begin
      if (abort_i) begin
        aborting_q <= 1'b1;
      end else if (aborting_q && lanes_idle_i && queues_empty && front_idle && pipe_idle) begin
        aborting_q   <= 1'b0;
        clearing_q   <= 1'b1;
        clear_word_q <= '0;
      end
      if (clearing_q && !aborting_q && !abort_i) begin
        clear_word_q <= clear_word_q + 1'b1;
        if (clear_word_q == LastWord) begin
          clearing_q <= 1'b0;
        end
      end
    end
  end

  // one queue per lane
  logic [Lanes-1:0] queue_valid;
  logic [Lanes-1:0] queue_pop;
  logic [Lanes-1:0] queue_space;
  hull_t queue_head[Lanes];
  logic [QueueCountWidth-1:0] queue_count[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_queue
    lmj_fifo #(
        .T    (hull_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (hull_valid_i[lane] && !clearing_q),
        .in_ready_o (queue_space[lane]),
        .in_data_i  (hull_i[lane]),
        .out_valid_o(queue_valid[lane]),
        .out_ready_i(queue_pop[lane]),
        .out_data_o (queue_head[lane]),
        .count_o    (queue_count[lane])
    );
  end

  assign hull_ready_o = clearing_q ? '0 : queue_space;

  always_comb begin
    queues_empty = 1'b1;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      queues_empty &= (queue_count[lane] == '0);
    end
  end

  // front end, one record at a time
  logic lock_q;
  logic [LaneIndexWidth-1:0] lock_lane_q;
  logic keep_q;
  logic parity_q;
  weight_t weight_q;
  logic first_point_q;
  logic tail_pending_q;
  logic [LengthWidth-1:0] stream_q;
  logic [Lanes-1:0] grant;
  logic [LaneIndexWidth-1:0] grant_index;
  logic [LaneIndexWidth-1:0] take_lane;
  logic take;
  hull_t beat;
  stripe_rec_t beat_record;

  lmj_rr_arbiter #(
      .Count(Lanes)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (queue_valid),
      .enable_i     (!lock_q && !tail_pending_q && !clearing_q),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign take_lane = lock_q ? lock_lane_q : grant_index;
  assign take = !tail_pending_q && !clearing_q && (lock_q ? queue_valid[lock_lane_q] : |grant);
  assign beat = queue_head[take_lane];
  assign beat_record = records_i[beat.tag];

  always_comb begin
    queue_pop = '0;
    queue_pop[take_lane] = take;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      lock_lane_q <= '0;
      keep_q <= 1'b0;
      parity_q <= 1'b0;
      weight_q <= '0;
      first_point_q <= 1'b0;
      tail_pending_q <= 1'b0;
      stream_q <= '0;
    end else begin
      if (take && beat.header) begin
        lock_q <= 1'b1;
        lock_lane_q <= take_lane;
        keep_q <= beat_record.valid && (beat_record.mode == ModeFixedRate) && !aborting_q
                && !abort_i;
        parity_q <= beat_record.stream_area;
        weight_q <= beat.weight;
        first_point_q <= 1'b1;
        stream_q <= beat.length;
      end else if (take) begin
        first_point_q <= 1'b0;
        if (beat.last) begin
          lock_q <= 1'b0;
          tail_pending_q <= keep_q && !aborting_q && !abort_i;
        end
      end
      if (tail_pending_q) begin
        tail_pending_q <= 1'b0;
      end
      if (abort_i) begin
        keep_q <= 1'b0;
      end
    end
  end

  assign front_idle = !lock_q && !tail_pending_q;

  // segments
  logic slope_in_valid;
  logic slope_valid;
  logic [BinWidth-1:0] slope_bin;
  logic [LengthWidth-1:0] slope_bytes;
  logic [LengthWidth-1:0] slope_length;
  logic slope_tail;
  slope_user_t slope_user;
  logic slope_busy;

  assign slope_in_valid = tail_pending_q || (take && !beat.header && keep_q && !aborting_q);

  // registered ahead of the segment stage, which starts with a subtraction
  logic front_valid_q;
  logic front_first_q;
  logic front_tail_q;
  logic front_parity_q;
  weight_t front_weight_q;
  tag_t front_tag_q;
  logic [LengthWidth-1:0] front_length_q;
  logic [HullDistortionWidth-1:0] front_distortion_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_valid_q <= 1'b0;
      front_first_q <= 1'b0;
      front_tail_q <= 1'b0;
      front_parity_q <= 1'b0;
      front_weight_q <= '0;
      front_tag_q <= '0;
      front_length_q <= '0;
      front_distortion_q <= '0;
    end else begin
      front_valid_q <= slope_in_valid && !abort_i;
      if (slope_in_valid) begin
        front_first_q <= !tail_pending_q && first_point_q;
        front_tail_q <= tail_pending_q;
        front_parity_q <= parity_q;
        front_weight_q <= weight_q;
        front_tag_q <= beat.tag;
        front_length_q <= tail_pending_q ? stream_q : beat.length;
        front_distortion_q <= tail_pending_q ? '0 : beat.distortion;
      end
    end
  end

  lmj_rate_alloc_slope #(
      .user_t(slope_user_t)
  ) u_slope (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (abort_i || aborting_q),
      .in_valid_i     (front_valid_q && !aborting_q),
      .in_first_i     (front_first_q),
      .in_tail_i      (front_tail_q),
      .in_length_i    (front_length_q),
      .in_distortion_i(front_distortion_q),
      .in_weight_i    (front_weight_q),
      .in_user_i      ('{parity: front_parity_q}),
      .out_valid_o    (slope_valid),
      .out_bin_o      (slope_bin),
      .out_bytes_o    (slope_bytes),
      .out_length_o   (slope_length),
      .out_tail_o     (slope_tail),
      .out_user_o     (slope_user),
      .busy_o         (slope_busy)
  );

  // histogram rams, one per parity, two bins a word
  logic [1:0] ram_rd_req;
  logic [WordAddrWidth-1:0] ram_rd_addr[2];
  logic [WordBits-1:0] ram_rdata[2];
  logic [1:0] ram_wr_req;
  logic [WordAddrWidth-1:0] ram_wr_addr[2];
  logic [WordBits-1:0] ram_wdata[2];
  logic [1:0] ram_ecc_single;
  logic [1:0] ram_ecc_double;

  for (genvar parity = 0; parity < 2; parity++) begin : gen_histogram
    lmj_ram_1r1w #(
        .Width(WordBits),
        .Depth(Words)
    ) u_histogram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_req_i    (ram_rd_req[parity]),
        .rd_addr_i   (ram_rd_addr[parity]),
        .rdata_o     (ram_rdata[parity]),
        .wr_req_i    (ram_wr_req[parity]),
        .wr_addr_i   (ram_wr_addr[parity]),
        .wdata_i     (ram_wdata[parity]),
        .ecc_single_o(ram_ecc_single[parity]),
        .ecc_double_o(ram_ecc_double[parity])
    );
  end

  // update: read, fetch, then add and write back
  logic fetch_valid_q;
  logic fetch_parity_q;
  logic [WordAddrWidth-1:0] fetch_word_q;
  logic fetch_high_q;
  logic [LengthWidth-1:0] fetch_bytes_q;
  logic fetch_tail_q;
  logic update_valid_q;
  logic update_parity_q;
  logic [WordAddrWidth-1:0] update_word_q;
  logic update_high_q;
  logic [LengthWidth-1:0] update_bytes_q;
  logic update_tail_q;
  logic [WordBits-1:0] update_data_q;
  logic written_valid_q;
  logic written_parity_q[2];
  logic [WordAddrWidth-1:0] written_word_q[2];
  logic [WordBits-1:0] written_data_q[2];
  logic [1:0] written_hit;
  logic [1:0] written_hit_q;
  logic [WordBits-1:0] update_old;
  logic [WordBits-1:0] update_new;
  logic update_write;

  // The two words written since this one was read are newer than the fetched data, because
  // the ram returns the old word when a read meets a write. The matches are found a clock
  // ahead, against the writes that will be the two latest when this word is updated.
  assign written_hit[0] = update_write && (update_parity_q == fetch_parity_q)
                        && (update_word_q == fetch_word_q);
  assign written_hit[1] = written_valid_q && (written_parity_q[0] == fetch_parity_q)
                        && (written_word_q[0] == fetch_word_q);

  assign update_old = written_hit_q[0] ? written_data_q[0]
                    : written_hit_q[1] ? written_data_q[1] : update_data_q;

  always_comb begin
    update_new = update_old;
    if (update_high_q) begin
      update_new[WordBits-1:BinBits] = update_old[WordBits-1:BinBits] + update_bytes_q;
    end else begin
      update_new[BinBits-1:0] = update_old[BinBits-1:0] + update_bytes_q;
    end
  end

  assign update_write = update_valid_q && !aborting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
      fetch_parity_q <= 1'b0;
      fetch_word_q <= '0;
      fetch_high_q <= 1'b0;
      fetch_bytes_q <= '0;
      fetch_tail_q <= 1'b0;
      update_valid_q <= 1'b0;
      update_parity_q <= 1'b0;
      update_word_q <= '0;
      update_high_q <= 1'b0;
      update_bytes_q <= '0;
      update_tail_q <= 1'b0;
      update_data_q <= '0;
      written_hit_q <= '0;
      written_valid_q <= 1'b0;
      written_parity_q[0] <= 1'b0;
      written_parity_q[1] <= 1'b0;
      written_word_q[0] <= '0;
      written_word_q[1] <= '0;
      written_data_q[0] <= '0;
      written_data_q[1] <= '0;
    end else begin
      fetch_valid_q <= slope_valid && !abort_i && !aborting_q;
      if (slope_valid) begin
        fetch_parity_q <= slope_user.parity;
        fetch_word_q   <= slope_bin[BinWidth-1:1];
        fetch_high_q   <= slope_bin[0];
        fetch_bytes_q  <= slope_bytes;
        fetch_tail_q   <= slope_tail;
      end
      update_valid_q <= fetch_valid_q && !abort_i && !aborting_q;
      if (fetch_valid_q) begin
        update_parity_q <= fetch_parity_q;
        update_word_q   <= fetch_word_q;
        update_high_q   <= fetch_high_q;
        update_bytes_q  <= fetch_bytes_q;
        update_tail_q   <= fetch_tail_q;
        update_data_q   <= ram_rdata[fetch_parity_q];
        written_hit_q   <= written_hit;
      end
      written_valid_q <= update_write;
      written_parity_q[1] <= written_parity_q[0];
      written_word_q[1] <= written_word_q[0];
      written_data_q[1] <= written_data_q[0];
      if (update_write) begin
        written_parity_q[0] <= update_parity_q;
        written_word_q[0]   <= update_word_q;
        written_data_q[0]   <= update_new;
      end
    end
  end

  assign pipe_idle = !front_valid_q && !slope_busy && !fetch_valid_q && !update_valid_q;

  // stripe bookkeeping per parity
  logic [CountWidth-1:0] count_q[2];
  logic [1:0] open_q;
  tag_t tag_q[2];
  logic [1:0] pending_q;
  logic [1:0] record_end;
  logic [1:0] record_start;
  logic [1:0] stripe_done;
  logic [1:0] scan_wanted;

  always_comb begin
    record_end = '0;
    record_start = '0;
    record_end[update_parity_q] = update_write && update_tail_q;
    record_start[front_parity_q] = front_valid_q && front_first_q && !aborting_q;
    for (int unsigned parity = 0; parity < 2; parity++) begin
      stripe_done[parity] = record_end[parity]
                          && (count_q[parity] + 1'b1 == records_i[tag_q[parity]].bands);
    end
  end

  // scanner
  typedef enum logic [1:0] {
    ScanIdle,
    ScanRead,
    ScanDrain
  } scan_state_e;

  scan_state_e scan_state_q;
  logic scan_parity_q;
  logic [WordAddrWidth-1:0] scan_word_q;
  logic scan_start;
  logic scan_pick;
  logic scan_over_q;
  stripe_rec_t scan_record;
  logic [SumWidth-1:0] header_bytes;

  // a stripe's scan can start in the clock its last segment is written
  assign scan_wanted = pending_q | stripe_done;
  assign scan_pick   = scan_wanted[0] ? 1'b0 : 1'b1;
  assign scan_start  = (scan_state_q == ScanIdle) && (scan_wanted != '0) && !aborting_q && !abort_i;
  logic [TagWidth-1:0] scan_tag_q;

  assign scan_record  = records_i[scan_tag_q];
  assign header_bytes = (SumWidth'(scan_record.bands) << 5) + (SumWidth'(scan_record.bands) << 4);

  // scan pipeline: read, pair sum, running sums, compare
  logic read_valid_q;
  logic read_last_q;
  logic [WordAddrWidth-1:0] read_word_q;
  logic pair_valid_q;
  logic pair_last_q;
  logic [WordAddrWidth-1:0] pair_word_q;
  logic [BinBits:0] pair_sum_q;
  logic [BinBits-1:0] pair_high_q;
  logic sums_valid_q;
  logic sums_last_q;
  logic [WordAddrWidth-1:0] sums_word_q;
  logic signed [RemainWidth-1:0] remain_before_q;
  logic signed [RemainWidth-1:0] remain_high_q;
  logic signed [RemainWidth-1:0] remain_low_q;
  logic signed [RemainWidth-1:0] remain_q;
  logic found_q;
  logic [BinWidth-1:0] threshold_q;
  logic signed [RemainWidth-1:0] chosen_q;
  logic scan_read;
  logic scan_read_parity;
  logic [WordAddrWidth-1:0] scan_read_word;
  logic data_valid_q;
  logic data_last_q;
  logic [WordAddrWidth-1:0] data_word_q;
  logic [WordBits-1:0] scan_data_q;

  // the first word is read in the clock the scan starts
  assign scan_read = scan_start || (scan_state_q == ScanRead);
  assign scan_read_parity = scan_start ? scan_pick : scan_parity_q;
  assign scan_read_word = scan_start ? LastWord : scan_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_state_q <= ScanIdle;
      scan_parity_q <= 1'b0;
      scan_tag_q <= '0;
      scan_word_q <= '0;
      scan_over_q <= 1'b0;
      read_valid_q <= 1'b0;
      read_last_q <= 1'b0;
      read_word_q <= '0;
      data_valid_q <= 1'b0;
      data_last_q <= 1'b0;
      data_word_q <= '0;
      scan_data_q <= '0;
      pair_valid_q <= 1'b0;
      pair_last_q <= 1'b0;
      pair_word_q <= '0;
      pair_sum_q <= '0;
      pair_high_q <= '0;
      sums_valid_q <= 1'b0;
      sums_last_q <= 1'b0;
      sums_word_q <= '0;
      remain_before_q <= '0;
      remain_high_q <= '0;
      remain_low_q <= '0;
      remain_q <= '0;
    end else if (abort_i || aborting_q) begin
      scan_state_q <= ScanIdle;
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
      pair_valid_q <= 1'b0;
      sums_valid_q <= 1'b0;
    end else begin
      case (scan_state_q)
        ScanIdle: begin
          if (scan_start) begin
            scan_parity_q <= scan_pick;
            scan_tag_q <= tag_q[scan_pick];
            scan_word_q <= LastWord - 1'b1;
            scan_state_q <= ScanRead;
          end
        end
        ScanRead: begin
          // the payload budget is first needed three clocks into the scan
          if (scan_word_q == LastWord - 1'b1) begin
            remain_q <= RemainWidth'(scan_record.budget) - RemainWidth'(header_bytes);
            scan_over_q <= header_bytes > SumWidth'(scan_record.budget);
          end
          scan_word_q <= scan_word_q - 1'b1;
          if (scan_word_q == '0) begin
            scan_state_q <= ScanDrain;
          end
        end
        ScanDrain: begin
          if (!read_valid_q && !data_valid_q && !pair_valid_q && !sums_valid_q) begin
            scan_state_q <= ScanIdle;
          end
        end
        default: scan_state_q <= ScanIdle;
      endcase

      read_valid_q <= scan_read;
      read_last_q  <= scan_read && (scan_read_word == '0);
      read_word_q  <= scan_read_word;

      data_valid_q <= read_valid_q;
      data_last_q  <= read_last_q;
      data_word_q  <= read_word_q;
      if (read_valid_q) begin
        scan_data_q <= ram_rdata[scan_parity_q];
      end

      pair_valid_q <= data_valid_q;
      pair_last_q <= data_last_q;
      pair_word_q <= data_word_q;
      pair_sum_q <= (BinBits + 1)'(scan_data_q[WordBits-1:BinBits])
                  + (BinBits + 1)'(scan_data_q[BinBits-1:0]);
      pair_high_q <= scan_data_q[WordBits-1:BinBits];

      sums_valid_q <= pair_valid_q;
      sums_last_q <= pair_last_q;
      sums_word_q <= pair_word_q;
      if (pair_valid_q) begin
        remain_before_q <= remain_q;
        remain_high_q <= remain_q - RemainWidth'(pair_high_q);
        remain_low_q <= remain_q - RemainWidth'(pair_sum_q);
        remain_q <= remain_q - RemainWidth'(pair_sum_q);
      end
    end
  end

  // first bin that no longer fits, counted from the steepest, seen as a negative remainder
  logic high_over;
  logic low_over;
  logic scan_done;
  logic [BinWidth-1:0] final_threshold;
  logic signed [RemainWidth-1:0] final_remain;

  assign high_over = remain_high_q < 0;
  assign low_over  = remain_low_q < 0;
  assign scan_done = sums_valid_q && sums_last_q && !abort_i && !aborting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      found_q <= 1'b0;
      threshold_q <= '0;
      chosen_q <= '0;
    end else if (scan_start) begin
      found_q <= 1'b0;
      threshold_q <= '0;
      chosen_q <= '0;
    end else if (sums_valid_q && !found_q) begin
      if (high_over) begin
        found_q <= 1'b1;
        threshold_q <= {sums_word_q, 1'b0} + BinWidth'(2);
        chosen_q <= remain_before_q;
      end else if (low_over) begin
        found_q <= 1'b1;
        threshold_q <= {sums_word_q, 1'b1};
        chosen_q <= remain_high_q;
      end
    end
  end

  // the last word decides in the clock it is compared
  always_comb begin
    final_threshold = threshold_q;
    final_remain = chosen_q;
    if (!found_q) begin
      if (high_over) begin
        final_threshold = {sums_word_q, 1'b0} + BinWidth'(2);
        final_remain = remain_before_q;
      end else if (low_over) begin
        final_threshold = {sums_word_q, 1'b1};
        final_remain = remain_high_q;
      end else begin
        final_threshold = '0;
        final_remain = remain_low_q;
      end
    end
  end

  // results, one per parity
  logic [1:0] result_valid_q;
  result_t result_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= '0;
      result_q[0] <= '0;
      result_q[1] <= '0;
      count_q[0] <= '0;
      count_q[1] <= '0;
      open_q <= '0;
      tag_q[0] <= '0;
      tag_q[1] <= '0;
      pending_q <= '0;
    end else if (abort_i || aborting_q) begin
      result_valid_q <= '0;
      count_q[0] <= '0;
      count_q[1] <= '0;
      open_q <= '0;
      pending_q <= '0;
    end else begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        if (record_start[parity] && !open_q[parity]) begin
          open_q[parity] <= 1'b1;
          tag_q[parity]  <= front_tag_q;
        end
        if (record_end[parity]) begin
          count_q[parity] <= count_q[parity] + 1'b1;
        end
        if (stripe_done[parity]) begin
          pending_q[parity] <= 1'b1;
        end
        if (result_release_i[parity]) begin
          result_valid_q[parity] <= 1'b0;
        end
      end
      if (scan_start) begin
        pending_q[scan_pick] <= 1'b0;
      end
      if (scan_done) begin
        result_valid_q[scan_parity_q] <= 1'b1;
        result_q[scan_parity_q] <= '{
            threshold: final_threshold,
            leftover: scan_over_q ? '0 : LengthWidth'(final_remain),
            over_budget: scan_over_q
        };
        count_q[scan_parity_q] <= '0;
        open_q[scan_parity_q] <= 1'b0;
      end
    end
  end

  // ram ports
  always_comb begin
    for (int unsigned parity = 0; parity < 2; parity++) begin
      ram_rd_req[parity]  = 1'b0;
      ram_rd_addr[parity] = '0;
      ram_wr_req[parity]  = 1'b0;
      ram_wr_addr[parity] = '0;
      ram_wdata[parity]   = '0;
      if (clearing_q) begin
        ram_wr_req[parity]  = 1'b1;
        ram_wr_addr[parity] = clear_word_q;
      end else if (scan_read && scan_read_parity == 1'(parity)) begin
        ram_rd_req[parity]  = 1'b1;
        ram_rd_addr[parity] = scan_read_word;
      end else if (slope_valid && slope_user.parity == 1'(parity)) begin
        ram_rd_req[parity]  = 1'b1;
        ram_rd_addr[parity] = slope_bin[BinWidth-1:1];
      end
      if (read_valid_q && scan_parity_q == 1'(parity)) begin
        ram_wr_req[parity]  = 1'b1;
        ram_wr_addr[parity] = read_word_q;
      end else if (update_write && update_parity_q == 1'(parity)) begin
        ram_wr_req[parity]  = 1'b1;
        ram_wr_addr[parity] = update_word_q;
        ram_wdata[parity]   = update_new;
      end
    end
  end

  for (genvar parity = 0; parity < 2; parity++) begin : gen_result
    assign result_valid_o[parity] = result_valid_q[parity];
    assign result_o[parity] = result_q[parity];
  end

  // Memory errors, one event per histogram. A parity's tag holds from its stripe's first segment
  // to the end of its scan, which covers every read and the two clocks of the ram's check, so the
  // event takes the tag of the stripe whose threshold the word feeds.
  ecc_event_t [1:0] ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        ecc_q[parity] <= '{
            single: ram_ecc_single[parity],
            double: ram_ecc_double[parity],
            has_tag: ram_ecc_double[parity] && open_q[parity] && !aborting_q && !abort_i,
            tag: tag_q[parity]
        };
      end
    end
  end

  assign ecc_o = ecc_q;

  // The clearing after reset or abort does not count, because it ends long before a lane can
  // deliver a record, and the engine reports idle from reset on.
  assign idle_o = !aborting_q && queues_empty && front_idle && pipe_idle
                && (scan_state_q == ScanIdle) && (pending_q == '0)
                && (open_q == '0) && (result_valid_q == '0);

  logic unused_signals;
  assign unused_signals = ^{slope_length, beat_record, scan_record, final_remain[RemainWidth-1:LengthWidth]};

`ifndef SYNTHESIS
  assert_record_starts_with_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && !lock_q |-> beat.header)
  else $error("hull record did not start with its header beat");

  // the header's priority holds for every point of its record
  assert_weight_per_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take && lock_q && !beat.header |-> beat.weight == weight_q)
  else $error("hull point with a priority other than its header's");

  assert_one_stripe_per_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || aborting_q)
    front_valid_q && front_first_q && open_q[front_parity_q]
        |-> front_tag_q == tag_q[front_parity_q])
  else $error("two stripes of one parity in the histogram");

  assert_no_update_while_scanning :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_state_q != ScanIdle && slope_valid |-> slope_user.parity != scan_parity_q)
  else $error("segment added to the histogram being scanned");

  assert_result_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scan_done |-> !result_valid_q[scan_parity_q])
  else $error("result overwritten before it was released");

  assert_points_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_valid_q && !front_tail_q && !front_first_q
        |-> front_length_q > u_slope.prev_length_q
        && front_distortion_q > u_slope.prev_distortion_q)
  else $error("hull points do not rise");

  assert_read_in_open_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || aborting_q)
    (ram_rd_req & ~open_q) == '0)
  else $error("histogram read outside an open stripe");
`endif

endmodule
