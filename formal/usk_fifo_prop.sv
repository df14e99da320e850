// =============================================================================
// usk_fifo_prop.sv : FIFO order, loss and occupancy properties
// =============================================================================

module usk_fifo_prop #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pick,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          WIDTH-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam bit USE_RAM = WIDTH * DEPTH > 4096;

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ===========================================================================
  // Reference occupancy and tracked word
  // ===========================================================================
  logic [COUNT_W-1:0] level;
  logic               settled;
  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked;
  logic               leave;

  usk_fifo_track #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .pick    (pick),
      .push    (push),
      .pop     (pop),
      .in_data (in_data),
      .level   (level),
      .settled (settled),
      .tracking(tracking),
      .ahead   (ahead),
      .tracked (tracked),
      .leave   (leave)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      p_count : assert (count == level);
      p_bound : assert (level <= COUNT_W'(DEPTH));
      p_valid : assert (USE_RAM ? !out_valid || level != '0 : out_valid == (level != '0));
      p_ready : assert (!settled || level == COUNT_W'(DEPTH) || in_ready);
      p_inside : assert (!tracking || ahead < level);
      p_order : assert (!leave || out_data == tracked);
    end
  end

endmodule
