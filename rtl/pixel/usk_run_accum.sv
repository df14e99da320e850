// =============================================================================
// usk_run_accum.sv : run and tally accumulation into stream transfers
// =============================================================================

module usk_run_accum
  import usk_pkg::*;
  import usk_run_enc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    // A row start needs no action here, since the last beat clears the carry
    // verilator lint_off UNUSEDSIGNAL
    input  usk_beat_pos_t             in_pos,
    // verilator lint_on UNUSEDSIGNAL
    input  usk_beat_code_t            in_code,
    input  usk_seg_feat_t  [SEGS-1:0] in_feat,
    output logic                      in_dropped,
    output logic                      out_valid,
    output usk_runbeat_t              out_data
);

  localparam logic [PIX_W-1:0] GRAY_TOP = '1;
  localparam logic [QUIET_W-1:0] QUIET_MAX = QUIET_W'(MARKER_BEATS - 1);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic usk_run_t empty_run(input logic [COL_W-1:0] x_start, input logic head);
    usk_run_t run;
    run          = '0;
    run.head     = head;
    run.x_start  = x_start;
    run.gray_min = GRAY_TOP;
    return run;
  endfunction

  function automatic usk_run_t add_segment(input usk_run_t base, input usk_seg_feat_t feat,
                                           input usk_quad_cnt_t quad);
    usk_run_t run;
    run          = base;
    run.sum_x    = base.sum_x + RUN_SUMX_W'(feat.sum_x);
    run.sum_x2   = base.sum_x2 + RUN_SUMX2_W'(feat.sum_x2);
    run.gray_sum = base.gray_sum + RUN_GSUM_W'(feat.gray_sum);
    run.gray_min = (feat.gray_min < base.gray_min) ? feat.gray_min : base.gray_min;
    run.gray_max = (feat.gray_max > base.gray_max) ? feat.gray_max : base.gray_max;
    run.q1       = base.q1 + RUN_QUAD_W'(quad.q1);
    run.q2       = base.q2 + RUN_QUAD_W'(quad.q2);
    run.q3       = base.q3 + RUN_QUAD_W'(quad.q3);
    run.qd       = base.qd + RUN_QUAD_W'(quad.qd);
    return run;
  endfunction

  function automatic usk_run_t add_quad(input usk_run_t base, input usk_quad_cnt_t quad);
    usk_run_t run;
    run    = base;
    run.q1 = base.q1 + RUN_QUAD_W'(quad.q1);
    run.q2 = base.q2 + RUN_QUAD_W'(quad.q2);
    run.q3 = base.q3 + RUN_QUAD_W'(quad.q3);
    run.qd = base.qd + RUN_QUAD_W'(quad.qd);
    return run;
  endfunction

  // The result is always valid, so the base's valid bit is not read
  // verilator lint_off UNUSEDSIGNAL
  function automatic usk_tally_t add_tally(input usk_tally_t base, input usk_tally_cnt_t count);
    usk_tally_t tally;
    tally.valid = 1'b1;
    tally.q1    = base.q1 + RUN_QUAD_W'(count.q1);
    tally.q2    = base.q2 + RUN_QUAD_W'(count.q2);
    return tally;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Carried state
  // ===========================================================================
  // carry holds the run that contains the next beat's lane 0, and
  // upper_carry the upper run that does. Both include the window that
  // straddles the beat boundary.
  usk_run_t                 carry;
  usk_tally_t               upper_carry;
  logic       [QUIET_W-1:0] quiet;

  // ===========================================================================
  // Runs of this beat
  // ===========================================================================
  logic       [  COL_W-1:0] beat_col;
  logic       [  COL_W-1:0] next_col;
  usk_run_t                 first_base;
  usk_run_t                 run_first;
  usk_run_t                 run_second;
  logic                     closed_first;
  logic                     closed_second;
  logic                     open_first;
  logic                     open_second;

  assign beat_col = {in_pos.beat, LANE_W'(0)};
  assign next_col = beat_col + COL_W'(LANES);

  always_comb begin
    first_base = carry.valid ? carry : empty_run(beat_col | COL_W'(in_code.seg[0].first), 1'b1);
    run_first = add_segment(first_base, in_feat[0], in_code.seg[0].quad);
    run_first.valid = 1'b1;
    run_first.open = 1'b0;
    run_first.x_end = beat_col | COL_W'(in_code.seg[0].last);

    run_second = add_segment(empty_run(beat_col | COL_W'(in_code.seg[1].first), 1'b1), in_feat[1],
                             in_code.seg[1].quad);
    run_second.valid = 1'b1;
    run_second.open = 1'b0;
    run_second.x_end = beat_col | COL_W'(in_code.seg[1].last);
  end

  assign closed_first  = in_code.seg[0].valid && in_code.seg[0].closes;
  assign closed_second = in_code.seg[1].valid && in_code.seg[1].closes;
  assign open_first    = in_code.seg[0].valid && !in_code.seg[0].closes;
  assign open_second   = in_code.seg[1].valid && !in_code.seg[1].closes;

  // ===========================================================================
  // Tallies of this beat
  // ===========================================================================
  usk_tally_t tally_first;
  usk_tally_t tally_second;
  logic       closed_upper_first;
  logic       closed_upper_second;

  assign tally_first = add_tally(upper_carry.valid ? upper_carry : '0, in_code.upper[0].tally);
  assign tally_second = add_tally('0, in_code.upper[1].tally);
  assign closed_upper_first = in_code.upper[0].valid && in_code.upper[0].closes;
  assign closed_upper_second = in_code.upper[1].valid && in_code.upper[1].closes;

  // ===========================================================================
  // Transfer decision
  // ===========================================================================
  // A run open across the whole beat rides along as a piece whenever a
  // transfer is sent, so the scan column never waits on it.
  logic emit;
  logic piece;

  assign emit  = closed_first || closed_upper_first || in_pos.last_beat || (quiet == QUIET_MAX);
  assign piece = emit && open_first && in_code.full;

  usk_runbeat_t transfer;

  always_comb begin
    transfer = '0;

    if (closed_first) begin
      transfer.run[0] = run_first;
    end else if (piece) begin
      transfer.run[0]       = run_first;
      transfer.run[0].open  = 1'b1;
      transfer.run[0].x_end = next_col - 1'b1;
    end
    if (closed_second) transfer.run[1] = run_second;

    if (closed_upper_first) transfer.tally[0] = tally_first;
    if (closed_upper_second) transfer.tally[1] = tally_second;

    if (open_first && !piece) transfer.scan_col = run_first.x_start - 1'b1;
    else if (open_second) transfer.scan_col = run_second.x_start - 1'b1;
    else transfer.scan_col = next_col - 1'b1;

    transfer.row       = in_pos.row;
    transfer.slot      = in_pos.slot;
    transfer.first_row = in_pos.first_row;
    transfer.last_row  = in_pos.last_row;
    transfer.row_end   = in_pos.last_beat;
    transfer.flush     = in_pos.flush;
  end

  // ===========================================================================
  // Next carry
  // ===========================================================================
  usk_run_t   carry_next;
  usk_tally_t upper_carry_next;

  always_comb begin
    if (piece) begin
      carry_next = add_quad(empty_run(next_col, 1'b0), in_code.next_quad);
    end else if (open_first) begin
      carry_next = add_quad(run_first, in_code.next_quad);
    end else if (open_second) begin
      carry_next = add_quad(run_second, in_code.next_quad);
    end else begin
      carry_next = add_quad(empty_run(next_col, 1'b1), in_code.next_quad);
    end
    carry_next.valid = in_code.next_set;

    if (in_code.upper[1].valid && !in_code.upper[1].closes) begin
      upper_carry_next = add_tally('0, in_code.upper[1].tally);
    end else if (in_code.upper[0].valid && !in_code.upper[0].closes) begin
      upper_carry_next = tally_first;
    end else begin
      upper_carry_next = '0;
    end
    upper_carry_next       = add_tally(upper_carry_next, in_code.upper_next);
    upper_carry_next.valid = in_code.upper_next_set;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry.valid       <= 1'b0;
      upper_carry.valid <= 1'b0;
      quiet             <= '0;
    end else if (in_valid) begin
      carry.valid       <= carry_next.valid;
      upper_carry.valid <= upper_carry_next.valid;
      quiet             <= emit ? '0 : quiet + 1'b1;
    end
  end

  // Carry data needs no reset, because it is read only while its valid is set
  always_ff @(posedge clk) begin
    if (in_valid) begin
      carry.head     <= carry_next.head;
      carry.open     <= carry_next.open;
      carry.x_start  <= carry_next.x_start;
      carry.x_end    <= carry_next.x_end;
      carry.sum_x    <= carry_next.sum_x;
      carry.sum_x2   <= carry_next.sum_x2;
      carry.gray_sum <= carry_next.gray_sum;
      carry.gray_min <= carry_next.gray_min;
      carry.gray_max <= carry_next.gray_max;
      carry.q1       <= carry_next.q1;
      carry.q2       <= carry_next.q2;
      carry.q3       <= carry_next.q3;
      carry.qd       <= carry_next.qd;
      upper_carry.q1 <= upper_carry_next.q1;
      upper_carry.q2 <= upper_carry_next.q2;
    end
  end

  // ===========================================================================
  // Transfer register
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= in_valid && emit;
  end

  always_ff @(posedge clk) begin
    if (in_valid && emit) out_data <= transfer;
  end

  assign in_dropped = in_valid && !emit;

endmodule
