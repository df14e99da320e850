// =============================================================================
// usk_tb_tests_relabel.svh : relabel engine scenarios
// =============================================================================

// ===========================================================================
// Registers and codes
// ===========================================================================
localparam logic [15:0] FINAL_BASE_LO = 16'h4C;
localparam logic [15:0] FINAL_BASE_HI = 16'h50;
localparam logic [15:0] FINAL_STRIDE = 16'h54;
localparam logic [15:0] RELABEL_STATUS = 16'h58;
localparam logic [15:0] RELABEL_DROPS = 16'h5C;
localparam int IRQ_RELABEL = 4;
localparam int RELABEL_AXI_ID = 4;
localparam int RELABEL_QUEUE = 4;
localparam int ABORT_CYCLES = 16;

// Outcomes in RELABEL_STATUS
localparam int RL_DONE = 1;
localparam int RL_DROPPED = 2;
localparam int RL_ABORTED = 3;
localparam int RL_INVALID = 4;
localparam int RL_READ_ERROR = 5;
localparam int RL_WRITE_ERROR = 6;
localparam int RL_OUTCOMES = 7;

localparam int ERR_RELABEL_DROP = 16;
localparam int ERR_RELABEL_ABORT = 17;
localparam int ERR_RELABEL_READ = 18;
localparam int ERR_RELABEL_WRITE = 19;

// ===========================================================================
// State
// ===========================================================================
usk_tb_frame relabel_jobs[CAMERAS][int];
bit relabel_watch_stop = 0;
bit relabel_watching[CAMERAS];
int relabel_images = 0;
longint unsigned relabel_pixels = 0;
int relabel_seen[RL_OUTCOMES];
bit relabel_bus_stop = 0;

// Fixed areas for the next frames of a camera, 0 for fresh ones
longint unsigned relabel_fixed_image[CAMERAS];
longint unsigned relabel_fixed_remap[CAMERAS];
longint unsigned relabel_fixed_final[CAMERAS];
longint unsigned relabel_fixed_stride[CAMERAS];

function automatic string relabel_outcome_str(int outcome);
  case (outcome)
    RL_DONE:        return "done";
    RL_DROPPED:     return "dropped";
    RL_ABORTED:     return "aborted";
    RL_INVALID:     return "invalid label image";
    RL_READ_ERROR:  return "read error";
    RL_WRITE_ERROR: return "write error";
    -2:             return "ended unseen";
    default:        return $sformatf("outcome %0d", outcome);
  endcase
endfunction

function automatic string relabel_allowed_str(int unsigned allowed);
  string s;
  s = "";
  for (int k = 0; k < RL_OUTCOMES; k++)
  if (allowed[k]) s = {s, s == "" ? "" : " or ", relabel_outcome_str(k)};
  return s == "" ? "nothing" : s;
endfunction

function automatic string relabel_what(usk_tb_frame job);
  return $sformatf("relabel of camera %0d seq %0d %s", job.camera, job.seq, job.name);
endfunction

// ===========================================================================
// Areas and registers of a job
// ===========================================================================
// Place the label image and remap table of a frame, fresh or fixed. An older
// area under a fixed one is handed on, so the later frame owns its writes.
function automatic void relabel_place(usk_tb_frame job, longint unsigned stride);
  int c;
  c = job.camera;
  if (relabel_fixed_stride[c] != 0) stride = relabel_fixed_stride[c];
  job.limg_stride = stride;
  if (relabel_fixed_image[c] != 0) job.limg_base = relabel_fixed_image[c];
  else job.limg_base = limg_alloc(c, stride * job.height);
  if (relabel_fixed_remap[c] != 0) job.remap_base = relabel_fixed_remap[c];
  else job.remap_base = limg_alloc(c, REMAP_BYTES);
  job.relabel_on = RELABEL_BUILT && job.limg_on && job.ctx.relabel;
  if (!job.relabel_on) return;
  // The final image gets a stride of its own
  if (relabel_fixed_final[c] != 0) begin
    job.final_stride = stride + 64;
    job.final_base   = relabel_fixed_final[c];
  end else begin
    job.final_stride = stride + 64 * $urandom_range(2, 0);
    job.final_base   = limg_alloc(c, job.final_stride * job.height);
  end
endfunction

function automatic void relabel_retire(longint unsigned base, longint unsigned size);
  mem.retire_overlaps(AREA_IMAGE, base, size);
  mem.retire_overlaps(AREA_REMAP, base, size);
endfunction

