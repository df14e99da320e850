// =============================================================================
// usk_ingress_tb.sv : unit testbench for the ingress and context units
// =============================================================================

module usk_ingress_tb;
  import usk_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int unsigned TIMEOUT = 300;
  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned CSR_WATCHDOG = 1000;
  localparam int unsigned RELEASE_MAX = 200;
  localparam int unsigned BLANK = 32;
  localparam int unsigned FRAME_GAP = 2500;

  typedef enum int {
    FAULT_NONE,
    FAULT_SHORT,
    FAULT_LONG,
    FAULT_EARLY,
    FAULT_EXTRA,
    FAULT_TIMEOUT,
    FAULT_LONG_EARLY
  } fault_e;

  typedef enum int {
    MODE_HUNT,
    MODE_TAIL,
    MODE_QUIET
  } mode_e;

  typedef struct {
    logic [AXIS_W-1:0] data;
    bit                user;
    bit                last;
    int                gap;
    int                after_starts;
  } cam_beat_t;

  typedef struct {
    logic [AXIS_W-1:0] gray;
    logic [LANES-1:0]  in_frame;
    int                row;
    int                beat;
    bit                first_row;
    bit                last_row;
    bit                last_beat;
    bit                trunc;
  } exp_beat_t;

  typedef struct {
    int                cam;
    int                set;
    int                seq;
    int                width;
    int                height;
    bit                cut;
    int                cut_row;
    int                cut_col;
    usk_frame_status_t status;
    exp_beat_t         beats[$];
  } exp_frame_t;

  typedef struct {
    usk_err_code_e code;
    int            cam;
    int            seq;
  } exp_err_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  logic         [CAMERAS-1:0]             cam_tvalid;
  logic         [CAMERAS-1:0]             cam_tready;
  logic         [CAMERAS-1:0][AXIS_W-1:0] cam_tdata;
  logic         [CAMERAS-1:0]             cam_tuser;
  logic         [CAMERAS-1:0]             cam_tlast;
  usk_cam_cfg_t [CAMERAS-1:0]             cam_cfg;
  logic         [CAMERAS-1:0]             frame_start;
  logic         [CAMERAS-1:0]             frame_trunc;

  usk_commit_if commit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slots (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_beat_if out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_csr_if csr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_ingress dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cam_tvalid (cam_tvalid),
      .cam_tready (cam_tready),
      .cam_tdata  (cam_tdata),
      .cam_tuser  (cam_tuser),
      .cam_tlast  (cam_tlast),
      .cam_cfg    (cam_cfg),
      .commit     (commit.ingress),
      .slots      (slots.user),
      .out        (out.src),
      .err        (err.src),
      .frame_start(frame_start),
      .frame_trunc(frame_trunc)
  );

  usk_context u_context (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr.dev),
      .cam_cfg       (cam_cfg),
      .commit        (commit.ctx),
      .slots         (slots.ctx),
      .overflow_valid(1'b0),
      .overflow_cam  ('0),
      .overflow_seq  ('0),
      .hist_free     (1'b1),
      .remap_free    (1'b1)
  );

  // ===========================================================================
  // Model state
  // ===========================================================================
  cam_beat_t  cam_queue       [CAMERAS] [   $];
  exp_frame_t exp_queue       [CAMERAS] [   $];
  exp_err_t   exp_errors      [      $];
  exp_err_t   got_errors      [      $];
  mode_e      cam_mode        [CAMERAS];
  bit         cam_hunt_logged [CAMERAS];
  int         cam_seq         [CAMERAS];
  int         set_width       [CAMERAS] [SETS];
  int         set_height      [CAMERAS] [SETS];
  int         ready_pct;
  bit         dense;
  int         first_gap;
  int         stalls;
  int         failures;
  int         frames_checked;
  int         flush_rows_seen;

  task automatic fail(input string text);
    failures++;
    $error("%0t: %s", $time, text);
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================
  initial begin
    csr.req   = 1'b0;
    csr.write = 1'b0;
    csr.addr  = '0;
    csr.wdata = '0;
  end

  task automatic csr_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    csr.req   = 1'b1;
    csr.write = write;
    csr.addr  = addr;
    csr.wdata = wdata;
    waited    = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > CSR_WATCHDOG) begin
        $display("FAIL: register access at %h not acknowledged in %0d cycles", addr, CSR_WATCHDOG);
        $fatal(1, "register access hangs");
      end
    end while (!csr.ack);
    rdata = csr.rdata;
    @(negedge clk);
    csr.req = 1'b0;
  endtask

  function automatic logic [15:0] set_addr(input int cam, input int set,
                                           input logic [15:0] reg_offset);
    return SET_BASE + 16'(cam * 'h400) + 16'(set * SET_STRIDE) + reg_offset;
  endfunction

  task automatic program_set(input int cam, input int set, input int width, input int height);
    logic [31:0] rdata;
    csr_access(1, set_addr(cam, set, SET_FRAME_SIZE), {2'b0, 14'(height), 2'b0, 14'(width)}, rdata);
    csr_access(1, set_addr(cam, set, SET_TIMEOUT), TIMEOUT, rdata);
    set_width[cam][set]  = width;
    set_height[cam][set] = height;
  endtask

  task automatic check_registers();
    logic [31:0] rdata;
    csr_access(1, set_addr(2, 5, SET_THRESH), 32'hFFFF_FFFF, rdata);
    csr_access(0, set_addr(2, 5, SET_THRESH), '0, rdata);
    if (rdata !== 32'h0FFF_0FFF) fail($sformatf("THRESH reads %h", rdata));
    csr_access(1, set_addr(2, 5, SET_ROI_BASE + 16'h0C), 32'h1234_0567, rdata);
    csr_access(0, set_addr(2, 5, SET_ROI_BASE + 16'h0C), '0, rdata);
    if (rdata !== 32'h1234_0567) fail($sformatf("ROI 1 Y reads %h", rdata));
    csr_access(1, set_addr(2, 5, 16'h0030), 32'hFFFF_FFFF, rdata);
    csr_access(0, set_addr(2, 5, 16'h0030), '0, rdata);
    if (rdata !== '0) fail($sformatf("reserved offset reads %h", rdata));
    csr_access(1, set_addr(1, 7, SET_CLASSIFY), 32'hFFFF_FFFF, rdata);
    csr_access(0, set_addr(1, 7, SET_CLASSIFY), '0, rdata);
    if (rdata !== 32'h0317_3777) fail($sformatf("CLASSIFY reads %h", rdata));
  endtask

  // ===========================================================================
  // Camera streams
  // ===========================================================================
  function automatic logic [AXIS_W-1:0] random_beat();
    return {$urandom(), $urandom()};
  endfunction

  function automatic void push_line(input int cam, input int beats, input bit sof, input bit tlast,
                                    ref exp_beat_t line[$]);
    cam_beat_t b;
    line = {};
    for (int i = 0; i < beats; i++) begin
      b.data         = random_beat();
      b.user         = sof && i == 0;
      b.last         = tlast && i == beats - 1;
      b.gap          = (i == 0) ? $urandom_range(0, 6) : ($urandom_range(0, 9) == 0);
      b.after_starts = 0;
      cam_queue[cam].push_back(b);
      line.push_back('{gray: b.data, default: 0});
    end
  endfunction

  function automatic void push_stray(input int cam, input int lines, input int beats);
    exp_beat_t unused   [$];
    int        last_seq;
    for (int l = 0; l < lines; l++) push_line(cam, beats, 0, 1, unused);
    // Stray beats carry the sequence number of the camera's last frame
    last_seq = (cam_seq[cam] > 0) ? cam_seq[cam] - 1 : 0;
    if (cam_mode[cam] == MODE_TAIL) begin
      exp_errors.push_back('{ERR_EXTRA_LINE, cam, last_seq});
      cam_mode[cam] = MODE_QUIET;
    end else if (cam_mode[cam] == MODE_HUNT && !cam_hunt_logged[cam]) begin
      exp_errors.push_back('{ERR_NO_SOF, cam, last_seq});
      cam_hunt_logged[cam] = 1;
    end
  endfunction

  function automatic void add_row(ref exp_frame_t f, input int row, input exp_beat_t real_beats[$],
                                  input int real_count, input bit last_row);
    int last_beat;
    int lanes;
    last_beat = (f.width - 1) / LANES;
    lanes     = (f.width - 1) % LANES;
    for (int i = 0; i <= last_beat; i++) begin
      exp_beat_t e;
      e           = '{default: 0};
      e.row       = row;
      e.beat      = i;
      e.first_row = (row == 0);
      e.last_row  = last_row;
      e.last_beat = (i == last_beat);
      if (i < real_count) begin
        e.gray     = real_beats[i].gray;
        e.in_frame = (i == last_beat) ? LANES'((1 << (lanes + 1)) - 1) : '1;
      end else begin
        e.trunc = 1;
      end
      f.beats.push_back(e);
    end
  endfunction

  // A size of 0 is taken as 1 and one above the maximum as the maximum
  function automatic int size_taken(input int written, input int maximum);
    if (written == 0) return 1;
    if (written > maximum) return maximum;
    return written;
  endfunction

  // One frame from camera cam under set set, with an optional fault
  function automatic void add_frame(input int cam, input int set, input fault_e fault,
                                    input int fault_row, input int fault_beats);
    exp_frame_t f;
    exp_beat_t  line  [$];
    int         wb;
    bit         ended;

    f.cam     = cam;
    f.set     = set;
    f.seq     = cam_seq[cam]++;
    f.width   = size_taken(set_width[cam][set], MAX_WIDTH);
    f.height  = size_taken(set_height[cam][set], MAX_HEIGHT);
    f.cut     = 0;
    f.cut_row = 0;
    f.cut_col = 0;
    f.status  = '0;
    f.beats   = {};
    wb        = (f.width + LANES - 1) / LANES;
    ended     = 0;

    for (int r = 0; r < f.height && !ended; r++) begin
      if (fault == FAULT_SHORT && r == fault_row) begin
        push_line(cam, fault_beats, r == 0, 1, line);
        add_row(f, r, line, fault_beats, r == f.height - 1);
        if (r != f.height - 1) add_row(f, r + 1, line, 0, 1);
        f.cut               = 1;
        f.cut_row           = r;
        f.cut_col           = fault_beats * LANES;
        f.status.truncated  = 1;
        f.status.short_line = 1;
        exp_errors.push_back('{ERR_SHORT_LINE, cam, f.seq});
        // The camera finishes its frame, and the rest is dropped quietly
        for (int rest = r + 1; rest < f.height; rest++) push_line(cam, wb, 0, 1, line);
        cam_mode[cam] = MODE_QUIET;
        ended         = 1;
      end else if (fault == FAULT_EARLY && r == fault_row) begin
        // A start of frame inside a line cuts it like a short line
        if (fault_beats > 0) begin
          push_line(cam, fault_beats, r == 0, 0, line);
          add_row(f, r, line, fault_beats, r == f.height - 1);
          if (r != f.height - 1) add_row(f, r + 1, line, 0, 1);
        end else begin
          add_row(f, r, line, 0, 1);
        end
        f.cut              = 1;
        f.cut_row          = r;
        f.cut_col          = fault_beats * LANES;
        f.status.truncated = 1;
        f.status.early_sof = 1;
        exp_errors.push_back('{ERR_EARLY_SOF, cam, f.seq});
        cam_mode[cam] = MODE_HUNT;
        ended         = 1;
      end else if (fault == FAULT_TIMEOUT && r == fault_row) begin
        cam_beat_t pause;
        if (fault_beats > 0) begin
          push_line(cam, fault_beats, r == 0, 0, line);
          add_row(f, r, line, fault_beats, r == f.height - 1);
          if (r != f.height - 1) add_row(f, r + 1, line, 0, 1);
        end else begin
          add_row(f, r, line, 0, 1);
        end
        f.cut              = 1;
        f.cut_row          = r;
        f.cut_col          = fault_beats * LANES;
        f.status.truncated = 1;
        f.status.timeout   = 1;
        exp_errors.push_back('{ERR_TIMEOUT, cam, f.seq});
        // The rest of the frame arrives late and is logged once
        pause.data         = random_beat();
        pause.user         = 0;
        pause.last         = (fault_beats + 1 >= wb);
        pause.gap          = TIMEOUT + 200;
        // The pause counts from the commit, as a queued frame has no timer
        pause.after_starts = f.seq + 1;
        cam_queue[cam].push_back(pause);
        exp_errors.push_back('{ERR_NO_SOF, cam, f.seq});
        cam_mode[cam]        = MODE_HUNT;
        cam_hunt_logged[cam] = 1;
        ended                = 1;
      end else if (fault == FAULT_LONG_EARLY && r == fault_row) begin
        // A start of frame among the dropped beats of a long line cuts the
        // frame at the next row
        push_line(cam, wb + fault_beats, r == 0, 0, line);
        add_row(f, r, line, wb, 0);
        add_row(f, r + 1, line, 0, 1);
        f.cut              = 1;
        f.cut_row          = r + 1;
        f.cut_col          = 0;
        f.status.truncated = 1;
        f.status.long_line = 1;
        f.status.early_sof = 1;
        exp_errors.push_back('{ERR_LONG_LINE, cam, f.seq});
        exp_errors.push_back('{ERR_EARLY_SOF, cam, f.seq});
        cam_mode[cam] = MODE_HUNT;
        ended         = 1;
      end else if (fault == FAULT_LONG && r == fault_row) begin
        push_line(cam, wb + fault_beats, r == 0, 1, line);
        add_row(f, r, line, wb, r == f.height - 1);
        f.status.long_line = 1;
        exp_errors.push_back('{ERR_LONG_LINE, cam, f.seq});
      end else begin
        push_line(cam, wb, r == 0, 1, line);
        add_row(f, r, line, wb, r == f.height - 1);
      end
    end

    if (!ended) cam_mode[cam] = MODE_TAIL;
    cam_hunt_logged[cam] = (cam_mode[cam] == MODE_HUNT) ? cam_hunt_logged[cam] : 0;
    exp_queue[cam].push_back(f);
    if (fault == FAULT_EXTRA) push_stray(cam, fault_row + 1, wb);
  endfunction

  // A frame of a disabled camera, with blank cycles ahead of every line
  function automatic void push_discarded(input int cam, input int beats, input int lines,
                                         input int blank);
    cam_beat_t b;
    for (int l = 0; l < lines; l++) begin
      for (int i = 0; i < beats; i++) begin
        b.data         = random_beat();
        b.user         = (l == 0 && i == 0);
        b.last         = (i == beats - 1);
        b.gap          = (i == 0) ? blank : 0;
        b.after_starts = 0;
        cam_queue[cam].push_back(b);
      end
    end
  endfunction

  // A new start of frame ends a run of dropped data
  function automatic void next_sof(input int cam);
    cam_hunt_logged[cam] = 0;
  endfunction

  // ===========================================================================
  // Camera drivers
  // ===========================================================================
  int gap_left[CAMERAS];
  int starts  [CAMERAS];

  int accepted[CAMERAS];

  // A start is counted only out of reset, because a random initial state can
  // show a pulse on the first edge before the reset has cleared it
  always @(posedge clk) begin
    for (int c = 0; c < CAMERAS; c++) begin
      if (rst_n && frame_start[c]) starts[c]++;
      if (cam_tvalid[c] && cam_tready[c]) accepted[c]++;
    end
  end

  task automatic wait_accepted(input int cam, input int beats);
    int target;
    target = accepted[cam] + beats;
    while (accepted[cam] < target) @(posedge clk);
    @(negedge clk);
  endtask

  always @(posedge clk) begin
    for (int c = 0; c < CAMERAS; c++) begin
      bit presenting;
      if (!rst_n) begin
        cam_tvalid[c] <= 1'b0;
        gap_left[c] = -1;
      end else begin
        presenting = cam_tvalid[c];
        if (cam_tvalid[c] && cam_tready[c]) begin
          void'(cam_queue[c].pop_front());
          presenting  = 0;
          gap_left[c] = -1;
        end
        if (!presenting) begin
          cam_tvalid[c] <= 1'b0;
          if (cam_queue[c].size() > 0) begin
            if (gap_left[c] < 0) gap_left[c] = cam_queue[c][0].gap;
            if (cam_queue[c][0].after_starts > starts[c]) begin
              gap_left[c] = cam_queue[c][0].gap;
            end else if (gap_left[c] == 0) begin
              cam_tvalid[c] <= 1'b1;
              cam_tdata[c]  <= cam_queue[c][0].data;
              cam_tuser[c]  <= cam_queue[c][0].user;
              cam_tlast[c]  <= cam_queue[c][0].last;
              gap_left[c] = -1;
            end else begin
              gap_left[c]--;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output checker
  // ===========================================================================
  exp_frame_t current;
  bit         in_frame_rows;
  int         newest_slot;
  int         newest_beats;
  int         rows_after_end;
  int         flush_beat;
  int         pending_slot   [$];
  int         pending_rows   [$];
  int         release_at     [$];
  int         release_slot_q [$];
  int         cycle;

  always @(posedge clk) begin
    if (!rst_n) out.ready <= 1'b0;
    else out.ready <= ($urandom_range(0, 99) < ready_pct);
  end

  // A frame completes once FLUSH_ROWS rows of any kind have followed it
  task automatic row_done();
    rows_after_end++;
    foreach (pending_rows[i]) pending_rows[i]--;
    while (pending_rows.size() > 0 && pending_rows[0] == 0) begin
      release_at.push_back(cycle + $urandom_range(1, RELEASE_MAX));
      release_slot_q.push_back(pending_slot.pop_front());
      void'(pending_rows.pop_front());
    end
  endtask

  task automatic check_beat(input usk_beat_t b);
    usk_slot_t info;
    exp_beat_t e;
    info = slots.info[b.slot];

    if (b.flush) begin
      if (in_frame_rows) fail("flush row inside a frame");
      if (b.in_frame != '0) fail("flush row with pixels in frame");
      if (b.slot != newest_slot) fail("flush row with the wrong slot");
      if (b.beat != flush_beat) fail("flush row beat index");
      if (b.last_beat != (b.beat == newest_beats - 1)) fail("flush row length");
      if (b.first_row || b.last_row || b.trunc) fail("flush row flags");
      flush_beat = b.last_beat ? 0 : flush_beat + 1;
      if (b.last_beat) begin
        flush_rows_seen++;
        if (rows_after_end >= FLUSH_ROWS) fail("more flush rows than needed");
        row_done();
      end
      return;
    end

    if (flush_beat != 0) fail("frame row started inside a flush row");

    if (!in_frame_rows) begin
      if (!(b.first_row && b.first_beat)) fail("frame does not start with its first row");
      if (exp_queue[info.tag.cam].size() == 0) begin
        fail($sformatf("unexpected frame from camera %0d", info.tag.cam));
        return;
      end
      current = exp_queue[info.tag.cam].pop_front();
      if (!info.busy) fail("frame slot not busy");
      if (info.tag.set != current.set) fail("frame committed with the wrong set");
      if (info.tag.seq != SEQ_W'(current.seq)) fail("sequence number");
      if (info.tag.slot != b.slot) fail("slot tag");
      if (info.ctx.width != DIM_W'(current.width)) fail("context width");
      if (info.ctx.height != HEIGHT_W'(current.height)) fail("context height");
      in_frame_rows = 1;
      newest_slot   = b.slot;
    end

    if (current.beats.size() == 0) begin
      fail("more beats than expected");
      return;
    end
    e = current.beats.pop_front();
    if (b.row != ROW_W'(e.row)) fail($sformatf("row %0d expected %0d", b.row, e.row));
    if (b.beat != BEAT_W'(e.beat)) fail($sformatf("beat %0d expected %0d", b.beat, e.beat));
    if (b.first_beat != (e.beat == 0)) fail("first_beat");
    if (b.last_beat != e.last_beat) fail("last_beat");
    if (b.first_row != e.first_row) fail("first_row");
    if (b.last_row != e.last_row) fail($sformatf("last_row at row %0d", e.row));
    if (b.trunc != e.trunc) fail($sformatf("trunc at row %0d beat %0d", e.row, e.beat));
    if (b.in_frame != e.in_frame) fail("in_frame");
    if (b.fg != '0) fail("fg set by the ingress");
    if (b.slot != newest_slot) fail("slot changed inside a frame");
    if (!e.trunc && b.gray != e.gray) fail($sformatf("pixels at row %0d beat %0d", e.row, e.beat));
    if (e.trunc) begin
      if (!info.cut) fail("padding sent before the cut point");
      else if (info.cut_row != ROW_W'(current.cut_row) || info.cut_col != COL_W'(current.cut_col))
        fail($sformatf(
             "cut point %0d,%0d expected %0d,%0d",
             info.cut_row,
             info.cut_col,
             current.cut_row,
             current.cut_col
             ));
    end

    if (b.last_beat) begin
      if (in_frame_rows && !b.last_row) row_done();
      if (b.last_row) begin
        if (current.beats.size() != 0) fail("frame ended early");
        if (info.status != current.status)
          fail($sformatf("status %h expected %h", info.status, current.status));
        frames_checked++;
        in_frame_rows = 0;
        newest_beats  = b.beat + 1;
        row_done();
        rows_after_end = 0;
        pending_slot.push_back(b.slot);
        pending_rows.push_back(FLUSH_ROWS);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    slots.release_valid <= 1'b0;
    if (!rst_n) begin
      in_frame_rows = 0;
      flush_beat    = 0;
    end else begin
      if (out.valid && out.ready) check_beat(out.data);
      if (release_at.size() > 0 && release_at[0] <= cycle) begin
        slots.release_valid <= 1'b1;
        slots.release_slot  <= SLOT_W'(release_slot_q[0]);
        void'(release_at.pop_front());
        void'(release_slot_q.pop_front());
      end
      if (cam_tvalid[0] && !cam_tready[0]) stalls++;
      if (err.valid) got_errors.push_back('{err.err.code, err.err.cam, err.err.seq});
    end
  end

  // ===========================================================================
  // Error comparison
  // ===========================================================================
  task automatic check_errors();
    foreach (exp_errors[i]) begin
      int found;
      found = -1;
      foreach (got_errors[j]) begin
        if (found < 0 && got_errors[j].code == exp_errors[i].code &&
            got_errors[j].cam == exp_errors[i].cam &&
            got_errors[j].seq == exp_errors[i].seq)
          found = j;
      end
      if (found < 0)
        fail($sformatf(
             "missing error %s camera %0d seq %0d",
             exp_errors[i].code.name(),
             exp_errors[i].cam,
             exp_errors[i].seq
             ));
      else got_errors.delete(found);
    end
    foreach (got_errors[j])
      fail($sformatf("unexpected error %s camera %0d", got_errors[j].code.name(), got_errors[j].cam
           ));
    exp_errors = {};
    got_errors = {};
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  // The cameras reset with the block and drop their queued beats. Context sets
  // are RAM contents and survive.
  task automatic reset_model();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int c = 0; c < CAMERAS; c++) begin
      cam_queue[c]       = {};
      exp_queue[c]       = {};
      cam_mode[c]        = MODE_HUNT;
      cam_hunt_logged[c] = 0;
      cam_seq[c]         = 0;
      starts[c]          = 0;
    end
    exp_errors     = {};
    got_errors     = {};
    release_at     = {};
    release_slot_q = {};
    pending_slot   = {};
    pending_rows   = {};
    rows_after_end = 0;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  task automatic wait_idle();
    int idle;
    int waited;
    idle   = 0;
    waited = 0;
    while (idle < 3 * TIMEOUT) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        fail("watchdog: traffic does not drain");
        $display("FAIL: no drain in %0d cycles, %0d failures", WATCHDOG, failures);
        $fatal(1, "traffic does not drain");
      end
      idle = (cam_queue[0].size() + cam_queue[1].size() + cam_queue[2].size() +
              cam_queue[3].size() == 0 && !out.valid) ? idle + 1 : 0;
    end
    for (int c = 0; c < CAMERAS; c++) begin
      if (exp_queue[c].size() != 0) fail($sformatf("camera %0d frames never arrived", c));
      exp_queue[c] = {};
    end
    if (pending_rows.size() != 0) fail("newest frame lacks its flush rows");
    check_errors();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures  = 0;
    cycle     = 0;
    ready_pct = 70;
    dense     = 0;
    first_gap = 0;
    for (int c = 0; c < CAMERAS; c++) begin
      cam_cfg[c]         = '0;
      cam_mode[c]        = MODE_HUNT;
      cam_hunt_logged[c] = 0;
      cam_seq[c]         = 0;
    end
    slots.release_valid = 1'b0;
    slots.release_slot  = '0;
    rst_n               = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Sets and register read back
    check_registers();
    for (int c = 0; c < CAMERAS; c++) begin
      program_set(c, 0, 16 + 4 * c, 4);
      program_set(c, 1, 37 - c, 3);
      program_set(c, 2, 8, 1);
    end
    for (int c = 0; c < CAMERAS; c++) cam_cfg[c].enable = 1'b1;

    // Data before any start of frame
    $display("test: stray data after reset");
    push_stray(1, 2, 4);
    wait_idle();

    // Clean frames on every camera, interleaved
    $display("test: clean frames");
    for (int n = 0; n < 3; n++) begin
      for (int c = 0; c < CAMERAS; c++) begin
        cam_cfg[c].select = SET_W'(n % 2);
        next_sof(c);
        add_frame(c, n % 2, FAULT_NONE, 0, 0);
        next_sof(c);
        add_frame(c, n % 2, FAULT_NONE, 0, 0);
      end
      wait_idle();
    end

    // Integrity faults
    $display("test: short lines");
    for (int c = 0; c < CAMERAS; c++) cam_cfg[c].select = '0;
    next_sof(0);
    add_frame(0, 0, FAULT_SHORT, 2, 1);
    next_sof(1);
    add_frame(1, 0, FAULT_SHORT, 3, 3);
    next_sof(0);
    add_frame(0, 0, FAULT_NONE, 0, 0);
    wait_idle();

    $display("test: long lines");
    next_sof(2);
    add_frame(2, 0, FAULT_LONG, 1, 3);
    next_sof(2);
    add_frame(2, 0, FAULT_LONG, 3, 1);
    wait_idle();

    $display("test: long line cut by a start of frame");
    next_sof(2);
    add_frame(2, 0, FAULT_LONG_EARLY, 1, 2);
    next_sof(2);
    add_frame(2, 0, FAULT_NONE, 0, 0);
    wait_idle();

    $display("test: early start of frame");
    next_sof(3);
    add_frame(3, 0, FAULT_EARLY, 2, 0);
    next_sof(3);
    add_frame(3, 0, FAULT_EARLY, 1, 2);
    next_sof(3);
    add_frame(3, 0, FAULT_NONE, 0, 0);
    wait_idle();

    $display("test: extra lines");
    next_sof(1);
    add_frame(1, 0, FAULT_EXTRA, 1, 0);
    next_sof(1);
    add_frame(1, 0, FAULT_NONE, 0, 0);
    wait_idle();

    $display("test: timeouts");
    next_sof(0);
    add_frame(0, 0, FAULT_TIMEOUT, 1, 2);
    wait_idle();
    next_sof(0);
    add_frame(0, 0, FAULT_TIMEOUT, 2, 0);
    wait_idle();

    // One-row frames behind a waiting frame need injected rows to free slots
    $display("test: one-row frames and slot pressure");
    next_sof(0);
    add_frame(0, 0, FAULT_NONE, 0, 0);
    for (int c = 1; c < CAMERAS; c++) begin
      cam_cfg[c].select = 3'd2;
      next_sof(c);
      add_frame(c, 2, FAULT_NONE, 0, 0);
    end
    next_sof(0);
    add_frame(0, 0, FAULT_NONE, 0, 0);
    wait_idle();
    for (int c = 0; c < CAMERAS; c++) cam_cfg[c].select = '0;

    // Rewrite an unselected set in flight, then switch
    $display("test: set rewrite and switch");
    next_sof(2);
    add_frame(2, 0, FAULT_NONE, 0, 0);
    program_set(2, 3, 13, 2);
    wait_idle();
    cam_cfg[2].select = 3'd3;
    next_sof(2);
    add_frame(2, 3, FAULT_NONE, 0, 0);
    wait_idle();
    cam_cfg[2].select = 3'd0;

    // A disabled camera drops whole frames
    $display("test: disabled camera");
    cam_cfg[3].enable = 1'b0;
    begin
      exp_beat_t line[$];
      push_line(3, 4, 1, 1, line);
      push_line(3, 4, 0, 1, line);
    end
    wait_idle();
    cam_cfg[3].enable = 1'b1;
    next_sof(3);
    add_frame(3, 0, FAULT_NONE, 0, 0);
    wait_idle();

    // Enable set while a disabled frame is still arriving
    $display("test: enable set inside a discarded frame");
    cam_cfg[1].enable = 1'b0;
    push_discarded(1, 5, 3, 60);
    wait_accepted(1, 3);
    cam_cfg[1].enable = 1'b1;
    wait_idle();
    next_sof(1);
    add_frame(1, 0, FAULT_NONE, 0, 0);
    wait_idle();

    $display("test: enable toggled twice inside a discarded frame");
    cam_cfg[1].enable = 1'b0;
    push_discarded(1, 5, 3, 60);
    wait_accepted(1, 2);
    cam_cfg[1].enable = 1'b1;
    wait_accepted(1, 4);
    cam_cfg[1].enable = 1'b0;
    wait_accepted(1, 4);
    cam_cfg[1].enable = 1'b1;
    wait_idle();
    next_sof(1);
    add_frame(1, 0, FAULT_NONE, 0, 0);
    wait_idle();

    // A discarded frame is never granted, so a pause runs no timer
    $display("test: pause inside a discarded frame");
    cam_cfg[1].enable = 1'b0;
    push_discarded(1, 5, 3, TIMEOUT + 200);
    wait_accepted(1, 1);
    cam_cfg[1].enable = 1'b1;
    wait_idle();
    next_sof(1);
    add_frame(1, 0, FAULT_NONE, 0, 0);
    wait_idle();

    $display("test: enable cleared inside an accepted frame");
    next_sof(1);
    add_frame(1, 0, FAULT_NONE, 0, 0);
    wait_accepted(1, 3);
    cam_cfg[1].enable = 1'b0;
    wait_idle();
    cam_cfg[1].enable = 1'b1;

    // Sizes of 0 and above the maximum read back as written
    $display("test: frame sizes of 0 and above the maximum");
    program_set(1, 5, 0, 0);
    program_set(2, 5, 16383, 0);
    program_set(3, 5, 1, MAX_HEIGHT + 1);
    begin
      logic [31:0] rdata;
      csr_access(0, set_addr(2, 5, SET_FRAME_SIZE), '0, rdata);
      if (rdata !== 32'h0000_3FFF) fail($sformatf("FRAME_SIZE reads %h", rdata));
      csr_access(0, set_addr(3, 5, SET_FRAME_SIZE), '0, rdata);
      if (rdata !== {2'b0, 14'(MAX_HEIGHT + 1), 2'b0, 14'(1)})
        fail($sformatf("FRAME_SIZE reads %h", rdata));
    end
    for (int c = 1; c < CAMERAS; c++) begin
      cam_cfg[c].select = 3'd5;
      next_sof(c);
      add_frame(c, 5, FAULT_NONE, 0, 0);
    end
    wait_idle();
    for (int c = 1; c < CAMERAS; c++) cam_cfg[c].select = '0;

    // Random mix
    $display("test: random mix");
    for (int n = 0; n < 60; n++) begin
      int     c;
      fault_e fault;
      int     set;
      int     row;
      int     beats;
      if (n % 10 == 0) begin
        wait_idle();
        for (int k = 0; k < CAMERAS; k++) cam_cfg[k].select = SET_W'($urandom_range(0, 2));
      end
      c     = $urandom_range(0, CAMERAS - 1);
      set   = cam_cfg[c].select;
      fault = fault_e'($urandom_range(0, 5));
      if ($urandom_range(0, 2) != 0) fault = FAULT_NONE;
      row   = $urandom_range(0, set_height[c][set] - 1);
      beats = $urandom_range(1, 3);
      if (fault == FAULT_SHORT || fault == FAULT_TIMEOUT || fault == FAULT_EARLY) begin
        beats = $urandom_range(fault == FAULT_SHORT || row == 0, (set_width[c][set] + 3) / 4 - 1);
      end
      next_sof(c);
      add_frame(c, set, fault, row, beats);
      if (fault == FAULT_EARLY) begin
        next_sof(c);
        add_frame(c, set, FAULT_NONE, 0, 0);
      end
    end
    wait_idle();

    // Full-width frames with the next start of frame during the injected rows
    $display("test: full width without input stalls");
    program_set(0, 4, MAX_WIDTH, 3);
    cam_cfg[0].select = 3'd4;
    ready_pct         = 100;
    dense             = 1;
    first_gap         = FRAME_GAP;
    stalls            = 0;
    for (int n = 0; n < 3; n++) begin
      next_sof(0);
      add_frame(0, 4, FAULT_NONE, 0, 0);
    end
    wait_idle();
    if (stalls != 0) fail($sformatf("camera 0 stalled for %0d cycles", stalls));
    cam_cfg[0].select = '0;
    ready_pct         = 70;
    dense             = 0;

    // Reset in mid-traffic, then a start of frame in the first cycle after it
    $display("test: reset under traffic");
    for (int n = 0; n < 3; n++) begin
      for (int c = 0; c < CAMERAS; c++) begin
        next_sof(c);
        add_frame(c, cam_cfg[c].select, FAULT_NONE, 0, 0);
      end
      repeat ($urandom_range(20, 200)) @(posedge clk);
      reset_model();
      for (int c = 0; c < CAMERAS; c++) begin
        next_sof(c);
        add_frame(c, cam_cfg[c].select, FAULT_NONE, 0, 0);
      end
      @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < CAMERAS; c++) begin
        cam_tvalid[c] = 1'b1;
        cam_tdata[c]  = cam_queue[c][0].data;
        cam_tuser[c]  = cam_queue[c][0].user;
        cam_tlast[c]  = cam_queue[c][0].last;
      end

      wait_idle();
    end

    $display("frames checked %0d, flush rows %0d, failures %0d", frames_checked, flush_rows_seen,
             failures);
    if (failures == 0) $display("PASS");
    else $error("FAIL");
    $finish;
  end

endmodule
