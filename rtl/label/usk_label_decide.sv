// =============================================================================
// usk_label_decide.sv : merge decision of the two sweep lanes
// =============================================================================

module usk_label_decide
  import usk_pkg::*;
  import usk_label_pkg::*;
(
    // Running label and the live roots of the three window slots
    input  usk_lab_star_t                               v,
    input  usk_lab_star_t   [          2:0]             slot_star,
    input  logic            [          2:0]             live,
    // Slots touched by each lane, and which lanes took a piece
    input  logic            [          2:0]             touch0,
    input  logic            [          2:0]             touch1,
    input  logic            [LAB_LANES-1:0]             lane_work,
    input  logic                                        lane1_cont,
    // Merges, their source ranks and the candidate each source is
    output usk_lab_merges_t                             decision,
    output logic            [LAB_LANES-1:0][RANK_W-1:0] source_rank,
    output logic            [LAB_LANES-1:0][       3:0] source_pick,
    // Lowest-ranked root of each lane's group
    output usk_lab_star_t                               min_a,
    output usk_lab_star_t                               min_b,
    output logic                                        has_a,
    output logic                                        has_b
);

  // ===========================================================================
  // Candidates
  // ===========================================================================
  // Candidates are the running label and the three window roots. Each group
  // of touching runs links every other root it holds to its lowest-ranked
  // one, so the merges of a clock form a star and never chain. Groups whose
  // roots meet are joined, which forwards a lane-0 merge to lane 1 within
  // the clock.
  localparam int unsigned CANDS = 4;

  usk_lab_star_t [CANDS-1:0]            cand;
  logic          [CANDS-1:0]            in_a;
  logic          [CANDS-1:0]            in_b;
  logic          [CANDS-1:0][CANDS-1:0] same_label;
  logic          [CANDS-1:0][CANDS-1:0] lower;
  logic                                 joined;
  logic          [CANDS-1:0]            member;
  logic          [CANDS-1:0]            first;
  logic          [CANDS-1:0]            lowest;

  always_comb begin
    cand[0] = v;
    for (int slot = 0; slot < CANDS - 1; slot++) cand[slot+1] = slot_star[slot];
    for (int c = 0; c < CANDS; c++) begin
      for (int d = 0; d < CANDS; d++) begin
        same_label[c][d] = cand[c].label == cand[d].label;
        lower[c][d]      = cand[c].rank < cand[d].rank;
      end
    end
  end

  // ===========================================================================
  // Groups and their lowest-ranked roots
  // ===========================================================================
  always_comb begin
    logic shared_label;
    in_a[0] = lane_work[0] && (v.label != NO_LABEL);
    in_b[0] = lane_work[1] && lane1_cont && !lane_work[0] && (v.label != NO_LABEL);
    for (int slot = 0; slot < CANDS - 1; slot++) begin
      in_a[slot+1] = touch0[slot] && live[slot];
      in_b[slot+1] = touch1[slot] && live[slot];
    end
    shared_label = 1'b0;
    for (int c = 0; c < CANDS; c++) begin
      for (int d = 0; d < CANDS; d++) begin
        if (in_a[c] && in_b[d] && same_label[c][d]) shared_label = 1'b1;
      end
    end
    joined = lane_work[0] && lane_work[1] && (lane1_cont || shared_label);
    member = in_a | in_b;

    for (int c = 0; c < CANDS; c++) begin
      first[c]  = member[c];
      lowest[c] = member[c];
      for (int d = 0; d < CANDS; d++) begin
        logic together;
        together = member[d] && (joined || (in_a[c] == in_a[d]));
        if ((d < c) && together && same_label[c][d]) first[c] = 1'b0;
        if ((d != c) && together && !same_label[c][d] && !lower[c][d]) lowest[c] = 1'b0;
      end
      if (!first[c]) lowest[c] = 1'b0;
    end

    min_a = '0;
    min_b = '0;
    has_a = 1'b0;
    has_b = 1'b0;
    for (int c = 0; c < CANDS; c++) begin
      if (lowest[c] && (in_a[c] || joined)) begin
        min_a = cand[c];
        has_a = 1'b1;
      end
      if (lowest[c] && (in_b[c] || joined) && !(in_a[c] && !joined)) begin
        min_b = cand[c];
        has_b = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Merges
  // ===========================================================================
  // Every other first occurrence of a root in a group is linked to the
  // group's lowest. The step plan allows at most two in a clock.
  always_comb begin
    int unsigned slot;
    decision    = '0;
    source_rank = '0;
    source_pick = '0;
    slot        = 0;
    for (int c = 0; c < CANDS; c++) begin
      if (first[c] && !lowest[c] && (slot < LAB_LANES)) begin
        decision[slot].valid  = 1'b1;
        decision[slot].source = cand[c].label;
        if (in_a[c] || joined) begin
          decision[slot].target = min_a.label;
          decision[slot].rank   = min_a.rank;
        end else begin
          decision[slot].target = min_b.label;
          decision[slot].rank   = min_b.rank;
        end
        source_rank[slot]    = cand[c].rank;
        source_pick[slot][c] = 1'b1;
        slot++;
      end
    end
  end

endmodule
