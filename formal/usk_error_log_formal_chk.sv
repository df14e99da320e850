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
    input logic     [                5:0] event_valid,
    input usk_err_t [                5:0] event_err,
    input logic                           pop,
    input logic     [$clog2(DEPTH+1)-1:0] count,
    input logic     [               15:0] lost,
    input logic     [     ECC_LOST_W-1:0] queue_lost,
    input usk_err_t                       head,
    input logic                           head_valid
);

  localparam int unsigned LOG_SOURCES = 6;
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
  // Reference occupancy, lost count and tracked entry
  // ===========================================================================
  logic     [LEVEL_W-1:0] level;
  logic     [ LOST_W-1:0] lost_ref;
  logic                   tracking;
  logic     [LEVEL_W-1:0] ahead;
  usk_err_t               tracked;

  usk_error_log_track #(
      .DEPTH(DEPTH)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .pick       (pick),
      .pick_source(pick_source),
      .event_valid(event_valid),
      .event_err  (event_err),
      .pop        (pop),
      .queue_lost (queue_lost),
      .level      (level),
      .lost_ref   (lost_ref),
      .tracking   (tracking),
      .ahead      (ahead),
      .tracked    (tracked)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  p_count :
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
