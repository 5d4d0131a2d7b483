module lmj_pkt_reader #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter int unsigned ReadDepth = 64,
    localparam int unsigned Lanes = Cfg.num_lanes,
    localparam int unsigned Slots = Cfg.record_slots
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic                                                        flush_i,
    input  logic                                                        stop_i,
    input  logic                                                        discard_i,
    input  lmj_pkg::stripe_rec_t      [                      Slots-1:0] records_i,
    input  logic                                                        order_valid_i,
    output logic                                                        order_ready_o,
    input  lmj_pkg::tag_t                                               order_tag_i,
    input  logic                      [                      Lanes-1:0] done_valid_i,
    output logic                      [                      Lanes-1:0] done_ready_o,
    input  lmj_pkg::cube_done_t       [                      Lanes-1:0] done_i,
    input  logic                      [       lmj_pkg::LengthWidth-1:0] dring_size_i,
    input  logic                      [       lmj_pkg::LengthWidth-1:0] dring_rd_i,
    input  logic                      [       lmj_pkg::LengthWidth-1:0] dring_wr_i,
    input  logic                      [       lmj_pkg::LengthWidth-1:0] desc_count_i,
    input  logic                      [lmj_pkt_pkg::DescIndexWidth-1:0] desc_cons_i,
    input  logic                      [lmj_pkt_pkg::DescIndexWidth-1:0] desc_prod_i,
    input  logic                      [                            1:0] alloc_valid_i,
    input  lmj_pkg::alloc_result_t    [                            1:0] alloc_i,
    output logic                      [                            1:0] alloc_release_o,
    output logic                                                        ar_valid_o,
    input  logic                                                        ar_ready_i,
    output lmj_pkg::axi_ax_t                                            ar_o,
    input  logic                                                        r_valid_i,
    input  lmj_pkt_pkg::read_beat_t                                     r_beat_i,
    output logic                                                        record_route_o,
    input  logic                                                        read_pop_i,
    output logic                                                        info_valid_o,
    input  logic                                                        info_ready_i,
    output lmj_pkt_pkg::packet_info_t                                   info_o,
    output logic                                                        desc_valid_o,
    input  logic                                                        desc_ready_i,
    output lmj_pkt_pkg::packet_desc_t                                   desc_o,
    output lmj_pkg::weight_query_t                                      weight_query_o,
    input  lmj_pkg::weight_t                                            weight_i,
    output logic                                                        reads_idle_o,
    output logic                                                        idle_o,
    output lmj_pkg::ecc_event_t                                         ecc_o
);

  import lmj_pkg::*;
  import lmj_pkt_pkg::*;

  localparam int unsigned CreditWidth = $clog2(ReadDepth + 1);
  localparam int unsigned OrderCountWidth = $clog2(Slots + 1);
  localparam int unsigned SettleClocks = 3;
  localparam int unsigned SettleWidth = 2;
  localparam int unsigned AreaShift = 8;
  localparam logic [LengthWidth-1:0] HullOffset = HullBytes;
  localparam logic [LengthWidth-1:0] OverheadBytes = PacketOverheadBytes;
  localparam logic [CreditWidth-1:0] CreditLimit = CreditWidth'(ReadDepth);
  localparam int unsigned PointCountWidth = 8;
  localparam logic [PointCountWidth-1:0] PointLimit = PointCountWidth'(Cfg.max_hull_points);
  localparam logic [LengthWidth-1:0] PadMask = ~LengthWidth'(15);

  typedef enum logic [4:0] {
    StateIdle,
    StateResult,
    StateReport,
    StateReportLoad,
    StateRecord,
    StateRecordHeader,
    StateRecordPoints,
    StateCut,
    StateGrantPad,
    StateGrantQuota,
    StateGrantPick,
    StateLength,
    StateWords,
    StateSize,
    StateSpace,
    StateHull,
    StatePayload,
    StateNext,
    StateBound
  } state_e;

  // stripe order from control
  logic order_valid;
  logic order_pop;
  tag_t order_tag;
  logic [OrderCountWidth-1:0] order_count;

  lmj_fifo #(
      .T    (tag_t),
      .Depth(Slots)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (order_valid_i),
      .in_ready_o (order_ready_o),
      .in_data_i  (order_tag_i),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop || flush_i),
      .out_data_o (order_tag),
      .count_o    (order_count)
  );

  // state
  state_e state_q;
  tag_t stripe_tag_q;
  logic [CubeWidth-1:0] cube_q;
  logic [AxiAddrWidth-1:0] slot_addr_q;
  logic [AxiAddrWidth-1:0] read_addr_q;
  word_count_t words_left_q;
  cube_done_t report_q;
  stripe_rec_t record_q;
  logic [LengthWidth-1:0] payload_q;
  logic bounded_q;
  word_count_t payload_words_q;
  logic [LengthWidth-1:0] packet_bytes_q;
  logic [LengthWidth-1:0] alloc_wr_q;
  logic [DescIndexWidth-1:0] desc_alloc_q;
  logic [SettleWidth-1:0] settle_q;
  logic [CreditWidth-1:0] credits_q;
  logic [CreditWidth-1:0] outstanding_q;
  logic ar_valid_q;
  axi_ax_t ar_q;

  stripe_rec_t stripe_record;
  assign stripe_record = records_i[stripe_tag_q];

  // Priority of the cube. The query comes from the tag and cube registers, and the report wait
  // lasts at least one clock after either changes, so the answer at the report load is this
  // cube's.
  weight_t weight_q;

  assign weight_query_o = '{tag: stripe_tag_q, cube: cube_q};

  // allocator result of the stripe, fixed rate only
  logic fixed_rate;
  logic parity_q;
  logic [BinWidth-1:0] threshold_q;
  logic [LengthWidth-1:0] leftover_q;
  logic over_budget_q;

  assign fixed_rate = (stripe_record.mode == ModeFixedRate);

  // cut of the cube from its hull record
  logic [PointCountWidth-1:0] issue_left_q;
  logic [PointCountWidth-1:0] receive_left_q;
  logic first_point_q;
  logic tail_q;
  logic [LengthWidth-1:0] hull_stream_q;
  logic [LengthWidth-1:0] base_q;
  logic [LengthWidth-1:0] extent_q;
  logic [LengthWidth-1:0] base_padded_q;
  logic [LengthWidth-1:0] extent_padded_q;
  logic [LengthWidth-1:0] quota_q;
  logic [LengthWidth-1:0] taken_padded_q;
  logic record_error_q;
  logic record_beat;
  logic [PointCountWidth-1:0] header_points;
  logic cut_valid;
  logic [BinWidth-1:0] cut_bin;
  logic [LengthWidth-1:0] cut_length;
  logic cut_tail;
  logic [LengthWidth-1:0] unused_cut_bytes;
  logic unused_cut_user;
  logic unused_cut_busy;

  assign record_route_o = (state_q == StateRecordHeader) || (state_q == StateRecordPoints);
  assign record_beat = record_route_o && r_valid_i;
  assign header_points = (r_beat_i.data[39:32] > PointLimit) ? PointLimit : r_beat_i.data[39:32];

  lmj_rate_alloc_slope u_cut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .in_valid_i     ((record_beat && state_q == StateRecordPoints) || tail_q),
      .in_first_i     (!tail_q && first_point_q),
      .in_tail_i      (tail_q),
      .in_length_i    (tail_q ? hull_stream_q : r_beat_i.data[31:0]),
      .in_distortion_i(tail_q ? '0 : r_beat_i.data[AxiDataWidth-1:64]),
      .in_weight_i    (weight_q),
      .in_user_i      (1'b0),
      .out_valid_o    (cut_valid),
      .out_bin_o      (cut_bin),
      .out_bytes_o    (unused_cut_bytes),
      .out_length_o   (cut_length),
      .out_tail_o     (cut_tail),
      .out_user_o     (unused_cut_user),
      .busy_o         (unused_cut_busy)
  );

  // lane reports by stripe parity and cube
  logic report_stored;
  logic report_take;
  cube_done_t report_stored_data;
  logic reports_empty;
  logic report_single;
  logic report_double;

  assign report_take = (state_q == StateReport) && report_stored && !discard_i && !flush_i;

  lmj_pkt_reports #(
      .Cfg(Cfg)
  ) u_reports (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .discard_i    (discard_i),
      .records_i    (records_i),
      .done_valid_i (done_valid_i),
      .done_ready_o (done_ready_o),
      .done_i       (done_i),
      .read_parity_i(parity_q),
      .read_cube_i  (cube_q),
      .stored_o     (report_stored),
      .read_i       (report_take),
      .report_o     (report_stored_data),
      .empty_o      (reports_empty),
      .ecc_single_o (report_single),
      .ecc_double_o (report_double)
  );

  // The record flag of an uncorrectable report arrives after record_q is taken, so the report's own
  // packet is flagged here. A report is read only in StateReport, and its event comes two clocks
  // later, before the packet starts.
  logic report_ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_ecc_q <= 1'b0;
    end else begin
      report_ecc_q <= report_double || (report_ecc_q && state_q != StateReportLoad);
    end
  end

  assign ecc_o = '{
          single: report_single,
          double: report_double,
          has_tag: report_double,
          tag: stripe_tag_q
      };

  // payload room of a slot behind its hull record
  logic [LengthWidth-1:0] payload_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_limit_q <= '0;
    end else begin
      payload_limit_q <= (stripe_record.layout.slot_bytes > HullOffset) ?
          stripe_record.layout.slot_bytes - HullOffset : '0;
    end
  end

  // ring space from registered differences
  logic [LengthWidth-1:0] ring_used_q;
  logic [LengthWidth:0] ring_free_q;
  logic [DescIndexWidth-1:0] desc_used_q;
  logic [LengthWidth:0] desc_free_q;
  logic space_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_used_q <= '0;
      ring_free_q <= '0;
      desc_used_q <= '0;
      desc_free_q <= '0;
    end else begin
      ring_used_q <= alloc_wr_q - dring_rd_i;
      ring_free_q <= {1'b0, dring_size_i} - {1'b0, ring_used_q};
      desc_used_q <= desc_alloc_q - desc_cons_i;
      desc_free_q <= {1'b0, desc_count_i} - (LengthWidth + 1)'(desc_used_q);
    end
  end

  assign space_ok = !ring_free_q[LengthWidth] && (ring_free_q[LengthWidth-1:0] >= packet_bytes_q)
                  && !desc_free_q[LengthWidth] && (desc_free_q[LengthWidth-1:0] != '0)
                  && (settle_q == SettleWidth'(SettleClocks - 1));

  // next read burst
  logic [BeatCountWidth-1:0] burst_beats;
  logic credit_ok;
  logic ar_load;
  logic ar_done;
  logic packet_start;
  logic last_cube;

  assign burst_beats = (words_left_q >= word_count_t'(MaxBurstBeats))
                     ? BeatCountWidth'(MaxBurstBeats) : BeatCountWidth'(words_left_q);
  assign ar_done = ar_valid_q && ar_ready_i;
  assign last_cube = (BandCountWidth'(cube_q) == stripe_record.bands - 1'b1);
  assign packet_start = (state_q == StateSpace) && space_ok && !stop_i && info_ready_i
                      && desc_ready_i;

  always_comb begin
    credit_ok = 1'b0;
    ar_load   = 1'b0;
    if (!ar_valid_q && !stop_i) begin
      if (state_q == StateRecord) begin
        ar_load = (outstanding_q == '0);
      end else if (state_q == StateRecordPoints) begin
        ar_load = (issue_left_q != '0);
      end else if (state_q == StateHull) begin
        credit_ok = (credits_q < CreditLimit);
        ar_load   = credit_ok;
      end else if (state_q == StatePayload && words_left_q != '0) begin
        credit_ok = ((CreditWidth + 1)'(credits_q) + (CreditWidth + 1)'(burst_beats))
                  <= (CreditWidth + 1)'(CreditLimit);
        ar_load = credit_ok;
      end
    end
  end

  logic stripe_start;
  logic [BeatCountWidth-1:0] point_beats;

  assign stripe_start = (state_q == StateIdle) && order_valid && !stop_i;
  assign order_pop = stripe_start;
  assign point_beats = (issue_left_q >= PointCountWidth'(MaxBurstBeats))
                     ? BeatCountWidth'(MaxBurstBeats) : BeatCountWidth'(issue_left_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      stripe_tag_q <= '0;
      cube_q <= '0;
      slot_addr_q <= '0;
      read_addr_q <= '0;
      words_left_q <= '0;
      report_q <= '0;
      record_q <= '0;
      payload_q <= '0;
      bounded_q <= 1'b0;
      payload_words_q <= '0;
      packet_bytes_q <= '0;
      settle_q <= '0;
      parity_q <= 1'b0;
      threshold_q <= '0;
      leftover_q <= '0;
      over_budget_q <= 1'b0;
      issue_left_q <= '0;
      receive_left_q <= '0;
      first_point_q <= 1'b0;
      tail_q <= 1'b0;
      hull_stream_q <= '0;
      base_q <= '0;
      extent_q <= '0;
      base_padded_q <= '0;
      extent_padded_q <= '0;
      quota_q <= '0;
      taken_padded_q <= '0;
      record_error_q <= 1'b0;
      weight_q <= '0;
    end else if (flush_i) begin
      state_q <= StateIdle;
      words_left_q <= '0;
      settle_q <= '0;
      tail_q <= 1'b0;
    end else begin
      // A stripe flag set after the report load, while a hull record is read or the rings are
      // full, must still reach this packet. Record flags are only ever set, and the copy is
      // taken whole at the next report load, so other states may gather flags freely.
      if (state_q != StateReportLoad) begin
        record_q.flags <= record_q.flags | stripe_record.flags;
      end

      case (state_q)
        StateIdle: begin
          if (stripe_start) begin
            stripe_tag_q <= order_tag;
            cube_q <= '0;
            parity_q <= records_i[order_tag].stream_area;
            slot_addr_q <= records_i[order_tag].layout.stream_base
                         + (records_i[order_tag].stream_area
                            ? (records_i[order_tag].layout.slot_bytes << AreaShift) : '0);
            state_q <= (records_i[order_tag].mode == ModeFixedRate) ? StateResult : StateReport;
          end
        end

        StateResult: begin
          if (alloc_valid_i[parity_q]) begin
            threshold_q <= alloc_i[parity_q].threshold;
            leftover_q <= alloc_i[parity_q].leftover;
            over_budget_q <= alloc_i[parity_q].over_budget;
            state_q <= StateReport;
          end
        end

        StateReport: begin
          if (report_take) begin
            state_q <= StateReportLoad;
          end
        end

        StateReportLoad: begin
          if (!discard_i) begin
            report_q <= report_stored_data;
            record_q <= stripe_record;
            weight_q <= weight_i;
            base_q <= '0;
            extent_q <= '0;
            record_error_q <= 1'b0;
            bounded_q <= 1'b0;
            state_q <= fixed_rate ? StateRecord : StateLength;
          end
        end

        StateRecord: begin
          if (ar_load) begin
            state_q <= StateRecordHeader;
          end
        end

        StateRecordHeader: begin
          if (record_beat) begin
            hull_stream_q <= r_beat_i.data[95:64];
            issue_left_q <= header_points;
            receive_left_q <= header_points;
            first_point_q <= 1'b1;
            record_error_q <= r_beat_i.error;
            read_addr_q <= slot_addr_q + AxiAddrWidth'(WordBytes);
            state_q <= StateRecordPoints;
          end
        end

        StateRecordPoints: begin
          if (ar_load) begin
            issue_left_q <= issue_left_q - PointCountWidth'(point_beats);
            read_addr_q  <= read_addr_q + (AxiAddrWidth'(point_beats) << WordShift);
          end
          if (record_beat) begin
            receive_left_q <= receive_left_q - 1'b1;
            first_point_q  <= 1'b0;
            record_error_q <= record_error_q || r_beat_i.error;
          end
          if (receive_left_q == '0 || (record_beat && receive_left_q == PointCountWidth'(1))) begin
            tail_q  <= 1'b1;
            state_q <= StateCut;
          end
        end

        StateCut: begin
          tail_q <= 1'b0;
          if (cut_valid && cut_tail) begin
            state_q <= StateGrantPad;
          end
        end

        StateGrantPad: begin
          base_padded_q <= (base_q + LengthWidth'(15)) & PadMask;
          extent_padded_q <= (extent_q + LengthWidth'(15)) & PadMask;
          state_q <= StateGrantQuota;
        end

        StateGrantQuota: begin
          quota_q <= base_padded_q + (leftover_q & PadMask);
          state_q <= StateGrantPick;
        end

        StateGrantPick: begin
          payload_q <= (extent_q <= quota_q) ? extent_q : quota_q;
          taken_padded_q <= (extent_q <= quota_q) ? extent_padded_q : quota_q;
          state_q <= StateBound;
        end

        StateLength: begin
          payload_q <= report_q.stream_bytes;
          state_q   <= StateBound;
        end

        // A length read from a corrupted report or hull record can pass the slot. The payload then
        // stops at the slot end and the packet carries the slot overflow flag.
        StateBound: begin
          if (payload_q > payload_limit_q) begin
            payload_q <= payload_limit_q;
            bounded_q <= 1'b1;
          end
          state_q <= StateWords;
        end

        StateWords: begin
          payload_words_q <= word_count_t'(payload_q[LengthWidth-1:WordShift])
                           + word_count_t'(payload_q[WordShift-1:0] != '0);
          if (record_q.mode == ModeFixedRate) begin
            leftover_q <= leftover_q + base_padded_q - taken_padded_q;
          end
          state_q <= StateSize;
        end

        StateSize: begin
          packet_bytes_q <= LengthWidth'(payload_words_q << WordShift) + OverheadBytes;
          settle_q <= '0;
          state_q <= StateSpace;
        end

        StateSpace: begin
          if (settle_q != SettleWidth'(SettleClocks - 1)) begin
            settle_q <= settle_q + 1'b1;
          end
          if (packet_start) begin
            words_left_q <= payload_words_q;
            read_addr_q <= slot_addr_q + HullOffset;
            state_q <= StateHull;
          end
        end

        StateHull: begin
          if (ar_load) begin
            state_q <= StatePayload;
          end
        end

        StatePayload: begin
          if (ar_load) begin
            words_left_q <= words_left_q - word_count_t'(burst_beats);
            read_addr_q  <= read_addr_q + (AxiAddrWidth'(burst_beats) << WordShift);
          end else if (words_left_q == '0) begin
            state_q <= StateNext;
          end
        end

        StateNext: begin
          cube_q <= cube_q + 1'b1;
          slot_addr_q <= slot_addr_q + stripe_record.layout.slot_bytes;
          state_q <= last_cube ? StateIdle : StateReport;
        end

        default: state_q <= StateIdle;
      endcase

      // segments leave the slope pipeline while later points are still read
      if (cut_valid) begin
        if (cut_bin >= threshold_q) begin
          base_q <= cut_length;
        end
        if ((BinWidth + 1)'(cut_bin) + 1'b1 >= (BinWidth + 1)'(threshold_q)) begin
          extent_q <= cut_length;
        end
      end
    end
  end

  // read address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q <= '0;
    end else begin
      if (ar_done) begin
        ar_valid_q <= 1'b0;
      end
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q.id <= '0;
        ar_q.addr <= (state_q == StateHull || state_q == StateRecord) ? slot_addr_q : read_addr_q;
        ar_q.len <= (state_q == StateHull || state_q == StateRecord) ? '0
                  : (state_q == StateRecordPoints) ? AxiLenWidth'(point_beats - 1'b1)
                  : AxiLenWidth'(burst_beats - 1'b1);
        ar_q.size <= AxiSize16;
        ar_q.burst <= AxiBurstIncr;
        ar_q.lock <= 1'b0;
        ar_q.cache <= '0;
        ar_q.prot <= '0;
        ar_q.qos <= '0;
      end
    end
  end

  // buffer credits and beats in flight
  logic [CreditWidth-1:0] load_beats;

  assign load_beats = (!ar_load || record_route_o || state_q == StateRecord) ? '0
                    : (state_q == StateHull) ? CreditWidth'(1) : CreditWidth'(burst_beats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= '0;
      outstanding_q <= '0;
    end else begin
      credits_q <= flush_i ? '0 : credits_q + load_beats - CreditWidth'(read_pop_i);
      outstanding_q <= outstanding_q + (ar_done ? CreditWidth'(ar_q.len) + 1'b1 : '0)
                     - CreditWidth'(r_valid_i);
    end
  end

  // ring allocation ahead of completion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_wr_q   <= '0;
      desc_alloc_q <= '0;
    end else if (flush_i) begin
      alloc_wr_q   <= dring_wr_i;
      desc_alloc_q <= desc_prod_i;
    end else if (packet_start) begin
      alloc_wr_q   <= alloc_wr_q + packet_bytes_q;
      desc_alloc_q <= desc_alloc_q + 1'b1;
    end
  end

  // packet for the assembler and the writer
  header_flags_t  header_flags;
  trailer_flags_t trailer_flags;

  always_comb begin
    header_flags = '0;
    header_flags.filled = record_q.flags.fill && record_q.fill_segments[cube_q[7:4]]
                        && record_q.fill_columns[cube_q[3:0]];
    header_flags.overlong = record_q.flags.overlong || record_q.flags.extra_bands;
    header_flags.saturated = record_q.flags.saturated;
    header_flags.slot_overflow = report_q.slot_overflow || record_q.flags.slot_overflow
                               || bounded_q;
    header_flags.over_budget = (record_q.mode == ModeFixedRate) && over_budget_q;
    trailer_flags = '0;
    trailer_flags.read_error = record_error_q;
    trailer_flags.ecc_error = record_q.flags.ecc_error || report_ecc_q || report_q.ecc_error;
    trailer_flags.cube_lpddr_error = record_q.flags.lpddr_error || report_q.lpddr_error;
  end

  assign info_valid_o = packet_start;
  assign info_o = '{
          tag: stripe_tag_q,
          job: record_q.job,
          stripe: record_q.stripe,
          cube: cube_q,
          mode: record_q.mode,
          filter: record_q.filter,
          top_planes: report_q.top_planes,
          weight: weight_q,
          bands: record_q.bands,
          payload_bytes: payload_q,
          stream_bytes: report_q.stream_bytes,
          payload_words: payload_words_q,
          header_flags: header_flags,
          trailer_flags: trailer_flags
      };

  assign desc_valid_o = packet_start;
  assign desc_o = '{
          tag: stripe_tag_q,
          job: record_q.job,
          stripe: record_q.stripe,
          cube: cube_q,
          stripe_end: last_cube,
          job_end: last_cube && record_q.last_stripe,
          truncated: payload_q < report_q.stream_bytes,
          overlong: header_flags.slot_overflow,
          start: alloc_wr_q,
          length: packet_bytes_q
      };

  assign ar_valid_o = ar_valid_q;
  assign ar_o = ar_q;
  assign reads_idle_o = !ar_valid_q && (outstanding_q == '0);

  assign idle_o = (state_q == StateIdle) && (order_count == '0) && reports_empty && reads_idle_o
                && (credits_q == '0);

  // release the result once the stripe's last cube is cut
  always_comb begin
    alloc_release_o = '0;
    alloc_release_o[parity_q] = (state_q == StateNext) && last_cube && (record_q.mode == ModeFixedRate)
                              && !flush_i;
  end

  logic unused_inputs;
  assign unused_inputs = ^{report_q, record_q, unused_cut_bytes, unused_cut_user, unused_cut_busy,
                           r_beat_i.data[63:40]};

`ifndef SYNTHESIS
  assert_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ))
  else $error("read address changed while waiting");

  assert_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= CreditLimit)
  else $error("read buffer promised past its depth");

  assert_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= CreditLimit)
  else $error("more read beats in flight than buffer credits");

  assert_ar_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_o |-> (32'(ar_o.addr[11:0]) + ((32'(ar_o.len) + 1) << WordShift)) <= PageBytes)
  else $error("read burst crosses 4 KB");

  assert_report_stripe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateReportLoad && !discard_i |-> report_stored_data.tag == stripe_tag_q)
  else $error("stored report belongs to another stripe");

  assert_payload_in_cut :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateWords && record_q.mode == ModeFixedRate
        |-> (payload_q >= base_q || bounded_q) && payload_q <= extent_q)
  else $error("payload outside the cube's base and extent");

  assert_payload_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateWords |-> payload_q <= payload_limit_q)
  else $error("payload longer than the slot holds");

  assert_grant_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateWords && record_q.mode == ModeFixedRate
        |-> taken_padded_q - base_padded_q <= leftover_q)
  else $error("grant larger than the leftover");

  assert_record_beats_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateRecordPoints && receive_left_q == '0 |-> issue_left_q == '0)
  else $error("point read issued past the record");

  assert_weight_query_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == StateReportLoad |-> $stable(weight_query_o))
  else $error("priority taken in the clock its query changed");

  assert_no_read_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |-> !ar_load)
  else $error("read issued while stopped");
`endif

endmodule
