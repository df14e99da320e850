// =============================================================================
// usk_secded_tb.sv : SECDED encoder and decoder testbench
// =============================================================================

module usk_secded_tb;

  localparam int unsigned WIDTHS = 6;
  localparam int unsigned DATA_WIDTHS[WIDTHS] = '{16, 39, 52, 64, 66, 80};

  logic [WIDTHS-1:0] done;
  int                errors[WIDTHS];

  for (genvar index = 0; index < WIDTHS; index++) begin : g_width
    usk_secded_check #(
        .DATA_W(DATA_WIDTHS[index])
    ) u_check (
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
      $display("PASS usk_secded");
      $finish;
    end else begin
      $display("FAIL usk_secded: %0d wrong decodes", total);
      $fatal(1);
    end
  end

endmodule
