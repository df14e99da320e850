// =============================================================================
// usk_ram_sp_macro.sv : one ASAP7 single-port RAM macro tile
// =============================================================================

module usk_ram_sp_macro #(
    parameter int unsigned MACRO   = 0,
    parameter int unsigned MACRO_W = 21,
    parameter int unsigned MACRO_D = 64
) (
    input  logic                       clk,
    input  logic                       ce,
    input  logic                       we,
    input  logic [$clog2(MACRO_D)-1:0] addr,
    input  logic [        MACRO_W-1:0] wdata,
    output logic [        MACRO_W-1:0] rdata
);

  // ===========================================================================
  // Macro by index, in the order of usk_ram_sp
  // ===========================================================================
  case (MACRO)
    0: begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    1: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    2: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    3: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    4: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    5: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    6: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    7: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    default:
    begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endcase

endmodule
