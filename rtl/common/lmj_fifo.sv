module lmj_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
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
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned EntryBits = $bits(T);
  localparam int unsigned FlopLimitBits = 4096;

  if (Depth < 1) begin : gen_depth_check
    $error("lmj_fifo needs a depth of at least one");
  end

  // deep fifos go to ram with two entries a word
  if (Depth * EntryBits > FlopLimitBits) begin : gen_sram
    // A FIFO reached through this wrapper has no event outputs, so its memory errors are
    // corrected but not counted. Units that must report them instantiate lmj_fifo_sram.
    logic ecc_single;
    logic ecc_double;
    logic out_error;
    logic out_error_first;
    logic error_dropped;

    lmj_fifo_sram #(
        .T    (T),
        .Depth(Depth)
    ) u_fifo_sram (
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
        .out_error_o(out_error),
        .out_error_first_o(out_error_first),
        .error_dropped_o(error_dropped),
        .ecc_single_o(ecc_single),
        .ecc_double_o(ecc_double)
    );

    logic unused_ecc;
    assign unused_ecc = ^{ecc_single, ecc_double, out_error, out_error_first, error_dropped};
  end else begin : gen_flops
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
    localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
    localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

    T storage_q[Depth];
    logic [PtrWidth-1:0] write_ptr_q;
    logic [PtrWidth-1:0] read_ptr_q;
    logic [CountWidth-1:0] count_q;
    logic push;
    logic pop;

    assign in_ready_o = (count_q != FullCount);
    assign out_valid_o = (count_q != '0);
    assign push = in_valid_i && in_ready_o;
    assign pop = out_valid_o && out_ready_i;
    // a depth short of a power of two is read through a compare per entry
    if (Depth == 2 ** PtrWidth) begin : gen_index_read
      assign out_data_o = storage_q[read_ptr_q];
    end else begin : gen_compare_read
      always_comb begin
        out_data_o = storage_q[0];
        for (int unsigned index = 1; index < Depth; index++) begin
          if (read_ptr_q == PtrWidth'(index)) begin
            out_data_o = storage_q[index];
          end
        end
      end
    end
    assign count_o = count_q;

    // pointers and count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        count_q <= '0;
      end else if (flush_i) begin
        write_ptr_q <= '0;
        read_ptr_q <= '0;
        count_q <= '0;
      end else begin
        if (push) begin
          write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
        end
        if (pop) begin
          read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
        end
        if (push && !pop) begin
          count_q <= count_q + 1'b1;
        end else if (pop && !push) begin
          count_q <= count_q - 1'b1;
        end
      end
    end

    // storage without reset
    always_ff @(posedge clk_i) begin
      if (push && !flush_i) begin
        storage_q[write_ptr_q] <= in_data_i;
      end
    end

`ifndef SYNTHESIS
    assert_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount)
    else $error("fifo count past its depth");
`endif
  end

`ifndef SYNTHESIS
  assert_full_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (count_o == CountWidth'(Depth)) |-> !in_ready_o)
  else $error("full fifo raised in_ready");

  assert_empty_no_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == '0) |-> !out_valid_o)
  else $error("pop from an empty fifo");

  assert_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i && !flush_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("fifo output changed while stalled");

  assert_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      flush_i
  ) && $past(
      rst_ni
  ) |-> count_o == $past(
      count_o
  ) + CountWidth'($past(
      in_valid_i && in_ready_o
  )) - CountWidth'($past(
      out_valid_o && out_ready_i
  )))
  else $error("fifo count does not follow pushes and pops");
`endif

endmodule
