// =============================================================================
// usk_mutant_m012_ring_fv.sv : issue unit surroundings inside the record DMA
// =============================================================================

module usk_mutant_m012_ring_fv
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned LIMG_PORTS  = 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          rec_valid,
    input usk_rec_entry_t                                rec_data,
    input usk_cam_cfg_t   [   CAMERAS-1:0]               cam_cfg,
    input usk_slot_t      [     SLOTS-1:0]               slot_info,
    input logic                                          awready,
    input logic                                          wready,
    input logic                                          bvalid,
    input logic           [  AXI_ID_W-1:0]               bid,
    input logic           [           1:0]               bresp,
    input logic           [LIMG_PORTS-1:0]               limg_aw_valid,
    input logic           [LIMG_PORTS-1:0][AXI_ID_W-1:0] limg_aw_id,
    input logic           [LIMG_PORTS-1:0][         7:0] limg_aw_len,
    input logic           [LIMG_PORTS-1:0]               limg_w_valid,
    input logic           [LIMG_PORTS-1:0]               limg_w_last,
    input logic           [     SLOTS-1:0]               limg_done
);

  // Reset in the first cycle, free afterwards
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // ===========================================================================
  // Record DMA with free ports
  // ===========================================================================
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_axi_wr_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Outputs beyond the checked ones stay open
  /* verilator lint_off UNUSEDSIGNAL */
  usk_cam_stat_t [   CAMERAS-1:0] cam_stat;
  logic          [   CAMERAS-1:0] cam_trunc_pub;
  logic          [LIMG_PORTS-1:0] limg_aw_ready;
  logic          [LIMG_PORTS-1:0] limg_w_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rec.valid   = rec_valid;
  assign rec.data    = rec_data;
  assign slots.info  = slot_info;
  assign axi.awready = awready;
  assign axi.wready  = wready;
  assign axi.bvalid  = bvalid;
  assign axi.bid     = bid;
  assign axi.bresp   = bresp;

  usk_record_dma #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .LIMG_PORTS (LIMG_PORTS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rec             (rec),
      .axi             (axi),
      .cam_cfg         (cam_cfg),
      .cam_stat        (cam_stat),
      .cam_trunc_pub   (cam_trunc_pub),
      .slots           (slots),
      .err             (err),
      .limg_aw_valid   (limg_aw_valid),
      .limg_aw_ready   (limg_aw_ready),
      .limg_aw_id      (limg_aw_id),
      .limg_aw_addr    ('0),
      .limg_aw_len     (limg_aw_len),
      .limg_aw_slot    ('0),
      .limg_w_valid    (limg_w_valid),
      .limg_w_ready    (limg_w_ready),
      .limg_w_data     ('0),
      .limg_w_strb     ('0),
      .limg_w_last     (limg_w_last),
      .limg_done       (limg_done),
      .relabel_aw_valid(1'b0),
      .relabel_aw_addr ('0),
      .relabel_aw_len  ('0),
      .relabel_w_valid (1'b0),
      .relabel_w_data  ('0),
      .relabel_w_strb  ('0),
      .relabel_w_last  (1'b0)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The issue proof takes these as the behaviour of the ring and the wiring
  // to the arbiter: a credit is reserved only with room, the record follows
  // one cycle later, and writer 0 of the arbiter is the issue unit.
  logic reserve_past;

  always_ff @(posedge clk) reserve_past <= rst_n && u_dut.u_issue.reserve;

  always_comb begin
    assert (!u_dut.u_issue.reserve || u_dut.u_issue.room);
    if (!initial_cycle) assert (u_dut.u_issue.in_valid == reserve_past);
    assert (u_dut.u_arb.aw_valid[0] == u_dut.u_issue.aw_valid);
    assert (u_dut.u_arb.w_valid[0] == u_dut.u_issue.w_valid);
    assert (u_dut.u_arb.w_last[0] == u_dut.u_issue.w_last);
    assert (u_dut.u_issue.aw_ready == u_dut.u_arb.aw_ready[0]);
    assert (u_dut.u_issue.w_ready == u_dut.u_arb.w_ready[0]);
  end

endmodule
