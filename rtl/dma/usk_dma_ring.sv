// =============================================================================
// usk_dma_ring.sv : ring pointers, frame state and record admission
// =============================================================================

module usk_dma_ring
  import usk_pkg::*;
#(
    parameter int unsigned PEND_W = 6
) (
    input logic clk,
    input logic rst_n,

    input  logic           rec_valid,
    output logic           rec_ready,
    input  usk_rec_entry_t rec_entry,

    input  usk_cam_cfg_t  [CAMERAS-1:0] cam_cfg,
    output usk_cam_stat_t [CAMERAS-1:0] cam_stat,
    output logic          [CAMERAS-1:0] cam_trunc_pub,

    input  usk_slot_t [ SLOTS-1:0] slot_info,
    output logic                   release_valid,
    output logic      [SLOT_W-1:0] release_slot,
    output logic                   publish_valid,

    input  logic                issue_room,
    output logic                issue_reserve,
    output logic                issue_valid,
    output logic [   CAM_W-1:0] issue_cam,
    output logic [  SLOT_W-1:0] issue_slot,
    output logic [  RING_W-1:0] issue_index,
    output logic [REC_BITS-1:0] issue_data,

    input logic              done_valid,
    input logic [ CAM_W-1:0] done_cam,
    input logic [SLOT_W-1:0] done_slot,
    input logic [       1:0] done_resp,

    input logic              limg_issue_valid,
    input logic [SLOT_W-1:0] limg_issue_slot,
    input logic [ SLOTS-1:0] limg_done,

    input  logic                 full_busy,
    output logic                 full_event_valid,
    output usk_err_t             full_event,
    output logic                 bus_event_valid,
    output usk_err_t             bus_event,
    output logic     [SLOTS-1:0] restart_event_valid,
    output usk_err_t [SLOTS-1:0] restart_event
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam logic [1:0] SETTLE_CYCLES = 2'd2;
  localparam int unsigned ORDER_W = $clog2(SLOTS);
  localparam int unsigned LEVEL_W = $clog2(SLOTS + 1);

  // ===========================================================================
  // State
  // ===========================================================================
  // Camera rings
  logic [CAMERAS-1:0][RING_W-1:0] write_ptr;
  logic [CAMERAS-1:0][RING_W-1:0] write_next;
  logic [CAMERAS-1:0][RING_W-1:0] head;
  logic [CAMERAS-1:0][RING_W-1:0] tail;
  logic [CAMERAS-1:0][RING_W-1:0] size_last;
  logic [CAMERAS-1:0]             size_small;
  logic [CAMERAS-1:0]             ring_full;
  logic [CAMERAS-1:0][       1:0] settle;
  logic [CAMERAS-1:0]             halted;
  logic [CAMERAS-1:0]             dropped_since;

  // In-flight frames, one per slot
  logic [  SLOTS-1:0]             frame_open;
  logic [  SLOTS-1:0][ CAM_W-1:0] frame_cam;
  logic [  SLOTS-1:0][RING_W-1:0] frame_start;
  logic [  SLOTS-1:0][RING_W-1:0] frame_end;
  logic [  SLOTS-1:0][PEND_W-1:0] pending;
  logic [  SLOTS-1:0]             end_seen;
  logic [  SLOTS-1:0]             end_written;
  logic [  SLOTS-1:0]             discard;
  logic [  SLOTS-1:0]             failed;
  logic [  SLOTS-1:0]             count_drop;
  logic [  SLOTS-1:0]             truncated;
  logic [  SLOTS-1:0]             limg_clear;

  // ===========================================================================
  // Ring limits
  // ===========================================================================
  // The full flag trails a pointer change by two cycles, so after a camera
  // has moved its pointer, records wait for it to settle.
  // During reset the limits are loaded for pointer zero, so that a record
  // offered in the first cycle after reset sees a settled flag.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CAMERAS; c++) begin
      tail[c]       <= cam_cfg[c].ring_tail;
      size_last[c]  <= cam_cfg[c].ring_size - 1'b1;
      size_small[c] <= cam_cfg[c].ring_size < RING_W'(2);
      if (!rst_n) begin
        write_next[c] <= (cam_cfg[c].ring_size < RING_W'(2)) ? '0 : RING_W'(1);
        ring_full[c]  <= cam_cfg[c].ring_size < RING_W'(2) || cam_cfg[c].ring_tail == RING_W'(1);
      end else begin
        write_next[c] <= (write_ptr[c] >= size_last[c]) ? '0 : write_ptr[c] + 1'b1;
        ring_full[c]  <= size_small[c] || write_next[c] == tail[c];
      end
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================
  logic [ CAM_W-1:0] entry_cam;
  logic [SLOT_W-1:0] entry_slot;
  logic              entry_end;
  logic              entry_skip;
  logic              entry_write;
  logic              entry_drop;
  logic              take;
  logic              take_write;
  logic              take_drop;

  assign entry_cam     = rec_entry.cam;
  assign entry_slot    = rec_entry.slot;
  assign entry_end     = rec_entry.kind == ENTRY_FRAME_END;
  assign entry_skip    = halted[entry_cam] || discard[entry_slot];
  assign entry_write   = !entry_skip && !ring_full[entry_cam];
  assign entry_drop    = !entry_skip && ring_full[entry_cam];

  // Ready is formed from state alone, never from the entry, so it waits until
  // an entry of any camera could be taken.
  assign rec_ready     = (settle == '0) && issue_room && !full_busy;

  assign take          = rec_valid && rec_ready;
  assign take_write    = take && entry_write;
  assign take_drop     = take && entry_drop;
  assign issue_reserve = take_write;

  // ===========================================================================
  // Issue stage
  // ===========================================================================
  // Frames dropped since the last frame end are flagged in the next one
  usk_end_rec_t      end_rec;
  usk_frame_status_t end_status;
  logic              mark_dropped;
  usk_frame_status_t issue_status;
  usk_end_rec_t      issue_rec;

  assign end_rec      = usk_end_rec_t'(rec_entry.data);
  assign end_status   = usk_frame_status_t'(end_rec.status);
  assign mark_dropped = entry_end && dropped_since[entry_cam];

  always_comb begin
    issue_status                = end_status;
    issue_status.dropped_before = end_status.dropped_before || mark_dropped;
    issue_rec                   = end_rec;
    issue_rec.status            = issue_status;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= take_write;
    end
  end

  always_ff @(posedge clk) begin
    if (take_write) begin
      issue_cam   <= entry_cam;
      issue_slot  <= entry_slot;
      issue_index <= write_ptr[entry_cam];
      issue_data  <= issue_rec;
    end
  end

  // ===========================================================================
  // Bus errors and restart
  // ===========================================================================
  logic               bus_error;
  logic               halt_now;
  logic               mark_valid;
  logic [  CAM_W-1:0] mark_cam;
  logic [CAMERAS-1:0] restart_now;
  logic [  SLOTS-1:0] restart_hit;
  logic [  SLOTS-1:0] released_1;
  logic [  SLOTS-1:0] released_2;
  logic [  SLOTS-1:0] publishable;

  assign bus_error = done_valid && done_resp[1];
  assign halt_now  = bus_error && !halted[done_cam];

  // A restart in the cycle of a bus error on the same ring leaves it halted.
  always_comb begin
    for (int c = 0; c < CAMERAS; c++) begin
      restart_now[c] = cam_cfg[c].restart && halted[c] && !(bus_error && done_cam == CAM_W'(c));
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_publishable
    assign publishable[s] = end_written[s] && !failed[s] && !discard[s];
  end

  // The slot table may still show a frame released in the last two cycles, so
  // those slots are masked to keep the restart off the next frame.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      restart_hit[s] = slot_info[s].busy && restart_now[slot_info[s].tag.cam] &&
          !count_drop[s] && !publishable[s] && !released_1[s] && !released_2[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
      mark_cam   <= '0;
    end else begin
      mark_valid <= halt_now;
      mark_cam   <= done_cam;
    end
  end

  // ===========================================================================
  // Release and publication
  // ===========================================================================
  logic                           queue_valid;
  logic [ SLOT_W-1:0]             queue_slot;
  logic                           retire;
  logic [  CAM_W-1:0]             retire_cam;
  logic [  SLOTS-1:0]             retire_mask;
  logic [  SLOTS-1:0][SLOT_W-1:0] order;
  logic [ORDER_W-1:0]             order_head;
  logic [ORDER_W-1:0]             order_tail;
  logic [LEVEL_W-1:0]             order_count;

  // Frame ends in arrival order. A slot queues at most once, so there is
  // always room, also in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (take && entry_end) order_tail <= order_tail + 1'b1;
      if (retire) order_head <= order_head + 1'b1;
      order_count <= order_count + LEVEL_W'(take && entry_end) - LEVEL_W'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (take && entry_end) order[order_tail] <= entry_slot;
  end

  assign queue_valid = order_count != '0;
  assign queue_slot  = order[order_head];

  // A frame with a label image also waits until its image and remap table
  // bursts have all been issued, so that its pending count is complete.
  for (genvar s = 0; s < SLOTS; s++) begin : g_limg_clear
    assign limg_clear[s] = !(LABEL_IMAGE && slot_info[s].ctx.label_image) || limg_done[s];
  end

  assign retire     = queue_valid && pending[queue_slot] == '0 && limg_clear[queue_slot];
  assign retire_cam = frame_cam[queue_slot];

  always_comb begin
    retire_mask = '0;
    if (retire) retire_mask[queue_slot] = 1'b1;
  end

  // A label image burst can be issued after the records of the camera's next
  // frame, so that frame can be complete when the error of an earlier one
  // comes back. Every frame of the halted camera from the first one not
  // complete on is failed, and a restart resumes after the last frame still
  // to be published, or at the head.
  logic [  SLOTS-1:0]             fail_queued;
  logic [CAMERAS-1:0][RING_W-1:0] resume_ptr;

  always_comb begin
    logic              failing;
    logic [SLOT_W-1:0] slot;
    failing     = 1'b0;
    fail_queued = '0;
    resume_ptr  = head;
    for (int k = 0; k < SLOTS; k++) begin
      slot = order[ORDER_W'(order_head+ORDER_W'(k))];
      if (LEVEL_W'(k) < order_count) begin
        if (frame_cam[slot] == mark_cam &&
            (failing || failed[slot] || pending[slot] != '0 || !limg_clear[slot])) begin
          failing           = 1'b1;
          fail_queued[slot] = 1'b1;
        end
        if (publishable[slot]) resume_ptr[frame_cam[slot]] = frame_end[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      release_slot  <= '0;
      publish_valid <= 1'b0;
      released_1    <= '0;
      released_2    <= '0;
      cam_trunc_pub <= '0;
      for (int c = 0; c < CAMERAS; c++) begin
        cam_stat[c] <= '0;
      end
    end else begin
      release_valid <= retire;
      release_slot  <= queue_slot;
      publish_valid <= retire && publishable[queue_slot];
      released_1    <= retire_mask;
      released_2    <= released_1;
      cam_trunc_pub <= '0;
      for (int c = 0; c < CAMERAS; c++) begin
        cam_stat[c].head       <= head[c];
        cam_stat[c].halted     <= halted[c];
        cam_stat[c].frame_done <= 1'b0;
        cam_stat[c].drop       <= 1'b0;
        cam_stat[c].halt       <= halt_now && done_cam == CAM_W'(c);
      end
      if (retire && publishable[queue_slot]) begin
        cam_stat[retire_cam].frame_done <= 1'b1;
        cam_trunc_pub[retire_cam]       <= truncated[queue_slot];
      end
      if (retire && (count_drop[queue_slot] || restart_hit[queue_slot])) begin
        cam_stat[retire_cam].drop <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Camera state
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr     <= '0;
      head          <= '0;
      settle        <= '0;
      halted        <= '0;
      dropped_since <= '0;
    end else begin
      for (int c = 0; c < CAMERAS; c++) begin
        if (settle[c] != '0) settle[c] <= settle[c] - 1'b1;
      end

      if (take_write) begin
        write_ptr[entry_cam] <= write_next[entry_cam];
        settle[entry_cam]    <= SETTLE_CYCLES;
        if (entry_end) dropped_since[entry_cam] <= 1'b0;
      end

      // A dropped frame gives back the slots it has written
      if (take_drop) begin
        if (frame_open[entry_slot]) write_ptr[entry_cam] <= frame_start[entry_slot];
        settle[entry_cam]        <= SETTLE_CYCLES;
        dropped_since[entry_cam] <= 1'b1;
      end

      if (retire && publishable[queue_slot]) head[retire_cam] <= frame_end[queue_slot];

      // The halted frame is lost, which the next frame end reports
      if (halt_now) begin
        halted[done_cam]        <= 1'b1;
        dropped_since[done_cam] <= 1'b1;
      end

      for (int c = 0; c < CAMERAS; c++) begin
        if (restart_now[c]) begin
          halted[c]    <= 1'b0;
          write_ptr[c] <= resume_ptr[c];
          settle[c]    <= SETTLE_CYCLES;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (restart_hit[s]) dropped_since[slot_info[s].tag.cam] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open  <= '0;
      frame_cam   <= '0;
      frame_start <= '0;
      frame_end   <= '0;
      pending     <= '0;
      end_seen    <= '0;
      end_written <= '0;
      discard     <= '0;
      failed      <= '0;
      count_drop  <= '0;
      truncated   <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        pending[s] <= pending[s] + PEND_W'(take_write && entry_slot == SLOT_W'(s))
            + PEND_W'(limg_issue_valid && limg_issue_slot == SLOT_W'(s))
            - PEND_W'(done_valid && done_slot == SLOT_W'(s));
      end

      if (take) begin
        if (!frame_open[entry_slot]) begin
          frame_open[entry_slot]  <= 1'b1;
          frame_cam[entry_slot]   <= entry_cam;
          frame_start[entry_slot] <= write_ptr[entry_cam];
        end
        if (entry_end) end_seen[entry_slot] <= 1'b1;
      end

      if (take_write && entry_end) begin
        end_written[entry_slot] <= 1'b1;
        frame_end[entry_slot]   <= write_next[entry_cam];
        truncated[entry_slot]   <= end_status.truncated;
      end

      if (take_drop) begin
        discard[entry_slot]    <= 1'b1;
        count_drop[entry_slot] <= 1'b1;
      end

      if (bus_error) failed[done_slot] <= 1'b1;

      // Every unfinished frame of a halted ring is failed, a cycle after the
      // halt so that writes admitted in the halt cycle are counted.
      if (mark_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (frame_open[s] && frame_cam[s] == mark_cam &&
              (pending[s] != '0 || !end_seen[s] || !limg_clear[s] || fail_queued[s])) begin
            failed[s] <= 1'b1;
          end
        end
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (restart_hit[s]) begin
          discard[s]    <= 1'b1;
          count_drop[s] <= 1'b1;
        end
      end

      // Release clears the slot for its next frame
      if (retire) begin
        frame_open[queue_slot]  <= 1'b0;
        end_seen[queue_slot]    <= 1'b0;
        end_written[queue_slot] <= 1'b0;
        discard[queue_slot]     <= 1'b0;
        failed[queue_slot]      <= 1'b0;
        count_drop[queue_slot]  <= 1'b0;
        truncated[queue_slot]   <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================
  always_comb begin
    full_event_valid  = take_drop;
    full_event.code   = ERR_RING_FULL;
    full_event.cam    = entry_cam;
    full_event.seq    = rec_entry.seq;
    full_event.detail = '0;

    bus_event_valid   = halt_now;
    bus_event.code    = (done_resp == RESP_DECERR) ? ERR_DECERR : ERR_SLVERR;
    bus_event.cam     = done_cam;
    bus_event.seq     = slot_info[done_slot].tag.seq;
    bus_event.detail  = '0;

    for (int s = 0; s < SLOTS; s++) begin
      restart_event_valid[s]  = restart_hit[s];
      restart_event[s].code   = ERR_RESTART_DROP;
      restart_event[s].cam    = slot_info[s].tag.cam;
      restart_event[s].seq    = slot_info[s].tag.seq;
      restart_event[s].detail = '0;
    end
  end

endmodule
