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

  assign end_take = done.valid && done.ready && done.data.frame_end;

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
  logic                            c1_valid;
  logic                            c1_move;
  usk_done_t                       c1_done;
  usk_slot_t                       c1_slot;
  usk_comp_rec_t                   c1_rec;
  logic                            c1_drop;
  logic          [ECC_TALLY_W-1:0] c1_corr;
  logic          [ECC_TALLY_W-1:0] c1_uncorr;

  // The first stage is a skid buffer, so done.ready comes from a register.
  // Taken from the move below, it timed free.ready and limg.done_ready
  // through to the port. The ECC counts of a frame end are held with it.
  // The buffer loads its output register also when empty, so c1_done is
  // used only in a move.
  typedef struct packed {
    usk_done_t              done;
    logic [ECC_TALLY_W-1:0] corr;
    logic [ECC_TALLY_W-1:0] uncorr;
  } c1_entry_t;

  logic      take;
  c1_entry_t done_entry;
  c1_entry_t c1_entry;

  // The counts change in every clock, so the buffer is offered an entry
  // only in a clock that takes it, and never holds its input waiting
  assign take       = done.valid && done.ready;
  assign done_entry = '{done: done.data, corr: corr_count, uncorr: uncorr_count};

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

  assign c1_done   = c1_entry.done;
  assign c1_corr   = c1_entry.corr;
  assign c1_uncorr = c1_entry.uncorr;

  assign c1_slot   = slots.info[c1_done.slot];

  usk_comp_format u_format (
      .done     (c1_done),
      .slot_info(c1_slot),
      .rec      (c1_rec),
      .drop     (c1_drop)
  );

  // The corner count's add is split across the stage register, because the
  // whole add behind c1_done missed the clock in the default build.
  localparam int unsigned CORNER_W = $bits(c1_rec.quad_corner);
  localparam int unsigned CORNER_LOW_W = 14;
  localparam int unsigned CORNER_HIGH_W = CORNER_W - CORNER_LOW_W;

  // Low half of the corner count, with its carry
  logic [CORNER_LOW_W:0] c1_corner;

  assign c1_corner = (CORNER_LOW_W + 1)'(c1_done.feat.q1[CORNER_LOW_W-1:0]) +
      (CORNER_LOW_W + 1)'(c1_done.feat.q3[CORNER_LOW_W-1:0]);

  // ===========================================================================
  // Queue push and label free
  // ===========================================================================
  logic                               c2_valid;
  logic                               c2_complete;
  logic                               c2_frame_end;
  logic                               c2_drop;
  logic           [  ECC_TALLY_W-1:0] c2_corr;
  logic           [  ECC_TALLY_W-1:0] c2_uncorr;
  logic           [      LABEL_W-1:0] c2_label;
  logic           [       SLOT_W-1:0] c2_slot;
  logic           [FRAME_COUNT_W-1:0] c2_area;
  /* verilator lint_off UNUSEDSIGNAL */
  usk_comp_rec_t                      c2_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  usk_comp_rec_t                      c2_rec_out;
  logic           [   CORNER_LOW_W:0] c2_corner;
  logic           [CORNER_HIGH_W-1:0] c2_q1_high;
  logic           [CORNER_HIGH_W-1:0] c2_q3_high;
  logic           [CORNER_HIGH_W-1:0] c2_corner_high;
  /* verilator lint_off UNUSEDSIGNAL */
  usk_frame_end_t                     c2_end_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               c2_limg;
  logic                               c2_pushed;
  logic                               c2_freed;
  logic                               c2_sent;
  logic           [        PID_W-1:0] c2_pid;
  logic                               c2_poison;
  logic           [  PID_COUNT_W-1:0] c2_pid_count;
  logic                               limg_done;
  logic                               push_valid;
  logic                               push_ready;
  usk_rec_entry_t                     push_entry;
  logic                               push_done;
  logic                               free_done;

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
      c2_frame_end <= c1_done.frame_end;
      c2_drop      <= c1_drop && !c1_done.frame_end;
      c2_corr      <= c1_corr;
      c2_uncorr    <= c1_uncorr;
      c2_label     <= c1_done.label;
      c2_slot      <= c1_done.slot;
      c2_area      <= FRAME_COUNT_W'(c1_done.feat.area);
      c2_rec       <= c1_rec;
      c2_end_info  <= c1_done.end_info;
      c2_pid       <= c1_done.pid;
      c2_poison    <= c1_done.poison;
      c2_pid_count <= c1_done.pid_count;
      c2_limg      <= LABEL_IMAGE && c1_slot.ctx.label_image;
      c2_corner    <= c1_corner;
      c2_q1_high   <= c1_done.feat.q1[CORNER_W-1:CORNER_LOW_W];
      c2_q3_high   <= c1_done.feat.q3[CORNER_W-1:CORNER_LOW_W];
    end
  end

  // Corner count high half
  assign c2_corner_high = c2_q1_high + c2_q3_high + CORNER_HIGH_W'(c2_corner[CORNER_LOW_W]);

  always_comb begin
    c2_rec_out             = c2_rec;
    c2_rec_out.quad_corner = {c2_corner_high, c2_corner[CORNER_LOW_W-1:0]};
  end

  // A frame end first passes the frame's histogram records from the
  // histogram unit into the queue, then its own record.
  logic                    hist_phase;
  logic [HIST_COUNT_W-1:0] hist_sent;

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

  // The free waits for the push, so a label never returns before its record
  // is in the queue. It can go in the same cycle as the push.
  assign push_valid = hist_phase ? hist_valid : c2_valid && !c2_drop && !c2_pushed;
  assign free.valid  = c2_valid && !c2_frame_end && !c2_freed && (c2_drop || c2_pushed || push_ready);
  assign free.label = c2_label;
  assign push_done = !hist_phase && (c2_drop || c2_pushed || push_ready);
  assign free_done = c2_frame_end || c2_freed || free.ready;
  assign c2_complete = c2_valid && push_done && free_done && limg_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_pushed <= 1'b0;
      c2_freed  <= 1'b0;
      c2_sent   <= 1'b0;
    end else if (c2_complete) begin
      c2_pushed <= 1'b0;
      c2_freed  <= 1'b0;
      c2_sent   <= 1'b0;
    end else begin
      if (push_valid && push_ready && !hist_phase) c2_pushed <= 1'b1;
      if (free.valid && free.ready) c2_freed <= 1'b1;
      if (limg.done_valid && limg.done_ready) c2_sent <= 1'b1;
    end
  end

  // ===========================================================================
  // Frame counts
  // ===========================================================================
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] components;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] filtered;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] area_sum;
  logic [SLOTS-1:0]                    poisoned;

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
        components[c2_slot] <= '0;
        filtered[c2_slot]   <= '0;
        area_sum[c2_slot]   <= '0;
        poisoned[c2_slot]   <= 1'b0;
      end else begin
        components[c2_slot] <= components[c2_slot] + FRAME_COUNT_W'(1);
        filtered[c2_slot]   <= filtered[c2_slot] + FRAME_COUNT_W'(c2_drop);
        area_sum[c2_slot]   <= area_sum[c2_slot] + c2_area;
        if (c2_poison) poisoned[c2_slot] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Queue entry
  // ===========================================================================
  // Only the tag, frame size and status of the slot are used here
  /* verilator lint_off UNUSEDSIGNAL */
  usk_slot_t         c2_info;
  /* verilator lint_on UNUSEDSIGNAL */
  usk_end_rec_t      end_rec;
  usk_frame_status_t end_status;

  assign c2_info = slots.info[c2_slot];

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
    end_status.label_image_valid = c2_limg && !c2_limg_full && !end_status.overflowed &&
        !poisoned[c2_slot];

    end_rec = '0;
    end_rec.flags.kind = KIND_FRAME_END;
    end_rec.records = END_RECORDS_W'(components[c2_slot] - filtered[c2_slot]);
    end_rec.camera = END_BYTE_W'(c2_info.tag.cam);
    end_rec.set = END_BYTE_W'(c2_info.tag.set);
    end_rec.seq = c2_info.tag.seq;
    end_rec.status = end_status;
    end_rec.width[DIM_W-1:0] = c2_info.ctx.width;
    end_rec.height[HEIGHT_W-1:0] = c2_info.ctx.height;
    end_rec.last_row[ROW_W-1:0] = c2_end_info.last_row;
    end_rec.components = components[c2_slot];
    end_rec.filtered = filtered[c2_slot];
    end_rec.fg_pixels = area_sum[c2_slot] + c2_end_info.unlabeled;
    end_rec.unlabeled = c2_end_info.unlabeled;
    end_rec.ecc_corrected = c2_corr;
    end_rec.ecc_uncorrected = c2_uncorr;
    end_rec.ids = c2_limg ? c2_ids : '0;

    push_entry = '0;
    push_entry.slot = c2_slot;
    push_entry.cam = c2_info.tag.cam;
    push_entry.seq = c2_info.tag.seq;
    if (hist_phase) begin
      push_entry = hist_entry;
    end else if (c2_frame_end) begin
      push_entry.kind = ENTRY_FRAME_END;
      push_entry.data = end_rec;
    end else begin
      push_entry.kind = ENTRY_COMPONENT;
      push_entry.data = c2_rec_out;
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
  // or PID_NONE when the filter drops it. The frame end follows the frame's
  // last root and carries the frame's ID count.
  logic            limg_wanted;
  usk_remap_done_t limg_entry;
  logic            full_logged;

  assign limg_wanted = c2_limg && !hist_phase && !c2_sent && (c2_frame_end || c2_pid != PID_NONE);

  always_comb begin
    limg_entry             = '0;
    limg_entry.frame_end   = c2_frame_end;
    limg_entry.entry.slot  = c2_slot;
    limg_entry.entry.pid   = c2_pid;
    limg_entry.entry.kind  = REMAP_RECORD;
    limg_entry.entry.value = c2_drop ? PID_NONE : PID_W'(end_rec.records);
    limg_entry.pid_count   = c2_pid_count;
    if (c2_frame_end) begin
      limg_entry.entry.pid   = '0;
      limg_entry.entry.kind  = REMAP_ID;
      limg_entry.entry.value = '0;
    end
  end

  assign limg.done_valid = c2_valid && limg_wanted;
  assign limg.done       = limg_entry;
  assign limg_done       = !limg_wanted || limg.done_ready;

  // LIMG_FULL once, as the frame end of a frame that asked for too many IDs
  // leaves
  assign full_logged     = c2_complete && c2_frame_end && c2_limg && c2_limg_full;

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
