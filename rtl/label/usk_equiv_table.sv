// =============================================================================
// usk_equiv_table.sv : equivalence table, merge bitmaps and free lists
// =============================================================================

module usk_equiv_table
  import usk_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
           usk_eqt_if.tab  eqt,
           usk_free_if.dst free,
    input  usk_inject_t    inject,
    output logic           ecc_corr,
    output logic           ecc_uncorr
);

  // ===========================================================================
  // Entry format
  // ===========================================================================
  // The table is kept as two arrays. The link array holds the target that a
  // current-row merge wrote, for link lookups. The root array holds the root
  // that the flatten wrote at the row end, for root lookups of the next row.
  // Each has one writer, so the flatten of one row and the merges of the next
  // never meet on a write port.
  localparam int unsigned DATA_W = LABEL_W + RANK_W;
  localparam int unsigned CODE_W = secded_code_w(DATA_W);

  typedef struct packed {
    logic [LABEL_W-1:0] parent;
    logic [RANK_W-1:0]  rank;
  } entry_t;

  // ===========================================================================
  // Merge bitmaps
  // ===========================================================================
  // They swap when a flatten starts, so the flatten and the root lookups of
  // the next row see the flattened row's bits while its merges fill the other.
  logic               flat_we;
  logic [LABEL_W-1:0] flat_waddr;
  logic [ LABELS-1:0] merged_cur;
  logic [ LABELS-1:0] merged_prev;
  logic               swap;
  logic               flat_active;
  logic [LABEL_W-1:0] flat_merged_label;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_cur  <= '0;
      merged_prev <= '0;
    end else if (swap) begin
      merged_prev <= merged_cur;
      merged_cur  <= '0;
    end else if (eqt.merge_valid) begin
      merged_cur[eqt.merge_source] <= 1'b1;
    end
  end

  // Labels whose root the flatten has written. A merged label without it had
  // its log entry dropped for an uncorrectable error, and its stale root
  // entry must not be trusted.
  logic [LABELS-1:0] flat_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flat_written <= '0;
    end else if (swap) begin
      flat_written <= '0;
    end else if (flat_we) begin
      flat_written[flat_waddr] <= 1'b1;
    end
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // An armed injection waits for the next read of a written entry, so that
  // every injection is decoded and counted. The bit choice is static while
  // armed, so the mask is registered to keep its compares off the decoders.
  logic              inject_arm_q;
  logic              pending_root;
  logic              pending_link;
  logic              pending_log;
  logic              pending_free;
  logic              log_taken;
  logic              free_taken;
  logic [      63:0] inject_bits;
  logic [CODE_W-1:0] inject_mask;
  logic              root_read_live;
  logic              link_read_live;

  always_ff @(posedge clk) begin
    for (int position = 0; position < 64; position++) begin
      inject_bits[position] <= (inject.bit_a == 10'(position)) ||
          (inject.double_bit && (inject.bit_b == 10'(position)));
    end
  end

  assign inject_mask = inject_bits[CODE_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_arm_q <= 1'b0;
      pending_root <= 1'b0;
      pending_link <= 1'b0;
      pending_log  <= 1'b0;
      pending_free <= 1'b0;
    end else begin
      inject_arm_q <= inject.arm;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_EQUIV)) pending_root <= 1'b1;
      else if (root_read_live) pending_root <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_PARENT)) pending_link <= 1'b1;
      else if (link_read_live) pending_link <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_LOG)) pending_log <= 1'b1;
      else if (log_taken) pending_log <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_FREE)) pending_free <= 1'b1;
      else if (free_taken) pending_free <= 1'b0;
    end
  end

  // ===========================================================================
  // Root array, written by the flatten
  // ===========================================================================
  logic                 flat_re;
  logic   [LABEL_W-1:0] flat_raddr;
  logic   [LABEL_W-1:0] flat_wparent;
  logic   [ RANK_W-1:0] flat_wrank;
  logic                 root_write;
  logic   [LABEL_W-1:0] root_waddr;
  entry_t               root_wentry;
  logic   [ CODE_W-1:0] root_wcode;
  logic                 flat_read_next;
  logic                 root_re;
  logic   [LABEL_W-1:0] root_raddr;
  logic   [ CODE_W-1:0] root_code;
  entry_t               root_entry;
  logic                 root_single;
  logic                 root_double;

  logic                 root_stage_valid;
  logic                 root_stage_merged;
  logic                 root_stage_early;
  logic                 root_stage_written;
  logic                 flat_stage_valid;
  logic                 flat_stage_merged;
  logic                 flat_stage_written;
  logic                 flat_forwarded;

  // Flatten writes are registered on their way to the root array, which
  // keeps the read, decode and encode of one entry out of a single cycle. The
  // flatten forwards the write that is still waiting here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_write <= 1'b0;
    end else begin
      root_write <= flat_we;
    end
  end

  always_ff @(posedge clk) begin
    root_waddr  <= flat_waddr;
    root_wentry <= '{parent: flat_wparent, rank: flat_wrank};
  end

  usk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_root_enc (
      .data(root_wentry),
      .code(root_wcode)
  );

  // The flatten has the read port. The labeler holds its root lookups in the
  // cycle before a flatten read, warned by root_busy.
  assign root_re    = flat_re || eqt.root_req;
  assign root_raddr = flat_re ? flat_raddr : eqt.root_label;

  usk_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(LABELS)
  ) u_root_array (
      .clk  (clk),
      .re   (root_re),
      .raddr(root_raddr),
      .rdata(root_code),
      .we   (root_write),
      .waddr(root_waddr),
      .wdata(root_wcode)
  );

  assign root_read_live = (root_stage_valid && root_stage_merged && !root_stage_early) ||
      (flat_stage_valid && flat_stage_merged && !flat_forwarded);

  usk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_root_dec (
      .code       (root_code),
      .inject_mask(pending_root && root_read_live ? inject_mask : '0),
      .data       (root_entry),
      .single     (root_single),
      .double     (root_double)
  );

  // A lookup of a label merged in the flattened row, made while that flatten
  // still runs, may read an entry not yet written and must be repeated
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_stage_valid   <= 1'b0;
      root_stage_merged  <= 1'b0;
      root_stage_early   <= 1'b0;
      root_stage_written <= 1'b0;
      flat_stage_valid   <= 1'b0;
      flat_stage_merged  <= 1'b0;
      flat_stage_written <= 1'b0;
    end else begin
      root_stage_valid   <= eqt.root_req && !flat_re;
      root_stage_merged  <= merged_prev[eqt.root_label];
      root_stage_early   <= flat_active;
      root_stage_written <= flat_written[eqt.root_label];
      flat_stage_valid   <= flat_re;
      flat_stage_merged  <= merged_prev[flat_raddr];
      flat_stage_written <= flat_written[flat_raddr];
    end
  end

  // Root lookup answer, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eqt.root_merged <= 1'b0;
      eqt.root_parent <= '0;
      eqt.root_rank   <= '0;
      eqt.root_poison <= 1'b0;
      eqt.root_wait   <= 1'b0;
    end else if (root_stage_valid) begin
      eqt.root_merged <= root_stage_merged;
      eqt.root_parent <= root_entry.parent;
      eqt.root_rank <= root_entry.rank;
      eqt.root_poison <= root_stage_merged && !root_stage_early &&
          (root_double || !root_stage_written);
      eqt.root_wait <= root_stage_merged && root_stage_early;
    end
  end

  assign eqt.root_busy   = flat_read_next;
  assign eqt.flat_active = flat_active;

  // ===========================================================================
  // Link array, written by the merges of the current row
  // ===========================================================================
  entry_t              link_wentry;
  logic   [CODE_W-1:0] link_wcode;
  logic   [CODE_W-1:0] link_code;
  entry_t              link_entry;
  logic                link_single;
  logic                link_double;
  logic                link_stage_valid;
  logic                link_stage_merged;

  assign link_wentry = '{parent: eqt.merge_target, rank: eqt.merge_rank};

  usk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_link_enc (
      .data(link_wentry),
      .code(link_wcode)
  );

  usk_ram_1r1w #(
      .WIDTH(CODE_W),
      .DEPTH(LABELS)
  ) u_link_array (
      .clk  (clk),
      .re   (eqt.link_req),
      .raddr(eqt.link_label),
      .rdata(link_code),
      .we   (eqt.merge_valid),
      .waddr(eqt.merge_source),
      .wdata(link_wcode)
  );

  assign link_read_live = link_stage_valid && link_stage_merged;

  usk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_link_dec (
      .code       (link_code),
      .inject_mask(pending_link && link_read_live ? inject_mask : '0),
      .data       (link_entry),
      .single     (link_single),
      .double     (link_double)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_stage_valid  <= 1'b0;
      link_stage_merged <= 1'b0;
    end else begin
      link_stage_valid  <= eqt.link_req;
      link_stage_merged <= merged_cur[eqt.link_label];
    end
  end

  // Link lookup answer, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eqt.link_merged <= 1'b0;
      eqt.link_parent <= '0;
      eqt.link_rank   <= '0;
      eqt.link_poison <= 1'b0;
    end else begin
      eqt.link_merged <= link_stage_merged;
      eqt.link_parent <= link_entry.parent;
      eqt.link_rank   <= link_entry.rank;
      eqt.link_poison <= link_read_live && link_double;
    end
  end

  // ===========================================================================
  // Error pulses
  // ===========================================================================
  logic corr_event;
  logic uncorr_event;
  logic log_corr;
  logic log_uncorr;
  logic list_corr;
  logic list_uncorr;

  assign corr_event = (root_read_live && root_single) || (link_read_live && link_single) ||
      log_corr || list_corr;
  assign uncorr_event = (root_read_live && root_double) || (link_read_live && link_double) ||
      log_uncorr || list_uncorr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr       <= 1'b0;
      ecc_uncorr     <= 1'b0;
      eqt.ecc_double <= 1'b0;
    end else begin
      ecc_corr       <= corr_event;
      ecc_uncorr     <= uncorr_event;
      eqt.ecc_double <= uncorr_event;
    end
  end

  // ===========================================================================
  // Flatten and release sequencer
  // ===========================================================================
  logic               release_valid;
  logic [LABEL_W-1:0] release_label;

  usk_eqt_flatten u_flatten (
      .clk           (clk),
      .rst_n         (rst_n),
      .append_valid  (eqt.merge_valid),
      .append_source (eqt.merge_source),
      .append_target (eqt.merge_target),
      .append_rank   (eqt.merge_rank),
      .append_stored (eqt.merge_stored),
      .row_done      (eqt.row_done),
      .row_ready     (eqt.row_ready),
      .swap          (swap),
      .active        (flat_active),
      .merged_label  (flat_merged_label),
      .merged_bit    (merged_prev[flat_merged_label]),
      .read_next     (flat_read_next),
      .table_re      (flat_re),
      .table_raddr   (flat_raddr),
      .table_parent  (root_entry.parent),
      .table_rank    (root_entry.rank),
      .table_poison  (flat_stage_merged && (root_double || !flat_stage_written)),
      .table_forward (flat_forwarded),
      .table_we      (flat_we),
      .table_waddr   (flat_waddr),
      .table_wparent (flat_wparent),
      .table_wrank   (flat_wrank),
      .flat_valid    (eqt.flat_valid),
      .flat_ready    (eqt.flat_ready),
      .flat_winner   (eqt.flat_winner),
      .flat_loser    (eqt.flat_loser),
      .flat_poison   (eqt.flat_poison),
      .release_valid (release_valid),
      .release_label (release_label),
      .inject_pending(pending_log),
      .inject_bits   (inject_bits),
      .inject_taken  (log_taken),
      .log_corr      (log_corr),
      .log_uncorr    (log_uncorr)
  );

  // ===========================================================================
  // Free lists
  // ===========================================================================
  usk_eqt_free u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .merged_valid  (release_valid),
      .merged_label  (release_label),
      .done_valid    (free.valid),
      .done_ready    (free.ready),
      .done_label    (free.label),
      .alloc_valid   (eqt.alloc_valid),
      .alloc_label   (eqt.alloc_label),
      .alloc_take    (eqt.alloc_take),
      .inject_pending(pending_free),
      .inject_bits   (inject_bits),
      .inject_taken  (free_taken),
      .list_corr     (list_corr),
      .list_uncorr   (list_uncorr)
  );

endmodule
