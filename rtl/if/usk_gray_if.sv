// =============================================================================
// usk_gray_if.sv : gray stage output with derived sources
// =============================================================================

interface usk_gray_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic           valid;
  logic           ready;
  usk_gray_beat_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
