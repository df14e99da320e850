// =============================================================================
// usk_axi_wr_if.sv : AXI4 write channels of the record manager
// =============================================================================

interface usk_axi_wr_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  logic [  AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [           7:0] awlen;
  logic [           2:0] awsize;
  logic [           1:0] awburst;
  logic [           3:0] awcache;
  logic [           2:0] awprot;
  logic                  awvalid;
  logic                  awready;

  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;

  logic [  AXI_ID_W-1:0] bid;
  logic [           1:0] bresp;
  logic                  bvalid;
  logic                  bready;

  modport mgr(
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awcache,
      output awprot,
      output awvalid,
      input awready,
      output wdata,
      output wstrb,
      output wlast,
      output wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      output bready
  );
  modport sub(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awvalid,
      output awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      output wready,
      output bid,
      output bresp,
      output bvalid,
      input bready
  );
  modport mon(
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awvalid,
      input awready,
      input wdata,
      input wstrb,
      input wlast,
      input wvalid,
      input wready,
      input bid,
      input bresp,
      input bvalid,
      input bready
  );

endinterface
