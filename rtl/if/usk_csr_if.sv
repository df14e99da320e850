// =============================================================================
// usk_csr_if.sv : internal register bus for units that own storage
// =============================================================================

// The host holds req and its fields until the device answers with a one-cycle
// ack. rdata and err are valid with ack.
interface usk_csr_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic                  req;
  logic                  write;
  logic [CSR_ADDR_W-1:0] addr;
  logic [CSR_DATA_W-1:0] wdata;
  logic [CSR_DATA_W-1:0] rdata;
  logic                  ack;
  logic                  err;

  modport host(
      output req,
      output write,
      output addr,
      output wdata,
      input rdata,
      input ack,
      input err
  );
  modport dev(
      input req,
      input write,
      input addr,
      input wdata,
      output rdata,
      output ack,
      output err
  );
  modport mon(input req, input write, input addr, input wdata, input rdata, input ack, input err);

endinterface
