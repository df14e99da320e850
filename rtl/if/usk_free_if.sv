// =============================================================================
// usk_free_if.sv : labels returned to the free lists
// =============================================================================

interface usk_free_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic               valid;
  logic               ready;
  logic [LABEL_W-1:0] label;

  modport src(output valid, output label, input ready);
  modport dst(input valid, input label, output ready);
  modport mon(input valid, input label, input ready);

endinterface
