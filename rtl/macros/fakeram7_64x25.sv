module fakeram7_64x25 (
    output logic [24:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [24:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  // the injection task below is a second writer, used only by testbenches
  // verilator lint_off MULTIDRIVEN
  logic [24:0] memory_q[64];
  // verilator lint_on MULTIDRIVEN

  // a write replaces the word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
  end

  // read data is known only after a read
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // error injection, called only by testbenches
  task automatic flip_bit(input logic [5:0] addr, input logic [4:0] index);
    memory_q[addr][index] <= ~memory_q[addr][index];
  endtask

endmodule
