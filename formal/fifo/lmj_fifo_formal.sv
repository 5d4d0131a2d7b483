module lmj_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 4,
    parameter bit UseSram = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    input  logic [     Width-1:0] in_data_i,
    input  logic                  out_ready_i,
    input  logic                  pick_i,
    output logic                  in_ready_o,
    output logic                  out_valid_o,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  checked_o
);

  typedef logic [Width-1:0] data_t;

  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef enum logic {
    TrackIdle,
    TrackHeld
  } track_e;

  if (UseSram) begin : gen_sram
    logic ecc_single;
    logic ecc_double;

    lmj_fifo_sram #(
        .T    (data_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready_o),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o),
        .count_o    (count_o),
        .ecc_single_o(ecc_single),
        .ecc_double_o(ecc_double)
    );

    // no bit is ever flipped in the proof
    logic unused_ecc;
    assign unused_ecc = ecc_single ^ ecc_double;
  end else begin : gen_flops
    lmj_fifo #(
        .T    (data_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .in_valid_i (in_valid_i),
        .in_ready_o (in_ready_o),
        .in_data_i  (in_data_i),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_data_o),
        .count_o    (count_o)
    );
  end

  // reference occupancy
  logic push;
  logic pop;
  logic [CountWidth-1:0] entries_q;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_q <= '0;
    end else if (flush_i) begin
      entries_q <= '0;
    end else begin
      entries_q <= entries_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // one chosen entry and the number of entries ahead of it
  track_e track_q;
  data_t tracked_q;
  logic [CountWidth-1:0] ahead_q;
  logic take;
  logic tracked_pop;

  assign take = push && pick_i && (track_q == TrackIdle);
  assign tracked_pop = pop && (track_q == TrackHeld) && (ahead_q == '0);
  assign checked_o = tracked_pop && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q   <= TrackIdle;
      tracked_q <= '0;
      ahead_q   <= '0;
    end else if (flush_i) begin
      track_q <= TrackIdle;
    end else begin
      if (take) begin
        track_q   <= TrackHeld;
        tracked_q <= in_data_i;
        ahead_q   <= entries_q - CountWidth'(pop);
      end else if (tracked_pop) begin
        track_q <= TrackIdle;
      end else if (pop && (track_q == TrackHeld)) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // helper invariants on the stages of the deep fifo, so that induction closes
  if (UseSram) begin : gen_stages
    localparam int unsigned HeadDepth = 4;
    localparam int unsigned RamDepth = Depth / 2;
    localparam int unsigned HeadPtrWidth = $clog2(HeadDepth);
    localparam int unsigned RamAddrWidth = $clog2(RamDepth);
    localparam int unsigned PositionWidth = CountWidth + 1;

    typedef logic [2*Width-1:0] word_t;

    logic [PositionWidth-1:0] head_entries;
    logic [PositionWidth-1:0] pending_entries;
    logic [PositionWidth-1:0] ram_entries;
    logic [PositionWidth-1:0] queue_entries;
    logic [PositionWidth-1:0] stage_sum;
    logic [PositionWidth-1:0] rest;
    logic [PositionWidth-1:0] ram_rest;
    logic [PositionWidth-1:0] queue_rest;
    word_t ram_word;
    word_t queue_word;
    word_t pending_word;
    data_t stored;

    assign head_entries = PositionWidth'(gen_sram.u_dut.head_count_q);
    assign pending_entries = gen_sram.u_dut.read_pending_q ? PositionWidth'(2) : '0;
    assign ram_entries = PositionWidth'(2 * gen_sram.u_dut.ram_words_q);
    assign queue_entries = PositionWidth'(2 * gen_sram.u_dut.queue_count_q);
    assign stage_sum = head_entries + pending_entries + ram_entries + queue_entries
        + PositionWidth'(gen_sram.u_dut.pair_valid_q);

    // entry at position ahead_q, oldest stage first
    assign rest = PositionWidth'(ahead_q);
    assign ram_rest = rest - head_entries - pending_entries;
    assign queue_rest = ram_rest - ram_entries;
    // stored words keep their data in the low bits, below the check bits
    assign pending_word = word_t'(gen_sram.u_dut.u_ram.gen_flops.rcode_q);
    assign ram_word = word_t'(gen_sram.u_dut.u_ram.gen_flops.storage_q[
        RamAddrWidth'(gen_sram.u_dut.ram_read_addr_q + RamAddrWidth'(ram_rest >> 1))]);
    assign queue_word = gen_sram.u_dut.queue_data_q[queue_rest[1]];

    always_comb begin
      if (rest < head_entries) begin
        stored = gen_sram.u_dut.head_data_q[
            HeadPtrWidth'(gen_sram.u_dut.head_read_ptr_q + HeadPtrWidth'(rest))];
      end else if (rest < head_entries + pending_entries) begin
        stored = (rest - head_entries) == '0 ? pending_word[Width-1:0]
                                               : pending_word[2*Width-1:Width];
      end else if (ram_rest < ram_entries) begin
        stored = ram_rest[0] ? ram_word[2*Width-1:Width] : ram_word[Width-1:0];
      end else if (queue_rest < queue_entries) begin
        stored = queue_rest[0] ? queue_word[2*Width-1:Width] : queue_word[Width-1:0];
      end else begin
        stored = gen_sram.u_dut.pair_data_q;
      end
    end

    logic stage_count_ok;
    logic stage_bounds_ok;
    logic read_room_ok;
    logic stage_pointers_ok;
    logic tracked_stored_ok;

    assign stage_count_ok = (stage_sum == PositionWidth'(entries_q));
    assign stage_bounds_ok = (gen_sram.u_dut.head_count_q <= 3'(HeadDepth))
        && (gen_sram.u_dut.queue_count_q <= 2'd2) && (32'(gen_sram.u_dut.ram_words_q) <= RamDepth);
    assign read_room_ok = !gen_sram.u_dut.read_pending_q
        || (gen_sram.u_dut.head_count_q <= 3'(HeadDepth - 2));
    assign stage_pointers_ok = (gen_sram.u_dut.head_write_ptr_q
        == HeadPtrWidth'(gen_sram.u_dut.head_read_ptr_q + gen_sram.u_dut.head_count_q))
        && (gen_sram.u_dut.ram_write_addr_q
        == RamAddrWidth'(gen_sram.u_dut.ram_read_addr_q + gen_sram.u_dut.ram_words_q));
    assign tracked_stored_ok = (track_q == TrackIdle) || (stored == tracked_q);

    // live words and a pending read hold valid check bits, so the decoder passes them unchanged
    localparam int unsigned CodeWidth = 2 * Width + lmj_secded_pkg::check_bits(2 * Width);

    logic [RamDepth-1:0] live_code_ok;
    logic [CodeWidth-1:0] pending_code;
    logic [CodeWidth-1:0] pending_expected;
    logic codes_ok;

    assign pending_code = gen_sram.u_dut.u_ram.gen_flops.rcode_q;

    lmj_secded_enc #(
        .DataWidth(2 * Width)
    ) u_pending_code (
        .data_i(word_t'(pending_code)),
        .code_o(pending_expected)
    );

    for (genvar word = 0; word < RamDepth; word++) begin : gen_live_code
      logic [CodeWidth-1:0] code;
      logic [CodeWidth-1:0] expected;
      logic live;

      assign code = gen_sram.u_dut.u_ram.gen_flops.storage_q[word];
      assign live = 32'(RamAddrWidth'(RamAddrWidth'(word) - gen_sram.u_dut.ram_read_addr_q))
          < 32'(gen_sram.u_dut.ram_words_q);
      assign live_code_ok[word] = !live || (code == expected);

      lmj_secded_enc #(
          .DataWidth(2 * Width)
      ) u_code (
          .data_i(word_t'(code)),
          .code_o(expected)
      );
    end

    assign codes_ok = (&live_code_ok)
        && (!gen_sram.u_dut.read_pending_q || (pending_code == pending_expected));

`ifdef FORMAL
    stage_count :
    assert property (@(posedge clk_i) !rst_ni || stage_count_ok);

    stage_bounds :
    assert property (@(posedge clk_i) !rst_ni || stage_bounds_ok);

    read_room :
    assert property (@(posedge clk_i) !rst_ni || read_room_ok);

    stage_pointers :
    assert property (@(posedge clk_i) !rst_ni || stage_pointers_ok);

    tracked_stored :
    assert property (@(posedge clk_i) !rst_ni || tracked_stored_ok);

    codes_valid :
    assert property (@(posedge clk_i) !rst_ni || codes_ok);
`else
    stage_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_count_ok)
    else $error("stages hold %0d entries, expected %0d", stage_sum, entries_q);

    stage_bounds :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_bounds_ok)
    else $error("a stage is past its depth");

    read_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_room_ok)
    else $error("ram read without room in the head");

    stage_pointers :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_pointers_ok)
    else $error("stage pointers disagree with their counts");

    tracked_stored :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_stored_ok)
    else $error("tracked entry %0h not where it belongs", tracked_q);

    codes_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) codes_ok)
    else $error("a live word has wrong check bits");
