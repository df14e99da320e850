// =============================================================================
// usk_tb_tests.svh : scenarios of the top-level testbench
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================
function automatic usk_ref_ctx make_ctx(int unsigned width, int unsigned height);
  usk_ref_ctx ctx;
  ctx             = new();
  ctx.width       = width;
  ctx.height      = height;
  ctx.label_image = limg_pick();
  ctx.relabel     = relabel_pick(ctx.label_image);
  return ctx;
endfunction

// Isolated single pixels away from the border, one record each
function automatic void put_dots(usk_tb_frame job, int count);
  job.fill_random(0);
  for (int i = 0; i < count; i++) job.put(2 + 4 * (i % 7), 1 + 2 * (i / 7), 1);
endfunction

task automatic poll_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value,
                        longint unsigned limit, string what);
  logic            [31:0] data;
  longint unsigned        start;
  start = cycle;
  forever begin
    apb.rd(addr, data);
    if ((data & mask) == (value & mask)) return;
    if (cycle - start > limit) begin
      fail($sformatf(
           "%s: register %h stays %h, waited for %h under mask %h", what, addr, data, value, mask));
      return;
    end
    repeat (30) @(posedge clk);
  end
endtask

task automatic set_backpressure(int unsigned aw, int unsigned w, int unsigned b,
                                int unsigned lat_min, int unsigned lat_max);
  mem.aw_ready_percent = aw;
  mem.w_ready_percent  = w;
  mem.b_valid_percent  = b;
  mem.latency_min      = lat_min;
  mem.latency_max      = lat_max;
endtask

// A frame that stops on the wire is reported with the state of every camera
task automatic wait_sent(usk_tb_frame job, longint unsigned limit, string what);
  longint unsigned start;
  start = cycle;
  while (!job.sent) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf(
           "%s: %s still on the wire after %0d cycles, tready %b tvalid %b",
           what,
           job.name,
           limit,
           s_axis_tready,
           s_axis_tvalid
           ));
      return;
    end
  end
endtask

// Random mask, with the pixel itself enabled unless +any_mask is given
function automatic bit [8:0] random_mask();
  if ($test$plusargs("any_mask")) return 9'($urandom_range(511, 0));
  return 9'($urandom_range(511, 0)) | 9'h010;
endfunction

function automatic void random_morph(usk_ref_ctx ctx);
  for (int k = 0; k < 2; k++) begin
    ctx.morph_mode[k] = $urandom_range(2, 0);
    ctx.morph_mask[k] = random_mask();
  end
endfunction

function automatic string morph_str(usk_ref_ctx ctx);
  return $sformatf(
      "morph %0d/%03h %0d/%03h",
      ctx.morph_mode[0],
      ctx.morph_mask[0],
      ctx.morph_mode[1],
      ctx.morph_mask[1]
  );
endfunction

// Thresholds between two quantiles of the chosen source over the image
function automatic void source_window(usk_tb_frame job, usk_ref_ctx ctx, int unsigned low_percent,
                                      int unsigned high_percent);
  bit [11:0] sources[];
  bit [11:0] values [$ ];
  int        count;
  int        index;
  count = job.width * job.height;
  if (GRAY_BUILT) gray_sources(job.gray, job.width, job.height, ctx.sobel_shift, sources);
  index = usk_ref_ctx::source_index(ctx.thr_src);
  for (int p = 0; p < count; p++)
  values.push_back(GRAY_BUILT ? sources[index*count+p] : job.gray[p]);
  values.sort();
  ctx.thr_lo = values[(count-1)*low_percent/100];
  ctx.thr_hi = values[(count-1)*high_percent/100];
endfunction

// Random frame on a camera with a fresh set
task automatic send_random(int c, int s, int unsigned width, int unsigned height);
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  int          pick;
  int          pattern;
  ctx  = make_ctx(width, height);
  pick = $urandom_range(9, 0);
  if (pick < 2) ctx.area_min = $urandom_range(6, 2);
  if (pick == 3) ctx.area_max = $urandom_range(30, 4);
  if (pick == 4 || pick == 5) ctx.border_remove = 1;
  if ($urandom_range(9, 0) == 0) ctx.invert = 1;
  if ($urandom_range(7, 0) == 0) begin
    ctx.roi_enable = 8'($urandom_range(255, 1));
    for (int r = 0; r < 8; r++) begin
      ctx.roi_x0[r] = $urandom_range(width - 1, 0);
      ctx.roi_x1[r] = $urandom_range(width + 2, ctx.roi_x0[r]);
      ctx.roi_y0[r] = $urandom_range(height - 1, 0);
      ctx.roi_y1[r] = $urandom_range(height + 2, ctx.roi_y0[r]);
    end
  end
  // Built stages get random settings that keep the pattern mostly intact
  if (GRAY_BUILT) begin
    ctx.sobel_shift = $urandom_range(3, 0);
    if ($urandom_range(3, 0) == 0) ctx.thr_src = $urandom_range(7, 0);
  end
  if (MORPH_BUILT && $urandom_range(1, 0) == 0) random_morph(ctx);
  if (selected[c] == s) wait_committed(c);
  program_set(c, s, ctx);
  select_set(c, s);
  job     = new_frame(c, s);
  pattern = $urandom_range(10, 0);
  case (pattern)
    0:       job.fill_random(5);
    1:       job.fill_random(25);
    2:       job.fill_random(45);
    3:       job.fill_random(65);
    4:       job.fill_comb();
    5:       job.fill_checker();
    6:       job.fill_spiral();
    7:       job.fill_staircase();
    8:       job.fill_u_recycle();
    default: job.fill_blobs(1 + width * height / 40);
  endcase
  job.hblank_min = 32;
  job.hblank_max = 32 + $urandom_range(60, 0);
  job.vblank = $urandom_range(200, 10);
  job.gap_percent = $urandom_range(1, 0) * 10;
  job.name = $sformatf(
      "random %0dx%0d pattern %0d min %0d max %0d border %0d invert %0d roi %02h gap %0d src %0d %s",
      width,
      height,
      pattern,
      ctx.area_min,
      ctx.area_max,
      ctx.border_remove,
      ctx.invert,
      ctx.roi_enable,
      job.gap_percent,
      ctx.thr_src,
      morph_str(
          ctx
      )
  );
  send(job);
endtask

// ===========================================================================
// Label image
// ===========================================================================
localparam logic [15:0] LIMG_BASE_LO = 16'h34;
localparam logic [15:0] LIMG_BASE_HI = 16'h38;
localparam logic [15:0] LIMG_STRIDE = 16'h3C;
localparam logic [15:0] REMAP_BASE_LO = 16'h40;
localparam logic [15:0] REMAP_BASE_HI = 16'h44;
localparam longint unsigned REMAP_BYTES = 2 * 65536;
localparam int LIMG_SHOWN = 8;

longint unsigned limg_used                     [CAMERAS];
usk_tb_frame     limg_jobs                     [CAMERAS] [int];
bit              limg_full_dust = 0;
bit              limg_watch_stop = 0;
int              limg_frames = 0;
int              limg_published_clear = 0;
int              limg_published_unresolved = 0;
longint unsigned limg_pixels = 0;

// Peak fill of the label-image writer's run queue, which the rate test
// clears for each frame, and the end entries that reached the label image
// after their slot was released
int limg_queue_peak = 0;
int limg_late_taken = 0;

// A netlist keeps no such hierarchy, so gate-level runs leave both at zero
`ifndef USK_GATE_LEVEL
if (LIMG_BUILT) begin : g_limg_probe
  always @(posedge clk) begin
    if (int'(dut.g_label_image.u_label_image.u_writer.level) > limg_queue_peak)
      limg_queue_peak = int'(dut.g_label_image.u_label_image.u_writer.level);
    limg_late_taken <= int'(dut.g_label_image.u_label_image.u_label_image_chk.late_taken);
  end
end
`endif

// Label image on in a random half of the sets, or as +limg= says
function automatic bit limg_pick();
  int mode;
  if (!LIMG_BUILT) return 0;
  if ($value$plusargs("limg=%d", mode)) return mode != 0;
  return 1'($urandom_range(1, 0));
endfunction

// Label image on wherever it is built, unless +limg=0 turns it off
function automatic bit limg_allowed();
  int mode;
  if ($value$plusargs("limg=%d", mode)) return LIMG_BUILT && mode != 0;
  return LIMG_BUILT;
endfunction

