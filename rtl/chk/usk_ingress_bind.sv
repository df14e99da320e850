// =============================================================================
// usk_ingress_bind.sv : checker bind for the ingress unit
// =============================================================================

bind usk_ingress usk_ingress_chk u_ingress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cam_tready   (cam_tready),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_data     (out.data),
    .elastic_push (check_valid),
    .elastic_ready(elastic_in_ready),
    .commit_req   (commit.req),
    .commit_cam   (commit.cam),
    .commit_ack   (commit.ack)
);
