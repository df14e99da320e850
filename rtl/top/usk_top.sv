// =============================================================================
// usk_top.sv : Ustka-CCL top level with flat ports
// =============================================================================

module usk_top
  import usk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [       CAMERAS-1:0] s_axis_tvalid,
    output logic [       CAMERAS-1:0] s_axis_tready,
    input  logic [CAMERAS*AXIS_W-1:0] s_axis_tdata,
    input  logic [       CAMERAS-1:0] s_axis_tuser,
    input  logic [       CAMERAS-1:0] s_axis_tlast,

    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic [CAMERAS-1:0] irq_cam,
    output logic               irq_err
);

  // ===========================================================================
  // Connections between units
  // ===========================================================================
  usk_commit_if commit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_csr_if ctx_csr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_csr_if lut_csr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_beat_if ingress_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_gray_if gray_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_beat_if class_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_beat_if morph_beat (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if encoder_runs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_run_if labeler_runs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_featop_if featop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_eqt_if eqt (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_done_if done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_axi_wr_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if ingress_err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if labeler_err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if completion_err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if dma_err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if ecc_err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if relabel_err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_cam_cfg_t   [CAMERAS-1:0] cam_cfg;
  usk_cam_stat_t  [CAMERAS-1:0] cam_stat;
  logic           [CAMERAS-1:0] cam_trunc_pub;
  logic           [CAMERAS-1:0] frame_start;
  logic           [CAMERAS-1:0] frame_trunc;
  usk_inject_t                  inject;
  logic                         inject_done;
  logic                         table_ecc_corr;
  logic                         table_ecc_uncorr;
  logic                         store_ecc_corr;
  logic                         store_ecc_uncorr;
  logic                         hist_free;
  logic                         hist_valid;
  // Left open when the histogram is not built
  // verilator lint_off UNUSEDSIGNAL
  logic                         hist_ready;
  // verilator lint_on UNUSEDSIGNAL
  usk_rec_entry_t               hist_entry;
  logic                         remap_free;

  // ===========================================================================
  // Ingress and contexts
  // ===========================================================================
  usk_ingress u_ingress (
      .clk        (clk),
      .rst_n      (rst_n),
      .cam_tvalid (s_axis_tvalid),
      .cam_tready (s_axis_tready),
      .cam_tdata  (s_axis_tdata),
      .cam_tuser  (s_axis_tuser),
      .cam_tlast  (s_axis_tlast),
      .cam_cfg    (cam_cfg),
      .commit     (commit),
      .slots      (slots),
      .out        (ingress_beat),
      .err        (ingress_err),
      .frame_start(frame_start),
      .frame_trunc(frame_trunc)
  );

  usk_context u_context (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (ctx_csr),
      .cam_cfg       (cam_cfg),
      .commit        (commit),
      .slots         (slots),
      .overflow_valid(labeler_err.valid && labeler_err.err.code == ERR_EXHAUSTED),
      .overflow_cam  (labeler_err.err.cam),
      .overflow_seq  (labeler_err.err.seq),
      .hist_free     (hist_free),
      .remap_free    (remap_free)
  );

  // ===========================================================================
  // Pixel path
  // ===========================================================================
  if (GRAY_STAGE) begin : g_gray_stage
    usk_gray_stage u_gray_stage (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (ingress_beat),
        .out  (gray_beat),
        .slots(slots)
    );
  end else begin : g_gray_bypass
    // Without the gray stage every derived source is the raw gray value.
    assign gray_beat.valid        = ingress_beat.valid;
    assign gray_beat.data.base    = ingress_beat.data;
    assign gray_beat.data.derived = {(SOURCES - 1) {ingress_beat.data.gray}};
    assign ingress_beat.ready     = gray_beat.ready;
  end

  usk_classifier u_classifier (
      .clk    (clk),
      .rst_n  (rst_n),
      .in     (gray_beat),
      .out    (class_beat),
      .slots  (slots),
      .lut_csr(lut_csr)
  );

  // The histogram counts the raw gray at the classifier input
  if (GRAY_STATS) begin : g_histogram
    usk_histogram u_histogram (
        .clk          (clk),
        .rst_n        (rst_n),
        .pixel_valid  (gray_beat.valid),
        .pixel_ready  (gray_beat.ready),
        .pixel        (gray_beat.data.base),
        .commit_valid (commit.ack),
        .commit_slot  (commit.slot),
        .buffer_free  (hist_free),
        .slots        (slots),
        .release_valid(slots.release_valid),
        .release_slot (slots.release_slot),
        .rec_valid    (hist_valid),
        .rec_ready    (hist_ready),
        .rec_entry    (hist_entry)
    );
  end else begin : g_no_histogram
    assign hist_free  = 1'b1;
    assign hist_valid = 1'b0;
    assign hist_entry = '0;
  end

  if (MORPH) begin : g_morph
    usk_morph u_morph (
        .clk  (clk),
        .rst_n(rst_n),
        .in   (class_beat),
        .out  (morph_beat),
        .slots(slots)
    );
  end else begin : g_morph_bypass
    assign morph_beat.valid = class_beat.valid;
    assign morph_beat.data  = class_beat.data;
    assign class_beat.ready = morph_beat.ready;
  end

  usk_run_encoder u_run_encoder (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (morph_beat),
      .out  (encoder_runs)
  );

  // The occupancy is only watched by the checkers
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(RUN_FIFO_DEPTH+1)-1:0] run_fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  usk_fifo #(
      .WIDTH($bits(usk_runbeat_t)),
      .DEPTH(RUN_FIFO_DEPTH)
  ) u_run_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (encoder_runs.valid),
      .in_ready (encoder_runs.ready),
      .in_data  (encoder_runs.data),
      .out_valid(labeler_runs.valid),
      .out_ready(labeler_runs.ready),
      .out_data (labeler_runs.data),
      .count    (run_fifo_count)
  );

  // ===========================================================================
  // Labeling core
  // ===========================================================================
  logic [ECC_LOST_W-1:0] labeler_lost;

  usk_labeler u_labeler (
      .clk     (clk),
      .rst_n   (rst_n),
      .runs    (labeler_runs),
      .featop  (featop),
      .eqt     (eqt),
      .err     (labeler_err),
      .slots   (slots),
      .err_lost(labeler_lost)
  );

  usk_equiv_table u_equiv_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .eqt       (eqt),
      .free      (free),
      .inject    (inject),
      .ecc_corr  (table_ecc_corr),
      .ecc_uncorr(table_ecc_uncorr)
  );

  usk_limg_if limg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_feature_store u_feature_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .featop    (featop),
      .done      (done),
      .slots     (slots),
      .limg      (limg),
      .inject    (inject),
      .ecc_corr  (store_ecc_corr),
      .ecc_uncorr(store_ecc_uncorr)
  );

  // ===========================================================================
  // Completion and record DMA
  // ===========================================================================
  usk_completion #(
      .ECC_SOURCES(2),
      .HISTOGRAM  (GRAY_STATS)
  ) u_completion (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_corr  ({store_ecc_corr, table_ecc_corr}),
      .ecc_uncorr({store_ecc_uncorr, table_ecc_uncorr}),
      .done      (done),
      .slots     (slots),
      .rec       (rec),
      .free      (free),
      .limg      (limg),
      .err       (completion_err),
      .hist_valid(hist_valid),
      .hist_ready(hist_ready),
      .hist_entry(hist_entry)
  );

  // Label image and remap table, written beside the records. The ready
  // outputs and the halt flags are left open when the label image is not built.
  localparam int unsigned LIMG_PORTS = usk_limg_pkg::LIMG_PORTS;

  logic [LIMG_PORTS-1:0]                 limg_aw_valid;
  logic [LIMG_PORTS-1:0][  AXI_ID_W-1:0] limg_aw_id;
  logic [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] limg_aw_addr;
  logic [LIMG_PORTS-1:0][           7:0] limg_aw_len;
  logic [LIMG_PORTS-1:0][    SLOT_W-1:0] limg_aw_slot;
  logic [LIMG_PORTS-1:0]                 limg_w_valid;
  // verilator lint_off UNUSEDSIGNAL
  logic [LIMG_PORTS-1:0]                 limg_aw_ready;
  logic [LIMG_PORTS-1:0]                 limg_w_ready;
  logic [   CAMERAS-1:0]                 cam_halted;
  // verilator lint_on UNUSEDSIGNAL
  logic [LIMG_PORTS-1:0][AXI_DATA_W-1:0] limg_w_data;
  logic [LIMG_PORTS-1:0][AXI_STRB_W-1:0] limg_w_strb;
  logic [LIMG_PORTS-1:0]                 limg_w_last;
  logic [     SLOTS-1:0]                 limg_done;

  for (genvar c = 0; c < CAMERAS; c++) begin : g_cam_halted
    assign cam_halted[c] = cam_stat[c].halted;
  end

  if (LABEL_IMAGE) begin : g_label_image
    usk_label_image u_label_image (
        .clk          (clk),
        .rst_n        (rst_n),
        .limg         (limg),
        .slots        (slots),
        .commit_valid (commit.ack),
        .commit_slot  (commit.slot),
        .release_valid(slots.release_valid),
        .release_slot (slots.release_slot),
        .remap_free   (remap_free),
        .cam_halted   (cam_halted),
        .aw_valid     (limg_aw_valid),
        .aw_ready     (limg_aw_ready),
        .aw_id        (limg_aw_id),
        .aw_addr      (limg_aw_addr),
        .aw_len       (limg_aw_len),
        .aw_slot      (limg_aw_slot),
        .w_valid      (limg_w_valid),
        .w_ready      (limg_w_ready),
        .w_data       (limg_w_data),
        .w_strb       (limg_w_strb),
        .w_last       (limg_w_last),
        .done         (limg_done)
    );
  end else begin : g_no_label_image
    // The store and the completion send nothing without the label image
    assign limg.run_ready  = 1'b1;
    assign limg.link_ready = 1'b1;
    assign limg.done_ready = 1'b1;
    assign remap_free      = 1'b1;
    assign limg_aw_valid   = '0;
    assign limg_aw_id      = '0;
    assign limg_aw_addr    = '0;
    assign limg_aw_len     = '0;
    assign limg_aw_slot    = '0;
    assign limg_w_valid    = '0;
    assign limg_w_data     = '0;
    assign limg_w_strb     = '0;
    assign limg_w_last     = '0;
    assign limg_done       = '0;
  end

  // Relabel engine beside the record DMA
  usk_relabel_stat_t [       CAMERAS-1:0] relabel_stat;
  logic              [RELABEL_JOBS_W-1:0] relabel_jobs;
  logic                                   publish_valid;
  logic              [        SLOT_W-1:0] publish_slot;
  logic                                   limg_start_valid;
  logic              [        SLOT_W-1:0] limg_start_slot;
  logic                                   relabel_aw_valid;
  logic                                   relabel_aw_ready;
  logic              [    AXI_ADDR_W-1:0] relabel_aw_addr;
  logic              [               7:0] relabel_aw_len;
  logic                                   relabel_w_valid;
  logic                                   relabel_w_ready;
  logic              [    AXI_DATA_W-1:0] relabel_w_data;
  logic              [    AXI_STRB_W-1:0] relabel_w_strb;
  logic                                   relabel_w_last;
  logic                                   relabel_b_valid;
  logic              [               1:0] relabel_b_resp;

  usk_record_dma #(
      .RELABEL_OUTSTANDING(usk_relabel_pkg::WRITES)
  ) u_record_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .rec             (rec),
      .axi             (axi),
      .cam_cfg         (cam_cfg),
      .cam_stat        (cam_stat),
      .cam_trunc_pub   (cam_trunc_pub),
      .slots           (slots),
      .err             (dma_err),
      .limg_aw_valid   (limg_aw_valid),
      .limg_aw_ready   (limg_aw_ready),
      .limg_aw_id      (limg_aw_id),
      .limg_aw_addr    (limg_aw_addr),
      .limg_aw_len     (limg_aw_len),
      .limg_aw_slot    (limg_aw_slot),
      .limg_w_valid    (limg_w_valid),
      .limg_w_ready    (limg_w_ready),
      .limg_w_data     (limg_w_data),
      .limg_w_strb     (limg_w_strb),
      .limg_w_last     (limg_w_last),
      .limg_done       (limg_done),
      .publish_valid   (publish_valid),
      .publish_slot    (publish_slot),
      .limg_start_valid(limg_start_valid),
      .limg_start_slot (limg_start_slot),
      .relabel_aw_valid(relabel_aw_valid),
      .relabel_aw_ready(relabel_aw_ready),
      .relabel_aw_addr (relabel_aw_addr),
      .relabel_aw_len  (relabel_aw_len),
      .relabel_w_valid (relabel_w_valid),
      .relabel_w_ready (relabel_w_ready),
      .relabel_w_data  (relabel_w_data),
      .relabel_w_strb  (relabel_w_strb),
      .relabel_w_last  (relabel_w_last),
      .relabel_b_valid (relabel_b_valid),
      .relabel_b_resp  (relabel_b_resp)
  );

  assign m_axi_awid    = axi.awid;
  assign m_axi_awaddr  = axi.awaddr;
  assign m_axi_awlen   = axi.awlen;
  assign m_axi_awsize  = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot  = axi.awprot;
  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready   = m_axi_awready;
  assign m_axi_wdata   = axi.wdata;
  assign m_axi_wstrb   = axi.wstrb;
  assign m_axi_wlast   = axi.wlast;
  assign m_axi_wvalid  = axi.wvalid;
  assign axi.wready    = m_axi_wready;
  assign axi.bid       = m_axi_bid;
  assign axi.bresp     = m_axi_bresp;
  assign axi.bvalid    = m_axi_bvalid;
  assign m_axi_bready  = axi.bready;

  // ===========================================================================
  // Relabel engine
  // ===========================================================================

  if (RELABEL) begin : g_relabel
    usk_axi_rd_if axi_rd (
        .clk  (clk),
        .rst_n(rst_n)
    );

    usk_relabel u_relabel (
        .clk             (clk),
        .rst_n           (rst_n),
        .slots           (slots),
        .rec             (rec),
        .release_valid   (slots.release_valid),
        .release_slot    (slots.release_slot),
        .publish_valid   (publish_valid),
        .publish_slot    (publish_slot),
        .limg_start_valid(limg_start_valid),
        .limg_start_slot (limg_start_slot),
        .axi_rd          (axi_rd),
        .aw_valid        (relabel_aw_valid),
        .aw_ready        (relabel_aw_ready),
        .aw_addr         (relabel_aw_addr),
        .aw_len          (relabel_aw_len),
        .w_valid         (relabel_w_valid),
        .w_ready         (relabel_w_ready),
        .w_data          (relabel_w_data),
        .w_strb          (relabel_w_strb),
        .w_last          (relabel_w_last),
        .b_valid         (relabel_b_valid),
        .b_resp          (relabel_b_resp),
        .stat            (relabel_stat),
        .jobs_held       (relabel_jobs),
        .err             (relabel_err)
    );

    assign m_axi_arid     = axi_rd.arid;
    assign m_axi_araddr   = axi_rd.araddr;
    assign m_axi_arlen    = axi_rd.arlen;
    assign m_axi_arsize   = axi_rd.arsize;
    assign m_axi_arburst  = axi_rd.arburst;
    assign m_axi_arcache  = axi_rd.arcache;
    assign m_axi_arprot   = axi_rd.arprot;
    assign m_axi_arvalid  = axi_rd.arvalid;
    assign axi_rd.arready = m_axi_arready;
    assign axi_rd.rid     = m_axi_rid;
    assign axi_rd.rdata   = m_axi_rdata;
    assign axi_rd.rresp   = m_axi_rresp;
    assign axi_rd.rlast   = m_axi_rlast;
    assign axi_rd.rvalid  = m_axi_rvalid;
    assign m_axi_rready   = axi_rd.rready;
  end else begin : g_no_relabel
    assign m_axi_arid        = '0;
    assign m_axi_araddr      = '0;
    assign m_axi_arlen       = '0;
    assign m_axi_arsize      = '0;
    assign m_axi_arburst     = '0;
    assign m_axi_arcache     = '0;
    assign m_axi_arprot      = '0;
    assign m_axi_arvalid     = 1'b0;
    assign m_axi_rready      = 1'b0;
    assign relabel_aw_valid  = 1'b0;
    assign relabel_aw_addr   = '0;
    assign relabel_aw_len    = '0;
    assign relabel_w_valid   = 1'b0;
    assign relabel_w_data    = '0;
    assign relabel_w_strb    = '0;
    assign relabel_w_last    = 1'b0;
    assign relabel_stat      = '0;
    assign relabel_jobs      = '0;
    assign relabel_err.valid = 1'b0;
    assign relabel_err.err   = '0;

    // The read channels and the DMA's relabel hooks have no user without the
    // engine
    // verilator lint_off UNUSEDSIGNAL
    logic unused_read;
    assign unused_read = ^{publish_valid, publish_slot, limg_start_valid, limg_start_slot,
                           relabel_aw_ready, relabel_w_ready, relabel_b_valid, relabel_b_resp, m_axi_arready, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast,
                           m_axi_rvalid};
    // verilator lint_on UNUSEDSIGNAL
  end

  // ===========================================================================
  // ECC events
  // ===========================================================================
  // The table and the store report only pulses. An injection counts as
  // applied at the first ECC event of the memory it names. The labeler logs
  // the table's double-bit errors, and the store's are logged here against the
  // frame whose runs the labeler took last.
  logic                  table_memory;
  logic     [SLOT_W-1:0] labeler_slot;
  usk_err_t              ecc_entry;
  logic                  ecc_valid;

  assign table_memory = (inject.mem != MEM_FEAT);
  assign inject_done  = inject.arm && (table_memory ? (table_ecc_corr || table_ecc_uncorr)
                                                    : (store_ecc_corr || store_ecc_uncorr));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      labeler_slot <= '0;
    end else if (labeler_runs.valid && labeler_runs.ready) begin
      labeler_slot <= labeler_runs.data.slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_valid <= 1'b0;
      ecc_entry <= '0;
    end else begin
      ecc_valid        <= store_ecc_uncorr;
      ecc_entry.code   <= ERR_ECC_DOUBLE;
      ecc_entry.cam    <= slots.info[labeler_slot].tag.cam;
      ecc_entry.seq    <= slots.info[labeler_slot].tag.seq;
      ecc_entry.detail <= 16'(MEM_FEAT);
    end
  end

  assign ecc_err.valid = ecc_valid;
  assign ecc_err.err   = ecc_entry;

  // ===========================================================================
  // Registers and error log
  // ===========================================================================
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_LEVEL_W = $clog2(LOG_DEPTH + 1);

  logic                       log_pop;
  logic     [            1:0] log_irq_clear;
  logic     [            1:0] log_irq_enable;
  logic     [LOG_LEVEL_W-1:0] log_count;
  logic     [           15:0] log_lost;
  usk_err_t                   log_head;
  logic                       log_head_valid;
  logic     [            1:0] log_irq_status;
  logic     [      SLOTS-1:0] slot_busy;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_busy
    assign slot_busy[s] = slots.info[s].busy;
  end

  usk_regs #(
      .ECC_SOURCES(2),
      .LOG_LEVEL_W(LOG_LEVEL_W)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .paddr         (paddr),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .ctx_csr       (ctx_csr),
      .lut_csr       (lut_csr),
      .log_pop       (log_pop),
      .log_irq_clear (log_irq_clear),
      .log_irq_enable(log_irq_enable),
      .log_count     (log_count),
      .log_lost      (log_lost),
      .log_head      (log_head),
      .log_head_valid(log_head_valid),
      .log_irq_status(log_irq_status),
      .slot_busy     (slot_busy),
      .relabel_jobs  (relabel_jobs),
      .relabel_stat  (relabel_stat),
      .cam_cfg       (cam_cfg),
      .cam_stat      (cam_stat),
      .frame_start   (frame_start),
      .frame_trunc   (frame_trunc),
      .publish_trunc (cam_trunc_pub),
      .ecc_corr      ({store_ecc_corr, table_ecc_corr}),
      .ecc_uncorr    ({store_ecc_uncorr, table_ecc_uncorr}),
      .inject        (inject),
      .inject_done   (inject_done),
      .irq_cam       (irq_cam)
  );

  usk_error_log #(
      .DEPTH(LOG_DEPTH)
  ) u_error_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .ingress_err   (ingress_err),
      .labeler_err   (labeler_err),
      .completion_err(completion_err),
      .dma_err       (dma_err),
      .ecc_err       (ecc_err),
      .relabel_valid (relabel_err.valid),
      .relabel_entry (relabel_err.err),
      .labeler_lost  (labeler_lost),
      .pop           (log_pop),
      .irq_clear     (log_irq_clear),
      .irq_enable    (log_irq_enable),
      .count         (log_count),
      .lost          (log_lost),
      .head          (log_head),
      .head_valid    (log_head_valid),
      .irq_status    (log_irq_status),
      .irq_err       (irq_err)
  );

endmodule
