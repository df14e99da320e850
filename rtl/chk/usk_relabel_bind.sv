// =============================================================================
// usk_relabel_bind.sv : checker binding for the relabel engine
// =============================================================================

bind usk_relabel usk_relabel_chk u_relabel_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .arvalid          (axi_rd.arvalid),
    .arready          (axi_rd.arready),
    .araddr           (axi_rd.araddr),
    .arlen            (axi_rd.arlen),
    .rvalid           (axi_rd.rvalid),
    .rready           (axi_rd.rready),
    .aw_valid         (aw_valid),
    .aw_addr          (aw_addr[11:0]),
    .aw_len           (aw_len),
    .w_valid          (w_valid),
    .w_ready          (w_ready),
    .w_last           (w_last),
    .b_valid          (b_valid),
    .b_expect         (u_write.outstanding != '0),
    .jobs_held        (jobs_held),
    .head_valid       (head_valid),
    .job_end          (job_end),
    .read_push        (u_read.r_keep),
    .read_room        (u_read.buffer_in_ready),
    .read_outstanding (u_read.outstanding),
    .read_reserved    (u_read.reserved),
    .write_push       (map_valid),
    .write_room       (u_write.buffer_in_ready),
    .write_outstanding(u_write.outstanding),
    .stat_drop        (drop_valid),
    .end_now          (end_now)
);
