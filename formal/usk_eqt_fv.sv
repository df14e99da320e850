// =============================================================================
// usk_eqt_fv.sv : proof harness for the equivalence table alone
// =============================================================================

module usk_eqt_fv
  import usk_pkg::*;
#(
    parameter bit NARROW = 1'b0
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            row_go,
    input logic                            row_end,
    input logic [        1:0]              take_count,
    input logic [        1:0][ RANK_W-1:0] take_rank,
    input logic [        1:0]              merge_valid,
    input logic [        1:0][LABEL_W-1:0] merge_source,
    input logic [        1:0][LABEL_W-1:0] merge_target,
    input logic [        1:0]              merge_stored,
    input logic [        1:0]              root_req,
    input logic [        1:0][LABEL_W-1:0] root_label,
    input logic [        1:0]              link_req,
    input logic [        1:0][LABEL_W-1:0] link_label,
    input logic                            flat_ready,
    input logic                            free_valid,
    input logic [LABEL_W-1:0]              free_label
);

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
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
      .free_valid      (free_valid && free.ready),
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
        assume (live[merge_source[lane]] && live[merge_target[lane]]);
        assume (root_of[merge_source[lane]] == merge_source[lane]);
        assume (root_of[merge_target[lane]] == merge_target[lane]);
        assume (rank[merge_target[lane]] < rank[merge_source[lane]]);
      end
      if (root_req[lane]) assume (in_row && root_ok[root_label[lane]]);
      if (link_req[lane]) assume (in_row && link_ok[link_label[lane]]);
    end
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
      assume (!merge_valid[1] && !root_req[1] && !link_req[1] && !free_valid);
      assume (take_count <= 2'd1);
    end
  end

  // The completion frees a root once no lookup can name it and no merged
  // label points to it
  logic free_unused;

  always_comb begin
    free_unused = 1'b1;
    for (int l = 0; l < LABELS; l++) begin
      if (live[l] && LABEL_W'(l) != free_label && root_of[l] == free_label) free_unused = 1'b0;
    end
    if (free_valid) begin
      assume (free_label != NO_LABEL && live[free_label]);
      assume (root_of[free_label] == free_label && free_unused);
      assume (!root_ok[free_label] && !link_ok[free_label]);
    end
  end

  // Valid stays up until taken
  logic free_held;

  always_ff @(posedge clk) begin
    free_held <= rst_n && free_valid && !free.ready;
  end

  always_comb begin
    if (rst_n && free_held) assume (free_valid);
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
      c_release : cover (u_table.u_free.merged_valid != '0);
      if (!NARROW) c_free : cover (free_valid && free.ready);
    end
  end

endmodule
