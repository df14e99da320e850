// =============================================================================
// usk_fifo_flop.sv : first-word-fall-through FIFO in flops
// =============================================================================

module usk_fifo_flop #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned DEPTH    = 4,
    parameter bit          CREDITED = 1'b0
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  logic [WIDTH-1:0] mem       [DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic             space;
  logic             push;
  logic             pop;

  assign pop       = out_valid && out_ready;
  assign push      = in_valid && in_ready;
  assign in_ready  = CREDITED ? space : space || pop;
  assign out_valid = count != '0;
  assign out_data  = mem[read_ptr];

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  // space is a register so that in_ready depends on out_ready only when full,
  // and it stays low in reset. A CREDITED writer holds a credit for every
  // entry and never pushes into a full FIFO, so there in_ready is space alone
  // and out_ready stays off the write enables.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
      space     <= 1'b0;
    end else begin
      if (push) write_ptr <= write_ptr == LAST ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr == LAST ? '0 : read_ptr + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
      space <= count + COUNT_W'(push) - COUNT_W'(pop) < COUNT_W'(DEPTH);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (push) mem[write_ptr] <= in_data;
  end

endmodule
