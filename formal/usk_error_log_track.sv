// =============================================================================
// usk_error_log_track.sv : error log reference level, lost count and entry
// =============================================================================

module usk_error_log_track
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           pick,
    input  logic     [                2:0] pick_source,
    input  logic     [                5:0] event_valid,
    input  usk_err_t [                5:0] event_err,
    input  logic                           pop,
    input  logic     [     ECC_LOST_W-1:0] queue_lost,
    output logic     [$clog2(DEPTH+1)-1:0] level,
    output logic     [               15:0] lost_ref,
    output logic                           tracking,
    output logic     [$clog2(DEPTH+1)-1:0] ahead,
    output usk_err_t                       tracked
);

  localparam int unsigned LOG_SOURCES = 6;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned LOST_W = 16;

  // ===========================================================================
  // Reference occupancy and lost count
  // ===========================================================================
  // Arrivals of one cycle take the free entries in source order and the rest
  // are lost, together with the errors lost in the labeler's queue.
  logic               popped;
  logic [LEVEL_W-1:0] space;
  logic [LEVEL_W-1:0] arrivals;
  logic [LEVEL_W-1:0] accepted;
  logic [LEVEL_W-1:0] rank     [LOG_SOURCES];
  logic [   LOST_W:0] lost_sum;

  assign popped = pop && level != '0;
  assign space  = LEVEL_W'(DEPTH) - level + LEVEL_W'(popped);

  always_comb begin
    arrivals = '0;
    for (int i = 0; i < LOG_SOURCES; i++) begin
      rank[i]  = arrivals;
      arrivals = arrivals + LEVEL_W'(event_valid[i]);
    end
    accepted = arrivals < space ? arrivals : space;
  end

  assign lost_sum = {1'b0, lost_ref} + (LOST_W + 1)'(arrivals - accepted) +
      (LOST_W + 1)'(queue_lost);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level    <= '0;
      lost_ref <= '0;
    end else begin
      level    <= level - LEVEL_W'(popped) + accepted;
      lost_ref <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  // ===========================================================================
  // Tracked entry
  // ===========================================================================
  // The event of source pick_source in the first cycle with pick high is
  // followed while it has room. ahead counts the entries in front of it.
  logic               start;
  logic               leave;
  logic [LEVEL_W-1:0] pick_rank;
  logic               pick_valid;

  assign pick_valid = pick_source < 3'(LOG_SOURCES) && event_valid[pick_source];
  assign pick_rank  = pick_source < 3'(LOG_SOURCES) ? rank[pick_source] : '0;
  assign start      = pick && pick_valid && pick_rank < space && !tracking;
  assign leave      = tracking && popped && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (start) begin
      tracking <= 1'b1;
      ahead    <= level - LEVEL_W'(popped) + pick_rank;
    end else if (leave) begin
      tracking <= 1'b0;
    end else if (tracking && popped) begin
      ahead <= ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) tracked <= event_err[pick_source];
  end

endmodule
