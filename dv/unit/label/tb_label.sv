// =============================================================================
// tb_label.sv : labeler and equivalence table unit testbench
// =============================================================================

module tb_label;
  import usk_pkg::*;

  // Counters that the image tasks and the monitors share
  int fg_pixels;
  int state_cycles [8];
  int idle_waiting;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int MAX_W = 8192;
  localparam int MAX_H = 64;

  int unsigned seed;
  int          run_gap_pct;
  int          featop_stall_pct;
  int          piece_pct;
  int          test_sel;
  int          errors;
  int          expect_overflow;
  int          dense;
  int          inject_mems;
  int          mid_reset;
  int          verbose;
  int          min_w;
  int          max_w;

  // ===========================================================================
  // Clock, reset and the design
  // ===========================================================================
  logic        clk;
  logic        rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  usk_run_if runs (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_featop_if featop (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_eqt_if eqt (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_inject_t inject;
  logic        ecc_corr;
  logic        ecc_uncorr;

  usk_labeler u_labeler (
      .clk   (clk),
      .rst_n (rst_n),
      .runs  (runs),
      .featop(featop),
      .eqt   (eqt),
      .err   (err),
      .slots (slots)
  );

  usk_equiv_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .eqt       (eqt),
      .free      (free),
      .inject    (inject),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr)
  );

  // Error injection like the register block: armed until the first ECC
  // event of the table, then cleared. Mode 1 flips one bit and mode 2 two
  // bits of one codeword. Mode 3 arms two double-bit injections back to
  // back, into the first and the second codeword of the table, so that
  // one read can take both and lose the entry.
  int       inject_mode;
  int       injections;
  int       corrected;
  int       uncorrected;
  int       inject_wait;
  int       inject_step;
  usk_mem_e inject_last;
  int       both_lost;

  localparam int INJECT_MEMS = 5;
  usk_mem_e inject_mem_list[INJECT_MEMS] = '{MEM_EQUIV, MEM_PARENT, MEM_LOG, MEM_FREE, MEM_MARK};
  int inject_width[INJECT_MEMS] = '{
      secded_code_w(LABEL_W + RANK_W),
      secded_code_w(LABEL_W + RANK_W),
      secded_code_w(2 * LABEL_W + RANK_W + 1),
      secded_code_w(LABEL_W - 3),
      secded_code_w(usk_label_pkg::RUN_IDX_W)
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      // An injection still armed at reset is discarded with it
      if (inject.arm) injections--;
      inject      <= '0;
      inject_wait <= 0;
      inject_step <= 0;
    end else begin
      if (ecc_corr) corrected++;
      if (ecc_uncorr) uncorrected++;
      if (u_table.pending_first && u_table.pending_second && (|u_table.read_live)) both_lost++;
      if (inject_mode == 3) begin
        // Both codewords of one read fail. The register arms one memory at a
        // time and a rewrite cancels the first choice, so both pending flags
        // are forced until a live read takes them.
        int pair_bit;
        pair_bit = $urandom_range(inject_width[0] - 1);
        inject_step <= inject_step + 1;
        case (inject_step)
          0:
          if ((frames_ended < frames_sent) && inject_wait > 40) begin
            inject.arm <= 1'b0;
            inject.mem <= MEM_EQUIV;
            inject.double_bit <= 1'b1;
            inject.bit_a <= 10'(pair_bit);
            inject.bit_b <= 10'((pair_bit + 1 + $urandom_range(
                inject_width[0] - 2
            )) % inject_width[0]);
          end else begin
            inject_step <= 0;
            inject_wait <= inject_wait + 1;
          end
          1: begin
            force u_table.pending_first = 1'b1;
            force u_table.pending_second = 1'b1;
            injections += 2;
          end
          2: begin
            if (|u_table.read_live) begin
              release u_table.pending_first;
              release u_table.pending_second;
            end else begin
              inject_step <= inject_step;
            end
          end
          default: begin
            if (!u_table.pending_first && !u_table.pending_second) begin
              inject_step <= 0;
              inject_wait <= 0;
            end else begin
              inject_step <= inject_step;
            end
          end
        endcase
      end else if (inject.arm && (ecc_corr || ecc_uncorr)) begin
        inject.arm <= 1'b0;
      end else if (!inject.arm && inject_mode != 0 && (frames_ended < frames_sent)) begin
        inject_wait <= inject_wait + 1;
        if (inject_wait > 40) begin
          int pick, bit_a, bit_b;
          pick  = $urandom_range(inject_mems - 1);
          bit_a = $urandom_range(inject_width[pick] - 1);
          bit_b = (bit_a + 1 + $urandom_range(inject_width[pick] - 2)) % inject_width[pick];
          inject_wait       <= 0;
          inject.arm        <= 1'b1;
          inject.mem        <= inject_mem_list[pick];
          inject.double_bit <= (inject_mode == 2);
          inject.bit_a      <= 10'(bit_a);
          inject.bit_b      <= 10'(bit_b);
          inject_last       <= inject_mem_list[pick];
          injections++;
          if (verbose) $display("%0t inject mem %0d bits %0d %0d", $time, pick, bit_a, bit_b);
        end
      end
    end
  end

  initial begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slots.info[slot]         = '0;
      slots.info[slot].busy    = 1'b1;
      slots.info[slot].tag.cam = CAM_W'(slot);
      slots.info[slot].tag.seq = SEQ_W'(slot + 100);
    end
    slots.release_valid = 1'b0;
    slots.release_slot  = '0;
  end

  // ===========================================================================
  // Images and expected components
  // ===========================================================================
  typedef struct {
    int area;
    int x_min;
    int x_max;
    int y_min;
    int y_max;
    int tally;
  } comp_t;

  bit img    [MAX_H][MAX_W];
  int comp_id[MAX_H][MAX_W];
  localparam int MAX_FRAMES = 64;
  comp_t expected     [MAX_FRAMES] [$];
  int    frame_slot   [MAX_FRAMES];
  int    frames_ended;
  int    frames_sent;
  int    total_rows;

  function automatic bit pix(int y, int x, int w, int h);
    if (x < 0 || y < 0 || x >= w || y >= h) return 1'b0;
    return img[y][x];
  endfunction

  // Flood fill with 8-connectivity, iterative over a stack
  task automatic flood(int w, int h, int frame);
    int    stack_y[$];
    int    stack_x[$];
    int    count;
    comp_t comp;
    count = 0;
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) comp_id[y][x] = -1;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        if (img[y][x] && comp_id[y][x] < 0) begin
          comp          = '{0, x, x, y, y, 0};
          comp_id[y][x] = count;
          stack_y.push_back(y);
          stack_x.push_back(x);
          while (stack_y.size() > 0) begin
            int cy, cx;
            cy = stack_y.pop_back();
            cx = stack_x.pop_back();
            comp.area++;
            if (cx < comp.x_min) comp.x_min = cx;
            if (cx > comp.x_max) comp.x_max = cx;
            if (cy < comp.y_min) comp.y_min = cy;
            if (cy > comp.y_max) comp.y_max = cy;
            for (int dy = -1; dy <= 1; dy++) begin
              for (int dx = -1; dx <= 1; dx++) begin
                int ny, nx;
                ny = cy + dy;
                nx = cx + dx;
                if (pix(ny, nx, w, h) && comp_id[ny][nx] < 0) begin
                  comp_id[ny][nx] = count;
                  stack_y.push_back(ny);
                  stack_x.push_back(nx);
                end
              end
            end
          end
          expected[frame].push_back(comp);
          count++;
        end
      end
    end

    // Windows whose foreground lies only in their upper row
    for (int y = 0; y < h; y++) begin
      for (int x = -1; x < w; x++) begin
        if (!pix(y + 1, x, w, h) && !pix(y + 1, x + 1, w, h)) begin
          if (pix(y, x, w, h)) expected[frame][comp_id[y][x]].tally++;
          else if (pix(y, x + 1, w, h)) expected[frame][comp_id[y][x+1]].tally++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Run stream generation
  // ===========================================================================
  usk_runbeat_t stream[$];

  typedef struct {
    int a;
    int b;
    bit head;
    bit open;
    int q1;
  } piece_t;

  task automatic row_runs(int y, int w, output int starts[$], output int ends[$]);
    starts.delete();
    ends.delete();
    for (int x = 0; x < w; x++) begin
      if (img[y][x] && (x == 0 || !img[y][x-1])) starts.push_back(x);
      if (img[y][x] && (x == w - 1 || !img[y][x+1])) ends.push_back(x);
    end
  endtask

  task automatic gen_row(int y, int w, int h, int slot, bit flush);
    int           starts    [$];
    int           ends      [$];
    int           up_starts [$];
    int           up_ends   [$];
    int           tallies   [$];
    piece_t       pieces    [$];
    int           tally_pos;
    int           piece_pos;
    int           scan;
    usk_runbeat_t beat;
    bit           last_row;
    bit           first_row;

    first_row = (y == 0) && !flush;
    last_row  = (y == h - 1) && !flush;
    if (!flush) row_runs(y, w, starts, ends);
    if (!flush && y > 0) begin
      row_runs(y - 1, w, up_starts, up_ends);
      for (int i = 0; i < up_starts.size(); i++) begin
        int count;
        count = 0;
        for (int x = up_starts[i] - 1; x <= up_ends[i]; x++) begin
          if (!pix(y, x, w, h) && !pix(y, x + 1, w, h)) count++;
        end
        tallies.push_back(count);
      end
    end

    // Split long runs into pieces
    for (int i = 0; i < starts.size(); i++) begin
      int a;
      a = starts[i];
      while (1) begin
        piece_t p;
        int     cut;
        p.a    = a;
        p.head = (a == starts[i]);
        if ((ends[i] - a >= 2) && ($urandom_range(99) < piece_pct)) begin
          cut    = $urandom_range(ends[i] - 1, a);
          p.b    = cut;
          p.open = 1'b1;
        end else begin
          p.b    = ends[i];
          p.open = 1'b0;
        end
        p.q1 = 0;
        if (last_row) p.q1 = (p.b - p.a + 1) + (p.head ? 1 : 0);
        pieces.push_back(p);
        if (!p.open) break;
        a = p.b + 1;
      end
    end

    // Pack pieces and tallies into transfers
    piece_pos = 0;
    tally_pos = 0;
    scan      = 0;
    while (1) begin
      int lanes;
      int safe;
      beat           = '0;
      beat.row       = ROW_W'(flush ? 0 : y);
      beat.slot      = SLOT_W'(slot);
      beat.first_row = first_row;
      beat.last_row  = last_row;
      beat.flush     = flush;
      lanes          = $urandom_range(2, (piece_pos < pieces.size()) ? 1 : 0);
      if ($urandom_range(99) < 10) lanes = 0;
      for (int lane = 0; lane < lanes && piece_pos < pieces.size(); lane++) begin
        piece_t p;
        p                      = pieces[piece_pos];
        beat.run[lane].valid   = 1'b1;
        beat.run[lane].head    = p.head;
        beat.run[lane].open    = p.open;
        beat.run[lane].x_start = COL_W'(p.a);
        beat.run[lane].x_end   = COL_W'(p.b);
        beat.run[lane].q1      = RUN_QUAD_W'(p.q1);
        piece_pos++;
      end
      if (beat.run[0].valid == 0 && beat.run[1].valid) begin
        beat.run[0] = beat.run[1];
        beat.run[1] = '0;
      end
      safe = (piece_pos < pieces.size()) ? pieces[piece_pos].a - 1 : w - 1;
      if (safe > scan) scan = $urandom_range(safe, scan);
      if (dense || $urandom_range(99) < 60) scan = (safe > scan) ? safe : scan;
      beat.scan_col = COL_W'(scan);

      // Tallies follow the scan, sometimes late, and all go once the scan
      // reaches the row end
      for (int lane = 0; lane < 2 && tally_pos < tallies.size(); lane++) begin
        if ((up_ends[tally_pos] + 1 <= scan && $urandom_range(
                99
            ) < 70) || (piece_pos >= pieces.size() && scan >= w - 1)) begin
          beat.tally[lane].valid = 1'b1;
          beat.tally[lane].q1    = RUN_QUAD_W'(tallies[tally_pos]);
          tally_pos++;
        end
      end
      if (piece_pos >= pieces.size() && tally_pos >= tallies.size() && scan >= w - 1) begin
        beat.row_end = 1'b1;
      end
      stream.push_back(beat);
      if (beat.row_end) break;
    end
    total_rows++;
  endtask

  task automatic gen_frame(int w, int h, int slot, bit flush_after);
    frame_slot[frames_sent] = slot;
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) fg_pixels += img[y][x];
    flood(w, h, frames_sent);
    for (int y = 0; y < h; y++) gen_row(y, w, h, slot, 1'b0);
    if (flush_after) gen_row(0, w, h, slot, 1'b1);
    frames_sent++;
  endtask

  // ===========================================================================
  // Patterns
  // ===========================================================================
  task automatic clear(int w, int h);
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) img[y][x] = 1'b0;
  endtask

  task automatic random_image(int w, int h, int density);
    clear(w, h);
    for (int y = 0; y < h; y++)
      for (int x = 0; x < w; x++) img[y][x] = ($urandom_range(99) < density);
  endtask

  // U shape with arms merging many rows down, small blobs inside
  task automatic u_shape(int w, int h);
    clear(w, h);
    for (int y = 0; y < h; y++) begin
      img[y][1]   = 1'b1;
      img[y][w-2] = 1'b1;
    end
    for (int x = 1; x < w - 1; x++) img[h-1][x] = 1'b1;
    for (int y = 2; y < h - 3; y += 3) for (int x = 4; x < w - 4; x += 4) img[y][x] = 1'b1;
  endtask

  // Rows meeting lower-ranked labels on both sides
  task automatic both_sides(int w, int h);
    clear(w, h);
    for (int x = 0; x < w; x++) img[0][x] = (x % 6 == 0);
    for (int y = 1; y < h; y++) for (int x = 0; x < w; x++) img[y][x] = (x % 6 == 0) || (y == 5);
    for (int x = 2; x < w - 2; x++) img[h-1][x] = 1'b1;
  endtask

  task automatic diagonals(int w, int h);
    clear(w, h);
    for (int y = 0; y < h; y++) begin
      if (y < w) img[y][y] = 1'b1;
      if (w - 1 - y >= 0) img[y][w-1-y] = 1'b1;
      if ((y + 5) < w) img[y][y+5] = 1'b1;
    end
  endtask

  task automatic rings(int w, int h);
    clear(w, h);
    for (int r = 0; r < 4; r++) begin
      for (int x = 2 * r; x < w - 2 * r; x++) begin
        img[2*r][x]     = 1'b1;
        img[h-1-2*r][x] = 1'b1;
      end
      for (int y = 2 * r; y < h - 2 * r; y++) begin
        img[y][2*r]     = 1'b1;
        img[y][w-1-2*r] = 1'b1;
      end
    end
    img[h/2][w/2] = 1'b1;
  endtask

  task automatic inverted_t(int w, int h);
    clear(w, h);
    for (int y = 0; y < h - 2; y++) img[y][w/2] = 1'b1;
    for (int x = 1; x < w - 1; x++) img[h-2][x] = 1'b1;
    img[0][3] = 1'b1;
  endtask

  // An arch enclosing later blobs, a run chaining them under the left arm and
  // a run under the right arm that also meets an unrelated bar
  task automatic arch_chain(int w, int h);
    clear(w, h);
    for (int x = 0; x <= 25; x++) img[0][x] = 1'b1;
    for (int y = 1; y <= 5; y++) begin
      img[y][0]  = 1'b1;
      img[y][25] = 1'b1;
    end
    for (int y = 3; y <= 5; y++) begin
      img[y][5]  = 1'b1;
      img[y][10] = 1'b1;
      img[y][15] = 1'b1;
      img[y][19] = 1'b1;
      img[y][22] = 1'b1;
    end
    for (int y = 4; y <= 6; y++) img[y][28] = 1'b1;
    for (int x = 0; x <= 16; x++) img[6][x] = 1'b1;
    for (int x = 24; x <= 28; x++) img[6][x] = 1'b1;
    img[7][2]  = 1'b1;
    img[7][26] = 1'b1;
  endtask

  task automatic staircase(int w, int h);
    clear(w, h);
    // Teeth starting on successive rows, joined by a bar at the bottom
    for (int x = 0; x < w; x += 2) begin
      for (int y = (x / 2) % (h - 2); y < h - 1; y++) img[y][x] = 1'b1;
    end
    for (int x = 0; x < w; x++) img[h-1][x] = 1'b1;
  endtask

  task automatic comb(int w, int h);
    clear(w, h);
    for (int y = 0; y < h - 1; y++) for (int x = 0; x < w; x += 2) img[y][x] = 1'b1;
    for (int x = 0; x < w; x++) img[h-1][x] = 1'b1;
  endtask

  // Teeth under a bar that meets an older column last, so the flatten reads
  // the roots of the teeth's target from the root array
  task automatic late_root(int w, int h);
    clear(w, h);
    for (int y = 0; y < h; y++) img[y][w-1] = 1'b1;
    for (int y = 1; y < h - 1; y++) for (int x = 0; x < w - 2; x += 2) img[y][x] = 1'b1;
    for (int x = 0; x < w; x++) img[h-1][x] = 1'b1;
  endtask

  task automatic checkerboard(int w, int h);
    clear(w, h);
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) img[y][x] = ((x + y) % 2 == 0);
  endtask

  // Two-sided comb: teeth, a full row, teeth
  task automatic two_sided_comb(int w, int h);
    clear(w, h);
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x += 2) img[y][x] = 1'b1;
    for (int x = 0; x < w; x++) img[h/2][x] = 1'b1;
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      runs.valid <= 1'b0;
    end else if (!runs.valid || runs.ready) begin
      if (runs.valid) void'(stream.pop_front());
      if (stream.size() > 0 && $urandom_range(99) >= run_gap_pct) begin
        runs.valid <= 1'b1;
        runs.data  <= stream[0];
      end else begin
        runs.valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    featop.ready <= ($urandom_range(99) >= featop_stall_pct);
  end

  // ===========================================================================
  // Feature store model
  // ===========================================================================
  typedef struct {
    bit live;
    int area;
    int x_min;
    int x_max;
    int y_min;
    int y_max;
    int tally;
  } rec_t;

  rec_t record         [LABELS];
  int   free_queue     [     $];
  int   closes;
  int   merges;
  int   unlabeled_seen;
  int   closed_area;
  int   err_exhausted;
  int   err_other;
  int   lost_records;

  // Every uncorrectable error is logged with the memory that was injected
  always @(posedge clk) begin
    if (rst_n && err.valid) begin
      if (err.err.code == ERR_EXHAUSTED) begin
        err_exhausted++;
      end else begin
        err_other++;
        if (err.err.code != ERR_ECC_DOUBLE) begin
          fail($sformatf("error code %0d logged", err.err.code));
        end else if (inject_mode == 2 && err.err.detail != 16'(inject_last)) begin
          fail($sformatf("ECC_DOUBLE detail %0d, memory %0d injected", err.err.detail, inject_last
               ));
        end else if (inject_mode == 3 && err.err.detail > 16'(MEM_PARENT)) begin
          fail($sformatf("ECC_DOUBLE detail %0d, memories 0 and 1 injected", err.err.detail));
        end
      end
    end
  end

  initial for (int l = 0; l < LABELS; l++) record[l].live = 0;

  function automatic void fail(string what);
    $error("%s", what);
    errors++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && featop.valid && featop.ready) begin
      usk_featop_t op;
      op = featop.data;
      for (int lane = 0; lane < FEAT_ADD_LANES; lane++) begin
        if (op.add_valid[lane]) begin
          int l;
          l = op.add[lane].label;
          if (l == 0) fail("add to label 0");
          if (op.add[lane].fresh) begin
            if (record[l].live) fail($sformatf("fresh add to live label %0d", l));
            record[l] = '{1, 0, 9999, -1, 9999, -1, 0};
          end else if (!record[l].live) begin
            fail($sformatf("add to dead label %0d", l));
          end
          record[l].area += op.add[lane].area;
          record[l].tally += op.add[lane].q1;
          if (op.add[lane].area != 0) begin
            if (int'(op.add[lane].x_start) < record[l].x_min)
              record[l].x_min = int'(op.add[lane].x_start);
            if (int'(op.add[lane].x_end) > record[l].x_max)
              record[l].x_max = int'(op.add[lane].x_end);
            if (int'(op.add[lane].row) < record[l].y_min) record[l].y_min = int'(op.add[lane].row);
            if (int'(op.add[lane].row) > record[l].y_max) record[l].y_max = int'(op.add[lane].row);
          end
        end
      end
      for (int lane = 0; lane < FEAT_MERGE_LANES; lane++) begin
        if (op.merge_valid[lane]) begin
          int w, l;
          w = op.merge[lane].winner;
          l = op.merge[lane].loser;
          merges++;
          if (!record[w].live || !record[l].live || w == l) begin
            fail($sformatf("merge %0d <- %0d of dead labels", w, l));
          end
          record[w].area += record[l].area;
          record[w].tally += record[l].tally;
          if (record[l].x_min < record[w].x_min) record[w].x_min = record[l].x_min;
          if (record[l].x_max > record[w].x_max) record[w].x_max = record[l].x_max;
          if (record[l].y_min < record[w].y_min) record[w].y_min = record[l].y_min;
          if (record[l].y_max > record[w].y_max) record[w].y_max = record[l].y_max;
          record[l].live = 0;
        end
      end
      for (int lane = 0; lane < FEAT_CLOSE_LANES; lane++) begin
        if (op.close_valid[lane]) begin
          int l, slot, found, frame;
          l     = op.close[lane].label;
          slot  = op.close[lane].slot;
          frame = frames_ended;
          while (frame < frames_sent && frame_slot[frame] != slot) frame++;
          closes++;
          if (!record[l].live) fail($sformatf("close of dead label %0d", l));
          record[l].tally += op.close[lane].q1;
          found = -1;
          foreach (expected[frame][i]) begin
            if (found < 0 && expected[frame][i].area == record[l].area &&
                expected[frame][i].x_min == record[l].x_min &&
                expected[frame][i].x_max == record[l].x_max &&
                expected[frame][i].y_min == record[l].y_min &&
                expected[frame][i].y_max == record[l].y_max &&
                expected[frame][i].tally == record[l].tally)
              found = i;
          end
          if (found < 0 && !expect_overflow) begin
            fail($sformatf(
                 "close of label %0d slot %0d: area %0d x %0d..%0d y %0d..%0d tally %0d matches no component",
                 l,
                 slot,
                 record[l].area,
                 record[l].x_min,
                 record[l].x_max,
                 record[l].y_min,
                 record[l].y_max,
                 record[l].tally
                 ));
          end else if (found >= 0) begin
            expected[frame].delete(found);
          end
          record[l].live = 0;
          closed_area += record[l].area;
          free_queue.push_back(l);
        end
      end
      if (op.frame_end_valid) begin
        int slot, frame;
        slot  = op.frame_end.slot;
        frame = frames_ended;
        frames_ended++;
        if (frame_slot[frame] != slot) fail("frame end out of order");
        $display("frame %0d ended at %0t, rows swept %0d, input stall cycles %0d", frame, $time,
                 u_labeler.rows_swept, u_labeler.stall_cycles);
        $display(
            "  cycles idle %0d sweep %0d retire %0d end %0d flat %0d wait %0d starved %0d blocked %0d",
            state_cycles[0], state_cycles[1], state_cycles[2], state_cycles[3], state_cycles[4],
            state_cycles[5], state_cycles[6], state_cycles[7]);
        unlabeled_seen += op.frame_end.unlabeled;
        if (!expect_overflow && expected[frame].size() != 0) begin
          fail($sformatf(
               "frame %0d end with %0d components not closed", frame, expected[frame].size()));
          foreach (expected[frame][i]) begin
            $display("  missing area %0d box x %0d..%0d y %0d..%0d tally %0d",
                     expected[frame][i].area, expected[frame][i].x_min, expected[frame][i].x_max,
                     expected[frame][i].y_min, expected[frame][i].y_max, expected[frame][i].tally);
          end
        end
        if (!expect_overflow && (op.frame_end.overflowed || op.frame_end.unlabeled != 0)) begin
          fail("frame end reports overflow");
        end
        if (expect_overflow) expected[frame].delete();
      end
    end
  end

  // Cycles spent in each sweep state

  always @(posedge clk) begin
    if (rst_n) begin
      state_cycles[u_labeler.u_sweep.state]++;
      if (u_labeler.u_sweep.state == 1) begin
        if (!u_labeler.u_sweep.event_valid[0]) state_cycles[6]++;
        else if (u_labeler.u_sweep.event_take == 0 && u_labeler.u_sweep.pass_count == 0)
          state_cycles[7]++;
      end
    end
  end

  int replays;
  always @(posedge clk) if (rst_n && u_labeler.u_upper.replay) replays++;
  int row_sweep_start;
  int row_cycle;
  int row_pieces;
  int row_passes;
  always @(posedge clk) begin
    row_cycle++;
    if (rst_n) row_pieces += $countones(u_labeler.u_sweep.lane_done);
    if (rst_n) row_passes += int'(u_labeler.u_sweep.pass_count);
    if (rst_n && u_labeler.u_sweep.row_begin) row_sweep_start = row_cycle;
    if (rst_n && u_labeler.u_sweep.row_finish && test_sel == 3) begin
      $display("row %0d: cycles %0d pieces %0d passes %0d", u_labeler.u_sweep.cur_row,
               row_cycle - row_sweep_start, row_pieces, row_passes);
      row_pieces = 0;
      row_passes = 0;
    end
  end

  // The merge log takes no merge between a reset and the first log swap,
  // because the first row swept after a reset has no upper runs
  logic logs_swapped;

  always @(posedge clk) begin
    if (!rst_n) logs_swapped <= 1'b0;
    else if (u_table.u_flatten.swap) logs_swapped <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && !logs_swapped && (u_table.u_flatten.append_valid != '0)) begin
      fail("merge logged before the first log swap after reset");
    end
  end

  // Filter model: return closed labels after a random delay, in any lanes.
  // With +free_burst the labels are held back until 64 wait or the frames
  // are over, and then every lane carries one each clock, so the free lists
  // see long runs of two roots a clock.
  localparam int FREE_BURST = 64;

  bit     free_burst;
  bit     free_flowing;
  longint free_roots;
  longint free_pairs;
  longint free_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      free.valid   <= '0;
      free_flowing <= 1'b0;
    end else if (free.valid == '0 || free.ready) begin
      logic [DONE_LANES-1:0] lanes;
      lanes = DONE_LANES'($urandom_range(2 ** DONE_LANES - 1));
      if (free_burst) begin
        if (free_queue.size() >= FREE_BURST || frames_ended == frames_sent) free_flowing <= 1'b1;
        else if (free_queue.size() < DONE_LANES) free_flowing <= 1'b0;
        lanes = free_flowing ? '1 : '0;
      end
      free.valid <= '0;
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (lanes[lane] && free_queue.size() > 0 && (free_burst || $urandom_range(3) == 0)) begin
          free.valid[lane] <= 1'b1;
          free.label[lane] <= LABEL_W'(free_queue.pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Label count
  // ===========================================================================
  // Labels the free lists hold: never handed out, stored in a list, read and
  // not yet buffered, in the allocation buffer, or waiting to be written back
  localparam int LISTS = 8;

  int list_dropped;

  function automatic int free_labels();
    int count;
    count = u_table.u_free.buf_count + u_table.u_free.rel_count +
        $countones(u_table.u_free.fetch_valid) + $countones(u_table.u_free.check_valid) +
        $countones(u_table.u_free.returned_valid);
    for (int list = 0; list < LISTS; list++) begin
      count += LABELS / LISTS - int'(u_table.u_free.virgin_next[list]) +
          int'(u_table.u_free.stored[list]);
    end
    return count;
  endfunction

  // A list word read with a double-bit error drops its label
  always @(posedge clk) begin
    if (!rst_n) list_dropped <= 0;
    else list_dropped <= list_dropped + int'(u_table.u_free.list_uncorr);
  end

  always @(posedge clk) begin
    if (rst_n && free.valid != '0) begin
      if (free.ready) begin
        free_roots += $countones(free.valid);
        if (free.valid == '1) free_pairs++;
      end else begin
        free_held++;
      end
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic build_tests();
    int w, h, slot;
    slot = 0;
    case (test_sel)
      1: begin
        // Random images of varying size and density, back to back
        for (int f = 0; f < 40; f++) begin
          w = $urandom_range(max_w, min_w);
          h = $urandom_range(24, 1);
          random_image(w, h, $urandom_range(70, 20));
          gen_frame(w, h, slot, $urandom_range(1) || f == 39);
          slot = (slot + 1) % SLOTS;
        end
      end
      2: begin
        // Exhaustion with a small label space
        for (int f = 0; f < 6; f++) begin
          random_image(160, 20, 45);
          if (f % 2 == 0) two_sided_comb(160, 20);
          gen_frame(160, 20, slot, 1'b1);
          slot = (slot + 1) % SLOTS;
        end
      end
      3: begin
        // Throughput patterns at full width
        comb(MAX_W, 8);
        gen_frame(MAX_W, 8, 0, 1'b0);
        checkerboard(MAX_W, 8);
        gen_frame(MAX_W, 8, 1, 1'b0);
        staircase(MAX_W, 64);
        gen_frame(MAX_W, 64, 2, 1'b0);
        two_sided_comb(MAX_W, 8);
        gen_frame(MAX_W, 8, 3, 1'b0);
        late_root(MAX_W, 6);
        gen_frame(MAX_W, 6, 0, 1'b1);
      end
      default: begin
        arch_chain(32, 9);
        gen_frame(32, 9, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        u_shape(40, 20);
        gen_frame(40, 20, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        both_sides(37, 12);
        gen_frame(37, 12, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        diagonals(30, 30);
        gen_frame(30, 30, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        rings(33, 21);
        gen_frame(33, 21, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        // U shapes around recycled low labels: small blobs first, then a U
        random_image(40, 4, 30);
        gen_frame(40, 4, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        u_shape(40, 16);
        gen_frame(40, 16, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        inverted_t(31, 9);
        gen_frame(31, 9, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        staircase(64, 34);
        gen_frame(64, 34, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        comb(64, 10);
        gen_frame(64, 10, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        checkerboard(50, 12);
        gen_frame(50, 12, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        two_sided_comb(64, 9);
        gen_frame(64, 9, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        late_root(64, 6);
        gen_frame(64, 6, slot, 1'b1);
        slot = (slot + 1) % SLOTS;
        // Wide frame, then a narrow one
        random_image(160, 6, 40);
        img[5][80] = 1'b1;
        gen_frame(160, 6, slot, 1'b0);
        slot = (slot + 1) % SLOTS;
        random_image(8, 5, 50);
        gen_frame(8, 5, slot, 1'b1);
      end
    endcase
  endtask

  initial begin
    int cycles;
    int live_labels;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = $urandom;
    if (!$value$plusargs("test=%d", test_sel)) test_sel = 0;
    if (!$value$plusargs("gap=%d", run_gap_pct)) run_gap_pct = 20;
    if (!$value$plusargs("stall=%d", featop_stall_pct)) featop_stall_pct = 20;
    if (!$value$plusargs("piece=%d", piece_pct)) piece_pct = 30;
    if (!$value$plusargs("dense=%d", dense)) dense = 0;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    if (!$value$plusargs("minw=%d", min_w)) min_w = 4;
    if (!$value$plusargs("maxw=%d", max_w)) max_w = 160;
    if (!$value$plusargs("inject=%d", inject_mode)) inject_mode = 0;
    if (!$value$plusargs("mems=%d", inject_mems)) inject_mems = 2;
    free_burst      = $test$plusargs("free_burst");
    expect_overflow = (test_sel == 2) || (inject_mode == 3);
    errors          = 0;
    rst_n           = 1'b0;
    build_tests();
    repeat (5) @(posedge clk);
    rst_n  = 1'b1;
    cycles = 0;

    // Reset in mid-traffic, then the same frames again from a clean start
    if ($value$plusargs("midreset=%d", mid_reset) && mid_reset > 0) begin
      repeat (mid_reset) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      stream.delete();
      free_queue.delete();
      for (int frame = 0; frame < MAX_FRAMES; frame++) expected[frame].delete();
      for (int l = 0; l < LABELS; l++) record[l].live = 0;
      frames_sent    = 0;
      frames_ended   = 0;
      closed_area    = 0;
      fg_pixels      = 0;
      unlabeled_seen = 0;
      build_tests();
      rst_n <= 1'b1;
      $display("reset after %0d cycles, frames rebuilt", mid_reset);
    end

    while ((frames_ended < frames_sent) && cycles < 4000000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (50) @(posedge clk);
    if (frames_ended != frames_sent)
      fail($sformatf("only %0d of %0d frames ended", frames_ended, frames_sent));
    // Wait for the filter model and the table's queues to return every label
    while ((free_queue.size() != 0 || free.valid != '0 ||
            u_table.u_free.returned_valid != '0 || u_table.u_free.rel_count != '0) &&
           cycles < 4000000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (10) @(posedge clk);
    live_labels = 0;
    for (int l = 0; l < LABELS; l++) live_labels += int'(record[l].live);
    $display("labels free %0d, live %0d, dropped from the lists %0d", free_labels(), live_labels,
             list_dropped);
    // Every label but label 0 is free, still names an open record, or was
    // dropped from a list
    if (free_labels() + live_labels + list_dropped != LABELS - 1) begin
      fail($sformatf(
           "%0d labels free, %0d live and %0d dropped after the last frame, %0d expected",
           free_labels(),
           live_labels,
           list_dropped,
           LABELS - 1
           ));
    end
    // An entry lost in both codewords drops the run or merge it hits, so its
    // record can stay open. Those losses are counted, not failed.
    for (int l = 0; l < LABELS; l++) begin
      if (record[l].live && inject_mode == 3) lost_records++;
      else if (record[l].live) fail($sformatf("label %0d still live after the last frame", l));
    end
    if (inject_mode == 3) begin
      $display("entries lost in both codewords %0d, records left open %0d, area lost %0d",
               both_lost, lost_records, fg_pixels - closed_area - unlabeled_seen);
      if (both_lost == 0) fail("no read took both injections");
    end else if (closed_area + unlabeled_seen != fg_pixels) begin
      fail($sformatf(
           "closed area %0d plus unlabeled %0d differs from %0d foreground pixels",
           closed_area,
           unlabeled_seen,
           fg_pixels
           ));
    end
    if (test_sel == 2 && (unlabeled_seen == 0 || err_exhausted == 0)) begin
      fail("exhaustion was not reached");
    end
    if (inject_mode == 0 && err_other != 0) fail("unexpected error events");
    if (inject_mode == 1 && (corrected != injections - (inject.arm ? 1 : 0) || uncorrected != 0)) begin
      fail($sformatf(
           "%0d single-bit injections, %0d corrected, %0d uncorrected",
           injections,
           corrected,
           uncorrected
           ));
    end
    if (inject_mode == 2 && (uncorrected != injections - (inject.arm ? 1 : 0) ||
                             err_other != uncorrected)) begin
      fail($sformatf(
           "%0d double-bit injections, %0d detected, %0d logged", injections, uncorrected, err_other
           ));
    end
    $display("roots returned %0d, %0d of them in pairs, cycles held %0d", free_roots,
             2 * free_pairs, free_held);
    // Pairs of roots may be held only now and then, when their lists collide
    if (free_burst && (free_pairs == 0 || free_held * 50 > free_pairs)) begin
      fail($sformatf("free lists held %0d of %0d root pairs", free_held, free_pairs));
    end
    $display("root lookup replays %0d, input stall cycles per row %0d", replays,
             u_labeler.stall_cycles / ((u_labeler.rows_swept == 0) ? 1 : u_labeler.rows_swept));
    if (inject_mode != 0) begin
      $display("injections %0d corrected %0d uncorrected %0d", injections, corrected, uncorrected);
    end
    $display(
        "test %0d seed %0d: frames %0d rows %0d closes %0d merges %0d unlabeled %0d exhausted %0d stalls %0d cycles %0d errors %0d",
        test_sel, seed, frames_ended, total_rows, closes, merges, unlabeled_seen, err_exhausted,
        u_labeler.stall_cycles, cycles, errors);
    if (errors != 0) $error("FAILED");
    else $display("PASSED");
    $finish;
  end

endmodule
