module lmj_regfile_macro #(
    parameter int unsigned MacroIndex = 0,
    localparam int unsigned Depth = lmj_ram_pkg::RfDepth[MacroIndex],
    localparam int unsigned Width = lmj_ram_pkg::RfWidth[MacroIndex],
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rd_req_i,
    input  logic [AddrWidth-1:0] rd_addr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 wr_req_i,
    input  logic [AddrWidth-1:0] wr_addr_i,
    input  logic [    Width-1:0] wdata_i
);

  // Every macro sits in a block of the same name, so a testbench reaches any model by one path.
  case (MacroIndex)
    0: begin : gen_macro
      fakeregfile_128x64 u_macro (
          .rdata_out(rdata_o),
          .raddr_in (rd_addr_i),
          .ren_in   (rd_req_i),
          .wdata_in (wdata_i),
          .waddr_in (wr_addr_i),
          .wen_in   (wr_req_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end
    1: begin : gen_macro
      fakeregfile_64x64 u_macro (
          .rdata_out(rdata_o),
          .raddr_in (rd_addr_i),
          .ren_in   (rd_req_i),
          .wdata_in (wdata_i),
          .waddr_in (wr_addr_i),
          .wen_in   (wr_req_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end
    2: begin : gen_macro
      fakeregfile_32x46 u_macro (
          .rdata_out(rdata_o),
          .raddr_in (rd_addr_i),
          .ren_in   (rd_req_i),
          .wdata_in (wdata_i),
          .waddr_in (wr_addr_i),
          .wen_in   (wr_req_i),
          .wmask_in ({Width{1'b1}}),
          .rclk     (clk_i),
          .wclk     (clk_i)
      );
    end
    default:
    begin : gen_unknown
      $error("no regfile macro at index %0d", MacroIndex);
    end
  endcase

endmodule
