// =============================================================================
// usk_hist_bind.sv : checker bind of the histogram
// =============================================================================

bind usk_histogram usk_histogram_chk #(
    .BUFFERS(BUFFERS),
    .BUF_W  (BUF_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .commit_valid  (commit_valid),
    .buffer_free   (buffer_free),
    .release_valid (release_valid),
    .release_slot  (release_slot),
    .held          (held),
    .owner         (owner),
    .end_seen      (end_seen),
    .end_buffer    (end_buffer),
    .waiting       (waiting),
    .waiting_buffer(waiting_buffer),
    .summing       (summing),
    .sum_buffer    (sum_buffer),
    .sum_read      (sum_read),
    .sum_finish    (sum_finish),
    .all_written   (all_written),
    .fresh_count   (d_count & ~d_written),
    .fresh_sum     (r_valid ? ~r_written : '0),
    .count_access  (count_access),
    .forward_near  (e_near & e_count),
    .forward_far   (e_far & e_count),
    .rec_valid     (rec_valid),
    .rec_ready     (rec_ready),
    .rec_entry     (rec_entry)
);
