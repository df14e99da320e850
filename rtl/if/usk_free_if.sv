// =============================================================================
// usk_free_if.sv : labels returned to the free lists
// =============================================================================

// Up to DONE_LANES completed roots a transfer, in any lanes. ready takes
// every valid lane at once and does not depend on valid.
interface usk_free_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic [DONE_LANES-1:0]              valid;
  logic                               ready;
  logic [DONE_LANES-1:0][LABEL_W-1:0] label;

  modport src(output valid, output label, input ready);
  modport dst(input valid, input label, output ready);
  modport mon(input valid, input label, input ready);

endinterface
