// =============================================================================
// usk_gray_window.sv : 3x3 gray window with edge clamping
// =============================================================================

module usk_gray_window
  import usk_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        load,
    input  usk_pix4_t                                   upper,
    input  usk_pix4_t                                   center,
    input  usk_pix4_t                                   lower,
    input  logic                                        upper_ok,
    input  logic                                        lower_ok,
    input  logic                                        left_edge,
    input  logic                                        right_edge,
    input  logic      [LANE_W-1:0]                      last_lane,
    output logic      [ LANES-1:0][2:0][2:0][PIX_W-1:0] window,
    output usk_pix4_t                                   center_raw
);

  localparam int unsigned TOP = 0;
  localparam int unsigned MID = 1;
  localparam int unsigned BOTTOM = 2;
  localparam int unsigned LEFT = 0;
  localparam int unsigned RIGHT = 2;

  // ===========================================================================
  // Column registers
  // ===========================================================================
  // Rows outside the frame are replaced by the output row as each column is
  // loaded, so only the horizontal clamp is left for the window.
  usk_pix4_t [       2:0][2:0] columns;
  logic                        left_q;
  logic                        right_q;
  logic      [LANE_W-1:0]      lane_q;

  always_ff @(posedge clk) begin
    if (load) begin
      columns[0]         <= columns[1];
      columns[1]         <= columns[2];
      columns[2][TOP]    <= upper_ok ? upper : center;
      columns[2][MID]    <= center;
      columns[2][BOTTOM] <= lower_ok ? lower : center;
      left_q             <= left_edge;
      right_q            <= right_edge;
      lane_q             <= last_lane;
    end
  end

  assign center_raw = columns[1][MID];

  // ===========================================================================
  // Horizontal clamp
  // ===========================================================================
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < 3; row++) begin
        window[lane][row][MID] = columns[1][row][lane];

        if (lane != 0) window[lane][row][LEFT] = columns[1][row][lane-1];
        else if (left_q) window[lane][row][LEFT] = columns[1][row][0];
        else window[lane][row][LEFT] = columns[0][row][LANES-1];

        if (right_q && (lane_q == LANE_W'(lane))) window[lane][row][RIGHT] = columns[1][row][lane];
        else if (lane != LANES - 1) window[lane][row][RIGHT] = columns[1][row][lane+1];
        else window[lane][row][RIGHT] = columns[2][row][0];
      end
    end
  end

endmodule
