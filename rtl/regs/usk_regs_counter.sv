// =============================================================================
// usk_regs_counter.sv : event counter cleared by a register write
// =============================================================================

module usk_regs_counter #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned STEP_W   = 1,
    parameter bit          SATURATE = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic [STEP_W-1:0] step,
    output logic [ WIDTH-1:0] value
);

  // The clear comes first, so an event in the cycle of a clear counts as one.
  logic [WIDTH-1:0] start;
  logic [  WIDTH:0] sum;

  assign start = clear ? '0 : value;
  assign sum   = {1'b0, start} + (WIDTH + 1)'(step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= '0;
    end else if (SATURATE && sum[WIDTH]) begin
      value <= '1;
    end else begin
      value <= sum[WIDTH-1:0];
    end
  end

endmodule
