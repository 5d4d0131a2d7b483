module fakeregfile_64x64 (
    output logic [63:0] rdata_out,
    input  logic [ 5:0] raddr_in,
    input  logic        ren_in,
    input  logic [63:0] wdata_in,
    input  logic [ 5:0] waddr_in,
    input  logic        wen_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        wclk
);

  // the injection task below is a second writer, used only by testbenches
  // verilator lint_off MULTIDRIVEN
  logic [63:0] memory_q[64];
  // verilator lint_on MULTIDRIVEN

  // masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // a read of the word being written returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // error injection, called only by testbenches
  task automatic flip_bit(input logic [5:0] addr, input logic [5:0] index);
    memory_q[addr][index] <= ~memory_q[addr][index];
  endtask

endmodule
