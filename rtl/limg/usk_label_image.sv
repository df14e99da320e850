// =============================================================================
// usk_label_image.sv : label image and remap table writer
// =============================================================================

module usk_label_image
  import usk_pkg::*;
  import usk_limg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    usk_limg_if.limg limg,
    usk_slot_if.user slots,

    input  logic              commit_valid,
    input  logic [SLOT_W-1:0] commit_slot,
    input  logic              release_valid,
    input  logic [SLOT_W-1:0] release_slot,
    output logic              remap_free,

    input logic [CAMERAS-1:0] cam_halted,

    output logic [LIMG_PORTS-1:0]                 aw_valid,
    input  logic [LIMG_PORTS-1:0]                 aw_ready,
    output logic [LIMG_PORTS-1:0][  AXI_ID_W-1:0] aw_id,
    output logic [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] aw_addr,
    output logic [LIMG_PORTS-1:0][           7:0] aw_len,
    output logic [LIMG_PORTS-1:0][    SLOT_W-1:0] aw_slot,
    output logic [LIMG_PORTS-1:0]                 w_valid,
    input  logic [LIMG_PORTS-1:0]                 w_ready,
    output logic [LIMG_PORTS-1:0][AXI_DATA_W-1:0] w_data,
    output logic [LIMG_PORTS-1:0][AXI_STRB_W-1:0] w_strb,
    output logic [LIMG_PORTS-1:0]                 w_last,

    output logic [SLOTS-1:0] done
);

  localparam int unsigned PORTS = LIMG_PORTS;
  localparam int unsigned IMAGE_PORT = 0;
  localparam int unsigned TABLE_PORT = 1;
  localparam int unsigned PASS_QUEUE = BUFFERS;
  localparam int unsigned PASS_LEVEL_W = $clog2(PASS_QUEUE + 1);

  // ===========================================================================
  // Remap buffer ownership
  // ===========================================================================
  // A frame with the label image on takes a buffer the cycle after its commit,
  // when its slot entry is valid. In that cycle remap_free counts a buffer as
  // taken by any commit, so the next commit cannot see it free.
  logic [ BUFFERS-1:0]               held;
  logic [   SLOTS-1:0]               slot_owns;
  logic [   SLOTS-1:0][BUFFER_W-1:0] slot_buffer;
  logic                              commit_q;
  logic [  SLOT_W-1:0]               commit_slot_q;
  logic                              take_buffer;
  logic [BUFFER_W-1:0]               free_buffer;

  assign take_buffer = commit_q && slots.info[commit_slot_q].ctx.label_image;

  always_comb begin
    free_buffer = '0;
    for (int b = BUFFERS - 1; b >= 0; b--) begin
      if (!held[b]) free_buffer = BUFFER_W'(b);
    end
  end

  always_comb begin
    int unsigned free_count;
    free_count = 0;
    for (int b = 0; b < BUFFERS; b++) free_count += int'(!held[b]);
    remap_free = free_count > int'(commit_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q  <= 1'b0;
      held      <= '0;
      slot_owns <= '0;
    end else begin
      commit_q <= commit_valid;
      if (release_valid && slot_owns[release_slot]) begin
        held[slot_buffer[release_slot]] <= 1'b0;
        slot_owns[release_slot]         <= 1'b0;
      end
      if (take_buffer) begin
        held[free_buffer]        <= 1'b1;
        slot_owns[commit_slot_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) commit_slot_q <= commit_slot;
    if (take_buffer) slot_buffer[commit_slot_q] <= free_buffer;
  end

  // ===========================================================================
  // Entry writes
  // ===========================================================================
  // Links and completed roots are taken in the same cycle, so a frame end is
  // never taken ahead of a link that waits.
  logic                                                 banks_ready;
  logic             [ ENTRY_LANES-1:0]                  write_valid;
  usk_remap_write_t [ ENTRY_LANES-1:0]                  write;
  usk_remap_t       [ ENTRY_LANES-1:0]                  lane;
  logic             [     BUFFERS-1:0]                  buffer_idle;
  logic                                                 pass_push;
  logic                                                 pass_room;
  logic             [PASS_LEVEL_W-1:0]                  pass_count;
  usk_remap_pass_t                                      pass_in;
  logic                                                 pass_active;
  logic             [    BUFFER_W-1:0]                  pass_buffer;
  logic             [       BANKS-1:0]                  pass_en;
  logic                                                 pass_we;
  logic             [       BANKS-1:0][BANK_ADDR_W-1:0] pass_addr;
  usk_remap_entry_t [       BANKS-1:0]                  pass_wdata;
  usk_remap_entry_t [       BANKS-1:0]                  pass_rdata;

  for (genvar k = 0; k < LINK_LANES; k++) begin : g_link
    assign lane[k]        = limg.link[k];
    assign write_valid[k] = limg.link_valid[k];
  end

  // A frame end carries no entry. It comes only in lane 0, so one seen in
  // another lane is dropped.
  for (genvar k = 0; k < DONE_LANES; k++) begin : g_root
    assign lane[LINK_LANES+k]        = limg.done[k].entry;
    assign write_valid[LINK_LANES+k] = limg.done_valid[k] && !limg.done[k].frame_end && pass_room;
  end

  for (genvar k = 0; k < ENTRY_LANES; k++) begin : g_lane
    assign write[k].buffer      = slot_buffer[lane[k].slot];
    assign write[k].bank        = lane[k].pid[BANK_W-1:0];
    assign write[k].addr        = lane[k].pid[PID_W-1:BANK_W];
    assign write[k].entry.kind  = lane[k].kind;
    assign write[k].entry.value = lane[k].value;
  end

  // Nothing is taken while reset is sampled low. A register stands in for
  // rst_n, so that rst_n has no path through to the ready outputs.
  logic live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign limg.link_ready = banks_ready && live;
  assign pass_room       = pass_count < PASS_LEVEL_W'(PASS_QUEUE);
  assign limg.done_ready = banks_ready && live && pass_room;
  assign pass_push       = limg.done_valid[0] && limg.done_ready && limg.done[0].frame_end;

  always_comb begin
    pass_in.buffer   = slot_buffer[limg.done[0].entry.slot];
    pass_in.slot     = limg.done[0].entry.slot;
    pass_in.cam      = slots.info[limg.done[0].entry.slot].tag.cam;
    pass_in.count    = limg.done[0].pid_count;
    pass_in.base     = slots.info[limg.done[0].entry.slot].remap_base;
    pass_in.poisoned = limg.done[0].poisoned;
  end

  usk_limg_banks u_banks (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(write_valid),
      .write      (write),
      .write_ready(banks_ready),
      .buffer_idle(buffer_idle),
      .pass_active(pass_active),
      .pass_buffer(pass_buffer),
      .pass_en    (pass_en),
      .pass_we    (pass_we),
      .pass_addr  (pass_addr),
      .pass_wdata (pass_wdata),
      .pass_rdata (pass_rdata)
  );

  // ===========================================================================
  // Remap pass
  // ===========================================================================
  logic            req_valid;
  logic            req_ready;
  usk_remap_pass_t req;
  // Room is taken from the level
  /* verilator lint_off UNUSEDSIGNAL */
  logic            pass_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_fifo_flop #(
      .WIDTH($bits(usk_remap_pass_t)),
      .DEPTH(PASS_QUEUE)
  ) u_pass_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pass_push),
      .in_ready (pass_in_ready),
      .in_data  (pass_in),
      .out_valid(req_valid),
      .out_ready(req_ready),
      .out_data (req),
      .count    (pass_count)
  );

  logic           [PORTS-1:0] beat_valid;
  usk_limg_beat_t [PORTS-1:0] beat;
  logic           [PORTS-1:0] desc_valid;
  usk_limg_desc_t [PORTS-1:0] desc;
  logic           [PORTS-1:0] space;

  usk_limg_pass u_pass (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .buffer_idle(buffer_idle),
      .pass_active(pass_active),
      .pass_buffer(pass_buffer),
      .pass_en    (pass_en),
      .pass_we    (pass_we),
      .pass_addr  (pass_addr),
      .pass_wdata (pass_wdata),
      .pass_rdata (pass_rdata),
      .beat_valid (beat_valid[TABLE_PORT]),
      .beat       (beat[TABLE_PORT]),
      .desc_valid (desc_valid[TABLE_PORT]),
      .desc       (desc[TABLE_PORT]),
      .space      (space[TABLE_PORT])
  );

  // ===========================================================================
  // Image rows
  // ===========================================================================
  // Frames with the label image are written in commit order. Each holds a
  // remap buffer until the writer is done with it, so the order queue needs
  // no more entries than there are buffers.
  logic                         run_ready;
  logic                         order_valid;
  logic [           SLOT_W-1:0] order_slot;
  logic                         order_pop;
  // Room is implied by the buffers
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         order_in_ready;
  logic [$clog2(BUFFERS+1)-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign limg.run_ready = run_ready && live;

  usk_fifo_flop #(
      .WIDTH(SLOT_W),
      .DEPTH(BUFFERS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_buffer),
      .in_ready (order_in_ready),
      .in_data  (commit_slot_q),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_slot),
      .count    (order_count)
  );

  usk_limg_writer u_writer (
      .clk        (clk),
      .rst_n      (rst_n),
      .run_valid  (limg.run_valid),
      .run        (limg.run),
      .run_ready  (run_ready),
      .slot_info  (slots.info),
      .order_valid(order_valid),
      .order_slot (order_slot),
      .order_pop  (order_pop),
      .beat_valid (beat_valid[IMAGE_PORT]),
      .beat       (beat[IMAGE_PORT]),
      .desc_valid (desc_valid[IMAGE_PORT]),
      .desc       (desc[IMAGE_PORT]),
      .space      (space[IMAGE_PORT])
  );

  // ===========================================================================
  // Bus ports
  // ===========================================================================
  // The halt flags are registered, because from the record DMA straight to
  // aw_valid they missed the clock. A burst can then still start in the cycle
  // after a halt, like a burst queued at the bus interface before it.
  logic [CAMERAS-1:0]             halted;
  logic [  PORTS-1:0]             port_done;
  logic [  PORTS-1:0][SLOT_W-1:0] port_done_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted <= '0;
    end else begin
      halted <= cam_halted;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    usk_limg_port u_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .beat_valid(beat_valid[p]),
        .beat      (beat[p]),
        .desc_valid(desc_valid[p]),
        .desc      (desc[p]),
        .space     (space[p]),
        .cam_halted(halted),
        .aw_valid  (aw_valid[p]),
        .aw_ready  (aw_ready[p]),
        .aw_id     (aw_id[p]),
        .aw_addr   (aw_addr[p]),
        .aw_len    (aw_len[p]),
        .aw_slot   (aw_slot[p]),
        .w_valid   (w_valid[p]),
        .w_ready   (w_ready[p]),
        .w_data    (w_data[p]),
        .w_strb    (w_strb[p]),
        .w_last    (w_last[p]),
        .done_valid(port_done[p]),
        .done_slot (port_done_slot[p])
    );
  end

  // ===========================================================================
  // Frames fully issued
  // ===========================================================================
  // done is registered, so it rises with the record DMA's count of the last
  // burst and never ahead of it.
  logic [PORTS-1:0][SLOTS-1:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (commit_valid && commit_slot == SLOT_W'(s)) issued[p][s] <= 1'b0;
          if (port_done[p] && port_done_slot[p] == SLOT_W'(s)) issued[p][s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    done = '1;
    for (int p = 0; p < PORTS; p++) done &= issued[p];
  end

endmodule
