// =============================================================================
// usk_lfsr_tb.sv : LFSR testbench for widths 3 to 16
// =============================================================================

module usk_lfsr_tb;

  localparam int unsigned MIN_WIDTH = 3;
  localparam int unsigned MAX_WIDTH = 16;
  localparam int unsigned WIDTHS = MAX_WIDTH - MIN_WIDTH + 1;

  logic              clk;
  logic [WIDTHS-1:0] done;
  int                errors[WIDTHS];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar index = 0; index < WIDTHS; index++) begin : g_width
    usk_lfsr_check #(
        .WIDTH(MIN_WIDTH + index)
    ) u_check (
        .clk   (clk),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("PASS usk_lfsr");
      $finish;
    end else begin
      $display("FAIL usk_lfsr: %0d errors", total);
      $fatal(1);
    end
  end

endmodule
