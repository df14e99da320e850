// =============================================================================
// usk_fifo_tb.sv : FIFO testbench, flop and RAM storage
// =============================================================================

module usk_fifo_tb;

  // Flops at 8x32, 5x16 and 2x8, RAM at 64x100, 100x48 and 4x1100
  localparam int unsigned SIZES = 6;
  localparam int unsigned WIDTHS[SIZES] = '{32, 16, 8, 100, 48, 1100};
  localparam int unsigned DEPTHS[SIZES] = '{8, 5, 2, 64, 100, 4};

  logic             clk;
  logic [SIZES-1:0] done;
  int               errors[SIZES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar index = 0; index < SIZES; index++) begin : g_size
    usk_queue_check #(
        .SKID (1'b0),
        .WIDTH(WIDTHS[index]),
        .DEPTH(DEPTHS[index])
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
      $display("PASS usk_fifo");
      $finish;
    end else begin
      $display("FAIL usk_fifo: %0d errors", total);
      $fatal(1);
    end
  end

endmodule
