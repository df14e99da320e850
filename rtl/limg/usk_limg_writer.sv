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

  // A beat holds at most four entries that end in it, because runs are
  // apart and the labeler spaces its marks. With the entry that settles the
  // beat, five places send any beat in one cycle. Entries beyond that would
  // be painted over more cycles.
  localparam int unsigned WINDOW = 5;
  localparam int unsigned POP_W = $clog2(WINDOW + 1);
  localparam int unsigned QUEUE = 16;
  localparam logic [PID_W-1:0] BLANK = PID_NONE;

  typedef logic [BEAT_PIXELS-1:0][PID_W-1:0] pixels_t;

  // ===========================================================================
  // Run window
  // ===========================================================================
  logic          [           WINDOW-1:0] head_valid;
  usk_limg_run_t [           WINDOW-1:0] head;
  logic          [            POP_W-1:0] pop_count;
  // Read by testbenches
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(QUEUE + 1)-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_limg_runq #(
      .DEPTH (QUEUE),
      .WINDOW(WINDOW)
  ) u_runq (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (run_valid),
      .in_run    (run),
      .in_ready  (run_ready),
      .head_valid(head_valid),
      .head      (head),
      .pop_count (pop_count),
      .level     (level)
  );

  // ===========================================================================
  // Frame state
  // ===========================================================================
  logic                      active;
  logic                      primed;
  logic    [      SLOTS-1:0] end_owed;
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
    start_last  = COL_W'(start_width - 1'b1);
    start_mask  = {BEAT_PIXELS{1'b1}} >> (~start_last[BEAT_PIXEL_W-1:0]);
  end

  // ===========================================================================
  // Entry classes
  // ===========================================================================
  // The beat at beat_index of the current row is settled once an entry shows
  // that no later entry reaches into it: a run or mark at or past its last
  // column, a row end, a later row, the frame's end entry or another frame's
  // entry. Every entry that ends in the beat is then in the window ahead of
  // it, so the beat is painted and sent in one cycle.
  //
  // A frame ends at the last beat of the last row its slot records, which
  // the row-end mark of that row brings. Its end entry, which comes after
  // the next frame's first row, is then owed and dropped when it reaches the
  // head, even if the slot holds a new frame by then. An end entry or another
  // frame's entry also settles every row left, in case a mark is missing.
  logic                               row_end;
  logic                               frame_last;
  logic [WINDOW-1:0]                  stale;
  logic [WINDOW-1:0]                  cur;
  logic [WINDOW-1:0]                  ends;
  logic [WINDOW-1:0]                  settles;
  logic [WINDOW-1:0]                  seen;
  logic [WINDOW-1:0]                  paint;
  logic [WINDOW-1:0][BEAT_PIXELS-1:0] hits;

  assign row_end = beat_index == last_beat;

  for (genvar k = 0; k < WINDOW; k++) begin : g_head
    logic [ ROW_BEAT_W-1:0] first_beat;
    logic [ ROW_BEAT_W-1:0] end_beat;
    logic                   end_full;
    logic                   own;
    logic                   passed;
    logic [BEAT_PIXELS-1:0] from_start;
    logic [BEAT_PIXELS-1:0] to_end;
    logic [BEAT_PIXELS-1:0] covered;

    assign first_beat = head[k].x_start[COL_W-1:BEAT_PIXEL_W];
    assign end_beat = head[k].x_end[COL_W-1:BEAT_PIXEL_W];
    assign end_full = head[k].x_end[BEAT_PIXEL_W-1:0] == '1;
    assign own = active && head[k].slot == frame_slot;
    assign stale[k] = head_valid[k] && head[k].frame_end && (end_owed[head[k].slot] || !own);
    assign cur[k] = head_valid[k] && own && !head[k].frame_end && head[k].row == row;

    // Entries that end in this beat leave with it
    assign ends[k] = cur[k] && (head[k].mark && head[k].row_end ? row_end : end_beat <= beat_index);

    // At or past the beat's last column. A row's last beat waits for the
    // row end, which would otherwise be left behind to settle the next row.
    assign passed     = head[k].row_end || (!row_end && (end_beat > beat_index ||
        (end_beat == beat_index && end_full) || first_beat > beat_index));
    assign settles[k] = head_valid[k] && !stale[k] && (!cur[k] || passed);

    // Pixels of the beat that the run covers
    assign from_start = {BEAT_PIXELS{1'b1}} << head[k].x_start[BEAT_PIXEL_W-1:0];
    assign to_end = {BEAT_PIXELS{1'b1}} >> (~head[k].x_end[BEAT_PIXEL_W-1:0]);
    assign covered    = (first_beat < beat_index ? '1 : from_start) &
        (end_beat > beat_index ? '1 : to_end);
    assign paint[k] = cur[k] && !head[k].mark && first_beat <= beat_index && end_beat >= beat_index;

    assign hits[k] = paint[k] ? covered : '0;
  end

  // An end entry that is owed, or of no frame being written, hides what
  // follows it and is dropped in a cycle of its own
  logic             normal;
  logic             drop;
  logic             emit;
  logic             start;
  logic [POP_W-1:0] lead;

  always_comb begin
    logic blocked;
    blocked = 1'b0;
    for (int k = 0; k < WINDOW; k++) begin
      seen[k] = !blocked;
      if (stale[k]) blocked = 1'b1;
    end
  end

  assign drop   = stale[0];
  assign normal = space && active && primed && !drop;
  assign emit   = normal && (seen & settles) != '0;
  assign start  = !active && order_valid;

  // Entries that end in the beat lead the window, because entries come in
  // column order
  always_comb begin
    logic more;
    more = 1'b1;
    lead = '0;
    for (int k = 0; k < WINDOW; k++) begin
      if (more && seen[k] && ends[k]) lead = lead + 1'b1;
      else more = 1'b0;
    end
  end

  always_comb begin
    pop_count = '0;
    if (normal) pop_count = lead;
    if (drop) pop_count = POP_W'(1);
  end

  // Runs never overlap, so each pixel takes the one ID that covers it
  pixels_t painted;

  always_comb begin
    for (int j = 0; j < BEAT_PIXELS; j++) begin
      logic [PID_W-1:0] id;
      logic             hit;
      id  = '0;
      hit = 1'b0;
      for (int k = 0; k < WINDOW; k++) begin
        if (seen[k] && hits[k][j]) begin
          id |= head[k].pid;
          hit = 1'b1;
        end
      end
      painted[j] = hit ? id : pixels[j];
    end
  end

  assign frame_last = row_end && row >= end_row;
  assign order_pop  = emit && frame_last;

  // ===========================================================================
  // Frame and row state
  // ===========================================================================
  logic burst_end;

  assign burst_end = row_end || beat_addr[BEAT_BYTES_W+:BURST_LEN_W] == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      primed      <= 1'b0;
      end_owed    <= '0;
      row         <= '0;
      beat_index  <= '0;
      burst_beats <= '0;
    end else begin
      if (start) begin
        active      <= 1'b1;
        primed      <= 1'b0;
        row         <= '0;
        beat_index  <= '0;
        burst_beats <= '0;
      end
      if (active) primed <= 1'b1;
      if (drop) end_owed[head[0].slot] <= 1'b0;
      if (emit) begin
        burst_beats <= burst_end ? '0 : burst_beats + 1'b1;
        if (row_end) begin
          row        <= row + 1'b1;
          beat_index <= '0;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
        if (frame_last) begin
          active               <= 1'b0;
          end_owed[frame_slot] <= 1'b1;
        end
      end
    end
  end

  // The slot's last row is taken a cycle late. It settles before the first
  // beat, and a cut point is stored by the ingress long before the rows near
  // it reach the writer.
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
