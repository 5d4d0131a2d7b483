module lmj_packetizer #(
    parameter lmj_pkg::cfg_t Cfg = lmj_pkg::DefaultCfg,
    parameter type axi_req_t = lmj_pkg::axi_req_t,
    parameter type axi_rsp_t = lmj_pkg::axi_rsp_t,
    localparam int unsigned Lanes = Cfg.num_lanes,
    localparam int unsigned Slots = Cfg.record_slots
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               abort_i,
    input  logic                                               draining_i,
    input  lmj_pkg::stripe_rec_t   [                Slots-1:0] records_i,
    input  logic                                               order_valid_i,
    output logic                                               order_ready_o,
    input  lmj_pkg::tag_t                                      order_tag_i,
    input  logic                   [                Lanes-1:0] done_valid_i,
    output logic                   [                Lanes-1:0] done_ready_o,
    input  lmj_pkg::cube_done_t    [                Lanes-1:0] done_i,
    input  logic                   [lmj_pkg::AxiAddrWidth-1:0] dring_base_i,
    input  logic                   [ lmj_pkg::LengthWidth-1:0] dring_size_i,
    input  logic                   [ lmj_pkg::LengthWidth-1:0] dring_rd_i,
    input  logic                   [lmj_pkg::AxiAddrWidth-1:0] desc_base_i,
    input  logic                   [ lmj_pkg::LengthWidth-1:0] desc_count_i,
    input  logic                   [                     15:0] desc_cons_i,
    input  logic                   [                      1:0] alloc_valid_i,
    input  lmj_pkg::alloc_result_t [                      1:0] alloc_i,
    output logic                   [                      1:0] alloc_release_o,
    output logic                   [ lmj_pkg::LengthWidth-1:0] dring_wr_o,
    output logic                   [                     15:0] desc_prod_o,
    output axi_req_t                                           lpddr_req_o,
    input  axi_rsp_t                                           lpddr_rsp_i,
    output axi_req_t                                           mass_req_o,
    input  axi_rsp_t                                           mass_rsp_i,
    output logic                                               publish_o,
    output lmj_pkg::tag_t                                      publish_tag_o,
    output logic                                               publish_stripe_end_o,
    output logic                                               publish_job_end_o,
    output logic                                               publish_truncated_o,
    output logic                                               publish_overlong_o,
    output logic                                               packet_error_o,
    output lmj_pkg::tag_t                                      packet_error_tag_o,
    output logic                                               desc_error_o,
    output lmj_pkg::tag_t                                      desc_error_tag_o,
    output lmj_pkg::tag_event_t                                read_error_o,
    output lmj_pkg::weight_query_t                             weight_query_o,
    input  lmj_pkg::weight_t                                   weight_i,
    output logic                                               idle_o,
    output lmj_pkg::ecc_event_t                                ecc_o
);

  import lmj_pkg::*;
  import lmj_pkt_pkg::*;

  localparam int unsigned ReadDepth = 64;
  localparam int unsigned WordDepth = 64;
  localparam int unsigned ReadFillWidth = $clog2(ReadDepth + 1);
  localparam int unsigned BufferCountWidth = $clog2(WordDepth + 1);

  // abort drains the buses, then clears every queue at once
  // every queue also pops while it is flushed, so a stalled head is released, not rewritten
  logic aborting_q;
  logic flush_q;
  logic reads_idle;
  logic writes_idle;
  logic halted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= aborting_q && !abort_i && reads_idle && writes_idle && !flush_q;
      if (abort_i) begin
        aborting_q <= 1'b1;
      end else if (flush_q) begin
        aborting_q <= 1'b0;
      end
    end
  end

  // reader
  logic info_valid;
  logic info_ready;
  packet_info_t info;
  logic desc_valid;
  logic desc_ready;
  packet_desc_t desc;
  logic read_pop;
  logic reader_idle;
  axi_ax_t ar;
  logic ar_valid;
  logic record_route;
  read_beat_t read_in;
  ecc_event_t report_ecc;

  lmj_pkt_reader #(
      .Cfg      (Cfg),
      .ReadDepth(ReadDepth)
  ) u_reader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_q),
      .stop_i         (aborting_q || abort_i || halted),
      .discard_i      (aborting_q || draining_i),
      .records_i      (records_i),
      .order_valid_i  (order_valid_i),
      .order_ready_o  (order_ready_o),
      .order_tag_i    (order_tag_i),
      .done_valid_i   (done_valid_i),
      .done_ready_o   (done_ready_o),
      .done_i         (done_i),
      .dring_size_i   (dring_size_i),
      .dring_rd_i     (dring_rd_i),
      .dring_wr_i     (dring_wr_o),
      .desc_count_i   (desc_count_i),
      .desc_cons_i    (desc_cons_i),
      .desc_prod_i    (desc_prod_o),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_i        (alloc_i),
      .alloc_release_o(alloc_release_o),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (lpddr_rsp_i.ar_ready),
      .ar_o           (ar),
      .r_valid_i      (lpddr_rsp_i.r_valid),
      .r_beat_i       (read_in),
      .record_route_o (record_route),
      .read_pop_i     (read_pop),
      .info_valid_o   (info_valid),
      .info_ready_i   (info_ready),
      .info_o         (info),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .weight_query_o (weight_query_o),
      .weight_i       (weight_i),
      .reads_idle_o   (reads_idle),
      .idle_o         (reader_idle),
      .ecc_o          (report_ecc)
  );

  always_comb begin
    lpddr_req_o = '0;
    lpddr_req_o.ar = ar;
    lpddr_req_o.ar_valid = ar_valid;
    lpddr_req_o.r_ready = 1'b1;
    lpddr_req_o.b_ready = 1'b1;
  end

  // read data, room reserved before each read, hull records to the reader
  read_beat_t read_head;
  logic read_valid;
  logic read_space;
  logic [ReadFillWidth-1:0] read_count;
  logic read_ecc_error;
  logic read_ecc_first;
  logic read_ecc_dropped;
  logic read_ecc_single;
  logic read_ecc_double;

  assign read_in = '{data: lpddr_rsp_i.r.data, error: lpddr_rsp_i.r.resp[1]};

  lmj_fifo_sram #(
      .T    (read_beat_t),
      .Depth(ReadDepth)
  ) u_read_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_q),
      .in_valid_i       (lpddr_rsp_i.r_valid && !record_route),
      .in_ready_o       (read_space),
      .in_data_i        (read_in),
      .out_valid_o      (read_valid),
      .out_ready_i      (read_pop || flush_q),
      .out_data_o       (read_head),
      .count_o          (read_count),
      .out_error_o      (read_ecc_error),
      .out_error_first_o(read_ecc_first),
      .error_dropped_o  (read_ecc_dropped),
      .ecc_single_o     (read_ecc_single),
      .ecc_double_o     (read_ecc_double)
  );

  // assembler
  logic word_valid;
  logic word_space;
  word_t word;
  logic trailer_valid;
  logic trailer_ready;
  trailer_info_t trailer;
  tag_t assembler_tag;
  logic assembler_idle;
  logic read_ready;

  assign read_pop = read_valid && read_ready;

  // lpddr read errors of a packet, named at its trailer
  tag_event_t read_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_q <= '0;
    end else begin
      read_error_q <= '{valid: trailer_valid && trailer.flags.read_error, tag: assembler_tag};
    end
  end

  assign read_error_o = read_error_q;

  lmj_pkt_assembler #(
      .Cfg(Cfg)
  ) u_assembler (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_q),
      .info_valid_i    (info_valid),
      .info_ready_o    (info_ready),
      .info_i          (info),
      .read_valid_i    (read_valid),
      .read_ready_o    (read_ready),
      .read_i          (read_head),
      .read_ecc_error_i(read_ecc_error),
      .word_valid_o    (word_valid),
      .word_ready_i    (word_space && trailer_ready),
      .word_o          (word),
      .trailer_valid_o (trailer_valid),
      .trailer_o       (trailer),
      .tag_o           (assembler_tag),
      .idle_o          (assembler_idle)
  );

  // packet words, a whole burst present before its address
  logic word_push;
  logic buffer_valid;
  logic buffer_pop;
  word_t buffer_head;
  logic [BufferCountWidth-1:0] word_count;
  logic word_ecc_error;
  logic word_ecc_first;
  logic word_ecc_dropped;
  logic word_ecc_single;
  logic word_ecc_double;

  assign word_push = word_valid && word_space && trailer_ready;

  lmj_fifo_sram #(
      .T    (word_t),
      .Depth(WordDepth)
  ) u_word_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_q),
      .in_valid_i       (word_push),
      .in_ready_o       (word_space),
      .in_data_i        (word),
      .out_valid_o      (buffer_valid),
      .out_ready_i      (buffer_pop || flush_q),
      .out_data_o       (buffer_head),
      .count_o          (word_count),
      .out_error_o      (word_ecc_error),
      .out_error_first_o(word_ecc_first),
      .error_dropped_o  (word_ecc_dropped),
      .ecc_single_o     (word_ecc_single),
      .ecc_double_o     (word_ecc_double)
  );

  // writer
  logic writer_idle;
  logic writer_ecc_double;
  tag_t writer_ecc_tag;

  lmj_pkt_writer #(
      .WordDepth(WordDepth)
  ) u_writer (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (flush_q),
      .stop_i              (aborting_q || abort_i),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .word_push_i         (word_push),
      .word_valid_i        (buffer_valid),
      .word_ready_o        (buffer_pop),
      .word_i              (buffer_head),
      .word_ecc_error_i    (word_ecc_error),
      .word_ecc_first_i    (word_ecc_first),
      .trailer_valid_i     (trailer_valid),
      .trailer_ready_o     (trailer_ready),
      .trailer_i           (trailer),
      .dring_base_i        (dring_base_i),
      .dring_size_i        (dring_size_i),
      .desc_base_i         (desc_base_i),
      .desc_count_i        (desc_count_i),
      .mass_req_o          (mass_req_o),
      .mass_rsp_i          (mass_rsp_i),
      .dring_wr_o          (dring_wr_o),
      .desc_prod_o         (desc_prod_o),
      .publish_o           (publish_o),
      .publish_tag_o       (publish_tag_o),
      .publish_stripe_end_o(publish_stripe_end_o),
      .publish_job_end_o   (publish_job_end_o),
      .publish_truncated_o (publish_truncated_o),
      .publish_overlong_o  (publish_overlong_o),
      .packet_error_o      (packet_error_o),
      .packet_error_tag_o  (packet_error_tag_o),
      .desc_error_o        (desc_error_o),
      .desc_error_tag_o    (desc_error_tag_o),
      .ecc_double_o        (writer_ecc_double),
      .ecc_tag_o           (writer_ecc_tag),
      .halted_o            (halted),
      .writes_idle_o       (writes_idle),
      .idle_o              (writer_idle)
  );

  // Corrected words count at the ram read. An uncorrectable ram word counts when its older entry
  // leaves the buffer, so the event names the packet that takes it, or untagged when an abort
  // clears it first. Stripes named in one clock go to control one a clock.
  localparam int unsigned EccSources = 4;

  logic read_ecc_taken;
  ecc_event_t [EccSources-1:0] ecc_source;

  assign read_ecc_taken = read_pop && read_ecc_first && !flush_q;

  // A RAM word whose newer entry goes to a packet of another stripe is logged once more for that
  // stripe, a clock after the entry leaves. The event carries the tag without double, so it is
  // not counted.
  tag_t read_ecc_tag_q;
  tag_t word_ecc_tag_q;
  logic read_ecc_second;
  logic word_ecc_second;
  logic second_stripe_q;
  tag_t second_stripe_tag_q;

  assign read_ecc_second = read_pop && read_ecc_error && !read_ecc_first && !flush_q
                         && (assembler_tag != read_ecc_tag_q);
  assign word_ecc_second = buffer_pop && word_ecc_error && !word_ecc_first
                         && (writer_ecc_tag != word_ecc_tag_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ecc_tag_q <= '0;
      word_ecc_tag_q <= '0;
      second_stripe_q <= 1'b0;
      second_stripe_tag_q <= '0;
    end else begin
      if (read_ecc_taken) begin
        read_ecc_tag_q <= assembler_tag;
      end
      if (writer_ecc_double) begin
        word_ecc_tag_q <= writer_ecc_tag;
      end
      second_stripe_q <= read_ecc_second || word_ecc_second;
      second_stripe_tag_q <= read_ecc_second ? assembler_tag : writer_ecc_tag;
    end
  end

  // the report store, the buffers' older entries, their untagged drops and second stripes
  assign ecc_source[0] = report_ecc;
  assign ecc_source[1] = '{
          single: read_ecc_single,
          double: read_ecc_taken || read_ecc_dropped,
          has_tag: read_ecc_taken,
          tag: assembler_tag
      };
  assign ecc_source[2] = '{
          single: word_ecc_single,
          double: writer_ecc_double || word_ecc_dropped,
          has_tag: writer_ecc_double,
          tag: writer_ecc_tag
      };
  assign ecc_source[3] = '{
          single: 1'b0,
          double: 1'b0,
          has_tag: second_stripe_q,
          tag: second_stripe_tag_q
      };

  lmj_ecc_merge #(
      .Count(EccSources)
  ) u_ecc_merge (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .events_i(ecc_source),
      .event_o (ecc_o)
  );

  assign idle_o = reader_idle && assembler_idle && writer_idle && (read_count == '0)
                && (word_count == '0) && !aborting_q;

  logic unused_ecc;
  assign unused_ecc = read_ecc_double ^ word_ecc_double;

  logic unused_lpddr;
  assign unused_lpddr = ^{lpddr_rsp_i.aw_ready, lpddr_rsp_i.w_ready, lpddr_rsp_i.b,
                          lpddr_rsp_i.b_valid, lpddr_rsp_i.r.id, lpddr_rsp_i.r.last,
                          lpddr_rsp_i.r.resp[0]};

`ifndef SYNTHESIS
  assert_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lpddr_rsp_i.r_valid && !record_route |-> read_space)
  else $error("read beat arrived without room");

  assert_lpddr_reads_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !lpddr_req_o.aw_valid && !lpddr_req_o.w_valid)
  else $error("packetizer wrote to lpddr");

  assert_mass_writes_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mass_req_o.ar_valid)
  else $error("packetizer read from mass memory");

  assert_quiet_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_q |-> reads_idle && writes_idle && !lpddr_rsp_i.r_valid)
  else $error("queues cleared with transfers in flight");
`endif

endmodule
