// =============================================================================
// usk_err_if.sv : error events into the error log
// =============================================================================

// The log never pushes back. A source raises valid for one cycle per event.
interface usk_err_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic     valid;
  usk_err_t err;

  modport src(output valid, output err);
  modport dst(input valid, input err);

endinterface
