// =============================================================================
// usk_eqt_replay.sv : flatten pipeline, two log entries per clock
// =============================================================================

module usk_eqt_replay
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Log word read in the previous cycle, decoded, newer entry in half 1
    input  logic                                                stage1_valid,
    input  logic         [                    1:0]              stage1_live,
    input  logic         [$clog2(MAX_WIDTH/2)-1:0]              stage1_word,
    input  usk_eqt_log_t [                    1:0]              flat_entry,
    input  logic         [                    1:0]              flat_double,
    // Merged bits of the targets, in the row being flattened
    output logic         [                    1:0][LABEL_W-1:0] merged_label,
    input  logic         [                    1:0]              merged_bit,
    // Root array reads, answered one cycle later, and writes
    output logic         [                    1:0]              table_re,
    output logic         [                    1:0][LABEL_W-1:0] table_raddr,
    input  logic         [                    1:0][LABEL_W-1:0] table_parent,
    input  logic         [                    1:0][ RANK_W-1:0] table_rank,
    input  logic         [                    1:0]              table_poison,
    output logic         [                    1:0]              table_we,
    output logic         [                    1:0][LABEL_W-1:0] table_waddr,
    output logic         [                    1:0][LABEL_W-1:0] table_wparent,
    output logic         [                    1:0][ RANK_W-1:0] table_wrank,
    // Merges handed to the feature store, a pair at a time
    output logic         [                    1:0]              flat_valid,
    input  logic                                                flat_ready,
    output logic         [                    1:0][LABEL_W-1:0] flat_winner,
    output logic         [                    1:0][LABEL_W-1:0] flat_loser,
    output logic         [                    1:0]              flat_poison,
    // Occupancy and dropped entries for the sequencer
    output logic                                                lookup_valid,
    output logic                                                stage2_valid,
    output logic         [                    3:0]              out_count,
    output logic         [                    1:0]              drop_now,
    output logic         [  $clog2(MAX_WIDTH)-1:0]              stage2_index_high,
    output logic         [  $clog2(MAX_WIDTH)-1:0]              stage2_index_low
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned WORD_ADDR_W = $clog2(MAX_WIDTH / 2);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = 3;
  localparam int unsigned OUT_CNT_W = 4;

  typedef struct packed {
    logic [LABEL_W-1:0] source;
    logic [LABEL_W-1:0] root;
    logic [RANK_W-1:0]  rank;
  } written_t;

  typedef struct packed {
    logic [1:0]              valid;
    logic [1:0][LABEL_W-1:0] winner;
    logic [1:0][LABEL_W-1:0] loser;
  } flat_out_t;

  // ===========================================================================
  // Replay
  // ===========================================================================
  // Words are replayed newest first, high entry before low, so a target
  // merged later in the row already holds its root. A target that is the
  // source of the high entry takes that entry's root in the same clock. The
  // table registers each root write for a cycle before the root array, so
  // the writes of the last two pairs are forwarded, and the root array is
  // read only for a target merged further back.
  usk_eqt_log_t [            1:0]              lookup_entry;
  logic         [            1:0]              lookup_live;
  logic         [            1:0]              lookup_drop;
  logic         [WORD_ADDR_W-1:0]              lookup_word;
  // The stored flag of a flattened entry is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  usk_eqt_log_t [            1:0]              stage2_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [            1:0]              stage2_live;
  logic         [            1:0]              stage2_drop;
  logic         [            1:0]              stage2_merged;
  logic         [            1:0]              stage2_read;
  logic         [            1:0]              stage2_inner;
  logic         [WORD_ADDR_W-1:0]              stage2_word;
  written_t     [            1:0]              last;
  logic         [            1:0]              last_valid;
  written_t     [            1:0]              older;
  logic         [            1:0]              older_valid;
  logic         [            1:0]              inner;
  logic         [            1:0][LABEL_W-1:0] root;
  logic         [            1:0][ RANK_W-1:0] root_rank;

  assign stage2_index_high = {stage2_word, 1'b1};
  assign stage2_index_low  = {stage2_word, 1'b0};

  function automatic logic pending_write(input logic [LABEL_W-1:0] label, input logic [1:0] valid_a,
                                         input written_t [1:0] set_a, input logic [1:0] valid_b,
                                         input written_t [1:0] set_b);
    logic hit;
    hit = 1'b0;
    for (int half = 0; half < 2; half++) begin
      if (valid_a[half] && (set_a[half].source == label)) hit = 1'b1;
      if (valid_b[half] && (set_b[half].source == label)) hit = 1'b1;
    end
    return hit;
  endfunction

  // Pairs written from stage 2 in this cycle and the last one
  written_t [1:0] now_written;
  logic     [1:0] now_valid;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      merged_label[half] = lookup_entry[half].target;
      now_written[half]  = '{stage2_entry[half].source, root[half], root_rank[half]};
      now_valid[half]    = stage2_valid && stage2_live[half] && !drop_now[half];
    end
    // The low entry's target can be the high entry's source
    inner[1] = 1'b0;
    inner[0] = lookup_live[0] && lookup_live[1] && !lookup_drop[1] &&
        (lookup_entry[0].target == lookup_entry[1].source);
    for (int half = 0; half < 2; half++) begin
      table_raddr[half] = lookup_entry[half].target;
      table_re[half] = lookup_valid && lookup_live[half] && !lookup_drop[half] &&
          merged_bit[half] && !inner[half] &&
          !pending_write(lookup_entry[half].target, now_valid, now_written, last_valid, last);
    end
  end

  always_comb begin
    for (int half = 1; half >= 0; half--) begin
      logic               hit_last;
      logic               hit_older;
      logic [LABEL_W-1:0] last_root;
      logic [ RANK_W-1:0] last_rank;
      logic [LABEL_W-1:0] older_root;
      logic [ RANK_W-1:0] older_rank;
      hit_last   = 1'b0;
      hit_older  = 1'b0;
      last_root  = '0;
      last_rank  = '0;
      older_root = '0;
      older_rank = '0;
      for (int other = 0; other < 2; other++) begin
        if (last_valid[other] && (last[other].source == stage2_entry[half].target)) begin
          hit_last  = 1'b1;
          last_root = last[other].root;
          last_rank = last[other].rank;
        end
        if (older_valid[other] && (older[other].source == stage2_entry[half].target)) begin
          hit_older  = 1'b1;
          older_root = older[other].root;
          older_rank = older[other].rank;
        end
      end
      root[half]      = stage2_entry[half].target;
      root_rank[half] = stage2_entry[half].rank;
      if (stage2_merged[half]) begin
        if (stage2_inner[half]) begin
          root[half]      = root[1];
          root_rank[half] = root_rank[1];
        end else if (hit_last) begin
          root[half]      = last_root;
          root_rank[half] = last_rank;
        end else if (hit_older) begin
          root[half]      = older_root;
          root_rank[half] = older_rank;
        end else begin
          root[half]      = table_parent[half];
          root_rank[half] = table_rank[half];
        end
      end
    end
  end

  // An uncorrectable root read drops the entry like an uncorrectable log
  // read, and so does a target whose high-entry source was dropped
  always_comb begin
    drop_now[1] = stage2_valid && stage2_live[1] &&
        (stage2_drop[1] || (stage2_read[1] && table_poison[1]));
    drop_now[0] = stage2_valid && stage2_live[0] &&
        (stage2_drop[0] || (stage2_read[0] && table_poison[0]) ||
         (stage2_inner[0] && drop_now[1]));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
      stage2_valid <= 1'b0;
      last_valid   <= '0;
      older_valid  <= '0;
    end else begin
      lookup_valid <= stage1_valid;
      stage2_valid <= lookup_valid;
      last_valid   <= now_valid;
      older_valid  <= last_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      lookup_entry <= flat_entry;
      lookup_live  <= stage1_live;
      lookup_drop  <= flat_double;
      lookup_word  <= stage1_word;
    end
    if (lookup_valid) begin
      stage2_entry  <= lookup_entry;
      stage2_live   <= lookup_live;
      stage2_drop   <= lookup_drop;
      stage2_merged <= merged_bit;
      stage2_read   <= table_re;
      stage2_inner  <= inner;
      stage2_word   <= lookup_word;
    end
    last  <= now_written;
    older <= last;
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      table_we[half]      = now_valid[half];
      table_waddr[half]   = stage2_entry[half].source;
      table_wparent[half] = root[half];
      table_wrank[half]   = root_rank[half];
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  flat_out_t [OUT_DEPTH-1:0] out_data;
  logic      [OUT_PTR_W-1:0] out_head;
  logic      [OUT_PTR_W-1:0] out_tail;
  logic                      out_push;
  logic                      out_pop;

  assign out_push = |now_valid;
  assign out_pop  = (out_count != '0) && flat_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_head  <= '0;
      out_tail  <= '0;
      out_count <= '0;
    end else begin
      if (out_push) out_tail <= out_tail + OUT_PTR_W'(1);
      if (out_pop) out_head <= out_head + OUT_PTR_W'(1);
      out_count <= out_count + OUT_CNT_W'(out_push) - OUT_CNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_data[out_tail] <= '{
          valid: now_valid,
          winner: {root[1], root[0]},
          loser: {stage2_entry[1].source, stage2_entry[0].source}
      };
    end
  end

  assign flat_valid  = (out_count != '0) ? out_data[out_head].valid : 2'b00;
  assign flat_winner = out_data[out_head].winner;
  assign flat_loser  = out_data[out_head].loser;
  assign flat_poison = '0;

endmodule
