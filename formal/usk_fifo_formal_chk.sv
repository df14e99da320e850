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
  // Reference occupancy
  // ===========================================================================
  logic [COUNT_W-1:0] level;
  logic               settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level   <= '0;
      settled <= 1'b0;
    end else begin
      level   <= level + COUNT_W'(push) - COUNT_W'(pop);
      settled <= 1'b1;
    end
  end

  // ===========================================================================
  // Tracked word
  // ===========================================================================
  // The word pushed in the first cycle with pick high is followed through the
  // FIFO. ahead counts the words still in front of it.
  logic               tracking;
  logic [COUNT_W-1:0] ahead;
  logic [  WIDTH-1:0] tracked;
  logic               start;
  logic               leave;

  assign start = push && pick && !tracking;
  assign leave = tracking && pop && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      ahead    <= '0;
    end else if (start) begin
      tracking <= 1'b1;
      ahead    <= level - COUNT_W'(pop);
    end else if (leave) begin
      tracking <= 1'b0;
    end else if (tracking && pop) begin
      ahead <= ahead - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) tracked <= in_data;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); p_count :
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
