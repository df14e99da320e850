// =============================================================================
// usk_histogram_tb.sv : histogram and record insertion testbench
// =============================================================================

`timescale 1ns / 1ps

module usk_histogram_tb;
  import usk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned MAX_COLS = 48;
  localparam int unsigned MAX_ROWS = 7;
  localparam int unsigned RESET_CYCLES = 4;
  localparam longint unsigned WATCHDOG = 20000;

  int unsigned frames_total = 60;
  int unsigned reset_frame = 23;
  int unsigned hold_frame = 41;

  // With +first_commit, the first frame after every reset is committed in
  // the first cycle after that reset
  bit          first_commit = 1'b0;

  typedef int unsigned hist_t[HIST_BINS];

  // One frame as the cameras send it and as the records must show it
  typedef struct {
    int unsigned cam;
    int unsigned width;
    int unsigned height;
    int unsigned cut_row;
    int unsigned cut_col;
    bit          cut;
    int unsigned flush_rows;
    int unsigned components;
    int unsigned slot;
    int unsigned seq;
    bit          at_reset;
    hist_t       expected;
  } frame_t;

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_done_if done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_limg_if limg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if completion_err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                        pixel_valid;
  logic                        pixel_ready;
  usk_beat_t                   pixel;
  logic                        commit_valid;
  logic           [SLOT_W-1:0] commit_slot;
  logic                        buffer_free;
  logic                        hist_valid;
  logic                        hist_ready;
  usk_rec_entry_t              hist_entry;

  usk_histogram u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pixel_valid  (pixel_valid),
      .pixel_ready  (pixel_ready),
      .pixel        (pixel),
      .commit_valid (commit_valid),
      .commit_slot  (commit_slot),
      .buffer_free  (buffer_free),
      .slots        (slots.user),
      .release_valid(slots.release_valid),
      .release_slot (slots.release_slot),
      .rec_valid    (hist_valid),
      .rec_ready    (hist_ready),
      .rec_entry    (hist_entry)
  );

  usk_completion #(
      .ECC_SOURCES(1),
      .HISTOGRAM  (1'b1)
  ) u_completion (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_corr  (1'b0),
      .ecc_uncorr(1'b0),
      .done      (done.dst),
      .slots     (slots.user),
      .rec       (rec.src),
      .free      (free.src),
      .limg      (limg.comp),
      .err       (completion_err.src),
      .hist_valid(hist_valid),
      .hist_ready(hist_ready),
      .hist_entry(hist_entry)
  );

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================
  int unsigned     errors = 0;
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned     frames_made = 0;
  int unsigned     frames_checked = 0;
  int unsigned     frames_lost = 0;
  int unsigned     blocked_cycles = 0;
  int unsigned     held_max = 0;
  int unsigned     stall_left = 0;
  int unsigned     overlap_cycles = 0;
  int unsigned     first_commits = 0;
  int unsigned     first_checked = 0;

  frame_t          to_send            [      $];
  frame_t          to_finish          [      $];
  bit              slot_busy          [  SLOTS];
  int unsigned     held_frames = 0;
  int unsigned     next_seq           [CAMERAS];
  int unsigned     hist_seen = 0;
  int unsigned     comp_seen = 0;

  function automatic void fail(string msg);
    errors++;
    $error("tb: %s", msg);
  endfunction

  // ===========================================================================
  // Frame generator
  // ===========================================================================
  // Gray patterns: random, one hot bin, two bins alternating, ramps
  logic [PIX_W-1:0] image[MAX_ROWS][MAX_COLS];

  function automatic logic [PIX_W-1:0] pattern(int unsigned kind, int unsigned row,
                                               int unsigned col, logic [PIX_W-1:0] base);
    case (kind)
      0:       return PIX_W'($urandom);
      1:       return base | PIX_W'($urandom_range(0, 15));
      2:       return ((row + col) % 2 == 0) ? base : ~base;
      3:       return PIX_W'(base + 16 * (col / 3));
      default: return (($urandom_range(0, 3) == 0) ? PIX_W'($urandom) : base);
    endcase
  endfunction

  function automatic frame_t make_frame();
    frame_t                  f;
    int unsigned             kind;
    logic        [PIX_W-1:0] base;
    f.cam        = $urandom_range(0, CAMERAS - 1);
    f.width      = $urandom_range(1, MAX_COLS);
    f.height     = $urandom_range(1, MAX_ROWS);
    f.cut        = ($urandom_range(0, 5) == 0);
    f.cut_row    = $urandom_range(0, f.height - 1);
    f.cut_col    = 4 * $urandom_range(0, (f.width - 1) / 4);
    f.flush_rows = $urandom_range(0, 3);
    f.components = $urandom_range(0, 4);
    kind         = $urandom_range(0, 4);
    base         = PIX_W'($urandom);
    for (int b = 0; b < HIST_BINS; b++) f.expected[b] = 0;
    for (int r = 0; r < int'(f.height); r++) begin
      for (int c = 0; c < int'(f.width); c++) begin
        image[r][c] = pattern(kind, r, c, base);
        if (!f.cut || r < int'(f.cut_row) || (r == int'(f.cut_row) && c < int'(f.cut_col))) begin
          f.expected[image[r][c][PIX_W-1-:8]]++;
        end
      end
    end
    return f;
  endfunction

  // Beats of the frame being sent, in order, then its flush rows
  usk_beat_t beats[$];

  function automatic void make_beats(frame_t f);
    usk_beat_t   beat;
    int unsigned beat_count;
    int unsigned rows;
    beat_count = (f.width + LANES - 1) / LANES;
    // A cut frame ends at the cut row, or one row later when the cut is
    // inside a row that is not the last
    rows       = f.height;
    if (f.cut) rows = (f.cut_col > 0 && f.cut_row < f.height - 1) ? f.cut_row + 2 : f.cut_row + 1;
    beats.delete();
    for (int r = 0; r < int'(rows); r++) begin
      for (int k = 0; k < int'(beat_count); k++) begin
        beat            = '0;
        beat.slot       = SLOT_W'(f.slot);
        beat.row        = ROW_W'(r);
        beat.beat       = BEAT_W'(k);
        beat.first_beat = (k == 0);
        beat.last_beat  = (k == int'(beat_count) - 1);
        beat.first_row  = (r == 0);
        beat.last_row   = (r == int'(rows) - 1);
        for (int l = 0; l < LANES; l++) begin
          int unsigned col;
          bit          padded;
          col = LANES * k + l;
          padded = f.cut && (r > int'(f.cut_row) || (r == int'(f.cut_row) && col >= f.cut_col));
          // Lanes that are not counted carry garbage gray values
          beat.gray[l] = PIX_W'($urandom);
          if (col < f.width && !padded) begin
            beat.gray[l]     = image[r][col];
            beat.in_frame[l] = 1'b1;
          end
          // A padded or flushed lane is never counted, whatever its in_frame
          if (padded) begin
            beat.trunc       = 1'b1;
            beat.in_frame[l] = 1'($urandom_range(0, 1));
          end
        end
        beats.push_back(beat);
      end
    end
    for (int r = 0; r < int'(f.flush_rows); r++) begin
      for (int k = 0; k < int'(beat_count); k++) begin
        beat           = '0;
        beat.slot      = SLOT_W'(f.slot);
        beat.gray      = usk_pix4_t'({$urandom, $urandom});
        beat.flush     = 1'b1;
        beat.in_frame  = LANES'($urandom);
        beat.last_row  = 1'b1;
        beat.last_beat = (k == int'(beat_count) - 1);
        beats.push_back(beat);
      end
    end
  endfunction

  // ===========================================================================
  // Commit, pixel and done drivers
  // ===========================================================================
  typedef enum int {
    S_IDLE,
    S_COMMIT,
    S_SEND
  } send_e;

  send_e       send_state = S_IDLE;
  frame_t      current;
  int unsigned frame_beats;
  usk_done_t   dones               [$];

  function automatic int free_slot();
    for (int s = 0; s < SLOTS; s++) if (!slot_busy[s]) return s;
    return -1;
  endfunction

  function automatic void queue_dones(frame_t f);
    usk_done_t d;
    for (int i = 0; i < int'(f.components); i++) begin
      d               = '0;
      d.label         = LABEL_W'(1 + f.slot * 8 + i);
      d.slot          = SLOT_W'(f.slot);
      d.feat.area     = 1;
      d.feat.x_min    = '0;
      d.feat.x_max    = '0;
      d.feat.gray_min = '0;
      d.feat.gray_max = '0;
      dones.push_back(d);
    end
    d                   = '0;
    d.frame_end         = 1'b1;
    d.slot              = SLOT_W'(f.slot);
    d.end_info.slot     = SLOT_W'(f.slot);
    d.end_info.last_row = ROW_W'(f.height - 1);
    dones.push_back(d);
  endfunction

  // Everything the testbench holds is dropped at a reset
  function automatic void forget_all();
    frames_lost += to_finish.size() + (send_state != S_IDLE);
    to_finish.delete();
    dones.delete();
    beats.delete();
    send_state  = S_IDLE;
    held_frames = 0;
    hist_seen   = 0;
    comp_seen   = 0;
    for (int s = 0; s < SLOTS; s++) slot_busy[s] = 1'b0;
  endfunction

  function automatic void queue_frame();
    if (to_send.size() == 0 && frames_made < frames_total) begin
      to_send.push_back(make_frame());
      frames_made++;
    end
  endfunction

  task automatic commit_frame(bit at_reset);
    current          = to_send.pop_front();
    current.slot     = free_slot();
    current.seq      = next_seq[current.cam];
    current.at_reset = at_reset;
    next_seq[current.cam]++;
    commit_valid                        <= 1'b1;
    commit_slot                         <= SLOT_W'(current.slot);
    slots.info[current.slot].busy       <= 1'b1;
    slots.info[current.slot].tag.cam    <= CAM_W'(current.cam);
    slots.info[current.slot].tag.seq    <= SEQ_W'(current.seq);
    slots.info[current.slot].tag.slot   <= SLOT_W'(current.slot);
    slots.info[current.slot].ctx.width  <= DIM_W'(current.width);
    slots.info[current.slot].ctx.height <= HEIGHT_W'(current.height);
    make_beats(current);
    frame_beats = beats.size();
    send_state  = S_COMMIT;
  endtask

  // Commit offered together with the rising reset, so the unit samples it
  // at its first clock edge out of reset
  task automatic commit_at_reset();
    if (!first_commit) return;
    queue_frame();
    if (to_send.size() == 0) return;
    commit_frame(1'b1);
    first_commits++;
  endtask

  // ===========================================================================
  // Release model of the record DMA
  // ===========================================================================
  int unsigned    release_wait      [$];
  int unsigned    release_slot      [$];
  int unsigned    release_count = 0;

  // ===========================================================================
  // Main loop
  // ===========================================================================
  usk_end_rec_t   end_rec;
  usk_rec_entry_t entry;

  initial begin
    void'($value$plusargs("frames=%d", frames_total));
    first_commit        = $test$plusargs("first_commit");
    pixel_valid         = 1'b0;
    pixel               = '0;
    commit_valid        = 1'b0;
    commit_slot         = '0;
    done.valid          = 1'b0;
    done.data           = '0;
    rec.ready           = 1'b0;
    free.ready          = 1'b0;
    slots.info          = '0;
    slots.release_valid = 1'b0;
    slots.release_slot  = '0;
    for (int c = 0; c < CAMERAS; c++) next_seq[c] = 0;
    for (int s = 0; s < SLOTS; s++) slot_busy[s] = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    commit_at_reset();

    while (frames_checked + frames_lost < frames_total) begin
      @(posedge clk);
      cycle++;

      // Buffer availability against the held frames, from the first cycle
      // after reset on
      if (rst_n) begin
        if (buffer_free && held_frames >= 2) fail("buffer free while both buffers are held");
        if (!buffer_free && held_frames < 2) begin
          fail($sformatf("no buffer free with %0d frames held", held_frames));
        end
        if (commit_valid && !buffer_free) fail("commit offered with no buffer free");
      end

      // A sum that runs while the next frame is counted
      if (u_dut.sum_read && (|u_dut.count_access)) overlap_cycles++;

      // Reset in the middle of a frame
      if (rst_n && send_state == S_SEND && frames_made == reset_frame && beats.size() > 0 &&
          beats.size() < frame_beats) begin
        $display("[%0d] reset in the middle of frame %0d", cycle, frames_made);
        rst_n               <= 1'b0;
        pixel_valid         <= 1'b0;
        commit_valid        <= 1'b0;
        done.valid          <= 1'b0;
        slots.release_valid <= 1'b0;
        forget_all();
        repeat (RESET_CYCLES) @(posedge clk);
        cycle += RESET_CYCLES;
        for (int s = 0; s < SLOTS; s++) slots.info[s].busy <= 1'b0;
        rst_n <= 1'b1;
        commit_at_reset();
        release_wait.delete();
        release_slot.delete();
        reset_frame = 0;
        continue;
      end

      // Pixel handshake of the previous cycle
      if (pixel_valid && pixel_ready) begin
        void'(beats.pop_front());
        last_progress = cycle;
        if (beats.size() == 0) begin
          send_state = S_IDLE;
          queue_dones(current);
          to_finish.push_back(current);
        end
      end

      // Release and commit of the previous cycle
      if (slots.release_valid) held_frames--;
      if (commit_valid) begin
        slot_busy[current.slot] = 1'b1;
        held_frames++;
        if (held_frames > held_max) held_max = held_frames;
      end
      commit_valid <= 1'b0;

      // Next frame: a commit needs a free slot and a free buffer
      case (send_state)
        S_IDLE: begin
          queue_frame();
          if (to_send.size() > 0) begin
            if (free_slot() >= 0 && buffer_free) begin
              commit_frame(1'b0);
            end else if (free_slot() >= 0 && held_frames >= 2) begin
              blocked_cycles++;
            end
          end
        end
        // Pixels leave the cycle after the commit at the earliest
        S_COMMIT: send_state = S_SEND;
        default:  ;
      endcase

      if (send_state == S_SEND && beats.size() > 0) begin
        pixel_valid <= ($urandom_range(0, 9) != 0);
        pixel       <= beats[0];
      end else begin
        pixel_valid <= 1'b0;
      end
      pixel_ready <= ($urandom_range(0, 3) != 0);

      // Done stream into the completion unit
      if (done.valid && done.ready) begin
        void'(dones.pop_front());
        last_progress = cycle;
      end
      if (dones.size() > 0 && !(done.valid && !done.ready)) begin
        done.valid <= ($urandom_range(0, 3) != 0);
        done.data  <= dones[0];
      end else if (dones.size() == 0) begin
        done.valid <= 1'b0;
      end
      free.ready <= ($urandom_range(0, 1) != 0);

      // Record sink, with one long stall that makes both buffers held
      if (rec.valid && rec.ready) begin
        entry         = rec.data;
        last_progress = cycle;
        if (to_finish.size() == 0) begin
          fail($sformatf("record of kind %0d with no frame open", entry.kind));
        end else begin
          frame_t f;
          f = to_finish[0];
          if (entry.slot != SLOT_W'(f.slot) || entry.cam != CAM_W'(f.cam) ||
              entry.seq != SEQ_W'(f.seq)) begin
            fail($sformatf(
                 "record names slot %0d cam %0d seq %0d, frame has %0d %0d %0d",
                 entry.slot,
                 entry.cam,
                 entry.seq,
                 f.slot,
                 f.cam,
                 f.seq
                 ));
          end
          case (entry.kind)
            ENTRY_COMPONENT: begin
              if (hist_seen != 0) fail("component record after the histogram");
              comp_seen++;
            end
            ENTRY_HISTOGRAM: begin
              if (comp_seen != f.components) begin
                fail($sformatf("histogram after %0d of %0d components", comp_seen, f.components));
              end
              for (int j = 0; j < REC_BITS / HIST_BIN_W; j++) begin
                int unsigned bin;
                bin = hist_seen * (REC_BITS / HIST_BIN_W) + j;
                if (entry.data[HIST_BIN_W*j+:HIST_BIN_W] != f.expected[bin]) begin
                  fail($sformatf(
                       "cam %0d seq %0d bin %0d counts %0d, expected %0d",
                       f.cam,
                       f.seq,
                       bin,
                       entry.data[HIST_BIN_W*j+:HIST_BIN_W],
                       f.expected[bin]
                       ));
                end
              end
              hist_seen++;
            end
            ENTRY_FRAME_END: begin
              end_rec = entry.data;
              if (hist_seen != HIST_RECS) begin
                fail($sformatf("frame end after %0d histogram records", hist_seen));
              end
              if (!end_rec.status[6]) fail("frame end without status bit 6");
              frames_checked++;
              if (f.at_reset) first_checked++;
              hist_seen = 0;
              comp_seen = 0;
              void'(to_finish.pop_front());
              release_wait.push_back($urandom_range(0, 300));
              release_slot.push_back(f.slot);
            end
            default: fail("record of unknown kind");
          endcase
        end
      end

      if (frames_made == hold_frame && stall_left == 0) begin
        stall_left = 3000;
        hold_frame = 0;
      end
      if (stall_left > 0) stall_left--;
      rec.ready           <= (stall_left == 0) && ($urandom_range(0, 2) != 0);

      // Slot release some time after the frame-end record has left
      slots.release_valid <= 1'b0;
      if (release_wait.size() > 0) begin
        if (release_wait[0] == 0) begin
          slots.release_valid              <= 1'b1;
          slots.release_slot               <= SLOT_W'(release_slot[0]);
          slots.info[release_slot[0]].busy <= 1'b0;
          slot_busy[release_slot[0]] = 1'b0;
          release_count++;
          void'(release_wait.pop_front());
          void'(release_slot.pop_front());
        end else begin
          release_wait[0]--;
        end
      end

      if (stall_left == 0 && cycle - last_progress > WATCHDOG) begin
        fail($sformatf("no progress for %0d cycles", WATCHDOG));
        break;
      end
    end

    $display("[%0d] %0d frames checked, %0d lost to the reset, %0d releases", cycle,
             frames_checked, frames_lost, release_count);
    $display("[%0d] most frames held %0d, commit blocked on buffers %0d cycles", cycle, held_max,
             blocked_cycles);
    $display("[%0d] %0d cycles of a sum beside the next frame's pixels", cycle, overlap_cycles);
    if (overlap_cycles == 0) fail("no sum ran beside the next frame's pixels");
    if (held_max < 2) fail("both buffers were never held at once");
    if (blocked_cycles == 0) fail("no commit ever waited for a buffer");
    if (frames_lost == 0) fail("the reset never hit a frame");
    if (first_commit) begin
      $display("[%0d] %0d frames committed in the first cycle after reset, %0d checked", cycle,
               first_commits, first_checked);
      if (first_commits < 2) fail("fewer than two commits in the first cycle after reset");
      if (first_checked != first_commits) fail("a frame committed at reset was not checked");
    end
    if (errors == 0) $display("PASS histogram");
    else $display("FAIL histogram: %0d errors", errors);
    $finish;
  end

endmodule
