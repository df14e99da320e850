// =============================================================================
// usk_record_dma_bind.sv : checker binding for the record DMA
// =============================================================================

bind usk_record_dma usk_record_dma_chk #(
    .OUTSTANDING        (OUTSTANDING),
    .LIMG_PORTS         (LIMG_PORTS),
    .RELABEL_IDLE       (RELABEL_IDLE),
    .RELABEL_OUTSTANDING(RELABEL_OUTSTANDING)
) u_record_dma_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .awvalid         (axi.awvalid),
    .awready         (axi.awready),
    .awid            (axi.awid),
    .awaddr          (axi.awaddr),
    .awlen           (axi.awlen),
    .awsize          (axi.awsize),
    .awburst         (axi.awburst),
    .awcache         (axi.awcache),
    .awprot          (axi.awprot),
    .wvalid          (axi.wvalid),
    .wready          (axi.wready),
    .wdata           (axi.wdata),
    .wstrb           (axi.wstrb),
    .wlast           (axi.wlast),
    .bvalid          (axi.bvalid),
    .bready          (axi.bready),
    .rec_valid       (rec.valid),
    .rec_ready       (rec.ready),
    .rec_data        (rec.data),
    .slot_info       (slots.info),
    .release_valid   (slots.release_valid),
    .release_slot    (slots.release_slot),
    .inflight        (u_resp.inflight),
    .limg_aw_valid   (limg_aw_valid),
    .limg_aw_ready   (limg_aw_ready),
    .limg_aw_slot    (limg_aw_slot),
    .limg_offer      (limg_aw_offer),
    .limg_arb_valid  (arb_aw_valid[LIMG_WRITER+:LIMG_PORTS]),
    .limg_arb_ready  (arb_aw_ready[LIMG_WRITER+:LIMG_PORTS]),
    .rec_offer       (rec_aw_valid),
    .relabel_grant   (relabel_take),
    .limg_start_valid(limg_start_valid),
    .retire          (u_ring.retire),
    .retire_slot     (u_ring.queue_slot),
    .relabel_open    (u_resp.relabel_open),
    .aw_stage_push   (u_arb.aw_load),
    .aw_stage_pop    (u_arb.aw_pop),
    .aw_stage_full   (u_arb.aw_full),
    .aw_stage_write  (u_arb.aw_write_slot),
    .aw_stage_read   (u_arb.aw_read_slot),
    .aw_stage_slot   (u_arb.aw_slot),
    .w_stage_push    (u_arb.u_w_stage.push),
    .w_stage_pop     (u_arb.u_w_stage.pop),
    .w_stage_full    (u_arb.u_w_stage.full),
    .w_stage_write   (u_arb.u_w_stage.write_slot),
    .w_stage_read    (u_arb.u_w_stage.read_slot),
    .w_stage_slot    (u_arb.u_w_stage.slot)
);

bind usk_dma_skid usk_dma_skid_chk #(
    .WIDTH(WIDTH)
) u_dma_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