`endif
  end

  // helper invariants on the flop storage
  if (!UseSram) begin : gen_slots
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

    logic [PtrWidth-1:0] write_slot;
    logic [PtrWidth-1:0] tracked_slot;
    data_t stored;

    assign write_slot = PtrWidth'((32'(gen_flops.u_dut.gen_flops.read_ptr_q)
        + 32'(gen_flops.u_dut.gen_flops.count_q)) % Depth);
    assign tracked_slot = PtrWidth'((32'(gen_flops.u_dut.gen_flops.read_ptr_q)
        + 32'(ahead_q)) % Depth);
    assign stored = gen_flops.u_dut.gen_flops.storage_q[tracked_slot];

    logic write_pointer_ok;
    logic tracked_stored_ok;

    assign write_pointer_ok = (gen_flops.u_dut.gen_flops.write_ptr_q == write_slot)
        && (32'(gen_flops.u_dut.gen_flops.read_ptr_q) < Depth);
    assign tracked_stored_ok = (track_q == TrackIdle) || (stored == tracked_q);

`ifdef FORMAL
    write_pointer :
    assert property (@(posedge clk_i) !rst_ni || write_pointer_ok);

    tracked_stored :
    assert property (@(posedge clk_i) !rst_ni || tracked_stored_ok);
