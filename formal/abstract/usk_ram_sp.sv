// =============================================================================
// usk_ram_sp.sv : single-port RAM for the table proofs
// =============================================================================

// Behaves as the wrapper's register array, with packed words that the proof
// harness can name
module usk_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  logic [DEPTH-1:0][WIDTH-1:0] mem;

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
        rdata     <= 'x;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
