// =============================================================================
// usk_skid_tb.sv : skid buffer testbench
// =============================================================================

module usk_skid_tb;

  logic clk;
  logic done;
  int   errors;

  initial clk = 1'b0;
  always #1 clk = !clk;

  usk_queue_check #(
      .SKID (1'b1),
      .WIDTH(37),
      .DEPTH(2)
  ) u_check (
      .clk   (clk),
      .done  (done),
      .errors(errors)
  );

  initial begin
    wait (done);
    if (errors == 0) begin
      $display("PASS usk_skid");
      $finish;
    end else begin
      $display("FAIL usk_skid: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
