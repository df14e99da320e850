// =============================================================================
// usk_error_log_prop.sv : error log order, loss and lost-count properties
// =============================================================================

module usk_error_log_prop
  import usk_pkg::*;
#(
    parameter int unsigned DEPTH = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           pick,
    input logic     [                2:0] pick_source,
    input logic     [                5:0] event_valid,
    input usk_err_t [                5:0] event_err,
    input logic                           pop,
    input logic     [$clog2(DEPTH+1)-1:0] count,
    input logic     [               15:0] lost,
    input logic     [     ECC_LOST_W-1:0] queue_lost,
    input usk_err_t                       head,
    input logic                           head_valid
);

  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned LOST_W = 16;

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
  always_comb begin
    if (rst_n) begin
      p_count : assert (count == level);
      p_bound : assert (level <= LEVEL_W'(DEPTH));
      p_head_valid : assert (head_valid == (level != '0));
      p_lost : assert (lost == lost_ref);
      p_inside : assert (!tracking || ahead < level);
      p_order : assert (!tracking || ahead != '0 || head == tracked);
    end
  end

endmodule
