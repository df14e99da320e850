// =============================================================================
// usk_axi_rd_if.sv : AXI4 read channels of the relabel engine
// =============================================================================

interface usk_axi_rd_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic [  AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [           7:0] arlen;
  logic [           2:0] arsize;
  logic [           1:0] arburst;
  logic [           3:0] arcache;
  logic [           2:0] arprot;
  logic                  arvalid;
  logic                  arready;

  logic [  AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [           1:0] rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  modport mgr(
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arcache,
      output arprot,
      output arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      output rready
  );
  modport sub(
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arcache,
      input arprot,
      input arvalid,
      output arready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output rvalid,
      input rready
  );
  modport mon(
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arcache,
      input arprot,
      input arvalid,
      input arready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input rvalid,
      input rready
  );

endinterface