`else
    write_pointer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_pointer_ok)
    else $error("write pointer disagrees with the count");

    tracked_stored :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_stored_ok)
    else $error("tracked entry %0h not where it belongs", tracked_q);
`endif
  end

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

  count_matches :
  assert property (@(posedge clk_i) !rst_ni || (count_o == entries_q));

  count_bound :
  assert property (@(posedge clk_i) !rst_ni || (entries_q <= FullCount));

  full_refuses :
  assert property (@(posedge clk_i) !rst_ni || (entries_q != FullCount) || !in_ready_o);

  empty_no_valid :
  assert property (@(posedge clk_i) !rst_ni || (entries_q != '0) || !out_valid_o);

  tracked_inside :
  assert property (@(posedge clk_i) !rst_ni || (track_q == TrackIdle) || (ahead_q < entries_q));

  tracked_order :
  assert property (@(posedge clk_i) !rst_ni || !tracked_pop || (out_data_o == tracked_q));

  if (!UseSram) begin : gen_exact_flow
    ready_unless_full :
    assert property (@(posedge clk_i) !rst_ni || (in_ready_o == (entries_q != FullCount)));

    valid_unless_empty :
    assert property (@(posedge clk_i) !rst_ni || (out_valid_o == (entries_q != '0)));
  end
`else
  count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o == entries_q)
  else $error("count_o %0d, expected %0d", count_o, entries_q);

  count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_q <= FullCount)
  else $error("more than %0d entries", Depth);

  full_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_q == FullCount |-> !in_ready_o)
  else $error("push accepted while full");

  empty_no_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_q == '0 |-> !out_valid_o)
  else $error("output valid while empty");

  tracked_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_q == TrackHeld |-> ahead_q < entries_q)
  else $error("tracked entry lost");

  tracked_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracked_pop |-> out_data_o == tracked_q)
  else $error("popped %0h where %0h was due", out_data_o, tracked_q);

  if (!UseSram) begin : gen_exact_flow
    ready_unless_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_ready_o == (entries_q != FullCount))
    else $error("in_ready_o does not follow the occupancy");

    valid_unless_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (entries_q != '0))
    else $error("out_valid_o does not follow the occupancy");
  end
`endif

endmodule
