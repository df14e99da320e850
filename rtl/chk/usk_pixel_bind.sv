// =============================================================================
// usk_pixel_bind.sv : checker binds of the classifier and run encoder
// =============================================================================

bind usk_classifier usk_classifier_chk u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in.valid),
    .in_ready  (in.ready),
    .in_data   (in.data),
    .out_valid (out.valid),
    .out_ready (out.ready),
    .out_data  (out.data),
    .csr_req   (lut_csr.req),
    .csr_ack   (lut_csr.ack),
    .side_valid(side_valid),
    .beat_side (beat_side)
);

bind usk_run_encoder usk_run_encoder_chk #(
    .CREDITS (CREDITS),
    .CREDIT_W(CREDIT_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in.valid),
    .in_ready    (in.ready),
    .in_data     (in.data),
    .out_valid   (out.valid),
    .out_ready   (out.ready),
    .out_data    (out.data),
    .xfer_valid  (xfer_valid),
    .xfer_ready  (xfer_ready),
    .credits_used(credits_used)
);
