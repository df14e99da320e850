// =============================================================================
// usk_label_image_tb.sv : label image unit and record DMA testbench
// =============================================================================

`timescale 1ns / 1ps

module usk_label_image_tb;
  import usk_pkg::*;
  import usk_limg_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int unsigned MAX_FRAMES = 1024;
  localparam longint unsigned IMAGE_REGION = 64'h10_0000_0000;
  localparam longint unsigned FRAME_SPAN = 64'h00_0100_0000;
  localparam longint unsigned TABLE_OFFSET = 64'h00_0080_0000;
  localparam longint unsigned RING_REGION = 64'h20_0000_0000;
  localparam longint unsigned RING_SPAN = 64'h00_0010_0000;
  localparam int unsigned RING_SLOTS = 512;
  localparam int unsigned FRAME_TAG_LSB = 480;
  localparam int unsigned BLOCK_ENTRIES = 32;

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  usk_limg_if limg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_axi_wr_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_cam_cfg_t  [   CAMERAS-1:0]                 cam_cfg;
  usk_cam_stat_t [   CAMERAS-1:0]                 cam_stat;
  logic          [   CAMERAS-1:0]                 cam_trunc_pub;
  logic          [   CAMERAS-1:0]                 cam_halted;
  logic                                           commit_valid;
  logic          [    SLOT_W-1:0]                 commit_slot;
  logic                                           remap_free;
  logic          [LIMG_PORTS-1:0]                 aw_valid;
  logic          [LIMG_PORTS-1:0]                 aw_ready;
  logic          [LIMG_PORTS-1:0][  AXI_ID_W-1:0] aw_id;
  logic          [LIMG_PORTS-1:0][AXI_ADDR_W-1:0] aw_addr;
  logic          [LIMG_PORTS-1:0][           7:0] aw_len;
  logic          [LIMG_PORTS-1:0][    SLOT_W-1:0] aw_slot;
  logic          [LIMG_PORTS-1:0]                 w_valid;
  logic          [LIMG_PORTS-1:0]                 w_ready;
  logic          [LIMG_PORTS-1:0][AXI_DATA_W-1:0] w_data;
  logic          [LIMG_PORTS-1:0][AXI_STRB_W-1:0] w_strb;
  logic          [LIMG_PORTS-1:0]                 w_last;
  logic          [     SLOTS-1:0]                 limg_done;

  for (genvar c = 0; c < CAMERAS; c++) begin : g_halted
    assign cam_halted[c] = cam_stat[c].halted;
  end

  usk_label_image dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .limg         (limg),
      .slots        (slots),
      .commit_valid (commit_valid),
      .commit_slot  (commit_slot),
      .release_valid(slots.release_valid),
      .release_slot (slots.release_slot),
      .remap_free   (remap_free),
      .cam_halted   (cam_halted),
      .aw_valid     (aw_valid),
      .aw_ready     (aw_ready),
      .aw_id        (aw_id),
      .aw_addr      (aw_addr),
      .aw_len       (aw_len),
      .aw_slot      (aw_slot),
      .w_valid      (w_valid),
      .w_ready      (w_ready),
      .w_data       (w_data),
      .w_strb       (w_strb),
      .w_last       (w_last),
      .done         (limg_done)
  );

  usk_record_dma u_dma (
      .clk             (clk),
      .rst_n           (rst_n),
      .rec             (rec),
      .axi             (axi),
      .cam_cfg         (cam_cfg),
      .cam_stat        (cam_stat),
      .cam_trunc_pub   (cam_trunc_pub),
      .slots           (slots),
      .err             (err),
      .limg_aw_valid   (aw_valid),
      .limg_aw_ready   (aw_ready),
      .limg_aw_id      (aw_id),
      .limg_aw_addr    (aw_addr),
      .limg_aw_len     (aw_len),
      .limg_aw_slot    (aw_slot),
      .limg_w_valid    (w_valid),
      .limg_w_ready    (w_ready),
      .limg_w_data     (w_data),
      .limg_w_strb     (w_strb),
      .limg_w_last     (w_last),
      .limg_done       (limg_done),
      .relabel_aw_valid(1'b0),
      .relabel_aw_addr ('0),
      .relabel_aw_len  ('0),
      .relabel_w_valid (1'b0),
      .relabel_w_data  ('0),
      .relabel_w_strb  ('0),
      .relabel_w_last  (1'b0)
  );

  // ===========================================================================
  // Results
  // ===========================================================================
  int     errors = 0;
  longint cycle = 0;
  bit     verbose = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= 30) $error("[%0d] %s", cycle, msg);
  endfunction

  // ===========================================================================
  // Knobs
  // ===========================================================================
  int                     aw_stall = 0;
  int                     w_stall = 0;
  int                     b_stall = 0;
  int                     lat_min = 1;
  int                     lat_max = 1;
  int                     run_gap = 0;
  int                     link_gap = 0;
  int                     done_gap = 0;
  int                     late_pct = 0;
  int                     watchdog = 2000000;

  // ===========================================================================
  // Frames and their expected output
  // ===========================================================================
  int                     f_count = 0;
  int                     f_cam              [MAX_FRAMES];
  int                     f_slot             [MAX_FRAMES];
  int                     f_seq              [MAX_FRAMES];
  bit                     f_limg             [MAX_FRAMES];
  int                     f_width            [MAX_FRAMES];
  int                     f_height           [MAX_FRAMES];
  int                     f_stride           [MAX_FRAMES];
  longint unsigned        f_base             [MAX_FRAMES];
  longint unsigned        f_remap            [MAX_FRAMES];
  int                     f_ids              [MAX_FRAMES];
  int                     f_pid_count        [MAX_FRAMES];
  int                     f_links            [MAX_FRAMES];
  int                     f_links_shown      [MAX_FRAMES];
  bit                     f_poisoned         [MAX_FRAMES];
  int                     f_table_beats      [MAX_FRAMES];
  int                     f_table_bursts     [MAX_FRAMES];
  int                     f_holes            [MAX_FRAMES];
  int                     f_buffer           [MAX_FRAMES];
  bit                     f_committed        [MAX_FRAMES];
  bit                     f_end_taken        [MAX_FRAMES];
  longint                 f_end_cycle        [MAX_FRAMES];
  longint                 f_publish_cycle    [MAX_FRAMES];
  bit                     f_published        [MAX_FRAMES];
  bit                     f_released         [MAX_FRAMES];
  bit                     f_expect_publish   [MAX_FRAMES];
  int                     f_open             [MAX_FRAMES];
  longint                 f_image_bytes      [MAX_FRAMES];
  longint                 f_table_bytes      [MAX_FRAMES];
  logic            [15:0] f_image            [MAX_FRAMES] [];
  logic            [15:0] f_table            [MAX_FRAMES] [];
  int                     cam_seq            [   CAMERAS];
  int                     slot_frame         [     SLOTS];
  int                     ring_order         [   CAMERAS] [$ ];

  typedef struct {
    int            frame;
    usk_limg_run_t run;
  } run_item_t;

  typedef struct {
    int         frame;
    usk_remap_t entry;
  } link_item_t;

  typedef struct {
    int              frame;
    usk_remap_done_t done;
  } done_item_t;

  run_item_t  run_q   [$];
  link_item_t link_q  [$];
  done_item_t done_q  [$];
  run_item_t  late_end[$];

  function automatic int frame_of(input longint unsigned addr);
    if (addr < IMAGE_REGION) return -1;
    return int'((addr - IMAGE_REGION) / FRAME_SPAN);
  endfunction

  // Poisoned frames and holes are drawn from a generator of their own, so
  // the stimulus of the other draws does not change with them
  int side_seed = 1;

  function automatic int side_draw(input int range);
    return int'({$random(side_seed)} % range);
  endfunction

  function automatic int table_blocks(input int ids);
    return (ids + BLOCK_ENTRIES - 1) / BLOCK_ENTRIES;
  endfunction

  // ===========================================================================
  // Slot table
  // ===========================================================================
  usk_slot_t [SLOTS-1:0] info;

  assign slots.info = info;

  // Commits a frame into a free slot. A frame with the label image also waits
  // for a free remap buffer, as the context unit does.
  task automatic commit(input int f);
    int s;
    s = -1;
    while (s < 0) begin
      @(posedge clk);
      for (int i = 0; i < SLOTS; i++) begin
        if (s < 0 && !info[i].busy && !slots.release_valid && (!f_limg[f] || remap_free)) s = i;
      end
    end
    f_slot[f]         = s;
    f_seq[f]          = cam_seq[f_cam[f]];
    cam_seq[f_cam[f]] = (cam_seq[f_cam[f]] + 1) % 65536;
    slot_frame[s]     = f;
    info[s].busy            <= 1'b1;
    info[s].tag.cam         <= CAM_W'(f_cam[f]);
    info[s].tag.set         <= '0;
    info[s].tag.slot        <= SLOT_W'(s);
    info[s].tag.seq         <= SEQ_W'(f_seq[f]);
    info[s].ctx.width       <= DIM_W'(f_width[f]);
    info[s].ctx.height      <= HEIGHT_W'(f_height[f]);
    info[s].ctx.label_image <= f_limg[f];
    info[s].limg_base       <= AXI_ADDR_W'(f_base[f]);
    info[s].limg_stride     <= STRIDE_W'(f_stride[f]);
    info[s].remap_base      <= AXI_ADDR_W'(f_remap[f]);
    commit_valid            <= 1'b1;
    commit_slot             <= SLOT_W'(s);
    @(posedge clk);
    commit_valid <= 1'b0;
    // Entries of the frame reach the unit only some cycles after its commit
    repeat (3) @(posedge clk);
    f_committed[f] = 1'b1;
  endtask

  // The labeler ends a frame only when it sweeps the row after the frame's
  // last row. When the next frame is committed at once, that row is the next
  // frame's first row, and its runs come ahead of the end entry. When the
  // commit has to wait, an injected row delivers the end entry first.
  function automatic bit commit_room();
    bit slot_free;
    slot_free = 1'b0;
    for (int s = 0; s < SLOTS; s++) if (!info[s].busy) slot_free = 1'b1;
    return slot_free && remap_free;
  endfunction

  int late_count = 0;

  function automatic void send_late_ends();
    while (late_end.size() != 0) run_q.push_back(late_end.pop_front());
  endfunction

  // ===========================================================================
  // Frame generator and reference
  // ===========================================================================
  // Every ID is either linked to a lower ID or completed with a record index
  // or the all-ones code. The table entry of an ID is that of the root it
  // reaches, and the image holds the ID of the run over each pixel.
  task automatic make_frame(input int cam, input int width, input int height, input int ids,
                            input int link_pct, input int drop_pct, input int density,
                            input bit with_limg, output int f, input int pid_count = -1,
                            input bit poisoned = 1'b0, input int hole_pct = 0);
    logic       [15:0] kind_id         [];
    logic       [15:0] value           [];
    logic       [15:0] resolved        [];
    bit                hole            [];
    int                records;
    int                slack;
    bit                after_first_row;
    bit                with_marks;
    link_item_t        links           [$ ];
    done_item_t        dones           [$ ];

    f                   = f_count++;
    f_cam[f]            = cam;
    f_limg[f]           = with_limg;
    f_width[f]          = width;
    f_height[f]         = height;
    slack               = 64 * $urandom_range(2);
    f_stride[f]         = ((2 * width + 63) / 64) * 64 + slack;
    f_base[f]           = IMAGE_REGION + FRAME_SPAN * f + 64 * $urandom_range(63);
    f_remap[f]          = IMAGE_REGION + FRAME_SPAN * f + TABLE_OFFSET + 64 * $urandom_range(63);
    f_ids[f]            = with_limg ? ids : 0;
    f_pid_count[f]      = (pid_count >= 0) ? pid_count : f_ids[f];
    f_links[f]          = 0;
    f_links_shown[f]    = 0;
    f_poisoned[f]       = with_limg && poisoned;
    f_table_beats[f]    = 0;
    f_table_bursts[f]   = 0;
    f_holes[f]          = 0;
    f_committed[f]      = 1'b0;
    f_end_taken[f]      = 1'b0;
    f_published[f]      = 1'b0;
    f_released[f]       = 1'b0;
    f_expect_publish[f] = 1'b1;
    f_open[f]           = 0;
    f_image_bytes[f]    = 0;
    f_table_bytes[f]    = 0;
    f_image[f]          = new[width * height];
    for (int i = 0; i < f_image[f].size(); i++) f_image[f][i] = PID_NONE;
    after_first_row = with_limg && commit_room();
    if (!after_first_row) send_late_ends();
    if (!with_limg) return;

    // Remap entries. A hole is an ID that gets no entry, as a root whose
    // record lost its ID. It holds what the buffer's last pass left there,
    // which is the all-ones code after a poisoned pass. Holes are drawn
    // apart, so the other draws stay those of a frame without holes.
    kind_id  = new[ids];
    value    = new[ids];
    resolved = new[ids];
    hole     = new[ids];
    records  = 0;
    for (int i = 0; i < ids; i++) begin
      if (i > 0 && $urandom_range(99) < link_pct) begin
        int target;
        // Mostly short steps back, so that chains form
        if ($urandom_range(1)) target = i - 1 - $urandom_range(i - 1 < 9 ? i - 1 : 9);
        else target = $urandom_range(i - 1);
        kind_id[i]  = 1;
        value[i]    = 16'(target);
        resolved[i] = resolved[target];
      end else begin
        kind_id[i] = 0;
        if ($urandom_range(99) < drop_pct) value[i] = PID_NONE;
        else value[i] = 16'(records++);
        resolved[i] = value[i];
      end
      hole[i] = hole_pct > 0 && side_draw(100) < hole_pct;
      if (hole[i]) begin
        resolved[i] = PID_NONE;
        f_holes[f]++;
      end
    end
    f_table[f] = new[table_blocks(ids) * BLOCK_ENTRIES];
    for (int i = 0; i < f_table[f].size(); i++) begin
      f_table[f][i] = (i < ids && !f_poisoned[f]) ? resolved[i] : PID_NONE;
    end

    for (int i = 0; i < ids; i++) begin
      if (kind_id[i] == 1) begin
        link_item_t item;
        item.frame       = f;
        item.entry.slot  = '0;
        item.entry.pid   = 16'(i);
        item.entry.kind  = REMAP_ID;
        item.entry.value = value[i];
        links.push_back(item);
      end else begin
        done_item_t item;
        item.frame            = f;
        item.done.frame_end   = 1'b0;
        item.done.entry.slot  = '0;
        item.done.entry.pid   = 16'(i);
        item.done.entry.kind  = REMAP_RECORD;
        item.done.entry.value = value[i];
        item.done.pid_count   = '0;
        item.done.poisoned    = 1'b0;
        dones.push_back(item);
      end
    end
    links.shuffle();
    dones.shuffle();
    links      = links.find(x) with (!hole[x.entry.pid]);
    dones      = dones.find(x) with (!hole[x.done.entry.pid]);
    f_links[f] = links.size();
    foreach (links[i]) link_q.push_back(links[i]);
    foreach (dones[i]) done_q.push_back(dones[i]);
    begin
      done_item_t item;
      item.frame          = f;
      item.done           = '0;
      item.done.frame_end = 1'b1;
      item.done.pid_count = PID_COUNT_W'(f_pid_count[f]);
      item.done.poisoned  = f_poisoned[f];
      done_q.push_back(item);
    end

    // Runs, some cut into pieces that keep their ID. Half the frames also
    // carry progress marks in the gaps and a mark at each row end, which
    // takes the last column of the row's last input beat, as the labeler
    // sends them.
    with_marks = $urandom_range(1);
    for (int y = 0; y < height; y++) begin
      int x;
      int known;
      x     = $urandom_range(3) == 0 ? 0 : $urandom_range(4);
      known = -1;
      while (x < width && density > 0) begin
        int          len;
        logic [15:0] pid;
        int          piece_start;
        if ($urandom_range(99) >= density) begin
          x += 1 + $urandom_range(6);
          if (with_marks && x - 1 > known && $urandom_range(3) == 0) begin
            run_item_t item;
            known = $urandom_range(x - 1, known + 1);
            if (known >= width) known = width - 1;
            item.frame       = f;
            item.run         = '0;
            item.run.mark    = 1'b1;
            item.run.row     = ROW_W'(y);
            item.run.x_start = COL_W'(known);
            item.run.x_end   = COL_W'(known);
            run_q.push_back(item);
          end
          continue;
        end
        len = 1 + ($urandom_range(3) == 0 ? $urandom_range(40) : $urandom_range(4));
        if (x + len > width) len = width - x;
        pid = (ids == 0 || $urandom_range(19) == 0) ? PID_NONE : 16'($urandom_range(ids - 1));
        piece_start = x;
        while (piece_start < x + len) begin
          int        piece_end;
          run_item_t item;
          piece_end = x + len - 1;
          if ($urandom_range(3) == 0)
            piece_end = piece_start + $urandom_range(x + len - 1 - piece_start);
          item.frame         = f;
          item.run           = '0;
          item.run.row       = ROW_W'(y);
          item.run.x_start   = COL_W'(piece_start);
          item.run.x_end     = COL_W'(piece_end);
          item.run.pid       = pid;
          run_q.push_back(item);
          for (int p = piece_start; p <= piece_end; p++) f_image[f][y*width+p] = pid;
          piece_start = piece_end + 1;
        end
        known = x + len - 1;
        x += len + 1 + $urandom_range(5);
      end
      if (with_marks) begin
        run_item_t item;
        item.frame       = f;
        item.run         = '0;
        item.run.mark    = 1'b1;
        item.run.row_end = 1'b1;
        item.run.row     = ROW_W'(y);
        item.run.x_start = COL_W'((width + 3) / 4 * 4 - 1);
        item.run.x_end   = COL_W'((width + 3) / 4 * 4 - 1);
        run_q.push_back(item);
      end
      if (y == 0 && after_first_row) begin
        late_count += late_end.size();
        send_late_ends();
      end
    end
    begin
      run_item_t item;
      item.frame         = f;
      item.run           = '0;
      item.run.frame_end = 1'b1;
      item.run.row       = ROW_W'(height - 1);
      if ($urandom_range(99) < late_pct) late_end.push_back(item);
      else run_q.push_back(item);
    end
  endtask

  // ===========================================================================
  // Input drivers
  // ===========================================================================
  // Each channel holds its transfer until it is taken. Entries of a frame go
  // out only once the frame is committed, with the slot the commit chose.
  function automatic bit ready_item(input int f);
    return f_committed[f];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      limg.run_valid <= '0;
    end else begin
      logic [1:0] taken;
      taken = limg.run_ready ? limg.run_valid : 2'b00;
      if (limg.run_valid == '0 || limg.run_ready) begin
        limg.run_valid <= '0;
        if (run_q.size() != 0 && ready_item(run_q[0].frame) && $urandom_range(99) >= run_gap) begin
          int n;
          n = (run_q.size() > 1 && ready_item(run_q[1].frame) && $urandom_range(3) != 0) ? 2 : 1;
          if (run_gap == 0 && run_q.size() > 1 && ready_item(run_q[1].frame)) n = 2;
          if (n == 1 && run_gap != 0 && $urandom_range(7) == 0) begin
            // A lone run on lane 1
            run_item_t item;
            item          = run_q.pop_front();
            item.run.slot = SLOT_W'(f_slot[item.frame]);
            limg.run[1]       <= item.run;
            limg.run_valid[1] <= 1'b1;
          end else begin
            for (int k = 0; k < n; k++) begin
              run_item_t item;
              item          = run_q.pop_front();
              item.run.slot = SLOT_W'(f_slot[item.frame]);
              limg.run[k]       <= item.run;
              limg.run_valid[k] <= 1'b1;
            end
          end
        end
      end
      if (taken != '0) run_taken_cycle(taken);
    end
  end

  longint first_run_cycle = -1;
  longint last_run_cycle = -1;
  longint runs_taken = 0;

  function automatic void run_taken_cycle(input logic [1:0] taken);
    if (first_run_cycle < 0) first_run_cycle = cycle;
    last_run_cycle = cycle;
    runs_taken += int'(taken[0]) + int'(taken[1]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      limg.link_valid <= '0;
    end else if (limg.link_valid == '0 || limg.link_ready) begin
      limg.link_valid <= '0;
      for (int k = 0; k < 2; k++) begin
        if (link_q.size() != 0 && ready_item(
                link_q[0].frame
            ) && $urandom_range(
                99
            ) >= link_gap) begin
          link_item_t item;
          item            = link_q.pop_front();
          item.entry.slot = SLOT_W'(f_slot[item.frame]);
          limg.link[k]       <= item.entry;
          limg.link_valid[k] <= 1'b1;
          f_links_shown[item.frame]++;
        end
      end
    end
  end

  // A frame end waits until every link of its frame has been presented, and
  // goes alone in lane 0. The unit takes waiting links ahead of it. Other
  // entries fill the lanes at random, lane 1 alone included, and both lanes
  // every cycle when done_gap is zero.
  longint first_done_cycle = -1;
  longint last_done_cycle = -1;
  longint dones_taken = 0;
  longint pairs_taken = 0;
  longint upper_alone_taken = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      limg.done_valid <= '0;
    end else begin
      if (limg.done_ready) begin
        if (limg.done_valid == '1) pairs_taken++;
        if (!limg.done_valid[0] && limg.done_valid[1]) upper_alone_taken++;
        for (int k = 0; k < DONE_LANES; k++) begin
          if (limg.done_valid[k] && limg.done[k].frame_end) begin
            f_end_taken[slot_frame[limg.done[k].entry.slot]] = 1'b1;
            f_end_cycle[slot_frame[limg.done[k].entry.slot]] = cycle;
          end else if (limg.done_valid[k]) begin
            if (first_done_cycle < 0) first_done_cycle = cycle;
            last_done_cycle = cycle;
            dones_taken++;
          end
        end
      end
      if (limg.done_valid == '0 || limg.done_ready) begin
        limg.done_valid <= '0;
        for (int k = 0; k < DONE_LANES; k++) begin
          done_item_t item;
          if (done_q.size() == 0 || !ready_item(done_q[0].frame)) break;
          if (done_gap != 0 && $urandom_range(99) < done_gap) continue;
          if (done_q[0].done.frame_end) begin
            if (k == 0 && f_links_shown[done_q[0].frame] == f_links[done_q[0].frame]) begin
              item                 = done_q.pop_front();
              item.done.entry.slot = SLOT_W'(f_slot[item.frame]);
              limg.done[0]       <= item.done;
              limg.done_valid[0] <= 1'b1;
            end
            break;
          end
          item                 = done_q.pop_front();
          item.done.entry.slot = SLOT_W'(f_slot[item.frame]);
          limg.done[k]       <= item.done;
          limg.done_valid[k] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Frame-end records
  // ===========================================================================
  // A frame's frame-end record follows its remap frame end, as the completion
  // sends it. Frames without the label image send it soon after the commit.
  int             rec_next = 0;
  usk_rec_entry_t rec_q        [$];
  int             rec_frame_q  [$];

  always @(posedge clk) begin
    if (rst_n && rec_next < f_count && f_committed[rec_next] &&
        (f_end_taken[rec_next] || (!f_limg[rec_next] && $urandom_range(
            7
        ) == 0))) begin
      usk_rec_entry_t entry;
      entry.kind                    = ENTRY_FRAME_END;
      entry.slot                    = SLOT_W'(f_slot[rec_next]);
      entry.cam                     = CAM_W'(f_cam[rec_next]);
      entry.seq                     = SEQ_W'(f_seq[rec_next]);
      entry.data                    = '0;
      entry.data[7:0]               = 8'h01;
      entry.data[FRAME_TAG_LSB+:32] = 32'(rec_next);
      rec_q.push_back(entry);
      rec_frame_q.push_back(rec_next);
      ring_order[f_cam[rec_next]].push_back(rec_next);
      rec_next++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec.valid <= 1'b0;
    end else begin
      if (rec.valid && rec.ready) rec.valid <= 1'b0;
      if ((!rec.valid || rec.ready) && rec_q.size() != 0) begin
        rec.data  <= rec_q.pop_front();
        rec.valid <= 1'b1;
        void'(rec_frame_q.pop_front());
      end
    end
  end

  // ===========================================================================
  // AXI4 memory model
  // ===========================================================================
  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    longint     ready_at;
    logic [1:0] resp;
    int         frame;
  } resp_t;

  aw_t    aw_q                 [      $];
  wbeat_t w_q                  [      $];
  resp_t  resp_q               [     16] [$];
  int     bad_frame = -1;
  longint halt_seen            [CAMERAS];
  int     b_frame;
  longint limg_beats = 0;
  longint limg_first_beat = -1;
  longint limg_last_beat = -1;

  // A frame's table bursts follow each other from REMAP_BASE, and each ends at
  // a 256-byte boundary or at the end of the table. Bursts of a halted camera
  // are dropped, so its frames are not followed.
  function automatic void check_table_burst(input int f, input aw_t aw);
    longint unsigned next;
    int              left;
    int              room;
    int              want;
    if (halt_seen[f_cam[f]] >= 0) return;
    next = f_remap[f] + 16 * f_table_beats[f];
    left = f_table[f].size() / BANKS - f_table_beats[f];
    room = 16 - int'((aw.addr % 256) / 16);
    want = (left < room) ? left : room;
    if (aw.addr != next || aw.len + 1 != want) begin
      fail($sformatf(
           "frame %0d table burst at %h of %0d beats, expected at %h of %0d beats",
           f,
           aw.addr,
           aw.len + 1,
           next,
           want
           ));
    end
    f_table_beats[f] += aw.len + 1;
    f_table_bursts[f]++;
  endfunction

  // Checks one burst against the frame it falls in and records its bytes
  task automatic take_burst();
    aw_t   aw;
    int    f;
    bit    image;
    bit    ring;
    resp_t r;
    aw    = aw_q.pop_front();
    ring  = aw.addr >= RING_REGION;
    f     = -1;
    image = 1'b0;
    if (!ring) begin
      f = frame_of(aw.addr);
      if (f < 0 || f >= f_count || !f_limg[f]) begin
        fail($sformatf("burst at %h outside every label image area", aw.addr));
        f = -1;
      end else begin
        image = (aw.addr - IMAGE_REGION - FRAME_SPAN * f) < TABLE_OFFSET;
        if (!image) check_table_burst(f, aw);
        if (aw.id != f_cam[f]) fail($sformatf("frame %0d burst with AWID %0d", f, aw.id));
        if (f_released[f]) fail($sformatf("frame %0d written after its slot release", f));
      end
    end
    for (int k = 0; k <= aw.len; k++) begin
      wbeat_t          b;
      longint unsigned beat_addr;
      b         = w_q.pop_front();
      beat_addr = aw.addr + 16 * k;
      if (b.last != (k == aw.len)) fail("WLAST misplaced");
      if (ring) begin
        if (b.strb != '1) fail("record beat with strobes clear");
        continue;
      end
      if (f < 0) continue;
      limg_beats++;
      if (limg_first_beat < 0) limg_first_beat = cycle;
      limg_last_beat = cycle;
      for (int j = 0; j < AXI_STRB_W; j++) begin
        longint unsigned       a;
        logic            [7:0] byte_value;
        a          = beat_addr + j;
        byte_value = b.data[8*j+:8];
        if (image) begin
          longint unsigned offset;
          int              y;
          int              x;
          bit              in_image;
          offset   = a - f_base[f];
          y        = int'(offset / f_stride[f]);
          x        = int'((offset % f_stride[f]) / 2);
          in_image = a >= f_base[f] && y < f_height[f] && x < f_width[f];
          if (b.strb[j] !== in_image) begin
            fail($sformatf(
                 "frame %0d image byte %h strobe %0b, in the image %0b", f, a, b.strb[j], in_image
                 ));
          end else if (in_image) begin
            logic [15:0] pixel;
            pixel = f_image[f][y*f_width[f]+x];
            if (byte_value !== pixel[8*(offset%2)+:8]) begin
              fail($sformatf(
                   "frame %0d pixel (%0d, %0d) byte %0d is %h, expected %h",
                   f,
                   x,
                   y,
                   offset % 2,
                   byte_value,
                   pixel[8*(offset%2)+:8]
                   ));
            end
            f_image_bytes[f]++;
          end
        end else begin
          longint unsigned offset;
          int              i;
          offset = a - f_remap[f];
          i      = int'(offset / 2);
          if (a < f_remap[f] || i >= f_table[f].size()) begin
            fail($sformatf("frame %0d table write at %h outside its table", f, a));
          end else if (!b.strb[j]) begin
            fail($sformatf("frame %0d table byte %h with strobe clear", f, a));
          end else begin
            if (byte_value !== f_table[f][i][8*(offset%2)+:8]) begin
              fail($sformatf(
                   "frame %0d table entry %0d is %h, expected %h",
                   f,
                   i,
                   byte_value,
                   f_table[f][i][8*(offset%2)+:8]
                   ));
            end
            f_table_bytes[f]++;
          end
        end
      end
    end
    r.ready_at = cycle + $urandom_range(lat_max, lat_min);
    r.resp     = (f >= 0 && f == bad_frame) ? RESP_SLVERR : RESP_OKAY;
    r.frame    = f;
    if (f >= 0) f_open[f]++;
    resp_q[aw.id].push_back(r);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      for (int i = 0; i < 16; i++) resp_q[i].delete();
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
      axi.bid     <= '0;
      axi.bresp   <= '0;
    end else begin
      if (axi.awvalid && axi.awready) begin
        aw_t aw;
        aw.id   = axi.awid;
        aw.addr = axi.awaddr;
        aw.len  = axi.awlen;
        aw_q.push_back(aw);
        if (axi.awaddr < RING_REGION && axi.awid < CAMERAS && cam_stat[axi.awid].halted &&
            halt_seen[axi.awid] >= 0 && cycle > halt_seen[axi.awid] + 8) begin
          fail($sformatf("label image burst of halted camera %0d", axi.awid));
        end
      end
      if (axi.wvalid && axi.wready) begin
        wbeat_t b;
        b.data = axi.wdata;
        b.strb = axi.wstrb;
        b.last = axi.wlast;
        w_q.push_back(b);
      end
      while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) take_burst();

      if (axi.bvalid && axi.bready) begin
        if (b_frame >= 0) f_open[b_frame]--;
        axi.bvalid <= 1'b0;
      end
      if ((!axi.bvalid || axi.bready) && $urandom_range(99) >= b_stall) begin
        int ids[$];
        ids.delete();
        for (int i = 0; i < 16; i++) begin
          if (resp_q[i].size() != 0 && resp_q[i][0].ready_at <= cycle) ids.push_back(i);
        end
        if (ids.size() != 0) begin
          int    id;
          resp_t r;
          id = ids[$urandom_range(ids.size()-1)];
          r  = resp_q[id].pop_front();
          axi.bvalid <= 1'b1;
          axi.bid    <= AXI_ID_W'(id);
          axi.bresp  <= r.resp;
          b_frame    <= r.frame;
        end
      end
      axi.awready <= $urandom_range(99) >= aw_stall;
      axi.wready  <= $urandom_range(99) >= w_stall;
    end
  end

  // ===========================================================================
  // Publication and release
  // ===========================================================================
  function automatic void check_complete(input int f, input string when);
    if (!f_limg[f]) return;
    if (f_open[f] != 0)
      fail($sformatf("frame %0d %s with %0d bursts unanswered", f, when, f_open[f]));
    if (f_image_bytes[f] != 2 * f_width[f] * f_height[f]) begin
      fail($sformatf(
           "frame %0d %s with %0d of %0d image bytes",
           f,
           when,
           f_image_bytes[f],
           2 * f_width[f] * f_height[f]
           ));
    end
    if (f_table_bytes[f] != 2 * f_table[f].size()) begin
      fail($sformatf(
           "frame %0d %s with %0d of %0d table bytes",
           f,
           when,
           f_table_bytes[f],
           2 * f_table[f].size()
           ));
    end
  endfunction

  logic [CAMERAS-1:0][RING_W-1:0] seen_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CAMERAS; c++) begin
        seen_head[c] = '0;
        cam_cfg[c].ring_tail <= '0;
        halt_seen[c] = -1;
      end
    end else begin
      // Publications first, so that a frame released in the same cycle counts
      for (int c = 0; c < CAMERAS; c++) begin
        while (cam_stat[c].head != seen_head[c]) begin
          int f;
          if (ring_order[c].size() == 0) begin
            fail($sformatf("ring %0d published with no frame waiting", c));
            seen_head[c] = cam_stat[c].head;
            break;
          end
          f = ring_order[c].pop_front();
          if (!f_expect_publish[f]) fail($sformatf("frame %0d published", f));
          if (verbose) $display("[%0d] frame %0d published on ring %0d", cycle, f, c);
          check_complete(f, "published");
          f_published[f]     = 1'b1;
          f_publish_cycle[f] = cycle;
          seen_head[c]       = RING_W'((seen_head[c] + 1) % RING_SLOTS);
        end
        cam_cfg[c].ring_tail <= cam_stat[c].head;
        if (cam_stat[c].halted && halt_seen[c] < 0) halt_seen[c] = cycle;
      end
      if (slots.release_valid) begin
        int s;
        int f;
        s = slots.release_slot;
        f = slot_frame[s];
        if (!info[s].busy || f < 0) begin
          fail($sformatf("release of idle slot %0d", s));
        end else begin
          if (f_open[f] != 0) fail($sformatf("frame %0d released with bursts unanswered", f));
          // The head follows the release by a cycle. A frame that is never
          // published leaves the ring order here.
          if (!f_expect_publish[f]) begin
            foreach (ring_order[f_cam[f]][i]) begin
              if (ring_order[f_cam[f]][i] == f) begin
                ring_order[f_cam[f]].delete(i);
                break;
              end
            end
          end
          f_released[f] = 1'b1;
          info[s].busy <= 1'b0;
          slot_frame[s] = -1;
        end
      end
    end
  end

  // ===========================================================================
  // Reach
  // ===========================================================================
  // Cycles with both remap buffers held, and with a pass running while the
  // other buffer takes entries
  longint both_held = 0;
  longint pass_beside_writes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.held == '1) both_held++;
      for (int k = 0; k < ENTRY_LANES; k++) begin
        if (dut.pass_active && dut.write_valid[k] && dut.banks_ready &&
            dut.write[k].buffer != dut.pass_buffer)
          pass_beside_writes++;
      end
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && cycle > watchdog) begin
      fail("watchdog");
      $display("FAIL usk_label_image_tb: watchdog");
      $finish;
    end
  end

  // ===========================================================================
  // Sequencing helpers
  // ===========================================================================
  task automatic reset_all();
    rst_n        <= 1'b0;
    commit_valid <= 1'b0;
    commit_slot  <= '0;
    run_q.delete();
    link_q.delete();
    done_q.delete();
    late_end.delete();
    rec_q.delete();
    rec_frame_q.delete();
    for (int s = 0; s < SLOTS; s++) begin
      info[s] <= '0;
      slot_frame[s] = -1;
    end
    for (int c = 0; c < CAMERAS; c++) begin
      cam_cfg[c]           <= '0;
      cam_cfg[c].enable    <= 1'b1;
      cam_cfg[c].ring_base <= AXI_ADDR_W'(RING_REGION + RING_SPAN * c);
      cam_cfg[c].ring_size <= RING_W'(RING_SLOTS);
      cam_seq[c] = 0;
      ring_order[c].delete();
    end
    // Frames of an earlier run are closed
    for (int f = 0; f < f_count; f++) begin
      f_released[f]  = 1'b1;
      f_committed[f] = 1'b1;
      f_end_taken[f] = 1'b1;
    end
    rec_next  = f_count;
    bad_frame = -1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle(input int quiet = 300);
    int still;
    still = 0;
    while (still < quiet) begin
      @(posedge clk);
      still++;
      if (run_q.size() != 0 || link_q.size() != 0 || done_q.size() != 0 || rec_q.size() != 0 ||
          rec.valid || axi.awvalid || axi.wvalid || axi.bvalid || rec_next < f_count)
        still = 0;
      for (int s = 0; s < SLOTS; s++) if (info[s].busy) still = 0;
    end
  endtask

  // Waits a while for a free slot and remap buffer, so that the next frame's
  // first row can overtake the end entry of the frame before it
  task automatic room_wait(input int cycles);
    for (int i = 0; i < cycles && !commit_room(); i++) @(posedge clk);
  endtask

  task automatic expect_all(input string name, input int first);
    int     published;
    longint image_bytes;
    longint table_bytes;
    published   = 0;
    image_bytes = 0;
    table_bytes = 0;
    for (int f = first; f < f_count; f++) begin
      published += int'(f_published[f]);
      image_bytes += f_image_bytes[f];
      table_bytes += f_table_bytes[f];
    end
    $display("%s: %0d frames, %0d published, %0d image and %0d table bytes checked, cycle %0d",
             name, f_count - first, published, image_bytes, table_bytes, cycle);
    for (int f = first; f < f_count; f++) begin
      if (f_expect_publish[f] && !f_published[f])
        fail($sformatf("%s: frame %0d not published", name, f));
      if (!f_released[f]) fail($sformatf("%s: frame %0d not released", name, f));
    end
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // Frames back to back on all cameras, both buffers in use, random bus
  task automatic test_random(input int frames);
    int first;
    $display("test random: %0d frames, random backpressure", frames);
    aw_stall = 30;
    w_stall  = 30;
    b_stall  = 30;
    lat_min  = 1;
    lat_max  = 60;
    run_gap  = 20;
    link_gap = 30;
    done_gap = 30;
    late_pct = 50;
    reset_all();
    first              = f_count;
    late_count         = 0;
    both_held          = 0;
    pass_beside_writes = 0;
    pairs_taken        = 0;
    upper_alone_taken  = 0;
    for (int i = 0; i < frames; i++) begin
      int f;
      int width;
      int height;
      int ids;
      bit poisoned;

      // A poisoned frame also leaves IDs without an entry
      poisoned = side_draw(10) == 0;
      case ($urandom_range(
          5
      ))
        0:       width = 1 + $urandom_range(7);
        1:       width = 8 * (1 + $urandom_range(40));
        2:       width = 250 + $urandom_range(400);
        default: width = 1 + $urandom_range(200);
      endcase
      height = 1 + $urandom_range(($urandom_range(3) == 0) ? 30 : 6);
      ids    = ($urandom_range(9) == 0) ? 0 : $urandom_range(($urandom_range(3) == 0) ? 600 : 70);
      make_frame($urandom_range(CAMERAS - 1), width, height, ids, $urandom_range(70),
                 $urandom_range(30), $urandom_range(100), $urandom_range(5) != 0, f, -1, poisoned,
                 poisoned ? 15 : 0);
      commit(f);
    end
    send_late_ends();
    wait_idle();
    expect_all("random", first);
    $display("random: both buffers held %0d cycles, %0d entries written beside a pass", both_held,
             pass_beside_writes);
    $display("random: %0d end entries behind the next frame's first row", late_count);
    $display("random: %0d completed-root pairs and %0d lone entries in lane 1 taken", pairs_taken,
             upper_alone_taken);
    begin
      int poisoned_frames;
      poisoned_frames = 0;
      for (int f = first; f < f_count; f++) poisoned_frames += int'(f_poisoned[f]);
      $display("random: %0d poisoned frames", poisoned_frames);
      if (poisoned_frames == 0) fail("random: no poisoned frame");
    end
    if (late_count == 0) fail("random: no end entry came behind the next frame");
    if (pairs_taken == 0 || upper_alone_taken == 0)
      fail("random: completed roots never came in both lanes, or never in lane 1 alone");
    if (both_held == 0 || pass_beside_writes == 0) fail("random: the two buffers never overlapped");
  endtask

  // Review case F2: ID 2 merges into 0 while ID 1 completes first as record
  // 0, and a filtered speck keeps the all-ones code
  task automatic test_chains();
    int         f;
    link_item_t link;
    done_item_t done;
    run_item_t  item;
    $display("test chains: merged ID against a record index of the same value");
    aw_stall = 10;
    w_stall  = 10;
    b_stall  = 10;
    lat_min  = 1;
    lat_max  = 20;
    run_gap  = 0;
    link_gap = 0;
    done_gap = 0;
    late_pct = 0;
    reset_all();
    f                   = f_count++;
    f_cam[f]            = 2;
    f_limg[f]           = 1'b1;
    f_width[f]          = 8;
    f_height[f]         = 2;
    f_stride[f]         = 64;
    f_base[f]           = IMAGE_REGION + FRAME_SPAN * f;
    f_remap[f]          = IMAGE_REGION + FRAME_SPAN * f + TABLE_OFFSET + 64;
    f_ids[f]            = 4;
    f_pid_count[f]      = 4;
    f_links[f]          = 1;
    f_links_shown[f]    = 0;
    f_poisoned[f]       = 1'b0;
    f_table_beats[f]    = 0;
    f_table_bursts[f]   = 0;
    f_holes[f]          = 0;
    f_committed[f]      = 1'b0;
    f_end_taken[f]      = 1'b0;
    f_published[f]      = 1'b0;
    f_released[f]       = 1'b0;
    f_expect_publish[f] = 1'b1;
    f_open[f]           = 0;
    f_image_bytes[f]    = 0;
    f_table_bytes[f]    = 0;
    // Row 0 holds IDs 0, 1 and 2 at columns 0, 3 and 6 and the speck, ID 3,
    // at column 7. Row 1 holds ID 0 over columns 0 to 6.
    f_image[f]          = new[16];
    for (int i = 0; i < f_image[f].size(); i++)
      f_image[f][i] = (i >= 8 && i < 15) ? 16'd0 : PID_NONE;
    f_image[f][0] = 0;
    f_image[f][3] = 1;
    f_image[f][6] = 2;
    f_image[f][7] = 3;
    f_table[f]    = new[BLOCK_ENTRIES];
    for (int i = 0; i < f_table[f].size(); i++) f_table[f][i] = PID_NONE;
    f_table[f][0] = 1;
    f_table[f][1] = 0;
    f_table[f][2] = 1;
    f_table[f][3] = PID_NONE;
    for (int x = 0; x < 8; x++) begin
      if (f_image[f][x] != PID_NONE) begin
        item.frame       = f;
        item.run         = '0;
        item.run.row     = '0;
        item.run.x_start = COL_W'(x);
        item.run.x_end   = COL_W'(x);
        item.run.pid     = f_image[f][x];
        run_q.push_back(item);
      end
    end
    item.run         = '0;
    item.run.row     = 1;
    item.run.x_start = 0;
    item.run.x_end   = 6;
    item.run.pid     = 0;
    run_q.push_back(item);
    item.run           = '0;
    item.run.frame_end = 1'b1;
    item.run.row       = 1;
    run_q.push_back(item);
    // ID 1 completes first, as record 0, before the merge of 2 into 0
    done.frame      = f;
    done.done       = '0;
    done.done.entry = '{slot: '0, pid: 16'd1, kind: REMAP_RECORD, value: 16'd0};
    done_q.push_back(done);
    done.done.entry = '{slot: '0, pid: 16'd3, kind: REMAP_RECORD, value: PID_NONE};
    done_q.push_back(done);
    link.frame = f;
    link.entry = '{slot: '0, pid: 16'd2, kind: REMAP_ID, value: 16'd0};
    link_q.push_back(link);
    done.done.entry = '{slot: '0, pid: 16'd0, kind: REMAP_RECORD, value: 16'd1};
    done_q.push_back(done);
    done.done           = '0;
    done.done.frame_end = 1'b1;
    done.done.pid_count = 4;
    done_q.push_back(done);
    commit(f);
    wait_idle();
    expect_all("chains", f);
  endtask

  // Knobs for frames whose end entries come behind the next frame's first row
  task automatic late_setup();
    aw_stall = 10;
    w_stall  = 10;
    b_stall  = 10;
    lat_min  = 1;
    lat_max  = 20;
    run_gap  = 0;
    link_gap = 0;
    done_gap = 0;
    late_pct = 100;
    watchdog = int'(cycle) + 200000;
    reset_all();
    late_count = 0;
  endtask

  task automatic late_frame(input int cam, input int width, input int height, input int ids,
                            input int density);
    int f;
    room_wait(2000);
    make_frame(cam, width, height, ids, 30, 20, density, 1'b1, f);
    commit(f);
  endtask

  task automatic late_check(input string name, input int first, input int expected);
    send_late_ends();
    wait_idle();
    expect_all(name, first);
    $display("%s: %0d end entries behind the next frame's first row", name, late_count);
    if (late_count != expected)
      fail($sformatf(
           "%s: %0d of %0d end entries came behind the next frame", name, late_count, expected));
    watchdog = 2000000;
  endtask

  // Runs of the next frame's first row come ahead of the end entry of a frame
  // that ends on the row before, so they must not be taken as its own
  task automatic test_late_end();
    int first;
    $display("test late_end: the next frame's first row ahead of a frame's end entry");
    late_setup();
    first = f_count;
    late_frame(0, 8, 1, 4, 100);
    late_frame(1, 32, 2, 6, 100);
    late_frame(3, 80, 1, 10, 100);
    late_frame(2, 24, 2, 8, 80);
    late_check("late_end", first, 3);
  endtask

  // A frame without runs is known only from its end entry, which comes behind
  // the next frame's first row
  task automatic test_empty_end();
    int first;
    $display("test empty_end: a frame without runs ended behind the next frame's first row");
    late_setup();
    first = f_count;
    late_frame(2, 8, 1, 0, 0);
    late_frame(3, 80, 1, 10, 100);
    late_frame(0, 8, 2, 0, 0);
    late_frame(1, 16, 3, 0, 0);
    late_frame(2, 24, 2, 8, 80);
    late_check("empty_end", first, 4);
  endtask

  // A row of 4,096 one-pixel runs at width 8,192, two runs offered per cycle
  task automatic test_rate();
    int  f;
    real rate;
    $display("test rate: 4,096 one-pixel runs in a row of 8,192");
    aw_stall = 0;
    w_stall  = 0;
    b_stall  = 0;
    lat_min  = 20;
    lat_max  = 20;
    run_gap  = 0;
    link_gap = 0;
    done_gap = 0;
    late_pct = 0;
    reset_all();
    make_frame(0, 8192, 1, 4096, 0, 0, 0, 1'b1, f);
    run_q.delete();
    for (int i = 0; i < 4096; i++) begin
      run_item_t item;
      item.frame       = f;
      item.run         = '0;
      item.run.row     = '0;
      item.run.x_start = COL_W'(2 * i);
      item.run.x_end   = COL_W'(2 * i);
      item.run.pid     = 16'(i);
      f_image[f][2*i]  = 16'(i);
      run_q.push_back(item);
    end
    begin
      run_item_t item;
      item.frame       = f;
      item.run         = '0;
      item.run.mark    = 1'b1;
      item.run.row_end = 1'b1;
      item.run.x_start = COL_W'(8191);
      item.run.x_end   = COL_W'(8191);
      run_q.push_back(item);
      item.run         = '0;
      item.run.frame_end = 1'b1;
      run_q.push_back(item);
    end
    first_run_cycle = -1;
    runs_taken      = 0;
    limg_beats      = 0;
    limg_first_beat = -1;
    commit(f);
    wait_idle();
    expect_all("rate", f);
    rate = real'(runs_taken - 2) / real'(last_run_cycle - first_run_cycle + 1);
    $display("rate: %0d runs taken in %0d cycles, %0.3f runs per cycle", runs_taken - 2,
             last_run_cycle - first_run_cycle + 1, rate);
    if (rate < 1.9) fail("writer below 1.9 runs per cycle on one-pixel runs");
  endtask

  // Completed roots of one frame of 4,096 IDs, offered two a cycle, with and
  // without links beside them. The IDs come in order, as the closes of a row
  // of one-pixel components, in random order, or grouped by bank, so that
  // every lane names the same write queue.
  typedef enum {
    ORDER_ID,
    ORDER_RANDOM,
    ORDER_BANK
  } order_e;

  function automatic int bank_key(input logic [15:0] pid);
    return int'(pid % BANKS) * 65536 + int'(pid);
  endfunction

  task automatic done_rate_case(input string name, input int link_pct, input order_e order,
                                input real floor);
    int         f;
    real        rate;
    longint     span;
    done_item_t last;
    aw_stall = 0;
    w_stall  = 0;
    b_stall  = 0;
    lat_min  = 20;
    lat_max  = 20;
    run_gap  = 0;
    link_gap = 0;
    done_gap = 0;
    late_pct = 0;
    watchdog = int'(cycle) + 200000;
    reset_all();
    make_frame(1, 64, 2, 4096, link_pct, 20, 50, 1'b1, f);
    last = done_q.pop_back();
    if (order == ORDER_ID) begin
      done_q.sort(x) with (x.done.entry.pid);
    end else if (order == ORDER_BANK) begin
      done_q.sort(x) with (bank_key(x.done.entry.pid));
      link_q.sort(x) with (bank_key(x.entry.pid));
    end
    done_q.push_back(last);
    first_done_cycle = -1;
    last_done_cycle  = -1;
    dones_taken      = 0;
    commit(f);
    wait_idle();
    expect_all(name, f);
    span = last_done_cycle - first_done_cycle + 1;
    rate = real'(dones_taken) / real'(span);
    $display("%s: %0d completed roots and %0d links taken in %0d cycles, %0.3f roots per cycle",
             name, dones_taken, f_links[f], span, rate);
    if (dones_taken != 4096 - f_links[f])
      fail($sformatf("%s: %0d of %0d completed roots taken", name, dones_taken, 4096 - f_links[f]));
    if (rate < floor) fail($sformatf("%s: below %0.2f completed roots per cycle", name, floor));
    watchdog = 2000000;
  endtask

  task automatic test_done_rate();
    $display("test done_rate: 4,096 completed roots of one frame, two offered per cycle");
    done_rate_case("done_rate in order", 0, ORDER_ID, 1.9);
    done_rate_case("done_rate in order with links", 50, ORDER_ID, 1.9);
    done_rate_case("done_rate random", 0, ORDER_RANDOM, 1.9);
    done_rate_case("done_rate random with links", 50, ORDER_RANDOM, 1.9);
    done_rate_case("done_rate one bank", 0, ORDER_BANK, 0.9);
    done_rate_case("done_rate one bank with links", 50, ORDER_BANK, 0.45);
  endtask

  // SLVERR on a label image burst halts the ring. Later bursts of the camera
  // are dropped, the other cameras go on, and a restart brings it back.
  task automatic test_halt();
    int f;
    int first;
    int after;
    $display("test halt: SLVERR on a label image burst");
    aw_stall = 20;
    w_stall  = 20;
    b_stall  = 20;
    lat_min  = 10;
    lat_max  = 40;
    run_gap  = 10;
    link_gap = 10;
    done_gap = 10;
    late_pct = 0;
    reset_all();
    first = f_count;
    make_frame(0, 100, 4, 40, 40, 10, 60, 1'b1, f);
    commit(f);
    make_frame(1, 120, 6, 50, 40, 10, 60, 1'b1, f);
    bad_frame           = f;
    f_expect_publish[f] = 1'b0;
    commit(f);
    for (int i = 0; i < 6; i++) begin
      make_frame(i % 2 == 0 ? 1 : 2 + i % 2, 64 + 8 * i, 3, 30, 40, 10, 60, 1'b1, f);
      if (f_cam[f] == 1) f_expect_publish[f] = 1'b0;
      commit(f);
    end
    wait_idle();
    if (!cam_stat[1].halted) fail("halt: ring 1 not halted");
    expect_all("halt", first);
    for (int g = first; g < f_count; g++) begin
      if (f_cam[g] == 1 && f_published[g])
        fail($sformatf("halt: frame %0d of ring 1 published", g));
    end
    bad_frame = -1;
    @(posedge clk);
    cam_cfg[1].restart <= 1'b1;
    @(posedge clk);
    cam_cfg[1].restart <= 1'b0;
    halt_seen[1] = -1;
    repeat (4) @(posedge clk);
    if (cam_stat[1].halted) fail("halt: restart did not clear HALTED");
    after = f_count;
    make_frame(1, 40, 3, 20, 40, 10, 60, 1'b1, f);
    commit(f);
    make_frame(1, 33, 2, 10, 40, 10, 60, 1'b1, f);
    commit(f);
    wait_idle();
    expect_all("halt restart", after);
  endtask

  // More IDs than a frame gives: the count saturates and the table stops at
  // 65,534 entries
  task automatic test_full();
    int f;
    $display("test full: 65,534 IDs with the count saturated");
    aw_stall = 10;
    w_stall  = 10;
    b_stall  = 10;
    lat_min  = 1;
    lat_max  = 30;
    run_gap  = 0;
    link_gap = 0;
    done_gap = 0;
    watchdog = int'(cycle) + 3000000;
    late_pct = 0;
    reset_all();
    make_frame(3, 24, 3, int'(PID_MAX_IDS), 50, 5, 80, 1'b1, f, 65536);
    commit(f);
    wait_idle();
    expect_all("full", f);
    $display("full: remap frame end to publication in %0d cycles for 65,534 IDs",
             f_publish_cycle[f] - f_end_cycle[f]);
  endtask

  // Poisoned frames. The test runs first after power-up, so that the holes
  // of the first frame on each buffer are entries never written.
`ifndef USK_ASAP7_MACROS
  int                            probe_row = 0;
  logic [BUFFERS-1:0][BANKS-1:0] probe_unknown;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_probe
    for (genvar q = 0; q < BANKS; q++) begin : g_bank
      assign probe_unknown[b][q] = $isunknown(
          dut.u_banks.g_buffer[b].g_bank[q].u_ram.g_array.mem[probe_row]
      );
    end
  end
