// =============================================================================
// usk_run_window.sv : run segments and bit-quad windows of a beat
// =============================================================================

module usk_run_window
  import usk_pkg::*;
  import usk_run_enc_pkg::*;
(
    input  logic           [LANES-1:0] cur,
    input  logic                       cur_prev,
    input  logic                       cur_next,
    input  logic           [LANES-1:0] upper,
    input  logic                       upper_prev,
    input  logic                       upper_next,
    input  logic                       row_start,
    input  logic                       bottom,
    output usk_beat_code_t             code
);

  typedef enum logic [1:0] {
    OWN_NONE = 2'd0,
    OWN_SEG0 = 2'd1,
    OWN_SEG1 = 2'd2,
    OWN_NEXT = 2'd3
  } usk_owner_e;

  // ===========================================================================
  // Segment membership
  // ===========================================================================
  // Four lanes hold at most two segments. A set lane after a gap that follows
  // the first segment belongs to the second.
  function automatic logic [LANES-1:0] second_of(input logic [LANES-1:0] bits);
    logic [LANES-1:0] second;
    logic             started;
    logic             gap;
    started = 1'b0;
    gap     = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      second[lane] = bits[lane] && started && gap;
      if (bits[lane]) started = 1'b1;
      else if (started) gap = 1'b1;
    end
    return second;
  endfunction

  function automatic logic [LANE_W-1:0] lowest(input logic [LANES-1:0] bits);
    logic [LANE_W-1:0] lane_found;
    lane_found = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (bits[lane]) lane_found = LANE_W'(lane);
    end
    return lane_found;
  endfunction

  function automatic logic [LANE_W-1:0] highest(input logic [LANES-1:0] bits);
    logic [LANE_W-1:0] lane_found;
    lane_found = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (bits[lane]) lane_found = LANE_W'(lane);
    end
    return lane_found;
  endfunction

  logic [LANES-1:0] cur_second;
  logic [LANES-1:0] upper_second;
  logic [LANES-1:0] cur_first_seg;
  logic [LANES-1:0] upper_first_seg;

  assign cur_second      = second_of(cur);
  assign upper_second    = second_of(upper);
  assign cur_first_seg   = cur & ~cur_second;
  assign upper_first_seg = upper & ~upper_second;

  // ===========================================================================
  // Window owners and classes
  // ===========================================================================
  logic [WINDOWS:0] cur_ext;
  logic [WINDOWS:0] upper_ext;

  assign cur_ext   = {cur_next, cur, cur_prev};
  assign upper_ext = {upper_next, upper, upper_prev};

  usk_owner_e [WINDOWS-1:0] cur_owner;
  usk_owner_e [WINDOWS-1:0] upper_owner;
  logic       [WINDOWS-1:0] is_q1;
  logic       [WINDOWS-1:0] is_q2;
  logic       [WINDOWS-1:0] is_q3;
  logic       [WINDOWS-1:0] is_qd;
  logic       [WINDOWS-1:0] low_q1;
  logic       [WINDOWS-1:0] low_q2;
  logic       [WINDOWS-1:0] top_q1;
  logic       [WINDOWS-1:0] top_q2;

  // Window w spans lanes w-1 and w, with lane -1 the previous beat's lane 3
  // and lane 4 the next beat's lane 0. Window 0 is only new at a row start.
  always_comb begin
    logic       top_left;
    logic       top_right;
    logic       low_left;
    logic       low_right;
    logic       active;
    logic [2:0] pixels;
    for (int w = 0; w < WINDOWS; w++) begin
      top_left = upper_ext[w];
      top_right = upper_ext[w+1];
      low_left = cur_ext[w];
      low_right = cur_ext[w+1];
      active = (w != 0) || row_start;
      pixels = 3'(top_left) + 3'(top_right) + 3'(low_left) + 3'(low_right);

      is_q1[w] = active && (pixels == 3'd1);
      is_q3[w] = active && (pixels == 3'd3);
      is_qd[w] = active && (pixels == 3'd2) && ((top_left && low_right) || (top_right && low_left));
      is_q2[w] = active && (pixels == 3'd2) && !is_qd[w];

      // Below a frame's last row the window holds this row's pixels only
      low_q1[w] = active && bottom && (low_left ^ low_right);
      low_q2[w] = active && bottom && low_left && low_right;

      top_q1[w] = active && !low_left && !low_right && (top_left ^ top_right);
      top_q2[w] = active && !low_left && !low_right && top_left && top_right;

      cur_owner[w] = OWN_NONE;
      if (low_right) begin
        if (w == WINDOWS - 1) cur_owner[w] = OWN_NEXT;
        else cur_owner[w] = cur_second[w] ? OWN_SEG1 : OWN_SEG0;
      end else if (low_left && w != 0) begin
        cur_owner[w] = cur_second[w-1] ? OWN_SEG1 : OWN_SEG0;
      end

      upper_owner[w] = OWN_NONE;
      if (!low_left && !low_right) begin
        if (top_right) begin
          if (w == WINDOWS - 1) upper_owner[w] = OWN_NEXT;
          else upper_owner[w] = upper_second[w] ? OWN_SEG1 : OWN_SEG0;
        end else if (top_left && w != 0) begin
          upper_owner[w] = upper_second[w-1] ? OWN_SEG1 : OWN_SEG0;
        end
      end
    end
  end

  // ===========================================================================
  // Counts per owner
  // ===========================================================================
  function automatic usk_quad_cnt_t quad_of(
      input usk_owner_e owner, input usk_owner_e [WINDOWS-1:0] owners, input logic [WINDOWS-1:0] q1,
      input logic [WINDOWS-1:0] q2, input logic [WINDOWS-1:0] q3, input logic [WINDOWS-1:0] qd,
      input logic [WINDOWS-1:0] b1, input logic [WINDOWS-1:0] b2);
    usk_quad_cnt_t count;
    count = '0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (owners[w] == owner) begin
        count.q1 = count.q1 + WIN_CNT_W'(q1[w]) + WIN_CNT_W'(b1[w]);
        count.q2 = count.q2 + WIN_CNT_W'(q2[w]) + WIN_CNT_W'(b2[w]);
        count.q3 = count.q3 + WIN_CNT_W'(q3[w]);
        count.qd = count.qd + WIN_CNT_W'(qd[w]);
      end
    end
    return count;
  endfunction

  function automatic usk_tally_cnt_t tally_of(
      input usk_owner_e owner, input usk_owner_e [WINDOWS-1:0] owners, input logic [WINDOWS-1:0] q1,
      input logic [WINDOWS-1:0] q2);
    usk_tally_cnt_t count;
    count = '0;
    for (int w = 0; w < WINDOWS; w++) begin
      if (owners[w] == owner) begin
        count.q1 = count.q1 + WIN_CNT_W'(q1[w]);
        count.q2 = count.q2 + WIN_CNT_W'(q2[w]);
      end
    end
    return count;
  endfunction

  // ===========================================================================
  // Beat code
  // ===========================================================================
  always_comb begin
    code                 = '0;

    code.seg[0].valid    = |cur_first_seg;
    code.seg[0].first    = lowest(cur_first_seg);
    code.seg[0].last     = highest(cur_first_seg);
    code.seg[0].closes   = !(cur_first_seg[LANES-1] && cur_next);
    code.seg[0].quad     = quad_of(OWN_SEG0, cur_owner, is_q1, is_q2, is_q3, is_qd, low_q1, low_q2);

    code.seg[1].valid    = |cur_second;
    code.seg[1].first    = lowest(cur_second);
    code.seg[1].last     = highest(cur_second);
    code.seg[1].closes   = !(cur_second[LANES-1] && cur_next);
    code.seg[1].quad     = quad_of(OWN_SEG1, cur_owner, is_q1, is_q2, is_q3, is_qd, low_q1, low_q2);

    code.next_quad       = quad_of(OWN_NEXT, cur_owner, is_q1, is_q2, is_q3, is_qd, low_q1, low_q2);
    code.next_set        = cur_next;
    code.full            = &cur;

    code.upper[0].valid  = |upper_first_seg;
    code.upper[0].closes = !(upper_first_seg[LANES-1] && upper_next);
    code.upper[0].tally  = tally_of(OWN_SEG0, upper_owner, top_q1, top_q2);

    code.upper[1].valid  = |upper_second;
    code.upper[1].closes = !(upper_second[LANES-1] && upper_next);
    code.upper[1].tally  = tally_of(OWN_SEG1, upper_owner, top_q1, top_q2);

    code.upper_next      = tally_of(OWN_NEXT, upper_owner, top_q1, top_q2);
    code.upper_next_set  = upper_next;
  end

endmodule
