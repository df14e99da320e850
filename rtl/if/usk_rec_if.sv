// =============================================================================
// usk_rec_if.sv : record entries into the queue and DMA
// =============================================================================

interface usk_rec_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic           valid;
  logic           ready;
  usk_rec_entry_t data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
  modport mon(input valid, input data, input ready);

endinterface
