// =============================================================================
// usk_beat_if.sv : pixel beat stream between pixel stages
// =============================================================================

interface usk_beat_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic      valid;
  logic      ready;
  usk_beat_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
