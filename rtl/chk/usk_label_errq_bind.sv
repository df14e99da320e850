// =============================================================================
// usk_label_errq_bind.sv : checker bind for the labeler error queue
// =============================================================================

bind usk_label_errq usk_label_errq_chk #(
    .DEPTH(DEPTH)
) u_label_errq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .exhaust      (exhaust),
    .arrive       (arrive),
    .arrival_total(arrival_total),
    .push         (push),
    .pop          (pop),
    .drain        (drain),
    .level        (level),
    .lost         (lost),
    .err_valid    (err_valid),
    .err_code     (err_data.code)
);
