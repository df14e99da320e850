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
    .end_buffer    (pass_in.buffer),
    .pass_we       (pass_we),
    .pass_en       (pass_en),
    .pass_wdata    (pass_wdata),
    .table_data    (beat[TABLE_PORT].data),
    .table_last    (desc[TABLE_PORT].frame_last),
    .table_empty   (desc[TABLE_PORT].empty),
    .bank_level    (u_banks.level),
    .aw_valid      (aw_valid),
    .aw_addr       (aw_addr),
    .aw_len        (aw_len),
    .beat_valid    (beat_valid),
    .desc_valid    (desc_valid),
    .space         (space)
);

bind usk_limg_port usk_limg_port_chk #(
    .ORDER_DEPTH(ORDER_DEPTH)
) u_limg_port_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .order_room     (order_room),
    .order_push     (order_push),
    .order_send     (order_send),
    .order_pop      (order_pop),
    .order_valid    (order_valid),
    .order_head_send(order_head_send),
    .order_read     (order_read),
    .order_count    (order_count)
);
