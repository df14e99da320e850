// =============================================================================
// usk_run_if.sv : run stream from run encoder to labeler
// =============================================================================

interface usk_run_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic         valid;
  logic         ready;
  usk_runbeat_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
