// =============================================================================
// usk_slot_if.sv : in-flight slot table and slot release
// =============================================================================

// The DMA raises release_valid for one cycle once a frame's frame-end record
// has been written or discarded and every write of the frame has its response.
interface usk_slot_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  usk_slot_t [ SLOTS-1:0] info;
  logic                   release_valid;
  logic      [SLOT_W-1:0] release_slot;

  modport ctx(output info, input release_valid, input release_slot);
  modport user(input info);
  modport dma(input info, output release_valid, output release_slot);

endinterface
