// =============================================================================
// usk_eqt_fv.sv : proof harness for the equivalence table alone
// =============================================================================

module usk_eqt_fv
  import usk_pkg::*;
#(
    parameter bit NARROW = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               row_go,
    input logic                               row_end,
    input logic [           1:0]              take_count,
    input logic [           1:0][ RANK_W-1:0] take_rank,
    input logic [           1:0]              merge_valid,
    input logic [           1:0][LABEL_W-1:0] merge_source,
    input logic [           1:0][LABEL_W-1:0] merge_target,
    input logic [           1:0]              merge_stored,
    input logic [           1:0]              root_req,
    input logic [           1:0][LABEL_W-1:0] root_label,
    input logic [           1:0]              link_req,
    input logic [           1:0][LABEL_W-1:0] link_label,
    input logic                               flat_ready,
    input logic [DONE_LANES-1:0]              free_valid,
    input logic [DONE_LANES-1:0][LABEL_W-1:0] free_label,
    input logic [   LABEL_W-1:0]              watch
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
  end

  // One label, chosen freely and then held, is watched by the induction's
  // helper invariants. Because it can be any label, a property proved for it
  // holds for every label.
  logic [LABEL_W-1:0] watch_q;

  always_ff @(posedge clk) watch_q <= watch;

  always_comb begin
    if (!initial_cycle) assume (watch == watch_q);
  end

  // ===========================================================================
  // Design
  // ===========================================================================
  usk_eqt_if eqt (
      .clk  (clk),
      .rst_n(rst_n)
  );
  usk_free_if free (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic ecc_corr;
  logic ecc_uncorr;

  usk_equiv_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .eqt       (eqt),
      .free      (free),
      .inject    ('0),
      .ecc_corr  (ecc_corr),
      .ecc_uncorr(ecc_uncorr)
  );

  // ===========================================================================
  // Rows
  // ===========================================================================
  // A row starts once row_ready is seen outside a row and ends with row_done.
  // Merges, lookups and allocations happen inside a row only.
  logic in_row;
  logic row_done;

  assign row_done = in_row && row_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row <= 1'b0;
    end else if (row_done) begin
      in_row <= 1'b0;
    end else if (!in_row && eqt.row_ready && row_go) begin
      in_row <= 1'b1;
    end
  end

  // ===========================================================================
  // Allocation
  // ===========================================================================
  // The labeler takes up to two of the offered labels past the ones it took
  // in the cycle before, and reports the number a cycle later
  logic [1:0]              take_q;
  logic [1:0]              got;
  logic [1:0][LABEL_W-1:0] fresh;
  logic [4:0]              avail;

  assign avail    = eqt.alloc_count - 5'(take_q);
  assign got      = {take_count == 2'd2, take_count != 2'd0};
  assign fresh[0] = eqt.alloc_label[take_q];
  assign fresh[1] = eqt.alloc_label[take_q+2'd1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= take_count;
    end
  end

  assign eqt.alloc_take = take_q;

  always_comb begin
    assume (take_count <= 2'd2);
    if (take_count != 2'd0) assume (in_row && 5'(take_count) <= avail);
  end

  // ===========================================================================
  // Labeler and completion
  // ===========================================================================
  logic [1:0] merge_q;
  logic [1:0] hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q <= '0;
      hold_q  <= '0;
    end else begin
      merge_q <= merge_valid;
      hold_q  <= {hold_q[0], eqt.merge_hold};
    end
  end

  assign eqt.merge_valid  = merge_valid;
  assign eqt.merge_source = merge_source;
  assign eqt.merge_target = merge_target;
  assign eqt.merge_stored = merge_stored;
  assign eqt.root_req     = root_req;
  assign eqt.root_label   = root_label;
  assign eqt.link_req     = link_req;
  assign eqt.link_label   = link_label;
  assign eqt.row_done     = row_done;
  assign eqt.flat_ready   = flat_ready;
  assign eqt.mark_corr    = 1'b0;
  assign eqt.mark_uncorr  = 1'b0;
  assign free.valid       = free_valid;
  assign free.label       = free_label;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic [        LABELS-1:0]               live;
  logic [        LABELS-1:0]               merged;
  logic [        LABELS-1:0]               closed;
  logic [        LABELS-1:0][  RANK_W-1:0] rank;
  logic [        LABELS-1:0][ LABEL_W-1:0] snap_root;
  logic [        LABELS-1:0][ LABEL_W-1:0] root_of;
  logic [        LABELS-1:0]               root_ok;
  logic [        LABELS-1:0]               link_ok;
  logic [               1:0]               root_asked;
  logic [               1:0][ LABEL_W-1:0] root_asked_label;
  logic [               1:0][ LABEL_W-1:0] root_asked_root;
  logic [               1:0]               link_asked;
  logic [               1:0][ LABEL_W-1:0] link_asked_label;

  // The feature stream and the beats are not part of this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        LABELS-1:0]               open;
  logic [        LABELS-1:0]               open_added;
  logic [FEAT_MERGE_LANES:0][  LABELS-1:0] open_merged;
  logic [        LABELS-1:0]               open_here;
  logic [         SLOTS-1:0][F_AREA_W-1:0] pixels;
  logic [         SLOTS-1:0][F_AREA_W-1:0] areas_next;
  logic [        SLOT_W-1:0]               end_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  usk_label_track u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_take       (1'b0),
      .beat_data       ('0),
      .alloc_take      (got),
      .alloc_label     (fresh),
      .alloc_rank      (take_rank),
      .merge_valid     (merge_valid),
      .merge_source    (merge_source),
      .merge_target    (merge_target),
      .merge_stored    (merge_stored),
      .swap            (u_table.swap),
      .row_done        (row_done),
      .root_req        (root_req),
      .root_label      (root_label),
      .link_req        (link_req),
      .link_label      (link_label),
      .release_valid   (u_table.u_free.merged_valid),
      .release_label   (u_table.u_free.merged_label),
      .free_valid      (free_valid & {DONE_LANES{free.ready}}),
      .free_label      (free_label),
      .featop_take     (1'b0),
      .featop_data     ('0),
      .live            (live),
      .merged          (merged),
      .closed          (closed),
      .rank            (rank),
      .snap_root       (snap_root),
      .root_of         (root_of),
      .root_ok         (root_ok),
      .link_ok         (link_ok),
      .root_asked      (root_asked),
      .root_asked_label(root_asked_label),
      .root_asked_root (root_asked_root),
      .link_asked      (link_asked),
      .link_asked_label(link_asked_label),
      .open            (open),
      .open_added      (open_added),
      .open_merged     (open_merged),
      .open_here       (open_here),
      .pixels          (pixels),
      .areas_next      (areas_next),
      .end_slot        (end_slot)
  );

  for (genvar lane = 0; lane < 2; lane++) begin : g_rank
    assign eqt.merge_rank[lane] = rank[merge_target[lane]];
  end

  // ===========================================================================
  // Labeler rules
  // ===========================================================================
  // Merges link a live root of the current row into a lower-ranked live root,
  // lane 0 first, and stop in the third cycle of merge_hold. A row ends only
  // after its last merge has reached the log.
  for (genvar lane = 0; lane < 2; lane++) begin : g_rules
    always_comb begin
      if (merge_valid[lane]) begin
        assume (in_row && !row_done && !(eqt.merge_hold && hold_q == 2'b11));
        a_merge_live : assume (live[merge_source[lane]] && live[merge_target[lane]]);
        a_merge_source : assume (root_of[merge_source[lane]] == merge_source[lane]);
        a_merge_target : assume (root_of[merge_target[lane]] == merge_target[lane]);
        a_merge_rank : assume (rank[merge_target[lane]] < rank[merge_source[lane]]);
      end
      if (root_req[lane]) a_lookup_root : assume (in_row && root_ok[root_label[lane]]);
      if (link_req[lane]) a_lookup_link : assume (in_row && link_ok[link_label[lane]]);
    end
  end

  // A row logs one entry per merge, and the log holds MAX_WIDTH entries.
  // Every merge source of a row is a distinct live label, so at 16 labels
  // this limit already follows from the rules above. It is stated because
  // the induction watches one label and cannot count the others.
  logic [5:0] row_merges;

  always_ff @(posedge clk) begin
    if (!rst_n || u_table.swap) begin
      row_merges <= '0;
    end else begin
      row_merges <= row_merges + 6'(merge_valid[0]) + 6'(merge_valid[1]);
    end
  end

  always_comb begin
    assume (row_merges + 6'(merge_valid[0]) + 6'(merge_valid[1]) <= 6'(MAX_WIDTH));
  end

  always_comb begin
    if (merge_valid == 2'b11) begin
      assume (merge_source[1] != merge_source[0] && merge_target[1] != merge_source[0]);
    end
    if (row_end) assume (merge_q == '0);
  end

  // The narrow sequences use one lane of each kind and no completions, so
  // that the bound reaches the flatten's writes and the releases
  if (NARROW) begin : g_narrow
    always_comb begin
      assume (!merge_valid[1] && !root_req[1] && !link_req[1] && free_valid == '0);
      assume (take_count <= 2'd1);
    end
  end

  // The completion frees a root once no lookup can name it, no merged
  // label points to it and no merge of the cycle names it. The two lanes
  // free different roots.
  for (genvar done_lane = 0; done_lane < DONE_LANES; done_lane++) begin : g_free_rules
    logic [LABEL_W-1:0] root;
    logic               unused;

    assign root = free_label[done_lane];

    always_comb begin
      unused = 1'b1;
      for (int l = 0; l < LABELS; l++) begin
        if (live[l] && LABEL_W'(l) != root && root_of[l] == root) unused = 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (merge_valid[lane] && (merge_source[lane] == root || merge_target[lane] == root)) begin
          unused = 1'b0;
        end
      end
      if (free_valid[done_lane]) begin
        assume (root != NO_LABEL && live[root]);
        a_free_root : assume (root_of[root] == root && unused);
        a_free_lookup : assume (!root_ok[root] && !link_ok[root]);
      end
    end
  end

  always_comb begin
    if (free_valid == '1) assume (free_label[0] != free_label[1]);
  end

  // Valid lanes stay up until taken
  logic [DONE_LANES-1:0] free_held;

  always_ff @(posedge clk) begin
    free_held <= (rst_n && !free.ready) ? free_valid : '0;
  end

  always_comb begin
    if (rst_n) assume ((free_valid & free_held) == free_held);
  end

  // Releases follow a cycle in which the release queue had room
  logic release_room_q;

  always_ff @(posedge clk) release_room_q <= u_table.u_free.merged_room;

  always_comb begin
    if (rst_n) begin
      p_release_room : assert (u_table.u_free.merged_valid == '0 || release_room_q);
    end
  end

  // A released label is live and is not a completed root of the cycle
  for (genvar lane = 0; lane < 2; lane++) begin : g_release_live
    logic [LABEL_W-1:0] label;
    logic               completed;

    assign label     = u_table.u_free.merged_label[lane];
    assign completed = (free_valid[0] && free_label[0] == label) ||
        (free_valid[1] && free_label[1] == label);

    always_comb begin
      if (rst_n && u_table.u_free.merged_valid[lane]) begin
        p_release_live : assert (live[label] && !completed);
      end
    end
  end

  // ===========================================================================
  // Free list contents
  // ===========================================================================
  // Every label the free lists hold, wherever it waits: never handed out
  // since reset, in a list, in a fetch or check lane, in the allocation
  // buffer past the labels being taken, in the release queue or in the
  // returned queue. The induction needs these held labels to be free and
  // each held once.
  localparam int unsigned LISTS = 8;
  localparam int unsigned LIST_DEPTH = LABELS / LISTS;
  localparam int unsigned ENTRY_W = LABEL_W - 3;
  localparam int unsigned PTR_W = $clog2(LIST_DEPTH);

  logic [LISTS-1:0][LIST_DEPTH-1:0][ENTRY_W-1:0] list_entry;

  for (genvar list = 0; list < LISTS; list++) begin : g_list_view
    for (genvar slot = 0; slot < LIST_DEPTH; slot++) begin : g_slot
      assign list_entry[list][slot] = u_table.u_free.g_mem[list].u_list.mem[slot][ENTRY_W-1:0];
    end
  end

  // Spots in order: list words, fetch and check lanes, buffer, release
  // queue, returned queue
  localparam int unsigned SPOT_FETCH = LABELS;
  localparam int unsigned SPOT_BUFFER = SPOT_FETCH + 4;
  localparam int unsigned SPOT_RELEASE = SPOT_BUFFER + 16;
  localparam int unsigned SPOT_RETURNED = SPOT_RELEASE + 8;
  localparam int unsigned RETURNED = 8;
  localparam int unsigned SPOTS = SPOT_RETURNED + RETURNED;

  logic [SPOTS-1:0]              spot_valid;
  logic [SPOTS-1:0][LABEL_W-1:0] spot_label;
  logic [LABELS-1:0]             virgin;

  for (genvar l = 0; l < LABELS; l++) begin : g_virgin
    assign virgin[l] = (l / LISTS) >= u_table.u_free.virgin_next[l%LISTS];
  end

  for (genvar list = 0; list < LISTS; list++) begin : g_list_spot
    for (genvar index = 0; index < LIST_DEPTH; index++) begin : g_index
      assign spot_valid[list*LIST_DEPTH+index] = index < u_table.u_free.stored[list];
      assign spot_label[list*LIST_DEPTH+index] = {
        list_entry[list][PTR_W'(u_table.u_free.head[list]+PTR_W'(index))], 3'(list)
      };
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane_spot
    assign spot_valid[SPOT_FETCH+2*lane]   = u_table.u_free.fetch_valid[lane];
    assign spot_label[SPOT_FETCH+2*lane]   = u_table.u_free.fetched[lane];
    assign spot_valid[SPOT_FETCH+2*lane+1] = u_table.u_free.check_valid[lane];
    assign spot_label[SPOT_FETCH+2*lane+1] = u_table.u_free.check_label[lane];
  end

  for (genvar index = 0; index < 16; index++) begin : g_buffer_spot
    assign spot_valid[SPOT_BUFFER+index] = index >= take_q && index < u_table.u_free.buf_count;
    assign spot_label[SPOT_BUFFER+index] =
        u_table.u_free.buf_label[4'(u_table.u_free.buf_head+4'(index))];
  end

  for (genvar index = 0; index < 8; index++) begin : g_release_spot
    assign spot_valid[SPOT_RELEASE+index] = index < u_table.u_free.rel_count;
    assign spot_label[SPOT_RELEASE+index] =
        u_table.u_free.rel_mem[3'(u_table.u_free.rel_head+3'(index))];
  end

  for (genvar index = 0; index < RETURNED; index++) begin : g_returned_spot
    assign spot_valid[SPOT_RETURNED+index] = u_table.u_free.returned_valid[index];
    assign spot_label[SPOT_RETURNED+index] = u_table.u_free.returned_label[index];
  end

  // The labels of the watched label's list are each held at one spot at
  // most, unissued counting as a spot, and only while free. Watching the
  // whole list bounds its fill.
  logic [LIST_DEPTH-1:0][LABEL_W-1:0] kin;
  logic [LIST_DEPTH-1:0]              kin_held;
  logic [LIST_DEPTH-1:0]              kin_twice;

  always_comb begin
    for (int index = 0; index < LIST_DEPTH; index++) begin
      kin[index]       = {ENTRY_W'(index), watch[2:0]};
      kin_held[index]  = virgin[kin[index]];
      kin_twice[index] = 1'b0;
      for (int spot = 0; spot < SPOTS; spot++) begin
        if (spot_valid[spot] && spot_label[spot] == kin[index]) begin
          kin_twice[index] = kin_twice[index] || kin_held[index];
          kin_held[index]  = 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < LIST_DEPTH; index++) begin : g_kin
    always_comb begin
      if (rst_n) begin
        h_free_watch :
        assert (!kin_twice[index] &&
                (!kin_held[index] || (!live[kin[index]] && kin[index] != NO_LABEL)));
      end
    end
  end

  // Allocation as the properties state it, for the watched label
  for (genvar lane = 0; lane < 2; lane++) begin : g_alloc_watch
    always_comb begin
      if (rst_n && got[lane] && fresh[lane] == watch) begin
        p_alloc_free_watch : assert (watch != NO_LABEL && !live[watch]);
      end
    end
  end

  always_comb begin
    if (rst_n && got == 2'b11 && fresh[0] == watch) begin
      p_alloc_pair_watch : assert (fresh[1] != watch);
    end
  end

  always_comb begin
    if (rst_n) begin
      h_free_virgin : assert (!virgin[NO_LABEL]);
      h_free_zero : assert (watch[2:0] != 3'd0 || !live[NO_LABEL]);
      h_free_take : assert (take_q <= 2'd2 && 5'(take_q) <= u_table.u_free.buf_count);
      h_free_buffer :
      assert (u_table.u_free.buf_count <= 5'd16 && u_table.u_free.in_flight <= 6'd16 &&
              u_table.u_free.buf_tail == 4'(u_table.u_free.buf_head + u_table.u_free.buf_count));
      h_free_release :
      assert (u_table.u_free.rel_count <= (release_room_q ? 4'd5 : 4'd6) &&
              u_table.u_free.rel_tail == 3'(u_table.u_free.rel_head + u_table.u_free.rel_count));
      h_free_returned :
      assert ((u_table.u_free.returned_valid & (u_table.u_free.returned_valid + 1'b1)) == '0);
      h_free_check : assert (!u_table.u_free.check_valid[1] || u_table.u_free.check_valid[0]);
      h_free_virgin_zero : assert (u_table.u_free.virgin_next[0] != '0);
    end
  end

  for (genvar list = 0; list < LISTS; list++) begin : g_list_check
    always_comb begin
      if (rst_n && watch[2:0] == 3'(list)) begin
        h_free_list :
        assert (u_table.u_free.stored[list] <= LIST_DEPTH &&
                u_table.u_free.virgin_next[list] <= LIST_DEPTH &&
                u_table.u_free.tail[list] ==
                    PTR_W'(u_table.u_free.head[list] + u_table.u_free.stored[list]));
      end
    end
  end

  // ===========================================================================
  // Merge logs
  // ===========================================================================
  // Every logged merge whose source the release has not yet reached names a
  // live, merged label. Logs rotate through three roles: the current row,
  // the row before (flattened, or waiting for its early release) and the
  // row two back (waiting for its late release). Once a row is two back its
  // sources can no longer be looked up.
  localparam int unsigned LOGS = 3;
  localparam int unsigned LOG_DEPTH = MAX_WIDTH;
  localparam int unsigned LOG_W = $bits(usk_label_pkg::usk_eqt_log_t);
  localparam int unsigned LOG_CODE_W = secded_code_w(LOG_W);
  localparam int unsigned LOG_CNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int unsigned WORD_ADDR_W = $clog2(LOG_DEPTH / 2);

  usk_label_pkg::usk_eqt_log_t [LOGS-1:0][LOG_DEPTH-1:0] log_entry;
  logic                        [     1:0]                 bank_cur;
  logic                        [     1:0]                 bank_prev;
  logic                        [     1:0]                 bank_old;

  for (genvar bank = 0; bank < LOGS; bank++) begin : g_log_view
    for (genvar index = 0; index < LOG_DEPTH; index++) begin : g_entry
      assign log_entry[bank][index] =
          u_table.u_flatten.g_log[bank].u_log.mem[index/2][(index%2)*2*LOG_CODE_W+:LOG_W];
    end
  end

  assign bank_cur  = u_table.u_flatten.bank_cur;
  assign bank_prev = (bank_cur == 2'd0) ? 2'd2 : bank_cur - 2'd1;
  assign bank_old  = (bank_cur == 2'd2) ? 2'd0 : bank_cur + 2'd1;

  // Labels as a pending source must find them
  logic [LABELS-1:0] fact_cur;
  logic [LABELS-1:0] fact_prev;
  logic [LABELS-1:0] fact_old;

  always_comb begin
    for (int l = 0; l < LABELS; l++) begin
      fact_cur[l]  = live[l] && merged[l] && root_of[l] != LABEL_W'(l);
      fact_prev[l] = fact_cur[l] && snap_root[l] != LABEL_W'(l) && !u_track.born_cur[l] &&
          !u_track.root_at_start[l];
      fact_old[l] = fact_prev[l] && !u_track.stored_prev[l];
    end
  end

  // Pending sources: appends, the held entry, the current log, the log
  // before, the active release and the two release jobs
  localparam int unsigned PEND_HOLD = 2;
  localparam int unsigned PEND_CUR = 3;
  localparam int unsigned PEND_PREV = PEND_CUR + LOG_DEPTH;
  localparam int unsigned PEND_PASS = PEND_PREV + LOG_DEPTH;
  localparam int unsigned PEND_LATE = PEND_PASS + LOG_DEPTH;
  localparam int unsigned PEND_EARLY = PEND_LATE + LOG_DEPTH;
  localparam int unsigned PENDS = PEND_EARLY + LOG_DEPTH;

  logic [PENDS-1:0]              pend_valid;
  logic [PENDS-1:0][LABEL_W-1:0] pend_label;
  logic [PENDS-1:0]              pend_ok;

  logic                 release_active;
  logic [          1:0] bank_rel;
  logic [LOG_CNT_W-1:0] pass_from;

  assign release_active = u_table.u_flatten.release_active;
  assign bank_rel       = u_table.u_flatten.bank_rel;
  logic [LOG_CNT_W-1:0] pass_words;

  // Words of the pass already issued, less the one being released now
  assign pass_words = (LOG_CNT_W'(u_table.u_flatten.rel_count) + 1'b1) >> 1;
  assign pass_from = (pass_words - LOG_CNT_W'(u_table.u_flatten.free_left) -
                      LOG_CNT_W'(u_table.u_flatten.release_stage)) << 1;

  for (genvar lane = 0; lane < 2; lane++) begin : g_pend_append
    assign pend_valid[lane] = u_table.append_valid[lane];
    assign pend_label[lane] = u_table.append_source[lane];
    assign pend_ok[lane]    = fact_cur[u_table.append_source[lane]];
  end

  assign pend_valid[PEND_HOLD] = u_table.u_flatten.hold_valid;
  assign pend_label[PEND_HOLD] = u_table.u_flatten.hold_entry.source;
  assign pend_ok[PEND_HOLD] = fact_cur[u_table.u_flatten.hold_entry.source] &&
      (u_table.u_flatten.hold_entry.stored || u_track.unstored_cur[u_table.u_flatten.hold_entry.source]);

  for (genvar index = 0; index < LOG_DEPTH; index++) begin : g_pend_log
    usk_label_pkg::usk_eqt_log_t cur_entry;
    usk_label_pkg::usk_eqt_log_t prev_entry;
    usk_label_pkg::usk_eqt_log_t pass_entry;
    usk_label_pkg::usk_eqt_log_t late_entry;
    usk_label_pkg::usk_eqt_log_t early_entry;

    assign cur_entry   = log_entry[bank_cur][index];
    assign prev_entry  = log_entry[bank_prev][index];
    assign pass_entry  = log_entry[bank_rel][index];
    assign late_entry  = log_entry[u_table.u_flatten.late_job.bank][index];
    assign early_entry = log_entry[u_table.u_flatten.early_job.bank][index];

    assign pend_valid[PEND_CUR+index] = index + int'(u_table.u_flatten.hold_valid) <
        int'(u_table.u_flatten.count_cur);
    assign pend_label[PEND_CUR+index] = cur_entry.source;
    assign pend_ok[PEND_CUR+index] = fact_cur[cur_entry.source] &&
        (cur_entry.stored || u_track.unstored_cur[cur_entry.source]);

    assign pend_valid[PEND_PREV+index] = index < int'(u_table.u_flatten.count_prev) &&
        (prev_entry.stored || u_table.u_flatten.busy);
    assign pend_label[PEND_PREV+index] = prev_entry.source;
    assign pend_ok[PEND_PREV+index] = prev_entry.stored ? fact_prev[prev_entry.source] :
        fact_old[prev_entry.source];

    assign pend_valid[PEND_PASS+index] = release_active && index < int'(u_table.u_flatten.rel_count) &&
        index >= int'(pass_from) && pass_entry.stored == u_table.u_flatten.release_stored;
    assign pend_label[PEND_PASS+index] = pass_entry.source;
    assign pend_ok[PEND_PASS+index] = fact_old[pass_entry.source];

    assign pend_valid[PEND_LATE+index] = u_table.u_flatten.late_job.valid &&
        index < int'(u_table.u_flatten.late_job.count) && late_entry.stored;
    assign pend_label[PEND_LATE+index] = late_entry.source;
    assign pend_ok[PEND_LATE+index] = fact_old[late_entry.source];

    assign pend_valid[PEND_EARLY+index] = u_table.u_flatten.early_job.valid &&
        index < int'(u_table.u_flatten.early_job.count) && !early_entry.stored;
    assign pend_label[PEND_EARLY+index] = early_entry.source;
    assign pend_ok[PEND_EARLY+index] = fact_old[early_entry.source];
  end

  // The watched label is a pending source at one place at most, and there
  // it has the facts of its row
  logic watch_pending;
  logic watch_twice;
  logic watch_ok;

  always_comb begin
    watch_pending = 1'b0;
    watch_twice   = 1'b0;
    watch_ok      = 1'b1;
    for (int pend = 0; pend < PENDS; pend++) begin
      if (pend_valid[pend] && pend_label[pend] == watch) begin
        watch_twice   = watch_twice || watch_pending;
        watch_pending = 1'b1;
        if (!pend_ok[pend]) watch_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      h_log_watch : assert (!watch_twice && watch_ok);
    end
  end

  // Releases as the properties state them, for the watched label
  for (genvar lane = 0; lane < 2; lane++) begin : g_release_watch
    always_comb begin
      if (rst_n && u_table.u_free.merged_valid[lane] && u_table.u_free.merged_label[lane] == watch) begin
        p_release_unused_watch :
        assert (live[watch] && root_of[watch] != watch && !root_ok[watch] && !link_ok[watch] &&
                !(free_valid[0] && free_label[0] == watch) &&
                !(free_valid[1] && free_label[1] == watch));
        p_release_old_watch : assert (snap_root[watch] != watch && !u_track.born_cur[watch]);
      end
    end
  end

  // A released label was merged before the last swap, so no merge of the
  // current row can have named it as a root
  for (genvar lane = 0; lane < 2; lane++) begin : g_release_old
    logic [LABEL_W-1:0] label;

    assign label = u_table.u_free.merged_label[lane];

    always_comb begin
      if (rst_n && u_table.u_free.merged_valid[lane]) begin
        p_release_old : assert (snap_root[label] != label && !u_track.born_cur[label]);
      end
    end
  end

  always_comb begin
    if (rst_n && u_table.u_free.merged_valid == 2'b11 && u_table.u_free.merged_label[0] == watch) begin
      p_release_pair_watch : assert (u_table.u_free.merged_label[1] != watch);
    end
  end

  // Sequencer roles and counts
  always_comb begin
    if (rst_n) begin
      h_log_banks :
      assert (bank_cur <= 2'd2 && u_table.u_flatten.flat_bank <= 2'd2 &&
              u_table.u_flatten.early_job.bank <= 2'd2 && u_table.u_flatten.late_job.bank <= 2'd2 &&
              bank_rel <= 2'd2);
      h_log_counts :
      assert (u_table.u_flatten.count_cur <= LOG_DEPTH && u_table.u_flatten.count_prev <= LOG_DEPTH &&
              u_table.u_flatten.flat_count <= LOG_DEPTH &&
              u_table.u_flatten.early_job.count <= LOG_DEPTH &&
              u_table.u_flatten.late_job.count <= LOG_DEPTH &&
              u_table.u_flatten.rel_count <= LOG_DEPTH);
      h_log_flat :
      assert (!u_table.u_flatten.busy || (u_table.u_flatten.flat_bank == bank_prev &&
                                          u_table.u_flatten.flat_count == u_table.u_flatten.count_prev));
      h_log_early :
      assert (!u_table.u_flatten.early_job.valid ||
              (u_table.u_flatten.early_job.bank == bank_prev && !u_table.u_flatten.busy) ||
              (u_table.u_flatten.early_job.bank == bank_old && u_table.u_flatten.busy));
      h_log_late : assert (!u_table.u_flatten.late_job.valid || u_table.u_flatten.late_job.bank == bank_old);
      h_log_pass :
      assert (!release_active ||
              ((bank_rel == bank_prev && !u_table.u_flatten.busy && !u_table.u_flatten.release_stored) ||
               bank_rel == bank_old || bank_rel == bank_cur) &&
              LOG_CNT_W'(u_table.u_flatten.free_left) <= pass_words &&
              u_table.u_flatten.free_index ==
                  WORD_ADDR_W'(pass_words - LOG_CNT_W'(u_table.u_flatten.free_left)));
      h_log_pass_idle :
      assert (!release_active || bank_rel != bank_cur ||
              (u_table.u_flatten.count_cur == '0 && !u_table.u_flatten.hold_valid &&
               u_table.append_valid == '0 && !in_row && !u_table.u_flatten.start_pending));
      h_log_stage :
      assert (!u_table.u_flatten.release_stage ||
              (release_active && LOG_CNT_W'(u_table.u_flatten.free_left) < pass_words &&
               u_table.u_flatten.release_word == u_table.u_flatten.free_index - 1'b1));
      h_log_row :
      assert (6'(u_table.u_flatten.count_cur) + 6'(u_table.append_valid[0]) +
              6'(u_table.append_valid[1]) == row_merges &&
              u_table.append_valid == merge_q && (merge_q == '0 || in_row) &&
              (!in_row || !u_table.u_flatten.start_pending) &&
              u_table.u_flatten.hold_valid == (in_row && u_table.u_flatten.count_cur[0]) &&
              (in_row || u_table.u_flatten.start_pending || u_table.u_flatten.count_cur == '0) &&
              u_track.stored_due == u_table.append_valid &&
              (u_table.append_valid == '0 || u_track.stored_source == u_table.append_source));
    end
  end

  // A release reads the word that the log holds
  for (genvar bank = 0; bank < LOGS; bank++) begin : g_log_read
    always_comb begin
      if (rst_n && u_table.u_flatten.release_stage && bank_rel == 2'(bank)) begin
        h_log_read :
        assert (u_table.u_flatten.g_log[bank].u_log.rdata ==
                u_table.u_flatten.g_log[bank].u_log.mem[u_table.u_flatten.release_word]);
      end
    end
  end

  // ===========================================================================
  // Flattened forest
  // ===========================================================================
  // A merged bit set in the current row or, during the flatten, in the row
  // before stands for a pending source of that row. The watched label's
  // root is live, is its own root and ranks below it. The flattened row's
  // labels and their roots as of the swap stay live until the flatten ends.
  logic watch_cur;
  logic watch_prev;

  always_comb begin
    watch_cur  = 1'b0;
    watch_prev = 1'b0;
    for (int pend = 0; pend < PEND_PREV; pend++) begin
      if (pend_valid[pend] && pend_label[pend] == watch) watch_cur = 1'b1;
    end
    for (int pend = PEND_PREV; pend < PEND_PASS; pend++) begin
      if (pend_valid[pend] && pend_label[pend] == watch) watch_prev = 1'b1;
    end
  end

  logic [LABEL_W-1:0] root_watch;
  logic [LABEL_W-1:0] snap_watch;

  assign root_watch = root_of[watch];
  assign snap_watch = snap_root[watch];

  always_comb begin
    if (rst_n) begin
      h_forest_merged :
      assert (u_table.merged_cur[watch] == watch_cur && (!watch_prev || u_table.merged_prev[watch]) &&
              (!u_table.u_flatten.busy || !u_table.merged_prev[watch] || watch_prev));
      h_forest_tree :
      assert (!live[watch] || (live[root_watch] && root_of[root_watch] == root_watch &&
                               (root_watch == watch || rank[root_watch] < rank[watch])));
    end
    if (rst_n && u_table.u_flatten.busy && u_table.merged_prev[watch]) begin
      h_forest_snap :
      assert (snap_root[snap_watch] == snap_watch && root_of[snap_watch] == root_watch);
      p_flat_live_watch :
      assert (live[watch] && live[snap_watch] && rank[snap_watch] < rank[watch]);
    end
  end

  // ===========================================================================
  // Link copies
  // ===========================================================================
  // Each link copy, its write queues included, holds at the watched label
  // the last link written there. While the label is merged in the current
  // row that link names a live label of lower rank in the same tree, and
  // neither a completion nor a release can free either label before the
  // merged bits swap. Only the data bits of the first codeword are
  // compared, because the decoder stand-in reads nothing else.
  localparam int unsigned ENTRY_DATA_W = LABEL_W + RANK_W;
  localparam int unsigned COPY_WORD_W = 2 * secded_code_w(ENTRY_DATA_W);
  localparam int unsigned COPY_QUEUE = 16;
  localparam int unsigned COPY_HOLD_AT = 8;
  localparam int unsigned LINK_BANKS = 8;
  localparam int unsigned LINK_ROW_W = LABEL_W - 3;

  logic [LABELS-1:0]                  link_written;
  logic [LABELS-1:0][COPY_WORD_W-1:0] link_word;

  usk_eqt_copy_track #(
      .WIDTH(COPY_WORD_W),
      .DEPTH(LABELS)
  ) u_link_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .we     (merge_valid),
      .waddr  (merge_source),
      .wdata  (u_table.merge_word),
      .written(link_written),
      .word   (link_word)
  );

  function automatic logic [LABEL_W-1:0] word_parent(input logic [COPY_WORD_W-1:0] word);
    return word[ENTRY_DATA_W-1-:LABEL_W];
  endfunction

  function automatic logic [RANK_W-1:0] word_rank(input logic [COPY_WORD_W-1:0] word);
    return word[RANK_W-1:0];
  endfunction

  // A label of the current row's tree that no release can reach
  logic [LABELS-1:0] kept;

  always_comb begin
    for (int l = 0; l < LABELS; l++) begin
      kept[l] = live[l] && (snap_root[l] == LABEL_W'(l) || u_track.born_cur[l]);
    end
  end

  logic [LABEL_W-1:0] link_parent_watch;
  logic [ RANK_W-1:0] link_rank_watch;
  logic               link_sound;

  assign link_parent_watch = word_parent(link_word[watch]);
  assign link_rank_watch = word_rank(link_word[watch]);
  assign link_sound = link_written[watch] && link_rank_watch == rank[link_parent_watch] &&
      rank[link_parent_watch] < rank[watch] && live[link_parent_watch] && live[watch];

  always_comb begin
    if (rst_n && u_table.merged_cur[watch]) begin
      h_link_merged :
      assert (link_sound && root_of[watch] != watch &&
              root_of[watch] == root_of[link_parent_watch] && kept[watch] &&
              kept[link_parent_watch]);
    end
  end

  // A live root is a root at the last swap or was born since
  for (genvar l = 0; l < LABELS; l++) begin : g_link_root
    always_comb begin
      if (rst_n && live[l] && root_of[l] == LABEL_W'(l)) begin
        h_link_root : assert (kept[l]);
      end
    end
  end

  // Merges go on for three cycles after a bank passes the hold level, so
  // a bank above it keeps room for two writes in each of those cycles. Only
  // the watched label's bank is bounded, as no other bank holds its words.
  logic [5:0] merge_budget;

  assign merge_budget = 6'd2 * (6'(!(eqt.merge_hold && hold_q == 2'b11)) +
                                6'(!(eqt.merge_hold && hold_q[0])) + 6'(!eqt.merge_hold));

  for (genvar copy = 0; copy < 2; copy++) begin : g_link_copy
    logic [LINK_BANKS-1:0][ENTRY_DATA_W-1:0] bank_word;
    logic [LINK_BANKS-1:0]                   bank_over;
    logic [LINK_ROW_W-1:0]                   row;

    assign row = watch[LABEL_W-1:3];

    for (genvar bank = 0; bank < LINK_BANKS; bank++) begin : g_bank
      logic [5:0] count;

      assign count           = 6'(u_table.u_link.g_copy[copy].u_copy.queue_count[bank]);
      assign bank_over[bank] = count > 6'(COPY_HOLD_AT);

      // Newest queued write first, then the RAM word
      always_comb begin
        bank_word[bank] =
            u_table.u_link.g_copy[copy].u_copy.g_bank[bank].u_ram.mem[row][ENTRY_DATA_W-1:0];
        for (int index = 0; index < COPY_QUEUE; index++) begin
          if (6'(index) < count &&
              u_table.u_link.g_copy[copy].u_copy.g_bank[bank].queue[index].row == row) begin
            bank_word[bank] =
                u_table.u_link.g_copy[copy].u_copy.g_bank[bank].queue[index].data[ENTRY_DATA_W-1:0];
          end
        end
      end

      always_comb begin
        if (rst_n && watch[2:0] == 3'(bank)) begin
          h_link_queue :
          assert (count <= 6'(COPY_QUEUE) &&
                  (!bank_over[bank] || count + merge_budget <= 6'(COPY_QUEUE)));
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        h_link_hold : assert (u_table.u_link.g_copy[copy].u_copy.hold == |bank_over);
        h_link_word :
        assert (!link_written[watch] ||
                bank_word[watch[2:0]] == link_word[watch][ENTRY_DATA_W-1:0]);
      end
    end

    // A read of the watched label, merged when asked, returns its link
    always_comb begin
      if (rst_n && u_table.u_link.stage_valid[copy] && u_table.u_link.stage_read[copy] &&
          u_table.u_link.stage_merged[copy] && u_table.u_link.stage_label[copy] == watch) begin
        h_link_read :
        assert (link_sound && u_table.u_link.copy_rdata[copy][ENTRY_DATA_W-1:0] ==
                link_word[watch][ENTRY_DATA_W-1:0]);
      end
    end
  end

  // Link lookups as the property states them, for the watched label
  for (genvar lane = 0; lane < 2; lane++) begin : g_link_watch
    always_comb begin
      if (rst_n && link_asked[lane] && link_asked_label[lane] == watch && eqt.link_merged[lane] &&
          !eqt.link_poison[lane]) begin
        p_link_rank_watch :
        assert (eqt.link_rank[lane] == rank[eqt.link_parent[lane]] &&
                rank[eqt.link_parent[lane]] < rank[watch]);
      end
    end
  end

  // ===========================================================================
  // Root copies
  // ===========================================================================
  // Each root copy, its write queues included, holds at the watched label
  // the last root that the flatten wrote there, and a granted read of the
  // label returns the word as it stood in the read cycle. The flatten stops
  // at the hold, and the writes already in its read, resolve and write
  // stages still arrive, so an over bank keeps room for them.
  localparam int unsigned ROOT_BANKS = 4;
  localparam int unsigned ROOT_ROW_W = LABEL_W - 2;

  logic [LABELS-1:0]                  root_written;
  logic [LABELS-1:0][COPY_WORD_W-1:0] root_word;
  logic [       5:0]                  root_budget;

  usk_eqt_copy_track #(
      .WIDTH(COPY_WORD_W),
      .DEPTH(LABELS)
  ) u_root_track (
      .clk    (clk),
      .rst_n  (rst_n),
      .we     (u_table.root_write),
      .waddr  (u_table.root_waddr),
      .wdata  (u_table.root_wword),
      .written(root_written),
      .word   (root_word)
  );

  assign root_budget = 6'd2 * (6'(u_table.u_flatten.u_replay.stage2_valid) +
                               6'(u_table.u_flatten.u_replay.stage3_valid) +
                               6'(u_table.u_flatten.u_replay.write_valid != '0));

  for (genvar copy = 0; copy < 2; copy++) begin : g_root_copy
    logic [ROOT_BANKS-1:0][ENTRY_DATA_W-1:0] bank_word;
    logic [ROOT_BANKS-1:0]                   bank_over;
    logic [ROOT_ROW_W-1:0]                   row;

    assign row = watch[LABEL_W-1:2];

    for (genvar bank = 0; bank < ROOT_BANKS; bank++) begin : g_bank
      logic [5:0] count;

      assign count           = 6'(u_table.u_root.g_copy[copy].u_root.queue_count[bank]);
      assign bank_over[bank] = count > 6'(COPY_HOLD_AT);

      // Newest queued write first, then the RAM word
      always_comb begin
        bank_word[bank] =
            u_table.u_root.g_copy[copy].u_root.g_bank[bank].u_ram.mem[row][ENTRY_DATA_W-1:0];
        for (int index = 0; index < COPY_QUEUE; index++) begin
          if (6'(index) < count &&
              u_table.u_root.g_copy[copy].u_root.g_bank[bank].queue[index].row == row) begin
            bank_word[bank] =
                u_table.u_root.g_copy[copy].u_root.g_bank[bank].queue[index].data[ENTRY_DATA_W-1:0];
          end
        end
      end

      always_comb begin
        if (rst_n && watch[1:0] == 2'(bank)) begin
          h_copy_queue :
          assert (count <= 6'(COPY_QUEUE) &&
                  (!bank_over[bank] || count + root_budget <= 6'(COPY_QUEUE)));
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        h_copy_hold : assert (u_table.u_root.g_copy[copy].u_root.hold == |bank_over);
        h_copy_word :
        assert (!root_written[watch] ||
                bank_word[watch[1:0]] == root_word[watch][ENTRY_DATA_W-1:0]);
      end
    end

    // Port 0 serves the flatten and port 1 the root lookups
    for (genvar port = 0; port < 2; port++) begin : g_port
      logic                    read_q;
      logic [ENTRY_DATA_W-1:0] expect_q;

      always_ff @(posedge clk) begin
        read_q <= rst_n && u_table.u_root.g_copy[copy].u_root.re[port] &&
            u_table.u_root.g_copy[copy].u_root.grant[port] &&
            u_table.u_root.g_copy[copy].u_root.raddr[port] == watch && root_written[watch];
        expect_q <= root_word[watch][ENTRY_DATA_W-1:0];
      end

      always_comb begin
        if (rst_n && read_q) begin
          p_copy_read_watch :
          assert (u_table.u_root.g_copy[copy].u_root.rdata[port][ENTRY_DATA_W-1:0] == expect_q);
        end
      end
    end
  end

  // ===========================================================================
  // Flatten pipeline
  // ===========================================================================
  // Every entry on its way through the flatten names a source merged in the
  // flattened row, and every root it resolved is the source's root as of
  // the swap
  typedef usk_label_pkg::usk_eqt_log_t log_entry_t;

  localparam int unsigned GROUP_W = (LABEL_W > 6) ? 4 : 2;

  logic              flat_busy;
  logic [LABELS-1:0] merged_prev;
  logic [LABELS-1:0] merged_prev_q;
  logic [LABELS-1:0] flat_written_q;

  assign flat_busy   = u_table.u_flatten.busy;
  assign merged_prev = u_table.merged_prev;

  always_ff @(posedge clk) begin
    merged_prev_q  <= merged_prev;
    flat_written_q <= u_table.flat_written;
  end

  function automatic logic entry_sound(input log_entry_t entry);
    return merged_prev[entry.source] && snap_root[entry.source] == snap_root[entry.target] &&
        (merged_prev[entry.target] || snap_root[entry.target] == entry.target) &&
        entry.rank == rank[entry.target];
  endfunction

  function automatic logic root_sound(input logic [LABEL_W-1:0] label,
                                      input logic [LABEL_W-1:0] root,
                                      input logic [RANK_W-1:0] root_rank);
    return merged_prev[label] && root == snap_root[label] && root_rank == rank[root];
  endfunction

  // Flatten reads of the root copies, one per half on port 0
  logic [1:0]                  flat_read_q;
  logic [1:0]                  flat_known_q;
  logic [1:0][    LABEL_W-1:0] flat_label_q;
  logic [1:0][COPY_WORD_W-1:0] flat_word_q;

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      flat_read_q[half]  <= rst_n && u_table.flat_re[half];
      flat_known_q[half] <= root_written[u_table.flat_raddr[half]];
      flat_label_q[half] <= u_table.flat_raddr[half];
      flat_word_q[half]  <= root_word[u_table.flat_raddr[half]];
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_flat_read
    always_comb begin
      if (rst_n && flat_read_q[half] && flat_known_q[half]) begin
        p_copy_read :
        assert (u_table.u_root.rdata[4+half][ENTRY_DATA_W-1:0] ==
                flat_word_q[half][ENTRY_DATA_W-1:0]);
      end
    end
  end

  // Log words as the flatten reads them, and the flattened row's forest
  for (genvar half = 0; half < 2; half++) begin : g_flat_word
    always_comb begin
      if (rst_n && flat_busy && u_table.u_flatten.stage1_live[half] &&
          !u_table.u_flatten.flat_lost[half]) begin
        p_flat_word : assert (entry_sound(u_table.u_flatten.flat_entry[half]));
      end
    end
  end

  for (genvar l = 0; l < LABELS; l++) begin : g_flat_live
    always_comb begin
      if (rst_n && flat_busy && merged_prev[l]) begin
        p_flat_live : assert (live[l] && live[snap_root[l]] && rank[snap_root[l]] < rank[l]);
      end
    end
  end

  // Pipeline state outside a flatten
  always_comb begin
    if (rst_n) begin
      h_flat_idle :
      assert (flat_busy || (u_table.u_flatten.u_replay.queue_count == '0 &&
                            !u_table.u_flatten.stage1_valid &&
                            !u_table.u_flatten.u_replay.stage2_valid &&
                            !u_table.u_flatten.u_replay.stage3_valid &&
                            u_table.u_flatten.u_replay.write_valid == '0 &&
                            u_table.u_flatten.u_replay.out_count == '0));
      h_flat_fill :
      assert (u_table.u_flatten.u_replay.queue_count + 3'(u_table.u_flatten.stage1_valid) <= 3'd4 &&
              5'(u_table.u_flatten.u_replay.out_count) +
              5'(u_table.u_flatten.u_replay.queue_count) + 5'(u_table.u_flatten.stage1_valid) +
              5'(u_table.u_flatten.u_replay.stage2_valid) +
              5'(u_table.u_flatten.u_replay.stage3_valid) <= 5'd8 &&
              u_table.u_flatten.u_replay.out_tail == 3'(u_table.u_flatten.u_replay.out_head +
                                                      u_table.u_flatten.u_replay.out_count));
      h_flat_head :
      assert (!u_table.u_flatten.u_replay.head_ready ||
              (u_table.u_flatten.u_replay.queue_count != '0 && merged_prev_q == merged_prev));
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_flat_write
    always_comb begin
      if (rst_n) begin
        h_flat_write :
        assert (u_table.u_flatten.u_replay.write_valid[half] ==
                (u_table.u_flatten.u_replay.forward[0][half].valid &&
                 !u_table.u_flatten.u_replay.forward[0][half].dropped));
      end
    end
  end

  for (genvar age = 0; age < 2; age++) begin : g_flat_stale
    for (genvar half = 0; half < 2; half++) begin : g_half
      always_comb begin
        if (rst_n && !flat_busy) begin
          h_flat_stale :
          assert (!u_table.u_flatten.u_replay.forward[age][half].valid ||
                  u_table.u_flatten.u_replay.forward[age][half].dropped);
        end
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_flat_half
    log_entry_t               head_entry;
    log_entry_t               stage2_entry;
    log_entry_t               stage3_entry;
    logic       [GROUP_W-1:0] head_low;

    assign head_entry   = u_table.u_flatten.u_replay.queue[0].entry[half];
    assign stage2_entry = u_table.u_flatten.u_replay.stage2_entry[half];
    assign stage3_entry = u_table.u_flatten.u_replay.stage3_entry[half];
    assign head_low     = head_entry.target[GROUP_W-1:0];

    // Queued words
    for (genvar index = 0; index < 4; index++) begin : g_queue
      always_comb begin
        if (rst_n && 3'(index) < u_table.u_flatten.u_replay.queue_count &&
            u_table.u_flatten.u_replay.queue[index].live[half] &&
            !u_table.u_flatten.u_replay.queue[index].lost[half]) begin
          h_flat_queue : assert (entry_sound(u_table.u_flatten.u_replay.queue[index].entry[half]));
        end
      end
    end

    always_comb begin
      if (rst_n && u_table.u_flatten.u_replay.head_ready) begin
        h_flat_bits :
        assert (u_table.u_flatten.u_replay.merged_held[half][head_low] ==
                merged_prev_q[head_entry.target] &&
                u_table.u_flatten.u_replay.written_held[half][head_low] ==
                flat_written_q[head_entry.target]);
      end
    end

    // Read and resolve stages
    logic stage2_check;
    logic stage2_merged;
    logic stage2_inner;
    logic stage2_read;
    logic stage2_pair;
    logic stage3_check;
    logic stage3_merged;
    logic stage3_inner;
    logic stage3_read;
    logic stage3_pair;

    assign stage2_check = u_table.u_flatten.u_replay.stage2_valid &&
        u_table.u_flatten.u_replay.stage2_live[half] && !u_table.u_flatten.u_replay.stage2_lost[half];
    assign stage2_merged = u_table.u_flatten.u_replay.stage2_merged[half];
    assign stage2_inner = u_table.u_flatten.u_replay.stage2_inner[half];
    assign stage2_read = u_table.u_flatten.u_replay.stage2_read[half];
    assign stage2_pair = half == 0 && u_table.u_flatten.u_replay.stage2_live[1] &&
        stage2_entry.target == u_table.u_flatten.u_replay.stage2_entry[1].source;
    assign stage3_check = u_table.u_flatten.u_replay.stage3_valid &&
        u_table.u_flatten.u_replay.stage3_live[half] && !u_table.u_flatten.u_replay.stage3_lost[half];
    assign stage3_merged = u_table.u_flatten.u_replay.stage3_merged[half];
    assign stage3_inner = u_table.u_flatten.u_replay.stage3_inner[half];
    assign stage3_read = u_table.u_flatten.u_replay.stage3_read[half] &&
        !u_table.u_flatten.u_replay.stage3_table_lost[half];
    assign stage3_pair = half == 0 && u_table.u_flatten.u_replay.stage3_live[1] &&
        stage3_entry.target == u_table.u_flatten.u_replay.stage3_entry[1].source;

    always_comb begin
      if (rst_n && stage2_check) begin
        h_flat_stage2 :
        assert (flat_busy && entry_sound(
            stage2_entry
        ) && stage2_merged == merged_prev[stage2_entry.target] && (!stage2_inner || stage2_pair) &&
            (!stage2_read || (flat_read_q[half] && flat_known_q[half] &&
                              flat_label_q[half] == stage2_entry.target && root_sound(
            stage2_entry.target, word_parent(flat_word_q[half]), word_rank(flat_word_q[half])
        ))));
      end
      if (rst_n && stage3_check) begin
        h_flat_stage3 :
        assert (flat_busy && entry_sound(
            stage3_entry
        ) && stage3_merged == merged_prev[stage3_entry.target] && (!stage3_inner || stage3_pair) &&
            (!stage3_read || root_sound(
            stage3_entry.target,
            u_table.u_flatten.u_replay.stage3_parent[half],
            u_table.u_flatten.u_replay.stage3_rank[half]
        )));
      end
    end

    // Forwarded roots
    for (genvar age = 0; age < 3; age++) begin : g_forward
      always_comb begin
        if (rst_n && flat_busy && u_table.u_flatten.u_replay.forward[age][half].valid &&
            !u_table.u_flatten.u_replay.forward[age][half].dropped) begin
          h_flat_forward :
          assert (root_sound(
              u_table.u_flatten.u_replay.forward[age][half].source,
              u_table.u_flatten.u_replay.forward[age][half].root,
              u_table.u_flatten.u_replay.forward[age][half].rank
          ));
        end
      end
    end

    // Output queue
    for (genvar index = 0; index < 8; index++) begin : g_out
      logic [2:0] slot;

      assign slot = 3'(u_table.u_flatten.u_replay.out_head + 3'(index));

      always_comb begin
        if (rst_n && 4'(index) < u_table.u_flatten.u_replay.out_count &&
            u_table.u_flatten.u_replay.out_data[slot].valid[half]) begin
          h_flat_out :
          assert (flat_busy && merged_prev[u_table.u_flatten.u_replay.out_data[slot].loser[half]] &&
                  u_table.u_flatten.u_replay.out_data[slot].winner[half] ==
                  snap_root[u_table.u_flatten.u_replay.out_data[slot].loser[half]]);
        end
      end
    end
  end

  // Roots in the root array
  for (genvar l = 0; l < LABELS; l++) begin : g_flat_root
    always_comb begin
      if (rst_n && flat_busy && u_table.flat_written[l]) begin
        h_flat_root :
        assert (root_written[l] && root_sound(
            LABEL_W'(l), word_parent(root_word[l]), word_rank(root_word[l])
        ));
      end
    end
  end

  // ===========================================================================
  // Log entries of the watched label
  // ===========================================================================
  // A pending entry of the watched label names a target in its tree with
  // that target's rank. In the current row the target is a root or was
  // merged since, and in the flattened row it is the root as of the swap or
  // one of that row's merged labels.
  logic [PEND_PASS-1:0][LABEL_W-1:0] pend_target;
  logic [PEND_PASS-1:0][ RANK_W-1:0] pend_rank;

  for (genvar lane = 0; lane < 2; lane++) begin : g_target_append
    assign pend_target[lane] = u_table.append_target[lane];
    assign pend_rank[lane]   = u_table.append_rank[lane];
  end

  assign pend_target[PEND_HOLD] = u_table.u_flatten.hold_entry.target;
  assign pend_rank[PEND_HOLD]   = u_table.u_flatten.hold_entry.rank;

  for (genvar index = 0; index < LOG_DEPTH; index++) begin : g_target_log
    assign pend_target[PEND_CUR+index]  = log_entry[bank_cur][index].target;
    assign pend_rank[PEND_CUR+index]    = log_entry[bank_cur][index].rank;
    assign pend_target[PEND_PREV+index] = log_entry[bank_prev][index].target;
    assign pend_rank[PEND_PREV+index]   = log_entry[bank_prev][index].rank;
  end

  logic target_ok;

  always_comb begin
    target_ok = 1'b1;
    for (int pend = 0; pend < PEND_PREV; pend++) begin
      if (pend_valid[pend] && pend_label[pend] == watch &&
          !(pend_rank[pend] == rank[pend_target[pend]] && rank[pend_target[pend]] < rank[watch] &&
            root_of[pend_target[pend]] == root_watch && kept[pend_target[pend]] &&
            (u_table.merged_cur[pend_target[pend]] || root_of[pend_target[pend]] == pend_target[pend]))) begin
        target_ok = 1'b0;
      end
    end
    for (int pend = PEND_PREV; pend < PEND_PASS; pend++) begin
      if (u_table.u_flatten.busy && pend_valid[pend] && pend_label[pend] == watch &&
          !(pend_rank[pend] == rank[pend_target[pend]] &&
            snap_root[pend_target[pend]] == snap_watch &&
            (u_table.merged_prev[pend_target[pend]] || snap_root[pend_target[pend]] == pend_target[pend]))) begin
        target_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      h_word_target : assert (target_ok);
      h_word_issue :
      assert (!u_table.u_flatten.busy || (u_table.u_flatten.flat_left <=
                                           ((u_table.u_flatten.flat_count + 5'd1) >> 1)));
      h_word_stage :
      assert (!u_table.u_flatten.stage1_valid ||
              (u_table.u_flatten.busy && 4'(u_table.u_flatten.stage1_word) == u_table.u_flatten.flat_left &&
               (u_table.u_flatten.stage1_high ?
                    5'({u_table.u_flatten.stage1_word, 1'b1}) < u_table.u_flatten.flat_count :
                    5'({u_table.u_flatten.stage1_word, 1'b0}) < u_table.u_flatten.flat_count)));
    end
  end

  // A flatten read returns the word that the log holds
  for (genvar bank = 0; bank < LOGS; bank++) begin : g_word_read
    always_comb begin
      if (rst_n && u_table.u_flatten.stage1_valid && u_table.u_flatten.flat_bank == 2'(bank)) begin
        h_word_read :
        assert (u_table.u_flatten.g_log[bank].u_log.rdata ==
                u_table.u_flatten.g_log[bank].u_log.mem[u_table.u_flatten.stage1_word]);
      end
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_word_watch
    always_comb begin
      if (rst_n && flat_busy && u_table.u_flatten.stage1_live[half] &&
          !u_table.u_flatten.flat_lost[half] &&
          u_table.u_flatten.flat_entry[half].source == watch) begin
        p_flat_word_watch : assert (entry_sound(u_table.u_flatten.flat_entry[half]));
      end
    end
  end

  // ===========================================================================
  // Root lookups
  // ===========================================================================
  // A stored label of the row before keeps, until its lookups close, the
  // link that its merge wrote and the root array entry that the flatten
  // wrote, and the root lookups' own link copies and answer cache hold the
  // watched label's link and answers.
  logic lookups_open;
  logic watch_stored;

  assign lookups_open = u_track.lookups_open;
  assign watch_stored = lookups_open && live[watch] && u_track.stored_prev[watch];

  function automatic logic answer_sound(
      input logic answer_merged, input logic [LABEL_W-1:0] answer_parent,
      input logic [RANK_W-1:0] answer_rank, input logic answer_poison);
    return answer_merged == merged_prev[watch] && (answer_merged || snap_watch == watch) &&
        (!answer_merged || answer_poison ||
         (answer_parent == snap_watch && answer_rank == rank[answer_parent] &&
          rank[answer_parent] < rank[watch]));
  endfunction

  always_comb begin
    if (rst_n) begin
      h_lookup_start :
      assert (!live[watch] || !(u_track.born_cur[watch] || u_track.root_at_start[watch]) ||
              u_table.merged_cur[watch] || root_watch == watch);
      h_lookup_cur :
      assert (!u_table.merged_cur[watch] || u_table.merged_cur[link_parent_watch] ||
              root_of[link_parent_watch] == link_parent_watch);
    end
    if (rst_n && watch_stored && !merged_prev[watch]) begin
      h_lookup_unmerged : assert (snap_watch == watch);
    end
    if (rst_n && watch_stored && merged_prev[watch]) begin
      h_lookup_snap :
      assert (snap_root[snap_watch] == snap_watch && root_of[snap_watch] == root_watch &&
              live[snap_watch] && rank[snap_watch] < rank[watch] && snap_watch != watch &&
              root_watch != watch);
      h_lookup_link :
      assert (link_written[watch] && snap_root[link_parent_watch] == snap_watch &&
              (merged_prev[link_parent_watch] ||
               (link_parent_watch == snap_watch && link_rank_watch == rank[snap_watch])));
    end
    if (rst_n && watch_stored && u_table.flat_written[watch]) begin
      h_lookup_root :
      assert (root_written[watch] && root_sound(
          watch, word_parent(root_word[watch]), word_rank(root_word[watch])
      ));
    end
  end

  // Lookup link copies, written by the merges as the link lookups' copies
  for (genvar copy = 0; copy < 2; copy++) begin : g_lookup_copy
    logic [  LINK_BANKS-1:0][ENTRY_DATA_W-1:0] bank_word;
    logic [  LINK_BANKS-1:0]                   bank_over;
    logic [  LINK_ROW_W-1:0]                   row;
    logic                                      read_q;
    logic [ENTRY_DATA_W-1:0]                   expect_q;

    assign row = watch[LABEL_W-1:3];

    for (genvar bank = 0; bank < LINK_BANKS; bank++) begin : g_bank
      logic [5:0] count;

      assign count           = 6'(u_table.u_root.g_copy[copy].u_link.queue_count[bank]);
      assign bank_over[bank] = count > 6'(COPY_HOLD_AT);

      // Newest queued write first, then the RAM word
      always_comb begin
        bank_word[bank] =
            u_table.u_root.g_copy[copy].u_link.g_bank[bank].u_ram.mem[row][ENTRY_DATA_W-1:0];
        for (int index = 0; index < COPY_QUEUE; index++) begin
          if (6'(index) < count &&
              u_table.u_root.g_copy[copy].u_link.g_bank[bank].queue[index].row == row) begin
            bank_word[bank] =
                u_table.u_root.g_copy[copy].u_link.g_bank[bank].queue[index].data[ENTRY_DATA_W-1:0];
          end
        end
      end

      always_comb begin
        if (rst_n && watch[2:0] == 3'(bank)) begin
          h_lookup_queue :
          assert (count <= 6'(COPY_QUEUE) &&
                  (!bank_over[bank] || count + merge_budget <= 6'(COPY_QUEUE)));
        end
      end
    end

    always_ff @(posedge clk) begin
      read_q <= rst_n && u_table.u_root.g_copy[copy].u_link.re[0] &&
          u_table.u_root.g_copy[copy].u_link.raddr[0] == watch && link_written[watch];
      expect_q <= link_word[watch][ENTRY_DATA_W-1:0];
    end

    always_comb begin
      if (rst_n) begin
        h_lookup_hold : assert (u_table.u_root.g_copy[copy].u_link.hold == |bank_over);
        h_lookup_word :
        assert (!link_written[watch] ||
                bank_word[watch[2:0]] == link_word[watch][ENTRY_DATA_W-1:0]);
      end
      if (rst_n && read_q) begin
        h_lookup_read :
        assert (u_table.u_root.g_copy[copy].u_link.rdata[0][ENTRY_DATA_W-1:0] == expect_q);
      end
    end
  end

  // Root copy reads of the lookups, on port 1
  logic [1:0]                  lookup_read_q;
  logic [1:0]                  lookup_known_q;
  logic [1:0][COPY_WORD_W-1:0] lookup_word_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      lookup_read_q[lane] <= rst_n && u_table.u_root.root_read[lane] &&
          u_table.u_root.root_grant[lane][1];
      lookup_known_q[lane] <= root_written[root_label[lane]];
      lookup_word_q[lane] <= root_word[root_label[lane]];
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup_lane
    always_comb begin
      if (rst_n && lookup_read_q[lane] && lookup_known_q[lane]) begin
        p_copy_read :
        assert (u_table.u_root.rdata[2+lane][ENTRY_DATA_W-1:0] ==
                lookup_word_q[lane][ENTRY_DATA_W-1:0]);
      end
    end

    // Answer cache and read stage
    for (genvar way = 0; way < 2; way++) begin : g_way
      always_comb begin
        if (rst_n && watch_stored && u_table.u_root.cache[way].valid &&
            u_table.u_root.cache[way].label == watch) begin
          h_lookup_cache :
          assert (answer_sound(
              u_table.u_root.cache[way].merged,
              u_table.u_root.cache[way].parent,
              u_table.u_root.cache[way].rank,
              u_table.u_root.cache[way].poison
          ));
        end
      end
    end

    always_comb begin
      if (rst_n && live[watch] && u_track.stored_prev[watch] && u_table.u_root.stage_valid[lane] &&
          u_table.u_root.stage_label[lane] == watch) begin
        h_lookup_stage :
        assert (u_track.root_stage[lane] && u_track.root_stage_label[lane] == watch &&
                u_track.root_stage_root[lane] == snap_watch &&
                u_table.u_root.stage_merged[lane] == merged_prev[watch] &&
                (merged_prev[watch] || snap_watch == watch) &&
                (!u_table.u_root.stage_written[lane] || u_table.flat_written[watch]) &&
                (!u_table.u_root.stage_link[lane] || !merged_prev[watch] ||
                 g_lookup_copy[lane].read_q) &&
                (!u_table.u_root.stage_granted[lane] || !u_table.u_root.stage_written[lane] ||
                 (lookup_read_q[lane] && lookup_known_q[lane] &&
                  root_sound(
            watch, word_parent(lookup_word_q[lane]), word_rank(lookup_word_q[lane])
        ))) && (!u_table.u_root.stage_hit[lane] || answer_sound(
            u_table.u_root.stage_cached[lane].merged,
            u_table.u_root.stage_cached[lane].parent,
            u_table.u_root.stage_cached[lane].rank,
            u_table.u_root.stage_cached[lane].poison
        )));
      end
    end

    // Root lookups as the properties state them, for the watched label
    always_comb begin
      if (rst_n && root_asked[lane] && root_asked_label[lane] == watch && !eqt.root_wait[lane] &&
          !eqt.root_poison[lane]) begin
        p_root_watch :
        assert ((eqt.root_merged[lane] || root_asked_root[lane] == watch) &&
                (!eqt.root_merged[lane] ||
                 (eqt.root_parent[lane] == root_asked_root[lane] &&
                  eqt.root_rank[lane] == rank[eqt.root_parent[lane]] &&
                  rank[eqt.root_parent[lane]] < rank[watch])));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  usk_eqt_prop u_prop (
      .clk             (clk),
      .rst_n           (rst_n),
      .root_req        (root_req),
      .root_label      (root_label),
      .root_merged     (eqt.root_merged),
      .root_parent     (eqt.root_parent),
      .root_rank       (eqt.root_rank),
      .root_poison     (eqt.root_poison),
      .root_wait       (eqt.root_wait),
      .link_req        (link_req),
      .link_label      (link_label),
      .link_merged     (eqt.link_merged),
      .link_parent     (eqt.link_parent),
      .link_rank       (eqt.link_rank),
      .link_poison     (eqt.link_poison),
      .flat_valid      (eqt.flat_valid),
      .flat_ready      (flat_ready),
      .flat_winner     (eqt.flat_winner),
      .flat_loser      (eqt.flat_loser),
      .flat_poison     (eqt.flat_poison),
      .table_write     (u_table.root_write),
      .table_waddr     (u_table.root_waddr),
      .table_wparent   (u_table.flat_wparent),
      .table_wrank     (u_table.flat_wrank),
      .release_valid   (u_table.u_free.merged_valid),
      .release_label   (u_table.u_free.merged_label),
      .alloc_take      (got),
      .alloc_label     (fresh),
      .live            (live),
      .rank            (rank),
      .snap_root       (snap_root),
      .root_of         (root_of),
      .root_ok         (root_ok),
      .link_ok         (link_ok),
      .root_asked      (root_asked),
      .root_asked_label(root_asked_label),
      .root_asked_root (root_asked_root),
      .link_asked      (link_asked),
      .link_asked_label(link_asked_label)
  );

  // ===========================================================================
  // Reach
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      c_merge : cover (merge_valid != '0);
      c_swap : cover (u_table.swap);
      c_flatten : cover (eqt.flat_valid != '0 && flat_ready);
      c_table_write : cover (u_table.root_write != '0);
      c_root_merged : cover (root_asked != '0 && (eqt.root_merged & ~eqt.root_wait) != '0);
      c_link_merged : cover (link_asked != '0 && eqt.link_merged != '0);
      c_release : cover (u_table.u_free.merged_valid != '0);
      if (!NARROW) c_free : cover (free_valid != '0 && free.ready);
      if (!NARROW) c_free_pair : cover (u_table.u_free.returned_second != '0);
    end
  end

endmodule
