// =============================================================================
// usk_limg_writer.sv : label image rows from labeled runs
// =============================================================================

module usk_limg_writer
  import usk_pkg::*;
  import usk_limg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          [1:0] run_valid,
    input  usk_limg_run_t [1:0] run,
    output logic                run_ready,

    input usk_slot_t [SLOTS-1:0] slot_info,

    input  logic              order_valid,
    input  logic [SLOT_W-1:0] order_slot,
    output logic              order_pop,

    output logic           beat_valid,
    output usk_limg_beat_t beat,
    output logic           desc_valid,
    output usk_limg_desc_t desc,
    input  logic           space
);

  localparam int unsigned WINDOW = 3;
  localparam logic [PID_W-1:0] BLANK = PID_NONE;

  typedef logic [BEAT_PIXELS-1:0][PID_W-1:0] pixels_t;

  // ===========================================================================
  // Run window
  // ===========================================================================
  logic          [WINDOW-1:0] head_valid;
  usk_limg_run_t [WINDOW-1:0] head;
  logic          [       1:0] pop_count;

  usk_limg_runq #(
      .DEPTH (8),
      .WINDOW(WINDOW)
  ) u_runq (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (run_valid),
      .in_run    (run),
      .in_ready  (run_ready),
      .head_valid(head_valid),
      .head      (head),
      .pop_count (pop_count)
  );

  // ===========================================================================
  // Frame state
  // ===========================================================================
  logic                      active;
  logic                      past_last;
  logic                      past_own_end;
  logic                      primed;
  logic    [     SLOT_W-1:0] frame_slot;
  logic    [      CAM_W-1:0] frame_cam;
  logic    [      ROW_W-1:0] row;
  logic    [      ROW_W-1:0] end_row;
  logic    [ ROW_BEAT_W-1:0] beat_index;
  logic    [ ROW_BEAT_W-1:0] last_beat;
  logic    [BEAT_PIXELS-1:0] last_mask;
  logic    [ AXI_ADDR_W-1:0] row_addr;
  logic    [ AXI_ADDR_W-1:0] next_row_addr;
  logic    [ AXI_ADDR_W-1:0] beat_addr;
  logic    [ AXI_ADDR_W-1:0] stride;
  logic    [ AXI_ADDR_W-1:0] burst_addr;
  logic    [BURST_LEN_W-1:0] burst_beats;
  pixels_t                   pixels;

  // Effective width, with 0 taken as 1 and values above the build limit
  // taken as the limit
  logic    [      DIM_W-1:0] start_width;
  logic    [      COL_W-1:0] start_last;
  logic    [      CAM_W-1:0] start_cam;
  logic    [ AXI_ADDR_W-1:0] start_base;
  logic    [   STRIDE_W-1:0] start_stride;
  logic    [BEAT_PIXELS-1:0] start_mask;

  assign start_cam    = slot_info[order_slot].tag.cam;
  assign start_base   = slot_info[order_slot].limg_base;
  assign start_stride = slot_info[order_slot].limg_stride;

  always_comb begin
    start_width = slot_info[order_slot].ctx.width;
    if (start_width == '0) start_width = DIM_W'(1);
    if (start_width > DIM_W'(MAX_WIDTH)) start_width = DIM_W'(MAX_WIDTH);
    start_last = COL_W'(start_width - 1'b1);
    start_mask = {BEAT_PIXELS{1'b1}} >> (~start_last[BEAT_PIXEL_W-1:0]);
  end

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  // The beat at beat_index of the current row is complete once the next entry
  // still waiting lies past it. Two runs that end inside the beat are painted
  // per cycle, and a run that reaches past it is painted and stays at the
  // head, so each beat takes one or two cycles.
  //
  // The next frame's first row can come ahead of this frame's end entry. A
  // run of another slot therefore also ends the frame, at the last row its
  // slot records, and the late end entry is dropped when it reaches the head.
  // Frames start in commit order, not from their runs, so that a frame
  // without runs is written too.
  logic                                  go;
  logic                                  start;
  logic                                  finish;
  logic                                  normal;
  logic                                  stale;
  logic                                  drop;
  logic    [WINDOW-1:0]                  own;
  logic    [WINDOW-1:0]                  in_row;
  logic    [WINDOW-1:0]                  overlap;
  logic    [       1:0]                  ends_here;
  logic    [       1:0]                  covered_valid;
  logic    [       1:0][BEAT_PIXELS-1:0] covered;
  logic                                  take0;
  logic                                  take1;
  logic                                  next_valid;
  logic                                  next_end;
  logic                                  next_own;
  logic    [ ROW_W-1:0]                  next_row;
  logic                                  next_overlap;
  logic                                  own_end;
  logic                                  foreign;
  logic                                  emit;
  logic                                  row_end;
  logic                                  burst_end;
  logic                                  frame_last;
  pixels_t                               painted;

  assign go = space;

  for (genvar k = 0; k < WINDOW; k++) begin : g_head
    logic [ROW_BEAT_W-1:0] first_beat;

    assign first_beat = head[k].x_start[COL_W-1:BEAT_PIXEL_W];
    assign own[k]     = head[k].slot == frame_slot;
    assign in_row[k]  = head_valid[k] && own[k] && !head[k].frame_end && head[k].row == row;
    assign overlap[k] = in_row[k] && first_beat <= beat_index;

    // Pixels of the beat that the run covers
    if (k < 2) begin : g_cover
      logic [ ROW_BEAT_W-1:0] end_beat;
      logic [BEAT_PIXELS-1:0] from_start;
      logic [BEAT_PIXELS-1:0] to_end;

      assign end_beat = head[k].x_end[COL_W-1:BEAT_PIXEL_W];
      assign from_start = {BEAT_PIXELS{1'b1}} << head[k].x_start[BEAT_PIXEL_W-1:0];
      assign to_end = {BEAT_PIXELS{1'b1}} >> (~head[k].x_end[BEAT_PIXEL_W-1:0]);
      assign ends_here[k] = end_beat == beat_index;
      assign covered[k]   = (first_beat < beat_index ? '1 : from_start) &
          (end_beat > beat_index ? '1 : to_end);
    end
  end

  // An end entry of an earlier frame is dropped in a cycle of its own. After
  // the frame's last beat only its own end entry, if it came, is popped.
  assign stale            = head_valid[0] && head[0].frame_end && !own[0];
  assign start            = go && !active && order_valid;
  assign finish           = go && active && past_last;
  assign normal           = go && active && primed && !past_last && !stale;
  assign drop             = go && active && primed && !past_last && stale;

  assign take0            = normal && overlap[0] && ends_here[0];
  assign take1            = take0 && overlap[1] && ends_here[1];
  assign covered_valid[0] = normal && overlap[0];
  assign covered_valid[1] = take0 && overlap[1];

  // The first entry left after this cycle's takes
  always_comb begin
    if (!take0) begin
      next_valid   = head_valid[0];
      next_end     = head[0].frame_end;
      next_own     = own[0];
      next_row     = head[0].row;
      next_overlap = 1'b0;
    end else if (!take1) begin
      next_valid   = head_valid[1];
      next_end     = head[1].frame_end;
      next_own     = own[1];
      next_row     = head[1].row;
      next_overlap = 1'b0;
    end else begin
      next_valid   = head_valid[2];
      next_end     = head[2].frame_end;
      next_own     = own[2];
      next_row     = head[2].row;
      next_overlap = overlap[2];
    end
  end

  // A late end entry hides what follows it, so the beat waits for its drop
  assign own_end    = next_valid && next_end && next_own;
  assign foreign    = next_valid && !next_end && !next_own;
  assign emit       = normal && next_valid && !next_overlap && (next_own || !next_end);
  assign row_end    = beat_index == last_beat;
  assign burst_end  = row_end || beat_addr[BEAT_BYTES_W+:BURST_LEN_W] == '1;
  assign frame_last = row_end && (own_end ? next_row <= row : foreign && end_row <= row);

  always_comb begin
    painted = pixels;
    for (int j = 0; j < BEAT_PIXELS; j++) begin
      if (covered_valid[0] && covered[0][j]) painted[j] = head[0].pid;
      if (covered_valid[1] && covered[1][j]) painted[j] = head[1].pid;
    end
  end

  always_comb begin
    pop_count = 2'(take0) + 2'(take1);
    if (finish) pop_count = 2'(past_own_end);
    if (drop) pop_count = 2'd1;
  end

  assign order_pop = finish;

  // ===========================================================================
  // Frame and row state
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active       <= 1'b0;
      past_last    <= 1'b0;
      past_own_end <= 1'b0;
      primed       <= 1'b0;
      row          <= '0;
      beat_index   <= '0;
      burst_beats  <= '0;
    end else begin
      if (start) begin
        active      <= 1'b1;
        primed      <= 1'b0;
        row         <= '0;
        beat_index  <= '0;
        burst_beats <= '0;
      end
      if (active) primed <= 1'b1;
      if (finish) begin
        active    <= 1'b0;
        past_last <= 1'b0;
      end
      if (emit && frame_last) begin
        past_last    <= 1'b1;
        past_own_end <= own_end;
      end
      if (emit) begin
        burst_beats <= burst_end ? '0 : burst_beats + 1'b1;
        if (row_end) begin
          row        <= row + 1'b1;
          beat_index <= '0;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end
    end
  end

  // The slot's last row is needed only once another frame's run is seen, long
  // after the ingress stored the cut point, so it is taken a cycle late
  always_ff @(posedge clk) begin
    end_row <= slot_last_row(
        slot_info[frame_slot].ctx.height,
        slot_info[frame_slot].cut,
        slot_info[frame_slot].cut_row,
        slot_info[frame_slot].cut_col
    );
  end

  // Addresses and the beat under assembly are data. The next row's address is
  // kept ready, so that rows of one beat follow each other without an adder
  // in front of the beat address. It is formed in the cycle after the start,
  // before the first beat.
  always_ff @(posedge clk) begin
    if (start) begin
      frame_slot <= order_slot;
      frame_cam  <= start_cam;
      last_beat  <= start_last[COL_W-1:BEAT_PIXEL_W];
      last_mask  <= start_mask;
      stride     <= AXI_ADDR_W'(start_stride);
      row_addr   <= start_base;
      beat_addr  <= start_base;
      pixels     <= {BEAT_PIXELS{BLANK}};
    end else if (active && !primed) begin
      next_row_addr <= row_addr + stride;
    end else if (emit) begin
      pixels <= {BEAT_PIXELS{BLANK}};
      if (burst_beats == '0) burst_addr <= beat_addr;
      if (row_end) begin
        next_row_addr <= next_row_addr + stride;
        beat_addr     <= next_row_addr;
      end else begin
        beat_addr <= beat_addr + AXI_ADDR_W'(AXI_STRB_W);
      end
    end else if (normal) begin
      pixels <= painted;
    end
  end

  // ===========================================================================
  // Beats and bursts
  // ===========================================================================
  // Bursts end at the row end and at every 256-byte boundary, so none can
  // cross 4 KB.
  logic [BEAT_PIXELS-1:0] pixel_enable;

  assign pixel_enable = row_end ? last_mask : '1;

  always_comb begin
    beat_valid = emit;
    beat.data  = painted;
    beat.last  = burst_end;
    for (int j = 0; j < BEAT_PIXELS; j++) begin
      beat.strb[PIXEL_BYTES*j+:PIXEL_BYTES] = {PIXEL_BYTES{pixel_enable[j]}};
    end

    desc_valid      = emit && burst_end;
    desc.addr       = (burst_beats == '0) ? beat_addr : burst_addr;
    desc.len        = burst_beats;
    desc.cam        = frame_cam;
    desc.slot       = frame_slot;
    desc.frame_last = frame_last;
    desc.empty      = 1'b0;
  end

endmodule