// Final image registers, written with the label image ones
task automatic relabel_write_regs(usk_tb_frame job);
  int c;
  c = job.camera;
  if (!RELABEL_BUILT) return;
  apb.wr(cam_reg(c, FINAL_BASE_LO), {job.final_base[31:6], 6'b0});
  apb.wr(cam_reg(c, FINAL_BASE_HI), {24'b0, job.final_base[39:32]});
  apb.wr(cam_reg(c, FINAL_STRIDE), {8'b0, job.final_stride[23:6], 6'b0});
endtask

// The job's final image area and the outcomes it may have
function automatic void relabel_register(usk_tb_frame job);
  if (!job.relabel_on) return;
  mem.retire_overlaps(AREA_FINAL, job.final_base, job.final_stride * job.height);
  job.final_area = mem.add_area(
      AREA_FINAL,
      job.camera,
      job.final_base,
      job.final_stride * job.height,
      job.final_stride,
      2 * job.width,
      $sformatf(
          "final image of camera %0d seq %0d", job.camera, job.seq)
  );
  if (job.relabel_allowed == 0) begin
    if (job.model.min_ids > LIMG_MAX_IDS) job.relabel_allowed = 1 << RL_INVALID;
    else if (job.model.max_ids > LIMG_MAX_IDS)
      job.relabel_allowed = (1 << RL_DONE) | (1 << RL_INVALID);
    else job.relabel_allowed = 1 << RL_DONE;
    // Random traffic may fill the queue
    if ($test$plusargs("relabel=")) job.relabel_allowed[RL_DROPPED] = 1;
  end
  if (job.relabel_allowed == 1 << RL_INVALID) mem.areas[job.final_area].forbidden = 1;
  relabel_jobs[job.camera][job.seq] = job;
endfunction

// ===========================================================================
// Checks
// ===========================================================================
// Final image of a finished job against the model, pixel by pixel
function automatic void relabel_check_image(usk_tb_frame job);
  usk_ref_frame        m;
  string               what;
  bit           [15:0] provisional[];
  bit           [15:0] want       [];
  int                  rows;
  int                  w;
  int                  faults;
  int                  shown;
  bit                  written;
  bit           [15:0] value;

  m           = job.model;
  what        = relabel_what(job);
  w           = job.width;
  rows        = m.frame_end.last_row + 1;
  provisional = new[w * rows];
  for (int y = 0; y < rows; y++)
  for (int x = 0; x < w; x++)
  provisional[y*w+x] =
      mem.read_half(job.limg_base + longint'(y) * job.limg_stride + 2 * x, written);
  faults = m.final_image(job.published, provisional, check_gray, want);
  if (faults != 0)
    fail($sformatf(
         "%s: %0d IDs or records do not match the model, so the final image is not defined",
         what,
         faults
         ));
  if (mem.areas[job.final_area].max_offset >= longint'(rows) * longint'(job.final_stride))
    fail($sformatf(
         "%s: final image written at byte %0d, past row %0d",
         what,
         mem.areas[job.final_area].max_offset,
         rows - 1
         ));
  shown = 0;
  for (int y = 0; y < rows; y++) begin
    for (int x = 0; x < w; x++) begin
      value = mem.read_half(job.final_base + longint'(y) * job.final_stride + 2 * x, written);
      if (written && value == want[y*w+x]) continue;
      if (shown++ < LIMG_SHOWN)
        fail($sformatf(
             "%s: pixel (%0d, %0d) %s, expected %h (provisional ID %h)",
             what,
             x,
             y,
             written ? $sformatf(
                 "holds %h", value
             ) : "never written",
             want[y*w+x],
             provisional[y*w+x]
             ));
      else errors++;
    end
  end
  if (shown > 0) $display("[%0d] %s: %0d final-image faults", cycle, what, shown);
  relabel_images++;
  relabel_pixels += longint'(rows) * w;
endfunction

// Bus accesses of a job against the counts the specification gives
function automatic void relabel_check_access(usk_tb_frame job);
  string           what;
  longint unsigned rows;
  longint unsigned beats_per_row;
  longint unsigned ids;
  what          = relabel_what(job);
  rows          = job.model.frame_end.last_row + 1;
  beats_per_row = (job.width + 7) / 8;
  ids           = job.ids_seen;
  if (job.relabel_outcome == RL_DONE) begin
    if (mem.areas[job.remap_area].read_beats != (ids + 7) / 8)
      fail($sformatf(
           "%s: %0d remap beats read for %0d IDs, expected %0d",
           what,
           mem.areas[job.remap_area].read_beats,
           ids,
           (ids + 7) / 8
           ));
    if (mem.areas[job.limg_area].read_beats != rows * beats_per_row)
      fail($sformatf(
           "%s: %0d label-image beats read, expected %0d",
           what,
           mem.areas[job.limg_area].read_beats,
           rows * beats_per_row
           ));
    if (mem.areas[job.final_area].write_beats != rows * beats_per_row)
      fail($sformatf(
           "%s: %0d final-image beats written, expected %0d",
           what,
           mem.areas[job.final_area].write_beats,
           rows * beats_per_row
           ));
  end
  if (job.relabel_outcome == RL_INVALID || job.relabel_outcome == RL_DROPPED ||
      job.relabel_queued_aborted) begin
    if (mem.areas[job.limg_area].reads != 0 || mem.areas[job.remap_area].reads != 0 ||
        mem.areas[job.final_area].bursts != 0)
      fail($sformatf(
           "%s: ended %s after %0d image reads, %0d remap reads and %0d final writes",
           what,
           relabel_outcome_str(
               job.relabel_outcome
           ),
           mem.areas[job.limg_area].reads,
           mem.areas[job.remap_area].reads,
           mem.areas[job.final_area].bursts
           ));
  end
endfunction

// No relabel address from 16 cycles after the later frame's first burst
// until the aborted job ends. The end is seen by polling, so the last cycles
// before it are left out, in which the next job may start.
function automatic void relabel_check_abort(usk_tb_frame job);
  longint unsigned first;
  longint unsigned hit   [2];
  int              late;
  hit[0] = mem.areas.exists(job.relabel_overwriter.limg_area) ?
      mem.areas[job.relabel_overwriter.limg_area].first_aw : 0;
  hit[1] = mem.areas.exists(job.relabel_overwriter.remap_area) ?
      mem.areas[job.relabel_overwriter.remap_area].first_aw : 0;
  first = 0;
  foreach (hit[k]) if (hit[k] != 0 && (first == 0 || hit[k] < first)) first = hit[k];
  if (first == 0 || job.relabel_end_time < first + ABORT_CYCLES + 40) return;
  late = mem.relabel_addresses_between(
      first + ABORT_CYCLES,
      job.relabel_end_time - 40,
      '{job.limg_area, job.remap_area},
      job.final_area
  );
  if (late != 0)
    fail($sformatf(
         "%s: %0d relabel addresses after cycle %0d, %0d cycles past the overwrite",
         relabel_what(
             job
         ),
         late,
         first + ABORT_CYCLES,
         ABORT_CYCLES
         ));
endfunction

// Error log entry of an outcome
function automatic void relabel_expect_log(usk_tb_frame job, int outcome);
  case (outcome)
    RL_DROPPED: expect_error(ERR_RELABEL_DROP, job.camera, job.seq, 0);
    RL_ABORTED: expect_error(ERR_RELABEL_ABORT, job.camera, job.seq, 0);
    RL_READ_ERROR:
    expect_error(ERR_RELABEL_READ, job.camera, job.seq, job.relabel_resp, 0, job.relabel_resp == 0);
    RL_WRITE_ERROR:
    expect_error(ERR_RELABEL_WRITE, job.camera, job.seq, job.relabel_resp, 0,
                 job.relabel_resp == 0);
    default: ;
  endcase
endfunction

// A job is judged once its frame is published and its end is seen
function automatic void relabel_try(usk_tb_frame job);
  string what;
  int    outcome;
  if (!job.relabel_published || !job.relabel_ended || job.relabel_checked) return;
  job.relabel_checked = 1;
  what                = relabel_what(job);
  outcome             = job.relabel_outcome;
  if (outcome >= 0 && !job.relabel_allowed[outcome])
    fail($sformatf(
         "%s: ended %s, expected %s",
         what,
         relabel_outcome_str(
             outcome
         ),
         relabel_allowed_str(
             job.relabel_allowed
         )
         ));

  // An end that the status did not show stands for the one allowed outcome
  if (outcome == -2 && $countones(job.relabel_allowed) == 1)
    for (int k = 0; k < RL_OUTCOMES; k++) if (job.relabel_allowed[k]) outcome = k;
  if (outcome >= 0) begin
    job.relabel_outcome = outcome;
    relabel_seen[outcome]++;
    relabel_expect_log(job, outcome);
    relabel_check_access(job);
    u_cover.relabel_outcome(outcome, job.width);
  end
  if (outcome == RL_DONE) relabel_check_image(job);
  if (outcome == RL_ABORTED && job.relabel_overwriter != null) relabel_check_abort(job);
  mem.release_area(job.limg_area);
  mem.release_area(job.remap_area);
  mem.release_area(job.final_area);
endfunction

// The scoreboard has matched the frame's records and label image
function automatic void relabel_published(usk_tb_frame job, input usk_ref_comp_t recs[$],
                                          input usk_ref_end_t seen);
  job.published         = recs;
  job.ids_seen          = seen.ids;
  job.relabel_published = 1;
  // The frame-end record decides between a final image and a report, except
  // in a poisoned frame, whose job must report the label image invalid
  if (job.limg_poisoned) begin
    job.relabel_allowed[RL_DONE]    = 0;
    job.relabel_allowed[RL_INVALID] = 1;
  end else if (seen.status[ST_LABEL_IMAGE]) job.relabel_allowed[RL_INVALID] = 0;
  else if (job.relabel_allowed[RL_DONE]) begin
    job.relabel_allowed[RL_DONE]    = 0;
    job.relabel_allowed[RL_INVALID] = 1;
  end
  relabel_try(job);
endfunction

function automatic void relabel_mark_ended(usk_tb_frame job, int outcome);
  job.relabel_ended    = 1;
  job.relabel_outcome  = outcome;
  job.relabel_end_time = cycle;
  if (mem.areas.exists(job.final_area)) begin
    if (mem.areas[job.final_area].outstanding != 0)
      fail($sformatf(
           "%s: ended %s with %0d final-image bursts unanswered",
           relabel_what(
               job
           ),
           relabel_outcome_str(
               outcome
           ),
           mem.areas[job.final_area].outstanding
           ));
    mem.areas[job.final_area].closed = 1;
  end
  relabel_try(job);
endfunction

// A status naming a job ends it. A job that is not dropped also ends every
// earlier job of the camera still open, because jobs end in queue order and
// a drop ends at once.
function automatic void relabel_ended(int c, int seq, int outcome);
  usk_tb_frame job;
  usk_tb_frame jobs[int];
  if (!relabel_jobs[c].exists(seq)) begin
    fail($sformatf("camera %0d: RELABEL_STATUS names seq %0d, which has no job", c, seq));
    return;
  end
  job = relabel_jobs[c][seq];
  if (job.relabel_ended) begin
    fail($sformatf("%s: ended twice", relabel_what(job)));
    return;
  end
  if (!job.relabel_published && outcome != RL_DROPPED)
    $display(
        "[%0d] %s: ended %s before the scoreboard saw its frame",
        cycle,
        relabel_what(
            job
        ),
        relabel_outcome_str(
            outcome
        )
    );
  jobs = relabel_jobs[c];
  if (outcome != RL_DROPPED)
    foreach (jobs[k])
    if (k < seq && !jobs[k].relabel_ended && jobs[k].relabel_published)
      relabel_mark_ended(jobs[k], -2);
  relabel_mark_ended(job, outcome);
endfunction

// Poll RELABEL_STATUS of one camera, clearing the relabel interrupt cause
task automatic relabel_watch(int c);
  logic [31:0] data;
  logic [31:0] last;
  logic [31:0] after;
  logic [31:0] irq;
  bit          cleared;
  relabel_watching[c] = 1;
  cleared             = 0;
  apb.rd(cam_reg(c, RELABEL_STATUS), last);
  while (!relabel_watch_stop) begin
    repeat (4) @(posedge clk);
    if (!rst_n) continue;
    apb.rd(cam_reg(c, RELABEL_STATUS), data);
    if (data == last) continue;
    if (data[31:19] != 0 || data[18:16] == 0 || data[18:16] > 6)
      fail($sformatf("camera %0d: RELABEL_STATUS reads %h", c, data));
    apb.rd(cam_reg(c, CAM_IRQ), irq);
    if (!irq[IRQ_RELABEL] && !cleared)
      fail($sformatf("camera %0d: RELABEL_STATUS %h without CAM_IRQ.RELABEL", c, data));
    apb.wr(cam_reg(c, CAM_IRQ), 32'(1) << IRQ_RELABEL);

    // A job that ended after the cause was read had it cleared by the write,
    // so its status is not held to the cause
    apb.rd(cam_reg(c, RELABEL_STATUS), after);
    cleared = (after != data);
    relabel_ended(c, int'(data[15:0]), int'(data[18:16]));
    last = data;
    progress();
  end
  relabel_watching[c] = 0;
endtask

task automatic relabel_start();
  if (!RELABEL_BUILT) return;
  mem.relabel_id     = RELABEL_AXI_ID;
  mem.read_id        = RELABEL_AXI_ID;
  relabel_watch_stop = 0;
  for (int c = 0; c < CAMERAS; c++) begin
    automatic int cc = c;
    if (relabel_watching[cc]) continue;
    fork
      relabel_watch(cc);
    join_none
  end
endtask

task automatic relabel_stop();
  relabel_watch_stop = 1;
  while (relabel_watching[0] || relabel_watching[1] || relabel_watching[2] || relabel_watching[3])
    @(posedge clk);
endtask

function automatic int relabel_open();
  int open;
  open = 0;
  for (int c = 0; c < CAMERAS; c++) begin
    usk_tb_frame jobs[int];
    jobs = relabel_jobs[c];
    foreach (jobs[k]) if (jobs[k].relabel_published && !jobs[k].relabel_ended) open++;
  end
  return open;
endfunction

// Wait until every published job has ended. Once the queue is seen empty,
// a job still open ended between two polls of its status.
task automatic relabel_drain(longint unsigned limit, string what);
  logic [31:0] status;
  progress();
  while (relabel_open() > 0) begin
    repeat (50) @(posedge clk);
    apb.rd(REG_STATUS, status);
    if (status[6:4] == 0) begin
      // The watchers poll each status within a few dozen cycles, so a job
      // still open after that ended between two of their polls
      repeat (300) @(posedge clk);
      for (int c = 0; c < CAMERAS; c++) begin
        usk_tb_frame jobs[int];
        jobs = relabel_jobs[c];
        foreach (jobs[k])
        if (jobs[k].relabel_published && !jobs[k].relabel_ended) begin
          $display("[%0d] %s: %s ended between two polls", cycle, what, relabel_what(jobs[k]));
          relabel_mark_ended(jobs[k], -2);
        end
      end
    end
    if (cycle - last_progress > limit) begin
      for (int c = 0; c < CAMERAS; c++) begin
        usk_tb_frame jobs[int];
        jobs = relabel_jobs[c];
        foreach (jobs[k])
        if (jobs[k].relabel_published && !jobs[k].relabel_ended)
          fail($sformatf("%s: %s never ended, STATUS %h", what, relabel_what(jobs[k]), status));
      end
      break;
    end
  end

  // A frame never published queues no job and writes no final image
  for (int c = 0; c < CAMERAS; c++) begin
    usk_tb_frame jobs[int];
    jobs = relabel_jobs[c];
    foreach (jobs[k]) begin
      if (jobs[k].relabel_published) continue;
      if (jobs[k].relabel_ended)
        fail($sformatf(
             "%s: %s ended %s, but its frame was never published",
             what,
             relabel_what(
                 jobs[k]
             ),
             relabel_outcome_str(
                 jobs[k].relabel_outcome
             )
             ));
      if (mem.areas.exists(jobs[k].final_area)) begin
        if (mem.areas[jobs[k].final_area].bursts != 0)
          fail($sformatf(
               "%s: %s wrote %0d final-image bursts without a published frame",
               what,
               relabel_what(
                   jobs[k]
               ),
               mem.areas[jobs[k].final_area].bursts
               ));
        mem.areas[jobs[k].final_area].closed = 1;
      end
    end
    relabel_jobs[c].delete();
  end
endtask

// ===========================================================================
// Stimulus helpers
// ===========================================================================
// Random backpressure and latency on all five channels until stopped
task automatic relabel_bus_noise(int unsigned low);
  relabel_bus_stop = 0;
  fork
    while (!relabel_bus_stop) begin
      set_backpressure($urandom_range(100, low), $urandom_range(100, low), $urandom_range(100, low),
                       1, $urandom_range(40, 2));
      mem.ar_ready_percent = $urandom_range(100, low);
      mem.r_valid_percent  = $urandom_range(100, low);
      mem.read_latency_min = 1;
      mem.read_latency_max = $urandom_range(60, 2);
      repeat ($urandom_range(800, 100)) @(posedge clk);
    end
  join_none
endtask

task automatic relabel_bus_quiet();
  relabel_bus_stop = 1;
  set_backpressure(100, 100, 100, 2, 12);
  mem.ar_ready_percent = 100;
  mem.r_valid_percent  = 100;
  mem.read_latency_min = 2;
  mem.read_latency_max = 12;
endtask

function automatic usk_ref_ctx relabel_ctx(int unsigned width, int unsigned height, bit relabel);
  usk_ref_ctx ctx;
  ctx             = make_ctx(width, height);
  ctx.label_image = LIMG_BUILT;
  ctx.relabel     = relabel;
  return ctx;
endfunction

// A frame of random content on a camera, in a set of its own
task automatic relabel_send(int c, int s, usk_ref_ctx ctx, int pattern, string name,
                            output usk_tb_frame job, input int unsigned allowed = 0);
  if (selected[c] == s) wait_committed(c);
  program_set(c, s, ctx);
  select_set(c, s);
  job = new_frame(c, s);
  case (pattern)
    0:       job.fill_random(30);
    1:       job.fill_blobs(1 + job.width * job.height / 30);
    2:       job.fill_checker();
    3:       job.fill_spiral();
    4:       job.fill_u_recycle();
    5:       job.fill_comb();
    6:       job.fill_random(8);
    default: job.fill_random(0);
  endcase
  job.hblank_min      = 32;
  job.hblank_max      = 80;
  job.vblank          = $urandom_range(120, 20);
  job.relabel_allowed = allowed;
  job.name            = $sformatf("%s %0dx%0d pattern %0d", name, job.width, job.height, pattern);
  send(job);
endtask

// Jobs left at the end of any test
task automatic relabel_final();
  relabel_drain(400_000, "end");
  if (relabel_images > 0)
    $display(
        "[%0d] %0d final images checked, %0d pixels, %0d jobs done, %0d dropped",
        cycle,
        relabel_images,
        relabel_pixels,
        relabel_seen[RL_DONE],
        relabel_seen[RL_DROPPED]
    );
endtask

// Relabel on where the label image is, as +relabel= says, else off
function automatic bit relabel_pick(bit label_image);
  int mode;
  if (!RELABEL_BUILT || !label_image) return 0;
  if (!$value$plusargs("relabel=%d", mode)) return 0;
  if (mode == 2) return 1'($urandom_range(1, 0));
  return mode != 0;
endfunction

task automatic relabel_wait_end(usk_tb_frame job, longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  while (!job.relabel_ended) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("%s: %s not ended after %0d cycles", what, relabel_what(job), limit));
      return;
    end
  end
endtask

// Ended and checked, so its areas may be written again
task automatic relabel_wait_checked(usk_tb_frame job, longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  while (!job.relabel_checked) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("%s: %s not checked after %0d cycles", what, relabel_what(job), limit));
      return;
    end
  end
endtask

task automatic relabel_wait_published(usk_tb_frame job, longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  while (!job.relabel_published) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("%s: %s not published after %0d cycles", what, job.name, limit));
      return;
    end
  end
endtask

// Wait for the first write of a frame's label image or remap table
task automatic relabel_wait_written(usk_tb_frame job, longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  while (!(mem.areas.exists(
      job.limg_area
  ) && mem.areas[job.limg_area].bursts > 0 || mem.areas.exists(
      job.remap_area
  ) && mem.areas[job.remap_area].bursts > 0)) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("%s: %s wrote no label image after %0d cycles", what, job.name, limit));
      return;
    end
  end
endtask

function automatic void relabel_fix(int c, longint unsigned image, longint unsigned remap,
                                    longint unsigned final_image, longint unsigned stride);
  relabel_fixed_image[c]  = image;
  relabel_fixed_remap[c]  = remap;
  relabel_fixed_final[c]  = final_image;
  relabel_fixed_stride[c] = stride;
endfunction

function automatic void relabel_unfix();
  for (int c = 0; c < CAMERAS; c++) relabel_fix(c, 0, 0, 0, 0);
endfunction

task automatic relabel_end(string what);
  for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
  wait_done(400_000, what);
  relabel_drain(400_000, what);
  relabel_bus_quiet();
  relabel_unfix();
  check_error_log(what);
  $display(
      "[%0d] %s: %0d final images checked, %0d pixels, done %0d aborted %0d bus error %0d invalid %0d dropped %0d",
      cycle, what, relabel_images, relabel_pixels, relabel_seen[RL_DONE], relabel_seen[RL_ABORTED],
      relabel_seen[RL_READ_ERROR] + relabel_seen[RL_WRITE_ERROR], relabel_seen[RL_INVALID],
      relabel_seen[RL_DROPPED]);
endtask

// ===========================================================================
// 1 one camera, two areas in turn
// ===========================================================================
// Firmware alternates two areas and sends a frame only when the job of the
// frame two back, which used the same area, has ended
task automatic test_relabel_alternate();
  int              frames;
  longint unsigned stride;
  longint unsigned image      [2];
  longint unsigned remap      [2];
  longint unsigned final_image[2];
  usk_tb_frame     jobs       [$];
  usk_ref_ctx      ctx;

  frames = 12;
  void'($value$plusargs("frames=%d", frames));
  relabel_start();
  stride = 2 * 256 + 64;
  for (int a = 0; a < 2; a++) begin
    image[a]       = limg_alloc(0, stride * 48);
    remap[a]       = limg_alloc(0, REMAP_BYTES);
    final_image[a] = limg_alloc(0, (stride + 64) * 48);
  end
  relabel_bus_noise(40);
  for (int k = 0; k < frames; k++) begin
    usk_tb_frame job;
    if (k >= 2) relabel_wait_checked(jobs[k-2], 400_000, "relabel_alternate");
    relabel_fix(0, image[k%2], remap[k%2], final_image[k%2], stride);
    ctx          = relabel_ctx($urandom_range(256, 4), $urandom_range(48, 1), 1);
    ctx.area_min = $urandom_range(2, 0);
    if (k % 5 == 4) ctx.border_remove = 1;
    if (k == 5) begin
      // A short line cuts the frame, so the pass ends at its last row
      ctx.width  = 200;
      ctx.height = 40;
      if (selected[0] == 1 + k % 2) wait_committed(0);
      program_set(0, 1 + k % 2, ctx);
      select_set(0, 1 + k % 2);
      job = new_frame(0, 1 + k % 2);
      job.fill_blobs(60);
      job.fault       = FAULT_SHORT;
      job.fault_row   = 23;
      job.fault_beats = 17;
      job.name        = "alternate, cut by a short line";
      send(job);
    end else relabel_send(0, 1 + k % 2, ctx, k % 8, "alternate", job);
    jobs.push_back(job);
  end
  relabel_end("relabel_alternate");
  if (relabel_seen[RL_DONE] != frames)
    fail($sformatf("relabel_alternate: %0d of %0d jobs done", relabel_seen[RL_DONE], frames));
endtask

// ===========================================================================
// 2 four cameras back to back, relabeling in some sets
// ===========================================================================
task automatic test_relabel_cams();
  int frames;
  int active;
  frames = 6;
  void'($value$plusargs("frames=%d", frames));
  relabel_start();
  relabel_bus_noise(50);
  active = CAMERAS;
  for (int c = 0; c < CAMERAS; c++) begin
    automatic int cc = c;
    fork
      begin
        for (int k = 0; k < frames; k++) begin
          usk_ref_ctx  ctx;
          usk_tb_frame job;
          ctx =
              relabel_ctx($urandom_range(160, 4), $urandom_range(24, 1), 1'($urandom_range(1, 0)));
          if ($urandom_range(3, 0) == 0) ctx.label_image = 0;
          ctx.area_min = $urandom_range(1, 0);
          relabel_send(cc, 1 + k % 7, ctx, $urandom_range(6, 0), "cams", job,
                       (1 << RL_DONE) | (1 << RL_DROPPED));
        end
        active--;
      end
    join_none
  end
  while (active > 0) @(posedge clk);
  relabel_end("relabel_cams");
endtask

// ===========================================================================
// 3 full job queue
// ===========================================================================
// Reads are held, so the first job stays running while later frames of two
// cameras are published. The queue takes the next ones and drops the rest.
task automatic test_relabel_queue();
  usk_tb_frame        jobs           [$];
  usk_ref_ctx         ctx;
  logic        [31:0] drops          [2];
  int                 expected_drops;

  relabel_start();
  mem.ar_ready_percent = 0;
  for (int k = 0; k < RELABEL_QUEUE + 3; k++) begin
    usk_tb_frame job;
    int          c;
    c   = k % 2;
    ctx = relabel_ctx($urandom_range(64, 8), $urandom_range(8, 2), 1);
    relabel_send(c, 1 + k % 3, ctx, 1, "queue", job,
                 k < RELABEL_QUEUE ? 1 << RL_DONE : 1 << RL_DROPPED);
    // Each frame is published before the next one starts
    relabel_wait_published(job, 200_000, "relabel_queue");
    jobs.push_back(job);
  end
  expected_drops = 3;
  repeat (200) @(posedge clk);
  expect_reg(REG_STATUS, 32'h70, RELABEL_QUEUE << 4, "STATUS jobs held with reads held");
  apb.rd(cam_reg(0, RELABEL_DROPS), drops[0]);
  apb.rd(cam_reg(1, RELABEL_DROPS), drops[1]);
  if (drops[0] + drops[1] != expected_drops)
    fail($sformatf(
         "relabel_queue: RELABEL_DROPS read %0d and %0d with reads held, expected %0d in all",
         drops[0],
         drops[1],
         expected_drops
         ));
  apb.wr(cam_reg(0, RELABEL_DROPS), 0);
  expect_reg(cam_reg(0, RELABEL_DROPS), '1, 0, "RELABEL_DROPS after a write");
  expect_reg(cam_reg(1, RELABEL_DROPS), '1, drops[1], "RELABEL_DROPS of the other camera");
  mem.ar_ready_percent = 100;
  relabel_end("relabel_queue");
endtask

// ===========================================================================
// 4 review case E1: one area reused by the next frame
// ===========================================================================
task automatic test_relabel_reuse();
  longint unsigned stride;
  longint unsigned image;
  longint unsigned remap;
  usk_tb_frame     first;
  usk_tb_frame     second;
  usk_tb_frame     other;
  usk_ref_ctx      ctx;
  longint unsigned stalls;

  relabel_start();
  stride               = 2 * 128;
  image                = limg_alloc(0, stride * 32);
  remap                = limg_alloc(0, REMAP_BYTES);

  // Back to back at one base: the second frame writes row 0 before the
  // first is published, so the first job is queued aborted
  mem.ar_ready_percent = 0;
  relabel_fix(0, image, remap, 0, stride);
  ctx = relabel_ctx(128, 32, 1);
  relabel_send(0, 1, ctx, 1, "reused, back to back", first, 1 << RL_ABORTED);
  first.limg_overwritten = 1;
  relabel_send(0, 1, ctx, 1, "reusing, back to back", second);
  second.limg_overwritten  = 1;
  first.relabel_overwriter = second;
  relabel_wait_published(second, 200_000, "relabel_reuse");
  mem.ar_ready_percent = 100;
  relabel_wait_end(second, 400_000, "relabel_reuse");
  if (first.relabel_outcome == RL_ABORTED) u_cover.relabel_case(RELABEL_ABORT_QUEUED);

  // A running job: the reads crawl, and the next frame writes over its rows
  mem.ar_ready_percent = 10;
  mem.r_valid_percent  = 5;
  relabel_send(0, 2, ctx, 0, "reused while running", first, 1 << RL_ABORTED);
  first.limg_overwritten = 1;
  relabel_wait_published(first, 200_000, "relabel_reuse");
  while (mem.areas[first.limg_area].reads == 0) @(posedge clk);
  stalls = cam_stalls(0);
  relabel_send(0, 3, ctx, 1, "reusing a running job's area", second);
  first.relabel_overwriter = second;
  relabel_wait_end(first, 400_000, "relabel_reuse");
  if (second.limg_area >= 0 && mem.areas[second.limg_area].bursts == 0)
    fail("relabel_reuse: the job ended before the next frame wrote over it, test too weak");
  else if (first.relabel_outcome == RL_ABORTED) u_cover.relabel_case(RELABEL_ABORT_RUNNING);
  mem.ar_ready_percent = 100;
  mem.r_valid_percent  = 100;
  wait_sent(second, 200_000, "relabel_reuse");
  if (cam_stalls(0) != stalls)
    fail($sformatf(
         "relabel_reuse: %0d input stall cycles while an aborted job read the area",
         cam_stalls(
             0
         ) - stalls
         ));
  relabel_wait_end(second, 400_000, "relabel_reuse");

  // A queued job behind another camera's slow one
  mem.ar_ready_percent = 0;
  relabel_unfix();
  ctx = relabel_ctx(96, 16, 1);
  relabel_send(1, 1, ctx, 1, "ahead in the queue", other);
  relabel_wait_published(other, 200_000, "relabel_reuse");
  relabel_fix(0, image, remap, 0, stride);
  ctx = relabel_ctx(128, 32, 1);
  relabel_send(0, 4, ctx, 1, "reused while queued", first, 1 << RL_ABORTED);
  first.limg_overwritten       = 1;
  first.relabel_queued_aborted = 1;
  relabel_wait_published(first, 200_000, "relabel_reuse");
  relabel_send(0, 4, ctx, 1, "reusing a queued job's area", second);
  first.relabel_overwriter = second;
  relabel_wait_written(second, 200_000, "relabel_reuse");
  mem.ar_ready_percent = 100;
  relabel_end("relabel_reuse");
endtask

// ===========================================================================
// 5 review case E2: overlapping and shared areas
// ===========================================================================
// The first job is held at its reads while the second frame writes, then
// released. Only an overlap of the ranges a job reads aborts it.
task automatic relabel_overlap_case(string name, int c2, longint signed image_offset,
                                    bit share_remap, bit image_on_remap, bit aborts);
  longint unsigned stride;
  longint unsigned image;
  longint unsigned remap;
  longint unsigned second_image;
  longint unsigned second_remap;
  usk_tb_frame     first;
  usk_tb_frame     second;
  usk_ref_ctx      ctx;
  int unsigned     height;

  height               = 24;
  stride               = 2 * 192 + 128;
  // Room for six images, so a later image shifted by up to two and a half
  // images stays clear of the next area
  image                = limg_alloc(0, stride * height * 6) + 2 * stride * height;
  remap                = limg_alloc(0, 2 * REMAP_BYTES);
  mem.ar_ready_percent = 0;
  relabel_unfix();
  relabel_fix(0, image, remap, 0, stride);
  ctx = relabel_ctx(192, height, 1);
  relabel_send(0, 5, ctx, 1, {name, ", first"}, first, aborts ? 1 << RL_ABORTED : 1 << RL_DONE);
  first.limg_overwritten = aborts;
  relabel_wait_published(first, 200_000, name);

  second_image = image + image_offset;
  if (image_on_remap) second_image = remap;
  second_remap = share_remap ? remap : limg_alloc(c2, REMAP_BYTES);
  relabel_fix(c2, second_image, second_remap, 0, stride);
  ctx = relabel_ctx(192, height, 1);
  relabel_send(c2, 6, ctx, 1, {name, ", second"}, second);
  if (aborts) first.relabel_overwriter = second;
  relabel_wait_written(second, 200_000, name);
  wait_sent(second, 200_000, name);
  repeat (400) @(posedge clk);
  mem.ar_ready_percent = 100;
  relabel_wait_end(first, 400_000, name);
  relabel_wait_end(second, 400_000, name);
  if (first.relabel_outcome == (aborts ? RL_ABORTED : RL_DONE)) begin
    if (!aborts) u_cover.relabel_case(RELABEL_ADJACENT_KEPT);
    else if (share_remap) u_cover.relabel_case(RELABEL_SHARED_REMAP);
    else if (image_on_remap) u_cover.relabel_case(RELABEL_IMAGE_ON_REMAP);
    else if (c2 != 0) u_cover.relabel_case(RELABEL_OTHER_CAMERA);
  end
  relabel_unfix();
  wait_done(200_000, name);
endtask

task automatic test_relabel_overlap();
  longint signed rows;
  relabel_start();
  rows = 24 * (2 * 192 + 128);
  relabel_overlap_case("image half a frame on", 0, rows / 2, 0, 0, 1);
  relabel_overlap_case("image one row before", 0, -rows + 512, 0, 0, 1);
  relabel_overlap_case("image right after", 0, rows, 0, 0, 0);
  relabel_overlap_case("image right before", 0, -rows, 0, 0, 0);
  relabel_overlap_case("shared remap table", 0, 3 * rows / 2 + 1024, 1, 0, 1);
  relabel_overlap_case("image over the remap table", 0, 0, 0, 1, 1);
  relabel_overlap_case("other camera over the image", 2, rows / 4, 0, 0, 1);
  relabel_end("relabel_overlap");
endtask

// ===========================================================================
// 6 review case E3: IDs of one bank, relabel rate
// ===========================================================================
// One-pixel teeth on even columns. In beat b the tooth of lane j starts on
// row j, so its ID is j W / 8 + b and the four IDs of every beat share their
// low log2(W / 8) bits.
function automatic void relabel_same_bank(usk_tb_frame job);
  job.clear();
  for (int x = 0; x < int'(job.width); x += 2)
  for (int y = (x % 8) / 2; y < int'(job.height); y++) job.mark(x, y);
endfunction

// Cycle of the first read of a row of a job's label image
task automatic relabel_row_read(usk_tb_frame job, int row, output longint unsigned when);
  longint unsigned addr;
  addr = job.limg_base + longint'(row) * job.limg_stride;
  when = 0;
  while (when == 0) begin
    @(posedge clk);
    if (m_axi_arvalid && m_axi_arready && m_axi_araddr == addr) when = cycle;
  end
endtask

task automatic test_relabel_bank();
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  int              height;
  int              margin;
  real             rate;
  real             overall;
  longint unsigned first;
  longint unsigned last;
  longint unsigned start;
  longint unsigned load;

  height = 64;
  margin = 8;
  void'($value$plusargs("bank_height=%d", height));
  relabel_start();
  program_ring(0, {8'h30, 32'h0}, 8192);
  for (int p = 0; p < 2; p++) begin
    ctx = relabel_ctx(1024, height, 1);
    if (selected[0] == 1 + p) wait_committed(0);
    program_set(0, 1 + p, ctx);
    select_set(0, 1 + p);
    job = new_frame(0, 1 + p);
    if (p == 0) relabel_same_bank(job);
    else job.fill_random(50);
    job.name = p == 0 ? "teeth of one bank" : "random half";
    send(job);

    // Steady rate between the reads of two rows, away from the pass's ends
    fork
      relabel_row_read(job, margin, first);
      relabel_row_read(job, height - margin, last);
    join
    relabel_wait_end(job, 1_000_000, "relabel_bank");
    start   = mem.areas[job.limg_area].first_read;
    load    = mem.areas[job.remap_area].first_read;
    rate    = real'(job.width * (height - 2 * margin)) / real'(last - first);
    overall = real'(job.width * job.height) / real'(mem.areas[job.final_area].last_resp - start);
    $display(
        "[%0d] relabel_bank %s %0dx%0d: %0d IDs, table read in %0d cycles, %0.3f pixels per clock over rows %0d to %0d, %0.3f over the pass to its last response",
        cycle, job.name, job.width, job.height, job.model.min_ids, start - load, rate, margin,
        height - margin - 1, overall);
    if (rate < 4.0)
      fail($sformatf("relabel_bank %s: %0.3f pixels per clock, target at least 4", job.name, rate));
    else if (p == 0 && job.relabel_outcome == RL_DONE) u_cover.relabel_case(RELABEL_SAME_BANK);
    wait_done(100_000, "relabel_bank");
  end
  relabel_end("relabel_bank");
endtask

// ===========================================================================
// 7 review case E4: relabeling under full-rate labeling
// ===========================================================================
// Frames of 8,192 pixels back to back with the label image on, first with
// relabeling off and then with each frame relabeled while the next one is
// labeled. The patterns leave out the two-sided comb and empty rows, which
// stall the label image on their own. Neither pass may stall the input, and
// every record is held to the latency bound.
//
// The spiral's last row ends about 512 components, which complete within
// one line. When a frame follows, its label image shares that line with
// them and the records exceed the bus, so only +frames=3, which leaves the
// spiral last and followed by idle, stays inside the latency condition.
task automatic test_relabel_rate();
  int              height;
  int              frames;
  int unsigned     bound;
  usk_ref_ctx      ctx;
  longint unsigned stalls    [2];
  longint unsigned latency   [2];
  usk_tb_frame     jobs      [$];
  longint unsigned mark;
  string           per_frame;

  height = 16;
  frames = 4;
  void'($value$plusargs("rate_height=%d", height));
  void'($value$plusargs("frames=%d", frames));
  relabel_start();
  set_backpressure(70, 70, 70, 2, 40);
  program_ring(0, {8'h30, 32'h0}, 16384);
  measure_latency    = 1;
  encoder_beat_times = 1;
  bound              = 2 * (MAX_WIDTH / 4 + 32) + 256;
  for (int on = 0; on < 2; on++) begin
    stalls[on] = cam_stalls(0);
    for (int k = 0; k < frames; k++) begin
      usk_tb_frame job;
      ctx = relabel_ctx(MAX_WIDTH, height, on);
      program_set(0, 1 + k % 4, ctx);
      select_set(0, 1 + k % 4);
      job = new_frame(0, 1 + k % 4);
      case (k % 4)
        0:       rate_comb(job);
        1:       rate_checker(job);
        2:       job.fill_spiral();
        default: job.fill_blobs(MAX_WIDTH * height / 400);
      endcase
      job.hblank_min = 32;
      job.hblank_max = 32;
      job.vblank     = 64;
      job.name       = $sformatf("full rate frame %0d, relabel %0d", k, on);
      send(job);
      jobs.push_back(job);
    end

    // Stalls while each frame is taken
    per_frame = "";
    mark      = stalls[on];
    foreach (jobs[k]) begin
      wait_sent(jobs[k], longint'(height) * (MAX_WIDTH / 4 + 64) * 4 + 400_000, "relabel_rate");
      per_frame = {per_frame, $sformatf(" %0d", cam_stalls(0) - mark)};
      mark      = cam_stalls(0);
    end
    jobs.delete();
    wait_done(longint'(frames) * height * (MAX_WIDTH / 4 + 64) + 400_000, "relabel_rate");
    stalls[on]  = cam_stalls(0) - stalls[on];
    latency[on] = latency_max;
    $display(
        "[%0d] relabel_rate: %0d frames of %0dx%0d, relabel %0d: %0d input stall cycles (by frame%s), latency max %0d mean %0d against %0d (%0d from the run encoder input)",
        cycle, frames, MAX_WIDTH, height, on, stalls[on], per_frame, latency_max,
        latency_count ? latency_sum / latency_count : 0, bound, encoder_latency_max);
    foreach (frame_latency_max[key]) begin
      $display(
          "[%0d] relabel_rate: relabel %0d, seq %0d: latency max %0d, component ending at (%0d, %0d)",
          cycle, on, key % 65536, frame_latency_max[key], frame_latency_pixel[key] % MAX_WIDTH,
          frame_latency_pixel[key] / MAX_WIDTH);
    end
    frame_latency_max.delete();
    frame_latency_pixel.delete();
    frame_latency_count.delete();
    latency_max         = 0;
    latency_sum         = 0;
    latency_count       = 0;
    encoder_latency_max = 0;
  end
  for (int on = 0; on < 2; on++) begin
    if (stalls[on] != 0)
      miss("stall", $sformatf(
           "relabel_rate: %0d input stall cycles with relabeling %s, none allowed",
           stalls[on],
           on ? "on" : "off"
           ));
    if (latency[on] > bound)
      miss("latency", $sformatf(
           "relabel_rate: a record is written %0d cycles after the input beat that completes its last pixel's windows with relabeling %s, beyond %0d",
           latency[on],
           on ? "on" : "off",
           bound
           ));
  end
  if (stalls[1] == 0) u_cover.relabel_case(RELABEL_FULL_RATE);
  measure_latency    = 0;
  encoder_beat_times = 0;
  relabel_end("relabel_rate");
endtask

// ===========================================================================
// 8 review case E5: bus errors on relabel reads and writes
// ===========================================================================
task automatic relabel_error_case(int c, string where, logic [1:0] resp);
  usk_ref_ctx             ctx;
  usk_tb_frame            job;
  usk_tb_frame            after;
  longint unsigned        addr;
  logic            [31:0] status;

  mem.ar_ready_percent = 0;
  ctx                  = relabel_ctx($urandom_range(200, 64), 12, 1);
  relabel_send(c, 1, ctx, 1, {"bus error on the ", where}, job,
               where == "final write" ? 1 << RL_WRITE_ERROR : 1 << RL_READ_ERROR);
  job.relabel_resp = resp;
  relabel_wait_published(job, 200_000, where);
  case (where)
    "image read": begin
      addr = job.limg_base + 4 * job.limg_stride;
      mem.add_read_error_range(addr, addr + 15, resp, 1);
    end
    "remap read": mem.add_read_error_burst(mem.read_bursts, resp);
    default: begin
      addr = job.final_base + 6 * job.final_stride;
      mem.add_error_range(addr, addr + 15, resp, 1);
    end
  endcase
  mem.ar_ready_percent = 100;
  relabel_wait_end(job, 400_000, where);
  if (job.relabel_outcome == RL_READ_ERROR || job.relabel_outcome == RL_WRITE_ERROR)
    u_cover.relabel_case(
        where == "final write" ?
                         (resp == 2'b10 ? RELABEL_WRITE_SLVERR : RELABEL_WRITE_DECERR) :
                         (resp == 2'b10 ? RELABEL_READ_SLVERR : RELABEL_READ_DECERR));
  for (int k = 0; k < CAMERAS; k++) begin
    apb.rd(cam_reg(k, CAM_STATUS), status);
    if (status[0]) fail($sformatf("relabel error on the %s: camera %0d ring halted", where, k));
  end

  // The ring and the next job carry on
  ctx = relabel_ctx($urandom_range(200, 16), 10, 1);
  relabel_send(c, 2, ctx, 1, {"after the error on the ", where}, after);
  relabel_wait_end(after, 400_000, where);
  mem.clear_error_ranges();
endtask

task automatic test_relabel_errors();
  string wheres[3] = '{"image read", "remap read", "final write"};
  int    c;
  relabel_start();
  c = 0;
  foreach (wheres[k]) begin
    relabel_error_case(c, wheres[k], 2'b10);
    c = (c + 1) % CAMERAS;
    relabel_error_case(c, wheres[k], 2'b11);
    c = (c + 1) % CAMERAS;
  end
  for (int k = 0; k < CAMERAS; k++)
    expect_reg(cam_reg(k, CAM_DROPS), '1, 0, "CAM_DROPS after relabel errors");

  // A response with the relabel ID and no final-image burst outstanding
  while (!(mem.quiet())) @(posedge clk);
  repeat (50) @(posedge clk);
  mem.send_stray(4'(RELABEL_AXI_ID));
  expect_error(ERR_STRAY_RESP, RELABEL_AXI_ID % 4, 0, RELABEL_AXI_ID);
  repeat (200) @(posedge clk);
  relabel_end("relabel_errors");
endtask

// ===========================================================================
// 9 review case E6: invalid label images and the ID limit
// ===========================================================================
// Combs of one-pixel teeth on even columns, each joined by a bar on the row
// below and cut from the next comb by a blank row. Every tooth takes one ID,
// and each comb gives one record, so the frame reaches the ID limit with a
// few records on the bus instead of one per ID.
function automatic void relabel_combs(usk_tb_frame job, longint count);
  int teeth;
  teeth = job.width / 2;
  job.clear();
  for (longint k = 0; k < count; k++) job.mark(2 * (k % teeth), 3 * (k / teeth));
  for (longint g = 0; g * teeth < count; g++) begin
    longint last;
    last = (count - g * teeth < teeth) ? count - g * teeth : teeth;
    for (int x = 0; x <= 2 * (last - 1); x++) job.mark(x, 3 * g + 1);
  end
endfunction

task automatic test_relabel_ids();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  longint      counts[2];
  int          combs;

  relabel_start();
  program_ring(0, {8'h31, 32'h0}, 1024);
  counts = '{LIMG_MAX_IDS, LIMG_MAX_IDS + 1};
  foreach (counts[k]) begin
    combs = int'((counts[k] + MAX_WIDTH / 2 - 1) / (MAX_WIDTH / 2));
    ctx   = relabel_ctx(MAX_WIDTH, 3 * combs - 1, 1);
    if (selected[0] == 1 + k) wait_committed(0);
    program_set(0, 1 + k, ctx);
    select_set(0, 1 + k);
    job = new_frame(0, 1 + k);
    relabel_combs(job, counts[k]);
    job.name = $sformatf("%0d teeth in %0d combs", counts[k], combs);
    send(job);
    if (job.model.min_ids != counts[k] || job.model.max_ids != counts[k])
      fail($sformatf(
           "relabel_ids: %s needs %0d to %0d IDs", job.name, job.model.min_ids, job.model.max_ids));
    if (job.model.kept.size() != combs)
      fail($sformatf("relabel_ids: %s gives %0d records", job.name, job.model.kept.size()));
    wait_done(1_000_000, job.name);
    relabel_wait_end(job, 1_000_000, job.name);
    if (job.relabel_outcome == RL_DONE && counts[k] == LIMG_MAX_IDS)
      u_cover.relabel_case(RELABEL_IDS_AT_LIMIT);
    if (job.relabel_outcome == RL_INVALID && counts[k] > LIMG_MAX_IDS)
      u_cover.relabel_case(RELABEL_IDS_OVER_LIMIT);
  end
  relabel_end("relabel_ids");
endtask

// ===========================================================================
// 10 reset in the middle of a job
// ===========================================================================
task automatic test_relabel_reset();
  usk_ref_ctx         ctx;
  usk_tb_frame        job;
  logic        [31:0] data;
  int                 rounds;

  rounds = 3;
  void'($value$plusargs("rounds=%d", rounds));
  for (int round = 0; round < rounds; round++) begin
    relabel_start();
    mem.r_valid_percent = 20;
    ctx                 = relabel_ctx(256, 32, 1);
    relabel_send(round % CAMERAS, 1, ctx, round % 3, "reset mid-job", job, '1);
    relabel_wait_published(job, 200_000, "relabel_reset");
    while (mem.areas[job.final_area].bursts < 2 + 4 * round) @(posedge clk);
    u_cover.relabel_case(RELABEL_RESET_MID_JOB);
    relabel_stop();
    pause_readers(1);
    rst_n <= 1'b0;
    cams_flush();
    repeat (1 + round) @(posedge clk);
    clear_state();
    for (int c = 0; c < CAMERAS; c++) relabel_jobs[c].delete();
    rst_n <= 1'b1;
    @(posedge clk);

    // The first cycle after reset takes an access, and the job is gone
    apb.rd(cam_reg(round % CAMERAS, RELABEL_STATUS), data);
    if (data !== 0) fail($sformatf("relabel_reset: RELABEL_STATUS %h after reset", data));
    if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0)
      fail("relabel_reset: a bus request right after reset");
    expect_reg(cam_reg(round % CAMERAS, CAM_IRQ), '1, 0, "CAM_IRQ after reset");
    expect_reg(cam_reg(round % CAMERAS, RELABEL_DROPS), '1, 0, "RELABEL_DROPS after reset");
    repeat (200) @(posedge clk);
    if (mem.read_bursts != 0 || !mem.quiet())
      fail($sformatf("relabel_reset: %0d read bursts after reset", mem.read_bursts));
    relabel_bus_quiet();
    program_defaults();
    pause_readers(0);
  end

  // A normal job after the last reset
  relabel_start();
  ctx = relabel_ctx(200, 20, 1);
  relabel_send(1, 2, ctx, 1, "after reset", job);
  relabel_end("relabel_reset");
endtask

// ===========================================================================
// 11 label image of a poisoned frame
// ===========================================================================
// A double-bit error in a feature-store read poisons one record of the
// struck frame. That frame keeps its label image but reports it invalid,
// writes its remap table as 0xFFFF and its relabel job ends INVALID, while
// the frames around it keep their tables and final images. Spaced frames
// find both remap buffers free at commit. Back to back, the next frame
// commits while the struck one still holds its buffer, and a later frame
// takes that buffer again.
localparam int POISON_WIDTH = 512;
localparam int POISON_HEIGHT = 32;

// Arm a double-bit feature-store injection once the frame's input reaches
// a row in its middle, after any earlier one has been applied
task automatic limg_poison_arm(usk_tb_frame job, string what);
  int                     bit_a;
  int                     row;
  int                     bpl;
  logic            [31:0] data;
  longint unsigned        start;

  start = cycle;
  forever begin
    apb.rd(REG_INJECT, data);
    if (!data[0]) break;
    if (cycle - start > 50_000) begin
      fail($sformatf("%s: ARM of the injection before %s still set", what, job.name));
      break;
    end
    repeat (20) @(posedge clk);
  end
  bit_a = $urandom_range(CODEWORD_BITS[MEM_FEATURES] - 1, 0);
  apb.wr(REG_INJECT_BITS, {
         6'b0,
         10'((bit_a + $urandom_range(CODEWORD_BITS[MEM_FEATURES] - 1, 1)) %
             CODEWORD_BITS[MEM_FEATURES]),
         6'b0,
         10'(bit_a)
         });
  row = $urandom_range(POISON_HEIGHT * 5 / 8, POISON_HEIGHT / 4);
  bpl = job.beats_per_line();
  while (!job.started) @(posedge clk);
  while (job.beat_time.size() == 0 || job.beat_time[row*bpl] == 0) @(posedge clk);
  apb.wr(REG_INJECT, {27'b0, 1'b1, 3'(MEM_FEATURES), 1'b1});
  expect_error(ERR_ECC_DOUBLE, job.camera, job.seq, MEM_FEATURES);
  $display("[%0d] %s: injection armed on row %0d of %s", cycle, what, row, job.name);
endtask

task automatic limg_poison_case(string what, int frames, bit [7:0] struck, bit back_to_back,
                                output bit stuck);
  int                 injections;
  int                 checked;
  int                 images;
  int                 done;
  int                 finals;
  usk_ref_ctx         ctx;
  usk_tb_frame        jobs      [$];

  stuck = 0;
  ctx   = relabel_ctx(POISON_WIDTH, POISON_HEIGHT, 1);
  program_set(0, 1, ctx);
  select_set(0, 1);
  apb.wr(REG_ECC_CORR, 0);
  apb.wr(REG_ECC_UNCORR, 0);
  ecc_corrected_seen   = 0;
  ecc_uncorrected_seen = 0;
  poisoned_seen        = 0;
  injections           = 0;
  done                 = 0;
  checked              = frames_checked[0];
  images               = limg_frames;
  finals               = relabel_images;

  // Frames of mixed blobs, every component kept so the poisoned record is seen
  for (int k = 0; k < frames; k++) begin
    usk_tb_frame job;
    job = new_frame(0, 1);
    job.fill_blobs(1 + POISON_WIDTH * POISON_HEIGHT / 80);
    job.hblank_min   = 32;
    job.hblank_max   = 32;
    job.vblank       = back_to_back ? 8 : 40;
    job.ecc_tolerant = 1;
    job.name         = $sformatf("%s frame %0d%s", what, k + 1, struck[k] ? " struck" : "");
    if (struck[k]) begin
      job.inject_memory   = MEM_FEATURES;
      job.inject_double   = 1;
      job.relabel_allowed = 1 << RL_INVALID;
      injections++;
    end else done++;
    send(job);
    jobs.push_back(job);
    if (struck[k]) limg_poison_arm(job, what);
    if (!back_to_back) wait_done(100_000, what);
  end
  wait_done(100_000, what);
  if (!all_done()) begin
    fail($sformatf("%s: frames left on the wire or unpublished, later cases skipped", what));
    stuck = 1;
    return;
  end
  relabel_end(what);

  // One poisoned record in each struck frame, counted once
  expect_reg(REG_INJECT, 32'h1, 0, {what, ": INJECT.ARM"});
  expect_reg(REG_ECC_CORR, '1, 0, {what, ": ECC_CORR"});
  expect_reg(REG_ECC_UNCORR, '1, injections, {what, ": ECC_UNCORR"});
  if (ecc_corrected_seen != 0 || ecc_uncorrected_seen != injections)
    fail($sformatf(
         "%s: frame-end records count %0d corrected and %0d uncorrected errors, expected 0 and %0d",
         what,
         ecc_corrected_seen,
         ecc_uncorrected_seen,
         injections
         ));
  if (poisoned_seen != injections)
    fail($sformatf("%s: %0d poisoned records, expected %0d", what, poisoned_seen, injections));

  // Each frame published, in order, with the outcome its poisoning calls for
  foreach (jobs[k]) begin
    string outcome;
    outcome = relabel_outcome_str(jobs[k].relabel_outcome);
    if (!jobs[k].end_checked) begin
      fail($sformatf("%s: %s never published", what, jobs[k].name));
      continue;
    end
    $display("[%0d] %s: %s, %0d poisoned, status %04h, ids %0d, relabel %s", cycle, what,
             jobs[k].name, jobs[k].poisoned, jobs[k].end_seen.status, jobs[k].end_seen.ids,
             outcome);
    if (struck[k]) begin
      if (jobs[k].poisoned != 1 || !jobs[k].limg_poisoned)
        fail($sformatf("%s: %s holds %0d poisoned records", what, jobs[k].name, jobs[k].poisoned));
      if (jobs[k].end_seen.status[ST_LABEL_IMAGE])
        fail($sformatf("%s: %s has status bit 7 set", what, jobs[k].name));
      if (jobs[k].relabel_outcome != RL_INVALID)
        fail($sformatf("%s: relabel of %s ended %s, expected invalid", what, jobs[k].name, outcome));
    end else begin
      if (!jobs[k].end_seen.status[ST_LABEL_IMAGE])
        fail($sformatf("%s: %s has status bit 7 clear", what, jobs[k].name));
      if (jobs[k].relabel_outcome != RL_DONE)
        fail($sformatf("%s: relabel of %s ended %s, expected done", what, jobs[k].name, outcome));
    end
  end
  // Back to back, each frame is committed once its ninth beat is taken,
  // which must come before the last remap response of the frame ahead
  if (back_to_back)
    for (int k = 1; k < frames; k++)
    if (jobs[k].beat_time.size() < 9 ||
        jobs[k].beat_time[8] >= mem.areas[jobs[k-1].remap_area].last_resp)
      fail($sformatf("%s: %s committed after %s released its remap buffer, test too weak", what,
                     jobs[k].name, jobs[k-1].name));
  if (frames_checked[0] - checked != frames)
    fail($sformatf("%s: %0d frames checked of %0d", what, frames_checked[0] - checked, frames));
  if (limg_frames - images != frames)
    fail($sformatf("%s: %0d label images checked of %0d", what, limg_frames - images, frames));
  if (relabel_images - finals != done)
    fail($sformatf("%s: %0d final images checked of %0d", what, relabel_images - finals, done));
  $display("[%0d] %s: %0d frames, %0d struck, %0d final images checked", cycle, what, frames,
           injections, relabel_images - finals);
endtask

task automatic test_limg_poison();
  string which;
  bit    stuck;
  which = "all";
  void'($value$plusargs("poison_case=%s", which));
  if (!RELABEL_BUILT) begin
    fail("limg_poison: needs a build with the label image and relabeling");
    return;
  end
  relabel_start();
  limg_watch_stop = 0;
  fork
    limg_watch(0);
  join_none
  apb.wr(REG_ERR_IRQ, 3);
  stuck = 0;
  if (which != "all" && which != "spaced" && which != "back" && which != "twice")
    fail($sformatf("limg_poison: no case %s", which));
  if (which == "all" || which == "spaced") limg_poison_case("poison spaced", 3, 8'b010, 0, stuck);
  if (!stuck && (which == "all" || which == "back"))
    limg_poison_case("poison back to back", 4, 8'b0010, 1, stuck);
  if (!stuck && (which == "all" || which == "twice"))
    limg_poison_case("poison twice", 4, 8'b0110, 1, stuck);
  limg_watch_stop = 1;
endtask

// ===========================================================================
// 12 release of a frame inside its start's area pipeline
// ===========================================================================
// The queue turns a frame's first label-image grant into its overwrite area
// over a pipeline of four stages, and a publication that meets the start
// holds it back a cycle. A frame whose only label-image burst is also its
// last write releases its slot six cycles after that grant, so the release
// can overtake its own start. The area of a released frame must then be
// gone, and a later job over it must end done.
int range_window_cycles = 0;
int range_window_releases = 0;

// Cycles in which a start of a released slot is still in the area pipeline,
// and releases that land on a start taken but not yet stored
`ifndef USK_GATE_LEVEL
if (RELABEL_BUILT) begin : g_range_window
  always @(posedge clk) begin
    logic [usk_pkg::SLOTS-1:0]                      started;
    logic [               4:0]                      start;
    logic [               4:0][usk_pkg::SLOT_W-1:0] slot;
    started  = dut.g_relabel.u_relabel.u_queue.started;
    start[0] = dut.g_relabel.u_relabel.u_queue.start_take &&
        !dut.g_relabel.u_relabel.u_queue.publish_valid;
    slot[0]  = dut.g_relabel.u_relabel.u_queue.start_pick;
    start[1] = dut.g_relabel.u_relabel.u_queue.ev1_valid &&
        !dut.g_relabel.u_relabel.u_queue.ev1_publish;
    slot[1]  = dut.g_relabel.u_relabel.u_queue.ev1_slot;
    start[2] = dut.g_relabel.u_relabel.u_queue.ev2_valid &&
        !dut.g_relabel.u_relabel.u_queue.ev2_publish;
    slot[2]  = dut.g_relabel.u_relabel.u_queue.ev2_slot;
    start[3] = dut.g_relabel.u_relabel.u_queue.ev3_valid &&
        !dut.g_relabel.u_relabel.u_queue.ev3_publish;
    slot[3]  = dut.g_relabel.u_relabel.u_queue.ev3_slot;
    start[4] = dut.g_relabel.u_relabel.u_queue.ev4_valid &&
        !dut.g_relabel.u_relabel.u_queue.ev4_publish;
    slot[4]  = dut.g_relabel.u_relabel.u_queue.ev4_slot;
    if (rst_n) begin
      for (int k = 1; k <= 4; k++) if (start[k] && !started[slot[k]]) range_window_cycles++;
      for (int k = 0; k < 4; k++)
      if (dut.g_relabel.u_relabel.u_queue.release_valid && start[k] &&
          slot[k] == dut.g_relabel.u_relabel.u_queue.release_slot)
        range_window_releases++;
    end
  end
end
`endif

// Camera 1 sends an empty frame with its frame-end response held, and
// camera 0 a single empty row behind it. Addresses are let through one at a
// time, slower than the histogram makes records, so the stage is never
// empty and the row's burst waits until camera 0's frame-end record is on
// the bus. That record and the held response then go, offset by a number of
// cycles. At offset 0 the held frame is published in the cycle the row's
// start would be taken. Camera 2 then writes over the row's image area and
// relabels it.
task automatic relabel_range_case(int offset, longint unsigned image);
  localparam int PULSE_CYCLES = 25;
  string           what;
  usk_ref_ctx      ctx;
  usk_tb_frame     ahead;
  usk_tb_frame     lone;
  usk_tb_frame     later;
  longint unsigned end_addr;
  longint unsigned start;
  longint unsigned next_pulse;
  int              cycles;
  int              releases;

  what     = $sformatf("relabel_range offset %0d", offset);
  cycles   = range_window_cycles;
  releases = range_window_releases;
  relabel_fix(0, image, limg_alloc(0, REMAP_BYTES), 0, 64);

  // Nothing is outstanding, so each empty frame's frame-end record takes the
  // slot after its histogram records
  end_addr = ring_base[0] + 64 * longint'((reader_tail[0] + HIST_RECORDS) % ring_size[0]);
  mem.hold_addrs.push_back(ring_base[1] +
                           64 * longint'((reader_tail[1] + HIST_RECORDS) % ring_size[1]));
  @(negedge clk);
  mem.aw_ready_percent = 0;
  ctx                  = relabel_ctx(8, 1, 0);
  ctx.label_image      = 0;
  relabel_send(1, 1, ctx, 7, "ahead, frame end held", ahead);
  start = cycle;
  while (!(m_axi_awvalid && m_axi_awid == 4'd1)) begin
    @(posedge clk);
    if (cycle - start > 20_000) begin
      fail($sformatf("%s: no record of camera 1 on the bus", what));
      break;
    end
  end
  ctx = relabel_ctx(8, 1, 0);
  relabel_send(0, 1, ctx, 7, "lone row", lone);

  // Let the records pile up, then take one every PULSE_CYCLES
  repeat (400) @(posedge clk);
  start      = cycle;
  next_pulse = cycle;
  forever begin
    @(negedge clk);
    if (m_axi_awvalid && m_axi_awaddr == end_addr) break;
    if (cycle - start > 20_000) begin
      fail($sformatf("%s: camera 0's frame-end record never reached the bus", what));
      break;
    end
    if (cycle >= next_pulse) begin
      mem.aw_ready_percent = 100;
      @(negedge clk);
      mem.aw_ready_percent = 0;
      next_pulse           = cycle + PULSE_CYCLES;
    end
  end
  if (mem.areas[lone.limg_area].bursts != 0)
    fail($sformatf("%s: the row was written before its frame-end record, test too weak", what));

  fork
    begin
      repeat (3) @(negedge clk);
      mem.aw_ready_percent = 100;
    end
    begin
      repeat (3 + offset) @(negedge clk);
      mem.release_held();
    end
  join
  wait_done(100_000, what);

  // A later frame over the row's image area
  relabel_fix(2, image, limg_alloc(2, REMAP_BYTES), 0, 64);
  ctx = relabel_ctx(8, 4, 1);
  relabel_send(2, 1, ctx, 1, "over the lone row", later);
  relabel_wait_end(later, 200_000, what);
  relabel_unfix();
  $display("[%0d] %s: window open %0d cycles, %0d releases in it, later job %s", cycle, what,
           range_window_cycles - cycles, range_window_releases - releases,
           relabel_outcome_str(later.relabel_outcome));
endtask

task automatic test_relabel_range();
  longint unsigned image;
  relabel_start();
  set_backpressure(100, 100, 100, 0, 0);
  image = limg_alloc(0, 4096);
  for (int offset = -3; offset <= 3; offset++) relabel_range_case(offset, image);
  if (range_window_releases == 0) fail("relabel_range: no release met its start, test too weak");
  relabel_end("relabel_range");
endtask
