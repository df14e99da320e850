// =============================================================================
// usk_eqt_free_formal_chk.sv : free list contents, twin of the table proof
// =============================================================================

module usk_eqt_free_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned LISTS     = 8,
    parameter int unsigned CNT_W     = $clog2(LABELS / LISTS) + 1,
    parameter int unsigned ENTRY_W   = LABEL_W - 3,
    parameter int unsigned REL_DEPTH = 8,
    parameter int unsigned RET_DEPTH = 8,
    parameter int unsigned BUF_DEPTH = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    // Labels entering and leaving the free lists
    input logic [           1:0]              merged_valid,
    input logic [           1:0][LABEL_W-1:0] merged_label,
    input logic                               merged_room,
    input logic [           1:0]              merge_valid,
    input logic [           1:0][LABEL_W-1:0] merge_source,
    input logic [           1:0][LABEL_W-1:0] merge_target,
    input logic [DONE_LANES-1:0]              done_valid,
    input logic                               done_ready,
    input logic [DONE_LANES-1:0][LABEL_W-1:0] done_label,
    input logic [           1:0]              alloc_take,
    input logic [           3:0][LABEL_W-1:0] alloc_label,
    // List words written and labels never handed out
    input logic [     LISTS-1:0]              push,
    input logic [     LISTS-1:0][ENTRY_W-1:0] push_entry,
    input logic [     LISTS-1:0][  CNT_W-1:0] virgin_next,
    // Fetch and check lanes, allocation buffer and the two queues
    input logic [           1:0]              fetch_valid,
    input logic [           1:0]              fetch_virgin,
    input logic [           1:0][LABEL_W-1:0] fetched,
    input logic [           1:0]              check_valid,
    input logic [           1:0][LABEL_W-1:0] check_label,
    input logic [ BUF_DEPTH-1:0][LABEL_W-1:0] buf_label,
    input logic [           3:0]              buf_head,
    input logic [           4:0]              buf_count,
    input logic [ REL_DEPTH-1:0][LABEL_W-1:0] rel_mem,
    input logic [           2:0]              rel_head,
    input logic [           3:0]              rel_count,
    input logic [ RET_DEPTH-1:0]              returned_valid,
    input logic [ RET_DEPTH-1:0][LABEL_W-1:0] returned_label
);

  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  function automatic logic unissued(input logic [LABEL_W-1:0] label);
    return (label >> 3) >= LABEL_W'(virgin_next[label[2:0]]);
  endfunction

  // ===========================================================================
  // Labels handed out and labels in the lists
  // ===========================================================================
  logic [LABELS-1:0] handed;
  logic [LABELS-1:0] listed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handed <= '0;
      listed <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (alloc_take > 2'(index)) handed[alloc_label[index]] <= 1'b1;
        if (merged_valid[index]) handed[merged_label[index]] <= 1'b0;
      end
      for (int lane = 0; lane < DONE_LANES; lane++) begin
        if (done_valid[lane] && done_ready) handed[done_label[lane]] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (fetch_valid[lane] && !fetch_virgin[lane]) listed[fetched[lane]] <= 1'b0;
      end
      for (int list = 0; list < LISTS; list++) begin
        if (push[list]) listed[{push_entry[list], 3'(list)}] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Spots outside the lists
  // ===========================================================================
  localparam int unsigned SPOT_BUFFER = 4;
  localparam int unsigned SPOT_RELEASE = SPOT_BUFFER + BUF_DEPTH;
  localparam int unsigned SPOT_RETURNED = SPOT_RELEASE + REL_DEPTH;
  localparam int unsigned SPOTS = SPOT_RETURNED + RET_DEPTH;

  logic [SPOTS-1:0]              spot_valid;
  logic [SPOTS-1:0][LABEL_W-1:0] spot_label;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      spot_valid[2*lane]   = fetch_valid[lane];
      spot_label[2*lane]   = fetched[lane];
      spot_valid[2*lane+1] = check_valid[lane];
      spot_label[2*lane+1] = check_label[lane];
    end
    for (int index = 0; index < BUF_DEPTH; index++) begin
      spot_valid[SPOT_BUFFER+index] = index >= int'(alloc_take) && index < int'(buf_count);
      spot_label[SPOT_BUFFER+index] = buf_label[4'(buf_head+4'(index))];
    end
    for (int index = 0; index < REL_DEPTH; index++) begin
      spot_valid[SPOT_RELEASE+index] = index < int'(rel_count);
      spot_label[SPOT_RELEASE+index] = rel_mem[3'(rel_head+3'(index))];
    end
    for (int index = 0; index < RET_DEPTH; index++) begin
      spot_valid[SPOT_RETURNED+index] = returned_valid[index];
      spot_label[SPOT_RETURNED+index] = returned_label[index];
    end
  end

  // ===========================================================================
  // Contents
  // ===========================================================================
  // Every label the free lists hold is free, is not label 0, and is held at
  // one spot only. List words are checked as they are written and read.
  for (genvar spot = 0; spot < SPOTS; spot++) begin : g_spot
    logic clash;

    always_comb begin
      clash = 1'b0;
      for (int other = 0; other < spot; other++) begin
        if (spot_valid[other] && spot_label[other] == spot_label[spot]) clash = 1'b1;
      end
      // A list read is still listed in the cycle it arrives
      if (listed[spot_label[spot]] &&
          !(spot < SPOT_BUFFER && spot % 2 == 0 && !fetch_virgin[spot/2])) begin
        clash = 1'b1;
      end
    end

    h_free_spot :
    assert property (spot_valid[spot] |->
                     spot_label[spot] != NO_LABEL && !handed[spot_label[spot]] &&
                     !unissued(spot_label[spot]) && !clash)
    else $error("usk_eqt_free: free label held twice, handed out or still unissued");
  end

  for (genvar list = 0; list < LISTS; list++) begin : g_list
    h_free_push :
    assert property (push[list] |->
                     {push_entry[list], 3'(list)} != NO_LABEL &&
                     !listed[{push_entry[list], 3'(list)}] &&
                     !handed[{push_entry[list], 3'(list)}] &&
                     !unissued({push_entry[list], 3'(list)}))
    else $error("usk_eqt_free: list word written for a label in use or already listed");
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_fetch
    h_free_fetch :
    assert property (fetch_valid[lane] && !fetch_virgin[lane] |-> listed[fetched[lane]])
    else $error("usk_eqt_free: list read gave a label that was not listed");
  end

  // Counts stay in range and the taken labels were offered. Releases come
  // a cycle after room was shown, so the release queue never fills.
  logic room_q;

  always_ff @(posedge clk) room_q <= merged_room;

  p_release_room :
  assert property (merged_valid != '0 |-> room_q)
  else $error("usk_eqt_free: release without room");

  // A released label is handed out and is not a completed root of the
  // cycle, and a completed root is named by no merge of its cycle
  for (genvar lane = 0; lane < 2; lane++) begin : g_release
    for (genvar done_lane = 0; done_lane < DONE_LANES; done_lane++) begin : g_done
      logic [LABEL_W-1:0] root;

      assign root = done_label[done_lane];

      p_release_live :
      assert property (merged_valid[lane] |->
                       handed[merged_label[lane]] &&
                       !(done_valid[done_lane] && merged_label[lane] == root))
      else $error("usk_eqt_free: released label is free or is a completed root");

      a_free_merge :
      assert property (done_valid[done_lane] && merge_valid[lane] |->
                       merge_source[lane] != root && merge_target[lane] != root)
      else $error("usk_eqt_free: root completed in the cycle a merge names it");
    end
  end

  a_free_pair :
  assert property (done_valid == '1 |-> done_label[0] != done_label[1])
  else $error("usk_eqt_free: one root completed in both lanes");

  h_free_counts :
  assert property (buf_count + 5'(fetch_valid[0]) + 5'(fetch_valid[1]) + 5'(check_valid[0]) +
                       5'(check_valid[1]) <= 5'(BUF_DEPTH) &&
                   rel_count <= (room_q ? 4'd5 : 4'd6) &&
                   (returned_valid & (returned_valid + 1'b1)) == '0 &&
                   5'(alloc_take) <= buf_count &&
                   (!check_valid[1] || check_valid[0]))
  else $error("usk_eqt_free: free list count out of range");

  for (genvar index = 0; index < 2; index++) begin : g_take
    h_free_alloc :
    assert property (alloc_take > 2'(index) |-> !handed[alloc_label[index]] &&
                     !unissued(alloc_label[index]) && !listed[alloc_label[index]])
    else $error("usk_eqt_free: label handed out while in use or listed");
  end

endmodule
