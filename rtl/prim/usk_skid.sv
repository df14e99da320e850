// =============================================================================
// usk_skid.sv : two-entry skid buffer with registered ready
// =============================================================================

module usk_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             push;
  logic             pop;
  logic             skid_valid;
  logic [WIDTH-1:0] skid_data;
  logic             out_load;

  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign out_load = pop || !out_valid;

  // ===========================================================================
  // Control
  // ===========================================================================
  // in_ready is low during reset, so nothing is taken before the buffer is
  // known empty.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
      in_ready   <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid  <= skid_valid || push;
        skid_valid <= 1'b0;
        in_ready   <= 1'b1;
      end else if (push) begin
        skid_valid <= 1'b1;
        in_ready   <= 1'b0;
      end else begin
        in_ready <= !skid_valid;
      end
    end
  end

  // ===========================================================================
  // Data
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (out_load) out_data <= skid_valid ? skid_data : in_data;
    if (push && !out_load) skid_data <= in_data;
  end

endmodule
