// =============================================================================
// usk_ingress_frame.sv : frame arbiter, commit and line checks
// =============================================================================

module usk_ingress_frame
  import usk_pkg::*;
  import usk_ingress_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                 [CAMERAS-1:0]            head_valid,
    input  usk_cam_beat_t        [CAMERAS-1:0]            head,
    output logic                 [CAMERAS-1:0]            head_pop,
    output logic                 [CAMERAS-1:0]            granted,
    output logic                 [CAMERAS-1:0]            mode_valid,
    output usk_drop_e                                     mode,
           usk_commit_if.ingress                          commit,
           usk_slot_if.user                               slots,
    output logic                                          beat_valid,
    input  logic                                          beat_ready,
    output usk_ebeat_t                                    beat,
    output logic                                          event_valid,
    output usk_err_t                                      event_data,
    output logic                 [CAMERAS-1:0][SEQ_W-1:0] cam_seq,
    output logic                 [CAMERAS-1:0]            frame_start,
    output logic                 [CAMERAS-1:0]            frame_trunc
);

  typedef enum logic [2:0] {
    F_IDLE,
    F_COMMIT,
    F_LOAD,
    F_SIZE,
    F_RUN,
    F_DROP,
    F_PAD,
    F_PADROW
  } state_e;

  state_e                 state;
  state_e                 state_next;
  logic   [    CAM_W-1:0] cam;
  logic   [   SLOT_W-1:0] slot;
  logic   [    SEQ_W-1:0] seq;
  logic   [   BEAT_W-1:0] col;
  logic   [    ROW_W-1:0] row;
  logic   [   BEAT_W-1:0] beat_last;
  logic   [   BEAT_W-1:0] beat_last_m1;
  logic   [    LANES-1:0] lanes_last;
  logic   [    ROW_W-1:0] row_last;
  logic   [    ROW_W-1:0] row_last_m1;
  logic                   at_last_beat;
  logic                   at_last_row;
  logic                   fresh;
  logic                   timeout_on;
  logic   [TIMEOUT_W-1:0] timeout_m1;
  logic   [TIMEOUT_W-1:0] idle;

  // ===========================================================================
  // Arbiter
  // ===========================================================================
  logic   [  CAMERAS-1:0] want;
  logic   [    CAM_W-1:0] rr_next;
  logic                   pick_valid;
  logic   [    CAM_W-1:0] pick;

  always_comb begin
    for (int c = 0; c < CAMERAS; c++) want[c] = head_valid[c] & head[c].sof;
  end

  // Round robin from rr_next
  always_comb begin
    logic [CAM_W-1:0] index;
    pick_valid = 1'b0;
    pick       = '0;
    for (int step = CAMERAS - 1; step >= 0; step--) begin
      index = rr_next + CAM_W'(step);
      if (want[index]) begin
        pick_valid = 1'b1;
        pick       = index;
      end
    end
  end

  // ===========================================================================
  // Beat decode
  // ===========================================================================
  logic          hv;
  usk_cam_beat_t hd;
  logic          timed_out;
  logic          early_sof;
  logic          short_line;
  logic          long_line;
  logic          line_done;

  assign hv         = head_valid[cam];
  assign hd         = head[cam];

  assign timed_out  = ~hv & timeout_on & (idle == timeout_m1);
  assign early_sof  = hv & hd.sof & ~fresh;
  assign short_line = hv & ~early_sof & hd.eol & ~at_last_beat;
  assign long_line  = hv & ~early_sof & ~hd.eol & at_last_beat;
  assign line_done  = hv & ~early_sof & hd.eol & at_last_beat;

  // ===========================================================================
  // Next state and outputs
  // ===========================================================================
  logic                          pop;
  logic                          push;
  logic                          pad;
  logic                          raise;
  usk_err_code_e                 raise_code;
  logic                          cut;
  logic              [ROW_W-1:0] cut_row;
  logic              [COL_W-1:0] cut_col;
  usk_frame_status_t             status;
  logic                          finish;
  usk_drop_e                     finish_mode;
  logic                          col_step;
  logic                          col_clear;
  logic                          row_step;

  always_comb begin
    state_next  = state;
    pop         = 1'b0;
    push        = 1'b0;
    pad         = 1'b0;
    raise       = 1'b0;
    raise_code  = ERR_NONE;
    cut         = 1'b0;
    cut_row     = row;
    cut_col     = {col, LANE_W'(0)};
    status      = '0;
    finish      = 1'b0;
    finish_mode = DROP_HUNT;
    col_step    = 1'b0;
    col_clear   = 1'b0;
    row_step    = 1'b0;

    case (state)
      F_IDLE: if (pick_valid) state_next = F_COMMIT;

      F_COMMIT: if (commit.ack) state_next = F_LOAD;

      F_LOAD: state_next = F_SIZE;

      F_SIZE: state_next = F_RUN;

      F_RUN: begin
        if (early_sof || timed_out) begin
          raise            = 1'b1;
          raise_code       = early_sof ? ERR_EARLY_SOF : ERR_TIMEOUT;
          cut              = 1'b1;
          status.truncated = 1'b1;
          status.early_sof = early_sof;
          status.timeout   = timed_out;
          // A cut at a row boundary still needs a row that carries last_row
          state_next       = (col == '0) ? F_PADROW : F_PAD;
        end else if (hv && beat_ready) begin
          pop  = 1'b1;
          push = 1'b1;
          if (short_line) begin
            raise             = 1'b1;
            raise_code        = ERR_SHORT_LINE;
            cut               = 1'b1;
            cut_col           = {col + 1'b1, LANE_W'(0)};
            status.truncated  = 1'b1;
            status.short_line = 1'b1;
            col_step          = 1'b1;
            state_next        = F_PAD;
          end else if (long_line) begin
            raise            = 1'b1;
            raise_code       = ERR_LONG_LINE;
            status.long_line = 1'b1;
            state_next       = F_DROP;
          end else if (line_done) begin
            col_clear = 1'b1;
            if (at_last_row) begin
              finish      = 1'b1;
              finish_mode = DROP_TAIL;
              state_next  = F_IDLE;
            end else begin
              row_step = 1'b1;
            end
          end else begin
            col_step = 1'b1;
          end
        end
      end

      // Long line, rest of the line dropped
      F_DROP: begin
        if (at_last_row && (early_sof || timed_out)) begin
          finish      = 1'b1;
          finish_mode = DROP_TAIL;
          state_next  = F_IDLE;
        end else if (early_sof || timed_out) begin
          raise            = 1'b1;
          raise_code       = early_sof ? ERR_EARLY_SOF : ERR_TIMEOUT;
          cut              = 1'b1;
          cut_row          = row + 1'b1;
          cut_col          = '0;
          status.truncated = 1'b1;
          status.early_sof = early_sof;
          status.timeout   = timed_out;
          col_clear        = 1'b1;
          row_step         = 1'b1;
          state_next       = F_PADROW;
        end else if (hv) begin
          pop = 1'b1;
          if (hd.eol) begin
            col_clear = 1'b1;
            if (at_last_row) begin
              finish      = 1'b1;
              finish_mode = DROP_TAIL;
              state_next  = F_IDLE;
            end else begin
              row_step   = 1'b1;
              state_next = F_RUN;
            end
          end
        end
      end

      // Rest of the cut row
      F_PAD: begin
        if (beat_ready) begin
          push = 1'b1;
          pad  = 1'b1;
          if (at_last_beat) begin
            col_clear = 1'b1;
            if (at_last_row) begin
              finish     = 1'b1;
              state_next = F_IDLE;
            end else begin
              row_step   = 1'b1;
              state_next = F_PADROW;
            end
          end else begin
            col_step = 1'b1;
          end
        end
      end

      // Closing padded row
      F_PADROW: begin
        if (beat_ready) begin
          push = 1'b1;
          pad  = 1'b1;
          if (at_last_beat) begin
            col_clear  = 1'b1;
            finish     = 1'b1;
            state_next = F_IDLE;
          end else begin
            col_step = 1'b1;
          end
        end
      end

      default: state_next = F_IDLE;
    endcase
  end

  // ===========================================================================
  // Frame registers
  // ===========================================================================
  logic short_cut;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= F_IDLE;
      cam          <= '0;
      slot         <= '0;
      seq          <= '0;
      rr_next      <= '0;
      col          <= '0;
      row          <= '0;
      beat_last    <= '0;
      beat_last_m1 <= '0;
      lanes_last   <= '1;
      row_last     <= '0;
      row_last_m1  <= '0;
      at_last_beat <= 1'b0;
      at_last_row  <= 1'b0;
      fresh        <= 1'b0;
      timeout_on   <= 1'b0;
      timeout_m1   <= '0;
      idle         <= '0;
      short_cut    <= 1'b0;
      cam_seq      <= '0;
    end else begin
      state <= state_next;

      if (state == F_IDLE && pick_valid) begin
        cam     <= pick;
        rr_next <= pick + 1'b1;
      end

      if (state == F_COMMIT && commit.ack) slot <= commit.slot;

      // Frame size from the committed slot, over two cycles
      if (state == F_LOAD) begin
        seq          <= slots.info[slot].tag.seq;
        cam_seq[cam] <= slots.info[slot].tag.seq;
        timeout_on   <= (slots.info[slot].ctx.timeout != '0);
        timeout_m1   <= slots.info[slot].ctx.timeout - 1'b1;
        beat_last    <= last_beat_of(slots.info[slot].ctx.width);
        lanes_last   <= last_lanes_of(slots.info[slot].ctx.width);
        row_last     <= last_row_of(slots.info[slot].ctx.height);
      end

      if (state == F_SIZE) begin
        beat_last_m1 <= beat_last - 1'b1;
        row_last_m1  <= row_last - 1'b1;
        at_last_beat <= (beat_last == '0);
        at_last_row  <= (row_last == '0);
        col          <= '0;
        row          <= '0;
        fresh        <= 1'b1;
        short_cut    <= 1'b0;
      end

      if (push) fresh <= 1'b0;
      if (status.short_line) short_cut <= 1'b1;

      if (col_clear) begin
        col          <= '0;
        at_last_beat <= (beat_last == '0);
      end else if (col_step) begin
        col          <= col + 1'b1;
        at_last_beat <= (col == beat_last_m1);
      end

      if (row_step) begin
        row         <= row + 1'b1;
        at_last_row <= (row == row_last_m1);
      end

      // Idle cycles while granted
      if (state != F_RUN && state != F_DROP) idle <= '0;
      else if (hv || timed_out) idle <= '0;
      else idle <= idle + 1'b1;
    end
  end

  // ===========================================================================
  // Camera side
  // ===========================================================================
  always_comb begin
    head_pop   = '0;
    granted    = '0;
    mode_valid = '0;
    if (state != F_IDLE) granted[cam] = 1'b1;
    head_pop[cam]   = pop;
    mode_valid[cam] = finish;
  end

  // Camera data after a short line belongs to the cut frame
  assign mode              = short_cut ? DROP_QUIET : finish_mode;

  // ===========================================================================
  // Elastic buffer side
  // ===========================================================================
  assign beat_valid        = push;
  assign beat.gray         = pad ? '0 : hd.data;
  assign beat.in_frame     = pad ? '0 : (at_last_beat ? lanes_last : '1);
  assign beat.slot         = slot;
  assign beat.first_row    = (row == '0);
  assign beat.last_row     = at_last_row | (state == F_PADROW);
  assign beat.row_end      = at_last_beat;
  assign beat.trunc        = pad;

  // ===========================================================================
  // Commit, status and events
  // ===========================================================================
  assign event_valid       = raise;
  assign event_data.code   = raise_code;
  assign event_data.cam    = cam;
  assign event_data.seq    = seq;
  assign event_data.detail = 16'(cut_row);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.req         <= 1'b0;
      commit.cam         <= '0;
      commit.upd_valid   <= 1'b0;
      commit.upd_slot    <= '0;
      commit.upd_status  <= '0;
      commit.upd_cut     <= 1'b0;
      commit.upd_cut_row <= '0;
      commit.upd_cut_col <= '0;
      frame_start        <= '0;
      frame_trunc        <= '0;
    end else begin
      commit.req <= (state == F_IDLE && pick_valid) || (state == F_COMMIT && !commit.ack);
      if (state == F_IDLE && pick_valid) commit.cam <= pick;

      commit.upd_valid   <= (status != '0);
      commit.upd_slot    <= slot;
      commit.upd_status  <= status;
      commit.upd_cut     <= cut;
      commit.upd_cut_row <= cut_row;
      commit.upd_cut_col <= cut_col;

      frame_start        <= '0;
      frame_trunc        <= '0;
      if (state == F_COMMIT && commit.ack) frame_start[cam] <= 1'b1;
      if (cut) frame_trunc[cam] <= 1'b1;
    end
  end

endmodule
