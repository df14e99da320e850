// =============================================================================
// usk_label_ops.sv : feature operations, frame bookkeeping and errors
// =============================================================================

module usk_label_ops
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input logic clk,
    input logic rst_n,  // Finished pieces of the sweep, unlabeled when labels ran out
    input usk_lab_piece_t [LAB_LANES-1:0] piece_in,
    input logic [ROW_W-1:0] cur_row,
    input logic [SLOT_W-1:0] cur_slot,
    input logic cur_flush,
    // Scan progress of the events taken with the pieces
    input logic scan_valid,
    input logic [COL_W-1:0] scan_col,
    input logic scan_row_end,
    // Tally adds and closes of the upper row
    input logic [LAB_LANES-1:0] add_valid,
    input usk_lab_retire_t [LAB_LANES-1:0] add_run,
    input usk_lab_tally_t [LAB_LANES-1:0] add_tally,
    input logic [LAB_LANES-1:0] close_valid,
    input logic [LAB_LANES-1:0][LABEL_W-1:0] close_label,
    input usk_lab_tally_t [LAB_LANES-1:0] close_carry,
    input logic [ROW_W-1:0] up_row,
    input logic [SLOT_W-1:0] up_slot,
    // Flatten merges from the table
    input logic [LAB_LANES-1:0] flat_valid,
    output logic flat_ready,
    input logic [LAB_LANES-1:0][LABEL_W-1:0] flat_winner,
    input logic [LAB_LANES-1:0][LABEL_W-1:0] flat_loser,
    input logic [LAB_LANES-1:0] flat_poison,
    // Row starts and frame ends, with the row fields of the first event
    input logic row_begin,
    /* verilator lint_off UNUSEDSIGNAL */
    input usk_lab_event_t row_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic ending,
    output logic end_pending,
    // Room for one more cycle of operations
    output logic go,
    // Feature operations
    output logic featop_valid,
    input logic featop_ready,
    output usk_featop_t featop_data,
    // Frame slots, and uncorrectable errors counted by memory number
    input usk_slot_t [SLOTS-1:0] slot_info,
    input logic [MEMS-1:0][ECC_EVENT_W-1:0] ecc_double,
    input logic [1:0] watch_full,
    output logic err_valid,
    output usk_err_t err_data,
    output logic [ECC_LOST_W-1:0] err_lost
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned FO_DEPTH = 4;
  localparam int unsigned FO_PTR_W = 2;
  localparam int unsigned FO_CNT_W = 3;

  // ===========================================================================
  // Piece stage
  // ===========================================================================
  // Finished pieces are registered before they join the other operations,
  // which keeps the merge decision away from the queue
  usk_lab_piece_t [LAB_LANES-1:0]          piece;
  logic           [    ROW_W-1:0]          piece_row;
  logic           [   SLOT_W-1:0]          piece_slot;
  logic           [LAB_LANES-1:0]          piece_add;

  logic           [LAB_LANES-1:0]          piece_valid;
  logic           [LAB_LANES-1:0][COL_W:0] piece_width;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_valid <= '0;
    end else begin
      for (int lane = 0; lane < LAB_LANES; lane++) piece_valid[lane] <= piece_in[lane].valid;
    end
  end

  always_ff @(posedge clk) begin
    piece      <= piece_in;
    piece_row  <= cur_row;
    piece_slot <= cur_slot;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      piece_width[lane] <= (COL_W + 1)'(piece_in[lane].piece.x_end) -
          (COL_W + 1)'(piece_in[lane].piece.x_start) + (COL_W + 1)'(1);
    end
  end

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      piece_add[lane] = piece_valid[lane] && (piece[lane].label != NO_LABEL);
    end
  end

  // ===========================================================================
  // Progress for the label image
  // ===========================================================================
  // A mark is sent only at a row end or once the scan is MARK_STEP columns
  // past what the pieces already sent cover. The label-image writer then
  // meets at most four entries ending in one beat before a row end.
  localparam int unsigned MARK_STEP = 16;

  logic                          scan_q_valid;
  logic [    COL_W-1:0]          scan_q_col;
  logic                          scan_q_row_end;
  logic                          scan_far;
  logic [      COL_W:0]          scan_back;
  logic                          row_limg;
  logic [LAB_LANES-1:0][COL_W:0] piece_after;
  logic [      COL_W:0]          sent_to;
  logic [      COL_W:0]          covered;
  logic                          mark;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_q_valid <= 1'b0;
    end else begin
      scan_q_valid <= scan_valid;
    end
  end

  // The sums are formed ahead in the stage, which leaves one compare
  // in front of the operation queue
  always_ff @(posedge clk) begin
    scan_q_col     <= scan_col;
    scan_q_row_end <= scan_row_end;
    scan_far       <= COL_W'(scan_col) >= COL_W'(MARK_STEP - 1);
    scan_back      <= (COL_W + 1)'(scan_col) + 1'b1 - (COL_W + 1)'(MARK_STEP);
    row_limg       <= LABEL_IMAGE && slot_info[cur_slot].ctx.label_image && !cur_flush;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      piece_after[lane] <= (COL_W + 1)'(piece_in[lane].piece.x_end) + 1'b1;
    end
  end

  always_comb begin
    covered = sent_to;
    if (piece_add[0]) covered = piece_after[0];
    if (piece_add[1]) covered = piece_after[1];
    mark = scan_q_valid && row_limg && (scan_q_row_end || (scan_far && scan_back >= covered));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_to <= '0;
    end else if (scan_q_valid && scan_q_row_end) begin
      sent_to <= '0;
    end else if (mark) begin
      sent_to <= (COL_W + 1)'(scan_q_col) + 1'b1;
    end else begin
      sent_to <= covered;
    end
  end

  // ===========================================================================
  // Frame bookkeeping
  // ===========================================================================
  logic                        frame_open;
  logic           [SLOT_W-1:0] frame_slot;
  logic           [ ROW_W-1:0] frame_last_row;
  logic           [AREA_W-1:0] frame_unlabeled;
  logic                        frame_overflow;
  logic                        exhaust_reported;
  usk_frame_end_t              end_info;
  logic                        end_now;
  logic                        frame_end_emit;
  logic           [AREA_W-1:0] lost_area;
  logic                        any_exhausted;

  assign end_now        = (row_event.first_row || row_event.flush) && frame_open;
  assign frame_end_emit = ending && end_pending && go;

  // Unlabeled pieces are counted from the stage, off the decision's path
  always_comb begin
    lost_area     = '0;
    any_exhausted = 1'b0;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (piece_valid[lane] && (piece[lane].label == NO_LABEL)) begin
        any_exhausted = 1'b1;
        lost_area     = lost_area + AREA_W'(piece_width[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open       <= 1'b0;
      frame_slot       <= '0;
      frame_last_row   <= '0;
      frame_unlabeled  <= '0;
      frame_overflow   <= 1'b0;
      exhaust_reported <= 1'b0;
      end_pending      <= 1'b0;
      end_info         <= '0;
    end else begin
      if (row_begin) begin
        if (end_now) begin
          end_pending         <= 1'b1;
          end_info.slot       <= frame_slot;
          end_info.overflowed <= frame_overflow;
          end_info.last_row   <= frame_last_row;
          end_info.unlabeled  <= frame_unlabeled;
          frame_open          <= 1'b0;
        end
        if (!row_event.flush) begin
          frame_open     <= 1'b1;
          frame_slot     <= row_event.slot;
          frame_last_row <= row_event.row;
        end
        if (row_event.first_row) begin
          frame_unlabeled  <= '0;
          frame_overflow   <= 1'b0;
          exhaust_reported <= 1'b0;
        end
      end
      if (any_exhausted) begin
        frame_unlabeled  <= frame_unlabeled + lost_area;
        frame_overflow   <= 1'b1;
        exhaust_reported <= 1'b1;
      end
      if (frame_end_emit) end_pending <= 1'b0;
    end
  end

  // ===========================================================================
  // Operation assembly
  // ===========================================================================
  usk_featop_t fo_next;
  logic        fo_push;
  logic        flat_take;

  assign flat_take  = (|flat_valid) && go;
  assign flat_ready = go;

  always_comb begin
    fo_next = '0;

    // Pieces of the current row
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      fo_next.add_valid[lane] = piece_add[lane];
      fo_next.add[lane].label = piece[lane].label;
      fo_next.add[lane].fresh = piece[lane].fresh;
      fo_next.add[lane].poison = piece[lane].poison;
      fo_next.add[lane].slot = piece_slot;
      fo_next.add[lane].row = piece_row;
      fo_next.add[lane].x_start = piece[lane].piece.x_start;
      fo_next.add[lane].x_end = piece[lane].piece.x_end;
      fo_next.add[lane].area       = RUN_AREA_W'(piece[lane].piece.x_end) -
          RUN_AREA_W'(piece[lane].piece.x_start) + RUN_AREA_W'(1);
      fo_next.add[lane].sum_x = piece[lane].piece.sum_x;
      fo_next.add[lane].sum_x2 = piece[lane].piece.sum_x2;
      fo_next.add[lane].gray_sum = piece[lane].piece.gray_sum;
      fo_next.add[lane].gray_min = piece[lane].piece.gray_min;
      fo_next.add[lane].gray_max = piece[lane].piece.gray_max;
      fo_next.add[lane].q1 = piece[lane].piece.q1;
      fo_next.add[lane].q2 = piece[lane].piece.q2;
      fo_next.add[lane].q3 = piece[lane].piece.q3;
      fo_next.add[lane].qd = piece[lane].piece.qd;
    end

    // Tallies of upper runs, to their roots at the previous row end
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      fo_next.add_valid[LAB_LANES+lane]    = add_valid[lane];
      fo_next.add[LAB_LANES+lane].label    = add_run[lane].root;
      fo_next.add[LAB_LANES+lane].poison   = add_run[lane].poison;
      fo_next.add[LAB_LANES+lane].slot     = up_slot;
      fo_next.add[LAB_LANES+lane].row      = up_row;
      fo_next.add[LAB_LANES+lane].x_start  = add_run[lane].x_start;
      fo_next.add[LAB_LANES+lane].x_end    = add_run[lane].x_end;
      fo_next.add[LAB_LANES+lane].gray_min = '1;
      fo_next.add[LAB_LANES+lane].q1       = add_tally[lane].q1;
      fo_next.add[LAB_LANES+lane].q2       = add_tally[lane].q2;
    end

    // Flatten merges
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      fo_next.merge_valid[lane]  = flat_take && flat_valid[lane];
      fo_next.merge[lane].winner = flat_winner[lane];
      fo_next.merge[lane].loser  = flat_loser[lane];
      fo_next.merge[lane].poison = flat_poison[lane];
    end

    // Completed components
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      fo_next.close_valid[lane] = close_valid[lane];
      fo_next.close[lane].label = close_label[lane];
      fo_next.close[lane].slot  = up_slot;
      fo_next.close[lane].q1    = close_carry[lane].q1;
      fo_next.close[lane].q2    = close_carry[lane].q2;
    end

    // Progress
    fo_next.progress_valid = mark;
    fo_next.progress.slot = piece_slot;
    fo_next.progress.row = piece_row;
    fo_next.progress.col = scan_q_col;
    fo_next.progress.row_end = scan_q_row_end;

    // Frame end
    fo_next.frame_end_valid = frame_end_emit;
    fo_next.frame_end = end_info;
    fo_next.frame_end.truncated = slot_info[end_info.slot].cut ||
        slot_info[end_info.slot].status.truncated;
  end

  assign fo_push = (|fo_next.add_valid) || (|fo_next.merge_valid) || (|fo_next.close_valid) ||
      fo_next.progress_valid || fo_next.frame_end_valid;

  // ===========================================================================
  // Operation queue
  // ===========================================================================
  // The port shows the place at a registered read pointer. featop_ready is a
  // port with half the period, so it moves only that pointer, the count and
  // the valid flag, and never the write enables of the places.
  usk_featop_t [FO_DEPTH-1:0] fo_mem;
  logic        [FO_DEPTH-1:0] fo_read;
  logic        [FO_PTR_W-1:0] fo_tail;
  logic        [FO_CNT_W-1:0] fo_count;
  logic                       fo_pop;

  // A cycle of pieces may still be in the stage, so two places are kept
  assign go     = fo_count <= FO_CNT_W'(FO_DEPTH - 2);
  assign fo_pop = featop_valid && featop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fo_read      <= FO_DEPTH'(1);
      fo_tail      <= '0;
      fo_count     <= '0;
      featop_valid <= 1'b0;
    end else begin
      if (fo_push) fo_tail <= fo_tail + FO_PTR_W'(1);
      if (fo_pop) fo_read <= {fo_read[FO_DEPTH-2:0], fo_read[FO_DEPTH-1]};
      fo_count     <= fo_count + FO_CNT_W'(fo_push) - FO_CNT_W'(fo_pop);
      featop_valid <= fo_push || (fo_count > FO_CNT_W'(fo_pop));
    end
  end

  // A push never meets a full queue, because go needs at most two entries
  // held and a late push adds at most two
  always_ff @(posedge clk) begin
    if (fo_push) fo_mem[fo_tail] <= fo_next;
  end

  // The read pointer is one-hot, so the port sees an AND-OR of the places
  // with no decoder in front
  always_comb begin
    featop_data = '0;
    for (int place = 0; place < FO_DEPTH; place++) begin
      if (fo_read[place]) featop_data = featop_data | fo_mem[place];
    end
  end

  // ===========================================================================
  // Errors
  // ===========================================================================
  usk_label_errq u_errq (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_info (slot_info),
      .cur_slot  (cur_slot),
      .cur_row   (cur_row),
      .exhaust   (any_exhausted && !exhaust_reported),
      .ecc_double(ecc_double),
      .watch_full(watch_full),
      .err_valid (err_valid),
      .err_data  (err_data),
      .lost      (err_lost)
  );

endmodule
