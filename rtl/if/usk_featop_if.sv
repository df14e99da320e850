// =============================================================================
// usk_featop_if.sv : feature operations from labeler to store
// =============================================================================

interface usk_featop_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic        valid;
  logic        ready;
  usk_featop_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
