// =============================================================================
// usk_ram_1r1w.sv : one-read one-write RAM keeping its first words
// =============================================================================

// Words below KEPT behave as the wrapper's register array, and a read of any
// word above them returns a free value, which only widens what the proof
// covers. A RAM of at most KEPT words is therefore exact. The record queue
// of the completion writes its RAM in address order from reset, so a bounded
// proof that ends before its KEPT-th RAM write sees no free value either.
module usk_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata
);

  localparam int unsigned KEPT = DEPTH < 32 ? DEPTH : 32;

  logic [ KEPT-1:0][WIDTH-1:0] mem;
  // Left undriven, so the proof script makes it a free input
  logic [WIDTH-1:0]            unknown;

  always_ff @(posedge clk) begin
    if (we && 32'(waddr) < KEPT) mem[waddr] <= wdata;
    if (re) rdata <= 32'(raddr) < KEPT ? mem[raddr] : unknown;
  end

endmodule