// Fresh 64-byte aligned space for one area, at a random place in a 4 KB page
function automatic longint unsigned limg_alloc(int c, longint unsigned bytes);
  longint unsigned base;
  if (limg_used[c] > 64'hF000_0000) limg_used[c] = 0;
  base         = {8'(8'h60 + c), 32'h0} + limg_used[c] + 64 * $urandom_range(63, 0);
  limg_used[c] = ((base + bytes - {8'(8'h60 + c), 32'h0}) / 4096 + 2) * 4096;
  return base;
endfunction

task automatic limg_write_regs(int c, longint unsigned image, longint unsigned stride,
                               longint unsigned remap);
  apb.wr(cam_reg(c, LIMG_BASE_LO), {image[31:6], 6'b0});
  apb.wr(cam_reg(c, LIMG_BASE_HI), {24'b0, image[39:32]});
  apb.wr(cam_reg(c, LIMG_STRIDE), {8'b0, stride[23:6], 6'b0});
  apb.wr(cam_reg(c, REMAP_BASE_LO), {remap[31:6], 6'b0});
  apb.wr(cam_reg(c, REMAP_BASE_HI), {24'b0, remap[39:32]});
endtask

// Give a frame its own areas. The registers are copied at commit, so they are
// written once every earlier frame of the camera is in.
task automatic limg_prepare(usk_tb_frame job);
  int                     c;
  longint unsigned        row_bytes;
  longint unsigned        stride;
  logic            [31:0] seq;
  longint unsigned        start;

  c           = job.camera;
  job.limg_on = LIMG_BUILT && job.ctx.label_image;
  if (!job.limg_on) return;
  row_bytes = 2 * job.width;
  stride    = (row_bytes + 63) / 64 * 64;
  if ($urandom_range(1, 0)) stride += 64 * $urandom_range(3, 1);
  relabel_place(job, stride);
  stride = job.limg_stride;

  start  = cycle;
  forever begin
    apb.rd(cam_reg(c, CAM_SEQ), seq);
    if (seq[15:0] == 16'(job.seq) || !rst_n) break;
    if (cycle - start > 400_000) begin
      fail($sformatf("camera %0d: CAM_SEQ stays %0d before seq %0d", c, seq[15:0], job.seq));
      break;
    end
    repeat (4) @(posedge clk);
  end
  limg_write_regs(c, job.limg_base, stride, job.remap_base);
  if (job.relabel_on) relabel_write_regs(job);
  relabel_retire(job.limg_base, stride * job.height);
  relabel_retire(job.remap_base, REMAP_BYTES);

  job.limg_area = mem.add_area(
      AREA_IMAGE,
      c,
      job.limg_base,
      stride * job.height,
      stride,
      row_bytes,
      $sformatf(
          "label image of camera %0d seq %0d", c, job.seq)
  );
  job.remap_area = mem.add_area(
      AREA_REMAP,
      c,
      job.remap_base,
      REMAP_BYTES,
      REMAP_BYTES,
      REMAP_BYTES,
      $sformatf(
          "remap table of camera %0d seq %0d", c, job.seq)
  );
  if (job.model.min_ids > LIMG_MAX_IDS) expect_error(ERR_LIMG_FULL, c, job.seq, 0);
  relabel_register(job);
  limg_jobs[c][job.seq] = job;
  if ($test$plusargs("limg_trace"))
    $display(
        "[%0d] camera %0d seq %0d %s: label image at %h stride %0d, remap at %h",
        cycle,
        c,
        job.seq,
        job.name,
        job.limg_base,
        stride,
        job.remap_base
    );
endtask

// Every write of the areas has had its response when the frame is seen
// published, and none may follow
function automatic void limg_close(usk_tb_frame job, string what);
  int areas[2];
  areas[0] = job.limg_area;
  areas[1] = job.remap_area;
  foreach (areas[k]) begin
    int id;
    id = areas[k];
    if (!mem.areas.exists(id)) begin
      fail($sformatf("%s: area %0d of the frame is gone", what, id));
      continue;
    end
    if (mem.areas[id].outstanding != 0)
      fail($sformatf(
           "%s: published with %0d bursts of its %s still waiting for their response",
           what,
           mem.areas[id].outstanding,
           mem.areas[id].name
           ));
    if (mem.areas[id].error_resps != 0)
      fail($sformatf("%s: published after an error response in its %s", what, mem.areas[id].name));
    mem.areas[id].closed = 1;
  end
endfunction

// A poisoned record in the ring makes the frame a poisoned one. The filter
// may drop the struck record unseen, so a frame that may be struck and has
// records dropped is taken as poisoned when its status bit 7 is clear.
function automatic bit limg_poisoned(usk_tb_frame job, input usk_ref_comp_t recs[$],
                                     input usk_ref_end_t seen);
  if (!job.limg_on) return 0;
  foreach (recs[i]) if (recs[i].flags[4]) return 1;
  if (job.model.poison_limit == 0 || job.model.frame_end.filtered == 0) return 0;
  if (seen.status[ST_LABEL_IMAGE]) return 0;
  $display("[%0d] camera %0d seq %0d %s: no poisoned record seen, status bit 7 clear, %0d dropped",
           cycle, job.camera, job.seq, job.name, job.model.frame_end.filtered);
  return 1;
endfunction

// Label image and remap table of a published frame against the model. In a
// poisoned frame the IDs are only bounded by ids, a foreground pixel may hold
// no ID, and the table is all 0xFFFF.
function automatic void limg_check(int c, usk_tb_frame job, input usk_ref_comp_t recs[$],
                                   input usk_ref_end_t seen);
  usk_ref_frame           m;
  string                  what;
  bit                     full;
  bit                     poisoned;
  int                     w;
  int                     rows;
  int                     shown;
  int                     wrong;
  int                     no_id;
  longint                 fg_index;
  longint                 blocks;
  int                     owner      [int];
  int                     owner_at   [int];
  int                     entries    [int];
  int                     comp_record[int];
  int                     comp_id    [int];
  int                     record_comp[int];
  bit                     written;
  bit              [15:0] value;
  longint unsigned        addr;

  m    = job.model;
  what = $sformatf("camera %0d seq %0d %s", c, job.seq, job.name);
  if (!job.limg_on) begin
    if (seen.ids != 0) fail($sformatf("%s: ids %0d without a label image", what, seen.ids));
    return;
  end
  limg_close(job, what);
  if (job.limg_overwritten) begin
    if (job.relabel_on) relabel_published(job, recs, seen);
    return;
  end
  full     = m.min_ids > LIMG_MAX_IDS;
  poisoned = job.limg_poisoned;
  shown    = 0;
  wrong    = 0;

  // The ids field
  if (full) begin
    if (seen.ids != LIMG_MAX_IDS)
      fail($sformatf("%s: ids %0d in a frame that needs %0d IDs", what, seen.ids, m.min_ids));
  end else if (seen.ids < m.min_ids || seen.ids > m.max_ids)
    fail($sformatf(
         "%s: ids %0d, runs that touch no run above %0d, runs whose first pixel touches none %0d",
         what,
         seen.ids,
         m.min_ids,
         m.max_ids
         ));

  // Pixels of the processed rows, and nothing below them
  w    = job.width;
  rows = m.frame_end.last_row + 1;
  if (mem.areas[job.limg_area].max_offset >= longint'(rows) * longint'(job.limg_stride))
    fail($sformatf(
         "%s: label image written at byte %0d, past row %0d",
         what,
         mem.areas[job.limg_area].max_offset,
         rows - 1
         ));
  no_id    = 0;
  fg_index = 0;
  for (int y = 0; y < rows; y++) begin
    for (int x = 0; x < w; x++) begin
      int    p;
      int    i;
      string problem;
      p       = y * w + x;
      addr    = job.limg_base + longint'(y) * job.limg_stride + 2 * x;
      value   = mem.read_half(addr, written);
      problem = "";
      if (!written) problem = "never written";
      else if (!m.fg_map[p]) begin
        if (value != LIMG_NONE) problem = $sformatf("background holds %h", value);
      end else begin
        if (limg_full_dust && full) begin
          if (value != (fg_index < LIMG_MAX_IDS ? 16'(fg_index) : LIMG_NONE))
            problem = $sformatf("dust pixel %0d holds %h", fg_index, value);
        end
        fg_index++;
        if (value == LIMG_NONE) begin
          no_id++;
          if (!full && !poisoned) problem = "foreground without an ID";
        end else if (value >= seen.ids)
          problem = $sformatf("ID %0d not below ids %0d", value, seen.ids);
        else if (poisoned) begin
          // Raster order and ownership go with the trust in the IDs
        end else if (value < m.id_floor[m.comp_map[p]] || value >= m.ids_through[y])
          problem = $sformatf(
              "ID %0d out of raster order, its component allows %0d and up, its row below %0d",
              value,
              m.id_floor[m.comp_map[p]],
              m.ids_through[y]
          );
        else begin
          i = m.comp_map[p];
          if (!owner.exists(value)) begin
            owner[value]    = i;
            owner_at[value] = p;
          end else if (owner[value] != i)
            problem = $sformatf(
                "ID %0d also held at (%0d, %0d) by another component",
                value,
                owner_at[value] % w,
                owner_at[value] / w
            );
        end
      end
      if (problem != "") begin
        wrong++;
        if (shown++ < LIMG_SHOWN) fail($sformatf("%s: pixel (%0d, %0d) %s", what, x, y, problem));
        else errors++;
      end
    end
  end
  limg_pixels += longint'(rows) * w;
  if (full && no_id == 0) fail($sformatf("%s: every pixel has an ID in a full frame", what));

  // Remap table in whole 64-byte blocks
  blocks = longint'(usk_ref_frame::remap_entries(seen.ids)) / 32;
  if (mem.areas[job.remap_area].max_offset >= blocks * 64)
    fail($sformatf(
         "%s: remap table written at byte %0d, past its %0d blocks for %0d IDs",
         what,
         mem.areas[job.remap_area].max_offset,
         blocks,
         seen.ids
         ));
  for (int i = 0; i < blocks * 32; i++) begin
    value = mem.read_half(job.remap_base + 2 * i, written);
    if (!written || ((poisoned || i >= int'(seen.ids)) && value != LIMG_NONE)) begin
      wrong++;
      if (shown++ < LIMG_SHOWN)
        fail($sformatf(
             "%s: remap entry %0d of %0d IDs %s",
             what,
             i,
             seen.ids,
             written ? $sformatf(
                 "holds %h", value
             ) : "never written"
             ));
      else errors++;
    end else if (i < int'(seen.ids)) begin
      entries[i] = value;
      if (value != LIMG_NONE && value >= recs.size()) begin
        wrong++;
        if (shown++ < LIMG_SHOWN)
          fail($sformatf(
               "%s: remap entry %0d holds %0d with %0d records", what, i, value, recs.size()));
        else errors++;
      end
    end
  end

  // One record per component, found through every ID its pixels hold. The
  // table of a poisoned frame names none.
  if (!poisoned) begin
    foreach (owner[id]) begin
      int i;
      if (!entries.exists(id)) continue;
      i = owner[id];
      if (!comp_record.exists(i)) begin
        comp_record[i] = entries[id];
        comp_id[i]     = id;
      end else if (comp_record[i] != entries[id]) begin
        wrong++;
        if (shown++ < LIMG_SHOWN)
          fail($sformatf(
               "%s: IDs %0d and %0d of the component at (%0d, %0d) remap to %h and %h",
               what,
               comp_id[i],
               id,
               m.all_comps[i].x_min,
               m.all_comps[i].y_min,
               comp_record[i],
               entries[id]
               ));
        else errors++;
      end
    end
    foreach (comp_record[i]) begin
      int    r;
      string problem;
      r       = comp_record[i];
      problem = "";
      if (m.kept_index[i] < 0) begin
        if (r != LIMG_NONE) problem = $sformatf("was dropped by the filter but remaps to %0d", r);
      end else if (r == LIMG_NONE) problem = "was kept but remaps to ffff";
      else if (r >= recs.size())
        problem = $sformatf("remaps to %0d past %0d records", r, recs.size());
      else if (record_comp.exists(r)) problem = $sformatf("shares record %0d with another", r);
      else begin
        record_comp[r] = i;
        if (comp_key(recs[r]) != comp_key(m.kept[m.kept_index[i]]))
          problem = $sformatf("remaps to record %0d, which is %s", r, comp_str(recs[r]));
      end
      if (problem != "") begin
        wrong++;
        if (shown++ < LIMG_SHOWN)
          fail($sformatf(
               "%s: component at x=%0d..%0d y=%0d..%0d (ID %0d) %s",
               what,
               m.all_comps[i].x_min,
               m.all_comps[i].x_max,
               m.all_comps[i].y_min,
               m.all_comps[i].y_max,
               comp_id[i],
               problem
               ));
        else errors++;
      end
    end
    if (!full && record_comp.size() != recs.size())
      fail($sformatf(
           "%s: %0d of %0d records are named by the remap table",
           what,
           record_comp.size(),
           recs.size()
           ));
  end
  if (wrong > 0) $display("[%0d] %s: %0d label-image faults", cycle, what, wrong);

  limg_frames++;
  if (job.relabel_on) relabel_published(job, recs, seen);
  else begin
    mem.release_area(job.limg_area);
    mem.release_area(job.remap_area);
  end
endfunction

// Label image and remap table of a frame dropped for a full ring. Without its
// frame-end record the IDs are bounded by the model and the record indices by
// the kept components.
function automatic void limg_check_dropped(usk_tb_frame job);
  usk_ref_frame        m;
  string               what;
  int                  w;
  int                  rows;
  int                  shown;
  int                  owner      [int];
  int                  comp_record[int];
  int                  record_comp[int];
  bit                  written;
  bit           [15:0] value;

  m     = job.model;
  what  = $sformatf("camera %0d seq %0d %s (dropped)", job.camera, job.seq, job.name);
  shown = 0;
  if (!job.limg_on) return;
  foreach (mem.areas[id]) begin
    if ((id == job.limg_area || id == job.remap_area) && mem.areas[id].outstanding != 0)
      fail($sformatf(
           "%s: %0d bursts of the %s still unanswered",
           what,
           mem.areas[id].outstanding,
           mem.areas[id].name
           ));
  end
  w    = job.width;
  rows = m.frame_end.last_row + 1;
  for (int y = 0; y < rows; y++) begin
    for (int x = 0; x < w; x++) begin
      int    p;
      string problem;
      p       = y * w + x;
      value   = mem.read_half(job.limg_base + longint'(y) * job.limg_stride + 2 * x, written);
      problem = "";
      if (!written) problem = "never written";
      else if (!m.fg_map[p]) begin
        if (value != LIMG_NONE) problem = $sformatf("background holds %h", value);
      end else if (value == LIMG_NONE || value >= m.max_ids)
        problem = $sformatf("holds %h with at most %0d IDs", value, m.max_ids);
      else if (owner.exists(value) && owner[value] != m.comp_map[p])
        problem = $sformatf("ID %0d also held by another component", value);
      else begin
        bit [15:0] entry;
        owner[value] = m.comp_map[p];
        entry        = mem.read_half(job.remap_base + 2 * value, written);
        if (!written) problem = $sformatf("remap entry %0d never written", value);
        else if (!comp_record.exists(m.comp_map[p])) comp_record[m.comp_map[p]] = entry;
        else if (comp_record[m.comp_map[p]] != entry)
          problem = $sformatf(
              "remap entry %0d holds %h, another ID of its component %h",
              value,
              entry,
              comp_record[m.comp_map[p]]
          );
      end
      if (problem != "") begin
        if (shown++ < LIMG_SHOWN) fail($sformatf("%s: pixel (%0d, %0d) %s", what, x, y, problem));
        else errors++;
      end
    end
  end
  foreach (comp_record[i]) begin
    int r;
    r = comp_record[i];
    if (m.kept_index[i] < 0 ? r != LIMG_NONE :
        (r == LIMG_NONE || r >= m.kept.size() || record_comp.exists(
            r
        ))) begin
      if (shown++ < LIMG_SHOWN)
        fail($sformatf(
             "%s: component at (%0d, %0d) %s remaps to %h",
             what,
             m.all_comps[i].x_min,
             m.all_comps[i].y_min,
             m.kept_index[i] < 0 ? "dropped by the filter" : "kept",
             r
             ));
      else errors++;
    end
    if (r != LIMG_NONE) record_comp[r] = i;
  end
  limg_frames++;
endfunction

// Poll RING_HEAD back to back, and for each frame seen published compare the
// last response of its areas with the previous poll
task automatic limg_watch(int c);
  logic            [ 31:0] data;
  int unsigned             last;
  int unsigned             head;
  longint unsigned         previous;
  bit              [511:0] slot;
  usk_ref_end_t            e;
  apb.rd(cam_reg(c, RING_HEAD), data);
  last     = data[23:0];
  previous = cycle;
  while (!limg_watch_stop) begin
    apb.rd(cam_reg(c, RING_HEAD), data);
    head = data[23:0];
    if (head != last && ring_size[c] != 0) begin
      slot = mem.peek_slot(ring_base[c] + 64 * ((head + ring_size[c] - 1) % ring_size[c]));
      e    = unpack_end(slot);
      if (slot[1:0] == 2'd1 && limg_jobs[c].exists(e.seq)) begin
        usk_tb_frame job;
        int          areas [2];
        bit          clear;
        job      = limg_jobs[c][e.seq];
        areas[0] = job.limg_area;
        areas[1] = job.remap_area;
        clear    = 1;
        foreach (areas[k]) begin
          if (areas[k] < 0 || !mem.areas.exists(areas[k])) continue;
          if (mem.areas[areas[k]].outstanding != 0)
            fail($sformatf(
                 "camera %0d seq %0d: RING_HEAD %0d seen with %0d bursts of its %s unanswered",
                 c,
                 e.seq,
                 head,
                 mem.areas[areas[k]].outstanding,
                 mem.areas[areas[k]].name
                 ));
          else if (mem.areas[areas[k]].last_resp + 2 >= previous) clear = 0;
        end
        if (clear) limg_published_clear++;
        else limg_published_unresolved++;
      end
      last = head;
    end
    previous = cycle;
    @(posedge clk);
  end
endtask

// ===========================================================================
// 1 smoke
// ===========================================================================
task automatic test_smoke();
  bit          err;
  logic [31:0] data;
  logic [31:0] build;
  build = {
    8'($clog2(MAX_HEIGHT)),
    8'($clog2(MAX_WIDTH)),
    8'($clog2(`USK_LABELS)),
    3'b0,
    1'(usk_pkg::RELABEL),
    1'(`USK_LABEL_IMAGE),
    1'(`USK_GRAY_STATS),
    1'(`USK_MORPH),
    1'(`USK_GRAY_STAGE)
  };
  expect_reg(REG_ID, '1, 32'h5553_0101, "ID");
  expect_reg(REG_BUILD, '1, build, "BUILD");
  expect_reg(REG_CTRL, '1, 32'h1, "CTRL");

  // Unmapped, short strobes, features not built
  apb.read(16'h0080, data, err);
  if (!err) fail("read of unmapped 0x080 answered OKAY");
  apb.write(16'h3000, 32'h1, err);
  if (!err) fail("write to unmapped 0x3000 answered OKAY");
  apb.access(1, REG_CTRL, 32'h0, 4'b0011, data, err);
  if (!err) fail("write with partial strobes answered OKAY");
  expect_reg(REG_CTRL, '1, 32'h1, "CTRL after a refused write");
  if (!`USK_LABEL_IMAGE) begin
    apb.read(cam_reg(0, CAM_LIMG), data, err);
    if (!err) fail("label image register answered OKAY without the label image");
  end
  apb.wr(REG_ID, 32'h0);
  expect_reg(REG_ID, '1, 32'h5553_0101, "ID after a write");

  // Set registers read back, reserved bits as zero
  apb.wr(set_reg(3, 7, SET_FRAME_SIZE), 32'h0123_0456);
  expect_reg(set_reg(3, 7, SET_FRAME_SIZE), '1, 32'h0123_0456, "SET_FRAME_SIZE");
  apb.wr(set_reg(3, 7, SET_TIMEOUT), '1);
  expect_reg(set_reg(3, 7, SET_TIMEOUT), '1, 32'h00FF_FFFF, "SET_TIMEOUT");
  apb.wr(set_reg(3, 7, SET_THRESH), '1);
  expect_reg(set_reg(3, 7, SET_THRESH), '1, 32'h0FFF_0FFF, "SET_THRESH");
  apb.wr(set_reg(3, 7, SET_CLASSIFY), 32'h0314_2321);
  expect_reg(set_reg(3, 7, SET_CLASSIFY), '1, 32'h0314_2321, "SET_CLASSIFY");
  apb.wr(set_reg(3, 7, SET_ROI_ENABLE), '1);
  expect_reg(set_reg(3, 7, SET_ROI_ENABLE), '1, 32'h0000_00FF, "SET_ROI_ENABLE");
  apb.wr(set_reg(3, 7, SET_AREA_MIN), '1);
  expect_reg(set_reg(3, 7, SET_AREA_MIN), '1, 32'h07FF_FFFF, "SET_AREA_MIN");
  apb.wr(set_reg(3, 7, SET_AREA_MAX), 32'h0000_1234);
  expect_reg(set_reg(3, 7, SET_AREA_MAX), '1, 32'h0000_1234, "SET_AREA_MAX");
  apb.wr(set_reg(3, 7, SET_OPTIONS), 32'h1);
  expect_reg(set_reg(3, 7, SET_OPTIONS), '1, 32'h1, "SET_OPTIONS");
  apb.wr(set_reg(3, 7, SET_ROI_X + 16'h38), '1);
  // A build narrower than 8,192 keeps fewer x bits
  expect_reg(set_reg(3, 7, SET_ROI_X + 16'h38), '1, {
             3'b0, 13'(MAX_WIDTH - 1), 3'b0, 13'(MAX_WIDTH - 1)}, "SET_ROI_X(7)");
  apb.wr(set_reg(3, 7, SET_ROI_Y), 32'h0011_0022);
  expect_reg(set_reg(3, 7, SET_ROI_Y), '1, 32'h0011_0022, "SET_ROI_Y(0)");
  apb.wr(set_reg(3, 7, SET_MORPH), '1);
  expect_reg(set_reg(3, 7, SET_MORPH), '1, 32'h07FF_07FF, "SET_MORPH");
  apb.wr(set_reg(3, 7, 16'h24), '1);
  expect_reg(set_reg(3, 7, 16'h24), '1, 32'h0, "reserved set offset");

  // Unaligned and write-only addresses
  apb.read(REG_CTRL + 16'h2, data, err);
  if (!err) fail("unaligned read answered OKAY");
  expect_reg(REG_LUT_DATA, '1, 32'h0, "LUT_DATA read");
  expect_reg(REG_ERRLOG_POP, '1, 32'h0, "ERRLOG_POP read");

  // Camera registers
  apb.wr(cam_reg(3, CAM_SELECT), '1);
  expect_reg(cam_reg(3, CAM_SELECT), '1, 32'h7, "CAM_SELECT");
  apb.wr(cam_reg(3, CAM_SELECT), 0);
  expect_reg(cam_reg(3, RING_BASE_LO), '1, {ring_base[3][31:6], 6'b0}, "RING_BASE_LO");
  expect_reg(cam_reg(3, RING_BASE_HI), '1, {24'b0, ring_base[3][39:32]}, "RING_BASE_HI");
  expect_reg(cam_reg(3, RING_SIZE), '1, ring_size[3], "RING_SIZE");
  apb.wr(cam_reg(3, CAM_IRQ_EN), '1);
  expect_reg(cam_reg(3, CAM_IRQ_EN), '1, usk_pkg::RELABEL ? 32'h1F : 32'hF, "CAM_IRQ_EN");
  apb.wr(cam_reg(3, CAM_IRQ_EN), 0);
  expect_reg(REG_ERR_IRQ_EN, '1, 32'h3, "ERR_IRQ_EN");

  send_case(0, 0, "smoke", make_ctx(16, 8));
  wait_done(20_000, "smoke");
  check_error_log("smoke");
  expect_reg(cam_reg(0, CAM_FRAMES), '1, 1, "CAM_FRAMES");
  expect_reg(cam_reg(0, CAM_SEQ), 32'hffff, 1, "CAM_SEQ");
  expect_reg(cam_reg(0, CAM_TRUNCS), '1, 0, "CAM_TRUNCS");
  expect_reg(REG_STATUS, 32'hf, 0, "STATUS after the frame");
  expect_reg(cam_reg(0, CAM_IRQ), 32'hf, 32'h1, "CAM_IRQ.FRAME after a frame");
  if (irq_cam !== 4'b0) fail("irq_cam high with CAM_IRQ_EN clear");
  apb.wr(cam_reg(0, CAM_IRQ_EN), 32'h1);
  repeat (4) @(posedge clk);
  if (irq_cam !== 4'b0001) fail($sformatf("irq_cam %b with CAM_IRQ.FRAME enabled", irq_cam));
  apb.wr(cam_reg(0, CAM_IRQ), 32'h1);
  repeat (4) @(posedge clk);
  if (irq_cam !== 4'b0) fail($sformatf("irq_cam %b after CAM_IRQ.FRAME was cleared", irq_cam));
  expect_reg(cam_reg(0, CAM_IRQ), 32'hf, 32'h0, "CAM_IRQ after the clear");
  apb.wr(cam_reg(0, CAM_FRAMES), 32'h0);
  expect_reg(cam_reg(0, CAM_FRAMES), '1, 0, "CAM_FRAMES after a clear");
  expect_reg(cam_reg(0, CAM_SEQ), 32'hffff, 1, "CAM_SEQ after a counter clear");
endtask

// ===========================================================================
// 2 corners
// ===========================================================================
task automatic test_corners();
  string names[$] = '{
      "u_shape",
      "both_sides",
      "diag_chains",
      "rings",
      "inverted_t",
      "three_bars",
      "square_empty",
      "odd_width_13",
      "odd_width_1",
      "odd_width_7",
      "comb_bar",
      "smoke"
  };
  foreach (names[i]) send_case(i % CAMERAS, 1 + i / CAMERAS, names[i], make_ctx(1, 1));
  wait_done(50_000, "corners");
  check_error_log("corners");
endtask

// ===========================================================================
// 3 random
// ===========================================================================
task automatic test_random();
  int frames;
  frames = 16;
  void'($value$plusargs("frames=%d", frames));
  set_backpressure(60, 60, 70, 2, 40);
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < frames; k++) begin
            if (k % 4 == 3)
              send_random(cc, 1 + k % 7, $urandom_range(1024, 256), $urandom_range(12, 2));
            else if (k % 4 == 2)
              send_random(cc, 1 + k % 7, $urandom_range(160, 24), $urandom_range(48, 8));
            else send_random(cc, 1 + k % 7, $urandom_range(64, 1), $urandom_range(20, 1));
            if (k % 5 == 4)
              set_backpressure($urandom_range(100, 10), $urandom_range(100, 10), $urandom_range(
                               100, 20), 2, $urandom_range(80, 4));
          end
        join_none
      end
      wait fork;
    end
  join
  wait_done(100_000, "random");
  check_error_log("random");
endtask

// ===========================================================================
// 4 contexts
// ===========================================================================
task automatic test_contexts();
  usk_ref_ctx  ctx;
  usk_tb_frame a;
  usk_tb_frame b;
  usk_tb_frame d;
  usk_tb_frame job;

  // Back-to-back frames of two cameras with different sets and widths
  ctx          = make_ctx(37, 12);
  ctx.area_min = 3;
  program_set(0, 1, ctx);
  ctx               = make_ctx(64, 10);
  ctx.border_remove = 1;
  ctx.area_max      = 20;
  program_set(1, 2, ctx);
  program_set(0, 3, make_ctx(20, 6));
  select_set(0, 1);
  select_set(1, 2);
  a = new_frame(0, 1);
  a.fill_blobs(12);
  a.vblank = 4;
  a.name   = "switch A";
  b        = new_frame(1, 2);
  b.fill_blobs(14);
  b.vblank = 4;
  b.name   = "switch B";
  send(a);
  send(b);
  select_set(0, 3);
  job = new_frame(0, 3);
  job.fill_random(40);
  job.name = "switch C";
  send(job);

  // Rewrite of unselected sets and a selector switch while a frame is in flight
  program_set(2, 0, make_ctx(256, 16));
  d = new_frame(2, 0);
  d.fill_blobs(30);
  d.hblank_min = 60;
  d.hblank_max = 90;
  d.name       = "in flight";
  send(d);
  wait_committed(2);
  ctx               = make_ctx(48, 9);
  ctx.area_min      = 4;
  ctx.border_remove = 1;
  program_set(2, 5, ctx);
  apb.wr(cam_reg(2, CAM_SELECT), 5);
  selected[2]  = 5;
  ctx          = make_ctx(30, 5);
  ctx.area_max = 10;
  program_set(2, 0, ctx);
  if (d.sent) fail("contexts: the frame ended before the sets were rewritten, test too weak");
  job = new_frame(2, 5);
  job.fill_blobs(10);
  job.name = "after switch";
  send(job);
  select_set(2, 0);
  job = new_frame(2, 0);
  job.fill_random(30);
  job.name = "rewritten set";
  send(job);

  wait_done(50_000, "contexts");

  // Three one-row frames behind a frame whose camera has its next frame waiting
  program_set(0, 4, make_ctx(32, 8));
  select_set(0, 4);
  for (int c = 1; c < CAMERAS; c++) begin
    program_set(c, 6, make_ctx(20 + 4 * c, 1));
    select_set(c, 6);
  end
  for (int k = 0; k < 2; k++) begin
    job = new_frame(0, 4);
    job.fill_blobs(6);
    job.vblank = 2;
    job.name   = $sformatf("behind one-row frames %0d", k);
    send(job);
    for (int c = 1; c < CAMERAS; c++) begin
      job = new_frame(c, 6);
      job.fill_random(40);
      job.vblank = 2;
      job.name   = "one row";
      send(job);
    end
  end
  wait_done(50_000, "one-row frames");

  // A wide frame with blobs on its last row, then at once a narrow frame
  program_set(0, 5, make_ctx(1000, 3));
  select_set(0, 5);
  program_set(1, 7, make_ctx(16, 4));
  select_set(1, 7);
  a = new_frame(0, 5);
  a.fill_random(0);
  a.put(500, 2, 1);
  a.put(998, 2, 1);
  a.put(999, 1, 1);
  for (int x = 100; x < 140; x++) a.put(x, 2, 1);
  a.vblank = 0;
  a.name   = "wide before narrow";
  b        = new_frame(1, 7);
  b.fill_random(30);
  b.hold = 1;
  b.name = "narrow after wide";
  send(a);
  send(b);
  while (!(a.sent)) @(posedge clk);
  b.release_start = 1;
  wait_done(50_000, "wide then narrow");

  // LUT pages and every combination, the pages written while no frame uses them
  for (int page = 0; page < 2; page++) begin
    logic [31:0] addr;
    apb.wr(REG_LUT_ADDR, {19'b0, 1'(page), 12'h0});
    for (int i = 0; i < 4096; i++) begin
      bit value;
      value = page == 0 ? 1'($urandom_range(1, 0)) : 1'(($countones(i) % 2) == 0);
      apb.wr(REG_LUT_DATA, {31'b0, value});
      usk_ref_ctx::lut[page][i] = value;
      if (i == 4) begin
        apb.rd(REG_LUT_ADDR, addr);
        if (addr[12:0] != {1'(page), 12'd5})
          fail($sformatf("LUT_ADDR reads %h after five data writes to page %0d", addr, page));
      end
    end
  end
  for (int k = 0; k < 10; k++) begin
    int c;
    c             = k % CAMERAS;
    ctx           = make_ctx($urandom_range(70, 5), $urandom_range(12, 2));
    ctx.combine   = k % 5;
    ctx.lut_page  = $urandom_range(1, 0);
    ctx.lut_pair  = $urandom_range(1, 0);
    ctx.invert    = (k % 3 == 2);
    ctx.thr_lo    = $urandom_range(3000, 0);
    ctx.thr_hi    = $urandom_range(4095, ctx.thr_lo);
    ctx.thr_src   = $urandom_range(4, 0);
    ctx.lut_src_a = $urandom_range(4, 0);
    ctx.lut_src_b = $urandom_range(4, 0);
    if (GRAY_BUILT) ctx.sobel_shift = $urandom_range(3, 0);
    if (selected[c] == 2) wait_committed(c);
    program_set(c, 2, ctx);
    select_set(c, 2);
    job = new_frame(c, 2);
    job.fill_gray();
    job.name = $sformatf("lut combination %0d", ctx.combine);
    send(job);
  end
  wait_done(50_000, "lut");

  // Disabled camera, then the global enable
  apb.wr(cam_reg(3, CAM_CTRL), 0);
  job = new_frame(3, selected[3]);
  job.fill_random(30);
  job.commits = 0;
  cam_push(job);
  while (!(job.sent)) @(posedge clk);
  repeat (300) @(posedge clk);
  expect_reg(cam_reg(3, CAM_SEQ), 32'hffff, next_seq[3], "CAM_SEQ after a disabled frame");
  apb.wr(REG_CTRL, 0);
  apb.wr(cam_reg(3, CAM_CTRL), 1);
  job = new_frame(3, selected[3]);
  job.fill_random(30);
  job.commits = 0;
  cam_push(job);
  while (!(job.sent)) @(posedge clk);
  repeat (300) @(posedge clk);
  expect_reg(cam_reg(3, CAM_SEQ), 32'hffff, next_seq[3], "CAM_SEQ with CTRL.ENABLE clear");
  apb.wr(REG_CTRL, 1);
  job = new_frame(3, selected[3]);
  job.fill_random(30);
  job.name = "enabled again";
  send(job);
  wait_done(50_000, "enable");
  check_error_log("contexts");
endtask

// ===========================================================================
// 5 faults
// ===========================================================================
task automatic test_faults();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  bit          done;
  int          truncs;
  int          kind;

  ctx         = make_ctx(32, 10);
  ctx.timeout = 400;
  program_set(0, 1, ctx);
  select_set(0, 1);
  done = 0;

  // Other cameras keep streaming
  for (int c = 1; c < CAMERAS; c++) begin
    automatic int cc = c;
    fork
      begin
        int k;
        k = 0;
        while (!done) begin
          send_random(cc, 1 + k % 7, $urandom_range(40, 8), $urandom_range(10, 3));
          k++;
          while (!(cam_idle(cc) || done)) @(posedge clk);
        end
      end
    join_none
  end

  truncs = 0;
  for (int step = 0; step < 25; step++) begin
    job = new_frame(0, 1);
    job.fill_blobs(6);
    job.name = $sformatf("fault step %0d", step);
    case (step)
      1: begin
        // Short line at column 8, under a blob that ends far to the right
        job.fault       = FAULT_SHORT;
        job.fault_row   = 4;
        job.fault_beats = 2;
        job.send_rest   = 1;
        for (int y = 1; y <= 3; y++) for (int x = 20; x <= 28; x++) job.put(x, y, 1);
        truncs++;
      end
      3: begin
        job.fault       = FAULT_LONG;
        job.fault_row   = 2;
        job.fault_beats = 3;
      end
      0: begin
        // Camera 0 has had no frame since reset
        job.fault  = FAULT_NO_SOF;
        job.height = 1;
      end
      6: begin
        job.fault     = FAULT_EARLY_SOF;
        job.fault_row = 5;
        job.vblank    = 8;
        truncs++;
      end
      8: begin
        job.fault        = FAULT_STALL;
        job.fault_row    = 3;
        job.fault_beats  = 3;
        job.fault_cycles = 6000;
        truncs++;
      end
      10: job.fault = FAULT_EXTRA;
      12: begin
        job.fault       = FAULT_SHORT;
        job.fault_row   = 0;
        job.fault_beats = 1;
        truncs++;
      end
      13: begin
        job.fault        = FAULT_STALL;
        job.fault_row    = 6;
        job.fault_beats  = 0;
        job.fault_cycles = 6000;
        truncs++;
      end
      default:
      if (step >= 15 && step % 2 == 1) begin
        // Cuts at random places under random blobs
        kind = $urandom_range(2, 0);
        case (kind)
          0: begin
            job.fault       = FAULT_SHORT;
            job.fault_row   = $urandom_range(9, 0);
            job.fault_beats = $urandom_range(7, 1);
            job.send_rest   = $urandom_range(1, 0);
          end
          1: begin
            job.fault        = FAULT_STALL;
            job.fault_row    = $urandom_range(9, 0);
            job.fault_beats  = $urandom_range(7, job.fault_row == 0 ? 1 : 0);
            job.fault_cycles = 6000;
          end
          default: begin
            job.fault     = FAULT_EARLY_SOF;
            job.fault_row = $urandom_range(9, 1);
            job.vblank    = 8;
          end
        endcase
        truncs++;
      end
    endcase
    send(job);
  end
  while (!(cam_idle(0))) @(posedge clk);
  done = 1;
  wait_done(100_000, "faults");
  check_error_log("faults");
  expect_reg(cam_reg(0, CAM_TRUNCS), '1, truncs, "CAM_TRUNCS");
  expect_reg(cam_reg(0, CAM_IRQ), 32'h8, 32'h8, "CAM_IRQ.TRUNC");
  expect_reg(cam_reg(0, CAM_FRAMES), '1, next_seq[0], "CAM_FRAMES");

  // More entries than the log holds
  for (int k = 0; k < 18; k++) begin
    job = new_frame(0, 1);
    job.fill_random(10);
    job.fault = FAULT_EXTRA;
    job.name  = "log overflow";
    send(job);
  end
  wait_done(100_000, "log overflow");
  repeat (18 - 16) void'(expected_errors.pop_back());
  check_error_log("log overflow", 2);
endtask

// ===========================================================================
// 6 ring
// ===========================================================================
task automatic test_ring();
  usk_tb_frame            job;
  usk_tb_frame            dropped;
  logic            [31:0] head;
  longint unsigned        slot_addr;

  // Ring of camera 1 fills in the middle of the third frame, the histogram
  // records of each frame included
  program_ring(1, {8'h21, 32'h4000_0000}, 16 + 2 * HIST_RECORDS);
  apb.wr(cam_reg(1, CAM_IRQ_EN), 32'h2);
  reader_pause[1] = 1;
  while (!(reader_busy[1] == 0)) @(posedge clk);
  program_set(1, 1, make_ctx(32, 6));
  select_set(1, 1);
  job = new_frame(1, 1);
  put_dots(job, 5);
  job.name = "ring F1";
  send(job);
  job = new_frame(1, 1);
  put_dots(job, 6);
  job.name = "ring F2";
  send(job);
  dropped = new_frame(1, 1);
  put_dots(dropped, 8);
  dropped.may_drop  = 1;
  dropped.must_drop = 1;
  dropped.name      = "ring F3";
  send(dropped);
  expect_error(ERR_RING_FULL, 1, dropped.seq, 0);
  poll_reg(cam_reg(1, CAM_DROPS), '1, 1, 100_000, "ring full");
  expect_reg(cam_reg(1, CAM_IRQ), 32'h2, 32'h2, "CAM_IRQ.DROP");
  if (irq_cam[1] !== 1'b1) fail("irq_cam[1] low with CAM_IRQ.DROP enabled");
  apb.wr(cam_reg(1, CAM_IRQ), 32'hf);
  repeat (4) @(posedge clk);
  if (irq_cam[1] !== 1'b0) fail("irq_cam[1] high after CAM_IRQ was cleared");
  reader_pause[1] = 0;
  job             = new_frame(1, 1);
  put_dots(job, 3);
  job.name = "ring F4";
  send(job);
  wait_done(50_000, "ring full");

  // SLVERR on the third record of a frame of camera 2, then restart
  program_set(2, 1, make_ctx(32, 6));
  select_set(2, 1);
  job = new_frame(2, 1);
  put_dots(job, 3);
  job.name = "halt G1";
  send(job);
  wait_done(50_000, "halt G1");
  apb.rd(cam_reg(2, RING_HEAD), head);
  slot_addr = ring_base[2] + 64 * ((head[23:0] + 2) % ring_size[2]);
  mem.add_error_range(slot_addr, slot_addr + 63, 2'b10, 1);
  job = new_frame(2, 1);
  put_dots(job, 6);
  job.may_drop  = 1;
  job.must_drop = 1;
  job.name      = "halt G2";
  send(job);
  expect_error(ERR_SLVERR, 2, job.seq, 0);
  poll_reg(cam_reg(2, CAM_STATUS), 32'h1, 32'h1, 100_000, "SLVERR halt");
  expect_reg(cam_reg(2, CAM_IRQ), 32'h4, 32'h4, "CAM_IRQ.HALT");
  job = new_frame(2, 1);
  put_dots(job, 3);
  job.may_drop  = 1;
  job.must_drop = 1;
  job.name      = "halt G3";
  send(job);
  while (!(cam_idle(2))) @(posedge clk);
  repeat (3000) @(posedge clk);
  apb.wr(cam_reg(2, CAM_CTRL), 32'h3);
  expect_reg(cam_reg(2, CAM_STATUS), 32'h1, 32'h0, "HALTED after restart");
  expect_reg(cam_reg(2, CAM_CTRL), 32'h2, 32'h0, "RESTART reads 0");
  job = new_frame(2, 1);
  put_dots(job, 4);
  job.name = "halt G4";
  send(job);
  wait_done(50_000, "restart");

  // DECERR on the first record of a tall frame of camera 3, restarted while
  // that frame still streams, so it is dropped at the restart
  program_set(3, 1, make_ctx(32, 40));
  select_set(3, 1);
  apb.rd(cam_reg(3, RING_HEAD), head);
  slot_addr = ring_base[3] + 64 * head[23:0];
  mem.add_error_range(slot_addr, slot_addr + 63, 2'b11, 1);
  job = new_frame(3, 1);
  put_dots(job, 2);
  job.hblank_min = 80;
  job.hblank_max = 90;
  job.may_drop   = 1;
  job.must_drop  = 1;
  job.name       = "decerr H1";
  send(job);
  expect_error(ERR_DECERR, 3, job.seq, 0);
  expect_error(ERR_RESTART_DROP, 3, job.seq, 0);
  poll_reg(cam_reg(3, CAM_STATUS), 32'h1, 32'h1, 100_000, "DECERR halt");
  apb.wr(cam_reg(3, CAM_CTRL), 32'h3);
  if (job.sent) fail("DECERR: the frame ended before the restart, test too weak");
  while (!(job.sent)) @(posedge clk);
  repeat (500) @(posedge clk);
  expect_reg(cam_reg(3, CAM_DROPS), '1, 1, "CAM_DROPS after a restart in a frame");
  program_set(3, 2, make_ctx(32, 6));
  select_set(3, 2);
  job = new_frame(3, 2);
  put_dots(job, 2);
  job.name = "decerr H2";
  send(job);
  wait_done(50_000, "DECERR");

  // Many small frames through a ring of 16 slots, so the head wraps often
  program_ring(2, {8'h22, 32'h7000_0000}, 16 + 2 * HIST_RECORDS);
  program_set(2, 3, make_ctx(24, 5));
  select_set(2, 3);
  for (int k = 0; k < 24; k++) begin
    job = new_frame(2, 3);
    put_dots(job, 1 + k % 5);
    job.vblank = $urandom_range(300, 20);
    job.name   = "wrap";
    send(job);
  end
  wait_done(100_000, "wrap");

  // A response that matches no write
  while (!(mem.quiet())) @(posedge clk);
  repeat (50) @(posedge clk);
  mem.send_stray(4'd1);
  expect_error(ERR_STRAY_RESP, 1, 0, 1);
  repeat (200) @(posedge clk);
  job = new_frame(1, 1);
  put_dots(job, 2);
  job.name = "after stray";
  send(job);
  wait_done(50_000, "stray");

  // A frame-end record behind many records on a slow bus while another camera starts
  program_ring(0, {8'h40, 32'h0}, 1024);
  program_ring(1, {8'h41, 32'h0}, 1024);
  program_set(0, 2, make_ctx(64, 64));
  select_set(0, 2);
  program_set(1, 2, make_ctx(40, 12));
  select_set(1, 2);
  set_backpressure(15, 30, 50, 20, 60);
  job = new_frame(0, 2);
  job.fill_random(0);
  for (int y = 0; y < 64; y += 3) for (int x = 0; x < 64; x += 3) job.put(x, y, 1);
  job.name = "dust";
  send(job);
  while (!(job.sent)) @(posedge clk);
  for (int k = 0; k < 3; k++) begin
    job = new_frame(1, 2);
    job.fill_blobs(8);
    job.name = "behind dust";
    send(job);
  end
  wait_done(200_000, "dust");
  set_backpressure(100, 100, 100, 2, 12);
  check_error_log("ring");
endtask

// ===========================================================================
// 7 reset
// ===========================================================================
task automatic test_reset();
  usk_tb_frame        job;
  logic        [31:0] data;
  bit                 err;

  set_backpressure(50, 50, 60, 2, 30);
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < 4; k++)
          send_random(cc, 1 + k, $urandom_range(64, 16), $urandom_range(12, 4));
        join_none
      end
      wait fork;
    end
  join
  while (!(mem.bursts >= 12)) @(posedge clk);
  pause_readers(1);
  @(mem.w_mid_burst);
  rst_n <= 1'b0;
  cams_flush();
  repeat (6) @(posedge clk);
  clear_state();

  // A frame and a register read offered in the first cycle after reset
  job         = new_frame(2, 0);
  job.commits = 0;
  job.fill_random(30);
  cam_push(job);
  rst_n <= 1'b1;
  apb.read(REG_ID, data, err);
  if (err || data !== 32'h5553_0101)
    fail($sformatf("read in the first cycle after reset gave %h, error %0d", data, err));
  fork
    begin
      fork
        while (!(job.sent)) @(posedge clk);
        repeat (5000) @(posedge clk);
      join_any
      disable fork;
    end
  join
  if (!job.sent) fail("the frame offered after reset was not accepted");

  // Reset values
  expect_reg(REG_CTRL, '1, 0, "CTRL after reset");
  expect_reg(REG_STATUS, '1, 0, "STATUS after reset");
  expect_reg(REG_ERRLOG_COUNT, '1, 0, "ERRLOG_COUNT after reset");
  for (int c = 0; c < CAMERAS; c++) begin
    expect_reg(cam_reg(c, RING_HEAD), '1, 0, "RING_HEAD after reset");
    expect_reg(cam_reg(c, CAM_SEQ), '1, 0, "CAM_SEQ after reset");
    expect_reg(cam_reg(c, CAM_FRAMES), '1, 0, "CAM_FRAMES after reset");
  end

  // Normal frames afterwards
  set_backpressure(100, 100, 100, 2, 12);
  program_defaults();
  pause_readers(0);
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < 2; k++)
          send_random(cc, 1 + k, $urandom_range(64, 8), $urandom_range(10, 2));
        join_none
      end
      wait fork;
    end
  join
  wait_done(50_000, "reset");
  check_error_log("reset");
endtask

// ===========================================================================
// 8 idle
// ===========================================================================
task automatic test_idle();
  usk_tb_frame     job;
  longint unsigned sent_at;
  program_set(0, 1, make_ctx(100, 6));
  select_set(0, 1);
  job = new_frame(0, 1);
  job.fill_blobs(10);
  for (int x = 40; x < 60; x++) job.put(x, 5, 1);
  job.name = "idle";
  send(job);
  while (!(job.sent)) @(posedge clk);
  sent_at = cycle;
  wait_done(30_000, "idle");
  $display("[%0d] idle: frame-end record read %0d cycles after the last beat", cycle,
           cycle - sent_at);
  check_error_log("idle");
endtask

// ===========================================================================
// 9 throughput
// ===========================================================================
// A record is four W beats and the memory model takes a beat on bus percent
// of the cycles, so one line time carries line_time * bus / 100 beats, less
// the label image row when the frame has one. A pattern fits the bus when the
// records of the components that end on one row fit in the rest, and only
// then must every record meet the latency bound.
function automatic int most_records_on_one_row(usk_tb_frame job);
  int per_row[int];
  int most;
  most = 0;
  foreach (job.model.kept[i]) begin
    int row;
    row = job.model.kept[i].y_max;
    if (per_row.exists(row)) per_row[row]++;
    else per_row[row] = 1;
    if (per_row[row] > most) most = per_row[row];
  end
  return most;
endfunction

task automatic test_throughput();
  int width;
  int bus;
  int unsigned line_time;
  int unsigned bound;
  int burst;
  bit fits;
  usk_tb_frame job;
  longint unsigned stalls;
  string patterns[$] = '{
      "comb",
      "checkerboard",
      "spiral",
      "two-sided comb",
      "staircase",
      "stripes",
      "dust"
  };
  int heights[$] = '{4, 4, 9, 5, 8, 4, 4};

  width = MAX_WIDTH;
  bus   = 70;
  void'($value$plusargs("tp_width=%d", width));
  void'($value$plusargs("tp_bus=%d", bus));
  set_backpressure(bus, bus, bus, 2, 40);
  program_ring(0, {8'h30, 32'h0}, 16384);
  measure_latency    = 1;
  encoder_beat_times = 1;
  line_time          = (width + 3) / 4 + 32;
  bound              = 2 * line_time + 256;
  foreach (patterns[p]) begin
    program_set(0, 1 + p, make_ctx(width, heights[p]));
    select_set(0, 1 + p);
    job = new_frame(0, 1 + p);
    case (p)
      0: job.fill_comb();
      1: job.fill_checker();
      2: job.fill_spiral();
      3: begin
        // Teeth, a full row, teeth
        job.fill_random(0);
        for (int y = 0; y < 5; y++)
        for (int x = 0; x < width; x++) job.put(x, y, y == 2 || x % 2 == 0);
      end
      4: job.fill_staircase();
      5: begin
        // One-pixel stripes that all end on the last row
        job.fill_random(0);
        for (int y = 0; y < 4; y++) for (int x = 0; x < width; x += 2) job.put(x, y, 1);
      end
      default: begin
        job.fill_random(0);
        for (int y = 0; y < 4; y += 2) for (int x = 0; x < width; x += 2) job.put(x, y, 1);
      end
    endcase
    job.hblank_min = 32;
    job.hblank_max = 32;
    job.vblank     = 64;
    job.name       = patterns[p];
    stalls         = cam_stalls(0);
    encoder_frames.delete();
    send(job);
    wait_done(200_000, patterns[p]);
    burst = most_records_on_one_row(job);
    fits = 100 * (4 * longint'(burst) + (job.limg_on ? (2 * width + 15) / 16 : 0)) <=
        longint'(line_time) * bus;
    $display(
        "[%0d] throughput %s %0dx%0d: %0d input stall cycles, %0d records, latency max %0d mean %0d against %0d (%0d from the run encoder input), %0d records end on one row, %s",
        cycle, patterns[p], width, job.height, cam_stalls(0) - stalls, job.model.kept.size(),
        latency_max, latency_count ? latency_sum / latency_count : 0, bound, encoder_latency_max,
        burst, fits ? "within the bus bandwidth" : "beyond the bus bandwidth");
    if (fits && latency_count != job.model.kept.size())
      fail($sformatf(
           "throughput %s: latency measured for %0d of %0d records",
           patterns[p],
           latency_count,
           job.model.kept.size()
           ));
    if (fits && latency_max > bound)
      miss("latency", $sformatf(
           "throughput %s: a record is written %0d cycles after the input beat that completes its last pixel's windows, beyond two line times plus 256 cycles (%0d)",
           patterns[p],
           latency_max,
           bound
           ));
    latency_max         = 0;
    latency_sum         = 0;
    latency_count       = 0;
    encoder_latency_max = 0;
  end
  measure_latency    = 0;
  encoder_beat_times = 0;
  check_error_log("throughput");
endtask

// ===========================================================================
// Staircase of chained merges
// ===========================================================================
// The chain row links steps - 1 labels in one chain, and the row below looks
// them up while the flatten resolves it. The wait shows as the run encoder
// input falling behind the block input, and it must never reach the input as
// a stall. With +stair_split the dense rows are stripes of their own, so the
// wait is seen apart from the cost of adding every run to one component.
// Records are held to the latency bound on every row whose records fit the
// bus. The split form's stripes all end on the last row, beyond it.
task automatic test_stair_chain();
  int                  steps;
  int                  dense;
  int                  bus;
  int                  bpl;
  int                  first_dense;
  int unsigned         line_time;
  int unsigned         bound;
  int                  ending       [int];
  bit                  split;
  bit                  fits;
  usk_ref_ctx          ctx;
  usk_tb_frame         job;
  usk_tb_encoder_frame encoder;
  longint unsigned     stalls;
  longint unsigned     lag;
  longint unsigned     chain_lag;
  longint unsigned     lookup_lag;
  longint unsigned     dense_lag;
  longint unsigned     stair_held;
  longint unsigned     lookup_held;
  longint unsigned     dense_held;
  longint unsigned     fit_latency;
  longint unsigned     burst_latency;
  int                  fit_row;

  steps = 4096;
  dense = 8;
  bus   = 70;
  void'($value$plusargs("stair_steps=%d", steps));
  void'($value$plusargs("stair_dense=%d", dense));
  void'($value$plusargs("tp_bus=%d", bus));
  split       = $test$plusargs("stair_split");
  first_dense = split ? steps + 3 : steps + 1;
  set_backpressure(bus, bus, bus, 2, 40);
  program_ring(0, {8'h30, 32'h0}, 16384);
  ctx             = make_ctx(MAX_WIDTH, first_dense + dense);
  ctx.label_image = 0;
  program_set(0, 1, ctx);
  select_set(0, 1);
  job = new_frame(0, 1);
  job.fill_stair_chain(steps, dense, split);
  job.hblank_min = 32;
  job.hblank_max = 32;
  job.vblank = 64;
  job.name = $sformatf("staircase of %0d chained merges%s", steps - 1, split ? ", split" : "");
  // The run encoder's beat times are left out, because this frame has 8
  // million beats and the bound counts from the block input
  measure_latency    = 1;
  line_time          = (MAX_WIDTH + 3) / 4 + 32;
  bound              = 2 * line_time + 256;
  row_latency_max.delete();
  stalls = cam_stalls(0);
  encoder_frames.delete();
  send(job);

  // The scoreboard takes the probe's frame at frame end, so keep it here
  while (encoder_probed && encoder_frames.size() == 0 && cycle < max_cycles) @(posedge clk);
  encoder = encoder_frames.size() > 0 ? encoder_frames[0] : null;
  wait_done(longint'(job.height) * (job.beats_per_line() + 64) + 200_000, job.name);
  stalls      = cam_stalls(0) - stalls;

  // Lag of each row's last beat at the run encoder behind the block input,
  // and the cycles the run encoder input was held on each row
  chain_lag   = 0;
  lookup_lag  = 0;
  dense_lag   = 0;
  stair_held  = 0;
  lookup_held = 0;
  dense_held  = 0;
  bpl         = job.beats_per_line();
  if (encoder == null)
    fail("stair_chain: the run encoder input was not seen, so the wait cannot be measured");
  else begin
    for (int y = 0; y < int'(job.height); y++) begin
      if (!encoder.row_end.exists(y)) begin
        fail($sformatf("stair_chain: row %0d never reached the run encoder", y));
        break;
      end
      lag = encoder.row_end[y] - job.beat_time[y*bpl+bpl-1];
      if (y <= steps && lag > chain_lag) chain_lag = lag;
      if (y > steps && y < first_dense + 1 && lag > lookup_lag) lookup_lag = lag;
      if (y > steps && lag > dense_lag) dense_lag = lag;
      if (encoder.held.exists(y)) begin
        if (y <= steps) stair_held += encoder.held[y];
        else if (y == steps + 1) lookup_held = encoder.held[y];
        else dense_held += encoder.held[y];
      end
    end
  end

  // Worst latency on rows whose records fit the bus and on the others
  foreach (job.model.kept[i]) begin
    int row;
    row = job.model.kept[i].y_max;
    if (ending.exists(row)) ending[row]++;
    else ending[row] = 1;
  end
  fit_latency   = 0;
  burst_latency = 0;
  fit_row       = -1;
  foreach (row_latency_max[row]) begin
    fits = 100 * (4 * longint'(ending.exists(row) ? ending[row] : 0) +
                  (job.limg_on ? (2 * MAX_WIDTH + 15) / 16 : 0)) <= longint'(line_time) * bus;
    if (!fits) begin
      if (row_latency_max[row] > burst_latency) burst_latency = row_latency_max[row];
    end else if (row_latency_max[row] > fit_latency) begin
      fit_latency = row_latency_max[row];
      fit_row     = row;
    end
  end

  $display(
      "[%0d] stair_chain %0dx%0d%s: %0d input stall cycles, run encoder input held %0d cycles up to the chain row, %0d on the lookup row and %0d on the rows after, lag behind the block input at most %0d up to the chain row, %0d up to the first dense row and %0d on all later rows",
      cycle, job.width, job.height, split ? " split" : "", stalls, stair_held, lookup_held,
      dense_held, chain_lag, lookup_lag, dense_lag);
  $display(
      "[%0d] stair_chain%s: %0d records, latency max %0d mean %0d against %0d, at most %0d on rows within the bus bandwidth (row %0d) and %0d on rows beyond it",
      cycle, split ? " split" : "", job.model.kept.size(), latency_max,
      latency_count ? latency_sum / latency_count : 0, bound, fit_latency, fit_row, burst_latency);
  if (stalls != 0)
    miss("stall", $sformatf(
         "stair_chain: %0d input stall cycles at width %0d with 32 cycles of blanking, none allowed",
         stalls,
         job.width
         ));
  if (latency_count != job.model.kept.size())
    fail($sformatf(
         "stair_chain: latency measured for %0d of %0d records",
         latency_count,
         job.model.kept.size()
         ));
  if (fit_latency > bound)
    miss("latency", $sformatf(
         "stair_chain: a record ending on row %0d is written %0d cycles after the input beat that completes its last pixel's windows, beyond two line times plus 256 cycles (%0d)",
         fit_row,
         fit_latency,
         bound
         ));
  measure_latency     = 0;
  latency_max         = 0;
  latency_sum         = 0;
  latency_count       = 0;
  encoder_latency_max = 0;
  row_latency_max.delete();
  check_error_log("stair_chain");
endtask

// ===========================================================================
// One frame chosen by plusargs, to reproduce a failure
// ===========================================================================
task automatic test_single();
  int width;
  int height;
  int pattern;
  int count;
  int cams;
  int bus;
  int width2;
  int height2;
  width   = 16;
  height  = 4;
  pattern = 0;
  count   = 1;
  cams    = 1;
  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("pattern=%d", pattern));
  void'($value$plusargs("count=%d", count));
  void'($value$plusargs("cams=%d", cams));
  width2  = width;
  height2 = height;
  void'($value$plusargs("width2=%d", width2));
  void'($value$plusargs("height2=%d", height2));
  if ($value$plusargs("bus=%d", bus)) set_backpressure(bus, bus, bus, 2, 40);
  for (int c = 0; c < cams; c++) begin
    usk_ref_ctx ctx;
    ctx = make_ctx(width, height);
    void'($value$plusargs("area_min=%d", ctx.area_min));
    void'($value$plusargs("area_max=%d", ctx.area_max));
    void'($value$plusargs("border=%d", ctx.border_remove));
    void'($value$plusargs("invert=%d", ctx.invert));
    program_set(c, 1, ctx);
    program_set(c, 2, make_ctx(width2, height2));
    select_set(c, 1);
  end
  fork
    begin
      for (int c = 0; c < cams; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < count; k++) begin
            usk_tb_frame job;
            select_set(cc, 1 + k % 2);
            job = new_frame(cc, 1 + k % 2);
            case (pattern)
              0:       job.fill_random(5);
              1:       job.fill_random(25);
              2:       job.fill_random(45);
              3:       job.fill_random(65);
              4:       job.fill_comb();
              5:       job.fill_checker();
              6:       job.fill_spiral();
              7:       job.fill_staircase();
              8:       job.fill_u_recycle();
              default: job.fill_blobs(1 + width * height / 40);
            endcase
            job.name = $sformatf("single pattern %0d", pattern);
            void'($value$plusargs("gap=%d", job.gap_percent));
            void'($value$plusargs("vblank=%d", job.vblank));
            send(job);
          end
        join_none
      end
      wait fork;
    end
  join
  wait_done(20_000, "single");
  check_error_log("single");
endtask

// ===========================================================================
// 10 inject
// ===========================================================================
localparam int INJECT_WIDTH = 128;
localparam int INJECT_HEIGHT = 40;

// Frame for an injection case, the injection being possible while it runs
task automatic send_inject_frame(int c, bit mirror, int memory, bit double_bit, string what,
                                 output usk_tb_frame job);
  job = new_frame(c, 1);
  job.fill_inject(mirror, $urandom_range(24, 4));
  job.ecc_tolerant  = 1;
  job.inject_memory = memory;
  job.inject_double = double_bit;
  job.name          = what;
  send(job);
endtask

// One injection: armed while idle, so the first read of the memory in the
// next frame is struck, or armed once half of a frame is in. The frame that
// clears ARM carries the error, and one clean frame behind it carries the
// ECC count of an error that came after that frame's frame-end record.
task automatic inject_case(int memory, bit double_bit, int bit_a, int bit_b, int c, bit mirror,
                           bit mid_frame);
  usk_tb_frame        job;
  logic        [31:0] data;
  logic        [31:0] arm;
  string              what;
  bit                 applied;
  int                 applied_seq;
  int                 poisoned;

  what = $sformatf(
      "inject memory %0d %s bit %0d%s%s",
      memory,
      double_bit ? "double" : "single",
      bit_a,
      double_bit ? $sformatf(
          " and %0d", bit_b
      ) : "",
      mid_frame ? " mid-frame" : ""
  );
  apb.wr(REG_ECC_CORR, 0);
  apb.wr(REG_ECC_UNCORR, 0);
  ecc_corrected_seen   = 0;
  ecc_uncorrected_seen = 0;
  poisoned_seen        = 0;
  arm                  = {27'b0, double_bit, 3'(memory), 1'b1};
  apb.wr(REG_INJECT_BITS, {6'b0, 10'(bit_b), 6'b0, 10'(bit_a)});
  if (!mid_frame) apb.wr(REG_INJECT, arm);

  applied     = 0;
  applied_seq = 0;
  for (int tries = 0; tries < 3 && !applied; tries++) begin
    send_inject_frame(c, mirror ^ tries[0], memory, double_bit, what, job);
    if (mid_frame && tries == 0) begin
      while (!job.started) @(posedge clk);
      repeat (INJECT_HEIGHT / 2 * (job.beats_per_line() + 48)) @(posedge clk);
      apb.wr(REG_INJECT, arm);
    end
    wait_done(50_000, what);
    apb.rd(REG_INJECT, data);
    if (!data[0]) begin
      applied     = 1;
      applied_seq = job.seq;
    end
  end
  if (!applied) begin
    fail($sformatf("%s: ARM still set after three frames", what));
    apb.wr(REG_INJECT, 0);
  end
  send_inject_frame(c, mirror, -1, 0, {what, " then clean"}, job);
  wait_done(50_000, what);

  // Counted once, in the register and in the frame-end records
  expect_reg(REG_INJECT, 32'h1, 0, {what, ": INJECT.ARM"});
  expect_reg(REG_ECC_CORR, '1, double_bit ? 0 : 1, {what, ": ECC_CORR"});
  expect_reg(REG_ECC_UNCORR, '1, double_bit ? 1 : 0, {what, ": ECC_UNCORR"});
  if (ecc_corrected_seen != (double_bit ? 0 : 1) || ecc_uncorrected_seen != (double_bit ? 1 : 0))
    fail($sformatf(
         "%s: frame-end records count %0d corrected and %0d uncorrected errors",
         what,
         ecc_corrected_seen,
         ecc_uncorrected_seen
         ));

  // Poisoned only where a double-bit error may change a record
  poisoned = (double_bit && (memory == MEM_FEATURES || memory == MEM_RUN_MARKS)) ? 1 : 0;
  if (applied && poisoned_seen != poisoned)
    fail($sformatf("%s: %0d poisoned records, expected %0d", what, poisoned_seen, poisoned));

  // A free list may be read ahead of the frame that takes the label, so
  // that entry's camera and sequence number are not checked
  if (double_bit && applied)
    expect_error(ERR_ECC_DOUBLE, c, applied_seq, memory, memory == MEM_FREE_LISTS, 0,
                 memory == MEM_FREE_LISTS);
  check_error_log(what);
endtask

// Injections into the memories in +inject_mask (all six without it): the
// first and last bit alone, then both, and random bits in mid-frame
task automatic test_inject();
  int                 mask;
  int                 cases;
  logic        [31:0] data;
  usk_tb_frame        job;

  mask = (1 << INJECT_MEMORIES) - 1;
  void'($value$plusargs("inject_mask=%h", mask));
  for (int c = 0; c < CAMERAS; c++) begin
    usk_ref_ctx ctx;
    ctx             = make_ctx(INJECT_WIDTH, INJECT_HEIGHT);
    ctx.label_image = 0;
    program_set(c, 1, ctx);
    select_set(c, 1);
  end
  apb.wr(REG_ERR_IRQ, 3);
  cases = 0;
  for (int memory = 0; memory < INJECT_MEMORIES; memory++) begin
    int width;
    int bit_a;
    int bit_b;
    if (!mask[memory]) continue;
    width = CODEWORD_BITS[memory];
    inject_case(memory, 0, 0, 0, memory % CAMERAS, 0, 0);
    inject_case(memory, 0, width - 1, 0, (memory + 1) % CAMERAS, 1, 0);
    inject_case(memory, 0, $urandom_range(width - 1, 0), 0, (memory + 2) % CAMERAS, 0, 1);
    inject_case(memory, 1, 0, width - 1, (memory + 3) % CAMERAS, 0, 0);
    bit_a = $urandom_range(width - 1, 0);
    bit_b = (bit_a + $urandom_range(width - 1, 1)) % width;
    inject_case(memory, 1, bit_a, bit_b, memory % CAMERAS, 1, 0);
    bit_a = $urandom_range(width - 1, 0);
    bit_b = (bit_a + $urandom_range(width - 1, 1)) % width;
    inject_case(memory, 1, bit_a, bit_b, (memory + 1) % CAMERAS, 0, 1);
    cases += 6;
  end

  // A write while armed replaces the armed injection
  if (mask[MEM_TABLE_FIRST]) begin
    apb.wr(REG_ECC_CORR, 0);
    apb.wr(REG_ECC_UNCORR, 0);
    apb.wr(REG_INJECT_BITS, {6'b0, 10'd7, 6'b0, 10'd3});
    apb.wr(REG_INJECT, {27'b0, 1'b1, 3'(MEM_MERGE_LOG), 1'b1});
    apb.wr(REG_INJECT, {27'b0, 1'b0, 3'(MEM_TABLE_FIRST), 1'b1});
    ecc_corrected_seen   = 0;
    ecc_uncorrected_seen = 0;
    for (int tries = 0; tries < 3; tries++) begin
      send_inject_frame(0, tries[0], MEM_TABLE_FIRST, 0, "inject replaced", job);
      wait_done(50_000, "inject replaced");
      apb.rd(REG_INJECT, data);
      if (!data[0]) break;
    end
    send_inject_frame(0, 0, -1, 0, "inject replaced then clean", job);
    wait_done(50_000, "inject replaced");
    expect_reg(REG_INJECT, 32'h1, 0, "inject replaced: INJECT.ARM");
    expect_reg(REG_ECC_CORR, '1, 1, "inject replaced: ECC_CORR");
    expect_reg(REG_ECC_UNCORR, '1, 0, "inject replaced: ECC_UNCORR");
    if (ecc_corrected_seen != 1 || ecc_uncorrected_seen != 0)
      fail($sformatf(
           "inject replaced: frame-end records count %0d corrected and %0d uncorrected errors",
           ecc_corrected_seen,
           ecc_uncorrected_seen
           ));
    check_error_log("inject replaced");
    cases++;
  end
  $display("[%0d] inject: %0d cases, memories %02h", cycle, cases, mask);
endtask

// ===========================================================================
// 11 gray sources
// ===========================================================================
task automatic test_gray();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  int          frames;
  int          c;
  int          s;
  int          max_width;
  int          max_height;

  max_width  = 90;
  max_height = 16;
  void'($value$plusargs("max_width=%d", max_width));
  void'($value$plusargs("max_height=%d", max_height));

  // Page 0 random, page 1 a checkerboard of the two six-bit halves
  for (int page = 0; page < 2; page++) begin
    apb.wr(REG_LUT_ADDR, {19'b0, 1'(page), 12'h0});
    for (int i = 0; i < 4096; i++) begin
      bit value;
      value = page == 0 ? 1'($urandom_range(1, 0)) : 1'((i / 64 + i % 64) % 2);
      apb.wr(REG_LUT_DATA, {31'b0, value});
      usk_ref_ctx::lut[page][i] = value;
    end
  end

  // Every threshold source under every Sobel shift, then LUT sources
  frames = 48;
  void'($value$plusargs("frames=%d", frames));
  for (int k = 0; k < frames; k++) begin
    int width;
    int height;
    int pattern;
    c               = k % CAMERAS;
    s               = 1 + (k / CAMERAS) % 7;
    width           = k % 6 == 5 ? $urandom_range(3, 1) : $urandom_range(max_width, 4);
    height          = k % 7 == 6 ? $urandom_range(2, 1) : $urandom_range(max_height, 3);
    ctx             = make_ctx(width, height);
    ctx.thr_src     = k % 8;
    ctx.sobel_shift = (k / 8) % 4;
    ctx.invert      = (k % 9 == 4);
    if (k >= 32) begin
      ctx.combine   = 1 + k % 4;
      ctx.lut_src_a = $urandom_range(7, 0);
      ctx.lut_src_b = $urandom_range(7, 0);
      ctx.lut_pair  = $urandom_range(1, 0);
      ctx.lut_page  = $urandom_range(1, 0);
    end

    // Image first, then the window over its own sources
    job     = new(c, s, ctx);
    pattern = $urandom_range(3, 0);
    case (pattern)
      0:       job.fill_gray();
      1:       job.fill_blobs(1 + width * height / 30);
      2:       job.fill_ramp($urandom_range(80, 0) - 40, $urandom_range(300, 0) - 150, 64);
      default: job.fill_ramp($urandom_range(900, 0) - 450, $urandom_range(30, 0) - 15, 2048);
    endcase
    source_window(job, ctx, $urandom_range(50, 10), $urandom_range(100, 55));
    job.ctx = ctx.copy();
    if (selected[c] == s) wait_committed(c);
    program_set(c, s, ctx);
    select_set(c, s);
    job.vblank = $urandom_range(40, 0);
    job.name = $sformatf(
        "gray %0dx%0d source %0d shift %0d window %0d..%0d combine %0d lut %0d/%0d pair %0d pattern %0d",
        width,
        height,
        ctx.thr_src,
        ctx.sobel_shift,
        ctx.thr_lo,
        ctx.thr_hi,
        ctx.combine,
        ctx.lut_src_a,
        ctx.lut_src_b,
        ctx.lut_pair,
        pattern
    );
    send(job);
  end
  wait_done(100_000, "gray");
  check_error_log("gray");
endtask

// ===========================================================================
// 12 morphology
// ===========================================================================
task automatic test_morph();
  int         frames;
  int         max_width;
  int         max_height;
  // Mode pairs for sets 1 to 7: pass, erode and dilate in every order
  int         modes      [7][2] = '{'{1, 1}, '{2, 2}, '{1, 2}, '{2, 1}, '{0, 1}, '{2, 0}, '{0, 0}};
  usk_ref_ctx ctx;

  max_width  = 80;
  max_height = 14;
  void'($value$plusargs("max_width=%d", max_width));
  void'($value$plusargs("max_height=%d", max_height));

  // Different masks and modes in every set of every camera
  for (int c = 0; c < CAMERAS; c++) begin
    for (int s = 1; s < SETS; s++) begin
      ctx = make_ctx($urandom_range(max_width, 1), $urandom_range(max_height, 1));
      for (int k = 0; k < 2; k++) begin
        ctx.morph_mode[k] = modes[(s-1+c)%7][k];
        case ($urandom_range(
            5, 0
        ))
          0:       ctx.morph_mask[k] = 9'h1ff;
          1:       ctx.morph_mask[k] = 9'h0ba;
          2:       ctx.morph_mask[k] = 9'h010 | (9'h1 << (2 * $urandom_range(4, 0)));
          default: ctx.morph_mask[k] = random_mask();
        endcase
      end
      if (GRAY_BUILT && $urandom_range(2, 0) == 0) ctx.thr_src = $urandom_range(4, 1);
      program_set(c, s, ctx);
    end
  end

  frames = 14;
  void'($value$plusargs("frames=%d", frames));
  set_backpressure(70, 70, 80, 2, 30);
  fork
    begin
      for (int c = 0; c < CAMERAS; c++) begin
        automatic int cc = c;
        fork
          for (int k = 0; k < frames; k++) begin
            usk_tb_frame job;
            int          s;
            s = 1 + (k + $urandom_range(6, 0)) % 7;
            select_set(cc, s);
            job = new_frame(cc, s);
            case ($urandom_range(
                4, 0
            ))
              0:       job.fill_random(30);
              1:       job.fill_random(55);
              2:       job.fill_random(75);
              3:       job.fill_checker();
              default: job.fill_blobs(1 + job.width * job.height / 25);
            endcase
            job.vblank = $urandom_range(30, 0);
            job.name = $sformatf("morph set %0d %0dx%0d %s", s, job.width, job.height,
                                 morph_str(sets[cc][s]));
            send(job);
          end
        join_none
      end
      wait fork;
    end
  join
  wait_done(100_000, "morph");
  check_error_log("morph");
endtask

// ===========================================================================
// 13 camera switch with different morphology and widths
// ===========================================================================
task automatic test_switch();
  usk_ref_ctx  ctx;
  usk_tb_frame first;
  usk_tb_frame second;
  int          pairs;
  int          max_width;

  pairs     = 8;
  max_width = 1000;
  void'($value$plusargs("pairs=%d", pairs));
  void'($value$plusargs("max_width=%d", max_width));
  for (int k = 0; k < pairs; k++) begin
    int c0;
    int c1;
    int wide;
    int narrow;
    c0 = k % CAMERAS;
    c1 = (k + 1 + k / CAMERAS) % CAMERAS;
    if (c1 == c0) c1 = (c0 + 1) % CAMERAS;
    wide              = k < 2 ? max_width - 4 * k : $urandom_range(max_width / 2, 64);
    narrow            = $urandom_range(40, 3);

    // Wider after narrower on odd pairs
    ctx               = make_ctx(k % 2 ? narrow : wide, $urandom_range(7, 1));
    ctx.area_min      = $urandom_range(3, 0);
    ctx.morph_mode[0] = k % 2 ? 2 : 1;
    ctx.morph_mask[0] = random_mask();
    ctx.morph_mode[1] = $urandom_range(2, 0);
    ctx.morph_mask[1] = random_mask();
    if (GRAY_BUILT) begin
      ctx.thr_src     = $urandom_range(4, 0);
      ctx.sobel_shift = $urandom_range(3, 1);
    end
    if (selected[c0] == 1) wait_committed(c0);
    program_set(c0, 1, ctx);
    select_set(c0, 1);
    ctx               = make_ctx(k % 2 ? wide : narrow, $urandom_range(7, 1));
    ctx.area_max      = $urandom_range(1, 0) * $urandom_range(40, 4);
    ctx.border_remove = $urandom_range(1, 0);
    ctx.morph_mode[0] = k % 2 ? 1 : $urandom_range(2, 0);
    ctx.morph_mask[0] = random_mask();
    ctx.morph_mode[1] = k % 2 ? $urandom_range(2, 0) : 2;
    ctx.morph_mask[1] = random_mask();
    if (GRAY_BUILT) begin
      ctx.thr_src     = $urandom_range(4, 0);
      ctx.sobel_shift = $urandom_range(3, 1);
    end
    if (selected[c1] == 2) wait_committed(c1);
    program_set(c1, 2, ctx);
    select_set(c1, 2);

    // Blobs down to the last row and the right edge of the first frame
    first = new_frame(c0, 1);
    first.fill_blobs(2 + first.width * first.height / 30);
    for (int x = first.width - 9; x < int'(first.width); x++) first.put(x, first.height - 1, 1);
    first.put(first.width / 2, first.height - 1, 1);
    first.put(first.width / 2 + 1, first.height - 1, 1);
    first.vblank = 0;
    first.name = $sformatf(
        "switch first %0dx%0d source %0d %s",
        first.width,
        first.height,
        sets[c0][1].thr_src,
        morph_str(
            sets[c0][1]
        )
    );
    second = new_frame(c1, 2);
    second.fill_blobs(2 + second.width * second.height / 20);
    for (int x = 0; x < 5; x++) second.put(x, 0, 1);
    second.hold = 1;
    second.name = $sformatf(
        "switch second %0dx%0d source %0d %s",
        second.width,
        second.height,
        sets[c1][2].thr_src,
        morph_str(
            sets[c1][2]
        )
    );
    send(first);
    send(second);
    $display("[%0d] switch pair %0d: camera %0d %s, then camera %0d %s", cycle, k, c0, first.name,
             c1, second.name);
    wait_sent(first, 200_000, "switch");
    second.release_start = 1;
    if (k % 3 == 2) wait_done(50_000, "switch pair");
  end
  wait_done(50_000, "switch");

  // Short frames keep several frames in the stages at once
  for (int c = 0; c < CAMERAS; c++) begin
    ctx = make_ctx(8 + 24 * c, 1 + c % 3);
    random_morph(ctx);
    if (GRAY_BUILT) ctx.thr_src = $urandom_range(4, 0);
    program_set(c, 3, ctx);
    select_set(c, 3);
  end
  for (int k = 0; k < 12; k++) begin
    usk_tb_frame job;
    job = new_frame(k % CAMERAS, 3);
    job.fill_random(50);
    job.vblank = 0;
    job.name = $sformatf("short %0dx%0d %s", job.width, job.height, morph_str(sets[k%CAMERAS][3]));
    send(job);
  end
  wait_done(50_000, "short frames");

  // One camera alternating two sets of different widths and modes
  for (int k = 0; k < 8; k++) begin
    usk_tb_frame job;
    ctx = make_ctx(k % 2 ? $urandom_range(max_width, 64) : $urandom_range(40, 2),
                   $urandom_range(5, 1));
    random_morph(ctx);
    if (GRAY_BUILT) ctx.thr_src = $urandom_range(4, 0);
    if (selected[2] == 4 + k % 2) wait_committed(2);
    program_set(2, 4 + k % 2, ctx);
    select_set(2, 4 + k % 2);
    job = new_frame(2, 4 + k % 2);
    job.fill_blobs(1 + job.width * job.height / 20);
    for (int x = 0; x < int'(job.width); x += 3) job.put(x, job.height - 1, 1);
    job.vblank = 0;
    job.name = $sformatf("same camera %0dx%0d source %0d %s", job.width, job.height, ctx.thr_src,
                         morph_str(ctx));
    send(job);
  end
  wait_done(50_000, "same camera");
  check_error_log("switch");
endtask

// ===========================================================================
// 14 lone frames, each followed by idle
// ===========================================================================
task automatic test_lone();
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  longint unsigned sent_at;
  int              heights [6] = '{1, 2, 3, 4, 6, 9};

  foreach (heights[k]) begin
    ctx = make_ctx(k % 2 ? 97 : 64, heights[k]);
    if (MORPH_BUILT) begin
      ctx.morph_mode[0] = 2;
      ctx.morph_mask[0] = 9'h1ff;
      ctx.morph_mode[1] = k % 3;
      ctx.morph_mask[1] = random_mask();
    end
    if (GRAY_BUILT) ctx.thr_src = k % 2 ? 3 : 1;
    program_set(0, 1 + k % 2, ctx);
    select_set(0, 1 + k % 2);
    job = new_frame(0, 1 + k % 2);
    job.fill_blobs(4);
    for (int x = 30; x < 50; x++) job.put(x, heights[k] - 1, 1);
    job.put(ctx.width - 1, heights[k] - 1, 1);
    job.name = $sformatf("lone %0dx%0d %s", ctx.width, heights[k], morph_str(ctx));
    send(job);
    while (!(job.sent)) @(posedge clk);
    sent_at = cycle;
    wait_done(30_000, job.name);
    $display("[%0d] lone: %s read %0d cycles after the last beat", cycle, job.name,
             cycle - sent_at);
  end
  check_error_log("lone");
endtask

// ===========================================================================
// 15 cuts near the reach of the incomplete rule
// ===========================================================================
task automatic test_cuts();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  int          truncs;
  int          frames;

  frames = 40;
  void'($value$plusargs("frames=%d", frames));
  truncs = 0;
  for (int k = 0; k < frames; k++) begin
    int row;
    int col;
    int phase;
    int width;
    // An early start of frame must not wait out a timeout first
    width       = $urandom_range(50, 44);
    ctx         = make_ctx(width, 12);
    ctx.timeout = k % 3 == 2 ? 0 : 300;
    if (k % 2 == 1) begin
      if (MORPH_BUILT) random_morph(ctx);
      if (GRAY_BUILT) ctx.thr_src = $urandom_range(4, 0);
    end
    if (selected[0] == 1 + k % 2) wait_committed(0);
    program_set(0, 1 + k % 2, ctx);
    select_set(0, 1 + k % 2);
    job = new_frame(0, 1 + k % 2);
    job.fill_random(0);

    // Dots on the rows around R - S - 1, spaced so that none touch
    row   = $urandom_range(11, 0);
    col   = 4 * $urandom_range((width - 1) / 4, 1);
    phase = $urandom_range(3, 0);
    for (int y = row - STAGES_3X3 - 3; y <= row; y++)
    for (int x = (y % 2 ? 2 : 0) + phase; x < width; x += 4) job.put(x, y, 1);
    case (k % 3)
      0: begin
        job.fault       = FAULT_SHORT;
        job.fault_row   = row;
        job.fault_beats = col / 4;
        job.send_rest   = $urandom_range(1, 0);
      end
      1: begin
        job.fault        = FAULT_STALL;
        job.fault_row    = row;
        job.fault_beats  = row == 0 ? col / 4 : $urandom_range(1, 0) * col / 4;
        job.fault_cycles = 2000;
      end
      default: begin
        job.fault     = FAULT_EARLY_SOF;
        job.fault_row = row == 0 ? 1 : row;
        job.vblank    = 8;
      end
    endcase
    truncs++;
    job.name = $sformatf(
        "cut kind %0d row %0d beats %0d phase %0d source %0d %s",
        k % 3,
        job.fault_row,
        job.fault_beats,
        phase,
        ctx.thr_src,
        morph_str(
            ctx
        )
    );
    send(job);

    // The log holds 16 entries, emptied after a frame that needs no follower
    if (k % 6 == 3) begin
      while (!(cam_idle(0))) @(posedge clk);
      wait_done(100_000, "cuts");
      check_error_log("cuts");
    end
  end
  while (!(cam_idle(0))) @(posedge clk);
  wait_done(100_000, "cuts");
  check_error_log("cuts");
  expect_reg(cam_reg(0, CAM_TRUNCS), '1, truncs, "CAM_TRUNCS");
endtask

// ===========================================================================
// 16 histograms of back-to-back frames from changing cameras
// ===========================================================================
task automatic test_hist();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  int          frames;
  int          max_width;
  int          max_height;
  int          c;
  int          s;
  int          shorts;

  frames     = 24;
  max_width  = 160;
  max_height = 12;
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("max_width=%d", max_width));
  void'($value$plusargs("max_height=%d", max_height));
  if (!STATS_BUILT) $display("[%0d] hist: histogram not built, frames checked without it", cycle);

  c      = $urandom_range(CAMERAS - 1, 0);
  shorts = 0;
  for (int k = 0; k < frames; k++) begin
    int width;
    int height;
    int pattern;

    // Never the camera of the frame before
    c      = (c + $urandom_range(CAMERAS - 1, 1)) % CAMERAS;
    s      = $urandom_range(SETS - 1, 1);
    width  = k % 5 == 4 ? $urandom_range(7, 1) : $urandom_range(max_width, 8);
    height = k % 7 == 6 ? 1 : $urandom_range(max_height, 2);
    ctx    = make_ctx(width, height);
    if (GRAY_BUILT) ctx.thr_src = $urandom_range(4, 0);
    if (MORPH_BUILT && $urandom_range(1, 0) == 0) random_morph(ctx);

    // Steep and shallow ramps, and now and then the whole range at random
    job     = new(c, s, ctx);
    pattern = $urandom_range(3, 0);
    case (pattern)
      0:       job.fill_ramp($urandom_range(64, 0) - 32, $urandom_range(400, 0) - 200, 15);
      1:       job.fill_ramp($urandom_range(1200, 0) - 600, $urandom_range(40, 0) - 20, 300);
      2:       job.fill_ramp($urandom_range(4, 0) - 2, $urandom_range(4, 0) - 2, 0);
      default: job.fill_gray();
    endcase
    source_window(job, ctx, $urandom_range(40, 5), $urandom_range(100, 60));
    job.ctx = ctx.copy();

    // A short line now and then, so the padded rest is left out of the bins
    if (k % 6 == 5 && height > 1 && job.beats_per_line() > 1) begin
      job.fault       = FAULT_SHORT;
      job.fault_row   = $urandom_range(height - 1, 0);
      job.fault_beats = $urandom_range(job.beats_per_line() - 1, 1);
      shorts++;
    end
    if (selected[c] == s) wait_committed(c);
    program_set(c, s, ctx);
    select_set(c, s);
    job.hblank_min = 32;
    job.hblank_max = 32 + $urandom_range(8, 0);
    job.vblank = $urandom_range(4, 0);
    job.name = $sformatf(
        "hist %0dx%0d pattern %0d source %0d window %0d..%0d fault %0d row %0d beats %0d",
        width,
        height,
        pattern,
        ctx.thr_src,
        ctx.thr_lo,
        ctx.thr_hi,
        job.fault,
        job.fault_row,
        job.fault_beats
    );
    send(job);
  end
  wait_done(100_000, "hist");
  check_error_log("hist");
  $display("[%0d] hist: %0d frames sent, %0d with a short line", cycle, frames, shorts);

  // Reset in the middle of a frame, then a frame as soon as the camera is
  // enabled again, so its bins start from the cleared buffers
  begin
    usk_tb_frame     cut_job;
    longint unsigned released;
    longint unsigned stalls;
    longint unsigned enabled;
    program_set(1, 1, make_ctx(64, 16));
    select_set(1, 1);
    cut_job = new_frame(1, 1);
    cut_job.fill_gray();
    cut_job.name = "hist before reset";
    send(cut_job);
    while (!(cam1.beats > 0 && cut_job.started && cut_job.beat_time[8*16] != 0)) @(posedge clk);
    pause_readers(1);
    rst_n <= 1'b0;
    cams_flush();
    repeat (6) @(posedge clk);
    clear_state();
    rst_n <= 1'b1;
    released = cycle;
    @(posedge clk);

    // Sets are kept through reset, so set 1 still holds the 64x16 frame
    program_ring(1, {8'h51, 32'h0}, 256);
    apb.wr(cam_reg(1, CAM_SELECT), 1);
    selected[1] = 1;
    apb.wr(cam_reg(1, CAM_CTRL), 1);
    apb.wr(REG_CTRL, 1);
    enabled = cycle - released;
    job     = new_frame(1, 1);
    job.fill_ramp($urandom_range(200, 0) - 100, $urandom_range(200, 0) - 100, 40);
    job.name = "hist after reset";
    stalls   = cam_stalls(1);
    send(job);
    pause_readers(0);
    wait_done(50_000, "hist after reset");
    $display(
        "[%0d] hist: frame after reset enabled %0d cycles after reset, first beat taken at %0d, %0d input stall cycles",
        cycle, enabled, job.beat_time[0] - released, cam_stalls(1) - stalls);
    check_error_log("hist after reset");
  end
endtask

// ===========================================================================
// One image file under chosen stages and cut, to reproduce a failure
// ===========================================================================
task automatic test_probe();
  string       path;
  string       rows [$];
  int unsigned w;
  int unsigned h;
  int          kind;
  usk_ref_ctx  ctx;
  usk_tb_frame job;

  path = "";
  kind = 0;
  void'($value$plusargs("image=%s", path));
  if (!read_case(path, w, h, rows)) begin
    fail($sformatf("cannot read image %s", path));
    return;
  end
  ctx         = make_ctx(w, h);
  ctx.timeout = 300;
  void'($value$plusargs("mode0=%d", ctx.morph_mode[0]));
  void'($value$plusargs("mask0=%h", ctx.morph_mask[0]));
  void'($value$plusargs("mode1=%d", ctx.morph_mode[1]));
  void'($value$plusargs("mask1=%h", ctx.morph_mask[1]));
  void'($value$plusargs("source=%d", ctx.thr_src));
  void'($value$plusargs("shift=%d", ctx.sobel_shift));
  void'($value$plusargs("low=%d", ctx.thr_lo));
  void'($value$plusargs("high=%d", ctx.thr_hi));
  program_set(0, 1, ctx);
  select_set(0, 1);
  job = new_frame(0, 1);
  job.load_case(rows);
  void'($value$plusargs("fault=%d", kind));
  void'($value$plusargs("row=%d", job.fault_row));
  void'($value$plusargs("beats=%d", job.fault_beats));
  case (kind)
    1:       job.fault = FAULT_SHORT;
    2: begin
      job.fault        = FAULT_STALL;
      job.fault_cycles = 2000;
    end
    3:       job.fault = FAULT_EARLY_SOF;
    4:       job.fault = FAULT_LONG;
    default: ;
  endcase
  job.name = $sformatf("probe %s %s fault %0d", path, morph_str(ctx), kind);
  send(job);
  if (kind == 3) begin
    // A second frame ends the first one early
    job = new_frame(0, 1);
    job.fill_random(0);
    job.name = "probe follower";
    send(job);
  end
  wait_done(20_000, "probe");
  check_error_log("probe");
endtask

// ===========================================================================
// Label image tests by name
// ===========================================================================
final
  if (limg_frames > 0)
    $display(
        "label image: %0d frames checked, %0d pixels, publication after the last response %0d times, unresolved within one poll %0d times",
        limg_frames,
        limg_pixels,
        limg_published_clear,
        limg_published_unresolved
    );

task automatic test_limg(string name);
  case (name)
    "limg_f2":     test_limg_f2();
    "limg_s6":     test_limg_s6();
    "limg_full":   test_limg_full();
    "limg_slverr": test_limg_slverr();
    "limg_regs":   test_limg_regs();
    "limg_drop":   test_limg_drop();
    "limg_late_end": test_limg_late_end();
    "limg_poison": test_limg_poison();
    default:       fail($sformatf("no test named %s", name));
  endcase
endtask

// Case frame with the filter applied to the script's records
task automatic send_case_filtered(int c, int s, string name, usk_ref_ctx base_ctx);
  string       rows[$];
  int unsigned w;
  int unsigned h;
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  if (!read_case({case_dir, "/", name, ".img"}, w, h, rows)) begin
    fail($sformatf("cannot read case %s", name));
    return;
  end
  ctx        = base_ctx.copy();
  ctx.width  = w;
  ctx.height = h;
  if (selected[c] == s) wait_committed(c);
  program_set(c, s, ctx);
  select_set(c, s);
  job = new_frame(c, s);
  job.load_case(rows);
  job.name = name;
  if (read_expected({case_dir, "/", name, ".exp"}, job.scipy, job.scipy_fg)) begin
    job.have_scipy = 1;
    for (int k = job.scipy.size() - 1; k >= 0; k--) begin
      if (job.scipy[k][0] < ctx.area_min || (ctx.area_max != 0 && job.scipy[k][0] > ctx.area_max) ||
          (ctx.border_remove && job.scipy[k][16] != 0))
        job.scipy.delete(k);
    end
  end else fail($sformatf("cannot read expected records of %s", name));
  send(job);
endtask

// ===========================================================================
// 17 review case F2: a remap entry that could be read as an ID or a record
// ===========================================================================
task automatic test_limg_f2();
  usk_ref_ctx ctx;
  string      names[2] = '{"limg_f2", "limg_f2_late"};

  limg_watch_stop = 0;
  fork
    limg_watch(0);
  join_none

  // Two cameras in turn, so both remap buffers are reused with stale entries
  for (int k = 0; k < 12; k++) begin
    int c;
    c = k % 2;
    if (k % 3 != 2) begin
      ctx             = make_ctx(1, 1);
      ctx.area_min    = 2;
      ctx.label_image = 1;
      send_case_filtered(c, 1 + k % 2, names[(k/2)%2], ctx);
    end else begin
      usk_tb_frame job;
      ctx             = make_ctx($urandom_range(96, 8), $urandom_range(16, 2));
      ctx.area_min    = $urandom_range(3, 0);
      ctx.label_image = 1;
      if (selected[c] == 3) wait_committed(c);
      program_set(c, 3, ctx);
      select_set(c, 3);
      job = new_frame(c, 3);
      job.fill_blobs(1 + job.width * job.height / 30);
      job.name = $sformatf("between %0dx%0d", job.width, job.height);
      send(job);
    end
    if (k % 4 == 3) wait_done(50_000, "limg_f2");
  end
  wait_done(50_000, "limg_f2");

  // The same images back to back on one camera with the filter off and on
  for (int k = 0; k < 6; k++) begin
    ctx             = make_ctx(1, 1);
    ctx.area_min    = k % 2 ? 2 : 0;
    ctx.label_image = 1;
    send_case_filtered(0, 4 + k % 2, names[k%2], ctx);
  end
  wait_done(50_000, "limg_f2 back to back");

  // A frame without foreground gives no ID and writes no table
  begin
    usk_tb_frame job;
    ctx             = make_ctx(40, 6);
    ctx.label_image = 1;
    program_set(1, 6, ctx);
    select_set(1, 6);
    job = new_frame(1, 6);
    job.fill_random(0);
    job.name = "no foreground";
    send(job);
    wait_done(50_000, "limg_f2 empty");
  end
  limg_watch_stop = 1;
  check_error_log("limg_f2");
endtask

// ===========================================================================
// 18 review case S6: scattered IDs joined by one bar at full width
// ===========================================================================
task automatic test_limg_s6();
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  longint unsigned stalls   [2];
  bit              bus_done;

  program_ring(0, {8'h30, 32'h0}, 1024);
  for (int on = 0; on < 2; on++) begin
    ctx             = make_ctx(MAX_WIDTH, 36);
    ctx.label_image = on;
    if (!LIMG_BUILT) ctx.label_image = 0;
    program_set(0, 1 + on, ctx);
    select_set(0, 1 + on);
    job = new_frame(0, 1 + on);
    job.fill_comb_scattered(32);
    job.hblank_min = 32;
    job.hblank_max = 32;
    job.vblank     = 64;
    job.name       = $sformatf("scattered comb, label image %0d", on);

    // Random backpressure, changed every few hundred cycles
    bus_done       = 0;
    fork
      while (!bus_done) begin
        set_backpressure($urandom_range(90, 40), $urandom_range(90, 40), $urandom_range(90, 40), 2,
                         $urandom_range(60, 4));
        repeat ($urandom_range(600, 100)) @(posedge clk);
      end
    join_none
    stalls[on] = cam_stalls(0);
    send(job);
    wait_done(400_000, job.name);
    stalls[on] = cam_stalls(0) - stalls[on];
    bus_done   = 1;
    $display("[%0d] limg_s6: %s %0dx%0d: %0d input stall cycles, %0d IDs needed", cycle, job.name,
             job.width, job.height, stalls[on], job.model.min_ids);
  end
  set_backpressure(100, 100, 100, 2, 12);
  if (stalls[1] != 0)
    fail($sformatf(
         "limg_s6: %0d input stall cycles with the label image on, target 0 (%0d with it off)",
         stalls[1],
         stalls[0]
         ));
  check_error_log("limg_s6");
endtask

// ===========================================================================
// 19 more IDs than the label image holds
// ===========================================================================
task automatic test_limg_full();
  usk_ref_ctx  ctx;
  usk_tb_frame job;
  int          height;

  height = 34;
  void'($value$plusargs("full_height=%d", height));
  program_ring(0, {8'h31, 32'h0}, 131072);
  ctx             = make_ctx(MAX_WIDTH, height);
  ctx.label_image = LIMG_BUILT;
  program_set(0, 1, ctx);
  select_set(0, 1);
  job = new_frame(0, 1);
  job.fill_dust(2, 2);
  job.name       = $sformatf("dust %0dx%0d", job.width, job.height);
  limg_full_dust = 1;
  send(job);
  $display("[%0d] limg_full: %0d components, %0d IDs needed", cycle, job.model.all_comps.size(),
           job.model.min_ids);
  if (LIMG_BUILT && job.model.min_ids <= LIMG_MAX_IDS)
    fail("limg_full: the frame does not overflow the IDs");
  wait_done(2_000_000, "limg_full");
  limg_full_dust = 0;
  check_error_log("limg_full");

  // The next frame numbers its IDs from 0 again
  ctx             = make_ctx(256, 16);
  ctx.label_image = LIMG_BUILT;
  program_set(0, 2, ctx);
  select_set(0, 2);
  job = new_frame(0, 2);
  job.fill_blobs(60);
  job.name = "after the full frame";
  send(job);
  wait_done(50_000, "after limg_full");
  check_error_log("after limg_full");
endtask

// ===========================================================================
// 20 SLVERR inside one camera's label image
// ===========================================================================
task automatic test_limg_slverr();
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  usk_tb_frame     hit;
  usk_tb_frame     halted;
  bit              done;
  longint unsigned error_time;
  longint unsigned image_addr;

  set_backpressure(80, 80, 80, 2, 30);
  done = 0;

  // Cameras 0, 2 and 3 keep streaming with their label images on
  for (int c = 0; c < CAMERAS; c++) begin
    automatic int cc = c;
    if (c == 1) continue;
    fork
      begin
        int k;
        k = 0;
        while (!done) begin
          ctx             = make_ctx($urandom_range(200, 16), $urandom_range(14, 2));
          ctx.label_image = 1;
          ctx.area_min    = $urandom_range(2, 0);
          if (selected[cc] == 1 + k % 7) wait_committed(cc);
          program_set(cc, 1 + k % 7, ctx);
          select_set(cc, 1 + k % 7);
          job = new_frame(cc, 1 + k % 7);
          job.fill_blobs(1 + job.width * job.height / 30);
          job.name = $sformatf("beside the halt %0dx%0d", job.width, job.height);
          send(job);
          k++;
          while (!(cam_idle(cc) || done)) @(posedge clk);
        end
      end
    join_none
  end

  // Camera 1: a good frame, then SLVERR on row 3 of the next one's image
  ctx             = make_ctx(128, 12);
  ctx.label_image = 1;
  program_set(1, 1, ctx);
  select_set(1, 1);
  job = new_frame(1, 1);
  job.fill_blobs(30);
  job.name = "before the halt";
  send(job);
  hit = new_frame(1, 1);
  hit.fill_blobs(30);
  hit.may_drop  = 1;
  hit.must_drop = 1;
  hit.name      = "halted by its label image";
  send(hit);
  image_addr = hit.limg_base + 3 * hit.limg_stride;
  mem.add_error_range(image_addr, image_addr + 2 * hit.width - 1, 2'b10, 1);
  expect_error(ERR_SLVERR, 1, hit.seq, 0);
  poll_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h1, 200_000, "label image SLVERR");
  expect_reg(cam_reg(1, CAM_IRQ), 32'h4, 32'h4, "CAM_IRQ.HALT after a label image SLVERR");
  error_time = mem.areas[hit.limg_area].error_time;
  if (mem.areas[hit.limg_area].error_resps != 1)
    fail($sformatf(
         "limg_slverr: %0d error responses in the label image", mem.areas[hit.limg_area].error_resps
         ));

  // Halted: a later frame writes nothing at all
  halted = new_frame(1, 1);
  halted.fill_blobs(30);
  halted.may_drop  = 1;
  halted.must_drop = 1;
  halted.name      = "while halted";
  send(halted);
  mem.areas[halted.limg_area].forbidden  = 1;
  mem.areas[halted.remap_area].forbidden = 1;
  while (!(halted.sent)) @(posedge clk);
  repeat (5000) @(posedge clk);
  begin
    int areas[2];
    areas[0] = hit.limg_area;
    areas[1] = hit.remap_area;
    foreach (areas[k]) begin
      if (mem.areas[areas[k]].bursts > 0 && mem.areas[areas[k]].last_aw > error_time + 32)
        fail($sformatf(
             "limg_slverr: %s written at cycle %0d, after the error response at %0d",
             mem.areas[areas[k]].name,
             mem.areas[areas[k]].last_aw,
             error_time
             ));
    end
  end

  // Restart, and the camera's next frame is published with its label image
  apb.wr(cam_reg(1, CAM_CTRL), 32'h3);
  expect_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h0, "HALTED after the restart");
  job = new_frame(1, 1);
  job.fill_blobs(30);
  job.name = "after the restart";
  send(job);
  done = 1;
  for (int c = 0; c < CAMERAS; c++) while (!cam_idle(c)) @(posedge clk);
  wait_done(100_000, "limg_slverr");
  expect_reg(cam_reg(1, CAM_DROPS), '1, 0, "CAM_DROPS after a halt");
  set_backpressure(100, 100, 100, 2, 12);
  check_error_log("limg_slverr");
endtask

// ===========================================================================
// 20a frame-end entry behind a released slot
// ===========================================================================
// A halted camera's frame, 2,048 wide and written nowhere, is followed
// back to back by a frame of the same width on camera 0 under a slow bus.
// The writer finishes that frame at its last row end, and its slot is
// released while its end entry still waits behind the first row of camera
// 1's frame after the restart, which the writer sends at the bus's pace. The
// late entry is counted by the label image checker (cover c_late_end).
//
// That first row carries a dot every 16 columns, and the end entry joins the
// writer's run queue only once the writer has passed most of them, about
// 6,000 cycles after the release.
task automatic test_limg_late_end();
  usk_ref_ctx      ctx;
  usk_tb_frame     job;
  usk_tb_frame     hit;
  usk_tb_frame     halted;
  usk_tb_frame     wide;
  longint unsigned image_addr;
  int              late;

  set_backpressure(100, 100, 100, 2, 12);

  // Camera 1 halts on an SLVERR in its first frame's label image
  ctx             = make_ctx(64, 6);
  ctx.label_image = 1;
  program_set(1, 1, ctx);
  select_set(1, 1);
  hit = new_frame(1, 1);
  hit.fill_blobs(12);
  hit.may_drop  = 1;
  hit.must_drop = 1;
  hit.name      = "halted by its label image";
  send(hit);
  image_addr = hit.limg_base + 2 * hit.limg_stride;
  mem.add_error_range(image_addr, image_addr + 2 * hit.width - 1, 2'b10, 1);
  expect_error(ERR_SLVERR, 1, hit.seq, 0);
  poll_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h1, 200_000, "label image SLVERR");

  // A frame while halted, and a wide one on camera 0 waiting behind it under
  // a slow bus
  ctx             = make_ctx(2048, 40);
  ctx.label_image = 1;
  program_set(1, 2, ctx);
  select_set(1, 2);
  ctx             = make_ctx(2048, 8);
  ctx.label_image = 1;
  program_set(0, 1, ctx);
  select_set(0, 1);
  halted = new_frame(1, 2);
  halted.fill_blobs(20);
  halted.may_drop  = 1;
  halted.must_drop = 1;
  halted.name      = "while halted";
  // Teeth on the left half of the first row, joined by the row below
  wide             = new_frame(0, 1);
  wide.clear();
  for (int x = 0; x < 1024; x++) begin
    if (x % 2 == 0) wide.mark(x, 0);
    wide.mark(x, 1);
  end
  wide.name = "wide behind the halted frame";
  set_backpressure(100, 5, 100, 2, 12);
  fork
    begin
      send(halted);
      mem.areas[halted.limg_area].forbidden  = 1;
      mem.areas[halted.remap_area].forbidden = 1;
    end
    begin
      repeat (4000) @(posedge clk);
      send(wide);
    end
  join
  while (!(halted.sent && wide.sent)) @(posedge clk);

  // Restart, and the camera's next frame is published again
  apb.wr(cam_reg(1, CAM_CTRL), 32'h3);
  expect_reg(cam_reg(1, CAM_STATUS), 32'h1, 32'h0, "HALTED after the restart");
  job = new_frame(1, 2);
  job.fill_blobs(40);

  // Dots along the first row
  for (int x = 8; x < 2048; x += 16) job.put(x, 0, 1);

  job.name = "after the restart";
  send(job);
  wait_done(2_000_000, "limg_late_end");
  set_backpressure(100, 100, 100, 2, 12);
  expect_reg(cam_reg(1, CAM_DROPS), '1, 0, "CAM_DROPS after a halt");

  late = limg_late_taken;
  $display("[%0d] limg_late_end: %0d end entries came after their slot was released", cycle, late);
  if (late == 0) fail("limg_late_end: no end entry came after its slot was released");
  check_error_log("limg_late_end");
endtask

// ===========================================================================
// 21 label image registers
// ===========================================================================
task automatic test_limg_regs();
  logic [15:0] offsets[5] = '{
      LIMG_BASE_LO,
      LIMG_BASE_HI,
      LIMG_STRIDE,
      REMAP_BASE_LO,
      REMAP_BASE_HI
  };
  logic [31:0] masks[5] = '{
      32'hFFFF_FFC0,
      32'h0000_00FF,
      32'h00FF_FFC0,
      32'hFFFF_FFC0,
      32'h0000_00FF
  };
  logic [31:0] written[CAMERAS][5];
  logic [31:0] data;
  bit err;
  usk_ref_ctx ctx;
  usk_tb_frame first;
  usk_tb_frame second;

  // Reset values, then values read back with reserved bits clear
  for (int c = 0; c < CAMERAS; c++) begin
    for (int k = 0; k < 5; k++) begin
      apb.read(cam_reg(c, offsets[k]), data, err);
      if (LIMG_BUILT && (err || data !== 0))
        fail($sformatf(
             "camera %0d register %h reads %h after reset, error %0d", c, offsets[k], data, err));
      if (!LIMG_BUILT && (!err || data !== 0))
        fail($sformatf(
             "camera %0d register %h reads %h, error %0d, without the label image",
             c,
             offsets[k],
             data,
             err
             ));
    end
  end
  for (int round = 0; round < 4; round++) begin
    for (int c = 0; c < CAMERAS; c++) begin
      for (int k = 0; k < 5; k++) begin
        written[c][k] = round == 0 ? '1 : (round == 1 ? '0 : $urandom);
        apb.write(cam_reg(c, offsets[k]), written[c][k], err);
        if (err != !LIMG_BUILT)
          fail($sformatf("write to camera %0d register %h answered error %0d", c, offsets[k], err));
      end
    end
    // Read after every camera was written, so no two registers alias
    for (int c = 0; c < CAMERAS; c++) begin
      for (int k = 0; k < 5; k++) begin
        apb.read(cam_reg(c, offsets[k]), data, err);
        if (data !== (LIMG_BUILT ? written[c][k] & masks[k] : 32'h0))
          fail($sformatf(
               "camera %0d register %h reads %h after %h was written",
               c,
               offsets[k],
               data,
               written[c][k]
               ));
      end
    end
  end
  if (!LIMG_BUILT) begin
    // The option bit asks for a label image the build does not have
    ctx             = make_ctx(64, 8);
    ctx.label_image = 1;
    program_set(0, 1, ctx);
    select_set(0, 1);
    first = new_frame(0, 1);
    first.fill_blobs(10);
    first.name = "option without the label image";
    send(first);
    wait_done(50_000, "limg_regs");
    check_error_log("limg_regs");
    return;
  end

  // A write lands with the next commit: the areas of the second frame are
  // written while the first still streams
  limg_watch_stop = 0;
  fork
    limg_watch(2);
  join_none
  ctx             = make_ctx(160, 40);
  ctx.label_image = 1;
  program_set(2, 1, ctx);
  select_set(2, 1);
  first = new_frame(2, 1);
  first.fill_blobs(40);
  first.hblank_min = 80;
  first.hblank_max = 100;
  first.name       = "streaming while the next areas are written";
  send(first);
  second = new_frame(2, 1);
  second.fill_blobs(40);
  second.name = "after the register writes";
  send(second);
  if (first.sent)
    fail("limg_regs: the first frame ended before the next areas were written, test too weak");
  wait_done(100_000, "limg_regs");
  limg_watch_stop = 1;
  check_error_log("limg_regs");
endtask

// ===========================================================================
// 22 label image of a frame dropped for a full ring
// ===========================================================================
task automatic test_limg_drop();
  usk_tb_frame job;
  usk_tb_frame dropped;
  usk_ref_ctx  ctx;

  // The third frame does not fit the ring and is dropped whole
  program_ring(1, {8'h21, 32'h4000_0000}, 16 + 2 * HIST_RECORDS);
  reader_pause[1] = 1;
  while (!(reader_busy[1] == 0)) @(posedge clk);
  ctx             = make_ctx(96, 10);
  ctx.label_image = 1;
  ctx.area_min    = 2;
  program_set(1, 1, ctx);
  select_set(1, 1);
  for (int k = 0; k < 3; k++) begin
    job = new_frame(1, 1);
    put_dots(job, 5 + k);
    for (int x = 30; x < 60; x++) job.put(x, 3 + k, 1);
    job.put(80, 8, 1);
    job.put(81, 9, 1);
    job.put(90, 1, 1);
    job.name = $sformatf("ring frame %0d", k);
    if (k == 2) begin
      job.may_drop  = 1;
      job.must_drop = 1;
      dropped       = job;
    end
    send(job);
  end
  expect_error(ERR_RING_FULL, 1, dropped.seq, 0);
  poll_reg(cam_reg(1, CAM_DROPS), '1, 1, 100_000, "ring full");
  while (!(dropped.sent)) @(posedge clk);
  reader_pause[1] = 0;
  job             = new_frame(1, 1);
  put_dots(job, 3);
  job.name = "after the drop";
  send(job);
  wait_done(100_000, "limg_drop");
  limg_check_dropped(dropped);
  check_error_log("limg_drop");
endtask
