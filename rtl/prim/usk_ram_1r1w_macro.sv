// =============================================================================
// usk_ram_1r1w_macro.sv : one ASAP7 register-file macro tile
// =============================================================================

module usk_ram_1r1w_macro #(
    parameter int unsigned MACRO   = 0,
    parameter int unsigned MACRO_W = 46,
    parameter int unsigned MACRO_D = 32
) (
    input  logic                       clk,
    input  logic                       re,
    input  logic [$clog2(MACRO_D)-1:0] raddr,
    output logic [        MACRO_W-1:0] rdata,
    input  logic                       we,
    input  logic [$clog2(MACRO_D)-1:0] waddr,
    input  logic [        MACRO_W-1:0] wdata
);

  // Pins follow the LEF and Liberty views, which give every register file a
  // read and a write port. The platform's Verilog header for the 64x64 size
  // shows single-port pins instead and is not used.

  // The mask input is tied high, because the wrapper writes whole words.
  localparam logic [MACRO_W-1:0] FULL_MASK = '1;

  // ===========================================================================
  // Macro by index, in the order of usk_ram_1r1w
  // ===========================================================================
  case (MACRO)
    0: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FULL_MASK)
      );
    end
    default:
    begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FULL_MASK)
      );
    end
  endcase

endmodule
