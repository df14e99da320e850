// =============================================================================
// usk_eqt_prop.sv : equivalence table rank, root and release properties
// =============================================================================

module usk_eqt_prop
  import usk_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // Lookups and their answers
    input logic [       1:0]              root_req,
    input logic [       1:0][LABEL_W-1:0] root_label,
    input logic [       1:0]              root_merged,
    input logic [       1:0][LABEL_W-1:0] root_parent,
    input logic [       1:0][ RANK_W-1:0] root_rank,
    input logic [       1:0]              root_poison,
    input logic [       1:0]              root_wait,
    input logic [       1:0]              link_req,
    input logic [       1:0][LABEL_W-1:0] link_label,
    input logic [       1:0]              link_merged,
    input logic [       1:0][LABEL_W-1:0] link_parent,
    input logic [       1:0][ RANK_W-1:0] link_rank,
    input logic [       1:0]              link_poison,
    // Flattened merges, root array writes and releases
    input logic [       1:0]              flat_valid,
    input logic                           flat_ready,
    input logic [       1:0][LABEL_W-1:0] flat_winner,
    input logic [       1:0][LABEL_W-1:0] flat_loser,
    input logic [       1:0]              flat_poison,
    input logic [       1:0]              table_write,
    input logic [       1:0][LABEL_W-1:0] table_waddr,
    input logic [       1:0][LABEL_W-1:0] table_wparent,
    input logic [       1:0][ RANK_W-1:0] table_wrank,
    input logic [       1:0]              release_valid,
    input logic [       1:0][LABEL_W-1:0] release_label,
    // Allocation as the labeler takes it
    input logic [       1:0]              alloc_take,
    input logic [       1:0][LABEL_W-1:0] alloc_label,
    // Reference state
    input logic [LABELS-1:0]              live,
    input logic [LABELS-1:0][ RANK_W-1:0] rank,
    input logic [LABELS-1:0][LABEL_W-1:0] snap_root,
    input logic [LABELS-1:0][LABEL_W-1:0] root_of,
    input logic [LABELS-1:0]              root_ok,
    input logic [LABELS-1:0]              link_ok,
    input logic [       1:0]              root_asked,
    input logic [       1:0][LABEL_W-1:0] root_asked_label,
    input logic [       1:0][LABEL_W-1:0] root_asked_root,
    input logic [       1:0]              link_asked,
    input logic [       1:0][LABEL_W-1:0] link_asked_label
);

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Lookups and table entries point to lower-ranked labels. After the flatten
  // a lookup or a root array entry gives the root as of the swap, in one
  // step. A label leaves the table only when no lookup can name it, and is
  // handed out only when free.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic root_answer;
    logic link_answer;
    logic flat_take;

    assign root_answer = root_asked[lane] && !root_wait[lane] && !root_poison[lane];
    assign link_answer = link_asked[lane] && link_merged[lane] && !link_poison[lane];
    assign flat_take   = flat_valid[lane] && flat_ready && !flat_poison[lane];

    always_comb begin
      if (rst_n) begin
        p_root_step :
        assert (!root_answer || !root_merged[lane] || root_parent[lane] == root_asked_root[lane]);
        p_root_unmerged :
        assert (!root_answer || root_merged[lane] ||
                root_asked_root[lane] == root_asked_label[lane]);
        p_root_rank :
        assert (!root_answer || !root_merged[lane] ||
                (root_rank[lane] == rank[root_parent[lane]] &&
                 rank[root_parent[lane]] < rank[root_asked_label[lane]]));
        p_link_rank :
        assert (!link_answer || (link_rank[lane] == rank[link_parent[lane]] &&
                                 rank[link_parent[lane]] < rank[link_asked_label[lane]]));
        p_flat_rank :
        assert (!flat_take || (live[flat_winner[lane]] && live[flat_loser[lane]] &&
                               rank[flat_winner[lane]] < rank[flat_loser[lane]]));
        p_table_step :
        assert (!table_write[lane] || (table_wparent[lane] == snap_root[table_waddr[lane]] &&
                                       table_wrank[lane] == rank[table_wparent[lane]] &&
                                       rank[table_wparent[lane]] < rank[table_waddr[lane]]));
        p_release_unused :
        assert (!release_valid[lane] ||
                (live[release_label[lane]] && root_of[release_label[lane]] != release_label[lane] &&
                 !root_ok[release_label[lane]] && !link_ok[release_label[lane]]));
        p_alloc_free :
        assert (!alloc_take[lane] || (alloc_label[lane] != NO_LABEL && !live[alloc_label[lane]]));
      end
    end
  end

  always_comb begin
    if (rst_n && release_valid == 2'b11) begin
      p_release_pair : assert (release_label[0] != release_label[1]);
    end
    if (rst_n && alloc_take == 2'b11) begin
      p_alloc_pair : assert (alloc_label[0] != alloc_label[1]);
    end
  end

endmodule
