// =============================================================================
// usk_gray_morph_bind.sv : checker binds of the gray stage and morphology
// =============================================================================

bind usk_row_window usk_row_window_chk #(
    .STEP_W(STEP_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_beat_index(in_beat.beat),
    .taking       (taking),
    .column       (column),
    .bank_en      (bank_en),
    .bank_we      (bank_we),
    .write_valid  (write_valid),
    .read_now     (read_now),
    .read_valid   (read_valid),
    .row_start    (row_start),
    .pop          (pop),
    .push         (push),
    .fetch_count  (fetch_count)
);

bind usk_gray_stage usk_gray_stage_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in.valid),
    .in_ready (in.ready),
    .in_data  (in.data),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_data (out.data)
);

bind usk_morph_stage usk_morph_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in.valid),
    .in_ready (in.ready),
    .in_data  (in.data),
    .out_valid(out.valid),
    .out_ready(out.ready),
    .out_data (out.data)
);
