// =============================================================================
// usk_label_window.sv : upper runs between prefetch and sweep, link lookups
// =============================================================================

module usk_label_window
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Upper runs from the prefetch
    input  logic            [LAB_LANES-1:0]              upper_valid,
    output logic            [          1:0]              upper_take,
    input  usk_lab_upper_t  [LAB_LANES-1:0]              upper_data,
    input  logic                                         load_enable,
    // Link lookups, answered two cycles after the request
    output logic            [LAB_LANES-1:0]              link_req,
    output logic            [LAB_LANES-1:0][LABEL_W-1:0] link_label,
    input  logic            [LAB_LANES-1:0]              link_merged,
    input  logic            [LAB_LANES-1:0][LABEL_W-1:0] link_parent,
    input  logic            [LAB_LANES-1:0][ RANK_W-1:0] link_rank,
    input  logic            [LAB_LANES-1:0]              link_poison,
    // Merges decided in this cycle and merges being written to the table
    input  usk_lab_merges_t                              decision,
    input  usk_lab_merges_t                              merge_q,
    // Upper runs that leave the head this cycle
    input  logic            [          1:0]              pass_count,
    // Head of the window: answered runs with their live roots
    output logic            [          2:0]              slot_valid,
    output usk_lab_upper_t  [          2:0]              slot_info,
    output usk_lab_star_t   [          2:0]              slot_star,
    // Their roots before the merges of merge_q
    output logic            [          2:0][LABEL_W-1:0] slot_held,
    // Entries that can reach the three slots next cycle
    output logic            [          4:0][  COL_W-1:0] ahead_start,
    output logic            [          4:0][  COL_W-1:0] ahead_end
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  // Three answered runs, two at each age of their lookup, and two loading
  localparam int unsigned DEPTH = 12;
  localparam int unsigned CNT_W = 4;
  localparam int unsigned WINDOW = 3;

  typedef struct packed {
    usk_lab_upper_t info;
    usk_lab_star_t  star;
    logic [1:0]     age;
    logic           lane;
  } entry_t;

  // ===========================================================================
  // Loading and link requests
  // ===========================================================================
  // Loads depend only on registered state, so the sweep's decision never
  // reaches a link request
  entry_t [DEPTH-1:0] entry;
  entry_t [DEPTH-1:0] held;
  logic   [CNT_W-1:0] count;
  logic   [      1:0] load_count;

  always_comb begin
    load_count = 2'd0;
    if (load_enable && (count <= CNT_W'(DEPTH - 2))) begin
      load_count = 2'(upper_valid[0]) + 2'(upper_valid[1]);
    end
  end

  assign upper_take = load_count;

  // A run without a root asks for label 0, which is never merged, so the
  // request does not wait for the root's compare
  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      link_req[lane]   = load_count > 2'(lane);
      link_label[lane] = upper_data[lane].root;
    end
  end

  // ===========================================================================
  // Link answers
  // ===========================================================================
  // An answer misses the merges written in its request cycle and the
  // decisions of that cycle and the next, so all three are replayed on it
  usk_lab_star_t   [LAB_LANES-1:0] ask_base;
  logic            [LAB_LANES-1:0] ask_asked;
  usk_lab_merges_t                 ask_miss_a;
  usk_lab_merges_t                 ask_miss_b;
  usk_lab_star_t   [LAB_LANES-1:0] answer_base;
  logic            [LAB_LANES-1:0] answer_asked;
  usk_lab_merges_t                 answer_miss_a;
  usk_lab_merges_t                 answer_miss_b;
  usk_lab_merges_t                 answer_miss_c;
  usk_lab_star_t   [LAB_LANES-1:0] answer_now;
  logic            [LAB_LANES-1:0] answer_poison;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      ask_base[lane]     <= '{upper_data[lane].root, upper_data[lane].rank};
      ask_asked[lane]    <= link_req[lane];
      answer_base[lane]  <= ask_base[lane];
      answer_asked[lane] <= ask_asked[lane];
    end
    ask_miss_a    <= merge_q;
    ask_miss_b    <= decision;
    answer_miss_a <= ask_miss_a;
    answer_miss_b <= ask_miss_b;
    answer_miss_c <= decision;
  end

  // The three replays are composed from registers before the answer comes,
  // so the table's answer meets one rank of compares and not three in a row.
  // A later set only sees the target of an earlier one.
  usk_lab_star_t [LAB_LANES-1:0] via_a;
  usk_lab_star_t [LAB_LANES-1:0] via_b;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      via_a[lane] = lab_follow(
        lab_follow(
          '{answer_miss_a[lane].target, answer_miss_a[lane].rank}, answer_miss_b
        ),
        answer_miss_c
      );
      via_b[lane] =
          lab_follow('{answer_miss_b[lane].target, answer_miss_b[lane].rank}, answer_miss_c);
    end
  end

  function automatic usk_lab_star_t replay(
      input usk_lab_star_t current, input usk_lab_merges_t miss_a, input usk_lab_merges_t miss_b,
      input usk_lab_merges_t miss_c, input usk_lab_star_t [LAB_LANES-1:0] through_a,
      input usk_lab_star_t [LAB_LANES-1:0] through_b);
    usk_lab_star_t result;
    result = current;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (miss_c[lane].valid && (miss_c[lane].source == current.label)) begin
        result = '{miss_c[lane].target, miss_c[lane].rank};
      end
    end
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (miss_b[lane].valid && (miss_b[lane].source == current.label)) result = through_b[lane];
    end
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      if (miss_a[lane].valid && (miss_a[lane].source == current.label)) result = through_a[lane];
    end
    return result;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      usk_lab_star_t from_base;
      usk_lab_star_t from_link;
      from_base =
          replay(answer_base[lane], answer_miss_a, answer_miss_b, answer_miss_c, via_a, via_b);
      from_link = replay(
        '{link_parent[lane], link_rank[lane]},
        answer_miss_a,
        answer_miss_b,
        answer_miss_c,
        via_a,
        via_b
      );
      answer_now[lane] = (answer_asked[lane] && link_merged[lane]) ? from_link : from_base;
      answer_poison[lane] = answer_asked[lane] && link_poison[lane];
    end
  end  // ===========================================================================
  // Entries
  // ===========================================================================
  // The merges decided in a cycle reach the roots at the start of the next
  // one, from merge_q, which keeps the decision off the entry registers
  entry_t [DEPTH-1:0] current;

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      current[index]      = entry[index];
      current[index].star = lab_follow(entry[index].star, merge_q);
    end
  end

  // Each clock the entries move down by the passed count, and an entry two
  // cycles after its request takes its answer. An uncorrectable link drops
  // the upper run from the sweep.
  // The entries are moved for every count the sweep can pass, and its
  // decision only selects the result
  entry_t [      3:0][DEPTH-1:0] shifted;
  entry_t [DEPTH-1:0]            entry_next;
  logic   [CNT_W-1:0]            count_next;
  logic   [CNT_W-1:0]            kept;

  assign kept       = count - CNT_W'(pass_count);
  assign count_next = kept + CNT_W'(load_count);

  always_comb begin
    for (int pass = 0; pass < 4; pass++) begin
      logic [CNT_W-1:0] pass_kept;
      pass_kept = count - CNT_W'(pass);
      for (int index = 0; index < DEPTH; index++) begin
        entry_t moved;
        moved = current[index];
        if (pass == 1) moved = current[(index+1)%DEPTH];
        if (pass == 2) moved = current[(index+2)%DEPTH];
        shifted[pass][index] = moved;
        if (moved.age == 2'd2) begin
          shifted[pass][index].star = answer_now[moved.lane];
          shifted[pass][index].age  = 2'd3;
          if (answer_poison[moved.lane]) begin
            shifted[pass][index].info.root   = NO_LABEL;
            shifted[pass][index].info.poison = 1'b1;
            shifted[pass][index].star        = '0;
          end
        end else begin
          if (moved.age != 2'd3) shifted[pass][index].age = moved.age + 2'd1;
        end
        for (int lane = 0; lane < LAB_LANES; lane++) begin
          if ((load_count > 2'(lane)) && (CNT_W'(index) == pass_kept + CNT_W'(lane))) begin
            shifted[pass][index] = '{
                info: upper_data[lane],
                star: '0,
                age: 2'd1,
                lane: 1'(lane)
            };
          end
        end
      end
    end
  end

  assign entry_next = shifted[pass_count];

  logic [DEPTH-1:0][1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      age   <= '0;
    end else begin
      count <= count_next;
      for (int index = 0; index < DEPTH; index++) age[index] <= entry_next[index].age;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      held[index].info <= entry_next[index].info;
      held[index].star <= entry_next[index].star;
      held[index].lane <= entry_next[index].lane;
    end
  end

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      entry[index]     = held[index];
      entry[index].age = age[index];
    end
  end

  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_slot
    assign slot_valid[slot] = (count > CNT_W'(slot)) && (entry[slot].age == 2'd3);
    assign slot_info[slot]  = entry[slot].info;
    assign slot_star[slot]  = current[slot].star;
    assign slot_held[slot]  = held[slot].star.label;
  end

  for (genvar index = 0; index < 5; index++) begin : g_ahead
    assign ahead_start[index] = held[index].info.x_start;
    assign ahead_end[index]   = held[index].info.x_end;
  end

endmodule
