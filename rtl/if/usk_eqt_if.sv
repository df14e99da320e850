// =============================================================================
// usk_eqt_if.sv : labeler to equivalence table
// =============================================================================

// Two lanes of each kind. Root and link lookups answer two cycles after their
// request. Every merge written before the request cycle is visible in the
// answer, later ones are not. A root lookup answered with root_wait must be
// repeated. Merge lane 0 is the older of a pair. Once merge_hold rises,
// merges may still be presented in its first two cycles, and no later ones
// until it falls. Allocation offers the first labels of the table's
// buffer. The labeler registers the number it took, and the table removes
// them one cycle later. While flat_active is set, completions wait until
// the table has given row_ready for the row it flattens.
interface usk_eqt_if (
    input logic clk,
    input logic rst_n
);
  import usk_pkg::*;

  localparam int unsigned EQT_LANES = 2;
  localparam int unsigned OFFER = 4;
  localparam int unsigned OFFER_CNT_W = 5;

  // Root lookup of a label stored in the previous row
  logic        [  EQT_LANES-1:0]                  root_req;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] root_label;
  logic        [  EQT_LANES-1:0]                  root_merged;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] root_parent;
  logic        [  EQT_LANES-1:0][     RANK_W-1:0] root_rank;
  logic        [  EQT_LANES-1:0]                  root_poison;
  logic        [  EQT_LANES-1:0]                  root_wait;

  // Link lookup of a previous-row root in the current row
  logic        [  EQT_LANES-1:0]                  link_req;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] link_label;
  logic        [  EQT_LANES-1:0]                  link_merged;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] link_parent;
  logic        [  EQT_LANES-1:0][     RANK_W-1:0] link_rank;
  logic        [  EQT_LANES-1:0]                  link_poison;

  // Merges of current-row roots into lower-ranked roots. Stored tells that
  // the current row's run list names the source, and it comes one cycle
  // after its merge.
  logic        [  EQT_LANES-1:0]                  merge_valid;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] merge_source;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] merge_target;
  logic        [  EQT_LANES-1:0][     RANK_W-1:0] merge_rank;
  logic        [  EQT_LANES-1:0]                  merge_stored;
  logic                                           merge_hold;

  // Row end, flatten and the merges it hands to the feature store. A
  // flatten presents its merges only from the cycle after the row_ready that
  // follows its row_done.
  logic                                           row_done;
  logic                                           row_ready;
  logic                                           flat_active;
  logic        [  EQT_LANES-1:0]                  flat_valid;
  logic                                           flat_ready;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] flat_winner;
  logic        [  EQT_LANES-1:0][    LABEL_W-1:0] flat_loser;
  logic        [  EQT_LANES-1:0]                  flat_poison;

  // Label allocation
  logic        [OFFER_CNT_W-1:0]                  alloc_count;
  logic        [      OFFER-1:0][    LABEL_W-1:0] alloc_label;
  logic                                           alloc_dry;
  logic        [            1:0]                  alloc_take;

  // Uncorrectable errors of the clock, counted by memory number
  logic        [       MEMS-1:0][ECC_EVENT_W-1:0] ecc_double;

  // The labeler's rightmost-run table takes its injections from the table's
  // register copy, and its error pulses are counted with the table's
  usk_inject_t                                    inject;
  logic                                           mark_corr;
  logic                                           mark_uncorr;

  modport lab(
      output root_req,
      output root_label,
      input root_merged,
      input root_parent,
      input root_rank,
      input root_poison,
      input root_wait,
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
      input merge_hold,
      output row_done,
      input row_ready,
      input flat_active,
      input flat_valid,
      output flat_ready,
      input flat_winner,
      input flat_loser,
      input flat_poison,
      input alloc_count,
      input alloc_label,
      input alloc_dry,
      output alloc_take,
      input ecc_double,
      input inject,
      output mark_corr,
      output mark_uncorr
  );

  modport tab(
      input root_req,
      input root_label,
      output root_merged,
      output root_parent,
      output root_rank,
      output root_poison,
      output root_wait,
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
      output merge_hold,
      input row_done,
      output row_ready,
      output flat_active,
      output flat_valid,
      input flat_ready,
      output flat_winner,
      output flat_loser,
      output flat_poison,
      output alloc_count,
      output alloc_label,
      output alloc_dry,
      input alloc_take,
      output ecc_double,
      output inject,
      input mark_corr,
      input mark_uncorr
  );

  modport mon(
      input root_req,
      input root_label,
      input root_merged,
      input root_parent,
      input root_rank,
      input root_poison,
      input root_wait,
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
      input merge_hold,
      input row_done,
      input row_ready,
      input flat_active,
      input flat_valid,
      input flat_ready,
      input flat_winner,
      input flat_loser,
      input flat_poison,
      input alloc_count,
      input alloc_label,
      input alloc_dry,
      input alloc_take,
      input ecc_double,
      input inject,
      input mark_corr,
      input mark_uncorr
  );

endinterface
