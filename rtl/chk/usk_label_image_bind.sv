// =============================================================================
// usk_label_image_bind.sv : checker binding for the label-image unit
// =============================================================================

bind usk_label_image usk_label_image_chk u_label_image_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .run_valid     (limg.run_valid),
    .run           (limg.run),
    .run_ready     (limg.run_ready),
    .link_valid    (limg.link_valid),
    .link          (limg.link),
    .link_ready    (limg.link_ready),
    .done_valid    (limg.done_valid),
    .done          (limg.done),
    .done_ready    (limg.done_ready),
    .slot_info     (slots.info),
    .slot_owns     (slot_owns),
    .held          (held),
    .take_buffer   (take_buffer),
    .take_slot     (commit_slot_q),
    .order_in_ready(order_in_ready),
    .release_valid (release_valid),
    .release_slot  (release_slot),
    .writer_emit   (u_writer.emit),
    .writer_row    (u_writer.row),
    .writer_end_row(u_writer.end_row),
    .pass_active   (pass_active),
    .pass_buffer   (pass_buffer),
    .buffer_idle   (buffer_idle),
    .bank_level    (u_banks.level),
    .aw_valid      (aw_valid),
    .aw_addr       (aw_addr),
    .aw_len        (aw_len),
    .beat_valid    (beat_valid),
    .desc_valid    (desc_valid),
    .space         (space)
);
