// =============================================================================
// usk_dma_skid.sv : bypass buffer with registered ready
// =============================================================================

module usk_dma_skid #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             full;
  logic [WIDTH-1:0] held;

  // A word passes straight through while the buffer is empty, and is kept
  // only when the output does not take it.
  assign in_ready  = !full && rst_n;
  assign out_valid = full || in_valid;
  assign out_data  = full ? held : in_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
    end else if (full) begin
      full <= !out_ready;
    end else begin
      full <= in_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!full) held <= in_data;
  end

endmodule
