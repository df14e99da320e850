// =============================================================================
// usk_fakeram_model.sv : simulation model of a fakeram7 macro
// =============================================================================

module usk_fakeram_model #(
    parameter int unsigned BITS  = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [         BITS-1:0] wd_in,
    output logic [         BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[DEPTH];

  // The output holds while the macro is idle. A write leaves it unknown, so
  // that no caller can depend on read-during-write data.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
