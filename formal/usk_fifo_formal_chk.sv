// =============================================================================
// usk_fifo_formal_chk.sv : FIFO order, loss and occupancy checks
// =============================================================================

module usk_fifo_formal_chk #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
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
  logic pick;

  // The tracked word is drawn at random among the pushes
  always_ff @(posedge clk) pick <= $urandom_range(3) == 0;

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
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  p_count :
  assert property (count == level)
  else $error("usk_fifo: count differs from pushes less pops");

  p_bound :
  assert property (level <= COUNT_W'(DEPTH))
  else $error("usk_fifo: more words than entries");

  p_valid :
  assert property (out_valid |-> level != '0)
  else $error("usk_fifo: output valid while empty");

  // The RAM variant shows a word only after its read
  if (!USE_RAM) begin : g_flop
    p_valid_flop :
    assert property (level != '0 |-> out_valid)
    else $error("usk_fifo: words held but output not valid");
  end

  p_ready :
  assert property (settled && level < COUNT_W'(DEPTH) |-> in_ready)
  else $error("usk_fifo: not ready with room left");

  p_inside :
  assert property (tracking |-> ahead < level)
  else $error("usk_fifo: tracked word lost");

  p_order :
  assert property (leave |-> out_data === tracked)
  else $error("usk_fifo: tracked word left out of order or changed");

endmodule
