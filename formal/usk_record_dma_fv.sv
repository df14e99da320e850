// =============================================================================
// usk_record_dma_fv.sv : proof harness for usk_record_dma
// =============================================================================

module usk_record_dma_fv
  import usk_pkg::*;
#(
    parameter int unsigned RING_SLOTS     = 4,
    parameter int unsigned ACTIVE_CAMERAS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          rec_valid,
    input usk_rec_entry_t                rec_data,
    input logic           [  RING_W-1:0] ring_size,
    input logic           [ CAMERAS-1:0] tail_follow,
    input logic           [ CAMERAS-1:0] restart,
    input logic                          commit_valid,
    input logic           [  SLOT_W-1:0] commit_slot,
    input logic           [   CAM_W-1:0] commit_cam,
    input logic                          awready,
    input logic                          wready,
    input logic                          bvalid,
    input logic           [AXI_ID_W-1:0] bid,
    input logic           [         1:0] bresp
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // ===========================================================================
  // Interfaces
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

  usk_cam_cfg_t  [CAMERAS-1:0] cam_cfg;
  usk_cam_stat_t [CAMERAS-1:0] cam_stat;
  logic          [CAMERAS-1:0] cam_trunc_pub;

  assign rec.valid   = rec_valid;
  assign rec.data    = rec_data;
  assign axi.awready = awready;
  assign axi.wready  = wready;
  assign axi.bvalid  = bvalid;
  assign axi.bid     = bid;
  assign axi.bresp   = bresp;

  // ===========================================================================
  // Ring registers
  // ===========================================================================
  // One ring size for every camera, fixed after reset. Software moves a tail
  // only up to the published head.
  logic [CAMERAS-1:0][RING_W-1:0] tail;
  logic [ RING_W-1:0]             size_held;

  always_ff @(posedge clk) begin
    size_held <= ring_size;
    if (!rst_n) begin
      tail <= '0;
    end else begin
      for (int c = 0; c < CAMERAS; c++) begin
        if (tail_follow[c]) tail[c] <= cam_stat[c].head;
      end
    end
  end

  always_comb begin
    assume (ring_size >= RING_W'(2) && ring_size <= RING_W'(RING_SLOTS));
    if (!initial_cycle) assume (ring_size == size_held);
  end

  always_comb begin
    cam_cfg = '0;
    for (int c = 0; c < CAMERAS; c++) begin
      cam_cfg[c].enable    = 1'b1;
      cam_cfg[c].ring_size = ring_size;
      cam_cfg[c].ring_tail = tail[c];
      cam_cfg[c].restart   = restart[c];
    end
  end

  // ===========================================================================
  // Slot table
  // ===========================================================================
  // A committed slot names its camera until the DMA releases it. After its
  // frame-end entry the slot sends nothing more.
  usk_slot_t [SLOTS-1:0] info;
  logic      [SLOTS-1:0] ended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        info[s].busy    <= 1'b0;
        info[s].tag.cam <= '0;
        ended[s]        <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slots.release_valid && slots.release_slot == SLOT_W'(s)) info[s].busy <= 1'b0;
        if (commit_valid && commit_slot == SLOT_W'(s) && !info[s].busy) begin
          info[s].busy    <= 1'b1;
          info[s].tag.cam <= commit_cam;
          ended[s]        <= 1'b0;
        end
        if (rec.valid && rec.ready && rec.data.kind == ENTRY_FRAME_END &&
            rec.data.slot == SLOT_W'(s)) begin
          ended[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slots.info[s]          = '0;
      slots.info[s].busy     = info[s].busy;
      slots.info[s].tag.cam  = info[s].tag.cam;
      slots.info[s].tag.slot = SLOT_W'(s);
    end
  end

  // ===========================================================================
  // Record source
  // ===========================================================================
  logic           rec_held;
  usk_rec_entry_t rec_prev;

  always_ff @(posedge clk) begin
    rec_held <= rst_n && rec.valid && !rec.ready;
    rec_prev <= rec.data;
  end

  always_comb begin
    if (rec.valid) begin
      assume (info[rec.data.slot].busy && !ended[rec.data.slot]);
      assume (rec.data.cam == info[rec.data.slot].tag.cam);
      assume (rec.data.kind == ENTRY_COMPONENT || rec.data.kind == ENTRY_FRAME_END);
      assume (rec.data.cam < CAM_W'(ACTIVE_CAMERAS));
    end
    if (rst_n && rec_held) assume (rec.valid && rec.data == rec_prev);
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================
  // A response names an ID with a burst accepted and not yet answered, and
  // stays until taken.
  logic [ CAMERAS-1:0][4:0] open_bursts;
  logic                     b_held;
  logic [AXI_ID_W-1:0]      bid_prev;
  logic [         1:0]      bresp_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_bursts <= '0;
    end else begin
      for (int c = 0; c < CAMERAS; c++) begin
        open_bursts[c] <= open_bursts[c] + 5'(axi.awvalid && axi.awready && axi.awid == AXI_ID_W'(c))
            - 5'(axi.bvalid && axi.bready && axi.bid == AXI_ID_W'(c));
      end
    end
    b_held     <= rst_n && axi.bvalid && !axi.bready;
    bid_prev   <= axi.bid;
    bresp_prev <= axi.bresp;
  end

  always_comb begin
    if (axi.bvalid) assume (axi.bid < AXI_ID_W'(CAMERAS) && open_bursts[CAM_W'(axi.bid)] != '0);
    if (rst_n && b_held) assume (axi.bvalid && axi.bid == bid_prev && axi.bresp == bresp_prev);
  end

  usk_record_dma #(
      .OUTSTANDING(2),
      .QUEUE_DEPTH(2)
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
      .limg_aw_valid   ('0),
      .limg_aw_id      ('0),
      .limg_aw_addr    ('0),
      .limg_aw_len     ('0),
      .limg_aw_slot    ('0),
      .limg_w_valid    ('0),
      .limg_w_data     ('0),
      .limg_w_strb     ('0),
      .limg_w_last     ('0),
      .limg_done       ('0),
      .relabel_aw_valid(1'b0),
      .relabel_aw_addr ('0),
      .relabel_aw_len  ('0),
      .relabel_w_valid (1'b0),
      .relabel_w_data  ('0),
      .relabel_w_strb  ('0),
      .relabel_w_last  (1'b0)
  );

  usk_record_dma_prop #(
      .RING_SLOTS(RING_SLOTS)
  ) u_prop (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec.valid),
      .rec_ready    (rec.ready),
      .rec_data     (rec.data),
      .cam_cfg      (cam_cfg),
      .issue_valid  (u_dut.u_ring.issue_valid),
      .issue_cam    (u_dut.u_ring.issue_cam),
      .issue_index  (u_dut.u_ring.issue_index),
      .cam_stat     (cam_stat),
      .release_valid(slots.release_valid),
      .release_slot (slots.release_slot)
  );

endmodule
