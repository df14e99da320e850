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
  // that the flatten wrote, for root lookups of the next row. Each takes two
  // writes and two reads per clock, and each has one writer, so the flatten
  // of one row and the merges of the next never meet on a write port.
  localparam int unsigned PORTS = 2;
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
  logic [ PORTS-1:0] root_read_live;
  logic [ PORTS-1:0] link_read_live;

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
      else if (|root_read_live) pending_root <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_PARENT)) pending_link <= 1'b1;
      else if (|link_read_live) pending_link <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_LOG)) pending_log <= 1'b1;
      else if (log_taken) pending_log <= 1'b0;
      if (inject.arm && !inject_arm_q && (inject.mem == MEM_FREE)) pending_free <= 1'b1;
      else if (free_taken) pending_free <= 1'b0;
    end
  end

  // ===========================================================================
  // Root array, written by the flatten
  // ===========================================================================
  logic   [PORTS-1:0]              flat_re;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_raddr;
  logic   [PORTS-1:0]              flat_we;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_waddr;
  logic   [PORTS-1:0][LABEL_W-1:0] flat_wparent;
  logic   [PORTS-1:0][ RANK_W-1:0] flat_wrank;
  logic   [PORTS-1:0][ CODE_W-1:0] root_wcode;
  logic   [PORTS-1:0]              root_re;
  logic   [PORTS-1:0][LABEL_W-1:0] root_raddr;
  logic   [PORTS-1:0][ CODE_W-1:0] root_code;
  entry_t [PORTS-1:0]              root_entry;
  logic   [PORTS-1:0]              root_single;
  logic   [PORTS-1:0]              root_double;
  entry_t [PORTS-1:0]              root_wentry;

  logic   [PORTS-1:0]              root_stage_valid;
  logic   [PORTS-1:0]              root_stage_merged;
  logic   [PORTS-1:0]              root_stage_written;
  logic   [PORTS-1:0]              root_stage_busy;
  logic   [PORTS-1:0]              root_stage_collide;
  logic   [PORTS-1:0]              flat_stage_valid;
  logic   [PORTS-1:0]              flat_stage_written;
  logic   [PORTS-1:0]              root_inject;

  // Flatten writes are registered on their way to the root array, which
  // keeps the read, decode and encode of one entry out of a single cycle. The
  // flatten forwards the writes that are still waiting here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_write <= '0;
    end else begin
      root_write <= flat_we;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < PORTS; lane++) begin
      root_waddr[lane]  <= flat_waddr[lane];
      root_wentry[lane] <= '{parent: flat_wparent[lane], rank: flat_wrank[lane]};
    end
  end

  for (genvar lane = 0; lane < PORTS; lane++) begin : g_root_enc
    usk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_root_enc (
        .data(root_wentry[lane]),
        .code(root_wcode[lane])
    );
  end

  // The flatten has priority on each read port. A lookup that meets a
  // flatten read on its port is answered with root_wait and repeated.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      root_re[port]    = flat_re[port] || eqt.root_req[port];
      root_raddr[port] = flat_re[port] ? flat_raddr[port] : eqt.root_label[port];
    end
  end

  usk_label_lvt #(
      .WIDTH(CODE_W),
      .DEPTH(LABELS),
      .READS(PORTS)
  ) u_root_array (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (root_write),
      .waddr(root_waddr),
      .wdata(root_wcode),
      .re   (root_re),
      .raddr(root_raddr),
      .rdata(root_code)
  );

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      root_read_live[port] = (root_stage_valid[port] && root_stage_merged[port] &&
                              root_stage_written[port] && !root_stage_collide[port]) ||
          flat_stage_valid[port];
    end
    root_inject[0] = pending_root && root_read_live[0];
    root_inject[1] = pending_root && root_read_live[1] && !root_read_live[0];
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_root_dec
    usk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_root_dec (
        .code       (root_code[port]),
        .inject_mask(root_inject[port] ? inject_mask : '0),
        .data       (root_entry[port]),
        .single     (root_single[port]),
        .double     (root_double[port])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_stage_valid   <= '0;
      root_stage_merged  <= '0;
      root_stage_written <= '0;
      root_stage_busy    <= '0;
      root_stage_collide <= '0;
      flat_stage_valid   <= '0;
      flat_stage_written <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        root_stage_valid[port]   <= eqt.root_req[port];
        root_stage_merged[port]  <= merged_prev[eqt.root_label[port]];
        root_stage_written[port] <= flat_written[eqt.root_label[port]];
        root_stage_busy[port]    <= flat_active;
        root_stage_collide[port] <= flat_re[port];
        flat_stage_valid[port]   <= flat_re[port];
        flat_stage_written[port] <= flat_written[flat_raddr[port]];
      end
    end
  end

  // Root lookup answers, registered. A label merged in the flattened row
  // waits until the flatten has written its root.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eqt.root_merged <= '0;
      eqt.root_parent <= '0;
      eqt.root_rank   <= '0;
      eqt.root_poison <= '0;
      eqt.root_wait   <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (root_stage_valid[port]) begin
          logic waits;
          waits = root_stage_merged[port] && (root_stage_collide[port] ||
                                              (!root_stage_written[port] && root_stage_busy[port]));
          eqt.root_merged[port] <= root_stage_merged[port];
          eqt.root_parent[port] <= root_entry[port].parent;
          eqt.root_rank[port] <= root_entry[port].rank;
          eqt.root_wait[port] <= waits;
          eqt.root_poison[port] <= root_stage_merged[port] && !waits &&
              (root_double[port] || !root_stage_written[port]);
        end
      end
    end
  end

  assign eqt.flat_active = flat_active;

  // ===========================================================================
  // Link array, written by the merges of the current row
  // ===========================================================================
  entry_t [PORTS-1:0]             link_wentry;
  logic   [PORTS-1:0][CODE_W-1:0] link_wcode;
  logic   [PORTS-1:0][CODE_W-1:0] link_code;
  entry_t [PORTS-1:0]             link_entry;
  logic   [PORTS-1:0]             link_single;
  logic   [PORTS-1:0]             link_double;
  logic   [PORTS-1:0]             link_stage_valid;
  logic   [PORTS-1:0]             link_stage_merged;
  logic   [PORTS-1:0]             link_inject;

  for (genvar lane = 0; lane < PORTS; lane++) begin : g_link_enc
    assign link_wentry[lane] = '{parent: eqt.merge_target[lane], rank: eqt.merge_rank[lane]};

    usk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_link_enc (
        .data(link_wentry[lane]),
        .code(link_wcode[lane])
    );
  end

  usk_label_lvt #(
      .WIDTH(CODE_W),
      .DEPTH(LABELS),
      .READS(PORTS)
  ) u_link_array (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (eqt.merge_valid),
      .waddr(eqt.merge_source),
      .wdata(link_wcode),
      .re   (eqt.link_req),
      .raddr(eqt.link_label),
      .rdata(link_code)
  );

  always_comb begin
    link_read_live = link_stage_valid & link_stage_merged;
    link_inject[0] = pending_link && link_read_live[0];
    link_inject[1] = pending_link && link_read_live[1] && !link_read_live[0];
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_link_dec
    usk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_link_dec (
        .code       (link_code[port]),
        .inject_mask(link_inject[port] ? inject_mask : '0),
        .data       (link_entry[port]),
        .single     (link_single[port]),
        .double     (link_double[port])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_stage_valid  <= '0;
      link_stage_merged <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        link_stage_valid[port]  <= eqt.link_req[port];
        link_stage_merged[port] <= merged_cur[eqt.link_label[port]];
      end
    end
  end

  // Link lookup answers, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eqt.link_merged <= '0;
      eqt.link_parent <= '0;
      eqt.link_rank   <= '0;
      eqt.link_poison <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        eqt.link_merged[port] <= link_read_live[port];
        eqt.link_parent[port] <= link_entry[port].parent;
        eqt.link_rank[port]   <= link_entry[port].rank;
        eqt.link_poison[port] <= link_read_live[port] && link_double[port];
      end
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

  assign corr_event = |(root_read_live & root_single) || |(link_read_live & link_single) ||
      log_corr || list_corr;
  assign uncorr_event = |(root_read_live & root_double) || |(link_read_live & link_double) ||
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
  logic [PORTS-1:0]              release_valid;
  logic [PORTS-1:0][LABEL_W-1:0] release_label;
  logic                          release_room;
  logic [PORTS-1:0][LABEL_W-1:0] flat_merged_label;
  logic [PORTS-1:0]              flat_merged_bit;
  logic [PORTS-1:0]              flat_table_poison;

  always_comb begin
    for (int lane = 0; lane < PORTS; lane++) begin
      flat_merged_bit[lane]   = merged_prev[flat_merged_label[lane]];
      flat_table_poison[lane] = root_double[lane] || !flat_stage_written[lane];
    end
  end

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
      .merged_bit    (flat_merged_bit),
      .table_re      (flat_re),
      .table_raddr   (flat_raddr),
      .table_parent  ({root_entry[1].parent, root_entry[0].parent}),
      .table_rank    ({root_entry[1].rank, root_entry[0].rank}),
      .table_poison  (flat_table_poison),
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
