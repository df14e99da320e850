// =============================================================================
// usk_eqt_if.sv : labeler to equivalence table
// =============================================================================

// Lookups have fixed latency. Root and link lookups both answer two cycles
// after their request. Every merge written before the request cycle is
// visible in the answer, later ones are not. A root lookup must not be
// requested in the cycle after root_busy, and one answered with root_wait
// must be repeated. Completions must wait while flat_active is set.
interface usk_eqt_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  // Root lookup of a label stored in the previous row
  logic               root_req;
  logic [LABEL_W-1:0] root_label;
  logic               root_merged;
  logic [LABEL_W-1:0] root_parent;
  logic [ RANK_W-1:0] root_rank;
  logic               root_poison;
  logic               root_wait;
  logic               root_busy;

  // Link lookup of a previous-row root in the current row
  logic               link_req;
  logic [LABEL_W-1:0] link_label;
  logic               link_merged;
  logic [LABEL_W-1:0] link_parent;
  logic [ RANK_W-1:0] link_rank;
  logic               link_poison;

  // Merge of a current-row root into a lower-ranked root. Stored tells that
  // the current row's run list names the source.
  logic               merge_valid;
  logic [LABEL_W-1:0] merge_source;
  logic [LABEL_W-1:0] merge_target;
  logic [ RANK_W-1:0] merge_rank;
  logic               merge_stored;

  // Row end, flatten and the merges it hands to the feature store
  logic               row_done;
  logic               row_ready;
  logic               flat_active;
  logic               flat_valid;
  logic               flat_ready;
  logic [LABEL_W-1:0] flat_winner;
  logic [LABEL_W-1:0] flat_loser;
  logic               flat_poison;

  // Label allocation
  logic               alloc_valid;
  logic [LABEL_W-1:0] alloc_label;
  logic               alloc_take;

  // Uncorrectable table error, one pulse per event
  logic               ecc_double;

  modport lab(
      output root_req,
      output root_label,
      input root_merged,
      input root_parent,
      input root_rank,
      input root_poison,
      input root_wait,
      input root_busy,
      output link_req,
      output link_label,
      input link_merged,
      input link_parent,
      input link_rank,
      input link_poison,
      output merge_valid,
      output merge_source,
      output merge_target,
      output merge_rank,
      output merge_stored,
      output row_done,
      input row_ready,
      input flat_active,
      input flat_valid,
      output flat_ready,
      input flat_winner,
      input flat_loser,
      input flat_poison,
      input alloc_valid,
      input alloc_label,
      output alloc_take,
      input ecc_double
  );

  modport tab(
      input root_req,
      input root_label,
      output root_merged,
      output root_parent,
      output root_rank,
      output root_poison,
      output root_wait,
      output root_busy,
      input link_req,
      input link_label,
      output link_merged,
      output link_parent,
      output link_rank,
      output link_poison,
      input merge_valid,
      input merge_source,
      input merge_target,
      input merge_rank,
      input merge_stored,
      input row_done,
      output row_ready,
      output flat_active,
      output flat_valid,
      input flat_ready,
      output flat_winner,
      output flat_loser,
      output flat_poison,
      output alloc_valid,
      output alloc_label,
      input alloc_take,
      output ecc_double
  );

  modport mon(
      input root_req,
      input root_label,
      input root_merged,
      input root_parent,
      input root_rank,
      input root_poison,
      input root_wait,
      input root_busy,
      input link_req,
      input link_label,
      input link_merged,
      input link_parent,
      input link_rank,
      input link_poison,
      input merge_valid,
      input merge_source,
      input merge_target,
      input merge_rank,
      input merge_stored,
      input row_done,
      input row_ready,
      input flat_active,
      input flat_valid,
      input flat_ready,
      input flat_winner,
      input flat_loser,
      input flat_poison,
      input alloc_valid,
      input alloc_label,
      input alloc_take,
      input ecc_double
  );

endinterface
