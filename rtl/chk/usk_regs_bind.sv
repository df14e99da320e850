// =============================================================================
// usk_regs_bind.sv : checker binds for the registers and error log
// =============================================================================

bind usk_regs usk_regs_chk u_regs_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .paddr   (paddr),
    .psel    (psel),
    .penable (penable),
    .pwrite  (pwrite),
    .pwdata  (pwdata),
    .pstrb   (pstrb),
    .prdata  (prdata),
    .pready  (pready),
    .pslverr (pslverr),
    .ctx_req (ctx_csr.req),
    .ctx_ack (ctx_csr.ack),
    .ctx_addr(ctx_csr.addr),
    .lut_req (lut_csr.req),
    .lut_ack (lut_csr.ack),
    .lut_addr(lut_csr.addr),
    .irq_cam (irq_cam)
);

bind usk_error_log usk_error_log_chk #(
    .DEPTH      (DEPTH),
    .LOG_SOURCES(LOG_SOURCES)
) u_error_log_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .event_valid (event_valid),
    .event_err   (event_err),
    .head        (head),
    .accept      (accept),
    .pop         (pop),
    .count       (count),
    .lost        (lost),
    .head_valid  (head_valid),
    .irq_status  (irq_status),
    .irq_err     (irq_err),
    .labeler_lost(labeler_lost)
);
