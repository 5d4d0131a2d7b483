module lmj_fifo_sram #(
    parameter type T = logic,
    parameter int unsigned Depth = 1024,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  flush_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  T                      in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  out_error_o,
    output logic                  out_error_first_o,
    output logic                  error_dropped_o,
    output logic                  ecc_single_o,
    output logic                  ecc_double_o
);

  localparam int unsigned EntryWidth = $bits(T);
  localparam int unsigned WordWidth = 2 * EntryWidth;
  localparam int unsigned RamDepth = Depth / 2;
  localparam int unsigned RamAddrWidth = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned RamCountWidth = $clog2(RamDepth + 1);
  localparam int unsigned HeadDepth = 4;
  localparam int unsigned HeadPtrWidth = $clog2(HeadDepth);
  localparam int unsigned HeadCountWidth = $clog2(HeadDepth + 1);
  localparam int unsigned QueueDepth = 2;
  localparam logic [RamAddrWidth-1:0] LastRamAddr = RamAddrWidth'(RamDepth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [WordWidth-1:0] word_t;

  if ((Depth % 2) != 0 || Depth < 16) begin : gen_depth_check
    $error("lmj_fifo_sram needs an even depth of at least 16, got %0d", Depth);
  end

  // odd entry waiting for its partner
  logic pair_valid_q;
  T pair_data_q;

  // words waiting for the ram port
  word_t queue_data_q[QueueDepth];
  logic [1:0] queue_count_q;

  // ram state
  logic [RamAddrWidth-1:0] ram_write_addr_q;
  logic [RamAddrWidth-1:0] ram_read_addr_q;
  logic [RamCountWidth-1:0] ram_words_q;
  logic read_pending_q;
  word_t ram_rdata;
  logic ram_req;
  logic [RamAddrWidth-1:0] ram_addr;
  logic ram_ecc_single;
  logic ram_ecc_double;

  // output entries
  T head_data_q[HeadDepth];
  logic [HeadDepth-1:0] head_error_q;
  logic [HeadDepth-1:0] head_first_q;
  logic [HeadPtrWidth-1:0] head_write_ptr_q;
  logic [HeadPtrWidth-1:0] head_read_ptr_q;
  logic [HeadCountWidth-1:0] head_count_q;

  logic [CountWidth-1:0] count_q;

  logic push;
  logic pop;
  logic middle_empty;
  logic [HeadCountWidth:0] head_free;
  logic [HeadCountWidth+1:0] head_claimed;
  logic can_read;
  logic can_write;
  logic do_read;
  logic do_write;
  logic pair_to_head;
  logic input_to_head;
  logic input_to_pair;
  logic input_to_queue;
  logic [1:0] head_pushes;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  assign in_ready_o = (count_q != FullCount)
                    && !(pair_valid_q && (queue_count_q == 2'(QueueDepth)));
  assign out_valid_o = (head_count_q != '0);
  assign out_data_o = head_data_q[head_read_ptr_q];
  assign count_o = count_q;

  // ram port arbitration
  assign middle_empty = (ram_words_q == '0) && (queue_count_q == '0) && !read_pending_q;
  assign head_free = (HeadCountWidth + 1)'(HeadDepth) - (HeadCountWidth + 1)'(head_count_q);
  assign head_claimed = (HeadCountWidth + 2)'(head_count_q)
                      + (HeadCountWidth + 2)'({read_pending_q, 1'b0})
                      + (HeadCountWidth + 2)'(2);
  assign can_read = (ram_words_q != '0) && (head_claimed <= (HeadCountWidth + 2)'(HeadDepth));
  assign can_write = (queue_count_q != '0);

  // a full queue blocks the input, so it goes first
  assign do_write = can_write && (!can_read || (queue_count_q == 2'(QueueDepth)));
  assign do_read = can_read && !do_write;

  assign ram_req = do_read || do_write;
  assign ram_addr = do_write ? ram_write_addr_q : ram_read_addr_q;

  // entry routing, oldest first
  always_comb begin
    pair_to_head   = 1'b0;
    input_to_head  = 1'b0;
    input_to_pair  = 1'b0;
    input_to_queue = 1'b0;
    if (middle_empty) begin
      if (pair_valid_q) begin
        pair_to_head = (head_free != '0);
        if (push) begin
          if (head_free >= (HeadCountWidth + 1)'(2)) begin
            input_to_head = 1'b1;
          end else if (pair_to_head) begin
            input_to_pair = 1'b1;
          end else begin
            input_to_queue = 1'b1;
          end
        end
      end else if (push) begin
        if (head_free != '0) begin
          input_to_head = 1'b1;
        end else begin
          input_to_pair = 1'b1;
        end
      end
    end else if (push) begin
      if (pair_valid_q) begin
        input_to_queue = 1'b1;
      end else begin
        input_to_pair = 1'b1;
      end
    end
  end

  assign head_pushes = read_pending_q ? 2'd2 : 2'(pair_to_head) + 2'(input_to_head);

  lmj_ram_sp #(
      .Width(WordWidth),
      .Depth(RamDepth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (ram_req),
      .we_i        (do_write),
      .addr_i      (ram_addr),
      .wdata_i     (queue_data_q[0]),
      .rdata_o     (ram_rdata),
      .ecc_single_o(ram_ecc_single),
      .ecc_double_o(ram_ecc_double)
  );

  // control state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
      queue_count_q <= '0;
      ram_write_addr_q <= '0;
      ram_read_addr_q <= '0;
      ram_words_q <= '0;
      read_pending_q <= 1'b0;
      head_write_ptr_q <= '0;
      head_read_ptr_q <= '0;
      head_count_q <= '0;
      count_q <= '0;
    end else if (flush_i) begin
      pair_valid_q <= 1'b0;
      queue_count_q <= '0;
      ram_write_addr_q <= '0;
      ram_read_addr_q <= '0;
      ram_words_q <= '0;
      read_pending_q <= 1'b0;
      head_write_ptr_q <= '0;
      head_read_ptr_q <= '0;
      head_count_q <= '0;
      count_q <= '0;
    end else begin
      if (input_to_pair) begin
        pair_valid_q <= 1'b1;
      end else if (pair_to_head || input_to_queue) begin
        pair_valid_q <= 1'b0;
      end

      queue_count_q <= queue_count_q + 2'(input_to_queue) - 2'(do_write);

      if (do_write) begin
        ram_write_addr_q <= (ram_write_addr_q == LastRamAddr) ? '0 : ram_write_addr_q + 1'b1;
      end
      if (do_read) begin
        ram_read_addr_q <= (ram_read_addr_q == LastRamAddr) ? '0 : ram_read_addr_q + 1'b1;
      end
      ram_words_q <= ram_words_q + RamCountWidth'(do_write) - RamCountWidth'(do_read);
      read_pending_q <= do_read;

      head_write_ptr_q <= head_write_ptr_q + HeadPtrWidth'(head_pushes);
      if (pop) begin
        head_read_ptr_q <= head_read_ptr_q + 1'b1;
      end
      head_count_q <= head_count_q + HeadCountWidth'(head_pushes) - HeadCountWidth'(pop);

      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // data without reset
  always_ff @(posedge clk_i) begin
    if (input_to_pair) begin
      pair_data_q <= in_data_i;
    end

    if (do_write) begin
      queue_data_q[0] <= queue_data_q[1];
    end
    if (input_to_queue) begin
      queue_data_q[(queue_count_q==2'd2||(queue_count_q==2'd1&&!do_write))?1 : 0] <= {
        in_data_i, pair_data_q
      };
    end

    if (read_pending_q) begin
      head_data_q[head_write_ptr_q] <= ram_rdata[EntryWidth-1:0];
      head_data_q[head_write_ptr_q+1'b1] <= ram_rdata[WordWidth-1:EntryWidth];
    end else if (pair_to_head) begin
      head_data_q[head_write_ptr_q] <= pair_data_q;
      if (input_to_head) begin
        head_data_q[head_write_ptr_q+1'b1] <= in_data_i;
      end
    end else if (input_to_head) begin
      head_data_q[head_write_ptr_q] <= in_data_i;
    end
  end

  // Both entries of a ram word read with an uncorrectable error are marked. The older one also
  // carries the event, so a reader that reports at the pop counts each ram read once. The check
  // flags come a clock after the data, so the marks of a word that just landed are read directly.
  logic landed_q;
  logic landed_flushed_q;
  logic [HeadPtrWidth-1:0] landed_ptr_q;
  logic landed_error;
  logic [HeadDepth-1:0] head_live;
  logic [HeadDepth-1:0] head_pending;

  for (genvar entry = 0; entry < HeadDepth; entry++) begin : gen_head_live
    logic [HeadPtrWidth-1:0] offset;
    assign offset = HeadPtrWidth'(entry) - head_read_ptr_q;
    assign head_live[entry] = (HeadCountWidth'(offset) < head_count_q);
  end

  assign head_pending = head_live & head_first_q;
  assign landed_error = landed_q && !landed_flushed_q && ram_ecc_double;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      landed_q <= 1'b0;
      landed_flushed_q <= 1'b0;
      landed_ptr_q <= '0;
      head_error_q <= '0;
      head_first_q <= '0;
    end else begin
      landed_q <= read_pending_q;
      landed_flushed_q <= read_pending_q && flush_i;
      landed_ptr_q <= head_write_ptr_q;
      if (read_pending_q) begin
        head_error_q[head_write_ptr_q] <= 1'b0;
        head_error_q[head_write_ptr_q+1'b1] <= 1'b0;
        head_first_q[head_write_ptr_q] <= 1'b0;
        head_first_q[head_write_ptr_q+1'b1] <= 1'b0;
      end else begin
        if (pair_to_head || input_to_head) begin
          head_error_q[head_write_ptr_q] <= 1'b0;
          head_first_q[head_write_ptr_q] <= 1'b0;
        end
        if (pair_to_head && input_to_head) begin
          head_error_q[head_write_ptr_q+1'b1] <= 1'b0;
          head_first_q[head_write_ptr_q+1'b1] <= 1'b0;
        end
      end
      if (landed_error && !flush_i) begin
        head_error_q[landed_ptr_q] <= 1'b1;
        head_error_q[landed_ptr_q+1'b1] <= 1'b1;
        head_first_q[landed_ptr_q] <= !(pop && head_read_ptr_q == landed_ptr_q);
      end
    end
  end

  assign out_error_o = head_error_q[head_read_ptr_q] || (landed_error
                     && (head_read_ptr_q == landed_ptr_q || head_read_ptr_q == landed_ptr_q + 1'b1));
  assign out_error_first_o = head_first_q[head_read_ptr_q]
                           || (landed_error && head_read_ptr_q == landed_ptr_q);
  assign error_dropped_o = (flush_i && ((head_pending != '0) || landed_error))
                         || (landed_q && landed_flushed_q && ram_ecc_double);

  assign ecc_single_o = ram_ecc_single;
  assign ecc_double_o = ram_ecc_double;

`ifndef SYNTHESIS
  assert_head_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_count_q <= HeadCountWidth'(HeadDepth))
  else $error("fifo head past its depth");

  assert_ram_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_words_q <= RamCountWidth'(RamDepth))
  else $error("fifo ram past its depth");

  assert_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_pending_q |-> head_free >= (HeadCountWidth + 1)'(2))
  else $error("ram data arrived without room in the head");

  assert_bypass_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (pair_to_head || input_to_head) |-> !read_pending_q && (ram_words_q == '0))
  else $error("entry passed older entries in the ram");

  assert_count_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) == 32'(head_count_q) + 32'(pair_valid_q) + 2 * 32'(queue_count_q)
                    + 2 * 32'(ram_words_q) + 2 * 32'(read_pending_q))
  else $error("fifo count does not match its stages");

  assert_full_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == FullCount) |-> !in_ready_o)
  else $error("full fifo raised in_ready");

  assert_empty_no_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == '0) |-> !out_valid_o)
  else $error("empty fifo raised out_valid");

  assert_first_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_error_first_o |-> out_error_o)
  else $error("entry carries an error event without its mark");

  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("fifo output changed while stalled");
`endif

endmodule
