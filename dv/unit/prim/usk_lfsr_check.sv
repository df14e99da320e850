// =============================================================================
// usk_lfsr_check.sv : LFSR period check at one width
// =============================================================================

module usk_lfsr_check #(
    parameter int unsigned WIDTH = 8
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned PERIOD = (1 << WIDTH) - 1;
  localparam logic [WIDTH-1:0] SEED = WIDTH'(5);

  logic             rst_n;
  logic             step;
  logic [WIDTH-1:0] value;
  logic             seen  [1 << WIDTH];

  usk_lfsr #(
      .WIDTH(WIDTH),
      .SEED (SEED)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .step (step),
      .value(value)
  );

  initial begin
    logic [WIDTH-1:0] held;
    done   = 1'b0;
    errors = 0;
    rst_n  = 1'b0;
    step   = 1'b0;
    foreach (seen[index]) seen[index] = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    if (value !== SEED) begin
      $display("ERROR lfsr %0d: reset value %h", WIDTH, value);
      errors++;
    end

    // Held without step
    held = value;
    repeat (3) @(negedge clk);
    if (value !== held) begin
      $display("ERROR lfsr %0d: moved without step", WIDTH);
      errors++;
    end

    // One full period, no zero and no repeat
    step = 1'b1;
    for (int unsigned count = 0; count < PERIOD; count++) begin
      if (value === '0 || $isunknown(value) || seen[value]) begin
        if (errors < 5) $display("ERROR lfsr %0d: value %h at step %0d", WIDTH, value, count);
        errors++;
      end else begin
        seen[value] = 1'b1;
      end
      @(negedge clk);
    end
    if (value !== SEED) begin
      $display("ERROR lfsr %0d: period is not %0d", WIDTH, PERIOD);
      errors++;
    end
    step = 1'b0;
    done = 1'b1;
  end

endmodule
