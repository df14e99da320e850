// =============================================================================
// usk_ram_tb.sv : RAM wrapper testbench, arrays and macro tiles
// =============================================================================

module usk_ram_tb;

  // Sizes: small flops, one macro two wide, depth tiles with a partial last
  // row, a width of two 256-bit macros, and register-file tiles
  localparam int unsigned SP_SIZES = 5;
  localparam int unsigned SP_WIDTH[SP_SIZES] = '{13, 72, 40, 512, 17};
  localparam int unsigned SP_DEPTH[SP_SIZES] = '{100, 2048, 3000, 256, 1000};
  localparam int unsigned RF_SIZES = 4;
  localparam int unsigned RF_WIDTH[RF_SIZES] = '{8, 46, 100, 70};
  localparam int unsigned RF_DEPTH[RF_SIZES] = '{16, 128, 300, 96};

  logic                         clk;
  logic [SP_SIZES+RF_SIZES-1:0] done;
  int                           errors[SP_SIZES+RF_SIZES];

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar index = 0; index < SP_SIZES; index++) begin : g_sp
    usk_ram_sp_check #(
        .WIDTH(SP_WIDTH[index]),
        .DEPTH(SP_DEPTH[index])
    ) u_check (
        .clk   (clk),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  for (genvar index = 0; index < RF_SIZES; index++) begin : g_rf
    usk_ram_1r1w_check #(
        .WIDTH(RF_WIDTH[index]),
        .DEPTH(RF_DEPTH[index])
    ) u_check (
        .clk   (clk),
        .done  (done[SP_SIZES+index]),
        .errors(errors[SP_SIZES+index])
    );
  end

  // ===========================================================================
  // Tile choice
  // ===========================================================================
`ifdef USK_ASAP7_MACROS
  localparam string MAPPING = "macros";
  initial begin
    $display("sp 72x2048: macro %0d, %0d x %0d", g_sp[1].u_check.u_dut.g_macro.MACRO,
             g_sp[1].u_check.u_dut.g_macro.ROWS, g_sp[1].u_check.u_dut.g_macro.COLS);
    $display("sp 40x3000: macro %0d, %0d x %0d", g_sp[2].u_check.u_dut.g_macro.MACRO,
             g_sp[2].u_check.u_dut.g_macro.ROWS, g_sp[2].u_check.u_dut.g_macro.COLS);
    $display("sp 512x256: macro %0d, %0d x %0d", g_sp[3].u_check.u_dut.g_macro.MACRO,
             g_sp[3].u_check.u_dut.g_macro.ROWS, g_sp[3].u_check.u_dut.g_macro.COLS);
    $display("sp 17x1000: macro %0d, %0d x %0d", g_sp[4].u_check.u_dut.g_macro.MACRO,
             g_sp[4].u_check.u_dut.g_macro.ROWS, g_sp[4].u_check.u_dut.g_macro.COLS);
    $display("rf 46x128: macro %0d, %0d x %0d", g_rf[1].u_check.u_dut.g_macro.MACRO,
             g_rf[1].u_check.u_dut.g_macro.ROWS, g_rf[1].u_check.u_dut.g_macro.COLS);
    $display("rf 100x300: macro %0d, %0d x %0d", g_rf[2].u_check.u_dut.g_macro.MACRO,
             g_rf[2].u_check.u_dut.g_macro.ROWS, g_rf[2].u_check.u_dut.g_macro.COLS);
    $display("rf 70x96: macro %0d, %0d x %0d", g_rf[3].u_check.u_dut.g_macro.MACRO,
             g_rf[3].u_check.u_dut.g_macro.ROWS, g_rf[3].u_check.u_dut.g_macro.COLS);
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
      $display("PASS usk_ram (%s)", MAPPING);
      $finish;
    end else begin
      $display("FAIL usk_ram (%s): %0d wrong reads", MAPPING, total);
      $fatal(1);
    end
  end

endmodule
