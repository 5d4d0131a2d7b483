module lmj_cube_writer_row
  import lmj_pkg::*;
  import lmj_cube_writer_pkg::*;
#(
    parameter cfg_t Cfg = DefaultCfg,
    parameter int unsigned Level = 1,
    parameter int unsigned Parts = 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               flush_i,
    input  stripe_rec_t [Cfg.record_slots-1:0] records_i,
    input  logic                               item_present_i,
    input  row_item_t                          item_i,
    output logic                               item_ready_o,
    input  logic                               item_accept_i,
    output logic                               out_valid_o,
    input  logic                               out_ready_i,
    output run_t                               out_o,
    output logic                               urgent_o,
    output logic                               idle_o,
    output ecc_event_t                         ecc_o
);

  // geometry of the level
  localparam int unsigned Shift = 5 - Level;
  localparam int unsigned RunCoefs = 1 << Shift;
  localparam int unsigned RunBits = RunCoefs * StoreWidth;
  localparam int unsigned RunBytes = RunBits / 8;
  localparam int unsigned RowPixels = 512 >> (Level - 1);
  localparam int unsigned PixelBits = $clog2(RowPixels);
  localparam int unsigned LineBits = 6 - Level;
  localparam int unsigned Runs = 1 << RunIndexWidth;
  localparam int unsigned CountWidth = Shift + 1;
  localparam int unsigned PendingWidth = RunIndexWidth + 1;
  localparam int unsigned PartWidth = $clog2(Parts);
  localparam int unsigned RamDepth = Parts * RowPixels / 2;
  localparam int unsigned ReadBits = Shift - 1;
  localparam int unsigned PairBits = 2 * StoreWidth;
  localparam int unsigned StartWidth = 3 * Shift + 2;
  localparam int unsigned OffsetAlign = (Level == 1) ? 3 : (Level == 2) ? 2 : 1;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned CompleteDepth = (Parts - 1) * Runs;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned CompleteCountWidth = $clog2(CompleteDepth + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(RunCoefs);
  localparam logic [ReadBits-1:0] LastIndex = ReadBits'(RunCoefs / 2 - 1);

  typedef struct packed {
    logic has_run;
    logic [PartWidth-1:0] part;
    logic [RunIndexWidth-1:0] run;
    logic [BandWidth-1:0] band;
    logic [LineBits-1:0] line;
    tag_t tag;
    logic finish;
  } complete_t;

  // row state
  logic current_valid_q;
  logic [PartWidth-1:0] current_part_q;
  logic [BandWidth-1:0] current_band_q;
  logic [LineBits-1:0] current_line_q;
  tag_t current_tag_q;
  logic [CountWidth-1:0] count_q[Parts][Runs];
  logic [PendingWidth-1:0] pending_q[Parts];

  // fill side
  logic [PixelBits-1:0] pixel;
  logic [RunIndexWidth-1:0] run_index;
  logic switch_row;
  logic [PartWidth-1:0] next_part;
  logic [PartWidth-1:0] target_part;
  logic [CountWidth-1:0] count_next;
  logic run_complete;
  logic push_complete;
  logic fill_write;
  complete_t complete_in;
  logic complete_in_ready;

  // drain side
  logic head_valid;
  complete_t head;
  logic head_pop;
  logic [CompleteCountWidth-1:0] complete_count;
  logic [ReadBits-1:0] read_index_q;
  logic read_last;
  logic read_issue;
  logic read_room;
  logic [PairBits-1:0] ram_rdata;
  logic [1:0] bank_ecc_single;
  logic [1:0] bank_ecc_double;

  // placement of the head run
  logic [3:0] cube_k;
  logic [3:0] cube_j;
  logic [2:0] subband_type;
  logic [Shift-2:0] band_in_subband;
  logic [Shift-1:0] line_in_subband;
  logic [StartWidth-1:0] start_index;
  logic [CubeOffsetWidth-1:0] byte_offset;
  logic [AxiAddrWidth-1:4] cube_offset;
  logic [AxiAddrWidth-1:4] cube_offset_q;
  logic [AxiAddrWidth-1:0] buffer_base_q;
  logic [3:OffsetAlign] beat_offset_q;
  logic [BeatCountWidth-1:0] beats_q;
  logic [BeatCountWidth-1:0] first_beats_q;
  logic [6:0] beat_end;
  logic [BeatCountWidth-1:0] beats;
  logic [12:0] page_end;
  logic [BeatCountWidth-1:0] beats_to_page;
  logic [4:0] unused_beat_bits;

  // collect stage
  logic collect_valid_q;
  logic collect_last_q;
  logic collect_has_run_q;
  logic collect_finish_q;
  tag_t collect_tag_q;
  logic [ReadBits-1:0] collect_index_q;
  logic [AxiAddrWidth-1:4] collect_offset_high_q;
  logic [AxiAddrWidth-1:0] collect_base_q;
  logic [3:OffsetAlign] collect_offset_q;
  logic [BeatCountWidth-1:0] collect_beats_q;
  logic [BeatCountWidth-1:0] collect_first_beats_q;
  logic [RunBits-1:0] assembly_q;
  logic [RunBits-1:0] run_bits;
  logic [3:0] window_offset;
  logic [WindowBits-1:0] window_data;
  logic [WindowBytes-1:0] window_strb;
  logic out_push;
  run_t out_in;
  logic out_in_ready;
  logic [OutCountWidth-1:0] out_count;

  // fill address decode
  assign pixel = item_i.pixel[PixelBits-1:0];
  assign run_index = pixel[PixelBits-1:Shift];
  assign switch_row = item_i.coef_valid
                   && (!current_valid_q
                    || (item_i.band != current_band_q)
                    || (item_i.line[LineBits-1:0] != current_line_q)
                    || (item_i.tag != current_tag_q));
  assign next_part = current_part_q + 1'b1;
  assign target_part = switch_row ? next_part : current_part_q;
  assign count_next = count_q[target_part][run_index] + 1'b1;
  assign run_complete = item_i.coef_valid && (count_next == FullCount);
  assign push_complete = run_complete || item_i.finish;
  assign fill_write = item_accept_i && item_i.coef_valid;

  // a new band-line takes the next part of the store once its runs have drained
  assign item_ready_o = complete_in_ready && (!switch_row || (pending_q[next_part] == '0));

  always_comb begin
    complete_in = '0;
    complete_in.has_run = run_complete;
    complete_in.part = target_part;
    complete_in.run = run_index;
    complete_in.band = item_i.band;
    complete_in.line = item_i.line[LineBits-1:0];
    complete_in.tag = item_i.tag;
    complete_in.finish = item_i.finish;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
      current_part_q  <= '0;
      current_band_q  <= '0;
      current_line_q  <= '0;
      current_tag_q   <= '0;
    end else if (flush_i) begin
      current_valid_q <= 1'b0;
    end else if (item_accept_i) begin
      if (switch_row) begin
        current_valid_q <= 1'b1;
        current_part_q  <= target_part;
        current_band_q  <= item_i.band;
        current_line_q  <= item_i.line[LineBits-1:0];
        current_tag_q   <= item_i.tag;
      end
      if (item_i.finish) begin
        current_valid_q <= 1'b0;
      end
    end
  end

  // run counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        for (int unsigned run = 0; run < Runs; run++) begin
          count_q[part][run] <= '0;
        end
      end
    end else if (flush_i) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        for (int unsigned run = 0; run < Runs; run++) begin
          count_q[part][run] <= '0;
        end
      end
    end else if (item_accept_i) begin
      if (item_i.drop) begin
        for (int unsigned part = 0; part < Parts; part++) begin
          for (int unsigned run = 0; run < Runs; run++) begin
            count_q[part][run] <= '0;
          end
        end
      end else if (item_i.coef_valid) begin
        count_q[target_part][run_index] <= run_complete ? '0 : count_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        pending_q[part] <= '0;
      end
    end else if (flush_i) begin
      for (int unsigned part = 0; part < Parts; part++) begin
        pending_q[part] <= '0;
      end
    end else begin
      for (int unsigned part = 0; part < Parts; part++) begin
        pending_q[part] <= pending_q[part]
            + PendingWidth'(item_accept_i && run_complete && (target_part == PartWidth'(part)))
            - PendingWidth'(read_issue && read_last && head.has_run && (head.part == PartWidth'(part)));
      end
    end
  end

  lmj_fifo #(
      .T    (complete_t),
      .Depth(CompleteDepth)
  ) u_complete_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (item_accept_i && push_complete),
      .in_ready_o (complete_in_ready),
      .in_data_i  (complete_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (complete_count)
  );

  // even and odd pixels in two banks, so a run drains two coefficients a clock
  for (genvar bank = 0; bank < 2; bank++) begin : gen_bank
    lmj_ram_1r1w #(
        .Width(StoreWidth),
        .Depth(RamDepth)
    ) u_row_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .rd_req_i    (read_issue && head.has_run),
        .rd_addr_i   ({head.part, head.run, read_index_q}),
        .rdata_o     (ram_rdata[bank*StoreWidth+:StoreWidth]),
        .wr_req_i    (fill_write && (pixel[0] == 1'(bank))),
        .wr_addr_i   ({target_part, pixel[PixelBits-1:1]}),
        .wdata_i     (item_i.coef),
        .ecc_single_o(bank_ecc_single[bank]),
        .ecc_double_o(bank_ecc_double[bank])
    );
  end

  // memory errors, tagged with the run that was read two clocks before
  tag_t [1:0] read_tag_q;
  ecc_event_t ecc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
      ecc_q <= '0;
    end else begin
      read_tag_q <= {read_tag_q[0], head.tag};
      ecc_q <= '{
          single: |bank_ecc_single,
          double: |bank_ecc_double,
          has_tag: |bank_ecc_double,
          tag: read_tag_q[1]
      };
    end
  end

  assign ecc_o = ecc_q;

  // drain reads, one coefficient a clock
  assign read_last  = !head.has_run || (read_index_q == LastIndex);
  assign read_room  = (32'(out_count) + 32'(collect_valid_q && collect_last_q)) < OutDepth;
  assign read_issue = head_valid && (!read_last || read_room) && !flush_i;
  assign head_pop   = read_issue && read_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q <= '0;
    end else if (flush_i) begin
      read_index_q <= '0;
    end else if (read_issue) begin
      read_index_q <= read_last ? '0 : read_index_q + 1'b1;
    end
  end

  // cube, subband and coefficient index of the head run
  assign cube_k = head.band[Shift+3:Shift];
  assign cube_j = head.run[3:0];
  assign subband_type = {head.band[Shift-1], head.line[LineBits-1], head.run[RunIndexWidth-1]};
  assign band_in_subband = head.band[Shift-2:0];
  assign line_in_subband = head.line[Shift-1:0];
  assign start_index = {subband_type, band_in_subband, line_in_subband, {Shift{1'b0}}};
  assign byte_offset = (CubeOffsetWidth'(start_index) << 1) + CubeOffsetWidth'(start_index >> 1);
  assign cube_offset = ((AxiAddrWidth - 4)'({cube_k, cube_j}) << 11)
                     + ((AxiAddrWidth - 4)'({cube_k, cube_j}) << 9)
                     + (AxiAddrWidth - 4)'(byte_offset[CubeOffsetWidth-1:4]);
  assign beat_end = 7'(byte_offset[3:0]) + 7'(RunBytes + 15);
  assign beats = beat_end[BeatCountWidth+3:4];
  assign unused_beat_bits = {beat_end[6], beat_end[3:0]};
  assign page_end = 13'(byte_offset[11:0]) + 13'(RunBytes);
  assign beats_to_page = BeatCountWidth'(2'd0 - byte_offset[5:4]);

  // placement settles one clock after the head arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cube_offset_q <= '0;
      buffer_base_q <= '0;
      beat_offset_q <= '0;
      beats_q <= '0;
      first_beats_q <= '0;
    end else begin
      cube_offset_q <= cube_offset;
      buffer_base_q <= records_i[head.tag].layout.coef_base
                     + AxiAddrWidth'(records_i[head.tag].coef_buffer) * BufferStride;
      beat_offset_q <= byte_offset[3:OffsetAlign];
      beats_q <= beats;
      first_beats_q <= (page_end > 13'(PageBytes)) ? beats_to_page : beats;
    end
  end

  // collect stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_valid_q <= 1'b0;
      collect_last_q <= 1'b0;
      collect_has_run_q <= 1'b0;
      collect_finish_q <= 1'b0;
      collect_tag_q <= '0;
      collect_index_q <= '0;
      collect_offset_high_q <= '0;
      collect_base_q <= '0;
      collect_offset_q <= '0;
      collect_beats_q <= '0;
      collect_first_beats_q <= '0;
    end else begin
      collect_valid_q <= read_issue;
      if (read_issue) begin
        collect_last_q <= read_last;
        collect_has_run_q <= head.has_run;
        collect_finish_q <= head.finish;
        collect_tag_q <= head.tag;
        collect_index_q <= read_index_q;
        collect_offset_high_q <= cube_offset_q;
        collect_base_q <= buffer_base_q;
        collect_offset_q <= beat_offset_q;
        collect_beats_q <= beats_q;
        collect_first_beats_q <= first_beats_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (collect_valid_q && collect_has_run_q) begin
      assembly_q[collect_index_q*PairBits+:PairBits] <= ram_rdata;
    end
  end

  // the last coefficient goes straight into the window
  always_comb begin
    run_bits = assembly_q;
    run_bits[LastIndex*PairBits+:PairBits] = ram_rdata;
  end

  assign window_offset = {collect_offset_q, OffsetAlign'(0)};
  assign window_data = WindowBits'(run_bits) << {window_offset, 3'b000};
  assign window_strb = WindowBytes'({RunBytes{1'b1}}) << window_offset;

  assign out_push = collect_valid_q && collect_last_q;

  always_comb begin
    out_in = '0;
    out_in.write = collect_has_run_q;
    out_in.finish = collect_finish_q;
    out_in.tag = collect_tag_q;
    out_in.addr = collect_base_q + {collect_offset_high_q, 4'b0000};
    out_in.beats = collect_beats_q;
    out_in.first_beats = collect_first_beats_q;
    if (collect_has_run_q) begin
      out_in.data = window_data;
      out_in.strb = window_strb;
    end
  end

  lmj_fifo #(
      .T    (run_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

  // the next band-line would stall while the oldest part still has runs to send
  assign urgent_o = current_valid_q && (pending_q[next_part] != '0);

  assign idle_o   = !current_valid_q && !head_valid && !collect_valid_q && (out_count == '0);

`ifndef SYNTHESIS
  logic old_part_clear;
  logic target_part_clear;
  logic pending_in_range;

  always_comb begin
    old_part_clear = 1'b1;
    target_part_clear = 1'b1;
    for (int unsigned run = 0; run < Runs; run++) begin
      if (count_q[current_part_q][run] != '0) old_part_clear = 1'b0;
      if (count_q[next_part][run] != '0) target_part_clear = 1'b0;
    end
    pending_in_range = 1'b1;
    for (int unsigned part = 0; part < Parts; part++) begin
      if (pending_q[part] > PendingWidth'(Runs)) pending_in_range = 1'b0;
    end
  end

  assert_accept_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_accept_i |-> item_present_i && item_ready_o)
  else $error("row took an item it was not ready for");

  assert_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready)
  else $error("row output fifo overrun");

  assert_row_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_accept_i && switch_row && current_valid_q |-> old_part_clear)
  else $error("band-line left with a partial run at level %0d", Level);

  assert_new_part_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_accept_i && switch_row |-> target_part_clear)
  else $error("new band-line part holds partial runs at level %0d", Level);

  assert_finish_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_accept_i && item_i.finish && !item_i.drop && !item_i.coef_valid
      && current_valid_q |-> old_part_clear)
  else $error("stripe ended with a partial run at level %0d", Level);

  assert_abort_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    item_accept_i && item_i.drop |-> !item_i.coef_valid && item_i.finish)
  else $error("abort item carries a coefficient");

  assert_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_in_range)
  else $error("pending run count out of range");

  assert_complete_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    complete_count <= CompleteCountWidth'(CompleteDepth))
  else $error("completion fifo count out of range");
`endif

endmodule
