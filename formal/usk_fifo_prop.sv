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