`endif

  task automatic poisoned_frame(input int cam, input int ids, input int offset, input bit poisoned,
                                input int hole_pct, output int f);
    make_frame(cam, 24 + 8 * cam, 3, ids, 40, 10, 70, 1'b1, f, -1, poisoned, hole_pct);
    f_remap[f] = IMAGE_REGION + FRAME_SPAN * f + TABLE_OFFSET + offset;
    commit(f);
    f_buffer[f] = int'(dut.slot_buffer[f_slot[f]]);
  endtask

  task automatic expect_bursts(input int f, input int bursts);
    if (f_table_bursts[f] != bursts || f_table_beats[f] != f_table[f].size() / BANKS) begin
      fail($sformatf(
           "poisoned: frame %0d table in %0d bursts of %0d beats, expected %0d bursts of %0d beats",
           f,
           f_table_bursts[f],
           f_table_beats[f],
           bursts,
           f_table[f].size() / BANKS
           ));
    end
  endtask

  task automatic test_poisoned();
    int first;
    int a;
    int b;
    int c;
    int d;
    int e;
    $display("test poisoned: the whole table of a poisoned frame is written blank");
    aw_stall = 10;
    w_stall  = 10;
    b_stall  = 10;
    lat_min  = 1;
    lat_max  = 20;
    run_gap  = 0;
    link_gap = 0;
    done_gap = 0;
    late_pct = 0;
    reset_all();
    first = f_count;
    // A two-state simulator starts the buffers at known values, so the
    // unwritten entries are checked as unknown only in a four-state one
`ifndef USK_ASAP7_MACROS
`ifndef VERILATOR
    for (int row = 0; row < 40; row++) begin
      probe_row = row;
      @(negedge clk);
      if (probe_unknown != '1) begin
        fail($sformatf("poisoned: remap buffer row %0d written before the test", row));
        break;
      end
    end
`endif
`endif

    // 100 IDs from 192 bytes past a 256-byte boundary: 4 blocks, sent as
    // bursts of 4 and 12 beats
    poisoned_frame(1, 100, 192, 1'b1, 20, a);
    wait_idle();
    expect_bursts(a, 2);

    // The next frame on that buffer reads what the poisoned pass left at its
    // own holes. A poisoned frame on the other buffer, never written, runs
    // beside it.
    poisoned_frame(2, 90, 0, 1'b0, 10, b);
    poisoned_frame(3, 300, 192, 1'b1, 20, c);
    wait_idle();
    expect_bursts(b, 1);
    expect_bursts(c, 4);

    // Both buffers again, the second one with holes after the poisoned pass
    poisoned_frame(0, 50, 192, 1'b0, 0, d);
    poisoned_frame(1, 280, 128, 1'b0, 10, e);
    wait_idle();
    expect_bursts(d, 2);
    expect_bursts(e, 3);

    if (f_buffer[b] != f_buffer[a] || f_buffer[c] == f_buffer[a] ||
        f_buffer[e] != f_buffer[c]) begin
      fail($sformatf(
           "poisoned: frames took buffers %0d %0d %0d %0d %0d",
           f_buffer[a],
           f_buffer[b],
           f_buffer[c],
           f_buffer[d],
           f_buffer[e]
           ));
    end
    if (f_holes[a] == 0 || f_holes[b] == 0 || f_holes[c] == 0 || f_holes[e] == 0)
      fail("poisoned: a frame meant to have holes has none");
    expect_all("poisoned", first);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string name;
    int    frames;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "all";
    if (!$value$plusargs("frames=%d", frames)) frames = 120;
    verbose = $test$plusargs("verbose");
    // The poisoned test needs remap buffers never written, so it runs first,
    // and the others then draw as if it had not run
    if (name == "all" || name == "poisoned") begin
      string state;
      state = process::self().get_randstate();
      test_poisoned();
      process::self().set_randstate(state);
    end
    if (name == "all" || name == "chains") test_chains();
    if (name == "all" || name == "late_end") test_late_end();
    if (name == "all" || name == "empty_end") test_empty_end();
    if (name == "all" || name == "random") test_random(frames);
    if (name == "all" || name == "rate") test_rate();
    if (name == "all" || name == "done_rate") test_done_rate();
    if (name == "all" || name == "halt") test_halt();
    if (name == "full") test_full();
    if (errors == 0) $display("PASS usk_label_image_tb %s", name);
    else $display("FAIL usk_label_image_tb %s: %0d errors", name, errors);
    $finish;
  end

endmodule
