module lmj_pkt_writer #(
    parameter int unsigned PacketDepth = 4,
    parameter int unsigned WriteDepth = 8,
    parameter int unsigned TrailerDepth = 8,
    parameter int unsigned WordDepth = 64
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         flush_i,
    input  logic                                                         stop_i,
    input  logic                                                         desc_valid_i,
    output logic                                                         desc_ready_o,
    input  lmj_pkt_pkg::packet_desc_t                                    desc_i,
    input  logic                                                         word_push_i,
    input  logic                                                         word_valid_i,
    output logic                                                         word_ready_o,
    input  lmj_pkt_pkg::word_t                                           word_i,
    input  logic                                                         word_ecc_error_i,
    input  logic                                                         word_ecc_first_i,
    input  logic                                                         trailer_valid_i,
    output logic                                                         trailer_ready_o,
    input  lmj_pkt_pkg::trailer_info_t                                   trailer_i,
    input  logic                       [      lmj_pkg::AxiAddrWidth-1:0] dring_base_i,
    input  logic                       [       lmj_pkg::LengthWidth-1:0] dring_size_i,
    input  logic                       [      lmj_pkg::AxiAddrWidth-1:0] desc_base_i,
    input  logic                       [       lmj_pkg::LengthWidth-1:0] desc_count_i,
    output lmj_pkg::axi_req_t                                            mass_req_o,
    input  lmj_pkg::axi_rsp_t                                            mass_rsp_i,
    output logic                       [       lmj_pkg::LengthWidth-1:0] dring_wr_o,
    output logic                       [lmj_pkt_pkg::DescIndexWidth-1:0] desc_prod_o,
    output logic                                                         publish_o,
    output lmj_pkg::tag_t                                                publish_tag_o,
    output logic                                                         publish_stripe_end_o,
    output logic                                                         publish_job_end_o,
    output logic                                                         publish_truncated_o,
    output logic                                                         publish_overlong_o,
    output logic                                                         packet_error_o,
    output lmj_pkg::tag_t                                                packet_error_tag_o,
    output logic                                                         desc_error_o,
    output lmj_pkg::tag_t                                                desc_error_tag_o,
    output logic                                                         ecc_double_o,
    output lmj_pkg::tag_t                                                ecc_tag_o,
    output logic                                                         halted_o,
    output logic                                                         writes_idle_o,
    output logic                                                         idle_o
);

  import lmj_pkg::*;
  import lmj_pkt_pkg::*;

  localparam int unsigned PacketCountWidth = $clog2(PacketDepth + 1);
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned TrailerCountWidth = $clog2(TrailerDepth + 1);
  localparam int unsigned AvailWidth = $clog2(WordDepth + 1) + 1;
  localparam int unsigned PageWordWidth = $clog2(PageBytes / WordBytes) + 1;
  localparam int unsigned PageOffsetWidth = $clog2(PageBytes);

  typedef enum logic [1:0] {
    StateIdle,
    StateAddress,
    StateLimit,
    StateWait
  } state_e;

  typedef enum logic [1:0] {
    CloseBody,
    CloseCrc,
    CloseReady
  } close_e;

  typedef struct packed {
    packet_desc_t desc;
    logic error;
  } ready_desc_t;

  // packets in ring order, from their start to their last burst
  logic packet_valid;
  logic packet_pop;
  packet_desc_t packet_head;
  logic [PacketCountWidth-1:0] packet_count;

  lmj_fifo #(
      .T    (packet_desc_t),
      .Depth(PacketDepth)
  ) u_packets (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready_o),
      .in_data_i  (desc_i),
      .out_valid_o(packet_valid),
      .out_ready_i(packet_pop || flush_i),
      .out_data_o (packet_head),
      .count_o    (packet_count)
  );

  // packets whose bursts are issued, waiting for the last response
  logic pending_push;
  logic pending_ready;
  logic pending_valid;
  logic pending_pop;
  packet_desc_t pending_head;
  logic [PacketCountWidth-1:0] pending_count;

  lmj_fifo #(
      .T    (packet_desc_t),
      .Depth(PacketDepth)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (pending_push),
      .in_ready_o (pending_ready),
      .in_data_i  (packet_head),
      .out_valid_o(pending_valid),
      .out_ready_i(pending_pop || flush_i),
      .out_data_o (pending_head),
      .count_o    (pending_count)
  );

  // written packets waiting for their descriptor
  logic ready_push;
  logic ready_valid;
  logic ready_pop;
  ready_desc_t ready_in;
  ready_desc_t ready_head;
  logic ready_space;
  logic [PacketCountWidth-1:0] ready_count;

  lmj_fifo #(
      .T    (ready_desc_t),
      .Depth(PacketDepth)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (ready_push),
      .in_ready_o (ready_space),
      .in_data_i  (ready_in),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop || flush_i),
      .out_data_o (ready_head),
      .count_o    (ready_count)
  );

  // trailer fields of assembled packets, in packet order
  logic trailer_valid;
  logic trailer_pop;
  trailer_info_t trailer_head;
  logic [TrailerCountWidth-1:0] trailer_count;

  lmj_fifo #(
      .T    (trailer_info_t),
      .Depth(TrailerDepth)
  ) u_trailer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (trailer_valid_i),
      .in_ready_o (trailer_ready_o),
      .in_data_i  (trailer_i),
      .out_valid_o(trailer_valid),
      .out_ready_i(trailer_pop || flush_i),
      .out_data_o (trailer_head),
      .count_o    (trailer_count)
  );

  // trailer flags of written packets, waiting for their last response
  logic closed_push;
  logic closed_ready;
  logic closed_valid;
  logic closed_error;
  logic closed_error_in;
  logic [WriteCountWidth-1:0] closed_count;

  lmj_fifo #(
      .T    (logic),
      .Depth(WriteDepth)
  ) u_closed (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (closed_push),
      .in_ready_o (closed_ready),
      .in_data_i  (closed_error_in),
      .out_valid_o(closed_valid),
      .out_ready_i(pending_pop || flush_i),
      .out_data_o (closed_error),
      .count_o    (closed_count)
  );

  // bursts waiting for their data beats
  logic order_push;
  logic order_ready;
  logic order_valid;
  logic order_pop;
  write_order_t order_in;
  write_order_t order_head;
  logic [WriteCountWidth-1:0] order_count;

  lmj_fifo #(
      .T    (write_order_t),
      .Depth(WriteDepth)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (order_push),
      .in_ready_o (order_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop || flush_i),
      .out_data_o (order_head),
      .count_o    (order_count)
  );

  // bursts waiting for their response
  logic track_ready;
  logic track_valid;
  logic track_pop;
  write_track_t track_in;
  write_track_t track_head;
  logic [WriteCountWidth-1:0] track_count;

  lmj_fifo #(
      .T    (write_track_t),
      .Depth(WriteDepth)
  ) u_track (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (order_push),
      .in_ready_o (track_ready),
      .in_data_i  (track_in),
      .out_valid_o(track_valid),
      .out_ready_i(track_pop || flush_i),
      .out_data_o (track_head),
      .count_o    (track_count)
  );

  // burst planning
  state_e state_q;
  logic [LengthWidth-1:0] cursor_q;
  word_count_t words_left_q;
  logic [AxiAddrWidth-1:0] address_q;
  word_count_t ring_words_q;
  logic [BeatCountWidth-1:0] beats_q;
  logic [AvailWidth-1:0] avail_q;
  logic [PacketCountWidth:0] packets_open_q;
  logic halted_q;
  logic aw_valid_q;
  axi_ax_t aw_q;
  logic desc_busy_q;
  packet_desc_t desc_q;
  word_t desc_word_q;
  logic [DescIndexWidth-1:0] desc_prod_q;
  logic [DescIndexWidth-1:0] desc_index_q;
  logic [LengthWidth-1:0] dring_wr_q;
  logic packet_error_q;

  logic [LengthWidth-1:0] ring_offset;
  logic [PageWordWidth-1:0] page_words;
  word_count_t limit_words;
  logic [BeatCountWidth-1:0] beats;
  logic last_burst;
  logic aw_free;
  logic desc_issue;
  logic data_issue;
  logic b_fire;
  logic b_error;

  assign ring_offset = cursor_q & (dring_size_i - 1'b1);
  assign page_words = PageWordWidth'((PageBytes - 32'(address_q[PageOffsetWidth-1:0])) >> WordShift);
  assign limit_words = (ring_words_q < word_count_t'(page_words)) ? ring_words_q
                     : word_count_t'(page_words);
  assign beats = (limit_words < word_count_t'(MaxBurstBeats) && limit_words < words_left_q)
               ? BeatCountWidth'(limit_words)
               : (words_left_q < word_count_t'(MaxBurstBeats)) ? BeatCountWidth'(words_left_q)
               : BeatCountWidth'(MaxBurstBeats);
  assign last_burst = (words_left_q == word_count_t'(beats_q));

  assign aw_free = !aw_valid_q;
  assign desc_issue = ready_valid && !desc_busy_q && aw_free && !stop_i && !halted_q
                    && order_ready && track_ready;
  // the trailer of a last burst is formed behind the buffer, so it takes no buffered word
  logic [BeatCountWidth-1:0] buffered_beats;

  assign buffered_beats = beats_q - BeatCountWidth'(last_burst);
  assign data_issue = (state_q == StateWait) && !desc_issue && aw_free && !stop_i && !halted_q
                    && order_ready && track_ready && (avail_q >= AvailWidth'(buffered_beats))
                    && (!last_burst || (pending_ready
                        && packets_open_q < (PacketCountWidth + 1)'(PacketDepth)));

  assign order_push = desc_issue || data_issue;
  assign order_in = '{
          descriptor: desc_issue,
          packet_last: !desc_issue && last_burst,
          tag: packet_head.tag,
          beats: desc_issue ? BeatCountWidth'(1) : beats_q
      };
  assign track_in = '{
          descriptor: desc_issue,
          packet_last: data_issue && last_burst,
          tag: desc_issue ? ready_head.desc.tag : packet_head.tag
      };
  assign pending_push = data_issue && last_burst;
  assign packet_pop = pending_push;
  assign ready_pop = desc_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StateIdle;
      cursor_q <= '0;
      words_left_q <= '0;
      address_q <= '0;
      ring_words_q <= '0;
      beats_q <= '0;
    end else if (flush_i) begin
      state_q <= StateIdle;
    end else begin
      case (state_q)
        StateIdle: begin
          if (packet_valid) begin
            cursor_q <= packet_head.start;
            words_left_q <= word_count_t'(packet_head.length >> WordShift);
            state_q <= StateAddress;
          end
        end

        StateAddress: begin
          address_q <= dring_base_i + ring_offset;
          ring_words_q <= word_count_t'((dring_size_i - ring_offset) >> WordShift);
          state_q <= StateLimit;
        end

        StateLimit: begin
          beats_q <= beats;
          state_q <= StateWait;
        end

        StateWait: begin
          if (data_issue) begin
            cursor_q <= cursor_q + (LengthWidth'(beats_q) << WordShift);
            words_left_q <= words_left_q - word_count_t'(beats_q);
            state_q <= last_burst ? StateIdle : StateAddress;
          end
        end

        default: state_q <= StateIdle;
      endcase
    end
  end

  // write address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_q <= '0;
    end else begin
      if (aw_valid_q && mass_rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (order_push) begin
        aw_valid_q <= 1'b1;
        aw_q.id <= '0;
        aw_q.addr <= desc_issue ? desc_base_i + (AxiAddrWidth'(desc_index_q) << WordShift)
                                : address_q;
        aw_q.len <= desc_issue ? '0 : AxiLenWidth'(beats_q - 1'b1);
        aw_q.size <= AxiSize16;
        aw_q.burst <= AxiBurstIncr;
        aw_q.lock <= 1'b0;
        aw_q.cache <= '0;
        aw_q.prot <= '0;
        aw_q.qos <= '0;
      end
    end
  end

  // words in the buffer not yet given to a burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else if (flush_i) begin
      avail_q <= '0;
    end else begin
      avail_q <= avail_q + AvailWidth'(word_push_i) - (data_issue ? AvailWidth'(buffered_beats) : '0);
    end
  end

  // write data, held in the buffer before its address went out
  logic [BeatCountWidth-1:0] beat_q;
  logic w_valid;
  logic w_last;
  logic w_fire;
  logic trailer_beat;
  logic body_fire;
  close_e close_q;
  logic trailer_known;

  assign trailer_beat = order_valid && !order_head.descriptor && order_head.packet_last && w_last;
  assign w_valid = order_valid && (order_head.descriptor
                 || (trailer_beat ? trailer_known : word_valid_i));
  assign w_last = (beat_q == order_head.beats - 1'b1);
  assign w_fire = w_valid && mass_rsp_i.w_ready;
  assign order_pop = w_fire && w_last;
  assign body_fire = w_fire && !order_head.descriptor && !trailer_beat;
  assign word_ready_o = body_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (flush_i) begin
      beat_q <= '0;
    end else if (w_fire) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  // The CRC runs over the words as they leave the buffer, so it covers what is written even when
  // a word was read with an uncorrectable error. The trailer follows once its CRC is known, and
  // its fields hold until it is written because nothing else feeds the CRC in between.
  logic crc_first_q;
  logic body_error_q;
  trailer_flags_t close_flags;
  word_t close_word;
  logic crc_feed;
  logic crc_trailer;
  logic crc_valid;
  logic [31:0] crc;

  always_comb begin
    close_flags = trailer_head.flags;
    close_flags.ecc_error = trailer_head.flags.ecc_error || body_error_q;
  end

  assign close_word = {crc, 32'h0000_0000, trailer_head.payload_bytes, 24'h00_0000, close_flags};
  assign crc_trailer = (close_q == CloseBody) && trailer_beat && trailer_valid;
  assign crc_feed = body_fire || crc_trailer;
  assign trailer_known = (close_q == CloseReady) || (close_q == CloseCrc && crc_valid);

  // The CRC input is registered because the beat decode behind w_fire and the XOR tree of a
  // whole word do not fit in one clock together. The trailer waits a clock longer for its CRC.
  logic  crc_feed_q;
  logic  crc_start_q;
  logic  crc_trailer_q;
  word_t crc_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_feed_q <= 1'b0;
      crc_start_q <= 1'b0;
      crc_trailer_q <= 1'b0;
    end else if (flush_i) begin
      crc_feed_q <= 1'b0;
      crc_start_q <= 1'b0;
      crc_trailer_q <= 1'b0;
    end else begin
      crc_feed_q <= crc_feed;
      crc_start_q <= crc_first_q && !crc_trailer;
      crc_trailer_q <= crc_trailer;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crc_feed) begin
      crc_word_q <= crc_trailer ? close_word : word_i;
    end
  end

  lmj_crc32 u_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (crc_feed_q),
      .first_i    (crc_start_q),
      .last_i     (crc_trailer_q),
      .short_i    (crc_trailer_q),
      .data_i     (crc_word_q),
      .crc_valid_o(crc_valid),
      .crc_o      (crc)
  );

  assign trailer_pop = w_fire && trailer_beat;
  assign closed_push = trailer_pop;
  assign closed_error_in = |close_flags;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= CloseBody;
      crc_first_q <= 1'b1;
      body_error_q <= 1'b0;
    end else if (flush_i) begin
      close_q <= CloseBody;
      crc_first_q <= 1'b1;
      body_error_q <= 1'b0;
    end else begin
      if (body_fire) begin
        crc_first_q  <= 1'b0;
        body_error_q <= body_error_q || word_ecc_error_i;
      end
      if (crc_trailer) begin
        close_q <= CloseCrc;
      end else if (trailer_pop) begin
        crc_first_q <= 1'b1;
        body_error_q <= 1'b0;
        close_q <= CloseBody;
      end else if (close_q == CloseCrc && crc_valid) begin
        close_q <= CloseReady;
      end
    end
  end

  // an uncorrectable word names the packet that takes it
  assign ecc_double_o = body_fire && word_ecc_first_i;
  assign ecc_tag_o = order_head.tag;

  // write responses in issue order
  assign b_fire = mass_rsp_i.b_valid;
  assign b_error = b_fire && mass_rsp_i.b.resp[1];
  assign track_pop = b_fire;
  assign pending_pop = b_fire && !track_head.descriptor && track_head.packet_last;
  assign ready_push = pending_pop;
  assign ready_in = '{desc: pending_head, error: packet_error_q || b_error || closed_error};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      packet_error_q <= 1'b0;
      packets_open_q <= '0;
      desc_busy_q <= 1'b0;
      desc_q <= '0;
      desc_word_q <= '0;
      halted_q <= 1'b0;
    end else if (flush_i) begin
      packet_error_q <= 1'b0;
      packets_open_q <= '0;
      desc_busy_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      packets_open_q <= packets_open_q + (PacketCountWidth + 1)'(pending_push)
                      - (PacketCountWidth + 1)'(desc_issue);
      if (b_fire && !track_head.descriptor) begin
        packet_error_q <= track_head.packet_last ? 1'b0 : packet_error_q || b_error;
      end
      if (desc_issue) begin
        desc_busy_q <= 1'b1;
        desc_q <= ready_head.desc;
        desc_word_q <= {
          24'h00_0000,
          5'b00000,
          ready_head.desc.job_end,
          ready_head.desc.stripe_end,
          ready_head.error,
          ready_head.desc.cube,
          ready_head.desc.stripe,
          ready_head.desc.job,
          ready_head.desc.length,
          ready_head.desc.start
        };
      end else if (b_fire && track_head.descriptor) begin
        desc_busy_q <= 1'b0;
        if (b_error) begin
          halted_q <= 1'b1;
        end
      end
    end
  end

  // ring counters, cleared by reset only
  logic desc_published;
  logic [DescIndexWidth-1:0] desc_prod_next;

  assign desc_published = b_fire && track_head.descriptor && !b_error;
  assign desc_prod_next = desc_prod_q + DescIndexWidth'(desc_published);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dring_wr_q   <= '0;
      desc_prod_q  <= '0;
      desc_index_q <= '0;
    end else begin
      if (pending_pop) begin
        dring_wr_q <= dring_wr_q + pending_head.length;
      end
      desc_prod_q  <= desc_prod_next;
      desc_index_q <= desc_prod_next & DescIndexWidth'(desc_count_i - 1'b1);
    end
  end

  // bus
  always_comb begin
    mass_req_o = '0;
    mass_req_o.aw = aw_q;
    mass_req_o.aw_valid = aw_valid_q;
    mass_req_o.w.data = order_head.descriptor ? desc_word_q : trailer_beat ? close_word : word_i;
    mass_req_o.w.strb = '1;
    mass_req_o.w.last = w_last;
    mass_req_o.w_valid = w_valid;
    mass_req_o.b_ready = 1'b1;
    mass_req_o.r_ready = 1'b1;
  end

  assign dring_wr_o = dring_wr_q;
  assign desc_prod_o = desc_prod_q;
  assign publish_o = desc_published;
  assign publish_tag_o = desc_q.tag;
  assign publish_stripe_end_o = desc_q.stripe_end;
  assign publish_job_end_o = desc_q.job_end;
  assign publish_truncated_o = desc_q.truncated;
  assign publish_overlong_o = desc_q.overlong;
  assign packet_error_o = b_error && !track_head.descriptor;
  assign packet_error_tag_o = track_head.tag;
  assign desc_error_o = b_error && track_head.descriptor;
  assign desc_error_tag_o = desc_q.tag;
  assign halted_o = halted_q;
  assign writes_idle_o = !aw_valid_q && (order_count == '0) && (track_count == '0);
  assign idle_o = writes_idle_o && (packet_count == '0) && (pending_count == '0)
                && (ready_count == '0) && (trailer_count == '0) && (closed_count == '0)
                && !desc_busy_q && (state_q == StateIdle) && (close_q == CloseBody);

  logic unused_response;
  assign unused_response = ^{mass_rsp_i.b.id, mass_rsp_i.ar_ready, mass_rsp_i.r, mass_rsp_i.r_valid,
                             ready_space, closed_ready, desc_q.job, desc_q.stripe, desc_q.cube, desc_q.start,
                             desc_q.length, packet_head.tag, packet_head.job, packet_head.stripe,
                             packet_head.cube, packet_head.stripe_end, packet_head.job_end};

`ifndef SYNTHESIS
  assert_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mass_req_o.aw_valid && !mass_rsp_i.aw_ready |=> mass_req_o.aw_valid && $stable(
      mass_req_o.aw
  ))
  else $error("write address changed while waiting");

  assert_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    mass_req_o.w_valid && !mass_rsp_i.w_ready |=> mass_req_o.w_valid && $stable(
      mass_req_o.w
  ))
  else $error("write data changed while waiting");

  assert_aw_4k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mass_req_o.aw_valid |->
      (32'(mass_req_o.aw.addr[11:0]) + ((32'(mass_req_o.aw.len) + 1) << WordShift)) <= PageBytes)
  else $error("write burst crosses 4 KB");

  assert_data_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid && !order_head.descriptor && !trailer_beat && !word_valid_i |-> !w_valid)
  else $error("write beat offered without its data");

  assert_trailer_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trailer_beat && close_q == CloseBody |-> trailer_valid)
  else $error("trailer beat reached before its packet was assembled");

  assert_crc_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_trailer |-> ##3 crc_valid)
  else $error("crc result missing three clocks after the trailer");

  assert_closed_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) closed_push |-> closed_ready)
  else $error("trailer written without room for its flag");

  assert_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mass_rsp_i.b_valid |-> track_valid)
  else $error("write response without a burst in flight");

  assert_packet_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_pop |-> pending_valid && closed_valid && ready_space)
  else $error("packet finished without its record, trailer flag or descriptor room");

  assert_avail_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_q <= AvailWidth'(WordDepth))
  else $error("more words counted than the buffer holds");

  assert_no_write_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_i |-> !order_push)
  else $error("write issued while stopped");
`endif

endmodule
