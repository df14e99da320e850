// =============================================================================
// usk_error_log_formal_chk.sv : error log order and loss checks
// =============================================================================

module usk_error_log_formal_chk
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic     [                4:0] event_valid,
    input usk_err_t [                4:0] event_err,
    input logic                           pop,
    input logic     [$clog2(DEPTH+1)-1:0] count,
    input logic     [               15:0] lost,
    input usk_err_t                       head,
    input logic                           head_valid
);

  localparam int unsigned LOG_SOURCES = 5;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned LOST_W = 16;

  // The tracked entry is drawn at random among the arrivals
  logic       pick;
  logic [2:0] pick_source;

  always_ff @(posedge clk) begin
    pick        <= $urandom_range(3) == 0;
    pick_source <= 3'($urandom_range(LOG_SOURCES - 1));
  end

  // ===========================================================================
  // Reference occupancy and lost count
  // ===========================================================================
  // Arrivals of one cycle take the free entries in source order and the rest
  // are lost.
  logic               popped;
  logic [LEVEL_W-1:0] space;
  logic [LEVEL_W-1:0] arrivals;
  logic [LEVEL_W-1:0] accepted;
  logic [LEVEL_W-1:0] rank     [LOG_SOURCES];
  logic [LEVEL_W-1:0] level;
  logic [ LOST_W-1:0] lost_ref;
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

  assign lost_sum = {1'b0, lost_ref} + (LOST_W + 1)'(arrivals - accepted);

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
  logic                   tracking;
  logic     [LEVEL_W-1:0] ahead;
  usk_err_t               tracked;
  logic                   start;
  logic                   leave;
  logic     [LEVEL_W-1:0] pick_rank;
  logic                   pick_valid;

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

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); p_count :
  assert property (count == level)
  else $error("usk_error_log: count differs from the reference");

  p_bound :
  assert property (level <= LEVEL_W'(DEPTH))
  else $error("usk_error_log: more entries than the depth");

  p_head_valid :
  assert property (head_valid == (level != '0))
  else $error("usk_error_log: head valid differs from the reference");

  p_lost :
  assert property (lost == lost_ref)
  else $error("usk_error_log: lost count differs from the reference");

  p_inside :
  assert property (tracking |-> ahead < level)
  else $error("usk_error_log: tracked entry lost");

  p_order :
  assert property (tracking && ahead == '0 |-> head === tracked)
  else $error("usk_error_log: tracked entry reached the head out of order");

endmodule
