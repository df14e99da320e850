// =============================================================================
// usk_label_watch.sv : watch list of roots whose mark was lost
// =============================================================================

module usk_label_watch
  import usk_pkg::*;
  import usk_label_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // Retiring upper runs whose root lost its mark, with the root's continued
    // bit as the bitmap holds it in the same cycle
    input  logic [LAB_LANES-1:0]              watch_valid,
    input  logic [LAB_LANES-1:0][LABEL_W-1:0] watch_root,
    input  logic [LAB_LANES-1:0]              watch_continued,
    // Roots touched by the current row, as the bitmap takes them
    input  logic [          2:0]              touch_valid,
    input  logic [          2:0][LABEL_W-1:0] touch_root,
    // Roots completed by their marked run
    input  logic [LAB_LANES-1:0]              closed_valid,
    input  logic [LAB_LANES-1:0][LABEL_W-1:0] closed_root,
    // Every upper run of the row has retired, and room in the close queue
    input  logic                              row_swept,
    input  logic [          1:0]              close_room,
    output logic [LAB_LANES-1:0]              close_valid,
    output logic [LAB_LANES-1:0][LABEL_W-1:0] close_root,
    output logic [          1:0]              full,
    output logic                              empty
);

  typedef struct packed {
    logic               valid;
    logic [LABEL_W-1:0] root;
    logic               continued;
  } entry_t;

  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  entry_t [ENTRIES-1:0] entry;

  // ===========================================================================
  // Touches and completions seen this cycle
  // ===========================================================================
  logic   [ENTRIES-1:0] touched;
  logic   [ENTRIES-1:0] closed;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      touched[index] = 1'b0;
      closed[index]  = 1'b0;
      for (int slot = 0; slot < 3; slot++) begin
        if (touch_valid[slot] && touch_root[slot] == entry[index].root) touched[index] = 1'b1;
      end
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if (closed_valid[lane] && closed_root[lane] == entry[index].root) closed[index] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Joins
  // ===========================================================================
  // A root joins once. Lane 1 takes the next free entry after lane 0's.
  logic [LAB_LANES-1:0]              join_new;
  logic [LAB_LANES-1:0]              join_continued;
  logic [LAB_LANES-1:0][INDEX_W-1:0] join_index;
  logic [LAB_LANES-1:0]              join_ok;
  logic [  ENTRIES-1:0]              free_left;

  always_comb begin
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      join_new[lane]       = watch_valid[lane];
      join_continued[lane] = watch_continued[lane];
      for (int index = 0; index < ENTRIES; index++) begin
        if (entry[index].valid && entry[index].root == watch_root[lane]) join_new[lane] = 1'b0;
      end
      for (int other = 0; other < LAB_LANES; other++) begin
        if (closed_valid[other] && closed_root[other] == watch_root[lane]) join_new[lane] = 1'b0;
      end
      for (int slot = 0; slot < 3; slot++) begin
        if (touch_valid[slot] && touch_root[slot] == watch_root[lane]) join_continued[lane] = 1'b1;
      end
    end
    if (watch_valid[0] && watch_root[1] == watch_root[0]) join_new[1] = 1'b0;

    for (int index = 0; index < ENTRIES; index++) free_left[index] = !entry[index].valid;
    for (int lane = 0; lane < LAB_LANES; lane++) begin
      join_ok[lane]    = 1'b0;
      join_index[lane] = '0;
      for (int index = ENTRIES - 1; index >= 0; index--) begin
        if (free_left[index]) begin
          join_ok[lane]    = join_new[lane];
          join_index[lane] = INDEX_W'(index);
        end
      end
      if (join_ok[lane]) free_left[join_index[lane]] = 1'b0;
    end
  end

  // ===========================================================================
  // Row end
  // ===========================================================================
  // Roots that continued leave the list, the rest complete two a clock
  logic [ENTRIES-1:0] completes;
  logic [ENTRIES-1:0] leaves;

  // Each remaining entry is ranked by the entries before it, so the lanes
  // are picked by prefix counts and not by a count carried along the list
  logic [ENTRIES-1:0] remains;
  logic [ENTRIES-1:0] rank_first;
  logic [ENTRIES-1:0] rank_second;
  logic [ENTRIES-1:0] rank_third;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      leaves[index] = row_swept && entry[index].valid && (entry[index].continued || touched[index]);
      remains[index] = row_swept && entry[index].valid &&
          !(entry[index].continued || touched[index]);
    end
    for (int index = 0; index < ENTRIES; index++) begin
      logic one_earlier;
      logic two_earlier;
      logic three_earlier;
      one_earlier   = 1'b0;
      two_earlier   = 1'b0;
      three_earlier = 1'b0;
      for (int other = 0; other < index; other++) begin
        three_earlier = three_earlier || (two_earlier && remains[other]);
        two_earlier   = two_earlier || (one_earlier && remains[other]);
        one_earlier   = one_earlier || remains[other];
      end
      rank_first[index]  = remains[index] && !one_earlier;
      rank_second[index] = remains[index] && one_earlier && !two_earlier;
      rank_third[index]  = remains[index] && two_earlier && !three_earlier;
    end

    close_valid[0] = (rank_first != '0) && (close_room != 2'd0);
    close_valid[1] = (rank_second != '0) && (close_room > 2'd1);
    close_root     = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (close_valid[0] && rank_first[index]) close_root[0] = entry[index].root;
      if (close_valid[1] && rank_second[index]) close_root[1] = entry[index].root;
    end
    completes = (close_valid[0] ? rank_first : '0) | (close_valid[1] ? rank_second : '0) |
        ((close_room == 2'd3) ? rank_third : '0);
  end

  // ===========================================================================
  // Entries
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int index = 0; index < ENTRIES; index++) entry[index].valid <= 1'b0;
    end else begin
      for (int index = 0; index < ENTRIES; index++) begin
        if (touched[index]) entry[index].continued <= 1'b1;
        if (closed[index] || completes[index] || leaves[index]) entry[index].valid <= 1'b0;
      end
      for (int lane = 0; lane < LAB_LANES; lane++) begin
        if (join_ok[lane]) begin
          entry[join_index[lane]] <= '{
              valid: 1'b1,
              root: watch_root[lane],
              continued: join_continued[lane]
          };
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= '0;
    end else begin
      full <= 2'(join_new[0] && !join_ok[0]) + 2'(join_new[1] && !join_ok[1]);
    end
  end

  always_comb begin
    empty = 1'b1;
    for (int index = 0; index < ENTRIES; index++) begin
      if (entry[index].valid) empty = 1'b0;
    end
  end

endmodule
