// =============================================================================
// usk_fifo_track.sv : FIFO reference occupancy and tracked word
// =============================================================================

module usk_fifo_track #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pick,
    input  logic                       push,
    input  logic                       pop,
    input  logic [          WIDTH-1:0] in_data,
    output logic [$clog2(DEPTH+1)-1:0] level,
    output logic                       settled,
    output logic                       tracking,
    output logic [$clog2(DEPTH+1)-1:0] ahead,
    output logic [          WIDTH-1:0] tracked,
    output logic                       leave
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ===========================================================================
  // Reference occupancy
  // ===========================================================================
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
  logic start;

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

endmodule
