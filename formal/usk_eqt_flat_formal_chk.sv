// =============================================================================
// usk_eqt_flat_formal_chk.sv : flatten pipeline, twin of the table proof
// =============================================================================

module usk_eqt_flat_formal_chk
  import usk_pkg::*;
  import usk_label_pkg::*;
#(
    parameter int unsigned GROUP_W     = (LABEL_W > 6) ? 4 : 2,
    parameter int unsigned GROUP       = 2 ** GROUP_W,
    parameter int unsigned WORD_ADDR_W = $clog2(MAX_WIDTH / 2),
    parameter int unsigned LOG_CNT_W   = $clog2(MAX_WIDTH) + 1,
    parameter int unsigned WORD_CNT_W  = WORD_ADDR_W + 1,
    parameter int unsigned WORD_BITS   = 4 + WORD_ADDR_W + 2 * $bits(usk_eqt_log_t),
    parameter int unsigned ROOT_BITS   = 2 + 2 * LABEL_W + RANK_W,
    parameter int unsigned OUT_BITS    = 2 + 4 * LABEL_W
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    // Reference state of the link twin
    input logic         [     LABELS-1:0]                               live,
    input logic         [     LABELS-1:0][   RANK_W-1:0]                rank,
    input logic         [     LABELS-1:0][  LABEL_W-1:0]                snap_root,
    input logic         [     LABELS-1:0][  LABEL_W-1:0]                root_of,
    // Merges, merged bits and written bits
    input logic         [            1:0]                               merge_valid,
    input logic         [            1:0][  LABEL_W-1:0]                merge_source,
    input logic         [            1:0][  LABEL_W-1:0]                merge_target,
    input logic         [     LABELS-1:0]                               merged_prev,
    input logic         [     LABELS-1:0]                               flat_written,
    // Flatten sequencer and log reads
    input logic                                                         busy,
    input logic         [  LOG_CNT_W-1:0]                               flat_count,
    input logic         [ WORD_CNT_W-1:0]                               flat_left,
    input logic                                                         stage1_valid,
    input logic                                                         stage1_high,
    input logic         [WORD_ADDR_W-1:0]                               stage1_word,
    input logic         [            1:0]                               stage1_live,
    input logic         [            1:0]                               flat_lost,
    input usk_eqt_log_t [            1:0]                               flat_entry,
    // Flatten pipeline
    input logic         [            2:0]                               queue_count,
    input logic         [            3:0][WORD_BITS-1:0]                queue,
    input logic                                                         head_ready,
    input logic         [            1:0][    GROUP-1:0]                merged_held,
    input logic         [            1:0][    GROUP-1:0]                written_held,
    input logic                                                         stage2_valid,
    input usk_eqt_log_t [            1:0]                               stage2_entry,
    input logic         [            1:0]                               stage2_live,
    input logic         [            1:0]                               stage2_lost,
    input logic         [            1:0]                               stage2_merged,
    input logic         [            1:0]                               stage2_inner,
    input logic         [            1:0]                               stage2_read,
    input logic         [            1:0][  LABEL_W-1:0]                table_parent,
    input logic         [            1:0][   RANK_W-1:0]                table_rank,
    input logic         [            1:0]                               table_lost,
    input logic                                                         stage3_valid,
    input usk_eqt_log_t [            1:0]                               stage3_entry,
    input logic         [            1:0]                               stage3_live,
    input logic         [            1:0]                               stage3_lost,
    input logic         [            1:0]                               stage3_merged,
    input logic         [            1:0]                               stage3_inner,
    input logic         [            1:0]                               stage3_read,
    input logic         [            1:0]                               stage3_table_lost,
    input logic         [            1:0][  LABEL_W-1:0]                stage3_parent,
    input logic         [            1:0][   RANK_W-1:0]                stage3_rank,
    input logic         [            2:0][          1:0][ROOT_BITS-1:0] forward,
    input logic         [            1:0]                               write_valid,
    input logic         [            7:0][ OUT_BITS-1:0]                out_data,
    input logic         [            2:0]                               out_head,
    input logic         [            2:0]                               out_tail,
    input logic         [            3:0]                               out_count
);

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // ===========================================================================
  // Pipeline views
  // ===========================================================================
  typedef struct packed {
    logic [1:0]             live;
    logic [1:0]             lost;
    logic [WORD_ADDR_W-1:0] index;
    usk_eqt_log_t [1:0]     entry;
  } word_t;

  typedef struct packed {
    logic               valid;
    logic               dropped;
    logic [LABEL_W-1:0] source;
    logic [LABEL_W-1:0] root;
    logic [RANK_W-1:0]  rank;
  } resolved_t;

  typedef struct packed {
    logic [1:0]              valid;
    logic [1:0][LABEL_W-1:0] winner;
    logic [1:0][LABEL_W-1:0] loser;
  } flat_out_t;

  word_t     [3:0]      queue_word;
  resolved_t [2:0][1:0] forward_root;
  flat_out_t [7:0]      out_pair;

  assign queue_word   = queue;
  assign forward_root = forward;
  assign out_pair     = out_data;

  logic [LABELS-1:0] merged_prev_q;
  logic [LABELS-1:0] flat_written_q;

  always_ff @(posedge clk) begin
    merged_prev_q  <= merged_prev;
    flat_written_q <= flat_written;
  end

  // An entry of the flattened row and a root it resolved
  function automatic logic entry_sound(input usk_eqt_log_t entry);
    return merged_prev[entry.source] && snap_root[entry.source] == snap_root[entry.target] &&
        (merged_prev[entry.target] || snap_root[entry.target] == entry.target) &&
        entry.rank == rank[entry.target];
  endfunction

  function automatic logic root_sound(input logic [LABEL_W-1:0] label,
                                      input logic [LABEL_W-1:0] root,
                                      input logic [RANK_W-1:0] root_rank);
    return merged_prev[label] && root == snap_root[label] && root_rank == rank[root];
  endfunction

  function automatic logic flat_live(input logic [LABEL_W-1:0] label);
    return !merged_prev[label] ||
        (live[label] && live[snap_root[label]] && rank[snap_root[label]] < rank[label]);
  endfunction

  function automatic logic tree_sound(input logic [LABEL_W-1:0] label);
    logic [LABEL_W-1:0] root;
    root = root_of[label];
    return !live[label] || (live[root] && root_of[root] == root &&
                            (root == label || rank[root] < rank[label]));
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // The proof states these for every slot in every cycle, and the forest
  // and root array facts for every label. Here the forest facts are checked
  // at the labels that each merge and each log word names, and the root
  // array through every flatten read.
  h_flat_idle :
  assert property (busy || (queue_count == '0 && !stage1_valid && !stage2_valid &&
                            !stage3_valid && write_valid == '0 && out_count == '0))
  else $error("usk_eqt_flat: flatten pipeline busy outside a flatten");

  h_flat_fill :
  assert property (queue_count + 3'(stage1_valid) <= 3'd4 &&
                   5'(out_count) + 5'(queue_count) + 5'(stage1_valid) + 5'(stage2_valid) +
                   5'(stage3_valid) <= 5'd8 && out_tail == 3'(out_head + out_count))
  else $error("usk_eqt_flat: flatten pipeline over its room");

  h_flat_head :
  assert property (!head_ready || (queue_count != '0 && merged_prev_q == merged_prev))
  else $error("usk_eqt_flat: head ready without a word");

  h_word_issue :
  assert property (!busy || flat_left <= WORD_CNT_W'((flat_count + LOG_CNT_W'(1)) >> 1))
  else $error("usk_eqt_flat: flatten reads past its log");

  h_word_stage :
  assert property (!stage1_valid ||
                   (busy && WORD_CNT_W'(stage1_word) == flat_left &&
                    (stage1_high ? LOG_CNT_W'({stage1_word, 1'b1}) < flat_count :
                                   LOG_CNT_W'({stage1_word, 1'b0}) < flat_count)))
  else $error("usk_eqt_flat: log read outside the flattened row");

  for (genvar lane = 0; lane < 2; lane++) begin : g_merge
    h_forest_tree :
    assert property (merge_valid[lane] |-> tree_sound(
        merge_source[lane]
    ) && tree_sound(
        merge_target[lane]
    ))
    else $error("usk_eqt_flat: merged label with an unsound root");
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic         [GROUP_W-1:0] head_low;
    usk_eqt_log_t               head_entry;
    usk_eqt_log_t               word_entry;

    assign head_entry = queue_word[0].entry[half];
    assign head_low   = head_entry.target[GROUP_W-1:0];
    assign word_entry = flat_entry[half];

    p_flat_word :
    assert property (busy && stage1_live[half] && !flat_lost[half] |-> entry_sound(word_entry))
    else $error("usk_eqt_flat: flatten read a log entry outside the flattened forest");

    p_flat_live :
    assert property (busy && stage1_live[half] && !flat_lost[half] |-> flat_live(
        word_entry.source
    ) && flat_live(
        word_entry.target
    ))
    else $error("usk_eqt_flat: label of the flattened row freed during its flatten");

    h_forest_snap :
    assert property (busy && stage1_live[half] && !flat_lost[half] && merged_prev[word_entry.source]
                     |-> snap_root[snap_root[word_entry.source]] == snap_root[word_entry.source] &&
                     root_of[snap_root[word_entry.source]] == root_of[word_entry.source])
    else $error("usk_eqt_flat: root as of the swap left the source's tree");

    h_flat_write :
    assert property (write_valid[half] == (forward_root[0][half].valid &&
                                           !forward_root[0][half].dropped))
    else $error("usk_eqt_flat: root array write without its forwarded root");

    for (genvar age = 0; age < 2; age++) begin : g_stale
      h_flat_stale :
      assert property (!busy |-> !forward_root[age][half].valid || forward_root[age][half].dropped)
      else $error("usk_eqt_flat: forwarded root outlives its flatten");
    end

    for (genvar index = 0; index < 4; index++) begin : g_queue
      h_flat_queue :
      assert property (3'(index) < queue_count && queue_word[index].live[half] &&
                       !queue_word[index].lost[half] |->
                       entry_sound(
          queue_word[index].entry[half]
      ))
      else $error("usk_eqt_flat: queued log entry outside the flattened forest");
    end

    h_flat_bits :
    assert property (head_ready |->
                     merged_held[half][head_low] == merged_prev_q[head_entry.target] &&
                     written_held[half][head_low] == flat_written_q[head_entry.target])
    else $error("usk_eqt_flat: merged or written bit of the head out of date");

    h_flat_stage2 :
    assert property (stage2_valid && stage2_live[half] && !stage2_lost[half] |->
                     busy && entry_sound(
        stage2_entry[half]
    ) && stage2_merged[half] == merged_prev[stage2_entry[half].target] &&
        (!stage2_inner[half] ||
         (half == 0 && stage2_live[1] && stage2_entry[half].target == stage2_entry[1].source)) &&
        (!stage2_read[half] || table_lost[half] || root_sound(
        stage2_entry[half].target, table_parent[half], table_rank[half]
    )))
    else $error("usk_eqt_flat: read stage out of step with the flattened forest");

    h_flat_stage3 :
    assert property (stage3_valid && stage3_live[half] && !stage3_lost[half] |->
                     busy && entry_sound(
        stage3_entry[half]
    ) && stage3_merged[half] == merged_prev[stage3_entry[half].target] &&
        (!stage3_inner[half] ||
         (half == 0 && stage3_live[1] && stage3_entry[half].target == stage3_entry[1].source)) &&
        (!stage3_read[half] || stage3_table_lost[half] || root_sound(
        stage3_entry[half].target, stage3_parent[half], stage3_rank[half]
    )))
    else $error("usk_eqt_flat: resolve stage out of step with the flattened forest");

    for (genvar age = 0; age < 3; age++) begin : g_forward
      h_flat_forward :
      assert property (busy && forward_root[age][half].valid && !forward_root[age][half].dropped |->
                       root_sound(
          forward_root[age][half].source, forward_root[age][half].root, forward_root[age][half].rank
      ))
      else $error("usk_eqt_flat: forwarded root is not the root as of the swap");
    end

    for (genvar index = 0; index < 8; index++) begin : g_out
      logic [2:0] slot;

      assign slot = 3'(out_head + 3'(index));

      h_flat_out :
      assert property (4'(index) < out_count && out_pair[slot].valid[half] |->
                       busy && merged_prev[out_pair[slot].loser[half]] &&
                       out_pair[slot].winner[half] == snap_root[out_pair[slot].loser[half]])
      else $error("usk_eqt_flat: queued flatten pair is not a label and its root");
    end
  end

endmodule
