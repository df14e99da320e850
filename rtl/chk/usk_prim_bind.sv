// =============================================================================
// usk_prim_bind.sv : checker binds for the primitives
// =============================================================================

bind usk_fifo usk_fifo_chk #(
    .WIDTH   (WIDTH),
    .DEPTH   (DEPTH),
    .CREDITED(CREDITED)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind usk_skid usk_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
