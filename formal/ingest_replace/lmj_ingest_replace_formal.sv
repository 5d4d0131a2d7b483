module lmj_ingest_replace_formal #(
    parameter int unsigned MapLatency = 3,
    localparam int unsigned LatencyWidth = $clog2(MapLatency + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // job
    input  logic                                         job_start_i,
    input  logic                   [lmj_pkg::BandCountWidth-1:0] job_bands_i,
    input  logic                                         job_badpix_i,
    input  logic                                         abort_i,
    // beats
    input  logic                                         in_valid_i,
    input  lmj_ingest_pkg::sample_beat_t                 in_i,
    input  logic                                         out_ready_i,
    // map
    input  logic                                         word_ready_i,
    input  logic                   [lmj_pkg::MapWordWidth-1:0] word_i,
    input  logic                                         word_double_i,
    // scoreboard choice
    input  logic                                         pick_i,
    // observation for the testbench
    output logic                                         in_ready_o,
    output logic                                         out_valid_o,
    output lmj_pkg::dwt_beat_t                           out_o,
    output logic                   [                4:0] checked_o
);

  import lmj_pkg::*;
  import lmj_ingest_pkg::*;

  localparam int unsigned CountWidth = 4;
  localparam int unsigned HeldDepth = 6;
  localparam logic [CountWidth-1:0] InsideLimit = CountWidth'(HeldDepth + 1);
  localparam logic [PixelWidth-1:0] LastPixel = '1;
  localparam logic [2:0] LatencyBound = 3'd6;
  localparam logic [2:0] ReadyBound = 3'd7;
  localparam logic [2:0] Neighbours = 3'd4;

  // map port answered after one to MapLatency clocks
  logic read;
  logic word_valid;
  logic word_double;
  logic read_open_q;
  logic [LatencyWidth-1:0] read_age_q;

  assign word_valid  = read_open_q && (word_ready_i || (read_age_q == LatencyWidth'(MapLatency)));
  assign word_double = word_valid && word_double_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= 1'b0;
      read_age_q  <= '0;
    end else if (read) begin
      read_open_q <= 1'b1;
      read_age_q  <= LatencyWidth'(1);
    end else if (word_valid) begin
      read_open_q <= 1'b0;
    end else if (read_open_q) begin
      read_age_q <= read_age_q + 1'b1;
    end
  end

  logic [MapAddrWidth-1:0] read_index;
  stripe_flags_t flag_set;
  tag_t flag_tag;
  logic [15:0] fill_segments;
  logic [15:0] fill_columns;
  logic stat_fill;
  logic stat_replaced;
  logic ecc_double;
  logic ecc_has_tag;
  tag_t ecc_tag;
  logic busy;

  lmj_ingest_replace #(
      .Cfg   (DefaultCfg),
      .beat_t(sample_beat_t)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .job_bands_i    (job_bands_i),
      .job_badpix_i   (job_badpix_i),
      .abort_i        (abort_i),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_i           (in_i),
      .out_valid_o    (out_valid_o),
      .out_ready_i    (out_ready_i),
      .out_o          (out_o),
      .read_o         (read),
      .read_index_o   (read_index),
      .word_valid_i   (word_valid),
      .word_i         (word_i),
      .word_double_i  (word_double),
      .flag_set_o     (flag_set),
      .flag_tag_o     (flag_tag),
      .fill_segments_o(fill_segments),
      .fill_columns_o (fill_columns),
      .stat_fill_o    (stat_fill),
      .stat_replaced_o(stat_replaced),
      .ecc_double_o   (ecc_double),
      .ecc_has_tag_o  (ecc_has_tag),
      .ecc_tag_o      (ecc_tag),
      .busy_o         (busy)
  );

  // flags, errors and busy are checked by the unit testbench
  logic unused_outputs;
  assign unused_outputs = ^{read_index, flag_set, flag_tag, fill_segments, fill_columns,
                            ecc_double, ecc_has_tag, ecc_tag, busy};

  // beats inside the stage, and markers among them
  logic push;
  logic leave;
  logic push_closes;
  logic [CountWidth-1:0] inside_q;
  logic [CountWidth-1:0] markers_q;

  assign push = in_valid_i && in_ready_o;
  assign leave = out_valid_o && out_ready_i;
  assign push_closes = push && (in_i.marker || (in_i.pixel == LastPixel));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q  <= '0;
      markers_q <= '0;
    end else begin
      inside_q  <= inside_q + CountWidth'(push) - CountWidth'(leave);
      markers_q <= markers_q + CountWidth'(push && in_i.marker) - CountWidth'(leave && out_o.abort);
    end
  end

  // one chosen beat, the beats ahead of it and behind it
  logic track_q;
  sample_beat_t expected_q;
  logic [CountWidth-1:0] ahead_q;
  logic take;
  logic tracked_leave;
  logic oldest;

  assign take = push && pick_i && !track_q;
  assign oldest = track_q && (ahead_q == '0);
  assign tracked_leave = leave && oldest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      expected_q <= '0;
      ahead_q <= '0;
    end else if (take) begin
      track_q <= 1'b1;
      expected_q <= in_i;
      ahead_q <= inside_q - CountWidth'(leave);
    end else if (tracked_leave) begin
      track_q <= 1'b0;
    end else if (leave && track_q) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  // position fields as they leave; a marker carries its tag alone
  function automatic logic shows(input dwt_beat_t beat, input sample_beat_t entered);
    return (beat.abort == entered.marker) && (beat.tag == entered.tag)
        && (entered.marker || ((beat.band == entered.band) && (beat.pixel == entered.pixel)
        && (beat.line == entered.line) && (beat.first == entered.first)
        && (beat.last == entered.last)));
  endfunction

  function automatic logic same_position(input sample_beat_t held, input sample_beat_t entered);
    return (held.marker == entered.marker) && (held.fill == entered.fill)
        && (held.tag == entered.tag) && (held.band == entered.band)
        && (held.pixel == entered.pixel) && (held.line == entered.line)
        && (held.first == entered.first) && (held.last == entered.last);
  endfunction

  logic order_ok;
  logic inside_ok;

  assign order_ok  = !tracked_leave || shows(out_o, expected_q);
  assign inside_ok = !track_q || (ahead_q < inside_q);

  // kinds seen while the chosen beat is the oldest inside
  logic fill_seen_q;
  logic fill_beat;
  coef_t fill_data;

  assign fill_beat = expected_q.fill && !expected_q.marker;
  assign fill_data = coef_t'({{(CoefWidth - SampleWidth) {1'b0}}, expected_q.sample})
      - coef_t'(SampleOffset);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_q <= 1'b0;
    end else if (take) begin
      fill_seen_q <= 1'b0;
    end else if (oldest && stat_fill) begin
      fill_seen_q <= 1'b1;
    end
  end

  logic fill_once_ok;
  logic fill_counted_ok;
  logic fill_kept_ok;
  logic marker_quiet_ok;

  assign fill_once_ok = !(oldest && stat_fill && fill_seen_q);
  assign fill_counted_ok = !(tracked_leave && fill_beat)
      || ((fill_seen_q || stat_fill) && (out_o.data == fill_data));
  assign fill_kept_ok = !(oldest && fill_beat) || !stat_replaced;
  assign marker_quiet_ok = !(oldest && expected_q.marker) || (!stat_fill && !stat_replaced);

  // clocks since the chosen beat entered, and since its band-line ended or its four
  // right-hand neighbours entered
  logic [2:0] age_q;
  logic [2:0] behind_q;
  logic closed_q;
  logic paced_q;
  logic [2:0] ready_count_q;
  logic due;
  logic [2:0] behind_next;
  logic closed_next;
  logic due_next;
  logic [2:0] ready_base;

  assign due = (behind_q == Neighbours) || closed_q;
  assign behind_next = take ? '0 : ((behind_q == Neighbours) ? behind_q : behind_q + 3'(push));
  assign closed_next = take ? push_closes : (closed_q || push_closes);
  assign due_next = (behind_next == Neighbours) || closed_next;
  assign ready_base = (track_q && due) ? ready_count_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      behind_q <= '0;
      closed_q <= 1'b0;
      paced_q <= 1'b0;
      ready_count_q <= '0;
    end else if (take || track_q) begin
      age_q <= take ? 3'd1 : ((age_q == 3'd7) ? age_q : age_q + 1'b1);
      behind_q <= behind_next;
      closed_q <= closed_next;
      paced_q <= take ? out_ready_i : (paced_q && out_ready_i && (push || due));
      if (!due_next) begin
        ready_count_q <= '0;
      end else if (ready_base != ReadyBound) begin
        ready_count_q <= ready_base + 3'(out_ready_i);
      end
    end
  end

  logic latency_ok;
  logic drain_ok;

  assign latency_ok = !(track_q && paced_q && (age_q > LatencyBound));
  assign drain_ok = !(track_q && due && (ready_count_q == ReadyBound));

  // nothing leaves that did not enter
  logic entered_ok;
  logic entered_marker_ok;
  logic entered_sample_ok;
  logic entered_bound_ok;

  assign entered_ok = !leave || (inside_q != '0);
  assign entered_marker_ok = !(leave && out_o.abort) || (markers_q != '0);
  assign entered_sample_ok = !(leave && !out_o.abort) || (inside_q != markers_q);
  assign entered_bound_ok = (inside_q <= InsideLimit) && (markers_q <= inside_q);

  assign checked_o = {track_q && due && closed_q && (behind_q != Neighbours) && leave
                      && (ahead_q == '0),
                      tracked_leave && paced_q && (age_q == LatencyBound),
                      tracked_leave && (expected_q.marker || fill_beat),
                      leave && out_o.abort,
                      tracked_leave};

  // helpers on the held beats, so that the proofs close
  localparam int unsigned SlotWidth = $clog2(HeldDepth);

  logic [CountWidth-1:0] held_count;
  logic [CountWidth-1:0] held_markers;
  logic [CountWidth-1:0] slot;
  sample_beat_t held_beat;
  logic count_ok;
  logic slot_ok;

  assign held_count = CountWidth'(u_dut.held_count_q);
  assign slot = ahead_q - CountWidth'(out_valid_o);
  assign held_beat = u_dut.held_q[SlotWidth'(slot)].beat;

  always_comb begin
    held_markers = CountWidth'(out_valid_o && out_o.abort);
    for (int unsigned index = 0; index < HeldDepth; index++) begin
      if (CountWidth'(index) < held_count && u_dut.held_q[index].beat.marker) begin
        held_markers = held_markers + 1'b1;
      end
    end
  end

  assign count_ok = (held_count <= CountWidth'(HeldDepth))
      && (inside_q == held_count + CountWidth'(out_valid_o)) && (markers_q == held_markers)
      && (read_open_q == u_dut.read_pending_q);
  assign slot_ok = !track_q || ((ahead_q == '0) && out_valid_o ? shows(out_o, expected_q)
                                                               : same_position(held_beat, expected_q));

`ifdef FORMAL
  // reset in the first step only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  order :
  assert property (@(posedge clk_i) !rst_ni || order_ok);

  order_inside :
  assert property (@(posedge clk_i) !rst_ni || inside_ok);

  order_count :
  assert property (@(posedge clk_i) !rst_ni || count_ok);

  order_slot :
  assert property (@(posedge clk_i) !rst_ni || slot_ok);

  entered :
  assert property (@(posedge clk_i) !rst_ni || entered_ok);

  entered_marker :
  assert property (@(posedge clk_i) !rst_ni || entered_marker_ok);

  entered_sample :
  assert property (@(posedge clk_i) !rst_ni || entered_sample_ok);

  entered_bound :
  assert property (@(posedge clk_i) !rst_ni || entered_bound_ok);

  kinds_fill_once :
  assert property (@(posedge clk_i) !rst_ni || fill_once_ok);

  kinds_fill_counted :
  assert property (@(posedge clk_i) !rst_ni || fill_counted_ok);

  kinds_fill_kept :
  assert property (@(posedge clk_i) !rst_ni || fill_kept_ok);

  kinds_marker_quiet :
  assert property (@(posedge clk_i) !rst_ni || marker_quiet_ok);

  latency :
  assert property (@(posedge clk_i) !rst_ni || latency_ok);

  drain :
  assert property (@(posedge clk_i) !rst_ni || drain_ok);
`else
  order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok)
  else $error("beat left as tag %0d band %0d pixel %0d where tag %0d band %0d pixel %0d was due",
              out_o.tag, out_o.band, out_o.pixel, expected_q.tag, expected_q.band,
              expected_q.pixel);

  order_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inside_ok)
  else $error("chosen beat lost");

  order_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_ok)
  else $error("stage holds %0d beats, %0d entered and not left", held_count, inside_q);

  order_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok)
  else $error("chosen beat not at its place, %0d beats ahead of it", ahead_q);

  entered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entered_ok)
  else $error("beat left an empty stage");

  entered_marker :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entered_marker_ok)
  else $error("marker left that did not enter");

  entered_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entered_sample_ok)
  else $error("sample left that did not enter");

  entered_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entered_bound_ok)
  else $error("%0d beats inside, %0d of them markers", inside_q, markers_q);

  kinds_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_once_ok)
  else $error("fill counted twice for one beat");

  kinds_fill_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_counted_ok)
  else $error("fill beat left uncounted or changed");

  kinds_fill_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_kept_ok)
  else $error("fill beat counted as replaced");

  kinds_marker_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marker_quiet_ok)
  else $error("marker counted as fill or replaced");

  latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) latency_ok)
  else $error("chosen beat still inside %0d clocks after it entered", age_q);

  drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_ok)
  else $error("chosen beat still inside after %0d ready clocks", ready_count_q);
`endif

endmodule
