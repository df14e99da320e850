// =============================================================================
// usk_completion.sv : filter, record formatting, frame end and record queue
// =============================================================================

module usk_completion
  import usk_pkg::*;
#(
    parameter int unsigned ECC_SOURCES = 2,
    parameter bit          HISTOGRAM   = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic            [ECC_SOURCES-1:0] ecc_corr,
    input  logic            [ECC_SOURCES-1:0] ecc_uncorr,
           usk_done_if.dst                    done,
           usk_slot_if.user                   slots,
           usk_rec_if.src                     rec,
           usk_free_if.src                    free,
           usk_limg_if.comp                   limg,
           usk_err_if.src                     err,
    // Histogram records are taken only when HISTOGRAM is set
    // verilator lint_off UNUSEDSIGNAL
    input  logic                              hist_valid,
    output logic                              hist_ready,
    input  usk_rec_entry_t                    hist_entry
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned DONE_LANE_W = DONE_LANES > 1 ? $clog2(DONE_LANES) : 1;
  localparam int unsigned DONE_COUNT_W = $clog2(DONE_LANES + 1);
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FRAME_COUNT_W = 27;
  localparam int unsigned ECC_TALLY_W = 16;
  localparam int unsigned END_RECORDS_W = 24;
  localparam int unsigned END_BYTE_W = 8;
  localparam int unsigned ECC_STEP_W = $clog2(ECC_SOURCES + 1);
  localparam int unsigned HIST_COUNT_W = $clog2(HIST_RECS + 1);

  // ===========================================================================
  // ECC event counts
  // ===========================================================================
  // Events are counted up to the cycle in which a frame end is taken, and an
  // event in that cycle starts the count of the next frame end.
  logic                   end_take;
  logic [ ECC_STEP_W-1:0] corr_step;
  logic [ ECC_STEP_W-1:0] uncorr_step;
  logic [  ECC_TALLY_W:0] corr_sum;
  logic [  ECC_TALLY_W:0] uncorr_sum;
  logic [ECC_TALLY_W-1:0] corr_count;
  logic [ECC_TALLY_W-1:0] uncorr_count;

  assign end_take = done.valid[0] && done.ready && done.data[0].frame_end;

  always_comb begin
    corr_step   = '0;
    uncorr_step = '0;
    for (int i = 0; i < ECC_SOURCES; i++) begin
      corr_step   = corr_step + ECC_STEP_W'(ecc_corr[i]);
      uncorr_step = uncorr_step + ECC_STEP_W'(ecc_uncorr[i]);
    end
  end

  assign corr_sum   = {1'b0, corr_count} + (ECC_TALLY_W + 1)'(corr_step);
  assign uncorr_sum = {1'b0, uncorr_count} + (ECC_TALLY_W + 1)'(uncorr_step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_count   <= '0;
      uncorr_count <= '0;
    end else if (end_take) begin
      corr_count   <= ECC_TALLY_W'(corr_step);
      uncorr_count <= ECC_TALLY_W'(uncorr_step);
    end else begin
      corr_count   <= corr_sum[ECC_TALLY_W] ? '1 : corr_sum[ECC_TALLY_W-1:0];
      uncorr_count <= uncorr_sum[ECC_TALLY_W] ? '1 : uncorr_sum[ECC_TALLY_W-1:0];
    end
  end

  // ===========================================================================
  // Format and filter
  // ===========================================================================
  // The first stage is a skid buffer that holds both lanes of a transfer, so
  // done.ready comes from a register. Taken from the move below, it timed
  // free.ready and limg.done_ready through to the port. The ECC counts of a
  // frame end are held with it. The buffer loads its output register also
  // when empty, so c1_done is used only in a move.
  typedef struct packed {
    logic [DONE_LANES-1:0]      valid;
    usk_done_t [DONE_LANES-1:0] done;
    logic [ECC_TALLY_W-1:0]     corr;
    logic [ECC_TALLY_W-1:0]     uncorr;
  } c1_entry_t;

  logic      take;
  c1_entry_t done_entry;
  c1_entry_t c1_entry;
  logic      c1_valid;
  logic      c1_move;

  // The counts change in every clock, so the buffer is offered an entry
  // only in a clock that takes it, and never holds its input waiting
  assign take = |done.valid && done.ready;

  always_comb begin
    done_entry.valid  = done.valid;
    done_entry.done   = done.data;
    done_entry.corr   = corr_count;
    done_entry.uncorr = uncorr_count;
  end

  usk_skid #(
      .WIDTH($bits(c1_entry_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (done.ready),
      .in_data  (done_entry),
      .out_valid(c1_valid),
      .out_ready(c1_move),
      .out_data (c1_entry)
  );

  logic          [DONE_LANES-1:0] c1_lane;
  logic                           c1_end;
  usk_done_t     [DONE_LANES-1:0] c1_done;
  usk_slot_t     [DONE_LANES-1:0] c1_slot;
  usk_comp_rec_t [DONE_LANES-1:0] c1_rec;
  logic          [DONE_LANES-1:0] c1_drop;

  // The corner count's add is split across the stage register, because the
  // whole add behind c1_done missed the clock in the default build.
  localparam int unsigned CORNER_W = $bits(c1_rec[0].quad_corner);
  localparam int unsigned CORNER_LOW_W = 14;
  localparam int unsigned CORNER_HIGH_W = CORNER_W - CORNER_LOW_W;

  logic [DONE_LANES-1:0][CORNER_LOW_W:0] c1_corner;

  assign c1_lane = c1_entry.valid;
  assign c1_done = c1_entry.done;
  assign c1_end  = c1_lane[0] && c1_done[0].frame_end;

  for (genvar l = 0; l < DONE_LANES; l++) begin : g_format
    assign c1_slot[l] = slots.info[c1_done[l].slot];

    usk_comp_format u_format (
        .done     (c1_done[l]),
        .slot_info(c1_slot[l]),
        .rec      (c1_rec[l]),
        .drop     (c1_drop[l])
    );

    // Low half of the corner count, with its carry
    assign c1_corner[l] = (CORNER_LOW_W + 1)'(c1_done[l].feat.q1[CORNER_LOW_W-1:0]) +
        (CORNER_LOW_W + 1)'(c1_done[l].feat.q3[CORNER_LOW_W-1:0]);
  end

  // ===========================================================================
  // Stage register
  // ===========================================================================
  // A frame end comes alone in lane 0, so the frame-end fields are kept for
  // lane 0 only.
  logic                                                c2_valid;
  logic                                                c2_complete;
  logic                                                c2_frame_end;
  logic           [ECC_TALLY_W-1:0]                    c2_corr;
  logic           [ECC_TALLY_W-1:0]                    c2_uncorr;
  /* verilator lint_off UNUSEDSIGNAL */
  usk_frame_end_t                                      c2_end_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [PID_COUNT_W-1:0]                    c2_pid_count;
  logic           [ DONE_LANES-1:0]                    c2_lane;
  logic           [ DONE_LANES-1:0]                    c2_drop;
  logic           [ DONE_LANES-1:0]                    c2_poison;
  logic           [ DONE_LANES-1:0]                    c2_limg;
  logic           [ DONE_LANES-1:0][      LABEL_W-1:0] c2_label;
  logic           [ DONE_LANES-1:0][       SLOT_W-1:0] c2_slot;
  logic           [ DONE_LANES-1:0][        PID_W-1:0] c2_pid;
  logic           [ DONE_LANES-1:0][FRAME_COUNT_W-1:0] c2_area;
  /* verilator lint_off UNUSEDSIGNAL */
  usk_comp_rec_t  [ DONE_LANES-1:0]                    c2_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  usk_comp_rec_t  [ DONE_LANES-1:0]                    c2_rec_out;
  logic           [ DONE_LANES-1:0][   CORNER_LOW_W:0] c2_corner;
  logic           [ DONE_LANES-1:0][CORNER_HIGH_W-1:0] c2_q1_high;
  logic           [ DONE_LANES-1:0][CORNER_HIGH_W-1:0] c2_q3_high;
  logic           [ DONE_LANES-1:0][CORNER_HIGH_W-1:0] c2_corner_high;
  logic           [ DONE_LANES-1:0]                    c2_pushed;
  logic           [ DONE_LANES-1:0]                    c2_freed;
  logic           [ DONE_LANES-1:0]                    c2_sent;

  assign c1_move = c1_valid && (!c2_valid || c2_complete);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_valid <= 1'b0;
    end else if (!c2_valid || c2_complete) begin
      c2_valid <= c1_move;
    end
  end

  always_ff @(posedge clk) begin
    if (c1_move) begin
      c2_frame_end <= c1_end;
      c2_corr      <= c1_entry.corr;
      c2_uncorr    <= c1_entry.uncorr;
      c2_end_info  <= c1_done[0].end_info;
      c2_pid_count <= c1_done[0].pid_count;
      c2_lane      <= c1_lane;
      for (int l = 0; l < DONE_LANES; l++) begin
        c2_drop[l]    <= c1_drop[l] && !c1_end;
        c2_poison[l]  <= c1_done[l].poison;
        c2_limg[l]    <= LABEL_IMAGE && c1_slot[l].ctx.label_image;
        c2_label[l]   <= c1_done[l].label;
        c2_slot[l]    <= c1_done[l].slot;
        c2_pid[l]     <= c1_done[l].pid;
        c2_area[l]    <= FRAME_COUNT_W'(c1_done[l].feat.area);
        c2_rec[l]     <= c1_rec[l];
        c2_corner[l]  <= c1_corner[l];
        c2_q1_high[l] <= c1_done[l].feat.q1[CORNER_W-1:CORNER_LOW_W];
        c2_q3_high[l] <= c1_done[l].feat.q3[CORNER_W-1:CORNER_LOW_W];
      end
    end
  end

  // Corner count high half
  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      c2_corner_high[l] = c2_q1_high[l] + c2_q3_high[l] +
          CORNER_HIGH_W'(c2_corner[l][CORNER_LOW_W]);
      c2_rec_out[l] = c2_rec[l];
      c2_rec_out[l].quad_corner = {c2_corner_high[l], c2_corner[l][CORNER_LOW_W-1:0]};
    end
  end

  // ===========================================================================
  // Queue push and label free
  // ===========================================================================
  logic                              push_valid;
  logic                              push_ready;
  usk_rec_entry_t                    push_entry;
  logic           [  DONE_LANES-1:0] push_wanted;
  logic           [ DONE_LANE_W-1:0] push_lane;
  logic           [  DONE_LANES-1:0] push_now;
  logic           [  DONE_LANES-1:0] queued;
  logic           [  DONE_LANES-1:0] limg_wanted;
  logic           [  DONE_LANES-1:0] lane_done;
  logic                              hist_phase;
  logic           [HIST_COUNT_W-1:0] hist_sent;

  // A frame end first passes the frame's histogram records from the
  // histogram unit into the queue, then its own record.
  assign hist_phase = HISTOGRAM && c2_valid && c2_frame_end && hist_sent != HIST_COUNT_W'(HIST_RECS);
  assign hist_ready = hist_phase && push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_sent <= '0;
    end else if (c2_complete) begin
      hist_sent <= '0;
    end else if (hist_valid && hist_ready) begin
      hist_sent <= hist_sent + 1'b1;
    end
  end

  // Kept records enter the queue in lane order, one a clock
  assign push_wanted = {DONE_LANES{c2_valid}} & c2_lane & ~c2_drop & ~c2_pushed;

  always_comb begin
    push_lane = '0;
    for (int l = DONE_LANES - 1; l >= 0; l--) begin
      if (push_wanted[l]) push_lane = DONE_LANE_W'(l);
    end
  end

  assign push_valid = hist_phase ? hist_valid : |push_wanted;

  // A lane frees its label once its record is in the queue or dropped, so a
  // label never returns before its record. The free can go in the same
  // cycle as the push.
  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      push_now[l] = push_wanted[l] && push_lane == DONE_LANE_W'(l) && push_ready && !hist_phase;
      queued[l] = c2_drop[l] || c2_pushed[l] || push_now[l];
      free.valid[l] = c2_valid && c2_lane[l] && !c2_frame_end && !c2_freed[l] && queued[l];
      free.label[l] = c2_label[l];
      lane_done[l] = !c2_lane[l] || (queued[l] && (c2_frame_end || c2_freed[l] || free.ready) &&
          (!limg_wanted[l] || limg.done_ready));
    end
  end

  assign c2_complete = c2_valid && &lane_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_pushed <= '0;
      c2_freed  <= '0;
      c2_sent   <= '0;
    end else if (c2_complete) begin
      c2_pushed <= '0;
      c2_freed  <= '0;
      c2_sent   <= '0;
    end else begin
      c2_pushed <= c2_pushed | push_now;
      c2_freed  <= c2_freed | (free.valid & {DONE_LANES{free.ready}});
      c2_sent   <= c2_sent | (limg.done_valid & {DONE_LANES{limg.done_ready}});
    end
  end

  // ===========================================================================
  // Frame counts
  // ===========================================================================
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] components;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] filtered;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] area_sum;
  logic [SLOTS-1:0]                    poisoned;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] component_step;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] filtered_step;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] area_step;
  logic [SLOTS-1:0]                    poison_step;

  // Both lanes of a pair add to the counts of their own slots
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      component_step[s] = '0;
      filtered_step[s]  = '0;
      area_step[s]      = '0;
      poison_step[s]    = 1'b0;
      for (int l = 0; l < DONE_LANES; l++) begin
        if (c2_lane[l] && c2_slot[l] == SLOT_W'(s)) begin
          component_step[s] = component_step[s] + DONE_COUNT_W'(1);
          filtered_step[s]  = filtered_step[s] + DONE_COUNT_W'(c2_drop[l]);
          area_step[s]      = area_step[s] + c2_area[l];
          poison_step[s]    = poison_step[s] || c2_poison[l];
        end
      end
    end
  end

  // A poisoned record may have lost its ID, so its frame's label image is
  // not reported valid
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      components <= '0;
      filtered   <= '0;
      area_sum   <= '0;
      poisoned   <= '0;
    end else if (c2_complete) begin
      if (c2_frame_end) begin
        components[c2_slot[0]] <= '0;
        filtered[c2_slot[0]]   <= '0;
        area_sum[c2_slot[0]]   <= '0;
        poisoned[c2_slot[0]]   <= 1'b0;
      end else begin
        for (int s = 0; s < SLOTS; s++) begin
          components[s] <= components[s] + FRAME_COUNT_W'(component_step[s]);
          filtered[s]   <= filtered[s] + FRAME_COUNT_W'(filtered_step[s]);
          area_sum[s]   <= area_sum[s] + area_step[s];
          if (poison_step[s]) poisoned[s] <= 1'b1;
        end
      end
    end
  end

  // Index of each lane's record in its frame, which a kept lane 0 of the
  // same slot moves on by one. On a frame end it is the frame's record count.
  logic [DONE_LANES-1:0][END_RECORDS_W-1:0] record_index;

  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      record_index[l] = END_RECORDS_W'(components[c2_slot[l]] - filtered[c2_slot[l]]);
      for (int k = 0; k < l; k++) begin
        if (c2_lane[k] && !c2_drop[k] && c2_slot[k] == c2_slot[l]) begin
          record_index[l] = record_index[l] + END_RECORDS_W'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Queue entry
  // ===========================================================================
  // Only the tag, frame size and status of the slots are used here
  /* verilator lint_off UNUSEDSIGNAL */
  usk_slot_t                      c2_info;
  usk_slot_t                      push_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              [SLOT_W-1:0] push_slot;
  usk_end_rec_t                   end_rec;
  usk_frame_status_t              end_status;

  assign c2_info   = slots.info[c2_slot[0]];
  assign push_slot = c2_slot[push_lane];
  assign push_info = slots.info[push_slot];

  // Label image of the frame
  localparam logic [PID_COUNT_W-1:0] PID_LIMIT = PID_COUNT_W'(PID_MAX_IDS);

  logic                   c2_limg_full;
  logic [PID_COUNT_W-1:0] c2_ids;

  assign c2_limg_full = c2_pid_count > PID_LIMIT;
  assign c2_ids       = c2_limg_full ? PID_LIMIT : c2_pid_count;

  always_comb begin
    end_status = c2_info.status;
    end_status.truncated = c2_info.status.truncated || c2_end_info.truncated;
    end_status.overflowed = c2_info.status.overflowed || c2_end_info.overflowed;
    end_status.histogram = HISTOGRAM;
    end_status.label_image_valid = c2_limg[0] && !c2_limg_full && !end_status.overflowed &&
        !poisoned[c2_slot[0]];

    end_rec = '0;
    end_rec.flags.kind = KIND_FRAME_END;
    end_rec.records = record_index[0];
    end_rec.camera = END_BYTE_W'(c2_info.tag.cam);
    end_rec.set = END_BYTE_W'(c2_info.tag.set);
    end_rec.seq = c2_info.tag.seq;
    end_rec.status = end_status;
    end_rec.width[DIM_W-1:0] = c2_info.ctx.width;
    end_rec.height[HEIGHT_W-1:0] = c2_info.ctx.height;
    end_rec.last_row[ROW_W-1:0] = c2_end_info.last_row;
    end_rec.components = components[c2_slot[0]];
    end_rec.filtered = filtered[c2_slot[0]];
    end_rec.fg_pixels = area_sum[c2_slot[0]] + c2_end_info.unlabeled;
    end_rec.unlabeled = c2_end_info.unlabeled;
    end_rec.ecc_corrected = c2_corr;
    end_rec.ecc_uncorrected = c2_uncorr;
    end_rec.ids = c2_limg[0] ? c2_ids : '0;

    push_entry = '0;
    push_entry.slot = push_slot;
    push_entry.cam = push_info.tag.cam;
    push_entry.seq = push_info.tag.seq;
    if (hist_phase) begin
      push_entry = hist_entry;
    end else if (c2_frame_end) begin
      push_entry.kind = ENTRY_FRAME_END;
      push_entry.data = end_rec;
    end else begin
      push_entry.kind = ENTRY_COMPONENT;
      push_entry.data = c2_rec_out[push_lane];
    end
  end

  // ===========================================================================
  // Record queue
  // ===========================================================================
  // Room is taken from the registered fill level, so rec.ready has no path
  // through the queue to free.valid, hist_ready or limg.done_valid.
  logic [QUEUE_COUNT_W-1:0] queue_count;
  // Always set while the level is below the depth
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_ready = queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH);

  usk_fifo #(
      .WIDTH($bits(usk_rec_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid && push_ready),
      .in_ready (queue_in_ready),
      .in_data  (push_entry),
      .out_valid(rec.valid),
      .out_ready(rec.ready),
      .out_data (rec.data),
      .count    (queue_count)
  );

  // ===========================================================================
  // Label image entries and errors
  // ===========================================================================
  // Every root of a label-image frame that got an ID names its record index,
  // or PID_NONE when the filter drops it. The frame end goes alone in lane 0
  // after the frame's last root and carries the frame's ID count. It also
  // carries the poisoned flag, because a poisoned record may have lost its ID
  // and left entries of the table unwritten.
  usk_remap_done_t [DONE_LANES-1:0] limg_entry;
  logic                             full_logged;

  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      limg_wanted[l] = c2_valid && c2_lane[l] && c2_limg[l] && !hist_phase && !c2_sent[l] &&
          (c2_frame_end || c2_pid[l] != PID_NONE);

      limg_entry[l] = '0;
      limg_entry[l].entry.slot = c2_slot[l];
      limg_entry[l].entry.pid = c2_pid[l];
      limg_entry[l].entry.kind = REMAP_RECORD;
      limg_entry[l].entry.value = c2_drop[l] ? PID_NONE : PID_W'(record_index[l]);
    end

    if (c2_frame_end) begin
      limg_entry[0].frame_end   = 1'b1;
      limg_entry[0].entry.pid   = '0;
      limg_entry[0].entry.kind  = REMAP_ID;
      limg_entry[0].entry.value = '0;
      limg_entry[0].pid_count   = c2_pid_count;
      limg_entry[0].poisoned    = poisoned[c2_slot[0]];
    end
  end

  assign limg.done_valid = limg_wanted;
  assign limg.done       = limg_entry;

  // LIMG_FULL once, as the frame end of a frame that asked for too many IDs
  // leaves
  assign full_logged     = c2_complete && c2_frame_end && c2_limg[0] && c2_limg_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      err.err   <= '0;
    end else begin
      err.valid      <= full_logged;
      err.err.code   <= ERR_LIMG_FULL;
      err.err.cam    <= c2_info.tag.cam;
      err.err.seq    <= c2_info.tag.seq;
      err.err.detail <= '0;
    end
  end

endmodule
