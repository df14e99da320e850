// =============================================================================
// usk_relabel.sv : relabel engine, provisional to final label image
// =============================================================================

module usk_relabel
  import usk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frames in flight, their frame-end records and their publication
          usk_slot_if.user              slots,
          usk_rec_if.mon                rec,
    input logic                         release_valid,
    input logic            [SLOT_W-1:0] release_slot,
    input logic                         publish_valid,
    input logic            [SLOT_W-1:0] publish_slot,

    // Label image and remap bursts taken by the write arbiter
    input logic              limg_start_valid,
    input logic [SLOT_W-1:0] limg_start_slot,

    // Remap table and label image reads
    usk_axi_rd_if.mgr axi_rd,

    // Final-image bursts, each with all its beats buffered, and their responses
    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [           7:0] aw_len,
    output logic                  w_valid,
    input  logic                  w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_last,
    input  logic                  b_valid,
    input  logic [           1:0] b_resp,
    output logic                  b_expect,

    // Job ends per camera, queue level and log entries
    output usk_relabel_stat_t [       CAMERAS-1:0] stat,
    output logic              [RELABEL_JOBS_W-1:0] jobs_held,
           usk_err_if.src                          err
);

  // Port list only; the engine follows
  assign axi_rd.arid    = RELABEL_ID;
  assign axi_rd.araddr  = '0;
  assign axi_rd.arlen   = '0;
  assign axi_rd.arsize  = 3'd4;
  assign axi_rd.arburst = 2'b01;
  assign axi_rd.arcache = 4'b0011;
  assign axi_rd.arprot  = 3'b000;
  assign axi_rd.arvalid = 1'b0;
  assign axi_rd.rready  = 1'b0;
  assign aw_valid       = 1'b0;
  assign aw_addr        = '0;
  assign aw_len         = '0;
  assign w_valid        = 1'b0;
  assign w_data         = '0;
  assign w_strb         = '0;
  assign w_last         = 1'b0;
  assign b_expect       = 1'b0;
  assign stat           = '0;
  assign jobs_held      = '0;
  assign err.valid      = 1'b0;
  assign err.err        = '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, slots.info, rec.valid, rec.ready, rec.data, release_valid, release_slot,
                           publish_valid, publish_slot, limg_start_valid, limg_start_slot,
                           axi_rd.arready, axi_rd.rid, axi_rd.rdata, axi_rd.rresp, axi_rd.rlast,
                           axi_rd.rvalid, aw_ready, w_ready, b_valid, b_resp};
  // verilator lint_on UNUSEDSIGNAL

endmodule
