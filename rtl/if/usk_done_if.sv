// =============================================================================
// usk_done_if.sv : finished components from feature store to filter
// =============================================================================

interface usk_done_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic      valid;
  logic      ready;
  usk_done_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
