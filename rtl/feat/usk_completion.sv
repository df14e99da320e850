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
  // done.ready comes from registers. Taken from the move below, it timed
  // free.ready and limg.done_ready through to the port. The ECC counts of a
  // frame end are held with it. The buffer shows a stale entry while empty,
  // so c1_done is used only in a move.
  typedef struct packed {
    logic [DONE_LANES-1:0]      valid;
    usk_done_t [DONE_LANES-1:0] done;
    logic [ECC_TALLY_W-1:0]     corr;
    logic [ECC_TALLY_W-1:0]     uncorr;
  } c1_entry_t;

  logic      take;
  logic      skid_ready;
  logic      room;
  c1_entry_t done_entry;
  c1_entry_t c1_entry;
  logic      c1_valid;
  logic      c1_move;

  // The counts change in every clock, so the buffer is offered an entry
  // only in a clock that takes it, and never holds its input waiting
  assign take       = |done.valid && done.ready;
  assign done.ready = skid_ready && room;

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
      .in_ready (skid_ready),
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
  // Stage slots
  // ===========================================================================
  // The stage holds two entries in slots used in turn, and the unit works on
  // the slot at c2_read. A completion moves only the read pointer and the
  // full flags, because free.ready and limg.done_ready are ports with half
  // the period and must not reach the slot enables. A frame end comes alone
  // in lane 0, so the frame-end fields are kept for lane 0 only.
  localparam int unsigned C2_SLOTS = 2;

  typedef struct packed {
    logic                                     frame_end;
    logic [ECC_TALLY_W-1:0]                   corr;
    logic [ECC_TALLY_W-1:0]                   uncorr;
    usk_frame_end_t                           end_info;
    logic [PID_COUNT_W-1:0]                   pid_count;
    logic [DONE_LANES-1:0]                    lane;
    logic [DONE_LANES-1:0]                    drop;
    logic [DONE_LANES-1:0]                    poison;
    logic [DONE_LANES-1:0]                    limg;
    logic [DONE_LANES-1:0][LABEL_W-1:0]       label;
    logic [DONE_LANES-1:0][SLOT_W-1:0]        slot;
    logic [DONE_LANES-1:0][PID_W-1:0]         pid;
    logic [DONE_LANES-1:0][FRAME_COUNT_W-1:0] area;
    usk_comp_rec_t [DONE_LANES-1:0]           rec;
    logic [DONE_LANES-1:0][CORNER_LOW_W:0]    corner;
    logic [DONE_LANES-1:0][CORNER_HIGH_W-1:0] q1_high;
    logic [DONE_LANES-1:0][CORNER_HIGH_W-1:0] q3_high;
  } c2_entry_t;

  localparam int unsigned C2_W = $bits(c2_entry_t);

  logic      [C2_SLOTS-1:0] c2_full;
  logic      [C2_SLOTS-1:0] c2_full_next;
  logic      [C2_SLOTS-1:0] c2_load;
  logic                     c2_write;
  logic                     c2_read;
  logic                     c2_valid;
  logic                     c2_complete;
  c2_entry_t [C2_SLOTS-1:0] c2_entry;
  // Part of the frame-end fields and the corner count of the record are not
  // read from here
  /* verilator lint_off UNUSEDSIGNAL */
  c2_entry_t                c2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign c1_move  = c1_valid && !c2_full[c2_write];
  assign c2_valid = c2_full[c2_read];
  assign c2       = c2_entry[c2_read];

  always_comb begin
    c2_full_next = c2_full;
    if (c1_move) c2_full_next[c2_write] = 1'b1;
    if (c2_complete) c2_full_next[c2_read] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c2_full  <= '0;
      c2_write <= 1'b0;
      c2_read  <= 1'b0;
    end else begin
      c2_full  <= c2_full_next;
      c2_write <= c2_write ^ c1_move;
      c2_read  <= c2_read ^ c2_complete;
    end
  end

  // Slot registers
  for (genvar s = 0; s < C2_SLOTS; s++) begin : g_c2
    logic                                                c2_frame_end;
    logic           [ECC_TALLY_W-1:0]                    c2_corr;
    logic           [ECC_TALLY_W-1:0]                    c2_uncorr;
    usk_frame_end_t                                      c2_end_info;
    logic           [PID_COUNT_W-1:0]                    c2_pid_count;
    logic           [ DONE_LANES-1:0]                    c2_lane;
    logic           [ DONE_LANES-1:0]                    c2_drop;
    logic           [ DONE_LANES-1:0]                    c2_poison;
    logic           [ DONE_LANES-1:0]                    c2_limg;
    logic           [ DONE_LANES-1:0][      LABEL_W-1:0] c2_label;
    logic           [ DONE_LANES-1:0][       SLOT_W-1:0] c2_slot;
    logic           [ DONE_LANES-1:0][        PID_W-1:0] c2_pid;
    logic           [ DONE_LANES-1:0][FRAME_COUNT_W-1:0] c2_area;
    usk_comp_rec_t  [ DONE_LANES-1:0]                    c2_rec;
    logic           [ DONE_LANES-1:0][   CORNER_LOW_W:0] c2_corner;
    logic           [ DONE_LANES-1:0][CORNER_HIGH_W-1:0] c2_q1_high;
    logic           [ DONE_LANES-1:0][CORNER_HIGH_W-1:0] c2_q3_high;

    assign c2_load[s] = c1_move && c2_write == 1'(s);

    always_ff @(posedge clk) begin
      if (c2_load[s]) begin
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

    assign c2_entry[s] = '{
            frame_end: c2_frame_end,
            corr: c2_corr,
            uncorr: c2_uncorr,
            end_info: c2_end_info,
            pid_count: c2_pid_count,
            lane: c2_lane,
            drop: c2_drop,
            poison: c2_poison,
            limg: c2_limg,
            label: c2_label,
            slot: c2_slot,
            pid: c2_pid,
            area: c2_area,
            rec: c2_rec,
            corner: c2_corner,
            q1_high: c2_q1_high,
            q3_high: c2_q3_high
        };
  end

  // Entries held by the skid buffer and the stage. done.ready is held low
  // at three, as many as the skid buffer and one stage slot hold, because
  // the second slot is there for timing only. Taking a transfer in an
  // earlier clock would also move the ECC counts of a frame end.
  localparam int unsigned HELD_MAX = 3;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);

  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] held_next;

  assign held_next = held + HELD_W'(take) - HELD_W'(c2_complete);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      room <= 1'b0;
    end else begin
      held <= held_next;
      room <= held_next < HELD_W'(HELD_MAX);
    end
  end

  // Corner count high half
  logic          [DONE_LANES-1:0][CORNER_HIGH_W-1:0] c2_corner_high;
  usk_comp_rec_t [DONE_LANES-1:0]                    c2_rec_out;

  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      c2_corner_high[l] = c2.q1_high[l] + c2.q3_high[l] +
          CORNER_HIGH_W'(c2.corner[l][CORNER_LOW_W]);
      c2_rec_out[l] = c2.rec[l];
      c2_rec_out[l].quad_corner = {c2_corner_high[l], c2.corner[l][CORNER_LOW_W-1:0]};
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
  logic           [  DONE_LANES-1:0] c2_pushed;
  logic           [  DONE_LANES-1:0] c2_freed;
  logic           [  DONE_LANES-1:0] c2_sent;
  logic                              hist_phase;
  logic           [HIST_COUNT_W-1:0] hist_sent;

  // A frame end first passes the frame's histogram records from the
  // histogram unit into the queue, then its own record.
  assign hist_phase = HISTOGRAM && c2_valid && c2.frame_end && hist_sent != HIST_COUNT_W'(HIST_RECS);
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
  assign push_wanted = {DONE_LANES{c2_valid}} & c2.lane & ~c2.drop & ~c2_pushed;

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
      queued[l] = c2.drop[l] || c2_pushed[l] || push_now[l];
      free.valid[l] = c2_valid && c2.lane[l] && !c2.frame_end && !c2_freed[l] && queued[l];
      free.label[l] = c2.label[l];
      lane_done[l] = !c2.lane[l] || (queued[l] && (c2.frame_end || c2_freed[l] || free.ready) &&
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
  // The step of the entry at the head is taken every clock, and the counts
  // add it in the clock after the entry completes. The completion so reaches
  // only the retire flag, and the counts are read with the pending step
  // applied.
  logic                                retire;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] components;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] filtered;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] area_sum;
  logic [SLOTS-1:0]                    poisoned;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] components_now;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] filtered_now;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] area_sum_now;
  logic [SLOTS-1:0]                    poisoned_now;
  logic [SLOTS-1:0][END_RECORDS_W-1:0] records_now;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] component_step;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] filtered_step;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] kept_step;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] area_step;
  logic [SLOTS-1:0]                    poison_step;
  logic [SLOTS-1:0]                    clear_step;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] pending_component;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] pending_filtered;
  logic [SLOTS-1:0][ DONE_COUNT_W-1:0] pending_kept;
  logic [SLOTS-1:0][FRAME_COUNT_W-1:0] pending_area;
  logic [SLOTS-1:0]                    pending_poison;
  logic [SLOTS-1:0]                    pending_clear;

  // Both lanes of a pair add to the counts of their own slots, and a frame
  // end clears the counts of its slot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      component_step[s] = '0;
      filtered_step[s]  = '0;
      kept_step[s]      = '0;
      area_step[s]      = '0;
      poison_step[s]    = 1'b0;
      clear_step[s]     = c2.frame_end && c2.slot[0] == SLOT_W'(s);
      for (int l = 0; l < DONE_LANES; l++) begin
        if (c2.lane[l] && !c2.frame_end && c2.slot[l] == SLOT_W'(s)) begin
          component_step[s] = component_step[s] + DONE_COUNT_W'(1);
          filtered_step[s]  = filtered_step[s] + DONE_COUNT_W'(c2.drop[l]);
          kept_step[s]      = kept_step[s] + DONE_COUNT_W'(!c2.drop[l]);
          area_step[s]      = area_step[s] + c2.area[l];
          poison_step[s]    = poison_step[s] || c2.poison[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire <= 1'b0;
    end else begin
      retire <= c2_complete;
    end
    pending_component <= component_step;
    pending_filtered  <= filtered_step;
    pending_kept      <= kept_step;
    pending_area      <= area_step;
    pending_poison    <= poison_step;
    pending_clear     <= clear_step;
  end

  // A poisoned record may have lost its ID, so its frame's label image is
  // not reported valid
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      components_now[s] = components[s];
      filtered_now[s]   = filtered[s];
      area_sum_now[s]   = area_sum[s];
      poisoned_now[s]   = poisoned[s];
      if (retire && pending_clear[s]) begin
        components_now[s] = '0;
        filtered_now[s]   = '0;
        area_sum_now[s]   = '0;
        poisoned_now[s]   = 1'b0;
      end else if (retire) begin
        components_now[s] = components[s] + FRAME_COUNT_W'(pending_component[s]);
        filtered_now[s]   = filtered[s] + FRAME_COUNT_W'(pending_filtered[s]);
        area_sum_now[s]   = area_sum[s] + pending_area[s];
        poisoned_now[s]   = poisoned[s] || pending_poison[s];
      end
    end
  end

  // Records of each slot's frame, summed from the registers and not from the
  // counts above, to keep the path to the label image entries short
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      records_now[s] = END_RECORDS_W'(components[s] - filtered[s] +
          FRAME_COUNT_W'(retire ? pending_kept[s] : '0));
      if (retire && pending_clear[s]) records_now[s] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      components <= '0;
      filtered   <= '0;
      area_sum   <= '0;
      poisoned   <= '0;
    end else begin
      components <= components_now;
      filtered   <= filtered_now;
      area_sum   <= area_sum_now;
      poisoned   <= poisoned_now;
    end
  end

  // Index of each lane's record in its frame, which a kept lane 0 of the
  // same slot moves on by one. On a frame end it is the frame's record count.
  logic [DONE_LANES-1:0][END_RECORDS_W-1:0] record_index;

  always_comb begin
    for (int l = 0; l < DONE_LANES; l++) begin
      record_index[l] = records_now[c2.slot[l]];
      for (int k = 0; k < l; k++) begin
        if (c2.lane[k] && !c2.drop[k] && c2.slot[k] == c2.slot[l]) begin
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

  assign c2_info   = slots.info[c2.slot[0]];
  assign push_slot = c2.slot[push_lane];
  assign push_info = slots.info[push_slot];

  // Label image of the frame
  localparam logic [PID_COUNT_W-1:0] PID_LIMIT = PID_COUNT_W'(PID_MAX_IDS);

  logic                   c2_limg_full;
  logic [PID_COUNT_W-1:0] c2_ids;

  assign c2_limg_full = c2.pid_count > PID_LIMIT;
  assign c2_ids       = c2_limg_full ? PID_LIMIT : c2.pid_count;

  always_comb begin
    end_status = c2_info.status;
    end_status.truncated = c2_info.status.truncated || c2.end_info.truncated;
    end_status.overflowed = c2_info.status.overflowed || c2.end_info.overflowed;
    end_status.histogram = HISTOGRAM;
    end_status.label_image_valid = c2.limg[0] && !c2_limg_full && !end_status.overflowed &&
        !poisoned_now[c2.slot[0]];

    end_rec = '0;
    end_rec.flags.kind = KIND_FRAME_END;
    end_rec.records = record_index[0];
    end_rec.camera = END_BYTE_W'(c2_info.tag.cam);
    end_rec.set = END_BYTE_W'(c2_info.tag.set);
    end_rec.seq = c2_info.tag.seq;
    end_rec.status = end_status;
    end_rec.width[DIM_W-1:0] = c2_info.ctx.width;
    end_rec.height[HEIGHT_W-1:0] = c2_info.ctx.height;
    end_rec.last_row[ROW_W-1:0] = c2.end_info.last_row;
    end_rec.components = components_now[c2.slot[0]];
    end_rec.filtered = filtered_now[c2.slot[0]];
    end_rec.fg_pixels = area_sum_now[c2.slot[0]] + c2.end_info.unlabeled;
    end_rec.unlabeled = c2.end_info.unlabeled;
    end_rec.ecc_corrected = c2.corr;
    end_rec.ecc_uncorrected = c2.uncorr;
    end_rec.ids = c2.limg[0] ? c2_ids : '0;

    push_entry = '0;
    push_entry.slot = push_slot;
    push_entry.cam = push_info.tag.cam;
    push_entry.seq = push_info.tag.seq;
    if (hist_phase) begin
      push_entry = hist_entry;
    end else if (c2.frame_end) begin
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
  // Room is taken from the registered fill level and counts no pop of the
  // same clock, so the queue is credited and rec.ready reaches only its
  // pointers and counts, never free.valid, hist_ready or limg.done_valid.
  logic [QUEUE_COUNT_W-1:0] queue_count;
  // Always set while the level is below the depth
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign push_ready = queue_count < QUEUE_COUNT_W'(QUEUE_DEPTH);

  usk_fifo #(
      .WIDTH   ($bits(usk_rec_entry_t)),
      .DEPTH   (QUEUE_DEPTH),
      .CREDITED(1'b1)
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
      limg_wanted[l] = c2_valid && c2.lane[l] && c2.limg[l] && !hist_phase && !c2_sent[l] &&
          (c2.frame_end || c2.pid[l] != PID_NONE);

      limg_entry[l] = '0;
      limg_entry[l].entry.slot = c2.slot[l];
      limg_entry[l].entry.pid = c2.pid[l];
      limg_entry[l].entry.kind = REMAP_RECORD;
      limg_entry[l].entry.value = c2.drop[l] ? PID_NONE : PID_W'(record_index[l]);
    end

    if (c2.frame_end) begin
      limg_entry[0].frame_end   = 1'b1;
      limg_entry[0].entry.pid   = '0;
      limg_entry[0].entry.kind  = REMAP_ID;
      limg_entry[0].entry.value = '0;
      limg_entry[0].pid_count   = c2.pid_count;
      limg_entry[0].poisoned    = poisoned_now[c2.slot[0]];
    end
  end

  assign limg.done_valid = limg_wanted;
  assign limg.done       = limg_entry;

  // LIMG_FULL once, as the frame end of a frame that asked for too many IDs
  // leaves
  assign full_logged     = c2_complete && c2.frame_end && c2.limg[0] && c2_limg_full;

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
