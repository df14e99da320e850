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
  // current-row merge wrote, for link lookups and for the first-level
  // lookups of the next row. The root array holds the root that the flatten
  // wrote. Each has one writer, so the flatten of one row and the merges of
  // the next never meet on a write. Every entry is kept in two codewords.
  localparam int unsigned PORTS = 2;
  localparam int unsigned DATA_W = LABEL_W + RANK_W;
  localparam int unsigned CODE_W = secded_code_w(DATA_W);
  localparam int unsigned WORD_W = 2 * CODE_W;
  localparam int unsigned READS = 8;
  localparam int unsigned GROUP_W = (LABEL_W > 6) ? 4 : 2;
  localparam int unsigned GROUP = 2 ** GROUP_W;
  localparam int unsigned QUEUE = 16;
  localparam int unsigned SLACK = 8;

  typedef struct packed {
    logic [LABEL_W-1:0] parent;
    logic [RANK_W-1:0]  rank;
  } entry_t;

  // ===========================================================================
  // Merge bitmaps
  // ===========================================================================
  // They swap when a flatten starts, so the flatten and the root lookups of
  // the next row see the flattened row's bits while its merges fill the other.
  logic [LABELS-1:0] merged_cur;
  logic [LABELS-1:0] merged_prev;
  logic              swap;
  logic              flat_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merged_cur  <= '0;
      merged_prev <= '0;
    end else if (swap) begin
      merged_prev <= merged_cur;
      merged_cur  <= '0;
    end else begin
      for (int lane = 0; lane < PORTS; lane++) begin
        if (eqt.merge_valid[lane]) merged_cur[eqt.merge_source[lane]] <= 1'b1;
      end
    end
  end

  // Labels whose root the flatten has written. A merged label without it
  // either waits for the flatten or, once the flatten is over, had its log
  // entry dropped for an uncorrectable error and must not be trusted.
  logic [LABELS-1:0]              flat_written;
  logic [ PORTS-1:0]              root_write;
  logic [ PORTS-1:0][LABEL_W-1:0] root_waddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flat_written <= '0;
    end else if (swap) begin
      flat_written <= '0;
    end else begin
      for (int lane = 0; lane < PORTS; lane++) begin
        if (root_write[lane]) flat_written[root_waddr[lane]] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // An armed injection waits for the next read of a live entry, so that
  // every injection is decoded and counted. The bit choice is static while
  // armed, so the mask is registered to keep its compares off the decoders.
  logic              inject_arm_q;
  logic              pending_first;
  logic              pending_second;
  logic              pending_log;
  logic              pending_free;
  logic              log_taken;
  logic              free_taken;
  logic [      63:0] inject_bits;
  logic [CODE_W-1:0] inject_mask;
  logic [ READS-1:0] read_live;
  logic [ READS-1:0] read_inject;

  always_ff @(posedge clk) begin
    for (int position = 0; position < 64; position++) begin
      inject_bits[position] <= (inject.bit_a == 10'(position)) ||
          (inject.double_bit && (inject.bit_b == 10'(position)));
    end
  end

  assign inject_mask = inject_bits[CODE_W-1:0];
  assign eqt.inject  = inject;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_arm_q   <= 1'b0;
      pending_first  <= 1'b0;
      pending_second <= 1'b0;
      pending_log    <= 1'b0;
      pending_free   <= 1'b0;
    end else begin
      inject_arm_q <= inject.arm;

      // A rewrite of INJECT drops ARM for a cycle, which cancels the old choice
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_EQUIV)) pending_first <= 1'b1;
      else if (|read_live || !inject.arm) pending_first <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_PARENT)) pending_second <= 1'b1;
      else if (|read_live || !inject.arm) pending_second <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_LOG)) pending_log <= 1'b1;
      else if (log_taken || !inject.arm) pending_log <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_FREE)) pending_free <= 1'b1;
      else if (free_taken || !inject.arm) pending_free <= 1'b0;
    end
  end

  // The lowest live read of the cycle takes a pending injection
  logic [READS-1:0][CODE_W-1:0] inject_first;
  logic [READS-1:0][CODE_W-1:0] inject_second;

  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int read = 0; read < READS; read++) begin
      read_inject[read]   = read_live[read] && !taken;
      taken               = taken || read_live[read];
      inject_first[read]  = (read_inject[read] && pending_first) ? inject_mask : '0;
      inject_second[read] = (read_inject[read] && pending_second) ? inject_mask : '0;
    end
  end

  // ===========================================================================
  // Merges, to every link copy
  // ===========================================================================
  entry_t [PORTS-1:0]             merge_entry;
  logic   [PORTS-1:0][CODE_W-1:0] merge_code;
  logic   [PORTS-1:0][WORD_W-1:0] merge_word;

  for (genvar lane = 0; lane < PORTS; lane++) begin : g_merge_enc
    assign merge_entry[lane] = '{parent: eqt.merge_target[lane], rank: eqt.merge_rank[lane]};

    usk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(merge_entry[lane]),
        .code(merge_code[lane])
    );

    assign merge_word[lane] = {2{merge_code[lane]}};
  end

  // ===========================================================================
  // Link lookups
  // ===========================================================================
  logic            link_hold;
  logic [1:0][1:0] link_single;
  logic [1:0][1:0] link_double;

  usk_eqt_link #(
      .QUEUE(QUEUE),
      .SLACK(SLACK)
  ) u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_valid  (eqt.merge_valid),
      .merge_source (eqt.merge_source),
      .merge_code   (merge_word),
      .hold         (link_hold),
      .link_req     (eqt.link_req),
      .link_label   (eqt.link_label),
      .merged_cur   (merged_cur),
      .link_merged  (eqt.link_merged),
      .link_parent  (eqt.link_parent),
      .link_rank    (eqt.link_rank),
      .link_poison  (eqt.link_poison),
      .read_live    (read_live[1:0]),
      .inject_first (inject_first[1:0]),
      .inject_second(inject_second[1:0]),
      .read_single  (link_single),
      .read_double  (link_double)
  );

  // ===========================================================================
  // Root array and root lookups
  // ===========================================================================
  // Flatten writes are registered in the flatten, and encoded here on their
  // way to the root array
  logic   [PORTS-1:0]              flat_re;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_raddr;
  logic   [PORTS-1:0]              flat_we;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_waddr;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_wparent;
  logic   [PORTS-1:0][ RANK_W-1:0] flat_wrank;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_parent;
  logic   [PORTS-1:0][ RANK_W-1:0] flat_rank;
  logic   [PORTS-1:0]              flat_lost;
  entry_t [PORTS-1:0]              root_wentry;
  logic   [PORTS-1:0][ CODE_W-1:0] root_wcode;
  logic   [PORTS-1:0][ WORD_W-1:0] root_wword;
  logic                            lookup_hold;
  logic                            root_hold;
  logic   [      5:0][        1:0] root_single;
  logic   [      5:0][        1:0] root_double;

  assign root_write = flat_we;
  assign root_waddr = flat_waddr;

  for (genvar lane = 0; lane < PORTS; lane++) begin : g_root_enc
    assign root_wentry[lane] = '{parent: flat_wparent[lane], rank: flat_wrank[lane]};

    usk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(root_wentry[lane]),
        .code(root_wcode[lane])
    );

    assign root_wword[lane] = {2{root_wcode[lane]}};
  end

  usk_eqt_root #(
      .QUEUE  (QUEUE),
      .SLACK  (SLACK),
      .GROUP_W(GROUP_W)
  ) u_root (
      .clk          (clk),
      .rst_n        (rst_n),
      .merge_valid  (eqt.merge_valid),
      .merge_source (eqt.merge_source),
      .merge_code   (merge_word),
      .link_hold    (lookup_hold),
      .root_we      (root_write),
      .root_waddr   (root_waddr),
      .root_wcode   (root_wword),
      .root_hold    (root_hold),
      .flat_re      (flat_re),
      .flat_raddr   (flat_raddr),
      .flat_parent  (flat_parent),
      .flat_rank    (flat_rank),
      .flat_lost    (flat_lost),
      .root_req     (eqt.root_req),
      .root_label   (eqt.root_label),
      .merged_prev  (merged_prev),
      .flat_written (flat_written),
      .busy         (flat_active),
      .swap         (swap),
      .root_merged  (eqt.root_merged),
      .root_parent  (eqt.root_parent),
      .root_rank    (eqt.root_rank),
      .root_poison  (eqt.root_poison),
      .root_wait    (eqt.root_wait),
      .read_live    (read_live[7:2]),
      .inject_first (inject_first[7:2]),
      .inject_second(inject_second[7:2]),
      .read_single  (root_single),
      .read_double  (root_double)
  );

  assign eqt.flat_active = flat_active;

  // Merges keep coming for three cycles after a copy holds: one here and two
  // in the labeler, which the copies' slack covers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eqt.merge_hold <= 1'b0;
    end else begin
      eqt.merge_hold <= link_hold || lookup_hold;
    end
  end

  // ===========================================================================
  // Error pulses
  // ===========================================================================
  logic [      READS-1:0][            1:0] read_single;
  logic [      READS-1:0][            1:0] read_double;
  logic                                    corr_event;
  logic [       MEMS-1:0][ECC_EVENT_W-1:0] double_event;
  logic                                    log_corr;
  logic [ECC_EVENT_W-1:0]                  log_uncorr;
  logic                                    list_corr;
  logic [ECC_EVENT_W-1:0]                  list_uncorr;

  assign read_single = {root_single, link_single};
  assign read_double = {root_double, link_double};

  // Each decoder's flags are registered before they are counted, because
  // the decoders sit beside their banks all over the block and the sum
  // gathers them in one place. Errors reach the error queue a cycle later.
  logic [      READS-1:0]      flag_single;
  logic [      READS-1:0][1:0] flag_double;
  logic                        flag_log_corr;
  logic [ECC_EVENT_W-1:0]      flag_log_uncorr;
  logic                        flag_list_corr;
  logic [ECC_EVENT_W-1:0]      flag_list_uncorr;
  logic                        flag_mark_corr;
  logic                        flag_mark_uncorr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_single      <= '0;
      flag_double      <= '0;
      flag_log_corr    <= 1'b0;
      flag_log_uncorr  <= '0;
      flag_list_corr   <= 1'b0;
      flag_list_uncorr <= '0;
      flag_mark_corr   <= 1'b0;
      flag_mark_uncorr <= 1'b0;
    end else begin
      for (int read = 0; read < READS; read++) begin
        flag_single[read] <= read_live[read] && |read_single[read];
        flag_double[read] <= read_live[read] ? read_double[read] : 2'b00;
      end
      flag_log_corr    <= log_corr;
      flag_log_uncorr  <= log_uncorr;
      flag_list_corr   <= list_corr;
      flag_list_uncorr <= list_uncorr;
      flag_mark_corr   <= eqt.mark_corr;
      flag_mark_uncorr <= eqt.mark_uncorr;
    end
  end

  always_comb begin
    corr_event   = flag_log_corr || flag_list_corr || flag_mark_corr || |flag_single;
    double_event = '0;
    for (int read = 0; read < READS; read++) begin
      double_event[MEM_EQUIV]  = double_event[MEM_EQUIV] + ECC_EVENT_W'(flag_double[read][0]);
      double_event[MEM_PARENT] = double_event[MEM_PARENT] + ECC_EVENT_W'(flag_double[read][1]);
    end
    double_event[MEM_LOG]  = flag_log_uncorr;
    double_event[MEM_FREE] = flag_list_uncorr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corr       <= 1'b0;
      ecc_uncorr     <= 1'b0;
      eqt.ecc_double <= '0;
    end else begin
      ecc_corr       <= corr_event;
      ecc_uncorr     <= (double_event != '0) || flag_mark_uncorr;
      eqt.ecc_double <= double_event;
    end
  end

  // ===========================================================================
  // Flatten and release sequencer
  // ===========================================================================
  logic [PORTS-1:0]              release_valid;
  logic [PORTS-1:0][LABEL_W-1:0] release_label;
  logic                          release_room;
  logic [PORTS-1:0]              append_valid;
  logic [PORTS-1:0][LABEL_W-1:0] append_source;
  logic [PORTS-1:0][LABEL_W-1:0] append_target;
  logic [PORTS-1:0][ RANK_W-1:0] append_rank;
  logic [PORTS-1:0][LABEL_W-1:0] flat_group;
  logic [PORTS-1:0][  GROUP-1:0] flat_merged_group;
  logic [PORTS-1:0][  GROUP-1:0] flat_written_group;

  always_comb begin
    for (int lane = 0; lane < PORTS; lane++) begin
      flat_merged_group[lane] = merged_prev[{
        flat_group[lane][LABEL_W-1:GROUP_W], GROUP_W'(0)
      }+:GROUP];
      flat_written_group[lane] = flat_written[{
        flat_group[lane][LABEL_W-1:GROUP_W], GROUP_W'(0)
      }+:GROUP];
    end
  end

  // A merge's stored flag comes a cycle after the merge, so the merge log
  // takes the merges a cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      append_valid <= '0;
    end else begin
      append_valid <= eqt.merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    append_source <= eqt.merge_source;
    append_target <= eqt.merge_target;
    append_rank   <= eqt.merge_rank;
  end

  usk_eqt_flatten #(
      .GROUP_W(GROUP_W)
  ) u_flatten (
      .clk           (clk),
      .rst_n         (rst_n),
      .append_valid  (append_valid),
      .append_source (append_source),
      .append_target (append_target),
      .append_rank   (append_rank),
      .append_stored (eqt.merge_stored),
      .row_done      (eqt.row_done),
      .row_ready     (eqt.row_ready),
      .swap          (swap),
      .active        (flat_active),
      .group_label   (flat_group),
      .merged_group  (flat_merged_group),
      .written_group (flat_written_group),
      .table_hold    (root_hold),
      .table_re      (flat_re),
      .table_raddr   (flat_raddr),
      .table_parent  (flat_parent),
      .table_rank    (flat_rank),
      .table_lost    (flat_lost),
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
      .release_room  (release_room),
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
      .merged_room   (release_room),
      .done_valid    (free.valid),
      .done_ready    (free.ready),
      .done_label    (free.label),
      .alloc_count   (eqt.alloc_count),
      .alloc_label   (eqt.alloc_label),
      .alloc_dry     (eqt.alloc_dry),
      .alloc_take    (eqt.alloc_take),
      .inject_pending(pending_free),
      .inject_bits   (inject_bits),
      .inject_taken  (free_taken),
      .list_corr     (list_corr),
      .list_uncorr   (list_uncorr)
  );

endmodule
