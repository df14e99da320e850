// =============================================================================
// usk_ram_banked_tb.sv : banked two-write RAM testbench
// =============================================================================

module usk_ram_banked_tb;

  // Sizes: the rightmost-run table, a two-port flop array, a macro two wide
  // with a short queue, and two banks behind a deeper caller pipeline
  localparam int unsigned SIZES = 4;
  localparam int unsigned WIDTH[SIZES] = '{39, 13, 72, 16};
  localparam int unsigned DEPTH[SIZES] = '{8192, 256, 4096, 512};
  localparam int unsigned BANKS[SIZES] = '{8, 4, 4, 2};
  localparam int unsigned READS[SIZES] = '{1, 2, 2, 2};
  localparam int unsigned QUEUE[SIZES] = '{8, 8, 4, 16};
  localparam int unsigned SLACK[SIZES] = '{4, 4, 2, 6};

  logic             clk;
  logic [SIZES-1:0] done;
  int               errors[SIZES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar index = 0; index < SIZES; index++) begin : g_size
    usk_ram_banked_check #(
        .WIDTH(WIDTH[index]),
        .DEPTH(DEPTH[index]),
        .BANKS(BANKS[index]),
        .READS(READS[index]),
        .QUEUE(QUEUE[index]),
        .SLACK(SLACK[index])
    ) u_check (
        .clk   (clk),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

`ifdef USK_ASAP7_MACROS
  localparam string MAPPING = "macros";
  initial begin
    $display("banked 39x8192: bank macro %0d, %0d x %0d",
             g_size[0].u_check.u_dut.g_bank[0].u_ram.g_macro.MACRO,
             g_size[0].u_check.u_dut.g_bank[0].u_ram.g_macro.ROWS,
             g_size[0].u_check.u_dut.g_bank[0].u_ram.g_macro.COLS);
    $display("banked 72x4096: bank macro %0d, %0d x %0d",
             g_size[2].u_check.u_dut.g_bank[0].u_ram.g_macro.MACRO,
             g_size[2].u_check.u_dut.g_bank[0].u_ram.g_macro.ROWS,
             g_size[2].u_check.u_dut.g_bank[0].u_ram.g_macro.COLS);
  end
`else
  localparam string MAPPING = "arrays";
`endif

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total == 0) begin
      $display("PASS usk_ram_banked (%s)", MAPPING);
      $finish;
    end else begin
      $display("FAIL usk_ram_banked (%s): %0d errors", MAPPING, total);
      $fatal(1);
    end
  end

endmodule
