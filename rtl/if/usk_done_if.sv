// =============================================================================
// usk_done_if.sv : finished components from feature store to filter
// =============================================================================

// Up to DONE_LANES results a transfer, lane 0 first in stream order. valid[1]
// is set only together with valid[0], and a frame end goes alone in lane 0.
// ready takes every valid lane at once and does not depend on valid.
interface usk_done_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic      [DONE_LANES-1:0] valid;
  logic                       ready;
  usk_done_t [DONE_LANES-1:0] data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
