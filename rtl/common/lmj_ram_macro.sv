module lmj_ram_macro #(
    parameter int unsigned MacroIndex = 0,
    localparam int unsigned Depth = lmj_ram_pkg::SpDepth[MacroIndex],
    localparam int unsigned Width = lmj_ram_pkg::SpWidth[MacroIndex],
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Every macro sits in a block of the same name, so a testbench reaches any model by one path.
  case (MacroIndex)
    0: begin : gen_macro
      fakeram7_2048x39 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    1: begin : gen_macro
      fakeram7_256x256 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    2: begin : gen_macro
      fakeram7_256x32 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    3: begin : gen_macro
      fakeram7_256x34 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    4: begin : gen_macro
      fakeram7_128x64 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    5: begin : gen_macro
      fakeram7_64x21 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    6: begin : gen_macro
      fakeram7_64x25 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    7: begin : gen_macro
      fakeram7_64x256 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    8: begin : gen_macro
      fakeram7_64x28 u_macro (
          .rd_out (rdata_o),
          .addr_in(addr_i),
          .we_in  (we_i),
          .wd_in  (wdata_i),
          .clk    (clk_i),
          .ce_in  (req_i)
      );
    end
    default:
    begin : gen_unknown
      $error("no single port macro at index %0d", MacroIndex);
    end
  endcase

endmodule
