// =============================================================================
// usk_eqt_replay.sv : flatten pipeline, two log entries per clock
// =============================================================================

module usk_eqt_replay
  import usk_pkg::*;
  import usk_label_pkg::*;
#(
    parameter int unsigned GROUP_W = 4,
    parameter int unsigned GROUP   = 2 ** GROUP_W
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // Decoded log words, newer entry in half 1. An entry is lost when both
    // of its codewords failed.
    input  logic                                                word_valid,
    input  logic         [                    1:0]              word_live,
    input  logic         [                    1:0]              word_lost,
    input  logic         [$clog2(MAX_WIDTH/2)-1:0]              word_index,
    input  usk_eqt_log_t [                    1:0]              word_entry,
    // Room for a log word read in this cycle
    output logic                                                word_room,
    // Merged and written bits around the next head's targets, picked by
    // their high bits
    output logic         [                    1:0][LABEL_W-1:0] group_label,
    input  logic         [                    1:0][  GROUP-1:0] merged_group,
    input  logic         [                    1:0][  GROUP-1:0] written_group,
    // Root array: reads answered one cycle later, registered writes
    input  logic                                                hold,
    output logic         [                    1:0]              table_re,
    output logic         [                    1:0][LABEL_W-1:0] table_raddr,
    input  logic         [                    1:0][LABEL_W-1:0] table_parent,
    input  logic         [                    1:0][ RANK_W-1:0] table_rank,
    input  logic         [                    1:0]              table_lost,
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
    // Pipeline state and dropped entries for the sequencer
    output logic                                                idle,
    output logic         [                    1:0]              drop_now,
    output logic         [  $clog2(MAX_WIDTH)-1:0]              drop_index_high,
    output logic         [  $clog2(MAX_WIDTH)-1:0]              drop_index_low
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned WORD_ADDR_W = $clog2(MAX_WIDTH / 2);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_CNT_W = 3;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_PTR_W = 3;
  localparam int unsigned OUT_CNT_W = 4;
  localparam int unsigned FORWARDS = 3;

  typedef struct packed {
    logic [1:0]             live;
    logic [1:0]             lost;
    logic [WORD_ADDR_W-1:0] index;
    usk_eqt_log_t [1:0]     entry;
  } word_t;

  // A root as the flatten resolved it. A dropped entry passes its loss on
  // to every entry whose target it names.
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

  // ===========================================================================
  // Word queue
  // ===========================================================================
  // Words wait here for the lookup stage, which is the queue head. The head
  // stays while the root array holds its writes.
  word_t [QUEUE_DEPTH-1:0] queue;
  logic  [QUEUE_CNT_W-1:0] queue_count;
  logic                    advance;
  logic  [QUEUE_CNT_W-1:0] queue_kept;
  logic  [  OUT_CNT_W-1:0] out_count;
  logic                    stage2_valid;
  logic                    stage3_valid;
  logic  [            1:0] write_valid;
  logic                    head_ready;

  assign advance    = (queue_count != '0) && !hold && head_ready;
  assign queue_kept = queue_count - QUEUE_CNT_W'(advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_kept + QUEUE_CNT_W'(word_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < QUEUE_DEPTH; index++) begin
      if (word_valid && (QUEUE_CNT_W'(index) == queue_kept)) begin
        queue[index] <= '{
            live: word_live,
            lost: word_lost,
            index: word_index,
            entry: word_entry
        };
      end else if (advance && (index < QUEUE_DEPTH - 1)) begin
        queue[index] <= queue[index+1];
      end
    end
  end

  // A word read in this cycle arrives after the one arriving now. Every word
  // read or queued reaches the output queue at most once.
  assign word_room = ((queue_count + QUEUE_CNT_W'(word_valid)) < QUEUE_CNT_W'(QUEUE_DEPTH)) &&
      ((out_count + OUT_CNT_W'(queue_count) + OUT_CNT_W'(word_valid) +
        OUT_CNT_W'(stage2_valid) + OUT_CNT_W'(stage3_valid)) < OUT_CNT_W'(OUT_DEPTH));

  assign idle = (queue_count == '0) && !stage2_valid && !stage3_valid && (write_valid == '0) &&
      (out_count == '0);

  // ===========================================================================
  // Lookup stage
  // ===========================================================================
  // Words are replayed newest first, high entry before low, so a target
  // merged later in the row is resolved before the entries that name it.
  // A target that is the high entry's source takes that root in the same
  // clock. A target still on its way through the later stages, whose write
  // the root array cannot show yet, is forwarded. The root array is read
  // only for a target resolved further back.
  word_t                            head;
  usk_eqt_log_t [         1:0]      stage2_entry;
  usk_eqt_log_t [         1:0]      stage3_entry;
  logic         [         1:0]      stage2_live;
  logic         [         1:0]      stage3_live;
  resolved_t    [FORWARDS-1:0][1:0] forward;
  logic         [         1:0]      inner;
  logic         [         1:0]      pending;
  logic         [         1:0]      chain_lost;

  assign head = queue[0];

  function automatic logic in_flight(input logic [LABEL_W-1:0] label, input logic [1:0] live_a,
                                     input usk_eqt_log_t [1:0] set_a, input logic [1:0] live_b,
                                     input usk_eqt_log_t [1:0] set_b, input resolved_t [1:0] set_c);
    logic hit;
    hit = 1'b0;
    for (int half = 0; half < 2; half++) begin
      if (live_a[half] && (set_a[half].source == label)) hit = 1'b1;
      if (live_b[half] && (set_b[half].source == label)) hit = 1'b1;
      if (set_c[half].valid && (set_c[half].source == label)) hit = 1'b1;
    end
    return hit;
  endfunction

  // The merged and written bits of the head's targets are picked in two
  // steps: a group by the high bits for the next head, from registers, and
  // the bit by the low bits at the head. A head that arrived straight from
  // the log waits a cycle for its groups. A root written in the cycle after
  // the groups were taken is found among the forwarded roots.
  logic                  next_ready;
  logic [1:0][GROUP-1:0] merged_held;
  logic [1:0][GROUP-1:0] written_held;
  logic [1:0]            merged_bit;
  logic [1:0]            written_bit;

  always_comb begin
    next_ready = queue_count > (advance ? QUEUE_CNT_W'(1) : QUEUE_CNT_W'(0));
    for (int half = 0; half < 2; half++) begin
      group_label[half] = advance ? queue[1].entry[half].target : queue[0].entry[half].target;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ready <= 1'b0;
    end else begin
      head_ready <= next_ready;
    end
  end

  always_ff @(posedge clk) begin
    merged_held  <= merged_group;
    written_held <= written_group;
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      logic [GROUP_W-1:0] low;
      low               = head.entry[half].target[GROUP_W-1:0];
      merged_bit[half]  = merged_held[half][low];
      written_bit[half] = written_held[half][low];
      for (int other = 0; other < 2; other++) begin
        if (forward[1][other].valid && !forward[1][other].dropped &&
            (forward[1][other].source == head.entry[half].target)) begin
          written_bit[half] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    inner[1] = 1'b0;
    inner[0] = head.live[1] && (head.entry[0].target == head.entry[1].source);
    for (int half = 0; half < 2; half++) begin
      pending[half] = in_flight(
        head.entry[half].target,
        stage2_valid ? stage2_live : 2'b00,
        stage2_entry,
        stage3_valid ? stage3_live : 2'b00,
        stage3_entry,
        forward[0]
      );
      chain_lost[half] = merged_bit[half] && !inner[half] && !pending[half] && !written_bit[half];
      table_raddr[half] = head.entry[half].target;
      table_re[half] = advance && head.live[half] && !head.lost[half] && merged_bit[half] &&
          !inner[half] && !pending[half] && written_bit[half];
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic [            1:0]              stage2_lost;
  logic [            1:0]              stage2_merged;
  logic [            1:0]              stage2_inner;
  logic [            1:0]              stage2_pending;
  logic [            1:0]              stage2_chain_lost;
  logic [WORD_ADDR_W-1:0]              stage2_index;
  logic [            1:0]              stage3_lost;
  logic [            1:0]              stage3_merged;
  logic [            1:0]              stage3_inner;
  logic [            1:0]              stage3_pending;
  logic [            1:0]              stage3_chain_lost;
  logic [            1:0]              stage3_read;
  logic [            1:0]              stage3_table_lost;
  logic [            1:0][LABEL_W-1:0] stage3_parent;
  logic [            1:0][ RANK_W-1:0] stage3_rank;
  logic [WORD_ADDR_W-1:0]              stage3_index;
  logic [            1:0]              stage2_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
      stage3_valid <= 1'b0;
    end else begin
      stage2_valid <= advance;
      stage3_valid <= stage2_valid;
    end
  end

  // The decoded root array word is registered before it is used, which
  // keeps the decoders off the path to the next read request
  always_ff @(posedge clk) begin
    if (advance) begin
      stage2_entry      <= head.entry;
      stage2_live       <= head.live;
      stage2_lost       <= head.lost;
      stage2_index      <= head.index;
      stage2_merged     <= merged_bit;
      stage2_inner      <= inner;
      stage2_pending    <= pending;
      stage2_chain_lost <= chain_lost;
      stage2_read       <= table_re;
    end
    if (stage2_valid) begin
      stage3_entry      <= stage2_entry;
      stage3_live       <= stage2_live;
      stage3_lost       <= stage2_lost;
      stage3_index      <= stage2_index;
      stage3_merged     <= stage2_merged;
      stage3_inner      <= stage2_inner;
      stage3_pending    <= stage2_pending;
      stage3_chain_lost <= stage2_chain_lost;
      stage3_read       <= stage2_read;
      stage3_parent     <= table_parent;
      stage3_rank       <= table_rank;
      stage3_table_lost <= table_lost;
    end
  end

  // ===========================================================================
  // Resolve stage
  // ===========================================================================
  logic      [1:0]              dropped;
  logic      [1:0][LABEL_W-1:0] root;
  logic      [1:0][ RANK_W-1:0] root_rank;
  resolved_t [1:0]              resolved;

  always_comb begin
    for (int half = 1; half >= 0; half--) begin
      logic               hit;
      logic               hit_dropped;
      logic [LABEL_W-1:0] hit_root;
      logic [ RANK_W-1:0] hit_rank;
      hit         = 1'b0;
      hit_dropped = 1'b0;
      hit_root    = '0;
      hit_rank    = '0;
      for (int age = FORWARDS - 1; age >= 0; age--) begin
        for (int other = 0; other < 2; other++) begin
          if (forward[age][other].valid &&
              (forward[age][other].source == stage3_entry[half].target)) begin
            hit         = 1'b1;
            hit_dropped = forward[age][other].dropped;
            hit_root    = forward[age][other].root;
            hit_rank    = forward[age][other].rank;
          end
        end
      end
      root[half]      = stage3_entry[half].target;
      root_rank[half] = stage3_entry[half].rank;
      dropped[half]   = stage3_lost[half];
      if (stage3_merged[half]) begin
        if (stage3_inner[half]) begin
          root[half]      = root[1];
          root_rank[half] = root_rank[1];
          dropped[half]   = dropped[half] || dropped[1];
        end else if (stage3_pending[half]) begin
          root[half]      = hit_root;
          root_rank[half] = hit_rank;
          dropped[half]   = dropped[half] || !hit || hit_dropped;
        end else if (stage3_read[half]) begin
          root[half]      = stage3_parent[half];
          root_rank[half] = stage3_rank[half];
          dropped[half]   = dropped[half] || stage3_table_lost[half];
        end else begin
          dropped[half] = dropped[half] || stage3_chain_lost[half];
        end
      end
    end
    for (int half = 0; half < 2; half++) begin
      resolved[half] = '{
          valid: stage3_valid && stage3_live[half],
          dropped: dropped[half],
          source: stage3_entry[half].source,
          root: root[half],
          rank: root_rank[half]
      };
      drop_now[half] = resolved[half].valid && dropped[half];
    end
  end

  assign drop_index_high = {stage3_index, 1'b1};
  assign drop_index_low  = {stage3_index, 1'b0};

  // Forwarded roots by age, and the registered writes of the newest pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 0; age < FORWARDS; age++) begin
        forward[age][0].valid <= 1'b0;
        forward[age][1].valid <= 1'b0;
      end
      write_valid <= '0;
    end else begin
      forward[0] <= resolved;
      for (int age = 1; age < FORWARDS; age++) forward[age] <= forward[age-1];
      for (int half = 0; half < 2; half++) begin
        write_valid[half] <= resolved[half].valid && !dropped[half];
      end
    end
  end

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      table_we[half]      = write_valid[half];
      table_waddr[half]   = forward[0][half].source;
      table_wparent[half] = forward[0][half].root;
      table_wrank[half]   = forward[0][half].rank;
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  flat_out_t [OUT_DEPTH-1:0] out_data;
  logic      [OUT_PTR_W-1:0] out_head;
  logic      [OUT_PTR_W-1:0] out_tail;
  logic      [          1:0] out_valid;
  logic                      out_push;
  logic                      out_pop;

  always_comb begin
    for (int half = 0; half < 2; half++) out_valid[half] = resolved[half].valid && !dropped[half];
  end

  assign out_push = |out_valid;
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
          valid: out_valid,
          winner: {root[1], root[0]},
          loser: {stage3_entry[1].source, stage3_entry[0].source}
      };
    end
  end

  assign flat_valid  = (out_count != '0) ? out_data[out_head].valid : 2'b00;
  assign flat_winner = out_data[out_head].winner;
  assign flat_loser  = out_data[out_head].loser;
  assign flat_poison = '0;

endmodule
