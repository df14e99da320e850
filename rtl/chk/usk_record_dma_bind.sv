// =============================================================================
// usk_record_dma_bind.sv : checker binding for the record DMA
// =============================================================================

bind usk_record_dma usk_record_dma_chk #(
    .OUTSTANDING(OUTSTANDING)
) u_record_dma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (axi.awvalid),
    .awready      (axi.awready),
    .awid         (axi.awid),
    .awaddr       (axi.awaddr),
    .awlen        (axi.awlen),
    .awsize       (axi.awsize),
    .awburst      (axi.awburst),
    .awcache      (axi.awcache),
    .awprot       (axi.awprot),
    .wvalid       (axi.wvalid),
    .wready       (axi.wready),
    .wdata        (axi.wdata),
    .wstrb        (axi.wstrb),
    .wlast        (axi.wlast),
    .bvalid       (axi.bvalid),
    .bready       (axi.bready),
    .rec_valid    (rec.valid),
    .rec_ready    (rec.ready),
    .rec_data     (rec.data),
    .slot_info    (slots.info),
    .release_valid(slots.release_valid),
    .release_slot (slots.release_slot),
    .inflight     (u_resp.inflight)
);
