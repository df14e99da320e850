// =============================================================================
// tb_feat.sv : feature store and completion unit testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_feat;
  import usk_pkg::*;

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  usk_featop_if featop_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_done_if done_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_rec_if rec_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_slot_if slot_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_limg_if limg_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_err_if err_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  usk_inject_t inject;
  logic        ecc_corr;
  logic        ecc_uncorr;

  // The testbench stands in for the equivalence table's ECC events
  logic        table_ecc_corr = 1'b0;
  logic        table_ecc_uncorr = 1'b0;

  usk_feature_store u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .featop    (featop_if.dst),
      .done      (done_if.src),
      .slots     (slot_if.user),
      .limg      (limg_if.store),
      .inject    (inject),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr)
  );

  usk_completion #(
      .ECC_SOURCES(2)
  ) u_comp (
      .clk       (clk),
      .rst_n     (rst_n),
      .ecc_corr  ({ecc_corr, table_ecc_corr}),
      .ecc_uncorr({ecc_uncorr, table_ecc_uncorr}),
      .done      (done_if.dst),
      .slots     (slot_if.user),
      .rec       (rec_if.src),
      .free      (free_if.src),
      .limg      (limg_if.comp),
      .err       (err_if.src),
      .hist_valid(1'b0),
      .hist_ready(),
      .hist_entry('0)
  );

  // ===========================================================================
  // Reference records
  // ===========================================================================
  typedef struct {
    longint area;
    longint x_min;
    longint x_max;
    longint y_min;
    longint y_max;
    longint gray_sum;
    longint gray_min;
    longint gray_max;
    longint sum_x;
    longint sum_y;
    longint sum_x2;
    longint sum_y2;
    longint sum_xy;
    longint xpy_min;
    longint xpy_max;
    longint xmy_min;
    longint xmy_max;
    longint q1;
    longint q2;
    longint q3;
    longint qd;
    longint last_end;
    bit     poison;
    bit     garbage;
    int     pid;
    int     slot;
  } ref_rec_t;

  typedef struct {
    bit             frame_end;
    int             label;
    int             slot;
    ref_rec_t       rec;
    usk_frame_end_t end_info;
    int             pid_count;
    int             link_mark;
  } exp_done_t;

  // Expected label image events
  usk_limg_run_t   exp_runs                 [    $];
  usk_remap_t      exp_links                [int];
  int              link_owner               [int];
  usk_remap_done_t exp_limg_done            [    $];
  int              link_seq = 0;
  int              pid_next                 [SLOTS];
  int              runs_seen = 0;
  int              links_seen = 0;
  int              limg_dones_seen = 0;
  int              limg_full_expected = 0;
  int              limg_full_seen = 0;

  ref_rec_t        model                    [int];
  exp_done_t       exp_done                 [    $];
  usk_rec_entry_t  exp_rec                  [    $];
  bit              pending_free             [int];
  int              pool                     [    $];
  bit              slot_free                [SLOTS];
  int              frame_count              [SLOTS];
  int              frame_filtered           [SLOTS];
  longint          frame_area               [SLOTS];
  bit              frame_poisoned           [SLOTS];
  int              corr_tally = 0;
  int              uncorr_tally = 0;

  longint          cycle = 0;
  longint          close_time               [int];
  longint          rec_push_time            [    $];
  longint          close_latency = 1 << 30;
  longint          record_latency = 1 << 30;
  int              errors = 0;
  int              dones_seen = 0;
  int              recs_seen = 0;
  int              frees_seen = 0;
  int              corr_seen = 0;
  int              uncorr_seen = 0;
  int              singles_armed = 0;
  int              doubles_armed = 0;
  longint          valid_cycles = 0;
  longint          queue_full_cycles = 0;
  bit              measure_issue = 0;
  longint          issue_cycles = 0;
  longint          issue_ops = 0;
  longint          issue_hazard = 0;
  longint          issue_bank = 0;
  longint          issue_credit = 0;
  longint          issue_held = 0;
  longint          stall_cycles = 0;
  bit              measure = 0;
  int              rec_ready_pct = 70;
  int              table_ecc_permille = 10;
  int              free_ready_pct = 80;
  int              done_ready_pct = 100;
  int              limg_ready_pct = 70;
  bit              rate_measure = 0;
  longint          rate_ops = 0;
  longint          rate_first = 0;
  longint          rate_last = 0;
  real             rate_worst = 2.0;
  int              seq_next = 0;

  function automatic longint sq_sum(longint n);
    return n * (n + 1) * (2 * n + 1) / 6;
  endfunction

  function automatic bit limg_on(int slot);
    return LABEL_IMAGE && slot_if.info[slot].ctx.label_image;
  endfunction

  // A close and a frame end as the store must report them
  function automatic void expect_close(int label, int slot);
    exp_done.push_back('{0, label, slot, model[label], '0, 0, link_seq});
    model.delete(label);
  endfunction

  function automatic void expect_end(int slot, usk_frame_end_t info);
    exp_done.push_back('{1, 0, slot, '{default: 0}, info, pid_next[slot], link_seq});
    if (limg_on(slot)) begin
      exp_runs.push_back('{1'b1, 1'b0, 1'b0, SLOT_W'(slot), info.last_row, '0, '0, '0});
      if (pid_next[slot] > int'(PID_MAX_IDS)) limg_full_expected++;
    end
    pid_next[slot] = 0;
  endfunction

  // Add one run or tally to the reference
  function automatic void ref_add(int label, usk_run_feat_t a);
    ref_rec_t r;
    longint   n;
    longint   xs;
    longint   xe;
    longint   y;
    n = a.area;
    if (a.fresh) begin
      r          = '{default: 0};
      r.x_min    = 1 << 30;
      r.y_min    = 1 << 30;
      r.gray_min = 1 << 30;
      r.xpy_min  = 1 << 30;
      r.xmy_min  = 1 << 30;
      r.y_max    = -1;
      r.slot     = a.slot;
      r.pid      = PID_NONE;
      if (limg_on(a.slot)) begin
        if (pid_next[a.slot] < int'(PID_MAX_IDS)) r.pid = pid_next[a.slot];
        if (pid_next[a.slot] < REMAP_ENTRIES) pid_next[a.slot]++;
      end
    end else begin
      r = model[label];
    end
    r.poison |= a.poison;
    if (n == 0) begin
      r.q1 += a.q1;
      r.q2 += a.q2;
      model[label] = r;
      return;
    end
    if (limg_on(a.slot)) begin
      exp_runs.push_back('{1'b0, 1'b0, 1'b0, SLOT_W'(a.slot), a.row, a.x_start, a.x_end, PID_W'(r.pid)});
    end
    xs = a.x_start;
    xe = a.x_end;
    y  = a.row;
    if (y > r.y_max) r.last_end = xe;
    else if (y == r.y_max && xe > r.last_end) r.last_end = xe;
    r.area += n;
    if (xs < r.x_min) r.x_min = xs;
    if (xe > r.x_max) r.x_max = xe;
    if (y < r.y_min) r.y_min = y;
    if (y > r.y_max) r.y_max = y;
    r.gray_sum += a.gray_sum;
    if (a.gray_min < r.gray_min) r.gray_min = a.gray_min;
    if (a.gray_max > r.gray_max) r.gray_max = a.gray_max;
    r.sum_x += a.sum_x;
    r.sum_x2 += a.sum_x2;
    r.sum_y += y * n;
    r.sum_y2 += y * y * n;
    r.sum_xy += y * longint'(a.sum_x);
    if (xs + y < r.xpy_min) r.xpy_min = xs + y;
    if (xe + y > r.xpy_max) r.xpy_max = xe + y;
    if (xs - y + MAX_HEIGHT < r.xmy_min) r.xmy_min = xs - y + MAX_HEIGHT;
    if (xe - y + MAX_HEIGHT > r.xmy_max) r.xmy_max = xe - y + MAX_HEIGHT;
    r.q1 += a.q1;
    r.q2 += a.q2;
    r.q3 += a.q3;
    r.qd += a.qd;
    model[label] = r;
  endfunction

  function automatic void ref_merge(int winner, int loser, bit poison);
    ref_rec_t w;
    ref_rec_t l;
    w = model[winner];
    l = model[loser];
    // A link must be offered before the done of the label its winner ends in
    foreach (link_owner[seq]) begin
      if (link_owner[seq] == loser) link_owner[seq] = winner;
    end
    if (limg_on(w.slot) && l.pid != int'(PID_NONE)) begin
      exp_links[link_seq]  = '{SLOT_W'(w.slot), PID_W'(l.pid), REMAP_ID, PID_W'(w.pid)};
      link_owner[link_seq] = winner;
      link_seq++;
    end
    if (l.y_max > w.y_max) w.last_end = l.last_end;
    else if (l.y_max == w.y_max && l.last_end > w.last_end) w.last_end = l.last_end;
    w.area += l.area;
    w.x_min = (l.x_min < w.x_min) ? l.x_min : w.x_min;
    w.x_max = (l.x_max > w.x_max) ? l.x_max : w.x_max;
    w.y_min = (l.y_min < w.y_min) ? l.y_min : w.y_min;
    w.y_max = (l.y_max > w.y_max) ? l.y_max : w.y_max;
    w.gray_sum += l.gray_sum;
    w.gray_min = (l.gray_min < w.gray_min) ? l.gray_min : w.gray_min;
    w.gray_max = (l.gray_max > w.gray_max) ? l.gray_max : w.gray_max;
    w.sum_x += l.sum_x;
    w.sum_y += l.sum_y;
    w.sum_x2 += l.sum_x2;
    w.sum_y2 += l.sum_y2;
    w.sum_xy += l.sum_xy;
    w.xpy_min = (l.xpy_min < w.xpy_min) ? l.xpy_min : w.xpy_min;
    w.xpy_max = (l.xpy_max > w.xpy_max) ? l.xpy_max : w.xpy_max;
    w.xmy_min = (l.xmy_min < w.xmy_min) ? l.xmy_min : w.xmy_min;
    w.xmy_max = (l.xmy_max > w.xmy_max) ? l.xmy_max : w.xmy_max;
    w.q1 += l.q1;
    w.q2 += l.q2;
    w.q3 += l.q3;
    w.qd += l.qd;
    w.poison |= l.poison | poison;
    w.garbage |= l.garbage;
    model[winner] = w;
    model.delete(loser);
  endfunction

  // Reference record as the filter would see it from the store
  function automatic usk_feat_t ref_to_feat(ref_rec_t r);
    usk_feat_t f;
    f.area     = F_AREA_W'(r.area);
    f.x_min    = COL_W'(r.x_min);
    f.x_max    = COL_W'(r.x_max);
    f.y_min    = ROW_W'(r.y_min);
    f.y_max    = ROW_W'(r.y_max);
    f.gray_sum = GRAY_STATS ? F_GSUM_W'(r.gray_sum) : '0;
    f.gray_min = GRAY_STATS ? PIX_W'(r.gray_min) : '0;
    f.gray_max = GRAY_STATS ? PIX_W'(r.gray_max) : '0;
    f.sum_x    = F_SUM_W'(r.sum_x);
    f.sum_y    = F_SUM_W'(r.sum_y);
    f.sum_x2   = F_SUM_W'(r.sum_x2);
    f.sum_y2   = F_SUM_W'(r.sum_y2);
    f.sum_xy   = F_SUM_W'(r.sum_xy);
    f.xpy_min  = F_DIAG_W'(r.xpy_min);
    f.xpy_max  = F_DIAG_W'(r.xpy_max);
    f.xmy_min  = F_DIAG_W'(r.xmy_min);
    f.xmy_max  = F_DIAG_W'(r.xmy_max);
    f.q1       = F_QUAD_W'(r.q1);
    f.q2       = F_QUAD_W'(r.q2);
    f.q3       = F_QUAD_W'(r.q3);
    f.qd       = F_QUAD_W'(r.qd);
    return f;
  endfunction

  // ===========================================================================
  // Reference filter and record layout
  // ===========================================================================
  function automatic bit ref_format(usk_feat_t f, longint last_end, bit poison, usk_slot_t s,
                                    output usk_comp_rec_t rec);
    longint area;
    longint reach;
    longint euler_sum;
    longint euler;
    bit     border;
    bit     incomplete;
    bit     drop;
    area = f.area;
    reach = NUM_3X3;
    border = f.x_min == 0 || f.y_min == 0 || longint'(f.x_max) == longint'(s.ctx.width) - 1 ||
        longint'(f.y_max) == longint'(s.ctx.height) - 1;
    incomplete = s.cut && (longint'(f.y_max) >= longint'(s.cut_row) - reach ||
        (longint'(f.y_max) == longint'(s.cut_row) - reach - 1 &&
         last_end >= longint'(s.cut_col) - reach - 1));
    drop = area < s.ctx.area_min || (s.ctx.area_max != 0 && area > s.ctx.area_max) ||
        (s.ctx.border_remove && border);
    euler_sum = longint'(f.q1) - longint'(f.q3) - 2 * longint'(f.qd);
    if (euler_sum >= 0) euler = euler_sum / 4;
    else euler = -((-euler_sum + 3) / 4);
    rec                  = '0;
    rec.flags.kind       = KIND_COMPONENT;
    rec.flags.border     = border;
    rec.flags.incomplete = incomplete;
    rec.flags.poisoned   = poison;
    rec.flags.overflowed = s.status.overflowed;
    rec.area             = 27'(f.area);
    rec.x_min            = 13'(f.x_min);
    rec.x_max            = 13'(f.x_max);
    rec.y_min            = 13'(f.y_min);
    rec.y_max            = 13'(f.y_max);
    rec.gray_sum         = 38'(f.gray_sum);
    rec.gray_min         = f.gray_min;
    rec.gray_max         = f.gray_max;
    rec.sum_x            = 38'(f.sum_x);
    rec.sum_y            = 38'(f.sum_y);
    rec.sum_x2           = 51'(f.sum_x2);
    rec.sum_y2           = 51'(f.sum_y2);
    rec.sum_xy           = 50'(f.sum_xy);
    rec.span_xpy         = 14'(longint'(f.xpy_max) - longint'(f.xpy_min));
    rec.span_xmy         = 14'(longint'(f.xmy_max) - longint'(f.xmy_min));
    rec.quad_corner      = 27'(longint'(f.q1) + longint'(f.q3));
    rec.quad_edge        = 27'(f.q2);
    rec.quad_diag        = 27'(f.qd);
    rec.euler            = 26'(euler);
    return drop;
  endfunction

  // ===========================================================================
  // Cover points of the filter and record flags
  // ===========================================================================
  typedef enum int {
    COVER_INCOMPLETE_ROW,
    COVER_INCOMPLETE_COLUMN,
    COVER_COMPLETE_NEAR_CUT,
    COVER_BORDER,
    COVER_DROP_SMALL,
    COVER_DROP_LARGE,
    COVER_DROP_BORDER,
    COVER_EULER_NEGATIVE,
    COVER_POISONED,
    COVER_OVERFLOWED,
    COVER_ECC_AT_END,
    COVER_ECC_TWO_SOURCES,
    COVER_ECC_SATURATED,
    COVERS
  } cover_e;

  int cover_hits[COVERS];

  function automatic void count_cover(usk_feat_t f, longint last_end, usk_slot_t s,
                                      usk_comp_rec_t rec, bit drop);
    longint bottom;
    bottom = longint'(f.y_max) + NUM_3X3;
    if (s.cut && bottom >= s.cut_row) cover_hits[COVER_INCOMPLETE_ROW]++;
    if (s.cut && bottom + 1 == s.cut_row) begin
      if (last_end + NUM_3X3 + 1 >= s.cut_col) cover_hits[COVER_INCOMPLETE_COLUMN]++;
      else cover_hits[COVER_COMPLETE_NEAR_CUT]++;
    end
    if (rec.flags.border) cover_hits[COVER_BORDER]++;
    if (drop && f.area < s.ctx.area_min) cover_hits[COVER_DROP_SMALL]++;
    if (drop && s.ctx.area_max != 0 && f.area > s.ctx.area_max) cover_hits[COVER_DROP_LARGE]++;
    if (drop && s.ctx.border_remove && rec.flags.border) cover_hits[COVER_DROP_BORDER]++;
    if (rec.euler < 0) cover_hits[COVER_EULER_NEGATIVE]++;
    if (rec.flags.poisoned) cover_hits[COVER_POISONED]++;
    if (rec.flags.overflowed) cover_hits[COVER_OVERFLOWED]++;
  endfunction

  // ===========================================================================
  // Done monitor
  // ===========================================================================
  // The dones of one transfer are taken in lane order, which is stream order
  function automatic void take_done(input usk_done_t got);
    begin
      exp_done_t     want;
      usk_comp_rec_t rec;
      usk_end_rec_t  end_rec;
      usk_slot_t     s;
      bit            drop;
      dones_seen++;
      if (exp_done.size() == 0) begin
        $error("done with nothing expected: label %0d", got.label);
        errors++;
      end else begin
        // Components may finish in any order, a frame end only after every
        // close taken before it
        int at;
        at = 0;
        if (!got.frame_end) begin
          at = -1;
          foreach (exp_done[i]) begin
            if (exp_done[i].frame_end) break;
            if (exp_done[i].label == int'(got.label)) begin
              at = i;
              break;
            end
          end
          if (at < 0) at = 0;
        end
        want = exp_done[at];
        exp_done.delete(at);
        s = slot_if.info[want.slot];
        // Every link of a merge into this component has been offered by now
        foreach (exp_links[seq]) begin
          if (seq < want.link_mark && link_owner[seq] == int'(got.label) && !got.frame_end ||
              got.frame_end && seq < want.link_mark) begin
            $error("done of label %0d before the link of merge %0d", got.label, seq);
            errors++;
            break;
          end
        end
        if (got.frame_end != want.frame_end || got.slot != want.slot) begin
          $error("done kind or slot: got end %0b slot %0d, want end %0b slot %0d", got.frame_end,
                 got.slot, want.frame_end, want.slot);
          errors++;
        end else if (want.frame_end) begin
          if (got.end_info != want.end_info) begin
            $error("frame end info mismatch on slot %0d", want.slot);
            errors++;
          end
          if (int'(got.pid_count) != want.pid_count) begin
            $error("frame end ID count %0d, want %0d", got.pid_count, want.pid_count);
            errors++;
          end
          end_rec                 = '0;
          end_rec.flags.kind      = KIND_FRAME_END;
          end_rec.records         = 24'(frame_count[want.slot] - frame_filtered[want.slot]);
          end_rec.camera          = 8'(s.tag.cam);
          end_rec.set             = 8'(s.tag.set);
          end_rec.seq             = s.tag.seq;
          end_rec.status          = s.status;
          end_rec.status[0]       = s.status.truncated | want.end_info.truncated;
          end_rec.status[1]       = s.status.overflowed | want.end_info.overflowed;
          end_rec.width           = 14'(s.ctx.width);
          end_rec.height          = 14'(s.ctx.height);
          end_rec.last_row        = 13'(want.end_info.last_row);
          end_rec.components      = 27'(frame_count[want.slot]);
          end_rec.filtered        = 27'(frame_filtered[want.slot]);
          end_rec.fg_pixels       = 27'(frame_area[want.slot] + want.end_info.unlabeled);
          end_rec.unlabeled       = want.end_info.unlabeled;
          end_rec.ecc_corrected   = 16'(corr_tally);
          end_rec.ecc_uncorrected = 16'(uncorr_tally);
          if (limg_on(want.slot)) begin
            end_rec.ids = 17'(want.pid_count > int'(PID_MAX_IDS) ? int'(PID_MAX_IDS) : want.pid_count);
            end_rec.status[7] = want.pid_count <= int'(PID_MAX_IDS) && !end_rec.status[1] &&
                !frame_poisoned[want.slot];
            exp_limg_done.push_back('{1'b1, '{SLOT_W'(want.slot), '0, REMAP_ID, '0},
                                    PID_COUNT_W'(want.pid_count), frame_poisoned[want.slot]});
          end
          if (corr_tally == 65535 || uncorr_tally == 65535) cover_hits[COVER_ECC_SATURATED]++;
          rec_push_time.push_back(cycle);
          exp_rec.push_back('{ENTRY_FRAME_END, SLOT_W'(want.slot), s.tag.cam, s.tag.seq, end_rec});
          frame_count[want.slot]    = 0;
          frame_filtered[want.slot] = 0;
          frame_area[want.slot]     = 0;
          frame_poisoned[want.slot] = 1'b0;
        end else begin
          usk_feat_t f;
          longint    last_end;
          if (got.label != want.label || got.poison != want.rec.poison) begin
            $error("done label %0d poison %0b, want label %0d poison %0b", got.label, got.poison,
                   want.label, want.rec.poison);
            errors++;
          end
          if (!want.rec.garbage && int'(got.pid) != want.rec.pid) begin
            $error("done label %0d ID %0d, want %0d", got.label, got.pid, want.rec.pid);
            errors++;
          end
          if (want.rec.garbage) begin
            f        = got.feat;
            last_end = got.last_end;
          end else begin
            f        = ref_to_feat(want.rec);
            last_end = want.rec.last_end;
            if (got.feat != f) begin
              $error("done features of label %0d differ:\n got  %p\n want %p", got.label, got.feat,
                     f);
              errors++;
            end
            if (longint'(got.last_end) != last_end) begin
              $error("done bottom end of label %0d: got %0d want %0d", got.label, got.last_end,
                     last_end);
              errors++;
            end
          end
          drop = ref_format(f, last_end, want.rec.poison, s, rec);
          count_cover(f, last_end, s, rec, drop);
          if (limg_on(want.slot) && got.pid != PID_NONE) begin
            exp_limg_done.push_back('{1'b0,
                                    '{
                                        SLOT_W'(want.slot),
                                        got.pid,
                                        REMAP_RECORD,
                                        drop
                                        ?
                                        PID_NONE
                                        :
                                        PID_W
                                        '(
                                        frame_count[want.slot] - frame_filtered[want.slot]
                                        )
                                    },
                                    '0,
                                    1'b0});
          end
          frame_count[want.slot]++;
          frame_filtered[want.slot] += drop;
          if (want.rec.poison) frame_poisoned[want.slot] = 1'b1;
          frame_area[want.slot] += f.area;
          if (!drop) begin
            rec_push_time.push_back(cycle);
            exp_rec.push_back('{ENTRY_COMPONENT, SLOT_W'(want.slot), s.tag.cam, s.tag.seq, rec});
          end
          pending_free[want.label] = 1'b1;
          if (close_time.exists(want.label) && cycle - close_time[want.label] < close_latency) begin
            close_latency = cycle - close_time[want.label];
          end
        end
      end
    end
  endfunction

  // A held transfer keeps its lanes and data until taken
  logic      [DONE_LANES-1:0] done_held_valid;
  usk_done_t [DONE_LANES-1:0] done_held_data;
  bit                         done_held = 1'b0;

  always @(posedge clk) begin
    if (rst_n && done_held) begin
      if (done_if.valid != done_held_valid) begin
        $error("done lanes changed while held: %b, was %b", done_if.valid, done_held_valid);
        errors++;
      end
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_held_valid[lane] && done_if.data[lane] != done_held_data[lane]) begin
          $error("done lane %0d changed while held", lane);
          errors++;
        end
      end
    end
    done_held       = rst_n && done_if.valid != '0 && !done_if.ready;
    done_held_valid = done_if.valid;
    done_held_data  = done_if.data;

    if (rst_n && done_if.valid != '0) begin
      if (done_if.valid[1] && !done_if.valid[0]) begin
        $error("done on lane 1 alone");
        errors++;
      end
      if (done_if.valid[1] && (done_if.data[0].frame_end || done_if.data[1].frame_end)) begin
        $error("frame end shares a done transfer");
        errors++;
      end
    end
    if (rst_n && done_if.ready) begin
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_if.valid[lane]) take_done(done_if.data[lane]);
      end
    end

    // ECC counts, cleared as a frame end is taken. An event in that cycle
    // belongs to the next frame end.
    if (!rst_n) begin
      corr_tally   = 0;
      uncorr_tally = 0;
    end else begin
      int corr_step;
      int uncorr_step;
      corr_step   = int'(ecc_corr) + int'(table_ecc_corr);
      uncorr_step = int'(ecc_uncorr) + int'(table_ecc_uncorr);
      if (corr_step == 2 || uncorr_step == 2) cover_hits[COVER_ECC_TWO_SOURCES]++;
      if (done_if.valid[0] && done_if.ready && done_if.data[0].frame_end) begin
        if (corr_step + uncorr_step > 0) cover_hits[COVER_ECC_AT_END]++;
        corr_tally   = corr_step;
        uncorr_tally = uncorr_step;
      end else begin
        corr_tally   = corr_tally + corr_step > 65535 ? 65535 : corr_tally + corr_step;
        uncorr_tally = uncorr_tally + uncorr_step > 65535 ? 65535 : uncorr_tally + uncorr_step;
      end
    end
  end

  // ===========================================================================
  // Label image monitors
  // ===========================================================================
  // Remap entries are taken in lane order, which is the order of their dones
  function automatic void take_limg_done(input usk_remap_done_t got);
    usk_remap_done_t want;
    limg_dones_seen++;
    if (exp_limg_done.size() == 0) begin
      $error("label image done with nothing expected: %p", got);
      errors++;
    end else begin
      want = exp_limg_done.pop_front();
      if (got != want) begin
        $error("label image done:\n got  %p\n want %p", got, want);
        errors++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && limg_if.run_ready) begin
      if (limg_if.run_valid[1] && !limg_if.run_valid[0]) begin
        $error("label image run on lane 1 alone");
        errors++;
      end
      for (int i = 0; i < 2; i++) begin
        if (limg_if.run_valid[i]) begin
          runs_seen++;
          if (exp_runs.size() == 0) begin
            $error("label image run with nothing expected: %p", limg_if.run[i]);
            errors++;
          end else begin
            usk_limg_run_t want;
            want = exp_runs.pop_front();
            if (limg_if.run[i] != want) begin
              $error("label image run %0d:\n got  %p\n want %p", runs_seen, limg_if.run[i], want);
              errors++;
            end
          end
        end
      end
    end
    if (rst_n && limg_if.link_ready) begin
      for (int i = 0; i < 2; i++) begin
        if (limg_if.link_valid[i]) begin
          int found;
          links_seen++;
          found = -1;
          foreach (exp_links[seq]) begin
            if (exp_links[seq] == limg_if.link[i]) begin
              found = seq;
              break;
            end
          end
          if (found < 0) begin
            $error("unexpected link %p", limg_if.link[i]);
            errors++;
          end else begin
            exp_links.delete(found);
            link_owner.delete(found);
          end
        end
      end
    end
    if (rst_n && limg_if.done_valid[0] && limg_if.done[0].frame_end &&
        limg_if.done_valid[DONE_LANES-1:1] != '0) begin
      $error("label image frame end shares its transfer");
      errors++;
    end
    for (int lane = 1; lane < DONE_LANES; lane++) begin
      if (rst_n && limg_if.done_valid[lane] && limg_if.done[lane].frame_end) begin
        $error("label image frame end on lane %0d", lane);
        errors++;
      end
    end
    if (rst_n && limg_if.done_ready) begin
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (limg_if.done_valid[lane]) take_limg_done(limg_if.done[lane]);
      end
    end
    if (rst_n && err_if.valid) begin
      if (err_if.err.code != ERR_LIMG_FULL) begin
        $error("unexpected error code %0d", err_if.err.code);
        errors++;
      end
      limg_full_seen++;
    end
  end

  // ===========================================================================
  // Record and free monitors
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && rec_if.valid && rec_if.ready) begin
      usk_rec_entry_t want;
      recs_seen++;
      if (exp_rec.size() == 0) begin
        $error("record with nothing expected");
        errors++;
      end else begin
        want = exp_rec.pop_front();
        if (rec_push_time.size() > 0) begin
          longint pushed;
          pushed = rec_push_time.pop_front();
          if (cycle - pushed < record_latency) record_latency = cycle - pushed;
        end
        if (rec_if.data != want) begin
          $error("record %0d differs:\n got  %h\n want %h", recs_seen, rec_if.data, want);
          errors++;
        end
        if (want.kind == ENTRY_FRAME_END) slot_free[want.slot] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int lane = 0; lane < DONE_LANES; lane++) begin
      if (rst_n && free_if.valid[lane] && free_if.ready) begin
        frees_seen++;
        if (!pending_free.exists(free_if.label[lane])) begin
          $error("free of label %0d that has no finished record", free_if.label[lane]);
          errors++;
        end else begin
          pending_free.delete(free_if.label[lane]);
          pool.push_back(free_if.label[lane]);
        end
      end
    end
    if (rst_n && u_comp.push_valid && !u_comp.push_ready) queue_full_cycles++;
    if (measure_issue && rst_n) begin
      issue_cycles++;
      for (int l = 0; l < 2; l++) begin
        if (u_store.issue_valid[l]) issue_ops++;
        if (u_store.issue_valid[l] && u_store.issue_select[l] != 0) issue_hazard++;
      end
      if (u_store.u_dispatch.head_valid && u_store.u_dispatch.go == 0) issue_bank++;
      if (u_store.u_dispatch.head_valid && u_store.u_dispatch.go == 1 &&
          u_store.u_dispatch.present[1])
        issue_credit++;
      if (featop_if.valid && !featop_if.ready) issue_held++;
    end
    if (rst_n && ecc_corr) corr_seen++;
    if (rst_n && ecc_uncorr) uncorr_seen++;
    if (rate_measure && featop_if.valid && featop_if.ready) begin
      if (rate_ops == 0) rate_first = cycle;
      rate_last = cycle;
      for (int i = 0; i < FEAT_ADD_LANES; i++) rate_ops += featop_if.data.add_valid[i];
    end
    if (measure && featop_if.valid) begin
      valid_cycles++;
      if (!featop_if.ready) stall_cycles++;
    end
  end

  // Latency from an accepted close to its done, and from a done to its record
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && featop_if.valid && featop_if.ready) begin
      for (int i = 0; i < FEAT_CLOSE_LANES; i++) begin
        if (featop_if.data.close_valid[i]) close_time[featop_if.data.close[i].label] = cycle;
      end
    end
  end


  always @(posedge clk) begin
    rec_if.ready       <= ($urandom % 100) < rec_ready_pct;
    table_ecc_corr     <= ($urandom % 1000) < table_ecc_permille;
    table_ecc_uncorr   <= ($urandom % 1000) < table_ecc_permille;
    free_if.ready      <= ($urandom % 100) < free_ready_pct;
    limg_if.run_ready  <= ($urandom % 100) < limg_ready_pct;
    limg_if.link_ready <= ($urandom % 100) < limg_ready_pct;
    limg_if.done_ready <= ($urandom % 100) < limg_ready_pct;
  end

  // ===========================================================================
  // Knobs of the current phase
  // ===========================================================================
  int p_fresh = 30;
  int p_run = 70;
  int p_tally = 40;
  int p_merge = 25;
  int p_chain = 50;
  int p_close = 20;
  int p_gap = 20;
  int p_poison = 2;
  int sink_label = 0;
  int max_run = 40;
  int live           [$];
  bit dense = 0;
  int dense_next = 0;

  function automatic int pick_live();
    return live[$urandom%live.size()];
  endfunction

  function automatic void drop_live(int label);
    foreach (live[i]) begin
      if (live[i] == label) begin
        live.delete(i);
        return;
      end
    end
  endfunction

  function automatic usk_run_feat_t make_run(input usk_run_feat_t base, input int width,
                                             input int row);
    usk_run_feat_t a;
    longint        n;
    longint        spread;
    a         = base;
    a.row     = ROW_W'(row);
    a.x_start = COL_W'($urandom % width);
    n         = 1 + $urandom % max_run;
    if (a.x_start + n > width) n = width - a.x_start;
    if ($urandom % 8 == 0) a.x_start = '0;
    if (a.x_start + n > width) n = width - a.x_start;
    a.x_end    = COL_W'(a.x_start + n - 1);
    a.area     = RUN_AREA_W'(n);
    a.sum_x    = RUN_SUMX_W'((longint'(a.x_start) + a.x_end) * n / 2);
    a.sum_x2   = RUN_SUMX2_W'(sq_sum(a.x_end) - (a.x_start == 0 ? 0 : sq_sum(a.x_start - 1)));
    a.gray_min = PIX_W'($urandom % 4096);
    a.gray_max = a.gray_min + PIX_W'($urandom % (4096 - a.gray_min));
    spread     = n * (a.gray_max - a.gray_min);
    a.gray_sum = RUN_GSUM_W'(n * a.gray_min + (spread == 0 ? 0 : $urandom % (spread + 1)));
    a.q1       = RUN_QUAD_W'($urandom % (n + 2));
    a.q2       = RUN_QUAD_W'($urandom % (n + 2));
    a.q3       = RUN_QUAD_W'($urandom % (n + 1));
    a.qd       = RUN_QUAD_W'($urandom % 3);
    return a;
  endfunction

  // Build one transfer, apply it to the reference and queue its dones
  function automatic usk_featop_t make_transfer(input int slot, input int width, input int row,
                                                input bit end_frame, input int height);
    usk_featop_t t;
    int          losers [$];
    int          closes;
    t = '0;

    // Runs and tallies in lane order, so a fresh label is added first
    for (int lane = 0; lane < FEAT_ADD_LANES; lane++) begin
      usk_run_feat_t         a;
      bit                    is_run;
      logic          [287:0] noise;
      a      = '0;
      is_run = (lane < 2 || $urandom % 3 == 0) && ($urandom % 100) < p_run;
      if (dense) begin
        is_run = lane < 2;
      end
      if (is_run) begin
        if (dense) begin
          a.label    = LABEL_W'(live[dense_next]);
          dense_next = (dense_next + 1) % live.size();
        end else if ((live.size() == 0 || ($urandom % 100) < p_fresh) && pool.size() > 0) begin
          a.label = LABEL_W'(pool.pop_front());
          a.fresh = 1'b1;
          live.push_back(a.label);
        end else if (live.size() > 0) begin
          a.label = LABEL_W'(pick_live());
        end else begin
          continue;
        end
        a = make_run(a, width, row);
      end else if ((dense || ($urandom % 100) < p_tally) && live.size() > 0) begin
        noise = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        a = usk_run_feat_t'(noise[$bits(usk_run_feat_t)-1:0]);
        a.label = LABEL_W'(pick_live());
        a.fresh = 1'b0;
        a.area = '0;
        a.q1 = dense || $urandom % 2 ? '0 : RUN_QUAD_W'($urandom % 4);
        a.q2 = dense || $urandom % 2 ? '0 : RUN_QUAD_W'($urandom % 4);
      end else begin
        continue;
      end
      a.slot            = SLOT_W'(slot);
      a.poison          = ($urandom % 1000) < p_poison;
      t.add_valid[lane] = 1'b1;
      t.add[lane]       = a;
      ref_add(a.label, a);
    end

    // Merges, with chains and shared winners when p_chain says so
    for (int lane = 0; lane < FEAT_MERGE_LANES; lane++) begin
      int winner;
      int loser;
      if (live.size() < 2 || ($urandom % 100) >= p_merge) continue;
      winner = pick_live();
      if (sink_label != 0 && model.exists(sink_label)) winner = sink_label;
      if (lane == 1 && t.merge_valid[0] && ($urandom % 100) < p_chain) begin
        if ($urandom % 2) begin
          loser = t.merge[0].winner;
          do winner = pick_live(); while (winner == loser);
        end else begin
          winner = t.merge[0].winner;
          do loser = pick_live(); while (loser == winner);
        end
      end else begin
        do loser = pick_live(); while (loser == winner);
      end
      t.merge_valid[lane]  = 1'b1;
      t.merge[lane].winner = LABEL_W'(winner);
      t.merge[lane].loser  = LABEL_W'(loser);
      t.merge[lane].poison = ($urandom % 1000) < p_poison;
      ref_merge(winner, loser, t.merge[lane].poison);
      drop_live(loser);
      losers.push_back(loser);
    end

    // Closes, everything left at the end of the frame
    closes = 0;
    for (int lane = 0; lane < FEAT_CLOSE_LANES; lane++) begin
      int label;
      if (live.size() == 0) break;
      if (!end_frame && ($urandom % 100) >= p_close) continue;
      if (dense && !end_frame) continue;
      label = pick_live();
      drop_live(label);
      t.close_valid[lane] = 1'b1;
      t.close[lane].label = LABEL_W'(label);
      t.close[lane].slot  = SLOT_W'(slot);
      expect_close(label, slot);
    end

    if (end_frame && live.size() == 0) begin
      t.frame_end_valid      = 1'b1;
      t.frame_end.slot       = SLOT_W'(slot);
      t.frame_end.truncated  = $urandom % 4 == 0;
      t.frame_end.overflowed = $urandom % 8 == 0;
      t.frame_end.last_row   = ROW_W'(height - 1);
      t.frame_end.unlabeled  = AREA_W'($urandom % 50);
      expect_end(slot, t.frame_end);
    end

    foreach (losers[i]) pool.push_back(losers[i]);
    return t;
  endfunction

  // One clocked driver presents the queued transfers, so valid and data
  // change exactly once per edge and only after a handshake or an idle cycle
  usk_featop_t send_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      featop_if.valid <= 1'b0;
    end else if (!featop_if.valid || featop_if.ready) begin
      if (send_queue.size() > 0 && ($urandom % 100) >= p_gap) begin
        featop_if.valid <= 1'b1;
        featop_if.data  <= send_queue.pop_front();
      end else begin
        featop_if.valid <= 1'b0;
      end
    end
  end

  // The generator runs at most one transfer ahead of the driver
  task automatic send(input usk_featop_t t);
    while (send_queue.size() > 1) @(posedge clk);
    send_queue.push_back(t);
  endtask

  // ===========================================================================
  // Frames
  // ===========================================================================
  task automatic open_slot(input int slot, input int width, input int height, input bit cut);
    usk_slot_t s;
    while (!slot_free[slot]) @(posedge clk);
    slot_free[slot]     = 1'b0;
    s                   = '0;
    s.busy              = 1'b1;
    s.tag.cam           = CAM_W'($urandom);
    s.tag.set           = SET_W'($urandom);
    s.tag.slot          = SLOT_W'(slot);
    s.tag.seq           = SEQ_W'(seq_next++);
    s.ctx.width         = DIM_W'(width);
    s.ctx.height        = HEIGHT_W'(height);
    s.ctx.area_min      = AREA_W'($urandom % 3 == 0 ? $urandom % 20 : 0);
    s.ctx.area_max      = AREA_W'($urandom % 3 == 0 ? 20 + $urandom % 200 : 0);
    s.ctx.border_remove = $urandom % 4 == 0;
    s.cut               = cut;
    s.cut_row           = ROW_W'($urandom % (height + 1));
    s.cut_col           = COL_W'($urandom % 3 == 0 ? 0 : $urandom % width);
    s.status.overflowed = $urandom % 8 == 0;
    s.status.short_line = cut;
    s.ctx.label_image   = $urandom % 2;
    slot_if.info[slot]  = s;
  endtask

  task automatic run_frame(input int slot, input int width, input int height, input int per_row);
    open_slot(slot, width, height, $urandom % 3 == 0);
    live.delete();
    for (int row = 0; row < height; row++) begin
      int transfers;
      transfers = 1 + $urandom % per_row;
      for (int k = 0; k < transfers; k++) begin
        send(make_transfer(slot, width, row, 1'b0, height));
      end
    end
    do send(make_transfer(slot, width, height - 1, 1'b1, height)); while (live.size() > 0);
  endtask

  task automatic wait_drained(input int limit);
    int cycles;
    cycles = 0;
    while ((exp_done.size() > 0 || exp_rec.size() > 0 || pending_free.size() > 0 ||
            exp_runs.size() > 0 || exp_links.size() > 0 || exp_limg_done.size() > 0) &&
           cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    // Adds leave no trace outside, so also wait for the operation list to empty
    while (send_queue.size() > 0 || featop_if.valid || u_store.skid_valid ||
           u_store.u_dispatch.head_valid || !u_store.idle || u_store.u_delta.stage_valid != 0)
      @(posedge clk);
    repeat (20) @(posedge clk);
    if (exp_done.size() > 0 || exp_rec.size() > 0 || pending_free.size() > 0) begin
      $error("not drained after %0d cycles: %0d dones, %0d records, %0d frees outstanding", limit,
             exp_done.size(), exp_rec.size(), pending_free.size());
      errors++;
    end
    if (exp_runs.size() > 0 || exp_links.size() > 0 || exp_limg_done.size() > 0) begin
      $error("label image not drained: %0d runs, %0d links, %0d dones outstanding",
             exp_runs.size(), exp_links.size(), exp_limg_done.size());
      errors++;
    end
  endtask

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // Bits of one codeword at random, or the two given
  task automatic arm_inject(input bit double_bit, input int given_a = -1, input int given_b = -1);
    int word;
    int bit_a;
    int bit_b;
    word  = $urandom % usk_feat_pkg::WORDS;
    bit_a = word * 72 + $urandom % 72;
    do bit_b = word * 72 + $urandom % 72; while (bit_b == bit_a);
    if (given_a >= 0) begin
      bit_a = given_a;
      bit_b = given_b;
    end
    @(posedge clk);
    inject.arm        <= 1'b1;
    inject.mem        <= MEM_FEAT;
    inject.double_bit <= double_bit;
    inject.bit_a      <= 10'(bit_a);
    inject.bit_b      <= 10'(bit_b);
    if (double_bit) doubles_armed++;
    else singles_armed++;
  endtask

  // ARM stays set until the store's first ECC event, as in the register block
  always @(posedge clk) begin
    if (!rst_n || (inject.arm && inject.mem == MEM_FEAT && (ecc_corr || ecc_uncorr)))
      inject.arm <= 1'b0;
  end

  // A run at fixed columns with consistent sums
  function automatic usk_run_feat_t fixed_run(input int label, input int slot, input int row,
                                              input int x_start, input int x_end);
    usk_run_feat_t a;
    longint        n;
    a          = '0;
    n          = x_end - x_start + 1;
    a.label    = LABEL_W'(label);
    a.fresh    = 1'b1;
    a.slot     = SLOT_W'(slot);
    a.row      = ROW_W'(row);
    a.x_start  = COL_W'(x_start);
    a.x_end    = COL_W'(x_end);
    a.area     = RUN_AREA_W'(n);
    a.sum_x    = RUN_SUMX_W'((longint'(x_start) + x_end) * n / 2);
    a.sum_x2   = RUN_SUMX2_W'(sq_sum(x_end) - (x_start == 0 ? 0 : sq_sum(x_start - 1)));
    a.gray_min = PIX_W'(100);
    a.gray_max = PIX_W'(100);
    a.gray_sum = RUN_GSUM_W'(100 * n);
    a.q1       = RUN_QUAD_W'(4);
    a.q2       = RUN_QUAD_W'(2 * n);
    return a;
  endfunction

  // Components just above the cut row: one ending left of the reach of the cut
  // column, one ending inside it, one on the next row
  task automatic directed_cut(input int slot);
    usk_featop_t   t;
    usk_run_feat_t run;
    int            labels  [3];
    int            cut_row;
    int            cut_col;
    int            row;
    cut_row = 6;
    cut_col = 40;
    row     = cut_row - NUM_3X3 - 1;
    open_slot(slot, 64, 8, 1'b1);
    slot_if.info[slot].cut_row           = ROW_W'(cut_row);
    slot_if.info[slot].cut_col           = COL_W'(cut_col);
    slot_if.info[slot].ctx.area_min      = '0;
    slot_if.info[slot].ctx.area_max      = '0;
    slot_if.info[slot].ctx.border_remove = 1'b0;
    foreach (labels[i]) labels[i] = pool.pop_front();
    t = '0;
    for (int i = 0; i < 3; i++) begin
      case (i)
        0:       run = fixed_run(labels[i], slot, row, 2, cut_col - NUM_3X3 - 3);
        1:       run = fixed_run(labels[i], slot, row, cut_col - NUM_3X3 - 1, cut_col + 5);
        default: run = fixed_run(labels[i], slot, row + 1, 50, 52);
      endcase
      t.add_valid[i] = 1'b1;
      t.add[i]       = run;
      ref_add(labels[i], run);
    end
    send(t);
    t = '0;
    for (int i = 0; i < 3; i++) begin
      if (i == 2) begin
        send(t);
        t = '0;
      end
      t.close_valid[i%2] = 1'b1;
      t.close[i%2].label = LABEL_W'(labels[i]);
      t.close[i%2].slot  = SLOT_W'(slot);
      expect_close(labels[i], slot);
    end
    t.frame_end_valid     = 1'b1;
    t.frame_end.slot      = SLOT_W'(slot);
    t.frame_end.truncated = 1'b1;
    t.frame_end.last_row  = ROW_W'(7);
    expect_end(slot, t.frame_end);
    send(t);
  endtask

  // Codeword bits of the record's ID and slot, which sit at the top of the
  // stored row in either layout. Data bits come first in each 72-bit codeword.
  function automatic int code_bit(input int record_bit);
    return (record_bit / 64) * 72 + record_bit % 64;
  endfunction

  localparam int PID_BIT = usk_feat_pkg::STORE_W - SLOT_W - PID_W;
  localparam int SLOT_BIT = PID_BIT + PID_W;

  // A slot with the filters off, and three live labels in it
  task automatic open_unfiltered(input int slot, input int width);
    open_slot(slot, width, 8, 1'b0);
    slot_if.info[slot].ctx.area_min      = '0;
    slot_if.info[slot].ctx.area_max      = '0;
    slot_if.info[slot].ctx.border_remove = 1'b0;
  endtask

  task automatic seed_live(input int slot, input int width);
    live.delete();
    p_merge = 0;
    p_close = 0;
    for (int i = 0; i < 4; i++) send(make_transfer(slot, width, 0, 1'b0, 8));
    while (live.size() < 3) send(make_transfer(slot, width, 1, 1'b0, 8));
    wait_drained(2000);
  endtask

  // With the pipeline idle, the next read belongs to the first operation sent
  task automatic directed_inject(input int slot, input int width);
    usk_featop_t   t;
    usk_run_feat_t run;
    int            label;
    int            ecc_before;
    for (int kind = 0; kind < 6; kind++) begin
      open_unfiltered(slot, width);
      slot_if.info[slot].ctx.label_image = 1'b1;
      seed_live(slot, width);
      // A double error in a close's read lands on the record's slot, and in
      // an add's or a merge's read on its ID
      case (kind)
        3:       arm_inject(1'b1, code_bit(SLOT_BIT), code_bit(SLOT_BIT + 1));
        4, 5:    arm_inject(1'b1, code_bit(PID_BIT), code_bit(PID_BIT + 5));
        default: arm_inject(kind >= 3);
      endcase
      label = pick_live();
      t     = '0;
      case (kind % 3)
        0: begin
          t.close_valid[0] = 1'b1;
          t.close[0].label = LABEL_W'(label);
          t.close[0].slot  = SLOT_W'(slot);
          if (kind >= 3) begin
            model[label].poison  = 1'b1;
            model[label].garbage = 1'b1;
            model[label].pid     = PID_NONE;
          end
          drop_live(label);
          expect_close(label, slot);
        end
        1: begin
          // An add to the hot winner of a burst reads nothing, so the
          // injection would meet a later read
          while (u_store.u_delta.u_burst.hot && label == int'(u_store.u_delta.u_burst.hot_label))
          label = pick_live();
          t.add_valid[0] = 1'b1;
          run            = '0;
          run.label      = LABEL_W'(label);
          run.slot       = SLOT_W'(slot);
          run            = make_run(run, width, 2);
          t.add[0]       = run;
          if (kind >= 3) begin
            model[label].poison  = 1'b1;
            model[label].garbage = 1'b1;
            model[label].pid     = PID_NONE;
          end
          ref_add(label, run);
        end
        default: begin
          int winner;
          winner = label;
          do label = pick_live(); while (label == winner);
          t.merge_valid[0]  = 1'b1;
          t.merge[0].winner = LABEL_W'(winner);
          t.merge[0].loser  = LABEL_W'(label);
          if (kind >= 3) begin
            model[label].poison  = 1'b1;
            model[label].garbage = 1'b1;
            model[label].pid     = PID_NONE;
          end
          ref_merge(winner, label, 1'b0);
          drop_live(label);
          pool.push_back(label);
        end
      endcase
      // A flush ahead of the operation can let later reads overtake it, so
      // the rest of the frame waits until the injection has been read
      ecc_before = corr_seen + uncorr_seen;
      send(t);
      while (corr_seen + uncorr_seen == ecc_before) @(posedge clk);
      p_close = 20;
      do send(make_transfer(slot, width, 7, 1'b1, 8)); while (live.size() > 0);
      wait_drained(4000);
      slot = (slot + 1) % SLOTS;
    end
    p_merge = 25;
  endtask

  // An armed and unread injection of bits 2 and 5 meets, in turn, a refused
  // write, a write naming the free lists and a single-bit rewrite. A rewrite
  // drops ARM for one cycle, as the register block does.
  task automatic directed_rearm(input int slot, input int width);
    usk_featop_t t;
    int          label;
    int          corr_before;
    int          uncorr_before;
    int          guard;
    for (int kind = 0; kind < 3; kind++) begin
      open_unfiltered(slot, width);
      seed_live(slot, width);
      corr_before   = corr_seen;
      uncorr_before = uncorr_seen;

      arm_inject(1'b1, 2, 5);
      doubles_armed--;
      repeat (4) @(posedge clk);
      inject.arm <= 1'b0;
      @(posedge clk);
      case (kind)
        0: ;  // refused, ARM stays clear
        1: begin
          inject.arm <= 1'b1;
          inject.mem <= MEM_FREE;
        end
        default: begin
          inject.arm        <= 1'b1;
          inject.double_bit <= 1'b0;
          inject.bit_a      <= 10'd9;
          singles_armed++;
        end
      endcase
      @(posedge clk);

      // Close one record, which reads the store
      label            = pick_live();
      t                = '0;
      t.close_valid[0] = 1'b1;
      t.close[0].label = LABEL_W'(label);
      t.close[0].slot  = SLOT_W'(slot);
      drop_live(label);
      expect_close(label, slot);
      send(t);
      if (kind == 2) begin
        guard = 0;
        while (corr_seen == corr_before && guard < 2000) begin
          @(posedge clk);
          guard++;
        end
      end
      wait_drained(2000);
      inject.arm <= 1'b0;

      p_close = 20;
      do send(make_transfer(slot, width, 7, 1'b1, 8)); while (live.size() > 0);
      wait_drained(4000);
      if (uncorr_seen != uncorr_before || corr_seen != corr_before + (kind == 2)) begin
        $error("rearm case %0d: %0d corrected and %0d uncorrected, want %0d and 0", kind,
               corr_seen - corr_before, uncorr_seen - uncorr_before, kind == 2);
        errors++;
      end
      slot = (slot + 1) % SLOTS;
    end
    p_merge = 25;
  endtask

  // ===========================================================================
  // Update rate
  // ===========================================================================
  // Rows of 4,096 runs or tallies, two per transfer on distinct labels, with
  // the source never idle. The labels come from a 13-bit LFSR, so their banks
  // follow no pattern.

  task automatic rate_row(input string name, input int slot, input int labels[$], input int row,
                          input bit fresh, input bit tally);
    usk_featop_t t;
    real         rate;
    rate_ops     = 0;
    rate_measure = 1'b1;
    for (int k = 0; k < labels.size(); k += 2) begin
      t = '0;
      for (int i = 0; i < 2; i++) begin
        usk_run_feat_t a;
        a       = fixed_run(labels[k+i], slot, row, 2 * (k + i), 2 * (k + i));
        a.fresh = fresh;
        if (tally) begin
          a.area     = '0;
          a.x_start  = '0;
          a.x_end    = '0;
          a.sum_x    = '0;
          a.sum_x2   = '0;
          a.gray_sum = '0;
          a.q1       = RUN_QUAD_W'(1);
          a.q2       = RUN_QUAD_W'(1);
          a.q3       = '0;
          a.qd       = '0;
        end
        t.add_valid[i] = 1'b1;
        t.add[i]       = a;
        ref_add(labels[k+i], a);
      end
      send(t);
    end
    while (send_queue.size() > 0 || featop_if.valid) @(posedge clk);
    rate_measure = 1'b0;
    rate         = real'(rate_ops) / real'(rate_last - rate_first + 1);
    if (rate < rate_worst) rate_worst = rate;
    $display("rate %s: %0d operations accepted in %0d cycles, %0.3f per cycle", name, rate_ops,
             rate_last - rate_first + 1, rate);
  endtask

  // Merges of distinct losers into one sink, as under a bar joining a comb,
  // with two runs of the sink beside each pair of merges when runs is set.
  // The merges must keep pace with the transfers, as the flatten hands the
  // store two merges a cycle.
  task automatic merge_row(input string name, input int sink, input int losers[$],
                           input int per_transfer, input int slot, input int runs_row);
    usk_featop_t t;
    longint      start;
    real         rate;
    start = cycle;
    for (int k = 0; k < losers.size(); k += per_transfer) begin
      t = '0;
      if (runs_row >= 0) begin
        for (int i = 0; i < 2; i++) begin
          usk_run_feat_t a;
          a              = fixed_run(sink, slot, runs_row, 2 * (k + i), 2 * (k + i));
          a.fresh        = 1'b0;
          t.add_valid[i] = 1'b1;
          t.add[i]       = a;
          ref_add(sink, a);
        end
      end
      for (int i = 0; i < per_transfer && k + i < losers.size(); i++) begin
        t.merge_valid[i]  = 1'b1;
        t.merge[i].winner = LABEL_W'(sink);
        t.merge[i].loser  = LABEL_W'(losers[k+i]);
        ref_merge(sink, losers[k+i], 1'b0);
      end
      send(t);
    end
    while (send_queue.size() > 0 || featop_if.valid) @(posedge clk);
    rate = real'(losers.size()) / real'(cycle - start);
    $display("rate %s: %0d merges accepted in %0d cycles, %0.3f per cycle", name, losers.size(),
             cycle - start, rate);
    if (rate < 0.95 * per_transfer) begin
      $error("%s: %0.3f merges per cycle, below %0.2f", name, rate, 0.95 * per_transfer);
      errors++;
    end
  endtask

  task automatic rate_phase(input int slot);
    int                 half  [$];
    int                 labels[$];
    int                 dust  [$];
    logic        [12:0] lfsr;
    usk_featop_t        t;
    open_slot(slot, 8192, 4, 1'b0);
    slot_if.info[slot].ctx.label_image   = 1'b1;
    slot_if.info[slot].ctx.area_min      = '0;
    slot_if.info[slot].ctx.area_max      = '0;
    slot_if.info[slot].ctx.border_remove = 1'b0;

    // Labels outside the random pool
    lfsr                                 = 13'h1;
    while (labels.size() + dust.size() < 8192) begin
      bit in_pool;
      lfsr    = {lfsr[11:0], lfsr[12] ^ lfsr[3] ^ lfsr[2] ^ lfsr[0]};
      in_pool = 1'b0;
      foreach (pool[i]) if (pool[i] == int'(lfsr)) in_pool = 1'b1;
      if (lfsr == 0 || in_pool) continue;
      if (labels.size() < 4096) labels.push_back(int'(lfsr));
      else dust.push_back(int'(lfsr));
      if (labels.size() + dust.size() + pool.size() >= LABELS - 1) break;
    end
    while (dust.size() % 2 != 0) void'(dust.pop_back());

    rate_row("comb first row", slot, labels, 0, 1'b1, 1'b0);
    rate_row("comb row", slot, labels, 1, 1'b0, 1'b0);
    half = labels[1:1023];
    merge_row("bar, one merge per transfer", labels[0], half, 1, slot, -1);
    half = labels[1024:2047];
    merge_row("bar, two merges per transfer", labels[0], half, 2, slot, -1);
    half = labels[2048:4095];
    merge_row("bar under runs, two merges per transfer", labels[0], half, 2, slot, 2);
    labels = labels[0:0];
    rate_row("dust row", slot, dust, 2, 1'b1, 1'b0);
    rate_row("dust tallies", slot, dust, 3, 1'b0, 1'b1);

    // Every label closes, then the frame ends
    for (int k = 0; k < labels.size() + dust.size(); k += 2) begin
      t = '0;
      for (int i = 0; i < 2 && k + i < labels.size() + dust.size(); i++) begin
        int label;
        label            = (k + i < labels.size()) ? labels[k+i] : dust[k+i-labels.size()];
        t.close_valid[i] = 1'b1;
        t.close[i].label = LABEL_W'(label);
        t.close[i].slot  = SLOT_W'(slot);
        expect_close(label, slot);
      end
      send(t);
    end
    t                    = '0;
    t.frame_end_valid    = 1'b1;
    t.frame_end.slot     = SLOT_W'(slot);
    t.frame_end.last_row = ROW_W'(3);
    expect_end(slot, t.frame_end);
    send(t);
  endtask

  // ===========================================================================
  // Close rate
  // ===========================================================================
  // Rows of fresh one-pixel components, two a transfer, each followed by a
  // row that closes them two a transfer, as on rows of filtered dust. The
  // frame drops every record, so the closes leave at the rate of the done
  // path, and the store must take them at two a cycle. Two sets of labels
  // take turns, so a set is freed long before it is added again.
  localparam int CLOSE_ROW = 4000;

  bit     close_measure = 0;
  longint close_ops = 0;
  longint close_first = 0;
  longint close_last = 0;
  longint close_ops_total = 0;
  longint close_cycles_total = 0;

  always @(posedge clk) begin
    if (close_measure && featop_if.valid && featop_if.ready) begin
      if (close_ops == 0) close_first = cycle;
      close_last = cycle;
      for (int i = 0; i < FEAT_CLOSE_LANES; i++) close_ops += featop_if.data.close_valid[i];
    end
  end

  task automatic close_rate_phase(input int slot, input int rows);
    int                 sets [2][$];
    logic        [12:0] lfsr;
    usk_featop_t        t;
    bit                 busy;
    open_slot(slot, 8192, rows, 1'b0);
    slot_if.info[slot].ctx.label_image   = 1'b1;
    slot_if.info[slot].ctx.area_min      = AREA_W'(2);
    slot_if.info[slot].ctx.area_max      = '0;
    slot_if.info[slot].ctx.border_remove = 1'b0;

    // Labels outside the random pool
    lfsr                                 = 13'h1;
    while (sets[1].size() < CLOSE_ROW) begin
      bit in_pool;
      lfsr    = {lfsr[11:0], lfsr[12] ^ lfsr[3] ^ lfsr[2] ^ lfsr[0]};
      in_pool = 1'b0;
      foreach (pool[i]) if (pool[i] == int'(lfsr)) in_pool = 1'b1;
      if (lfsr == 0 || in_pool) continue;
      if (sets[0].size() < CLOSE_ROW) sets[0].push_back(int'(lfsr));
      else sets[1].push_back(int'(lfsr));
    end

    for (int row = 0; row < rows; row++) begin
      int  labels[$];
      real rate;
      labels = sets[row%2];
      do begin
        busy = 1'b0;
        foreach (labels[i]) if (pending_free.exists(labels[i])) busy = 1'b1;
        if (busy) @(posedge clk);
      end while (busy);

      for (int k = 0; k < labels.size(); k += 2) begin
        t = '0;
        for (int i = 0; i < 2; i++) begin
          usk_run_feat_t a;
          a              = fixed_run(labels[k+i], slot, row, 2 * (k + i), 2 * (k + i));
          t.add_valid[i] = 1'b1;
          t.add[i]       = a;
          ref_add(labels[k+i], a);
        end
        send(t);
      end

      // The closes are timed from the first close taken to the last
      while (send_queue.size() > 0) @(posedge clk);
      close_ops     = 0;
      close_measure = 1'b1;
      for (int k = 0; k < labels.size(); k += 2) begin
        t = '0;
        for (int i = 0; i < 2; i++) begin
          t.close_valid[i] = 1'b1;
          t.close[i].label = LABEL_W'(labels[k+i]);
          t.close[i].slot  = SLOT_W'(slot);
          expect_close(labels[k+i], slot);
        end
        send(t);
      end
      while (send_queue.size() > 0 || featop_if.valid) @(posedge clk);
      close_measure = 1'b0;
      rate          = real'(close_ops) / real'(close_last - close_first + 1);
      close_ops_total += close_ops;
      close_cycles_total += close_last - close_first + 1;
      $display("close rate, row %0d: %0d closes taken in %0d cycles, %0.3f per cycle", row,
               close_ops, close_last - close_first + 1, rate);
    end

    t                    = '0;
    t.frame_end_valid    = 1'b1;
    t.frame_end.slot     = SLOT_W'(slot);
    t.frame_end.last_row = ROW_W'(rows - 1);
    expect_end(slot, t.frame_end);
    send(t);
  endtask

  // ===========================================================================
  // Writes merged before the RAM
  // ===========================================================================
  // Label X and labels Y of X's bank alternate, so X issues every other cycle
  // and takes its record from the output stage. A write that the next update
  // of X takes over must not reach the bank, or the RAM port is busy with
  // writes that are overwritten.
  // Bursts opened and flushed
  int bursts_opened = 0;
  int bursts_flushed = 0;

  always @(posedge clk) begin
    if (rst_n && u_store.u_delta.stage_move[4] && u_store.u_delta.u_burst.open) bursts_opened++;
    if (rst_n && u_store.u_delta.stage_move[4] && u_store.u_delta.u_burst.flush) bursts_flushed++;
  end

  longint tracked_writes = 0;
  int     tracked_label = -1;

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (rst_n && u_store.wr_en[l] && int'(u_store.wr_label[l]) == tracked_label) tracked_writes++;
    end
  end

  task automatic merged_writes_phase(input int slot, input int count);
    usk_featop_t   t;
    usk_run_feat_t a;
    int            others[$];
    int            x;
    open_slot(slot, 64, 4, 1'b0);
    slot_if.info[slot].ctx.area_min      = '0;
    slot_if.info[slot].ctx.area_max      = '0;
    slot_if.info[slot].ctx.border_remove = 1'b0;
    x                                    = pool.pop_front();
    while (others.size() < count) begin
      int label;
      label = (x + 8 * (others.size() + 1)) % LABELS;
      foreach (pool[i]) if (pool[i] == label) label = -1;
      if (label <= 0 || model.exists(label)) begin
        x = pool.pop_front();
        others.delete();
        continue;
      end
      others.push_back(label);
    end

    // Fresh records first, then the alternating updates
    for (int k = 0; k <= count; k += 2) begin
      t = '0;
      for (int i = 0; i < 2 && k + i <= count; i++) begin
        a              = fixed_run(k + i == 0 ? x : others[k+i-1], slot, 0, 2 * i, 2 * i);
        t.add_valid[i] = 1'b1;
        t.add[i]       = a;
        ref_add(int'(a.label), a);
      end
      send(t);
    end
    wait_drained(2000);
    tracked_label  = x;
    tracked_writes = 0;
    for (int k = 0; k < count; k++) begin
      t              = '0;
      a              = fixed_run(others[k], slot, 1, 2, 4);
      a.fresh        = 1'b0;
      t.add_valid[0] = 1'b1;
      t.add[0]       = a;
      ref_add(others[k], a);
      a              = fixed_run(x, slot, 1, 6, 6);
      a.fresh        = 1'b0;
      t.add_valid[1] = 1'b1;
      t.add[1]       = a;
      ref_add(x, a);
      send(t);
    end
    while (send_queue.size() > 0 || featop_if.valid || !u_store.idle) @(posedge clk);
    repeat (10) @(posedge clk);
    $display("merged writes: label %0d written %0d times for %0d updates", x, tracked_writes,
             count);
    // Y's own writes hold some of Y's reads back, and X waits behind them, so
    // about half of X's updates follow a gap and write. Without the merge
    // every one of them writes.
    if (tracked_writes > count * 3 / 4) begin
      $error("label %0d written %0d times in %0d back-to-back updates", x, tracked_writes, count);
      errors++;
    end
    tracked_label = -1;

    // Every label closes, then the frame ends
    others.push_back(x);
    for (int k = 0; k < others.size(); k += 2) begin
      t = '0;
      for (int i = 0; i < 2 && k + i < others.size(); i++) begin
        t.close_valid[i] = 1'b1;
        t.close[i].label = LABEL_W'(others[k+i]);
        t.close[i].slot  = SLOT_W'(slot);
        expect_close(others[k+i], slot);
      end
      send(t);
    end
    t                    = '0;
    t.frame_end_valid    = 1'b1;
    t.frame_end.slot     = SLOT_W'(slot);
    t.frame_end.last_row = ROW_W'(3);
    expect_end(slot, t.frame_end);
    send(t);
    foreach (others[i]) if (others[i] != x) pool.push_back(others[i]);
    pool.push_back(x);
  endtask

  // ===========================================================================
  // Provisional ID overflow
  // ===========================================================================
  // A frame takes all but one of the IDs a frame may give, and with extra set
  // asks for more. Each transfer adds two fresh labels and merges both into
  // one sink, so few labels live.
  task automatic pid_full_phase(input int slot, input int extra);
    longint        start;
    usk_featop_t   t;
    usk_run_feat_t run;
    int            sink;
    int            fresh [2];
    open_slot(slot, 64, 4, 1'b0);
    slot_if.info[slot].ctx.label_image   = 1'b1;
    slot_if.info[slot].ctx.area_min      = '0;
    slot_if.info[slot].ctx.area_max      = '0;
    slot_if.info[slot].ctx.border_remove = 1'b0;
    slot_if.info[slot].status            = '0;
    sink                                 = pool.pop_front();
    t                                    = '0;
    run                                  = fixed_run(sink, slot, 0, 0, 0);
    t.add_valid[0]                       = 1'b1;
    t.add[0]                             = run;
    ref_add(sink, run);
    send(t);
    start = cycle;
    for (int k = 0; k < (int'(PID_MAX_IDS) - 1) / 2 + extra; k++) begin
      t = '0;
      for (int i = 0; i < 2; i++) begin
        fresh[i]       = pool.pop_front();
        run            = fixed_run(fresh[i], slot, 1, 2 + 2 * i, 2 + 2 * i);
        t.add_valid[i] = 1'b1;
        t.add[i]       = run;
        ref_add(fresh[i], run);
      end
      for (int i = 0; i < 2; i++) begin
        t.merge_valid[i]  = 1'b1;
        t.merge[i].winner = LABEL_W'(sink);
        t.merge[i].loser  = LABEL_W'(fresh[i]);
        ref_merge(sink, fresh[i], 1'b0);
      end
      send(t);
      for (int i = 0; i < 2; i++) pool.push_back(fresh[i]);
    end
    t                = '0;
    t.close_valid[0] = 1'b1;
    t.close[0].label = LABEL_W'(sink);
    t.close[0].slot  = SLOT_W'(slot);
    expect_close(sink, slot);
    t.frame_end_valid    = 1'b1;
    t.frame_end.slot     = SLOT_W'(slot);
    t.frame_end.last_row = ROW_W'(3);
    expect_end(slot, t.frame_end);
    send(t);
    $display("ID overflow frame: %0d merges in %0d cycles", 2 * ((int'(PID_MAX_IDS) - 1) / 2 + extra),
             cycle - start);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  int seed_frames = 24;
  bit traffic_done;
  bit inject_waiting;
  int corr_before;
  int slot_next = 0;

  task automatic report_issue(input string name);
    $display(
        "%s: %0d cycles, %0d operations issued, %0d forwarded, dispatch held %0d, single %0d, input held %0d",
        name, issue_cycles, issue_ops, issue_hazard, issue_bank, issue_credit, issue_held);
    issue_cycles = 0;
    issue_ops    = 0;
    issue_hazard = 0;
    issue_bank   = 0;
    issue_credit = 0;
    issue_held   = 0;
  endtask

  task automatic reset_model();
    model.delete();
    exp_done.delete();
    exp_rec.delete();
    rec_push_time.delete();
    pending_free.delete();
    pool.delete();
    live.delete();
    exp_runs.delete();
    exp_links.delete();
    link_owner.delete();
    exp_limg_done.delete();
    for (int s = 0; s < SLOTS; s++) pid_next[s] = 0;
    for (int i = 1; i < 97; i++) pool.push_back(i * 37 % (LABELS - 1) + 1);
    for (int s = 0; s < SLOTS; s++) begin
      slot_free[s]      = 1'b1;
      frame_count[s]    = 0;
      frame_filtered[s] = 0;
      frame_area[s]     = 0;
      frame_poisoned[s] = 1'b0;
    end
  endtask

  task automatic random_frames(input int frames, input int small_pool);
    for (int f = 0; f < frames; f++) begin
      int width;
      width = ($urandom % 4 == 0) ? 1 + $urandom % 8192 : 1 + $urandom % 64;
      run_frame(slot_next, width, 1 + $urandom % 24, 4);
      slot_next = (slot_next + 1) % SLOTS;
    end
  endtask

  initial begin
    usk_featop_t t;
    inject       = '0;
    slot_if.info = '0;
    reset_model();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if ($test$plusargs("pid_full")) begin
      p_gap          = 0;
      rec_ready_pct  = 100;
      free_ready_pct = 100;
      limg_ready_pct = 90;
      pid_full_phase(0, 0);
      wait_drained(100000);
      pid_full_phase(1, 5);
      wait_drained(100000);
      if (limg_full_seen != limg_full_expected || limg_full_expected != 1) begin
        $error("LIMG_FULL logged %0d times, expected %0d and one", limg_full_seen,
               limg_full_expected);
        errors++;
      end
      $display("label image: %0d runs, %0d links, %0d dones, %0d ID overflows", runs_seen,
               links_seen, limg_dones_seen, limg_full_seen);
      if (errors == 0) $display("PASS tb_feat ID overflow");
      else $error("FAIL tb_feat ID overflow: %0d errors", errors);
      $finish;
    end

    if ($test$plusargs("close_rate")) begin
      real rate;
      p_gap          = 0;
      rec_ready_pct  = 100;
      free_ready_pct = 100;
      limg_ready_pct = 100;
      measure_issue  = 1'b1;
      close_rate_phase(0, 6);
      measure_issue = 1'b0;
      report_issue("close rate");
      wait_drained(100000);
      rate = real'(close_ops_total) / real'(close_cycles_total);
      $display("close rate: %0d closes taken in %0d cycles, %0.3f per cycle", close_ops_total,
               close_cycles_total, rate);
      if (close_ops_total < 2 * close_cycles_total) begin
        $error("close rate %0.3f per cycle, below 2", rate);
        errors++;
      end
      if (errors == 0) $display("PASS tb_feat close rate");
      else $error("FAIL tb_feat close rate: %0d errors", errors);
      $finish;
    end

    if ($test$plusargs("rate_only")) begin
      p_gap          = 0;
      rec_ready_pct  = 100;
      free_ready_pct = 100;
      limg_ready_pct = 100;
      rate_phase(0);
      wait_drained(100000);
      if (rate_worst < 1.95) begin
        $error("update rate %0.3f per cycle, below 1.95", rate_worst);
        errors++;
      end
      if (errors == 0) $display("PASS tb_feat rate");
      else $error("FAIL tb_feat rate: %0d errors", errors);
      $finish;
    end

    // Random frames with record and free backpressure
    $display("phase: random frames");
    measure_issue = 1'b1;
    random_frames(seed_frames, 0);
    measure_issue = 1'b0;
    report_issue("random frames");
    wait_drained(20000);

    // Merge chains and back-to-back merges into one winner
    $display("phase: merge chains");
    p_merge = 90;
    p_chain = 70;
    p_fresh = 60;
    random_frames(8, 0);
    p_gap = 0;
    for (int f = 0; f < 4; f++) begin
      open_slot(slot_next, 64, 16, 1'b0);
      live.delete();
      t = make_transfer(slot_next, 64, 0, 1'b0, 16);
      send(t);
      sink_label = live.size() > 0 ? live[0] : 0;
      for (int k = 0; k < 40; k++) send(make_transfer(slot_next, 64, 1 + k / 4, 1'b0, 16));
      sink_label = 0;
      do send(make_transfer(slot_next, 64, 15, 1'b1, 16)); while (live.size() > 0);
      slot_next = (slot_next + 1) % SLOTS;
    end
    wait_drained(20000);
    p_merge = 25;
    p_chain = 50;
    p_fresh = 30;
    p_gap   = 20;

    // Close right after the last add, no gaps
    $display("phase: close after add");
    p_gap   = 0;
    p_close = 60;
    random_frames(6, 0);
    wait_drained(20000);
    p_close = 20;

    // Tight records side
    $display("phase: slow record side");
    rec_ready_pct  = 2;
    free_ready_pct = 30;
    p_gap          = 0;
    p_close        = 80;
    p_fresh        = 70;
    for (int f = 0; f < 6; f++) begin
      run_frame(slot_next, 64, 48, 4);
      slot_next = (slot_next + 1) % SLOTS;
    end
    p_gap   = 20;
    p_close = 20;
    p_fresh = 30;
    wait_drained(400000);
    rec_ready_pct  = 70;
    free_ready_pct = 80;

    // Dense comb: two runs of distinct labels and two empty tallies each transfer
    $display("phase: dense comb");
    open_slot(slot_next, 8192, 8, 1'b0);
    live.delete();
    p_fresh        = 100;
    p_merge        = 0;
    p_close        = 0;
    p_gap          = 0;
    rec_ready_pct  = 100;
    free_ready_pct = 100;
    while (live.size() < 64 && pool.size() > 0) send(make_transfer(slot_next, 8192, 0, 1'b0, 8));
    dense         = 1'b1;
    dense_next    = 0;
    max_run       = 1;
    measure       = 1'b1;
    measure_issue = 1'b1;
    for (int k = 0; k < 2048; k++) send(make_transfer(slot_next, 8192, 1 + k / 512, 1'b0, 8));
    measure       = 1'b0;
    measure_issue = 1'b0;
    report_issue("dense comb");
    dense   = 1'b0;
    max_run = 40;
    do send(make_transfer(slot_next, 8192, 7, 1'b1, 8)); while (live.size() > 0);
    slot_next = (slot_next + 1) % SLOTS;
    $display("dense comb: featop valid %0d cycles, ready low %0d cycles (%0.1f%%)", valid_cycles,
             stall_cycles, 100.0 * stall_cycles / valid_cycles);
    p_fresh        = 30;
    p_merge        = 25;
    p_close        = 20;
    p_gap          = 20;
    rec_ready_pct  = 70;
    free_ready_pct = 80;
    wait_drained(20000);

    // Injected errors: directed single and double, then singles under traffic
    // Update rate with every output side ready
    $display("phase: update rate");
    p_gap          = 0;
    rec_ready_pct  = 100;
    free_ready_pct = 100;
    limg_ready_pct = 100;
    rate_phase(slot_next);
    slot_next = (slot_next + 1) % SLOTS;
    wait_drained(100000);
    if (rate_worst < 1.95) begin
      $error("update rate %0.3f per cycle, below 1.95", rate_worst);
      errors++;
    end
    p_gap          = 20;
    rec_ready_pct  = 70;
    free_ready_pct = 80;
    limg_ready_pct = 70;

    // Back-to-back updates of one label leave one write
    $display("phase: merged writes");
    p_gap          = 0;
    rec_ready_pct  = 100;
    free_ready_pct = 100;
    merged_writes_phase(slot_next, 64);
    slot_next = (slot_next + 1) % SLOTS;
    wait_drained(20000);
    p_gap          = 20;
    rec_ready_pct  = 70;
    free_ready_pct = 80;

    $display("phase: cut point");
    directed_cut(slot_next);
    slot_next = (slot_next + 1) % SLOTS;
    wait_drained(20000);

    // Table events at nine cycles in ten, so that the store's events, about
    // ten in this phase, are all but certain to meet some
    $display("phase: error injection");
    table_ecc_permille = 900;
    directed_inject(slot_next, 48);
    wait_drained(20000);
    directed_rearm(slot_next, 48);
    slot_next = 0;
    wait_drained(20000);
    // The injector stops only between injections, and traffic runs on until
    // the last one has been read
    traffic_done = 1'b0;
    fork
      begin
        random_frames(8, 0);
        while (inject_waiting) random_frames(1, 0);
        traffic_done = 1'b1;
      end
      begin
        while (!traffic_done) begin
          repeat ($urandom % 200) @(posedge clk);
          if (traffic_done) break;
          inject_waiting = 1'b1;
          corr_before    = corr_seen;
          arm_inject(1'b0);
          while (corr_seen == corr_before) @(posedge clk);
          inject_waiting = 1'b0;
        end
      end
    join
    wait_drained(20000);

    // Events on every cycle between two frame ends fill both counts
    $display("phase: ECC count saturation");
    table_ecc_permille = 1000;
    repeat (70000) @(posedge clk);
    run_frame(slot_next, 64, 4, 2);
    slot_next          = (slot_next + 1) % SLOTS;
    table_ecc_permille = 10;
    run_frame(slot_next, 64, 4, 2);
    slot_next = (slot_next + 1) % SLOTS;
    wait_drained(20000);

    // Reset in the middle of traffic, then traffic from the first cycle after it
    $display("phase: reset under traffic");
    fork : traffic
      random_frames(8, 0);
      begin
        repeat (300 + $urandom % 300) @(posedge clk);
      end
    join_any
    disable traffic;
    rst_n <= 1'b0;
    send_queue.delete();
    repeat (3) @(posedge clk);
    reset_model();
    slot_next = 0;
    p_gap     = 0;
    rst_n <= 1'b1;
    random_frames(1, 0);
    p_gap = 20;
    random_frames(5, 0);
    wait_drained(20000);

    // Summary
    if (corr_seen != singles_armed || uncorr_seen != doubles_armed) begin
      $error("ECC pulses: %0d corrected for %0d single, %0d uncorrected for %0d double", corr_seen,
             singles_armed, uncorr_seen, doubles_armed);
      errors++;
    end
    $display("dones %0d, records %0d, frees %0d, ecc corrected %0d, uncorrected %0d", dones_seen,
             recs_seen, frees_seen, corr_seen, uncorr_seen);
    $display("label image: %0d runs, %0d links, %0d dones, %0d ID overflows", runs_seen,
             links_seen, limg_dones_seen, limg_full_seen);
    if (limg_full_seen != limg_full_expected) begin
      $error("LIMG_FULL logged %0d times, expected %0d", limg_full_seen, limg_full_expected);
      errors++;
    end
    if (LABEL_IMAGE && (runs_seen == 0 || links_seen == 0 || limg_dones_seen == 0)) begin
      $error("label image events never seen");
      errors++;
    end
    $display("bursts: %0d opened, %0d flushed", bursts_opened, bursts_flushed);
    if (bursts_opened == 0 || bursts_flushed == 0) begin
      $error("no burst was opened and flushed");
      errors++;
    end
    $display("cycles with the record queue full: %0d", queue_full_cycles);
    $display("shortest latency: close to done %0d cycles, done to record %0d cycles",
             close_latency, record_latency);
    for (int i = 0; i < COVERS; i++) begin
      cover_e point;
      point = cover_e'(i);
      $display("cover %s: %0d", point.name(), cover_hits[i]);
      if (cover_hits[i] == 0) begin
        $error("cover point %s never hit", point.name());
        errors++;
      end
    end
    if (queue_full_cycles == 0) begin
      $error("the record queue never filled");
      errors++;
    end
    if (errors == 0) $display("PASS tb_feat");
    else $error("FAIL tb_feat: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $error("FAIL tb_feat: watchdog expired");
    $finish;
  end

endmodule
