// =============================================================================
// usk_fakeregfile_model.sv : simulation model of a fakeregfile macro
// =============================================================================

module usk_fakeregfile_model #(
    parameter int unsigned BITS  = 64,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [         BITS-1:0] rdata_out,
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [         BITS-1:0] wdata_in,
    input  logic [         BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  // A read on the edge of a write to the same word returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
