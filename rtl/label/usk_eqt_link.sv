// =============================================================================
// usk_eqt_link.sv : link array copies for the link lookups
// =============================================================================

module usk_eqt_link
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE = 16,
    parameter int unsigned SLACK = 8
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Merges of the current row, both codewords of each entry
    input  logic [       1:0]                                      merge_valid,
    input  logic [       1:0][                        LABEL_W-1:0] merge_source,
    input  logic [       1:0][2*secded_code_w(LABEL_W+RANK_W)-1:0] merge_code,
    output logic                                                   hold,
    // Link lookups, one copy per lane
    input  logic [       1:0]                                      link_req,
    input  logic [       1:0][                        LABEL_W-1:0] link_label,
    input  logic [LABELS-1:0]                                      merged_cur,
    output logic [       1:0]                                      link_merged,
    output logic [       1:0][                        LABEL_W-1:0] link_parent,
    output logic [       1:0][                         RANK_W-1:0] link_rank,
    output logic [       1:0]                                      link_poison,
    // Reads of live entries, the injections they take and their errors
    output logic [       1:0]                                      read_live,
    input  logic [       1:0][  secded_code_w(LABEL_W+RANK_W)-1:0] inject_first,
    input  logic [       1:0][  secded_code_w(LABEL_W+RANK_W)-1:0] inject_second,
    output logic [       1:0][                                1:0] read_single,
    output logic [       1:0][                                1:0] read_double
);

  localparam int unsigned DATA_W = LABEL_W + RANK_W;
  localparam int unsigned WORD_W = 2 * secded_code_w(DATA_W);

  typedef struct packed {
    logic [LABEL_W-1:0] parent;
    logic [RANK_W-1:0]  rank;
  } entry_t;

  // ===========================================================================
  // Reads
  // ===========================================================================
  // A label that a lookup of the cycle before found unmerged, and that no
  // merge of that cycle names, is still unmerged, so it is not read. Without
  // this a row of upper runs sharing one root reads one bank every clock,
  // and that bank's writes never drain.
  logic [1:0]              stage_valid;
  logic [1:0]              stage_merged;
  logic [1:0][LABEL_W-1:0] stage_label;
  logic [1:0]              recent_valid;
  logic [1:0][LABEL_W-1:0] recent_source;
  logic [1:0]              known;
  logic [1:0]              read;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      known[lane] = 1'b0;
      for (int other = 0; other < 2; other++) begin
        if (stage_valid[other] && !stage_merged[other] &&
            (stage_label[other] == link_label[lane])) begin
          known[lane] = 1'b1;
        end
      end
      for (int other = 0; other < 2; other++) begin
        if (recent_valid[other] && (recent_source[other] == link_label[lane])) known[lane] = 1'b0;
      end
      read[lane] = link_req[lane] && !known[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_label   <= link_label;
    recent_source <= merge_source;
  end

  // ===========================================================================
  // Copies
  // ===========================================================================
  logic   [1:0]             copy_hold;
  logic   [1:0][WORD_W-1:0] copy_rdata;
  entry_t [1:0]             entry;
  logic   [1:0]             lost;
  logic   [1:0]             stage_read;

  for (genvar lane = 0; lane < 2; lane++) begin : g_copy
    // A lone reader is always granted
    /* verilator lint_off UNUSEDSIGNAL */
    logic grant;
    /* verilator lint_on UNUSEDSIGNAL */

    usk_ram_banked #(
        .WIDTH(WORD_W),
        .DEPTH(LABELS),
        .BANKS(8),
        .READS(1),
        .QUEUE(QUEUE),
        .SLACK(SLACK)
    ) u_copy (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (merge_valid),
        .waddr(merge_source),
        .wdata(merge_code),
        .hold (copy_hold[lane]),
        .re   (read[lane]),
        .raddr(link_label[lane]),
        .grant(grant),
        .rdata(copy_rdata[lane])
    );

    usk_eqt_pick #(
        .DATA_W(DATA_W)
    ) u_pick (
        .code         (copy_rdata[lane]),
        .inject_first (inject_first[lane]),
        .inject_second(inject_second[lane]),
        .data         (entry[lane]),
        .single       (read_single[lane]),
        .double       (read_double[lane]),
        .lost         (lost[lane])
    );
  end

  assign hold = |copy_hold;

  // ===========================================================================
  // Answers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= '0;
      stage_merged <= '0;
      stage_read   <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        stage_valid[lane]  <= link_req[lane];
        stage_merged[lane] <= merged_cur[link_label[lane]];
        stage_read[lane]   <= read[lane];
      end
    end
  end

  assign read_live = stage_read & stage_merged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_merged <= '0;
      link_parent <= '0;
      link_rank   <= '0;
      link_poison <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        link_merged[lane] <= read_live[lane];
        link_parent[lane] <= entry[lane].parent;
        link_rank[lane]   <= entry[lane].rank;
        link_poison[lane] <= read_live[lane] && lost[lane];
      end
    end
  end

endmodule
