// =============================================================================
// usk_eqt_root.sv : root array and first-level root lookups
// =============================================================================

module usk_eqt_root
  import usk_pkg::*;
#(
    parameter int unsigned QUEUE   = 16,
    parameter int unsigned SLACK   = 8,
    parameter int unsigned GROUP_W = 4
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Merges of the current row, both codewords of each entry
    input  logic [       1:0]                                      merge_valid,
    input  logic [       1:0][                        LABEL_W-1:0] merge_source,
    input  logic [       1:0][2*secded_code_w(LABEL_W+RANK_W)-1:0] merge_code,
    output logic                                                   link_hold,
    // Roots written by the flatten
    input  logic [       1:0]                                      root_we,
    input  logic [       1:0][                        LABEL_W-1:0] root_waddr,
    input  logic [       1:0][2*secded_code_w(LABEL_W+RANK_W)-1:0] root_wcode,
    output logic                                                   root_hold,
    // Flatten reads, one per half, answered one cycle later
    input  logic [       1:0]                                      flat_re,
    input  logic [       1:0][                        LABEL_W-1:0] flat_raddr,
    output logic [       1:0][                        LABEL_W-1:0] flat_parent,
    output logic [       1:0][                         RANK_W-1:0] flat_rank,
    output logic [       1:0]                                      flat_lost,
    // Root lookups of labels stored in the previous row
    input  logic [       1:0]                                      root_req,
    input  logic [       1:0][                        LABEL_W-1:0] root_label,
    input  logic [LABELS-1:0]                                      merged_prev,
    input  logic [LABELS-1:0]                                      flat_written,
    input  logic                                                   busy,
    input  logic                                                   swap,
    output logic [       1:0]                                      root_merged,
    output logic [       1:0][                        LABEL_W-1:0] root_parent,
    output logic [       1:0][                         RANK_W-1:0] root_rank,
    output logic [       1:0]                                      root_poison,
    output logic [       1:0]                                      root_wait,
    // Reads of live entries: lookup links, lookup roots, flatten roots
    output logic [       5:0]                                      read_live,
    input  logic [       5:0][  secded_code_w(LABEL_W+RANK_W)-1:0] inject_first,
    input  logic [       5:0][  secded_code_w(LABEL_W+RANK_W)-1:0] inject_second,
    output logic [       5:0][                                1:0] read_single,
    output logic [       5:0][                                1:0] read_double
);

  localparam int unsigned DATA_W = LABEL_W + RANK_W;
  localparam int unsigned WORD_W = 2 * secded_code_w(DATA_W);
  localparam int unsigned READ_LINK = 0;
  localparam int unsigned READ_ROOT = 2;
  localparam int unsigned READ_FLAT = 4;
  localparam int unsigned GROUP = 2 ** GROUP_W;

  typedef struct packed {
    logic [LABEL_W-1:0] parent;
    logic [RANK_W-1:0]  rank;
  } entry_t;

  logic   [5:0][WORD_W-1:0] rdata;
  entry_t [5:0]             entry;
  logic   [5:0]             lost;

  // ===========================================================================
  // Answer cache
  // ===========================================================================
  // The last answer of each lane is kept until the merged bits swap, because
  // a lookup that did not wait gives the same answer for the rest of the
  // row. A repeated label is answered from here without a read. Without
  // this a row of upper runs sharing one label reads one bank of each copy
  // every clock, and that bank's writes never drain.
  typedef struct packed {
    logic               valid;
    logic [LABEL_W-1:0] label;
    logic               merged;
    logic [LABEL_W-1:0] parent;
    logic [RANK_W-1:0]  rank;
    logic               poison;
  } cached_t;

  cached_t [1:0] cache;
  logic    [1:0] hit;
  cached_t [1:0] hit_entry;
  logic    [1:0] link_read;
  logic    [1:0] root_read;
  logic    [1:0] link_copy_hold;
  logic    [1:0] root_copy_hold;

  // Lookups stop reading a copy that holds, so its queues drain at once, and
  // the lookups that need that copy wait
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      hit[lane]       = 1'b0;
      hit_entry[lane] = cache[0];
      for (int way = 0; way < 2; way++) begin
        if (cache[way].valid && (cache[way].label == root_label[lane])) begin
          hit[lane]       = 1'b1;
          hit_entry[lane] = cache[way];
        end
      end
      link_read[lane] = root_req[lane] && !hit[lane] && !link_copy_hold[lane];
      root_read[lane] = root_req[lane] && !hit[lane] && !root_copy_hold[lane];
    end
  end

  // ===========================================================================
  // Copies
  // ===========================================================================
  // Each lookup lane has its own link copy. Each root copy serves one
  // flatten half on its first port and one lookup lane on its second, and a
  // lookup that meets a flatten read of the same bank is refused and waits.
  logic [1:0][1:0] root_grant;

  for (genvar lane = 0; lane < 2; lane++) begin : g_copy
    /* verilator lint_off UNUSEDSIGNAL */
    logic link_grant;
    /* verilator lint_on UNUSEDSIGNAL */

    usk_ram_banked #(
        .WIDTH(WORD_W),
        .DEPTH(LABELS),
        .BANKS(8),
        .READS(1),
        .QUEUE(QUEUE),
        .SLACK(SLACK)
    ) u_link (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (merge_valid),
        .waddr(merge_source),
        .wdata(merge_code),
        .hold (link_copy_hold[lane]),
        .re   (link_read[lane]),
        .raddr(root_label[lane]),
        .grant(link_grant),
        .rdata(rdata[READ_LINK+lane])
    );

    usk_ram_banked #(
        .WIDTH(WORD_W),
        .DEPTH(LABELS),
        .BANKS(4),
        .READS(2),
        .QUEUE(QUEUE),
        .SLACK(SLACK)
    ) u_root (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (root_we),
        .waddr(root_waddr),
        .wdata(root_wcode),
        .hold (root_copy_hold[lane]),
        .re   ({root_read[lane], flat_re[lane]}),
        .raddr({root_label[lane], flat_raddr[lane]}),
        .grant(root_grant[lane]),
        .rdata({rdata[READ_ROOT+lane], rdata[READ_FLAT+lane]})
    );
  end

  assign link_hold = |link_copy_hold;
  assign root_hold = |root_copy_hold;

  for (genvar read = 0; read < 6; read++) begin : g_pick
    usk_eqt_pick #(
        .DATA_W(DATA_W)
    ) u_pick (
        .code         (rdata[read]),
        .inject_first (inject_first[read]),
        .inject_second(inject_second[read]),
        .data         (entry[read]),
        .single       (read_single[read]),
        .double       (read_double[read]),
        .lost         (lost[read])
    );
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================
  // The merged and written bits of a lookup are picked in two steps, a group
  // by the label's high bits in the request cycle and the bit in the next,
  // which keeps the wide picks short after the request
  logic    [1:0][  GROUP-1:0] merged_group;
  logic    [1:0][  GROUP-1:0] written_group;
  logic    [1:0]              stage_valid;
  logic    [1:0]              stage_hit;
  logic    [1:0]              stage_merged;
  logic    [1:0]              stage_written;
  logic    [1:0]              stage_link;
  logic    [1:0]              stage_granted;
  logic    [1:0]              stage_flat;
  logic                       stage_busy;
  logic    [1:0][LABEL_W-1:0] stage_label;
  cached_t [1:0]              stage_cached;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      stage_hit     <= '0;
      stage_link    <= '0;
      stage_granted <= '0;
      stage_flat    <= '0;
      stage_busy    <= 1'b0;
    end else begin
      stage_busy <= busy;
      for (int lane = 0; lane < 2; lane++) begin
        stage_valid[lane]   <= root_req[lane];
        stage_hit[lane]     <= hit[lane];
        stage_link[lane]    <= link_read[lane];
        stage_granted[lane] <= root_grant[lane][1];
        stage_flat[lane]    <= flat_re[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_label  <= root_label;
    stage_cached <= hit_entry;
    for (int lane = 0; lane < 2; lane++) begin
      merged_group[lane] <= merged_prev[{root_label[lane][LABEL_W-1:GROUP_W], GROUP_W'(0)}+:GROUP];
      written_group[lane] <= flat_written[{
        root_label[lane][LABEL_W-1:GROUP_W], GROUP_W'(0)
      }+:GROUP];
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      stage_merged[lane]  = merged_group[lane][stage_label[lane][GROUP_W-1:0]];
      stage_written[lane] = written_group[lane][stage_label[lane][GROUP_W-1:0]];
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      read_live[READ_LINK+lane] = stage_valid[lane] && stage_link[lane] && stage_merged[lane];
      read_live[READ_ROOT+lane] = stage_valid[lane] && stage_merged[lane] &&
          stage_written[lane] && stage_granted[lane];
      read_live[READ_FLAT+lane] = stage_flat[lane];
      flat_parent[lane] = entry[READ_FLAT+lane].parent;
      flat_rank[lane] = entry[READ_FLAT+lane].rank;
      flat_lost[lane] = lost[READ_FLAT+lane];
    end
  end

  // ===========================================================================
  // Lookup answers
  // ===========================================================================
  // The link entry of a label merged in the previous row still holds that
  // merge's target and the target's rank, because the label is not merged
  // again before it is freed. That target is the root unless it was merged
  // later in the same row. Its merged bit is read with the raw parent bits
  // of the first codeword, to keep the decoder off this path, so the fast
  // answer is taken only when that codeword decodes clean. Every other
  // merged label takes the root that the flatten wrote, or waits for it.
  logic [1:0][LABEL_W-1:0] raw_parent;
  logic [1:0]              fast;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      raw_parent[lane] = rdata[READ_LINK+lane][DATA_W-1-:LABEL_W];
      fast[lane] = stage_link[lane] && !read_single[READ_LINK+lane][0] &&
          !read_double[READ_LINK+lane][0] && !merged_prev[raw_parent[lane]];
    end
  end

  // A label without a root in the root array after the flatten lost its log
  // entry, unless the link copy was not read
  cached_t [1:0] answer;
  logic    [1:0] waits;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic slow;
      slow = stage_merged[lane] && !fast[lane];
      waits[lane] = stage_valid[lane] && !stage_hit[lane] && slow &&
          (stage_written[lane] ? !stage_granted[lane] : (stage_busy || !stage_link[lane]));
      answer[lane] = '{
          valid: stage_valid[lane] && !waits[lane],
          label: stage_label[lane],
          merged: stage_merged[lane],
          parent: fast[lane] ? entry[READ_LINK+lane].parent : entry[READ_ROOT+lane].parent,
          rank: fast[lane] ? entry[READ_LINK+lane].rank : entry[READ_ROOT+lane].rank,
          poison: slow && (!stage_written[lane] || lost[READ_ROOT+lane])
      };
      if (stage_hit[lane]) answer[lane] = stage_cached[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_merged    <= '0;
      root_parent    <= '0;
      root_rank      <= '0;
      root_poison    <= '0;
      root_wait      <= '0;
      cache[0].valid <= 1'b0;
      cache[1].valid <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (stage_valid[lane]) begin
          root_merged[lane] <= answer[lane].merged;
          root_parent[lane] <= answer[lane].parent;
          root_rank[lane]   <= answer[lane].rank;
          root_poison[lane] <= answer[lane].merged && answer[lane].poison;
          root_wait[lane]   <= waits[lane];
        end
        if (swap) cache[lane].valid <= 1'b0;
        else if (stage_valid[lane] && !stage_hit[lane] && !waits[lane]) cache[lane] <= answer[lane];
      end
    end
  end

endmodule
