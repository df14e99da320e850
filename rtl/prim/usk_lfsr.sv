// =============================================================================
// usk_lfsr.sv : maximal-length Galois LFSR
// =============================================================================

module usk_lfsr #(
    parameter int unsigned             WIDTH = 8,
    parameter logic        [WIDTH-1:0] SEED  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             step,
    output logic [WIDTH-1:0] value
);

  // ===========================================================================
  // Feedback masks
  // ===========================================================================
  // Right-shifting Galois form of a primitive polynomial for every width
  function automatic logic [WIDTH-1:0] taps();
    case (WIDTH)
      3:       return WIDTH'(16'h0006);
      4:       return WIDTH'(16'h000C);
      5:       return WIDTH'(16'h0014);
      6:       return WIDTH'(16'h0030);
      7:       return WIDTH'(16'h0060);
      8:       return WIDTH'(16'h00B8);
      9:       return WIDTH'(16'h0110);
      10:      return WIDTH'(16'h0240);
      11:      return WIDTH'(16'h0500);
      12:      return WIDTH'(16'h0829);
      13:      return WIDTH'(16'h100D);
      14:      return WIDTH'(16'h2015);
      15:      return WIDTH'(16'h6000);
      default: return WIDTH'(16'hD008);
    endcase
  endfunction

  localparam logic [WIDTH-1:0] TAPS = taps();

  // A zero seed would lock the register, so it starts at one instead
  localparam logic [WIDTH-1:0] START = SEED != '0 ? SEED : WIDTH'(1);

  if (WIDTH < 3 || WIDTH > 16) begin : g_bad_width
    $error("usk_lfsr supports WIDTH 3 to 16");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value <= START;
    end else if (step) begin
      value <= (value >> 1) ^ (value[0] ? TAPS : '0);
    end
  end

endmodule
