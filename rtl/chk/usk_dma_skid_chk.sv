// =============================================================================
// usk_dma_skid_chk.sv : handshake and order checks for usk_dma_skid
// =============================================================================

module usk_dma_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic push;
  logic pop;
  int   held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  default clocking @(posedge clk);
  endclocking
  // Reset is taken as the flops sample it, as in the other checkers
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) held <= 0;
    else held <= held + int'(push) - int'(pop);
  end

  a_one_entry :
  assert property (held <= 1)
  else $error("usk_dma_skid: more than one word held");

  a_ready_when_empty :
  assert property (held == 0 |-> in_ready)
  else $error("usk_dma_skid: not ready while empty");

  a_full_not_ready :
  assert property (held != 0 |-> !in_ready && out_valid)
  else $error("usk_dma_skid: held word not offered, or ready while full");

  a_no_underflow :
  assert property (pop |-> held != 0 || push)
  else $error("usk_dma_skid: word taken that was never pushed");

  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("usk_dma_skid: output changed before it was taken");

  // ===========================================================================
  // Data order
  // ===========================================================================
  // Compared with ===, because writers may push words with unknown don't-care
  // fields.
  logic [WIDTH-1:0] stored;

  always_ff @(posedge clk) begin
    if (push && !(pop && held == 0)) stored <= in_data;
  end

  a_stored_out :
  assert property (held != 0 |-> out_data === stored)
  else $error("usk_dma_skid: held word changed");

  a_pass_through :
  assert property (held == 0 && pop |-> out_data === in_data)
  else $error("usk_dma_skid: word passed through changed");

endmodule
